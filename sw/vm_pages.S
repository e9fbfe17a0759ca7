#include "common.h"

  .section .text.pages, "ax"
  .option norelax
  .option rvc

  # Code here runs only at the virtual addresses of the test map, so it is
  # position independent and leaves through ecall or ret.

#define STRADDLE_WORD ENCODE_ADDI(10, 10, 0x123)
#define JUMP_WORD ENCODE_JAL(0, 0xf00 - 0xffe)

  # STRADDLE, SECOND PAGE
  # Placed below the first page in memory, so the two halves are not physically adjacent.
  .balign 4096
  .globl page_straddle_second
page_straddle_second:
  .half HIGH_HALF(STRADDLE_WORD)
  wide addi a0, a0, 2
  li t0, VA_JUMP_FIRST + 0xf00
  li t2, 3
  jr t0

  # STRADDLE, FIRST PAGE
  .balign 4096
  .globl page_straddle_first
page_straddle_first:
  ret
  place page_straddle_first, 0xfe0
  c.li a0, 1
  wide addi a0, a0, 2
  c.addi a0, 3
  wide slli a0, a0, 1
  c.addi a0, 1
  wide addi a0, a0, 4
  wide addi a0, a0, 5
  wide addi a0, a0, 6
  c.addi a0, 2
  c.addi a0, 1
  place page_straddle_first, 0xffe
  .half LOW_HALF(STRADDLE_WORD)

  # TAKEN JUMP ACROSS A PAGE, FIRST PAGE
  .balign 4096
  .globl page_jump_first
page_jump_first:
  .skip 0xe00
jump_exit:
  ecall
  .skip 0xf00 - (. - page_jump_first)
jump_loop:
  c.addi a0, 1
  c.addi t2, -1
  wide beqz t2, jump_exit
  .fill (0xffe - (. - page_jump_first)) / 2, 2, 0x0001
  .half LOW_HALF(JUMP_WORD)

  # TAKEN JUMP ACROSS A PAGE, SECOND PAGE
  .balign 4096
  .globl page_jump_second
page_jump_second:
  .half HIGH_HALF(JUMP_WORD)
  c.unimp

  # USER CODE
  .balign 4096
  .globl page_user
page_user:
  li a0, 0
  li t1, 10
1:
  add a0, a0, t1
  addi t1, t1, -1
  bnez t1, 1b
  .globl user_ecall
user_ecall:
  ecall

  # THREE VERSIONS OF ONE PAGE
  .balign 4096
  .globl page_swap1
page_swap1:
  li a0, 0x51
  ret

  .balign 4096
  .globl page_swap2
page_swap2:
  li a0, 0x52
  ret

  # Its return sits 4 bytes later than in the other two versions, so a block predicted
  # from them ends in the middle of the li.
  .balign 4096
  .globl page_swap3
page_swap3:
  c.nop
  c.nop
  li a0, 0x53
  ret

  # READABLE, NOT EXECUTABLE
  .balign 4096
  .globl page_no_execute
page_no_execute:
  li a0, 0x99
  ecall

  # ACCESSED BIT CLEAR
  .balign 4096
  .globl page_not_accessed
page_not_accessed:
  li a0, 0x98
  ecall

  # FALLS OFF THE PAGE END
  .balign 4096
  .globl page_edge
page_edge:
  .skip 0xff0
  .rept 8
  c.addi a0, 1
  .endr

  # STRADDLES INTO THE NEXT PAGE
  .balign 4096
  .globl page_straddle_fault
page_straddle_fault:
  .skip 0xff0
  .rept 7
  c.addi a0, 1
  .endr
  .half LOW_HALF(ENCODE_ADDI(10, 10, 1))
  .balign 4096
