#include "common.h"

#define PASSES 300
#define WARMUP 24
#define EXECUTE_PASSES 8  // exits that run before execute permission is removed

  .text
  .option norelax

  .globl main
main:
  la s4, trips
  li s3, 0
  li s2, PASSES
  li s0, WARMUP
#if defined(ILLEGAL)
  la t0, exception_trap
  csrw mtvec, t0
  la t0, head
  jr t0
#elif defined(PAGE)
  li s5, EXECUTE_PASSES
  la t0, exception_trap
  csrw mtvec, t0

  # Sv39 identity map of the first 2 MiB of RAM in 4 KiB pages
  la t0, table_root
  la t1, table_middle
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 16(t0)
  la t0, table_middle
  la t1, table_leaf
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 0(t0)
  la t0, table_leaf
  li t1, ((RAM_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  li t2, 512
  li t3, 1 << 10
1:
  sd t1, 0(t0)
  addi t0, t0, 8
  add t1, t1, t3
  addi t2, t2, -1
  bnez t2, 1b
  la t0, table_root
  srli t0, t0, 12
  li t1, SATP_SV39 << 60
  or t0, t0, t1
  csrw satp, t0
  sfence.vma x0, x0

  # the loop runs in S-mode
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, 1 << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  la t0, head
  csrw mepc, t0
  mret
#else
  la t0, head
  jr t0
#endif

loop_done:
  li a0, 0
  j exit

  # LOOP
  # The loop sits in .text.init, which start.S leaves far short of a page, so
  # that it starts at 0x8000_1000. The window at the head's taken target hits
  # on every pass, and the exit path runs into the exception, after which
  # the next block predicted is that window or the head.
  .section .text.init, "ax"
  .option norvc
  .balign 4096
#if defined(ILLEGAL)
head:
  addi s0, s0, -1
  addi s1, s1, 1
  bnez s0, window
exception_pc:
  .word 0x0000707f
resume_pc:
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  addi t6, t6, 1
#elif defined(PAGE)
  # The exit path ends the page at 0x8000_1000 and the head starts the next
  # one. The exit path runs EXECUTE_PASSES times and then asks M-mode to
  # remove execute permission from its page, so every later exit faults.
  .fill 1016, 4, 0x00000013
exit_path:
  andi t0, s3, 15
  slli t0, t0, 3
  add t0, t0, s4
  ld s0, 0(t0)
  addi s3, s3, 1
  bne s3, s5, head
  ecall
  addi t3, t3, 1
head:
  addi s0, s0, -1
  addi s1, s1, 1
  bnez s0, window
  j exit_path
  .fill 4, 4, 0x00000013
#else
  # The line at 0x8000_1000 is read only on the exit path, and its reads fail
  .fill 8, 4, 0x00000013
exit_path:
  andi t0, s3, 15
  slli t0, t0, 3
  add t0, t0, s4
  ld s0, 0(t0)
  addi s3, s3, 1
  addi s2, s2, -1
  beqz s2, leave
  addi t3, t3, 1
head:
  addi s0, s0, -1
  addi s1, s1, 1
  bnez s0, window
  j exit_path
  .fill 4, 4, 0x00000013
#endif
window:
  addi a1, a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  addi a7, a7, 1
  j head
#if !defined(ILLEGAL) && !defined(PAGE)
leave:
  la t0, loop_done
  jr t0
#endif

#if defined(ILLEGAL) || defined(PAGE)
  # TRAP
  # Each exit takes the next trip count from the table, and the last one
  # leaves the loop.
  .text
  .balign 4
exception_trap:
  csrr t0, mcause
#if defined(ILLEGAL)
  li t1, CAUSE_ILLEGAL
  li a0, 0x100
  bne t0, t1, exit
  csrr t0, mepc
  la t1, exception_pc
  li a0, 0x200
  bne t0, t1, exit
#else
  li t1, CAUSE_ECALL_S
  beq t0, t1, remove_execute
  li t1, CAUSE_FETCH_PAGE
  li a0, 0x100
  bne t0, t1, exit
  csrr t0, mepc
  la t1, exit_path
  li a0, 0x200
  bne t0, t1, exit
  csrr t0, mtval
  li a0, 0x300
  bne t0, t1, exit
#endif

  andi t0, s3, 15
  slli t0, t0, 3
  add t0, t0, s4
  ld s0, 0(t0)
  addi s3, s3, 1
  addi s2, s2, -1
  beqz s2, loop_done
#if defined(ILLEGAL)
  la t0, resume_pc
#else
  la t0, head
#endif
  csrw mepc, t0
  mret

#if defined(PAGE)
remove_execute:
  la t0, table_leaf
  ld t1, 8(t0)
  andi t1, t1, ~PTE_X
  sd t1, 8(t0)
  sfence.vma x0, x0
  la t0, head
  csrw mepc, t0
  mret
#endif
#endif

  # Trip counts of 7 to 16, so the branch is taken 6 to 15 times a pass
  .data
  .balign 8
trips:
  .dword 9, 14, 7, 12, 16, 8, 11, 15, 10, 7, 13, 16, 9, 12, 8, 14

#if defined(PAGE)
  .balign 4096
table_root:
  .zero 4096
table_middle:
  .zero 4096
table_leaf:
  .zero 4096
#endif
