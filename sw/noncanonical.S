#include "common.h"

#define SV39_A vm_satp_a
#define SV48_A (vm_satp_a + 8)

  .text
  .option norelax

  .globl main
main:
  li a0, 3
  call vm_setup
  bnez a0, 1f
  li a0, 4
  call vm_setup
  bnez a0, 1f
  la a0, phases
  j run_phases
1:
  li a0, 0x7ff
  j exit

  # JUMPS OUT OF THE ADDRESS SPACE
  # Each phase sets a0 to its own number and jumps to the target.
.macro leap name, number, target
\name:
  li a0, \number
  li t0, \target
  jr t0
.endm

  leap sv39_hole, 1, 0x0000004000000000
  leap sv39_high_hole, 2, 0xffffff8000000000
  leap sv39_top, 3, VA_TOP39 + 0xff0
  leap sv48_hole, 4, 0x0000800000000000
  leap sv48_canonical, 5, 0x0000004000000000
  leap sv48_top, 6, VA_TOP48 + 0xff0
  leap machine_above, 7, 0x0001000000000000
  leap machine_no_memory, 8, 0x0000fffffffff000
  leap bare_above, 9, 0x0001000000000000
  leap bare_top, 10, 0xfffffffffffffff0

  # PHASES
  .data
  .balign 8
phases:
  # entry, privilege, satp, cause, tval, epc, a0, hook, then room for what was seen
  .dword sv39_hole + ALIAS39, 1, SV39_A, CAUSE_FETCH_PAGE, 0x0000004000000000, 0x0000004000000000, 1, 0, 0, 0, 0, 0
  .dword sv39_high_hole + ALIAS39, 1, SV39_A, CAUSE_FETCH_PAGE, 0xffffff8000000000, 0xffffff8000000000, 2, 0, 0, 0, 0, 0
  .dword sv39_top + ALIAS39, 1, SV39_A, CAUSE_FETCH_PAGE, 0x0000004000000000, 0x0000003ffffffffe, 3 + 7, 0, 0, 0, 0, 0
  .dword sv48_hole + ALIAS48, 1, SV48_A, CAUSE_FETCH_PAGE, 0x0000800000000000, 0x0000800000000000, 4, 0, 0, 0, 0, 0
  .dword sv48_canonical + ALIAS48, 1, SV48_A, CAUSE_FETCH_PAGE, 0x0000004000000000, 0x0000004000000000, 5, 0, 0, 0, 0, 0
  .dword sv48_top + ALIAS48, 1, SV48_A, CAUSE_FETCH_PAGE, 0x0000800000000000, 0x0000800000000000, 6 + 8, 0, 0, 0, 0, 0
  .dword machine_above, 3, SV48_A, CAUSE_FETCH_ACCESS, 0x0001000000000000, 0x0001000000000000, 7, 0, 0, 0, 0, 0
  .dword machine_no_memory, 3, SV48_A, CAUSE_FETCH_ACCESS, 0x0000fffffffff000, 0x0000fffffffff000, 8, 0, 0, 0, 0, 0
  .dword bare_above, 1, 0, CAUSE_FETCH_ACCESS, 0x0001000000000000, 0x0001000000000000, 9, 0, 0, 0, 0, 0
  .dword bare_top, 1, 0, CAUSE_FETCH_ACCESS, 0xfffffffffffffff0, 0xfffffffffffffff0, 10, 0, 0, 0, 0, 0
  .dword 0
