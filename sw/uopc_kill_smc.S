#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 300
#define SWEEPS 10
#define SWEEP_CALLS 5
#define SITE_OFFSET 0x340
#define WORD_OFFSET 0x37e

  .globl main
main:
  mv s4, ra
  li s0, 0
  li s2, 0x6a09e667f3bcc909
  li s5, 0
  li s6, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  la s3, site_word
  la s7, sweep_table

  # PASSES
  # Random calls to lines of the site's two I-cache sets evict one of its
  # two lines on most passes. The store then patches
  # the immediate of the spilling addi, which lies in the second line. The
  # branch in front of the fence.i goes either way on a random bit, and
  # both ways call the site behind their fence.i, so a mispredict fetches
  # and decodes the site from bytes older than the store and kills the path
  # while those blocks wait to be written.
pass:
  xorshift s2, t0
  srli s1, s2, 32
  .set sweep, 0
  .rept SWEEP_CALLS
  srli t1, s2, sweep * 5
  andi t1, t1, 31
  slli t1, t1, 3
  add t1, t1, s7
  ld t1, 0(t1)
  jalr t1
  .set sweep, sweep + 1
  .endr

  # Pass p makes the site add p.
  addi s0, s0, 1
  slli t1, s0, 4
  ori t1, t1, 5
  sh t1, 2(s3)
  bltz s2, 2f
  fence.i
  li a0, 0
  call site
  add s5, s5, a0
  j 3f
2:
  fence.i
  li a0, 0
  call site
  add s5, s5, a0
3:
  li a0, 0
  call site
  add s5, s5, a0
  li a0, 0
  call site
  add s5, s5, a0
  li t0, PASSES
  blt s0, t0, pass

  # CHECK
  # three calls a pass, each adding the pass number
  li t0, 3 * PASSES * (PASSES + 1) / 2
  li t1, 3 * PASSES
  sub t0, s5, t0
  sub t1, s6, t1
  add t2, a4, a5
  sub t2, t2, a3
  or a0, t0, t1
  or a0, a0, t2
  snez a0, a0
  mv ra, s4
  ret

  # SITE
  # Set 13 of page 0, spilling into set 14. The lower window ends in an add
  # that straddles into the upper one, and the patched addi spills.
  .balign 4096
lines:
  place lines, SITE_OFFSET
site:
  c.addi s6, 1
  c.addi a3, 1
  wide andi a1, s1, 1
  c.srli s1, 1
  c.bnez a1, lines + SITE_OFFSET + 0x10
  c.addi a4, 1
  c.j lines + SITE_OFFSET + 0x12
  c.addi a5, 1
  .rept 6
  c.addi a2, 1
  .endr
  place lines, SITE_OFFSET + 0x1e
  wide add a2, a2, a3
  .rept 14
  c.addi a2, 1
  .endr
  place lines, WORD_OFFSET
site_word:
  wide addi a0, a0, 0
  ret

  # SWEEP LINES
  # Page k holds a spilling addi at the site word's offset.
  .set page, 1
  .rept SWEEPS
  place lines, page * 0x1000 + WORD_OFFSET
  wide addi t0, t0, 1
  ret
  .set page, page + 1
  .endr

  .section .data
  .balign 8
sweep_table:
  .set index, 0
  .rept 32
  .dword lines + (index % SWEEPS + 1) * 0x1000 + WORD_OFFSET
  .set index, index + 1
  .endr
