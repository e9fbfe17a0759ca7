#include "common.h"

  .text
  .option norelax
  .option rvc

#define ITERATIONS 1500
#define SWEEPERS 9
#define SET_OFFSET 0x240

  .globl main
main:
  mv s4, ra
  li s0, ITERATIONS
  li s2, 0
  li s3, 0
  la s1, sweep_first
  j hot

  # The loop and every sweeper sit in I-cache set 9, and the loop calls the
  # next of nine sweepers on each pass. Ten lines do not fit the eight ways,
  # so each pass evicts a sweeper line from the set, while the loop's own
  # micro-op lines must keep hitting.
  .balign 4096
  .skip SET_OFFSET
hot:
  slli t0, s2, 12
  add t0, t0, s1
  jalr ra, t0
  addi s2, s2, 1
  sltiu t1, s2, SWEEPERS
  neg t1, t1
  and s2, s2, t1
  addi s0, s0, -1
  bnez s0, hot

  # every pass called one sweeper
  li t0, ITERATIONS
  sub a0, s3, t0
  snez a0, a0
  mv ra, s4
  ret

  .balign 4096
  .skip SET_OFFSET
sweep_first:
  addi s3, s3, 1
  ret

  .rept SWEEPERS - 1
  .balign 4096
  .skip SET_OFFSET
  addi s3, s3, 1
  ret
  .endr
