#include "common.h"

  .text
  .option norelax
  .option rvc

#define ITERATIONS 3000

  .globl main
main:
  li s0, ITERATIONS
  li s1, 0x2545f491
  li s2, 0
  li s3, 0
  j body

  # A xorshift bit picks the path, so about half the branches mispredict, and both
  # restart blocks stay in the micro-op cache.
  .balign 32
body:
  xorshift s1, t0
  andi t1, s1, 1
  bnez t1, path_odd
  c.addi s2, 1
  c.mv a0, s1
  c.srli a0, 3
  c.add a1, a0
  wide xor a2, a1, s2
  c.j join

  .balign 32
  c.nop
path_odd:
  c.addi s3, 1
  wide add a3, s1, s3
  c.slli a3, 2
  c.sub a3, a1
  wide or a2, a3, a0
join:
  c.addi s0, -1
  c.bnez s0, body

  # every pass took one path
  add t0, s2, s3
  li t1, ITERATIONS
  sub a0, t0, t1
  snez a0, a0
  ret
