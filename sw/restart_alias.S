#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 400

/* HALF 0 puts both blocks in the lower window of their line, HALF 1 in the upper one. */
#define OFFSET (0x1e + 0x20 * HALF)

  .globl main
main:
  mv s5, ra
  li s0, PASSES
  li s1, 0x2545f491
  li s2, 0
pass:
  jal single_ret
  j dispatch
next:
  addi s0, s0, -1
  bnez s0, pass
  mv ra, s5
  li a0, 0
  ret

  # RETURN AT HALFWORD 15
  # The call starts a block at the ret, so the BTB entry of that start gets a
  # taken slot at 15. The region is 128 KiB aligned, so bit 16 of the
  # address is clear.
  .balign 0x20000
ret_line:
  .rept OFFSET / 2
  c.nop
  .endr
single_ret:
  ret

  # RESTART AT HALFWORD 15
  # The restart target is 0x10040 above the ret. Bits 24 to 15 grow by 2 and
  # bit 6 is set, so the BTB set and tag of the two starts are equal
  # (Prediction, Branch target buffer), and the restart block reads the
  # ret's slot at 15 in front of its 32-bit add. The xorshift bit makes the
  # branch to it mispredict on about half of the passes.
  .balign 0x10000
dispatch:
  xorshift s1, t0
  andi t1, s1, 1
  bnez t1, restart
  j next

  .balign 64
  .rept OFFSET / 2
  c.nop
  .endr
restart:
  wide add s2, s2, s1
  j next
