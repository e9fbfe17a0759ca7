#include "common.h"

  .text
  .option norelax
  .option rvc

#define OUTER 4
#define INNER 30

  .globl main
main:
  addi sp, sp, -16
  sd zero, 0(sp)
  li s1, 0
  li s2, OUTER
  li a4, 5
  li a5, 1
  j prelude

  .balign 64
rvc_base:

  # PRELUDE, LINE OFFSET 0
prelude:
  c.li s0, INNER
  c.li a0, 1
  c.li a1, 2
  c.add a0, a1
  c.slli a0, 2
  c.mv a2, a0
  c.addi a2, 3
  c.and a0, a1
  c.or a2, a1
  c.xor a3, a3
  c.sub a3, a2
  c.addw a3, a0
  c.srli a3, 1
  c.andi a3, 15
  c.nop
  place rvc_base, 30
  wide addi s1, s1, 1

  # LOOP HEAD, LINE OFFSET 32
  # The first halfword is the tail of the prelude's last instruction.
loop_head:
  c.ldsp a0, 0(sp)
  c.addi a0, 1
  c.sdsp a0, 0(sp)
  c.mv a1, a0
  c.slli a1, 3
  c.srai a1, 1
  c.subw a1, a0
  c.add a2, a1
  c.lui a3, 2
  c.addiw a3, 1
  c.sub a2, a3
  c.xor a2, a0
  c.li a0, -1
  c.andi a0, 7
  place rvc_base, 32 + 30
  wide addi s1, s1, 2

  # LINE OFFSET 0
  c.mv a0, a2
  c.srli a0, 2
  c.or a0, a1
  c.addi a0, -3
  c.beqz a5, rvc_fail
  c.and a1, a0
  c.add a1, a2
  c.slli a1, 1
  c.mv a2, a1
  c.sub a2, a0
  c.addw a2, a1
  c.subw a2, a0
  c.li a3, 9
  c.nop
  place rvc_base, 64 + 30
  wide addi s1, s1, 3

  # LINE OFFSET 32, ENDS WITH A TAKEN JUMP ACROSS THE LINE END
  c.mv a3, a0
  c.add a3, a1
  c.xor a3, a2
  c.andi a3, 31
  c.bnez a4, 1f
  c.j rvc_fail
1:
  c.addi a4, 0
  c.mv a0, a3
  c.slli a0, 4
  c.or a0, a3
  c.srai a0, 2
  c.addi a0, 1
  c.mv a1, a0
  c.nop
  place rvc_base, 96 + 30
  wide j jump_target

  # LINE OFFSET 0, NOT REACHED
  # Only its first halfword, the tail of the jump, is fetched.
  .fill 15, 2, 0

  # LINE OFFSET 32, JUMP TARGET AT OFFSET 30
  .fill 15, 2, 0
  place rvc_base, 160 + 30
jump_target:
  wide addi s1, s1, 7

  # LINE OFFSET 0, BACK-EDGE AT OFFSET 30
  c.addi s0, -1
  c.mv a1, a0
  c.add a1, a3
  c.slli a1, 2
  c.srli a1, 1
  c.xor a1, a2
  c.or a1, a0
  c.and a1, a3
  c.addw a1, a2
  c.subw a1, a0
  c.sub a1, a2
  c.li a2, 4
  c.addi a2, 1
  c.nop
  place rvc_base, 192 + 30
  wide bnez s0, loop_head

  # LINE OFFSET 32, LOOP EXIT
  c.addi s2, -1
  wide bnez s2, prelude

  li t0, OUTER * (1 + INNER * (2 + 3 + 7))
  sub a0, s1, t0
  snez a0, a0
  addi sp, sp, 16
  ret

rvc_fail:
  li a0, 1
  addi sp, sp, 16
  ret
