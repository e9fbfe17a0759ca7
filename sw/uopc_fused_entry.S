#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 300

/* Enter the code at \target by an mret in M-mode, with t6 as the link of
   its last jump. The restart block of the flush starts at \target. */
.macro enter target
  li t0, MSTATUS_MPP_MASK
  csrs mstatus, t0
  la t0, \target
  csrw mepc, t0
  la t6, 1f
  mret
1:
.endm

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s2, 0
  li s5, 0

  # PASSES
  # sfence.vma clears every micro-op cache line and keeps the I-cache lines.
  # Each window is then run from halfword 0, which fills its window copy,
  # and entered at both instructions of its fused pair. The mret of each
  # entry retires well after the window copy is written.
pass:
  sfence.vma
  jal t6, lui_window
  jal t6, auipc_window
  jal t6, clui_window

  enter lui_head
  enter lui_tail
  enter auipc_head
  la ra, auipc_head
  enter auipc_tail
  enter clui_head
  enter clui_tail

  addi s0, s0, -1
  bnez s0, pass

  # CHECK
  # Only the runs from halfword 0 count in s2, and every entry calls.
  li t0, PASSES * 7
  sub t0, s2, t0
  li t1, PASSES * 3
  sub t1, s5, t1
  or a0, t0, t1
  snez a0, a0
  mv ra, s4
  ret

  # WINDOWS
  .balign 4096
windows:
callee:
  c.addi s5, 1
  ret

  place windows, 0x100
lui_window:
  wide addi s2, s2, 1
lui_head:
  wide lui a0, 0x12345
lui_tail:
  wide addi a0, a0, 0x678
  wide add s3, s3, a0
  c.jr t6

  place windows, 0x140
auipc_window:
  wide addi s2, s2, 2
auipc_head:
  auipc ra, 0
# The offset reaches callee, 0x144 bytes below the auipc.
auipc_tail:
  wide jalr ra, -0x144(ra)
  c.jr t6

  place windows, 0x180
clui_window:
  wide addi s2, s2, 4
clui_head:
  c.lui a1, 0x1f
clui_tail:
  c.addi a1, 7
  wide add s3, s3, a1
  c.jr t6
