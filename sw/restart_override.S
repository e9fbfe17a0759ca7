#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 400

  # Every pass restarts twice at a 32-bit branch in halfword 15 of an upper
  # window, once by an mret to M-mode and once by an mret to U-mode. The
  # branches are taken on odd passes. A branch before each mret leaves the
  # pass parity in global history, so the main predictor learns both
  # directions, while the micro-BTB still holds the taken block of the pass
  # before. The restart block is then overridden to a fall-through that
  # ends at 15. sfence.vma before each mret clears the micro-op cache and
  # keeps the I-cache lines, so the restarts go through the decoders.
  .globl main
main:
  mv s5, ra
  la t0, pass_trap
  csrw mtvec, t0
  li s0, PASSES
  li s2, 0
  li s3, 0
  j pass

  # TRAP HANDLER
  # An ecall from M-mode ends the first restart of a pass, one from U-mode
  # the second.
  .balign 4
pass_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_M
  beq t0, t1, enter_user
  li t1, CAUSE_ECALL_U
  beq t0, t1, 1f
  j trap_unexpected
1:
  addi s0, s0, -1
  beqz s0, passes_done
pass:
  andi s1, s0, 1
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrs mstatus, t0
  la t0, machine_site
  csrw mepc, t0
  beqz s1, 1f
  c.addi s4, 1
1:
  mret

enter_user:
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  la t0, user_site
  csrw mepc, t0
  beqz s1, 1f
  c.addi s4, 1
1:
  mret

passes_done:
  # each site is taken on half of the passes
  li t0, PASSES
  sub t1, s2, t0
  sub t2, s3, t0
  or a0, t1, t2
  snez a0, a0
  la t0, trap_unexpected
  csrw mtvec, t0
  mv ra, s5
  ret

  # RESTART SITES
  # The section starts at 0x8000_2000, so the M-mode site is at 0x8000_503e
  # and the U-mode site at 0x8000_a27e, each in front of a line that the
  # I-cache holds from the earlier passes.
  .org 0x303e, 0
machine_site:
  wide bnez s1, machine_taken
  c.addi s3, 1
  ecall
  .balign 4
machine_taken:
  c.addi s2, 1
  ecall

  .org 0x827e, 0
user_site:
  wide bnez s1, user_taken
  c.addi s3, 1
  ecall
  .balign 4
user_taken:
  c.addi s2, 1
  ecall
