#include "common.h"

  .text
  .option norelax
  .option rvc
  .altmacro

#define BLOCKS 16
#define STRIDE 5
#define ITERATIONS 1200

.macro short_ops count
  c.addi s3, 1
  .if \count > 1
    c.mv a0, a1
  .endif
  .if \count > 2
    c.add a1, a2
  .endif
  .if \count > 3
    c.xor a2, a0
  .endif
  .if \count > 4
    c.slli a3, 1
  .endif
  .if \count > 5
    c.srli a4, 3
  .endif
  .if \count > 6
    c.and a5, a1
  .endif
  .if \count > 7
    c.addiw a0, -2
  .endif
.endm

.macro wide_ops count
  wide add t1, a0, a1
  .if \count > 1
    wide sh1add t2, t1, a2
  .endif
  .if \count > 2
    wide xori t3, t2, 0x55
  .endif
  .if \count > 3
    wide orn t4, t3, a3
  .endif
  .if \count > 4
    wide srliw t5, t4, 3
  .endif
  .if \count > 5
    wide bclri t6, t5, 4
  .endif
.endm

.macro block position
  .if \position == BLOCKS - 1
    short_ops 7
    c.addi s0, -1
    wide_ops 3
    wide bnez s0, window_base + 32 * (STRIDE - 1)
  .elseif (\position % 4) == 0
    short_ops 2
    wide_ops 6
    wide beq s2, s2, window_base + 32 * ((\position + STRIDE) % BLOCKS)
  .elseif (\position % 4) == 1
    short_ops 3
    wide_ops 6
    c.j window_base + 32 * ((\position + STRIDE) % BLOCKS)
  .elseif (\position % 4) == 2
    short_ops 6
    wide_ops 4
    wide j window_base + 32 * ((\position + STRIDE) % BLOCKS)
  .else
    short_ops 7
    wide_ops 4
    c.j window_base + 32 * ((\position + STRIDE) % BLOCKS)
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
  j window_base + 32 * (STRIDE - 1)

  .balign 32
window_base:
  blocks 0, %(BLOCKS - 1)

  # every block ran once per iteration
  li t0, BLOCKS * ITERATIONS
  sub a0, s3, t0
  snez a0, a0
  ret
