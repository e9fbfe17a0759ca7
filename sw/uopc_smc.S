#include "common.h"

  .text
  .option norelax
  .option norvc

#define PATCHES 16
#define CALLS 8
#define FLUSHES 48
#define FILLERS 22

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  # HOT SITES
  # Both sites run CALLS times between patches, so their blocks are held in the
  # micro-op cache when the store comes. Pass r returns 18 * r.
  li s1, 0
  li s2, 0
hot_pass:
  li s4, CALLS
1:
  call hot_site
  add s1, s1, a0
  addi s4, s4, -1
  bnez s4, 1b

  addi s2, s2, 1
  la s3, hot_site
  li t2, ENCODE_ADDI(10, 0, 0)
  slli t3, s2, 20
  or t2, t2, t3
  sw t2, 0(s3)
  la s3, hot_rvc
  li t2, 0x4581
  slli t3, s2, 2
  or t2, t2, t3
  sh t2, 0(s3)
  la s3, hot_straddle
  li t2, ENCODE_ADDI(11, 11, 0)
  slli t3, s2, 24
  or t2, t2, t3
  sh t2, 0(s3)
  srli t2, t2, 16
  sh t2, 2(s3)
  fence.i
  li t0, PATCHES
  blt s2, t0, hot_pass

  li t0, CALLS * 18 * (PATCHES * (PATCHES - 1) / 2)
  li s11, 1
  bne s1, t0, smc_fail

  # FILL PENDING AT THE FLUSH
  # The loop head is decoded on every pass, because the previous fence.i dropped
  # it, and holds the patched word in its old form. The blocks behind it were
  # refilled after that fence.i, so they hit and their reads hold off the head's
  # fill until the flush.
  li s1, 0
  li s2, 0
  la s3, pending_site
  li t4, ENCODE_ADDI(10, 0, 0)
  j pending_loop

  .balign 32
pending_loop:
  addi s2, s2, 1
  slli t3, s2, 20
  or t2, t4, t3
  sw t2, 0(s3)
  fence.i
pending_site:
  addi a0, zero, 0
  add s1, s1, a0
  addi t5, s2, 0
  .rept FILLERS
  xor t6, t5, s1
  .endr
  li t0, FLUSHES
  blt s2, t0, pending_loop

  li t0, FLUSHES * (FLUSHES + 1) / 2
  li s11, 2
  bne s1, t0, smc_fail

  # PATCH AT THE RESTART BLOCK
  # The fence.i ends its window, so the restart block starts with the patched word
  # and has the key of the block fetched before the flush.
  li s1, 0
  li s2, 0
  la s3, edge_site
  j edge_loop

  .balign 32
edge_loop:
  addi s2, s2, 1
  slli t3, s2, 20
  or t2, t4, t3
  sw t2, 0(s3)
  addi t5, t5, 1
  addi t6, t6, 3
  nop
  fence.i
edge_site:
  addi a0, zero, 0
  add s1, s1, a0
  li t0, FLUSHES
  blt s2, t0, edge_loop

  li t0, FLUSHES * (FLUSHES + 1) / 2
  li s11, 3
  bne s1, t0, smc_fail

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

smc_fail:
  mv a0, s11
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  # r from the addi, r from the c.li and 16 * r from the straddling addi
  .balign 64
hot_site:
  addi a0, zero, 0
  j hot_rvc

  .balign 32
  .option push
  .option rvc
hot_window:
  .fill 12, 2, 0x0001
hot_rvc:
  c.li a1, 0
  c.nop
  c.nop
  place hot_window, 30
hot_straddle:
  .option norvc
  addi a1, a1, 0
  .option pop
  add a0, a0, a1
  ret
