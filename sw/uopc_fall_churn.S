#include "common.h"

  .text
  .option norelax
  .option rvc

#define ROUNDS 8
#define POOL 4
#define SET_OFFSET 0x4c0
#define LOOP_OFFSET 0xa40
#define POOL_PASS 200

  .globl main
main:
  mv s4, ra
  li s0, ROUNDS * 16 * POOL
  la s1, pool_first
  li a2, 0
  li a3, 0
  li a4, 0
  j hot

  # CALLING LOOP
  # Each pass enters the next pool page at the next halfword of its first
  # window. That block is new or was replaced, so it misses and is filled
  # into micro-op cache set 19, while the block of the second window that it
  # falls into is the same on every call to the page and can hit. A hit
  # behind a miss waits for the predecode report while the fill of the
  # missed block writes the same set.
  .balign 4096
hot_page:
  place hot_page, LOOP_OFFSET
hot:
  c.addi s0, -1
  wide slli t0, a2, 12
  c.add t0, s1
  c.add t0, a3
  c.jalr t0
  c.addi a2, 1
  wide sltiu a5, a2, POOL
  wide neg a5, a5
  c.and a2, a5
  c.bnez a2, hot_next
  c.addi a3, 2
  c.andi a3, 31
hot_next:
  c.bnez s0, hot
  c.j hot_done

  .balign 64
hot_done:
  # An entry at halfword h runs 16 - h additions in the first window and 4 in
  # the second, 200 over the 16 entries of a page
  li t0, ROUNDS * POOL * POOL_PASS
  sub a0, a4, t0
  snez a0, a0
  mv ra, s4
  ret

  # POOL
.macro pool_routine
  place hot_page, chunk * 0x1000 + SET_OFFSET
  .rept 20
  c.addi a4, 1
  .endr
  c.jr ra
.endm

  .set chunk, 1
  place hot_page, 0x1000 + SET_OFFSET
pool_first:
  .rept POOL
  pool_routine
  .set chunk, chunk + 1
  .endr
