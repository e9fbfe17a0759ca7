#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 500
#define SEED 0x1d872b41
#define VISITS 4

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s1, SEED
  li s2, 0
  li a3, 0

  # PASSES
  # sfence.vma clears the micro-op cache and keeps the I-cache lines. The
  # eight evictors share an I-cache set with the four far lines, so each
  # far line is gone again by the next pass.
pass:
  sfence.vma
  call evictor_0
  call evictor_1
  call evictor_2
  call evictor_3
  call evictor_4
  call evictor_5
  call evictor_6
  call evictor_7

  xorshift s1, t0
  andi a4, s1, 1
  add s2, s2, a4
  call line_0
  srli a4, s1, 1
  andi a4, a4, 1
  add s2, s2, a4
  call line_1
  srli a4, s1, 2
  andi a4, a4, 1
  add s2, s2, a4
  call line_2
  srli a4, s1, 3
  andi a4, a4, 1
  add s2, s2, a4
  call line_3

  addi s0, s0, -1
  bnez s0, pass

  # CHECK
  # A visit adds 1, and 4 more through its far line when its bit is set,
  # or 2 on the straight path otherwise.
  li t0, PASSES * VISITS * 3
  slli t1, s2, 1
  add t0, t0, t1
  sub a0, a3, t0
  snez a0, a0
  mv ra, s4
  ret

  # LINES
  # The branch at halfword 13 of an upper window goes to a far line when
  # its bit is set. When it is predicted taken and falls through,
  # the wrong path has started a read of the far line, and the restart is at
  # the 32-bit instruction at halfword 15, which needs the next line. That
  # read can complete at any cycle of the restart.
  .balign 4096
lines:
  place lines, 0x136
line_0:
  c.addi a3, 1
  c.nop
  wide bnez a4, far_jump_0
  wide clz a1, a0
  c.addi a3, 2
  ret

  place lines, 0x1b6
line_1:
  c.addi a3, 1
  c.nop
  wide bnez a4, far_jump_1
  wide srai a0, a0, 0x21
  c.addi a3, 2
  ret

  place lines, 0x236
line_2:
  c.addi a3, 1
  c.nop
  wide bnez a4, far_jump_2
  wide addi a2, a2, 0x123
  c.addi a3, 2
  ret

  place lines, 0x2b6
line_3:
  c.addi a3, 1
  c.nop
  wide bnez a4, far_jump_3
  wide xor a1, a1, a2
  c.addi a3, 2
  ret

  place lines, 0x400
far_jump_0:
  j far_0
far_jump_1:
  j far_1
far_jump_2:
  j far_2
far_jump_3:
  j far_3

  # FAR LINES AND EVICTORS
  # Twelve lines at page offset 0x800, I-cache set 32
  place lines, 0x1800
far_0:
  c.addi a3, 4
  ret
  place lines, 0x2800
far_1:
  c.addi a3, 4
  ret
  place lines, 0x3800
far_2:
  c.addi a3, 4
  ret
  place lines, 0x4800
far_3:
  c.addi a3, 4
  ret
  place lines, 0x5800
evictor_0:
  ret
  place lines, 0x6800
evictor_1:
  ret
  place lines, 0x7800
evictor_2:
  ret
  place lines, 0x8800
evictor_3:
  ret
  place lines, 0x9800
evictor_4:
  ret
  place lines, 0xa800
evictor_5:
  ret
  place lines, 0xb800
evictor_6:
  ret
  place lines, 0xc800
evictor_7:
  ret
