#include "common.h"

  .text
  .option norelax
  .option norvc

#define OUTER 400

  .globl main
main:
  li s0, OUTER
  li s1, 0
  li s2, 0
  li s3, 0
  j outer

  .balign 32
outer:
  andi t1, s0, 7
  addi t1, t1, 2
  add s3, s3, t1
  j inner

  # The exit path shares the window of the back-edge, so every exit extends the
  # block past the branch that was predicted taken.
  .balign 32
inner:
  addi s1, s1, 1
  addi t1, t1, -1
  bnez t1, inner
  addi s2, s2, 1
  xor t2, s1, s2
  slli t3, t2, 2
  addi s0, s0, -1
  bnez s0, outer

  # s1 counts inner iterations, s3 the trip counts asked for
  li t0, OUTER
  sub t1, s2, t0
  sub t2, s1, s3
  or a0, t1, t2
  snez a0, a0
  ret
