#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 300
#define SET_OFFSET 0x5c0

  .globl main
main:
  mv s4, ra
  li s0, 0
  li s5, 0
  li s6, 0
  la s3, site_word
  li s7, ENCODE_ADDI(10, 10, 0)
  j hot

  # HOT LOOP
  # The routine and the calls around the store sit in micro-op cache set 23.
  # Three calls before the patch hit the routine's copy, and the fetch behind
  # the fence.i has already looked up the stale copy when the flush comes.
  # Pass p returns 3 * (p - 1) and then 3 * p.
  .balign 4096
hot_page:
  place hot_page, SET_OFFSET
hot:
  li a0, 0
  call site
  li a0, 0
  call site
  li a0, 0
  call site
  c.addi s0, 1
  wide slli t1, s0, 20
  wide or t1, t1, s7
  wide sw t1, 0(s3)
  fence.i
  li a0, 0
  call site
  li a0, 0
  call site
  li a0, 0
  call site
  li t0, PASSES
  blt s0, t0, hot

  # six calls a pass, and 3 * (2p - 1) summed over the passes
  li t0, 6 * PASSES
  li t1, 3 * PASSES * PASSES
  sub t0, s6, t0
  sub t1, s5, t1
  or a0, t0, t1
  snez a0, a0
  mv ra, s4
  ret

  # PATCHED ROUTINE
  place hot_page, 0x1000 + SET_OFFSET
site:
site_word:
  wide addi a0, a0, 0
  c.addi s6, 1
  c.add s5, a0
  ret
