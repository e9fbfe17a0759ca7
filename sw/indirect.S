#include "common.h"

  .text
  .option norelax

#define DISPATCHES 3000

  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  # JUMP TABLE
  # selector k = (i + (i >> 2) * 3) mod 8, handler k adds k + 1 to s1
  li s0, 0
  li s1, 0
  la s2, jump_table
dispatch:
  srli t0, s0, 2
  sh1add t0, t0, t0
  add t0, t0, s0
  andi t0, t0, 7
  sh3add t1, t0, s2
  ld t1, 0(t1)
  jr t1
dispatch_next:
  addi s0, s0, 1
  li t0, DISPATCHES
  blt s0, t0, dispatch

  # same sum without indirect jumps
  li s0, 0
  li s3, 0
1:
  srli t0, s0, 2
  sh1add t0, t0, t0
  add t0, t0, s0
  andi t0, t0, 7
  addi t0, t0, 1
  add s3, s3, t0
  addi s0, s0, 1
  li t0, DISPATCHES
  blt s0, t0, 1b
  li s11, 1
  bne s1, s3, indirect_fail

  # CALL TABLE
  # three jalr forms
  li s1, 0
  li s0, 0
  la s2, call_table
2:
  andi t0, s0, 3
  sh3add t1, t0, s2
  ld t1, 0(t1)
  jalr t1
  ld t1, 8(s2)
  jalr ra, 4(t1)
  ld t1, 32(s2)
  jalr a3, 0(t1)
  addi s0, s0, 1
  li t0, 400
  blt s0, t0, 2b
  li t0, 100 * (1 + 22 + 4 + 1) + 400 * 20 + 400 * 3
  li s11, 2
  bne s1, t0, indirect_fail

  li a0, 0
  j indirect_end
indirect_fail:
  mv a0, s11
indirect_end:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  # HANDLERS
.macro handler k
handler_\k:
  addi s1, s1, \k + 1
  j dispatch_next
.endm
  handler 0
  handler 1
  handler 2
  handler 3
  handler 4
  handler 5
  handler 6
  handler 7

  # Entry at offset 4 of call_2 skips its first addi. call_3 returns through a3 when
  # called with link a3.
  .option push
  .option norvc
call_1:
  addi s1, s1, 1
  ret
call_2:
  addi s1, s1, 2
  addi s1, s1, 20
  ret
call_3:
  addi s1, s1, 3
  jr a3
call_4:
  addi s1, s1, 4
  ret
  .option pop

  .data
  .balign 8
jump_table:
  .dword handler_0, handler_1, handler_2, handler_3
  .dword handler_4, handler_5, handler_6, handler_7
call_table:
  .dword call_1, call_2, call_4, call_1, call_3
