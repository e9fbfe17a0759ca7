#include "common.h"

#if LEVELS == 3
#define HI HI39
#else
#define HI HI48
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
  # Runs at the high-half alias of its physical address.
s_basic:
  li a0, 0
  li t1, 10
1:
  add a0, a0, t1
  addi t1, t1, -1
  bnez t1, 1b
s_basic_end:
  ecall

  # SUPERPAGE ALIASES
  # Calls one routine through the 2 MiB and the 1 GiB alias and returns to the kernel alias.
s_super:
  li a0, 0
  la t0, leaf_add
  li t1, HI - VA_MEGA + RAM_BASE
  sub t0, t0, t1
  li a1, 5
  jalr t0
  la t0, leaf_add
  li t1, HI - VA_GIGA + RAM_BASE
  sub t0, t0, t1
  li a1, 7
  jalr t0
  li a1, 11
  call leaf_add
s_super_end:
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
s_straddle:
  li t0, VA_STRAD_LO
  jalr t0
  li t0, VA_STRAD_LO + 0xfe0
  jr t0

  # SFENCE.VMA AND SATP WRITES
  # The swapped page is called once, then remapped by an M-mode hook. The fence here
  # is the only one between the PTE write and the second call.
s_swap_first:
  li t0, VA_SWAP
  jalr t0
s_swap_first_end:
  ecall

s_swap_again:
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
s_swap_again_end:
  ecall

  # M-mode hook, rewrites the PTE of the swapped page without a fence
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
  .dword s_basic + HI, 1, SATP_A, CAUSE_ECALL_S, 0, s_basic_end + HI, 55, 0, 0, 0, 0, 0
  .dword s_super + HI, 1, SATP_A, CAUSE_ECALL_S, 0, s_super_end + HI, 69, 0, 0, 0, 0, 0
  .dword s_straddle + HI, 1, SATP_A, CAUSE_ECALL_S, 0, VA_JUMP_LO + 0xe00, 327, 0, 0, 0, 0, 0
  .dword VA_USER, 0, SATP_A, CAUSE_ECALL_U, 0, VA_USER + user_ecall - page_user, 55, 0, 0, 0, 0, 0
  .dword s_swap_first + HI, 1, SATP_A, CAUSE_ECALL_S, 0, s_swap_first_end + HI, 0x51, 0, 0, 0, 0, 0
  .dword s_swap_again + HI, 1, SATP_A, CAUSE_ECALL_S, 0, s_swap_again_end + HI, 0x525352, swap_remap, 0, 0, 0, 0
  .dword 0
