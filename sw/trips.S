#include "common.h"

  .text
  .option norelax

#define PASSES 120

/* A counted loop of trips iterations. The body takes a branch on fresh
   random data in about one iteration of 16 and folds the data into s3, so
   global history at the exit differs from pass to pass. */
.macro counted name, trips
  li t3, \trips
  .balign 32
\name\()_body:
  xorshift s0, t2
  srli t0, s0, 29
  andi t1, t0, 15
  seqz t4, t1
  add s5, s5, t4
  bnez t1, \name\()_common
  addi s4, s4, 1
  xor s3, s3, t0
\name\()_common:
  add s3, s3, t1
  addi s6, s6, 1
  addi t3, t3, -1
  bnez t3, \name\()_body
.endm

  .globl main
main:
  li s0, 0x2545f4914f6cdd1d
  li s1, PASSES
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0

  # TRIP COUNTS
trips_pass:
  counted short, 24
  counted middle, 37
  counted long, 53
  addi s1, s1, -1
  bnez s1, trips_pass

  # rare arm against the count without a branch, iterations against the trips
  li a0, 1
  bne s4, s5, trips_end
  li a0, 2
  beqz s4, trips_end
  li t0, PASSES * (24 + 37 + 53)
  li a0, 3
  bne s6, t0, trips_end
  li a0, 0
trips_end:
  ret
