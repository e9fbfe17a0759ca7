#include "common.h"

#define ALIAS ALIAS39
#define SATP_A vm_satp_a

  .text
  .option norelax

  .globl main
main:
  li a0, 3
  call vm_setup
  bnez a0, 1f
  la a0, phases
  j run_phases
1:
  li a0, 0x7ff
  j exit

  # FAULTING TRANSFERS
  # Each one sets a0 to its own number, so a trap from the wrong phase is caught.
kernel_unmapped:
  li a0, 1
  li t0, VA_UNMAPPED
  jr t0

kernel_no_execute:
  li a0, 2
  li t0, VA_NO_EXECUTE
  jr t0

kernel_user_page:
  li a0, 3
  li t0, VA_USER
  jr t0

kernel_not_accessed:
  li a0, 5
  li t0, VA_NOT_ACCESSED
  jalr t0

kernel_edge:
  li a0, 6
  li t0, VA_EDGE + 0xff0
  jr t0

kernel_straddle:
  li a0, 7
  li t0, VA_STRADDLE_FAULT + 0xff0
  jr t0

kernel_bad_ppn:
  li a0, 8
  li t0, VA_BAD_PPN
  jr t0

  # return predicted from the stack to an unmapped page
kernel_return:
  li a0, 9
  call kernel_return_leaf
  li a0, 0x7fe
  ecall
kernel_return_leaf:
  li ra, VA_UNMAPPED + 0x40
  ret

  # PHASES
  .data
  .balign 8
phases:
  # entry, privilege, satp, cause, tval, epc, a0, hook, then room for what was seen
  .dword kernel_unmapped + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_UNMAPPED, VA_UNMAPPED, 1, 0, 0, 0, 0, 0
  .dword kernel_no_execute + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_NO_EXECUTE, VA_NO_EXECUTE, 2, 0, 0, 0, 0, 0
  .dword kernel_user_page + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_USER, VA_USER, 3, 0, 0, 0, 0, 0
  .dword VA_EDGE, 0, SATP_A, CAUSE_FETCH_PAGE, VA_EDGE, VA_EDGE, 0, 0, 0, 0, 0, 0
  .dword kernel_not_accessed + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_NOT_ACCESSED, VA_NOT_ACCESSED, 5, 0, 0, 0, 0, 0
  .dword kernel_edge + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_EDGE_NEXT, VA_EDGE_NEXT, 6 + 8, 0, 0, 0, 0, 0
  .dword kernel_straddle + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_STRADDLE_FAULT_NEXT, VA_STRADDLE_FAULT_NEXT - 2, 7 + 7, 0, 0, 0, 0, 0
  .dword kernel_bad_ppn + ALIAS, 1, SATP_A, CAUSE_FETCH_ACCESS, VA_BAD_PPN, VA_BAD_PPN, 8, 0, 0, 0, 0, 0
  .dword kernel_return + ALIAS, 1, SATP_A, CAUSE_FETCH_PAGE, VA_UNMAPPED + 0x40, VA_UNMAPPED + 0x40, 9, 0, 0, 0, 0, 0
  .dword 0
