#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 300
#define DELAY 64

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s2, 0
  li s5, 0

  # PASSES
  # Eight lines of the window's I-cache set that the set does not hold miss
  # one after the other with no other access to the set between them. Each
  # of their writes takes the pseudo-LRU victim and touches it, so the
  # eight writes go to the eight ways and the window's line is evicted.
  # The two groups of eight take turns, so each group is gone again when
  # its turn comes. The loop holds both turns, so no branch chooses a group.
  # Every step is entered by an mret, which retires after the step before
  # it, so the window's own line write never falls among the eight.
pass:
  call sweep_0
  call sweep_1
  call sweep_2
  call sweep_3
  call sweep_4
  call sweep_5
  call sweep_6
  call sweep_7
  la t6, even_back
  la t5, window
  j enter
even_back:
  la t5, odd_sweep
  j enter
odd_sweep:
  call sweep_8
  call sweep_9
  call sweep_10
  call sweep_11
  call sweep_12
  call sweep_13
  call sweep_14
  call sweep_15
  la t6, odd_back
  la t5, window
  j enter
odd_back:
  addi s0, s0, -2
  beqz s0, check
  la t5, pass
  j enter

  # The mret comes after a delay, so no block of the window is looked up
  # before its line is evicted. No predicted path reaches the window, and
  # the path fetched past the mret stops at a jump to itself.
enter:
  li t1, DELAY
1:
  addi t1, t1, -1
  bnez t1, 1b
  li t0, MSTATUS_MPP_MASK
  csrs mstatus, t0
  csrw mepc, t5
  mret
  j .

  # CHECK
check:
  li t0, PASSES * 10
  sub t0, s2, t0
  li t1, PASSES * 7
  sub t1, s5, t1
  or a0, t0, t1
  snez a0, a0
  mv ra, s4
  ret

  # WINDOW
  # Page offset 0xc00, I-cache set 48
  .balign 4096
lines:
  place lines, 0xc00
window:
  .rept 4
  c.addi s2, 2
  wide addi s5, s5, 1
  c.addi s2, 1
  .endr
  .rept 3
  c.addi s2, 1
  c.addi s2, 1
  wide addi s5, s5, 1
  .endr
  wide addi s2, s2, -8
  jr t6

  # SWEEP LINES
  # The same page offset on sixteen other pages
  place lines, 0x1c00
sweep_0:
  ret
  place lines, 0x2c00
sweep_1:
  ret
  place lines, 0x3c00
sweep_2:
  ret
  place lines, 0x4c00
sweep_3:
  ret
  place lines, 0x5c00
sweep_4:
  ret
  place lines, 0x6c00
sweep_5:
  ret
  place lines, 0x7c00
sweep_6:
  ret
  place lines, 0x8c00
sweep_7:
  ret
  place lines, 0x9c00
sweep_8:
  ret
  place lines, 0xac00
sweep_9:
  ret
  place lines, 0xbc00
sweep_10:
  ret
  place lines, 0xcc00
sweep_11:
  ret
  place lines, 0xdc00
sweep_12:
  ret
  place lines, 0xec00
sweep_13:
  ret
  place lines, 0xfc00
sweep_14:
  ret
  place lines, 0x10c00
sweep_15:
  ret
