#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 400
#define SITES 8
#define SITE_OFFSET 0x400

/* addi t5, t1, 233 ends at halfword 0 of the next window with 0x0e93, which
   is also the first half of addi t4, t1, 225. That one ends with 0x0e13, the
   first half of addi t3, a0, 120, which ends with 0x0785 (c.addi a5, 1). */
#define STRADDLE_LOW 0x0f13
#define OVERLAP_0 0x0e93
#define OVERLAP_1 0x0e13
#define OVERLAP_2 0x0785

#define UPPER (lines + site * 0x1040 + SITE_OFFSET + 0x20)

  .globl main
main:
  mv s4, ra
  li s2, 0
  li s5, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0

  # PASSES
  # Pass p counts the entries at halfword 0 or 2 of each upper window, the
  # only paths that run c.addi a5.
pass:
  addi s2, s2, 1
  andi t0, s2, 3
  addi t0, t0, -2
  seqz t0, t0
  andi t1, s2, 7
  addi t1, t1, -4
  seqz t1, t1
  add t0, t0, t1
  slli t0, t0, 3
  add s5, s5, t0
  .set site, 0
  .rept SITES
  call lines + site * 0x1040 + SITE_OFFSET
  .set site, site + 1
  .endr

  # A fence.i after passes 3 modulo 4 leaves the next passes without a
  # copy at halfword 0 until a pass enters there again.
  andi t0, s2, 3
  addi t0, t0, -3
  bnez t0, 1f
  fence.i
1:
  li t0, PASSES
  blt s2, t0, pass

  # CHECK
  sub a0, a5, s5
  snez a0, a0
  mv ra, s4
  ret

  # SITES
  # Site k sits on page k at I-cache set 16 + k. Its lower window ends in
  # an addi that straddles into the upper one, so the upper window's
  # sequential block starts at halfword 1 with a 32-bit addi. Odd passes
  # branch to halfword 6, passes 2 modulo 4 to halfword 0, where the
  # same bytes decode as another addi and a c.addi, and passes 4 modulo 8
  # to that c.addi at halfword 2, which is inside the addi of the
  # sequential path. A branch in the window skips to halfword 12 on passes
  # 8 to 15 modulo 16. The window ends in the same straddling addi, so its
  # block spills into the next line, whose lower window begins with the
  # same three halfwords and returns. Every target is given as an address,
  # because a branch to a label ahead is sized only after the place that
  # follows it.
.macro site_lines
  place lines, site * 0x1040 + SITE_OFFSET
  wide andi t0, s2, 1
  wide bnez t0, UPPER + 12
  wide andi t0, s2, 2
  wide bnez t0, UPPER
  wide andi t0, s2, 4
  wide bnez t0, UPPER + 4
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  .hword STRADDLE_LOW
  .hword OVERLAP_0, OVERLAP_1, OVERLAP_2
  c.addi a3, 1
  c.addi a3, 1
  c.addi a3, 1
  c.addi a4, 1
  wide andi a1, s2, 8
  c.bnez a1, UPPER + 24
  c.addi a4, 1
  c.addi a4, 1
  c.addi a3, 1
  c.addi a3, 1
  c.addi a3, 1
  .hword STRADDLE_LOW
  .hword OVERLAP_0, OVERLAP_1, OVERLAP_2
  ret
.endm

  .balign 4096
lines:
  .set site, 0
  .rept SITES
  site_lines
  .set site, site + 1
  .endr
