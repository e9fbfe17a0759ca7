#include "common.h"

#define HI HI39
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
s_unmapped:
  li a0, 1
  li t0, VA_UNMAPPED
  jr t0

s_noexec:
  li a0, 2
  li t0, VA_NOEXEC
  jr t0

s_user_page:
  li a0, 3
  li t0, VA_USER
  jr t0

s_noaccess:
  li a0, 5
  li t0, VA_NOACCESS
  jalr t0

s_edge:
  li a0, 6
  li t0, VA_EDGE + 0xff0
  jr t0

s_straddle:
  li a0, 7
  li t0, VA_STRAD_FAULT + 0xff0
  jr t0

s_bad_ppn:
  li a0, 8
  li t0, VA_BAD_PPN
  jr t0

  # return predicted from the stack to an unmapped page
s_return:
  li a0, 9
  call s_return_leaf
  li a0, 0x7fe
  ecall
s_return_leaf:
  li ra, VA_UNMAPPED + 0x40
  ret

  # PHASES
  .data
  .balign 8
phases:
  # entry, privilege, satp, cause, tval, epc, a0, hook, then room for what was seen
  .dword s_unmapped + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_UNMAPPED, VA_UNMAPPED, 1, 0, 0, 0, 0, 0
  .dword s_noexec + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_NOEXEC, VA_NOEXEC, 2, 0, 0, 0, 0, 0
  .dword s_user_page + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_USER, VA_USER, 3, 0, 0, 0, 0, 0
  .dword VA_EDGE, 0, SATP_A, CAUSE_FETCH_PAGE, VA_EDGE, VA_EDGE, 0, 0, 0, 0, 0, 0
  .dword s_noaccess + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_NOACCESS, VA_NOACCESS, 5, 0, 0, 0, 0, 0
  .dword s_edge + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_EDGE_NEXT, VA_EDGE_NEXT, 6 + 8, 0, 0, 0, 0, 0
  .dword s_straddle + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_STRAD_FAULT_NEXT, VA_STRAD_FAULT_NEXT - 2, 7 + 7, 0, 0, 0, 0, 0
  .dword s_bad_ppn + HI, 1, SATP_A, CAUSE_FETCH_ACCESS, VA_BAD_PPN, VA_BAD_PPN, 8, 0, 0, 0, 0, 0
  .dword s_return + HI, 1, SATP_A, CAUSE_FETCH_PAGE, VA_UNMAPPED + 0x40, VA_UNMAPPED + 0x40, 9, 0, 0, 0, 0, 0
  .dword 0
