#include "common.h"

  .section .text.init, "ax"
  .option norelax
  .globl _start
_start:
  la t0, trap_unexpected
  csrw mtvec, t0

  # PMP lets S and U reach all memory
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  csrwi fcsr, 0
  la sp, stack_top

  call main
  j exit

  # EXIT THROUGH HTIF
  .globl exit
exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  # Any trap that a program did not plan for ends the run with code 0x800 + mcause.
  .balign 4
  .globl trap_unexpected
trap_unexpected:
  csrr a0, mcause
  addi a0, a0, 0x400
  addi a0, a0, 0x400
  j exit

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0

  .section .bss
  .balign 16
stack:
  .space 16384
  .globl stack_top
stack_top:
