#include "common.h"

  .text
  .option norelax

.macro expect reg, value, code
  li t6, \value
  li s11, \code
  bne \reg, t6, amo_fail
.endm

  .globl main
main:
  la s0, words
  la s1, doubles

  # EVERY OPERATION, WORD AND DOUBLE
  li a2, 5
  amoswap.w a0, a2, (s0)
  expect a0, 100, 1
  amoadd.w a0, a2, (s0)
  expect a0, 5, 2
  li a2, 0x0c
  amoxor.w a0, a2, (s0)
  expect a0, 10, 3
  li a2, 0x0e
  amoand.w a0, a2, (s0)
  expect a0, 6, 4
  li a2, 0x30
  amoor.w a0, a2, (s0)
  expect a0, 6, 5
  li a2, -7
  amomin.w a0, a2, (s0)
  expect a0, 0x36, 6
  li a2, 3
  amomax.w a0, a2, (s0)
  expect a0, -7, 7
  li a2, 2
  amominu.w a0, a2, (s0)
  expect a0, 3, 8
  li a2, -1
  amomaxu.w a0, a2, (s0)
  expect a0, 2, 9
  lw a0, 0(s0)
  expect a0, -1, 10

  li a2, 0x100000000
  amoadd.d a0, a2, (s1)
  expect a0, 200, 11
  amoswap.d.aqrl a0, a2, (s1)
  expect a0, 0x100000000 + 200, 12
  amomaxu.d.aq a0, zero, (s1)
  expect a0, 0x100000000, 13

  # SOURCE AND DESTINATION SHARED
  # Both halves must read rs2 and the address before rd is written.
  li a0, 7
  addi a3, s0, 4
  amoswap.w a0, a0, (a3)
  expect a0, 300, 14
  lw a1, 4(s0)
  expect a1, 7, 15
  addi a1, s1, 8
  li a2, 1
  amoadd.d a1, a2, (a1)
  expect a1, 400, 16
  ld a1, 8(s1)
  expect a1, 401, 17
  addi a3, s0, 8
  amoadd.w zero, a2, (a3)
  lw a1, 8(s0)
  expect a1, 501, 18

  # A RUN WIDER THAN THE LANES
  # Six AMOs give 12 micro-ops in one decode group.
  li a2, 1
  addi a3, s0, 12
  .balign 32
  amoadd.w t0, a2, (a3)
  amoadd.w t1, a2, (a3)
  amoadd.w t2, a2, (a3)
  amoadd.w t3, a2, (a3)
  amoadd.w t4, a2, (a3)
  amoadd.w t5, a2, (a3)
  lw a1, 12(s0)
  expect a1, 6, 19
  expect t5, 5, 20

  # AT A WINDOW END, BEFORE A TAKEN BRANCH
  # The AMO is the last instruction of its window, then of a taken block.
  li s2, 3
  li a2, 2
  addi a3, s0, 16
  .balign 32
amo_window:
  .option push
  .option norvc
  .rept 7
    addi zero, zero, 0
  .endr
  amoadd.w t0, a2, (a3)
  addi s2, s2, -1
  amoor.w zero, a2, (a3)
  bnez s2, amo_window
  .option pop
  lw a1, 16(s0)
  expect a1, 10, 21

  # COMPRESSED NEIGHBOURS
  li a2, 3
  addi a3, s0, 20
  c.li a4, 1
  amoadd.w t0, a2, (a3)
  c.addi a4, 1
  amoadd.w t0, a2, (a3)
  c.add a4, a4
  lw a1, 20(s0)
  expect a1, 6, 22
  expect a4, 4, 23

  # LR AND SC
  addi a3, s1, 16
  li s2, 10
1:
  lr.d t0, (a3)
  addi t0, t0, 3
  sc.d t1, t0, (a3)
  bnez t1, 1b
  addi s2, s2, -1
  bnez s2, 1b
  ld a1, 16(s1)
  expect a1, 30, 24

  li a0, 0
  ret

amo_fail:
  mv a0, s11
  ret

  .data
  .balign 8
words:
  .word 100, 300, 500, 0, 0, 0
doubles:
  .dword 200, 400, 0
