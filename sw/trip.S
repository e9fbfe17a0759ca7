#include "common.h"

  .text
  .option norelax
  .option norvc

#ifndef PASSES
#define PASSES 3000
#endif

#ifndef OUTER
#define OUTER 1
#endif

/* Each pass takes a branch on fresh random data in about one pass of 8, so
   the number of blocks before the loop changes from pass to pass, and then
   calls the loop. */
  .globl main
main:
  mv s8, ra
  li s0, 0x2545f4914f6cdd1d
  li s1, PASSES
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0

  .balign 32
pass:
  xorshift s0, t2
  srli t0, s0, 29
  andi t1, t0, 7
  bnez t1, pass_common
  addi s4, s4, 1
pass_common:
  call trip_loop
  addi s1, s1, -1
  bnez s1, pass

  # iterations against the trips asked for, rare arm against its count
  li t0, PASSES * OUTER * TRIPS
  sub a0, s5, t0
  snez a0, a0
  bnez a0, trip_end
  li a0, 2
  beqz s4, trip_end
  li a0, 0
trip_end:
  mv ra, s8
  ret

  # SINGLE-BLOCK LOOP
  # The outer back-edge sits in the window of the exit and returns to the
  # inner block, so both loops are a block each.
  .balign 32
trip_loop:
  li t3, TRIPS
  li t4, OUTER
  j trip_inner

  .balign 32
trip_inner:
  addi s5, s5, 1
  xor s6, s6, t3
  add s7, s7, s5
  addi t3, t3, -1
  bnez t3, trip_inner
  li t3, TRIPS
  addi t4, t4, -1
  bnez t4, trip_inner
  ret
