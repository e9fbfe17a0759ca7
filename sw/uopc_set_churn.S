#include "common.h"

  .text
  .option norelax
  .option rvc

#define ROUNDS 4
#define POOL 12
#define SET_OFFSET 0x4c0
#define POOL_PASS 184

  .globl main
main:
  mv s4, ra
  li s0, ROUNDS * 16 * POOL
  la s1, pool_first
  li a2, 0
  li a3, 0
  li a4, 0
  j hot

  # HOT LOOP
  # Five short blocks in one line, so every lookup of the loop reads micro-op
  # cache set 19. Each pass calls the next pool page at the next entry, which
  # misses the I-cache, evicts a pool line from the same set and fills one or
  # two new blocks into micro-op cache set 19 while the loop's blocks hit.
  .balign 4096
hot_page:
  place hot_page, SET_OFFSET
hot:
  c.addi s0, -1
  wide slli t0, a2, 12
  c.add t0, s1
  c.j hot_call

  place hot_page, SET_OFFSET + 0x12
hot_call:
  c.add t0, a3
  c.jalr t0
  c.addi a2, 1
  wide sltiu a5, a2, POOL
  c.nop

  # The negate straddles the window end, so the block behind it starts at
  # halfword 1 of the next window.
  place hot_page, SET_OFFSET + 30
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
  # An entry at halfword h runs 15 - h additions in the first window and 4 in
  # the second, 184 over the 16 entries of a page
  li t0, ROUNDS * POOL * POOL_PASS
  sub a0, a4, t0
  snez a0, a0
  mv ra, s4
  ret

  # POOL
  # Page k holds a routine at the loop's page offset, entered at any halfword
  # of its first window, so every call looks up a key it has not used since
  # its line left the I-cache. The jump at the window end is new to the BTB
  # at every entry of the first round, so predecode redirects early.
.macro pool_routine
  place hot_page, chunk * 0x1000 + SET_OFFSET
  .rept 15
  c.addi a4, 1
  .endr
  c.j 1f
  c.addi a4, 7
1:
  .rept 4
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
