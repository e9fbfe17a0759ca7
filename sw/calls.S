#include "common.h"

  .text
  .option norelax

#define CALLS 160

  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)

  # RECURSION
  # depth d = 1 + (x mod 64) with x stepped by a 16-bit LCG. s1 sums rec(d), s2 sums d(d+1)/2.
  li s0, CALLS
  li s1, 0
  li s2, 0
  li s3, 12345
1:
  li t0, 25173
  mul s3, s3, t0
  li t0, 13849
  add s3, s3, t0
  li t0, 0xffff
  and s3, s3, t0
  srli a0, s3, 5
  andi a0, a0, 63
  addi a0, a0, 1
  addi t1, a0, 1
  mul t1, t1, a0
  srli t1, t1, 1
  add s2, s2, t1
  call rec
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  li s11, 1
  bne s1, s2, calls_fail

  # MUTUAL RECURSION
  li a0, 45
  li a1, 0
  call ping
  li t0, 45 * 46 / 2
  li s11, 2
  bne a1, t0, calls_fail

  # ALTERNATE LINK AND RVC CALLS
  li a1, 0
  jal t0, leaf_t0
  jal t0, leaf_t0
  la a5, leaf_ra
  c.jalr a5
  c.jalr a5
  li t0, 2 * 3 + 2 * 5
  li s11, 3
  bne a1, t0, calls_fail

  # COROUTINE SWAP
  # jalr t0, 0(ra) and jalr ra, 0(t0) pop one link register and push the other.
  li a1, 0
  li a2, 4
  call coroutine
2:
  addi a1, a1, 100
  addi a2, a2, -1
  beqz a2, 3f
  jalr ra, 0(t0)
  j 2b
3:
  li t0, 4 * 100 + 4 * 1
  li s11, 4
  bne a1, t0, calls_fail

  li a0, 0
  j calls_end
calls_fail:
  mv a0, s11
calls_end:
  ld ra, 0(sp)
  ld s0, 8(sp)
  addi sp, sp, 32
  ret

  # rec(n) = n + rec(n - 1), rec(0) = 0
rec:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 0(sp)
  sd a0, 8(sp)
  addi a0, a0, -1
  call rec
  ld t0, 8(sp)
  add a0, a0, t0
  ld ra, 0(sp)
  addi sp, sp, 16
1:
  ret

  # ping and pong alternate
ping:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 0(sp)
  add a1, a1, a0
  addi a0, a0, -1
  call pong
  ld ra, 0(sp)
  addi sp, sp, 16
1:
  ret

pong:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 0(sp)
  add a1, a1, a0
  addi a0, a0, -1
  call ping
  ld ra, 0(sp)
  addi sp, sp, 16
1:
  ret

leaf_t0:
  addi a1, a1, 3
  jr t0

leaf_ra:
  addi a1, a1, 5
  c.jr ra

  # yields after each step
coroutine:
  addi a1, a1, 1
  jalr t0, 0(ra)
  j coroutine
