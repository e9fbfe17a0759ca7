#include "common.h"

  .text
  .option norelax
  .option rvc

#define ITERATIONS 30

.macro window_mix jump
  c.addi s3, 1
  wide add t1, a0, a1
  c.mv a0, a1
  wide sh2add t2, t1, a2
  c.add a1, a2
  wide xori t3, t2, 0x3c
  c.xor a2, a0
  wide andn t4, t3, a3
  c.slli a3, 1
  .if \jump
    wide rori t5, t4, 7
    c.j 1f
  .else
    c.srli a4, 3
    wide rori t5, t4, 7
  .endif
1:
.endm

  .globl main
main:
  li s0, ITERATIONS
  li s3, 0
  j kernel

  # 272 windows of 11
  .balign 32
kernel:
  .rept 68
    window_mix 0
    window_mix 0
    window_mix 0
    window_mix 1
  .endr
  addi s0, s0, -1
  bnez s0, kernel

  # every window ran once per iteration
  li t0, 272 * ITERATIONS
  sub a0, s3, t0
  snez a0, a0
  ret
