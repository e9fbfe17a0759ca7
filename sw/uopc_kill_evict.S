#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 300
#define CALLS 6
#define CHUNKS 10
#define CHUNK_OFFSET 0x340
#define ALT_OFFSET 0x394

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s2, 0x2545f4914f6cdd1d
  li s3, 0
  li s5, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  la s6, chunk_table

  # PASSES
  # Each call goes through the table to a chunk chosen by the top five bits
  # of a fresh random word, so most calls mispredict their target, and the
  # low bits steer the branches inside the chunk.
pass:
  .rept CALLS
  xorshift s2, t0
  mv s1, s2
  srli t1, s2, 59
  slli t1, t1, 3
  add t1, t1, s6
  ld t1, 0(t1)
  jalr t1
  addi s3, s3, 1
  .endr
  addi s0, s0, -1
  bnez s0, pass

  # CHECK
  # Every branch site counts itself in a3 and its outcome in a4 or a5, and
  # every chunk counts its own visit in s5.
  li t0, PASSES * CALLS
  sub t1, s3, t0
  sub t2, s5, t0
  add t3, a4, a5
  sub t3, t3, a3
  or a0, t1, t2
  or a0, a0, t3
  snez a0, a0
  mv ra, s4
  ret

  # CHUNKS
  # Chunk p sits at CHUNK_OFFSET of page p (I-cache set 13), and its last
  # instruction spills into the line at 0x380 of the same page (set 14), so
  # both sets hold eleven lines of the loop and every pass evicts some of
  # them. The lower window ends in an add that straddles into the upper one,
  # so the upper window's sequential block starts at halfword 1. The branch
  # of the lower window follows the pass parity, the others random bits. The
  # upper window's branch goes to the line at 0x380 of the page below, in
  # the set after the chunk, where the spilled add of another chunk lies.
  # Branch targets are given as addresses, because a branch to a label
  # ahead is sized only after the place that follows it.
.macro chunk
  place lines, page * 0x1000 + CHUNK_OFFSET
  c.addi s5, 1
  c.addi a3, 1
  wide andi a0, s0, 1
  c.bnez a0, lines + page * 0x1000 + CHUNK_OFFSET + 0xe
  c.addi a4, 1
  c.j lines + page * 0x1000 + CHUNK_OFFSET + 0x10
  c.addi a5, 1
  .rept 7
  c.addi a2, 1
  .endr
  place lines, page * 0x1000 + CHUNK_OFFSET + 0x1e
  wide add a2, a2, a3
  c.addi a3, 1
  wide andi a0, s1, 1
  c.srli s1, 1
  wide bnez a0, lines + (page - 1) * 0x1000 + ALT_OFFSET
  c.addi a4, 1
  .rept 7
  c.addi a2, 1
  .endr
  place lines, page * 0x1000 + CHUNK_OFFSET + 0x3e
  wide add a2, a2, a4
  c.addi a3, 1
  wide andi a0, s1, 1
  c.srli s1, 1
  c.bnez a0, lines + page * 0x1000 + CHUNK_OFFSET + 0x50
  c.addi a4, 1
  ret
  c.addi a5, 1
  ret
.endm

  .balign 4096
lines:
  .set page, 0
  .rept CHUNKS + 1
  .if page > 0
  chunk
  .endif
  place lines, page * 0x1000 + ALT_OFFSET
  c.addi a5, 1
  ret
  .set page, page + 1
  .endr

  # CHUNK TABLE
  .section .data
  .balign 8
chunk_table:
  .set index, 0
  .rept 32
  .dword lines + (index % CHUNKS + 1) * 0x1000 + CHUNK_OFFSET
  .set index, index + 1
  .endr
