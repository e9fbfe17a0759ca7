#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 1200
#define EVICTORS 10
#define SET_OFFSET 0x700

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li a2, 0
  li a3, 0
  li a4, 0
  j hot

  # HOT LOOP
  # The loop's blocks share one line and micro-op cache set 28. Every fourth
  # pass calls a chain of evictors at the same page offset, so the I-cache
  # evicts the loop's own line while the blocks behind the return are looked
  # up and wait behind the chain's misses.
  .balign 4096
hot_page:
  place hot_page, SET_OFFSET
hot_evict:
  wide call evict_first
  c.addi a3, 1
  c.j hot_work

hot:
  c.addi s0, -1
  c.addi a2, 3
  c.andi a2, 3
  c.beqz a2, hot_evict
hot_work:
  c.addi a3, 2
  c.mv a5, a3
  c.slli a5, 1
  c.xor a5, a3
  c.andi a5, 7

  # The add straddles the window end, so the next block skips a halfword.
  place hot_page, SET_OFFSET + 30
  wide add a3, a3, a5
  c.sub a3, a5
  c.beqz a2, hot_tail
  c.addi a3, -1
  c.addi a3, 1
hot_tail:
  c.bnez s0, hot
  c.j hot_done

  .balign 64
hot_done:
  # one pass in four runs the chain, adding 1 to a3 and EVICTORS to a4,
  # and every pass adds 2 to a3
  li t0, PASSES / 4 * EVICTORS
  li t1, PASSES / 4 + 2 * PASSES
  sub t0, a4, t0
  sub t1, a3, t1
  or a0, t0, t1
  snez a0, a0
  mv ra, s4
  ret

  # EVICTORS
  # Chunk k sits at the loop's page offset, k pages higher, so the chain
  # fills the set past its eight ways.
.macro evictor_chunk
  place hot_page, chunk * 0x1000 + SET_OFFSET
  c.addi a4, 1
  .if chunk < EVICTORS
  wide j hot_page + (chunk + 1) * 0x1000 + SET_OFFSET
  .else
  ret
  .endif
.endm

  .set chunk, 1
  place hot_page, 0x1000 + SET_OFFSET
evict_first:
  .rept EVICTORS
  evictor_chunk
  .set chunk, chunk + 1
  .endr
