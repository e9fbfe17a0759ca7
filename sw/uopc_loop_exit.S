#include "common.h"

  .text
  .option norelax
  .option rvc

#define OUTER 256

  .globl main
main:
  li s0, OUTER
  li s1, 0
  li s2, 0
  li s5, 0
  j outer

  # A fence.i every fourth pass empties the micro-op cache, so each loop block is
  # filled again while its back-edge is predicted taken, and its exit then needs
  # a longer block under the same key.
  .balign 64
outer:
  andi t0, s0, 3
  bnez t0, 1f
  fence.i
1:
  li t1, 3
  j loop_wide

  # 32-BIT LOOP, THREE PASSES
  .balign 32
loop_wide:
  wide addi s1, s1, 1
  wide addi t1, t1, -1
  wide bnez t1, loop_wide
  wide addi s2, s2, 1
  wide xor t2, s1, s2
  wide slli t3, t2, 2
  wide li a4, 4
  wide j loop_rvc

  # RVC LOOP, FOUR PASSES
  # The exit path fills the window, so the longer block takes two lines.
  .balign 32
loop_rvc:
  c.addi s1, 1
  c.addi a4, -1
  c.bnez a4, loop_rvc
  c.addi s2, 1
  c.mv a0, s1
  c.add a0, s2
  c.slli a0, 2
  c.mv a1, a0
  c.srli a1, 1
  c.xor a1, a0
  c.andi a1, 7
  c.add a2, a1
  c.li a5, 2
  wide j loop_mid

  # LOOP WITH A HEAD IN MID-WINDOW, TWO PASSES
  # The exit path ends with an instruction that straddles the window end.
  .balign 32
  c.nop
  c.nop
  c.nop
loop_mid:
  c.addi s1, 1
  wide xori t4, s1, 0x33
  c.addi a5, -1
  c.bnez a5, loop_mid
  c.addi s2, 1
  wide add t5, t4, s2
  c.nop
  c.nop
  c.nop
  c.nop
  place loop_mid, 24
  wide addi s5, s5, 1

  c.addi s0, -1
  wide bnez s0, outer

  # s1 counts loop passes, s2 and s5 loop exits
  li t0, 9 * OUTER
  sub t0, s1, t0
  li t1, 3 * OUTER
  sub t1, s2, t1
  li t2, OUTER
  sub t2, s5, t2
  or a0, t0, t1
  or a0, a0, t2
  snez a0, a0
  ret
