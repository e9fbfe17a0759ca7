#include "common.h"

  .text
  .option norelax
  .option norvc

#define ITERATIONS 200

  .globl main
main:
  li s0, ITERATIONS
  li s3, 0
  j body

  .balign 32
body:
  .rept 63
    addi s3, s3, 1
    add t1, a0, a1
    sub t2, t1, a2
    sh3add t3, t2, a0
    xor t4, t3, a1
    slli t5, t4, 5
    min t6, t5, a3
    bexti a4, t6, 3
  .endr
  addi s3, s3, 1
  add t1, a0, a1
  sub t2, t1, a2
  sh3add t3, t2, a0
  xor t4, t3, a1
  slli t5, t4, 5
  addi s0, s0, -1
  bnez s0, body

  li t0, 64 * ITERATIONS
  sub a0, s3, t0
  snez a0, a0
  ret
