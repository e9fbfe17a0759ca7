#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 1500
#define WARMUP 8

  .globl main
main:
  li s0, PASSES
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  j head

  # The first WARMUP passes run the window to its end, so its longest block is
  # decoded first. After that the passes take the branch at halfword 1, the
  # branch at halfword 7 and the window end in turn, so that each end is
  # predicted taken once the predictor has learnt the order. The selector is
  # formed without branches, because a third transfer in this block would
  # push the jump to the window out of its BTB entry.
  .balign 64
head:
  addi s6, s6, 1
  sltiu t1, s6, 3
  neg t1, t1
  and s6, s6, t1
  slti t2, s5, WARMUP
  neg t2, t2
  andn a3, s6, t2
  andi t3, t2, 2
  or a3, a3, t3
  j window

  # ONE WINDOW, THREE ENDS
  .balign 64
window:
  c.addi s5, 1
  c.beqz a3, end_first
  wide addi a0, a0, 1
  c.addi a3, -1
  wide add a1, a1, a0
  c.beqz a3, end_second
  wide xor a2, a1, s5
  wide slli a4, a2, 3
  wide add a5, a5, a4
  c.addi a5, 1
  place window, 30
  c.mv a4, a5
  c.addi s4, 1
  j join

  # The other ends sit in the next I-cache line, so the window's set holds
  # little besides its own lines
  .balign 64
end_first:
  c.addi s2, 1
  j join

end_second:
  c.addi s3, 1

join:
  addi s0, s0, -1
  bnez s0, head

  # every pass took one end, and the warm-up passes the last
  add t0, s2, s3
  add t0, t0, s4
  li t1, PASSES
  sub t0, t0, t1
  sub t1, s5, t1
  li t2, WARMUP
  sub t2, s4, t2
  slti t2, t2, 0
  or a0, t0, t1
  or a0, a0, t2
  snez a0, a0
  ret
