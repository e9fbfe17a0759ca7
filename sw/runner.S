#include "common.h"

  .text
  .option norelax

  # PHASE ENTRY
  # Page-table stores are made here in M-mode, so the trace shows them at physical
  # addresses, which the harness memory needs.
  .globl run_phases
run_phases:
  la t0, phase_next
  sd a0, 0(t0)
  la t0, phase_trap
  csrw mtvec, t0

phase_enter:
  ld t0, phase_next
  ld t1, PHASE_ENTRY(t0)
  beqz t1, phases_done
  csrw mepc, t1

  # A new satp comes with a full fence. Phases under the same satp share the ITLB.
  ld t2, PHASE_SATP(t0)
  beqz t2, 1f
  ld t2, 0(t2)
1:
  csrr t3, satp
  beq t2, t3, 2f
  csrw satp, t2
  sfence.vma x0, x0
2:
  # optional M-mode hook
  ld t3, PHASE_HOOK(t0)
  beqz t3, 3f
  jalr t3
  ld t0, phase_next
3:

  # privilege for mret
  li t3, MSTATUS_MPP_MASK
  csrc mstatus, t3
  ld t3, PHASE_PRIV(t0)
  slli t3, t3, MSTATUS_MPP_SHIFT
  csrs mstatus, t3

  li a0, 0
  mret

phases_done:
  li a0, 0
  j exit

  # TRAP CHECK
  .balign 4
phase_trap:
  ld t0, phase_next
  csrr t1, mcause
  csrr t2, mtval
  csrr t3, mepc
  sd t1, PHASE_SEEN(t0)
  sd t2, PHASE_SEEN+8(t0)
  sd t3, PHASE_SEEN+16(t0)
  sd a0, PHASE_SEEN+24(t0)

  # failure code: phase number times 16 plus the field that differs
  la t4, phase_count
  ld t5, 0(t4)
  slli t6, t5, 4
  ld a1, PHASE_CAUSE(t0)
  addi a0, t6, 1
  bne t1, a1, phase_fail
  ld a1, PHASE_TVAL(t0)
  addi a0, t6, 2
  bne t2, a1, phase_fail
  ld a1, PHASE_EPC(t0)
  addi a0, t6, 3
  bne t3, a1, phase_fail
  ld a1, PHASE_A0(t0)
  ld t1, PHASE_SEEN+24(t0)
  addi a0, t6, 4
  bne t1, a1, phase_fail

  addi t5, t5, 1
  sd t5, 0(t4)
  addi t0, t0, PHASE_SIZE
  la t4, phase_next
  sd t0, 0(t4)
  j phase_enter

phase_fail:
  csrw satp, x0
  j exit

  .data
  .balign 8
phase_next:
  .dword 0
phase_count:
  .dword 0
