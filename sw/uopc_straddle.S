#include "common.h"

  .text
  .option norelax
  .option rvc

#define ROUNDS 48
#define EVICTORS 16

  # Lines of the pair page, and the I-cache sets that the evictors fill
#define PAIR_ONE 0x100
#define SPILL_ONE 0x140
#define PAIR_TWO 0x200
#define EVICT_ONE (0x1000 + SPILL_ONE)
#define EVICT_TWO (0x1000 + PAIR_TWO)

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, ROUNDS
  li s3, 0
  li s4, 0
  j round

  .balign 4096
pair_page:
round:
  call pair_page + EVICT_ONE
  call pair_one
  call pair_page + EVICT_TWO
  call pair_two
  addi s0, s0, -1
  bnez s0, round

  # pair one adds 15 and pair two 7 a round, each evictor chunk 1
  li t0, 22 * ROUNDS
  li t1, 2 * EVICTORS * ROUNDS
  sub t0, s3, t0
  sub t1, s4, t1
  or a0, t0, t1
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  # PAIR ONE, CACHE TO DECODE
  # The first window lies inside its line, so it stays cached. The second window's
  # last instruction spills into the next line, whose eviction drops the second
  # window from the micro-op cache.
  place pair_page, PAIR_ONE
pair_one:
  c.addi s3, 1
  wide add t1, a0, a1
  c.mv a2, t1
  wide xori t2, a2, 0x5a
  c.slli a2, 2
  wide sh1add t3, t2, a2
  c.add a3, t3
  wide andi a3, a3, 255
  c.srli a3, 1
  c.xor a2, a3
  c.nop
  place pair_page, PAIR_ONE + 30
  wide addi s3, s3, 2

  c.mv a4, a2
  wide or a5, a4, a3
  c.addi a5, -3
  wide slli a5, a5, 3
  c.add a4, a5
  wide sub a4, a4, a1
  c.andi a4, 15
  wide xor a0, a0, a4
  c.nop
  c.nop
  place pair_page, PAIR_ONE + 62
  wide addi s3, s3, 4

  c.addi s3, 8
  c.mv a1, a4
  ret

  # PAIR TWO, DECODE TO CACHE
  # The first window straddles the line end, so evicting its own line drops it
  # while the second window, which reads only the next line, stays cached.
  place pair_page, PAIR_TWO + 32
pair_two:
  c.addi s3, 1
  wide xor t1, a0, a2
  c.mv a3, t1
  c.slli a3, 1
  wide add t2, a3, a1
  c.sub a3, a2
  wide orn t3, t2, a3
  c.and a3, a2
  wide srli t4, t3, 4
  c.addw a3, a2
  c.nop
  place pair_page, PAIR_TWO + 62
  wide addi s3, s3, 2

  c.addi s3, 4
  wide xor a2, a2, t4
  c.mv a5, a3
  wide andi a5, a5, 63
  ret

  # EVICTORS
  # Chunk k sits at the same page offset as its victim line, k pages higher. Each
  # round runs every chunk of a set, so the victim line leaves the I-cache.
.macro evictor_chunk offset
  place pair_page, chunk * 0x1000 + \offset
  c.addi s4, 1
  .if chunk < EVICTORS
  wide j pair_page + (chunk + 1) * 0x1000 + \offset
  .else
  ret
  .endif
.endm

  .set chunk, 1
  .rept EVICTORS
  evictor_chunk SPILL_ONE
  evictor_chunk PAIR_TWO
  .set chunk, chunk + 1
  .endr
