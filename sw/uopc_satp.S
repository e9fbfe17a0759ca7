#include "common.h"

#define ALIAS ALIAS39
#define SATP_A (vm_satp_a + 8 * (LEVELS - 3))
#define SATP_B (vm_satp_b + 8 * (LEVELS - 3))
#define ROUNDS 8
#define CALLS 16

  .text
  .option norelax

  .globl main
main:
  li a0, LEVELS
  call vm_setup
  bnez a0, 1f
  la a0, phases
  j run_phases
1:
  li a0, 0x7ff
  j exit

  # ROOT SWITCHES
  # Root A maps the swapped page with its return at offset 4 and root B with its
  # return at offset 8. Right after each satp write the BTB still holds the other
  # root's return, while the page's block is being filled again.
kernel_switch:
  li s1, 0
  li s2, ROUNDS
1:
  la t1, SATP_A
  ld t1, 0(t1)
  csrw satp, t1
  call swap_calls
  la t1, SATP_B
  ld t1, 0(t1)
  csrw satp, t1
  call swap_calls
  addi s2, s2, -1
  bnez s2, 1b
  mv a0, s1
kernel_switch_end:
  ecall

swap_calls:
  mv s4, ra
  li s3, CALLS
  li t0, VA_SWAP
2:
  jalr t0
  add s1, s1, a0
  addi s3, s3, -1
  bnez s3, 2b
  jr s4

  # PHASES
  .data
  .balign 8
phases:
  # entry, privilege, satp, cause, tval, epc, a0, hook, then room for what was seen
  .dword kernel_switch + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, kernel_switch_end + ALIAS, ROUNDS * CALLS * (0x51 + 0x53), 0, 0, 0, 0, 0
  .dword 0
