#include "common.h"

  .text
  .option norelax

#define PASSES 300

/* One pass draws a bit r and branches on it twice, with exactly distance
   taken back-edges of a counted loop between the two branches. The second
   branch is therefore decided by history from 2 * distance bits back. */
.macro phase name, distance
  li s1, PASSES
\name\()_pass:
  xorshift s0, t2
  srli t0, s0, 37
  andi t0, t0, 1
  add s6, s6, t0
  beqz t0, \name\()_first_done
  addi s4, s4, 1
\name\()_first_done:

  li t1, \distance + 1
  .balign 32
\name\()_spacer:
  addi t1, t1, -1
  bnez t1, \name\()_spacer

  # The block of the spacer has no room for a third branch
  .balign 32
  beqz t0, \name\()_second_done
  addi s5, s5, 1
\name\()_second_done:
  addi s1, s1, -1
  bnez s1, \name\()_pass
.endm

  .globl main
main:
  li s0, 0x9e3779b97f4a7c15
  li s4, 0
  li s5, 0
  li s6, 0

  # DISTANCES
  phase near, 8
  phase middle, 40
  phase far, 100
  phase farthest, 200

  # both branches saw every bit, and the adds without a branch agree
  li a0, 1
  bne s4, s5, correlate_end
  li a0, 2
  bne s4, s6, correlate_end
  li a0, 3
  beqz s4, correlate_end
  li a0, 0
correlate_end:
  ret
