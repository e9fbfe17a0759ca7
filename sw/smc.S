#include "common.h"

  .text
  .option norelax
  .option norvc

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  # PATCHED ROUTINE
  call patch_site
  li t0, 1
  li s11, 1
  bne a0, t0, smc_fail
  la t1, patch_site
  li t2, ENCODE_ADDI(10, 0, 2)
  sw t2, 0(t1)
  fence.i
  call patch_site
  li t0, 2
  li s11, 2
  bne a0, t0, smc_fail

  # PATCH INSIDE A HOT LOOP
  # The addi in the loop body gets immediate i in iteration i, so the sum is 0 + 1 + ... + 15.
  li s1, 0
  li s2, 0
  la s3, loop_site
1:
  li t2, ENCODE_ADDI(9, 9, 0)
  slli t3, s2, 20
  or t2, t2, t3
  sw t2, 0(s3)
  fence.i
loop_site:
  addi s1, s1, 0
  addi s2, s2, 1
  li t0, 16
  blt s2, t0, 1b
  li t0, 120
  li s11, 3
  bne s1, t0, smc_fail

  # PATCH OF THE INSTRUCTION AFTER THE FENCE.I
  # The old word is already in the fetch pipeline when the store executes.
  li s1, 0
  li s2, 1
  la s3, next_site
2:
  li t2, ENCODE_ADDI(10, 0, 0)
  slli t3, s2, 20
  or t2, t2, t3
  sw t2, 0(s3)
  fence.i
next_site:
  addi a0, zero, 0
  add s1, s1, a0
  addi s2, s2, 1
  li t0, 5
  blt s2, t0, 2b
  li t0, 10
  li s11, 4
  bne s1, t0, smc_fail

  # COMPRESSED AND STRADDLING PATCHES
  # A c.li is rewritten with one halfword store. A 32-bit addi at window offset 30 is
  # rewritten with two halfword stores, one on each side of the window end.
  call rvc_site
  li t0, 3
  li s11, 5
  bne a0, t0, smc_fail
  la t1, rvc_site
  li t2, 0x4511
  sh t2, 0(t1)
  la t1, straddle_site
  li t2, ENCODE_ADDI(10, 10, 0x40)
  sh t2, 0(t1)
  srli t2, t2, 16
  sh t2, 2(t1)
  fence.i
  call rvc_site
  li t0, 4 + 0x40
  li s11, 6
  bne a0, t0, smc_fail

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

smc_fail:
  mv a0, s11
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .balign 64
patch_site:
  addi a0, zero, 1
  ret

  # c.li a0, 3 becomes c.li a0, 4, and addi a0, a0, 0 becomes addi a0, a0, 0x40
  .balign 32
rvc_window:
  .option push
  .option rvc
rvc_site:
  c.li a0, 3
  .fill 14, 2, 0x0001
  place rvc_window, 30
straddle_site:
  .option norvc
  addi a0, a0, 0
  .option pop
  ret
