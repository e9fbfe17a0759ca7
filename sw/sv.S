#include "common.h"

#if LEVELS == 3
#define ALIAS ALIAS39
#else
#define ALIAS ALIAS48
#endif
#define SATP_A (vm_satp_a + 8 * (LEVELS - 3))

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

  # KERNEL ALIAS
kernel_sum:
  li a0, 0
  li t1, 10
1:
  add a0, a0, t1
  addi t1, t1, -1
  bnez t1, 1b
kernel_sum_end:
  ecall

  # SUPERPAGE ALIASES
kernel_superpages:
  li a0, 0
  la t0, leaf_add
  li t1, ALIAS - VA_MEGA + RAM_BASE
  sub t0, t0, t1
  li a1, 5
  jalr t0
  la t0, leaf_add
  li t1, ALIAS - VA_GIGA + RAM_BASE
  sub t0, t0, t1
  li a1, 7
  jalr t0
  li a1, 11
  call leaf_add
kernel_superpages_end:
  ecall

  # a0 += a1 * 3 over a short loop
leaf_add:
  li t2, 3
1:
  add a0, a0, a1
  addi t2, t2, -1
  bnez t2, 1b
  ret

  # PAGE STRADDLE
  # A call to the first page puts it in the ITLB, so only the second page of the
  # straddle misses.
kernel_straddle:
  li t0, VA_STRADDLE_FIRST
  jalr t0
  li t0, VA_STRADDLE_FIRST + 0xfe0
  jr t0

  # SFENCE.VMA AND SATP WRITES
  # The swapped page is called once, then remapped by an M-mode hook. The fence here
  # is the only one between the PTE write and the second call.
kernel_swap_first:
  li t0, VA_SWAP
  jalr t0
kernel_swap_first_end:
  ecall

kernel_swap_again:
  li t3, VA_SWAP
  li t4, 1
  sfence.vma t3, t4
  li s1, 0
  li t0, VA_SWAP
  jalr t0
  slli s1, s1, 8
  or s1, s1, a0

  la t1, vm_satp_b + 8 * (LEVELS - 3)
  ld t1, 0(t1)
  csrw satp, t1
  li t0, VA_SWAP
  jalr t0
  slli s1, s1, 8
  or s1, s1, a0

  la t1, SATP_A
  ld t1, 0(t1)
  csrw satp, t1
  li t0, VA_SWAP
  jalr t0
  slli s1, s1, 8
  or a0, s1, a0
kernel_swap_again_end:
  ecall

  # M-mode remap hook
swap_remap:
  la t1, vm_swap_pte + 8 * (LEVELS - 3)
  ld t1, 0(t1)
  la t2, vm_swap_new
  ld t2, 0(t2)
  sd t2, 0(t1)
  ret

  # PHASES
  .data
  .balign 8
phases:
  # entry, privilege, satp, cause, tval, epc, a0, hook, then room for what was seen
  .dword kernel_sum + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, kernel_sum_end + ALIAS, 55, 0, 0, 0, 0, 0
  .dword kernel_superpages + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, kernel_superpages_end + ALIAS, 69, 0, 0, 0, 0, 0
  .dword kernel_straddle + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, VA_JUMP_FIRST + 0xe00, 327, 0, 0, 0, 0, 0
  .dword VA_USER, 0, SATP_A, CAUSE_ECALL_U, 0, VA_USER + user_ecall - page_user, 55, 0, 0, 0, 0, 0
  .dword kernel_swap_first + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, kernel_swap_first_end + ALIAS, 0x51, 0, 0, 0, 0, 0
  .dword kernel_swap_again + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, kernel_swap_again_end + ALIAS, 0x525352, swap_remap, 0, 0, 0, 0
  .dword 0
