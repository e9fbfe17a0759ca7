#include "common.h"

#define CASES 11

  .text
  .option norelax
  .option rvc

  .globl main
main:
  la t0, illegal_trap
  csrw mtvec, t0
  la s0, cases
  li s1, 0

  # 32-BIT ENCODINGS
case_custom:
  .word 0x1234500b
  .option push
  .option arch, +zbc
case_clmul:
  clmul a0, a1, a2
  .option pop
case_quad:
  .word 0x06b57553
case_op_funct7:
  .word 0x7e000033

  # RESERVED RVC ENCODINGS
case_zero:
  .half 0x0000
case_lwsp_x0:
  .half 0x4002
case_addi16sp_zero:
  .half 0x6101
case_lui_zero:
  .half 0x6501
case_addiw_x0:
  .half 0x2001

  # ACROSS A LINE END
  # The illegal word starts at the last halfword of a 64-byte line.
  .balign 64
line_base:
  .fill 31, 2, 0x0001
case_line_end:
  .word 0x0000500b
  c.nop

  # FIRST INSTRUCTION OF A TAKEN BLOCK
  li t1, 3
1:
  addi t1, t1, -1
  beqz t1, 2f
  j 1b
  .balign 32
  .fill 7, 2, 0x0001
2:
case_branch_target:
  .word 0x0000700b

  # every case trapped once
  li t0, CASES
  sub a0, s1, t0
  snez a0, a0
  ret

  # TRAP CHECK
  .balign 4
illegal_trap:
  csrr t1, mcause
  csrr t2, mtval
  csrr t3, mepc
  la t4, seen
  slli t5, s1, 4
  add t4, t4, t5
  sd t1, 0(t4)
  sd t2, 8(t4)

  li t5, CAUSE_ILLEGAL
  addi a0, s1, 0x100
  bne t1, t5, trap_fail
  ld t5, 0(s0)
  addi a0, s1, 0x200
  bne t3, t5, trap_fail
  ld t5, 8(s0)
  addi a0, s1, 0x300
  bne t2, t5, trap_fail

  # skip the instruction
  andi t5, t2, 3
  li t6, 3
  addi t3, t3, 2
  bne t5, t6, 1f
  addi t3, t3, 2
1:
  csrw mepc, t3
  addi s0, s0, 16
  addi s1, s1, 1
  mret

trap_fail:
  j exit

  .data
  .balign 8
cases:
  .dword case_custom, 0x1234500b
  .dword case_clmul, 0x0ac59533
  .dword case_quad, 0x06b57553
  .dword case_op_funct7, 0x7e000033
  .dword case_zero, 0x0000
  .dword case_lwsp_x0, 0x4002
  .dword case_addi16sp_zero, 0x6101
  .dword case_lui_zero, 0x6501
  .dword case_addiw_x0, 0x2001
  .dword case_line_end, 0x0000500b
  .dword case_branch_target, 0x0000700b

  .bss
  .balign 8
seen:
  .space 16 * CASES
