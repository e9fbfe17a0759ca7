#include "common.h"

  .text
  .option norelax
  .option norvc
  .altmacro

.macro body position
  addi s3, s3, 1
  .if (\position % 4) == 0
    add t1, t1, s3
    xor t2, t2, t1
    sh1add t3, t1, t2
    slli t4, t3, 3
    andn t5, t4, t1
  .elseif (\position % 4) == 1
    sub t1, t1, s3
    or t2, t2, t1
    srli t3, t2, 2
    bseti t4, t3, 17
    sh2add t5, t4, t1
  .elseif (\position % 4) == 2
    ld t1, 0(sp)
    addi t2, t1, 7
    rol t3, t2, t1
    and t4, t3, t2
    xnor t5, t4, t1
  .else
    sd t5, 8(sp)
    addw t1, t1, t2
    sraiw t2, t1, 1
    max t3, t2, t1
    minu t4, t3, t2
  .endif
.endm

.macro block position
  .if \position == BLOCKS - 1
    body \position
    addi s0, s0, -1
    bnez s0, window_base + 32 * (STRIDE - 1)
  .else
    body \position
    xori t6, t5, \position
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
  li s0, ITERATIONS
  li s2, 1
  li s3, 0
  addi sp, sp, -16
  sd zero, 0(sp)
  sd zero, 8(sp)
  j window_base + 32 * (STRIDE - 1)

  # Block i jumps to block i + STRIDE, and the last block falls into the exit.
  .balign 32
window_base:
  blocks 0, %(BLOCKS - 1)

  # every block ran once per iteration
  addi sp, sp, 16
  li t0, BLOCKS * ITERATIONS
  sub a0, s3, t0
  snez a0, a0
  ret
