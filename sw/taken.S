#include "common.h"

  .text
  .option norelax
  .option norvc
  .altmacro

#ifndef WARMUP
#define WARMUP 0
#endif

/* Every block ends in a taken transfer, so a block holds SIZE micro-ops and
   the last block spends two of them on the iteration count. */
.macro filler position, count
  .if \count > 0
    .if (\position % 3) == 0
      xor t1, t1, s3
    .elseif (\position % 3) == 1
      sh1add t2, t1, t2
    .else
      add t3, t3, t2
    .endif
    filler %(\position + 1), %(\count - 1)
  .endif
.endm

.macro block position
  addi s3, s3, 1
  .if \position == BLOCKS - 1
    filler \position, %(SIZE - 3)
    addi s0, s0, -1
    bnez s0, window_base + 32 * (STRIDE - 1)
    jr s5
  .else
    filler \position, %(SIZE - 2)
    .if (\position % 3) == 0
      j window_base + 32 * ((\position + STRIDE) % BLOCKS)
    .elseif (\position % 3) == 1
      beq s2, s2, window_base + 32 * ((\position + STRIDE) % BLOCKS)
    .else
      bne s2, zero, window_base + 32 * ((\position + STRIDE) % BLOCKS)
    .endif
  .endif
  place window_base, 32 * (\position + 1)
.endm

.macro blocks from, to
  block \from
  .if \to - \from
    blocks %(\from + 1), \to
  .endif
.endm

  .globl main
main:
  li s2, 1
  li s3, 0
#if WARMUP
  li s0, WARMUP
  la s5, measured
  j window_base + 32 * (STRIDE - 1)

  # The measured passes refill every line of the loop
measured:
  fence.i
#endif
  li s0, ITERATIONS
  la s5, check
  j window_base + 32 * (STRIDE - 1)

  # Block i jumps to block i + STRIDE, and the last block falls into the exit.
  .balign 32
window_base:
  blocks 0, %(BLOCKS - 1)

  # every block ran once per iteration
check:
  li t0, BLOCKS * (ITERATIONS + WARMUP)
  sub a0, s3, t0
  snez a0, a0
  ret
