#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 200

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s2, 0

  # PASSES
  # Every routine runs from halfword 0 of a lower window into the next
  # window, so once its blocks are cached the first block hits and the
  # block after it is looked up behind that hit.
pass:
  call split_lui
  call split_clui
  call fused_lui
  call fused_clui
  call straddle_lui
  call split_auipc
  call split_lui_line
  call fused_lui_line
  addi s0, s0, -1
  bnez s0, pass

  # CHECK
  # Each routine adds its pair's value once a pass.
  li t0, 0
  li t1, 0x12345678
  add t0, t0, t1
  li t1, 0x1f123
  add t0, t0, t1
  li t1, 0x2468a135
  add t0, t0, t1
  li t1, 0x1e246
  add t0, t0, t1
  li t1, 0x13579
  add t0, t0, t1
  li t1, 0x2233
  add t0, t0, t1
  li t1, 0x3456789a
  add t0, t0, t1
  li t1, PASSES
  mul t0, t0, t1
  sub a0, s2, t0
  snez a0, a0
  mv ra, s4
  ret

  # ROUTINES
  # The pairs end the lower window of a line or, in the last two routines,
  # the upper window. Only a pair whose second instruction starts in the
  # window of the first one is in one block and may fuse.
  .balign 4096
routines:
  place routines, 0x100
split_lui:
  .rept 7
  c.addi s3, 1
  .endr
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  wide lui a5, 0x12345
  wide addi a5, a5, 0x678
  wide add s2, s2, a5
  ret

  place routines, 0x140
split_clui:
  .rept 15
  c.addi s3, 1
  .endr
  c.lui a4, 0x1f
  wide addi a4, a4, 0x123
  wide add s2, s2, a4
  ret

  place routines, 0x180
fused_lui:
  .rept 13
  c.addi s3, 1
  .endr
  wide lui a3, 0x2468a
  wide addi a3, a3, 0x135
  wide add s2, s2, a3
  ret

  place routines, 0x1c0
fused_clui:
  .rept 14
  c.addi s3, 1
  .endr
  c.lui a2, 0x1e
  wide addi a2, a2, 0x246
  wide add s2, s2, a2
  ret

  place routines, 0x200
straddle_lui:
  .rept 15
  c.addi s3, 1
  .endr
  wide lui a1, 0x13
  wide addi a1, a1, 0x579
  wide add s2, s2, a1
  ret

  place routines, 0x240
split_auipc:
  .rept 14
  c.addi s3, 1
  .endr
  auipc t1, 0
  wide jalr t1, 8(t1)
  c.nop
  c.nop
  li t2, 0x2233
  add s2, s2, t2
  ret

  place routines, 0x280
split_lui_line:
  .rept 30
  c.addi s3, 1
  .endr
  wide lui a0, 0x34568
  wide addi a0, a0, -0x766
  wide add s2, s2, a0
  ret

  place routines, 0x300
fused_lui_line:
  .rept 29
  c.addi s3, 1
  .endr
  wide lui t3, 0x34568
  wide addi t3, t3, -0x766
  wide sub s2, s2, t3
  wide add s2, s2, a0
  ret
