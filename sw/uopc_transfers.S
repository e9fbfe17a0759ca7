#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 1000
#define WARMUP 8

  .globl main
main:
  li s0, PASSES
  li s1, 1
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  j head

  # The first WARMUP passes run the window to its end, so its longest block
  # is decoded and filled first. After that the passes take the last branch
  # of the window's first line and run to the window end in turn. The
  # selector is formed without branches, so the jump is the head block's
  # only transfer.
  .balign 64
head:
  addi s6, s6, 1
  andi a3, s6, 1
  slti t2, s6, WARMUP + 1
  or a3, a3, t2
  j window

  # ONE WINDOW, TWO ENDS
  # The branches on s1 are never taken. With OTHERS 3 the branch on a3 is the
  # third transfer in micro-op slots 0 to 7, with OTHERS 2 the second.
  .balign 64
window:
  c.addi s5, 1
#if OTHERS == 3
  c.beqz s1, never
#else
  c.addi a2, 1
#endif
  wide addi a0, a0, 1
  c.beqz s1, never
  wide add a1, a1, a0
  c.beqz a3, end_taken
  wide xor a2, a1, s5
  wide slli a4, a2, 3
  wide add a5, a5, a4
  c.addi a5, 1
  place window, 30
  c.mv a4, a5
  c.addi s4, 1
  j join

  # The taken end sits in the next I-cache line, so the window's set holds
  # little besides its own lines
  .balign 64
end_taken:
  c.addi s3, 1

join:
  addi s0, s0, -1
  bnez s0, head

  # every pass took one end, and the warm-up passes the window end
  add t0, s3, s4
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

never:
  li a0, 1
  ret
