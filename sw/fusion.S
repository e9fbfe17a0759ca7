#include "common.h"

  .text
  .option norelax
  .option norvc

.macro expect reg, value, code
  li t6, \value
  li s11, \code
  bne \reg, t6, fusion_fail
.endm

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  # LUI AND ADDI
  lui a0, 0x12345
  addi a0, a0, 0x678
  expect a0, 0x12345678, 1

  lui a1, 0x80000
  addi a1, a1, -1
  expect a1, 0xffffffff7fffffff, 2

  # different rd
  lui a2, 0x1
  addi a3, a2, 1
  expect a2, 0x1000, 3
  expect a3, 0x1001, 4

  # same rd, rs1 of the addi is another register
  li a5, 100
  lui a4, 0x2
  addi a4, a5, 3
  expect a4, 103, 5

  # addiw is not part of the pair
  lui a6, 0x3
  addiw a6, a6, 4
  expect a6, 0x3004, 6

  # compressed forms
  .option push
  .option rvc
  c.lui a0, 1
  c.addi a0, 5
  .option pop
  expect a0, 0x1005, 7

  # a branch lands on the addi, so only the addi runs
  li s2, 0x40
  li t0, 2
1:
  addi t0, t0, -1
  beqz t0, 2f
  lui s2, 0x7
2:
  addi s2, s2, 1
  bnez t0, 1b
  expect s2, 0x7002, 8

  # AUIPC AND JALR
  li s3, 0
  call add_ten
  expect s3, 10, 9

  # different rd, the auipc writes t1 and the jalr writes ra
3:
  auipc t1, %pcrel_hi(add_ten)
  jalr ra, %pcrel_lo(3b)(t1)
  expect s3, 20, 10
  la t2, 3b
  sub t2, t1, t2
  la t3, add_ten
  la t4, 3b
  sub t3, t3, t4
  li t4, 0x800
  add t3, t3, t4
  srli t3, t3, 12
  slli t3, t3, 12
  bne t2, t3, 4f

  # same rd, rs1 of the jalr is another register
  la t2, add_ten
5:
  auipc ra, 0
  jalr ra, 0(t2)
  expect s3, 30, 11
  j 6f
4:
  li s11, 12
  j fusion_fail
6:

  # PAIRS AT EVERY WORD OFFSET
  li s4, 0
  .balign 32
  .irp position, 0, 1, 2, 3, 4, 5, 6, 7
    .rept \position
      addi zero, zero, 0
    .endr
    lui s5, 0x10 + \position
    addi s5, s5, \position
    add s4, s4, s5
    .balign 32
  .endr
  expect s4, (0x10 + 0x11 + 0x12 + 0x13 + 0x14 + 0x15 + 0x16 + 0x17) * 0x1000 + 28, 13

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fusion_fail:
  mv a0, s11
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

add_ten:
  addi s3, s3, 10
  ret
