#include "common.h"

  .text
  .option norelax
  .option norvc

#define PASSES 6

  # 24 functions of straight-line code, 2 KiB each, so every pass sweeps
  # 48 KiB of code through the 32 KiB I-cache.
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, PASSES
  li s3, 0
pass:
  .irp f, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
    call function\f
  .endr
  addi s0, s0, -1
  bnez s0, pass

  li t0, 24 * 63 * PASSES
  sub a0, s3, t0
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .irp f, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .balign 64
function\f:
  .rept 63
    addi s3, s3, 1
    andn t1, a1, a2
    rol t2, t1, a3
    sh1add t3, a0, t2
    orn t4, t3, a4
    srai t5, t4, 3
    maxu t6, t5, a5
    bclri a6, t6, 7
  .endr
  ret
  .endr
