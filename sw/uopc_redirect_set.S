#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 3000
#define SEED 0x2545f491
#define SET_OFFSET 0x300

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s1, SEED
  li s2, 0
  li s3, 0
  j top

  # BRANCHES ON RANDOM BITS
  # Bits 0 and 1 of a xorshift state pick one of four paths, every path block
  # sits in micro-op cache set 12, and most passes mispredict into one of them.
  .balign 4096
page:
  place page, SET_OFFSET - 0x40
top:
  xorshift s1, a5
  andi a0, s1, 1
  andi a1, s1, 2
  c.addi s0, -1
  bnez a0, path_b
  c.j path_a

  place page, SET_OFFSET
a_far:
  c.addi s2, 8
  c.j join
b_short:
  c.addi s2, 16
  c.j join
path_a:
  c.addi s2, 1
  c.bnez a1, a_far
  c.addi s2, 2
  c.j join

  place page, SET_OFFSET + 0x10
path_b:
  c.addi s3, 1
  c.beqz a1, b_short
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop

  # The add straddles the window end, so the block behind it starts at
  # halfword 1 of the next window.
  place page, SET_OFFSET + 30
  wide addi s3, s3, 2
  c.addi s3, 4
join:
  c.bnez s0, top
  c.j check

  # SECOND COUNT
  # The same states again, with the path sums formed without a branch
  .balign 64
check:
  li t0, PASSES
  li s1, SEED
  li t1, 0
  li t2, 0
check_loop:
  xorshift s1, a5
  andi a0, s1, 1
  srli a1, s1, 1
  andi a1, a1, 1
  # path a adds 3 + 6 * b1 to s2, path b adds 16 * (1 - b1) to s2 and
  # 1 + 6 * b1 to s3
  li a2, 6
  mul a2, a2, a1
  addi a3, a2, 3
  xori a4, a0, 1
  mul a3, a3, a4
  add t1, t1, a3
  xori a3, a1, 1
  slli a3, a3, 4
  mul a3, a3, a0
  add t1, t1, a3
  addi a3, a2, 1
  mul a3, a3, a0
  add t2, t2, a3
  addi t0, t0, -1
  bnez t0, check_loop

  sub t1, t1, s2
  sub t2, t2, s3
  or a0, t1, t2
  snez a0, a0
  mv ra, s4
  ret
