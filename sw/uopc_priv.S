#include "common.h"

  .text
  .option norelax
  .option rvc

#define ROUNDS 400
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

  # S-mode sees the page of shared_entry through one Sv39 leaf that points at
  # the page of supervisor_code, so the two routines share their start VAs
  # and their micro-op cache keys. Every round enters that VA once from
  # M-mode and once from S-mode, each time by an mret to it, so the restart
  # block is looked up in the cycle that the privilege changes.
  .globl main
main:
  la t0, round_trap
  csrw mtvec, t0

  # IDENTITY MAP OF THE FIRST 2 MIB, BUT ONE PAGE
  la t0, table_leaf
  li t1, RAM_BASE >> 12
  li t2, 512
1:
  slli t3, t1, 10
  ori t3, t3, PTE_LEAF
  sd t3, 0(t0)
  addi t0, t0, 8
  addi t1, t1, 1
  addi t2, t2, -1
  bnez t2, 1b

  la t0, shared_entry
  li t1, RAM_BASE
  sub t0, t0, t1
  srli t0, t0, 12
  slli t0, t0, 3
  la t1, table_leaf
  add t0, t0, t1
  la t1, supervisor_code
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF
  sd t1, 0(t0)

  la t0, table_leaf
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  la t1, table_mid
  sd t0, 0(t1)
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  la t0, table_root
  sd t1, 16(t0)
  srli t0, t0, 12
  li t1, SATP_SV39
  slli t1, t1, 60
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li s0, ROUNDS
  li s2, 0
  li s3, 0
  li s4, 0
  j enter_supervisor

  # TRAP HANDLER
  # An ecall from S-mode re-enters the shared VA in M-mode, and one from
  # M-mode ends the round.
  .balign 64
round_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  beq t0, t1, enter_machine
  c.addi s0, -1
  beqz s0, rounds_done
enter_supervisor:
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, 1 << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  la t0, shared_entry
  csrw mepc, t0
  mret
enter_machine:
  li t0, MSTATUS_MPP_MASK
  csrs mstatus, t0
  la t0, shared_entry
  csrw mepc, t0
  mret

rounds_done:
  # every round runs each routine once
  li t0, 2 * ROUNDS
  li t1, 0x11 * ROUNDS
  li t2, 0x22 * ROUNDS
  sub t0, s2, t0
  sub t1, s3, t1
  sub t2, s4, t2
  or a0, t0, t1
  or a0, a0, t2
  snez a0, a0
  j exit

  # ROUTINES AT ONE VA
  # Both hold short blocks at the same offsets, so every key of one is also
  # a key of the other.
  .balign 4096
shared_entry:
  c.addi s2, 1
  c.j 1f
  c.nop
1:
  wide addi s3, s3, 0x11
  c.nop
  c.nop
  c.j 2f
2:
  ecall

  .balign 4096
supervisor_code:
  c.addi s2, 1
  c.j 1f
  c.nop
1:
  wide addi s4, s4, 0x22
  c.nop
  c.nop
  c.j 2f
2:
  ecall

  # PAGE TABLES
  .data
  .balign 4096
table_root:
  .zero 4096
table_mid:
  .zero 4096
table_leaf:
  .zero 4096
