#include "common.h"

  .text
  .option norelax

#define PASSES 3000

/* Taken when a fresh byte of s0 is below limit, so with probability
   limit / 256 and no relation to history. count is the taken count, and
   check counts the same event without a branch. */
.macro biased name, shift, limit, count, check
  srli t0, s0, \shift
  andi t0, t0, 255
  sltiu t1, t0, \limit
  add \check, \check, t1
  bnez t1, \name\()_taken
  xori s3, s3, \shift
  j \name\()_done
\name\()_taken:
  addi \count, \count, 1
\name\()_done:
.endm

  .globl main
main:
  li s0, 0x5851f42d4c957f2d
  li s1, PASSES
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0
  li s8, 0
  li s9, 0

  # BIASED DRAWS
bias_pass:
  xorshift s0, t2
  biased strong, 8, 230, s4, s7
  biased medium, 20, 192, s5, s8
  biased weak, 40, 166, s6, s9
  addi s1, s1, -1
  bnez s1, bias_pass

  # counts against the branchless counts, and each bias roughly as drawn
  li a0, 1
  bne s4, s7, bias_end
  bne s5, s8, bias_end
  bne s6, s9, bias_end
  li a0, 2
  li t0, PASSES * 230 / 256 - PASSES / 20
  blt s4, t0, bias_end
  li t0, PASSES * 192 / 256 - PASSES / 20
  blt s5, t0, bias_end
  li t0, PASSES * 166 / 256 - PASSES / 20
  blt s6, t0, bias_end
  li a0, 0
bias_end:
  ret
