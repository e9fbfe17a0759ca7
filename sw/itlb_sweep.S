#include "common.h"

#define PAGES 64
#define PASSES 2
#define VA_SWEEP 0x40000000
#define PAGE_STEP (4096 + 64)
#define KERNEL (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | PTE_G)
#define CODE (PTE_V | PTE_R | PTE_X | PTE_A | PTE_D)

  .text
  .option norelax

  # PAGE TABLES
  # Built in M-mode, so the stores reach the harness memory at physical addresses.
  # Kernel code runs at its physical address under one gigapage, and page i of the
  # sweep is mapped at VA_SWEEP + i * 4096 by its own 4 KiB leaf.
  .globl main
main:
  la t0, sweep_root
  la t1, sweep_middle
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, (VA_SWEEP >> 30) * 8(t0)
  li t1, ((RAM_BASE >> 12) << 10) | KERNEL
  sd t1, (RAM_BASE >> 30) * 8(t0)

  la t0, sweep_middle
  la t1, sweep_leaves
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 0(t0)

  la t0, sweep_leaves
  la t1, sweep_pages
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, CODE
  li t2, PAGES
  li t3, 1 << 10
1:
  sd t1, 0(t0)
  addi t0, t0, 8
  add t1, t1, t3
  addi t2, t2, -1
  bnez t2, 1b

  # satp with ASID 1
  la t0, sweep_root
  srli t0, t0, 12
  li t1, (SATP_SV39 << 60) | (1 << 44)
  or t0, t0, t1
  la t1, sweep_satp
  sd t0, 0(t1)

  la a0, phases
  j run_phases

  # SWEEP
  # Calls the function on every page in order, PASSES times. Each page adds its
  # number plus one to a0.
kernel_sweep:
  li a0, 0
  li s0, PASSES
  li t1, PAGE_STEP
1:
  li s1, VA_SWEEP
  li s2, PAGES
2:
  jalr s1
  add s1, s1, t1
  addi s2, s2, -1
  bnez s2, 2b
  addi s0, s0, -1
  bnez s0, 1b
kernel_sweep_end:
  ecall

  # SWEEP PAGES
  # The function on page i sits at offset i * 64, so the pages also spread over
  # the I-cache sets.
  .section .text.sweep, "ax"
  .balign 4096
sweep_pages:
  .set page, 0
  .rept PAGES
  .org sweep_pages + page * PAGE_STEP, 0
  addi a0, a0, page + 1
  ret
  .set page, page + 1
  .endr
  .org sweep_pages + PAGES * 4096, 0

  # TABLES AND PHASES
  # Initialised data rather than bss, so the loaded image already holds the zeros.
  .section .data.sweep_tables, "aw"
  .balign 4096
sweep_root:
  .zero 4096
sweep_middle:
  .zero 4096
sweep_leaves:
  .zero 4096

  .data
  .balign 8
sweep_satp:
  .dword 0
phases:
  # entry, privilege, satp, cause, tval, epc, a0, hook, then room for what was seen
  .dword kernel_sweep, 1, sweep_satp, CAUSE_ECALL_S, 0, kernel_sweep_end, PASSES * PAGES * (PAGES + 1) / 2, 0, 0, 0, 0, 0
  .dword 0
