#include "common.h"

  .text
  .option norelax
  .option rvc

#define PASSES 400
#define SEED 0x6c8e9cf5
#define ROUNDS 2
#define VISITS 5

  .globl main
main:
  mv s4, ra
  li s0, PASSES
  li s1, SEED
  li s2, 0
  li a3, 0

  # PASSES
  # sfence.vma clears every micro-op cache line and keeps the I-cache lines,
  # so the first restart of a pass at each plain line goes through the
  # decoders with an I-cache hit.
pass:
  sfence.vma
  li s3, ROUNDS
round:
  xorshift s1, t0
  andi a4, s1, 1
  srli a5, s1, 8
  andi a5, a5, 1
  add s2, s2, a4
  call alu_entry

  srli a4, s1, 1
  andi a4, a4, 1
  srli a5, s1, 9
  andi a5, a5, 1
  add s2, s2, a4
  call branch_entry

  srli a4, s1, 2
  andi a4, a4, 1
  add s2, s2, a4
  call head_entry

  # Each partner leaves its taken slot in the BTB entry that the restart
  # block of its line reads.
  call return_partner
  srli a4, s1, 3
  andi a4, a4, 1
  add s2, s2, a4
  call return_alias_entry

  call jump_partner
  srli a4, s1, 4
  andi a4, a4, 1
  add s2, s2, a4
  call jump_alias_entry

  addi s3, s3, -1
  bnez s3, round
  addi s0, s0, -1
  bnez s0, pass

  # CHECK
  # Every visit adds 1 at its entry and 2 on the fall-through path, which
  # it takes when its selector bit is set.
  li t0, PASSES * ROUNDS * VISITS
  slli t1, s2, 1
  add t0, t0, t1
  sub a0, a3, t0
  snez a0, a0
  mv ra, s4
  ret

  # LINES
  # Each line is entered at halfword 12 of its lower window, so no block
  # starts at halfword 0 and the line has no window copy. The branch at
  # halfword 13 goes to the 32-bit instruction at halfword 15 when its
  # selector is clear, and falls through to it otherwise, so its mispredicts
  # restart there about once in four visits.
  .balign 4096
lines:
  place lines, 0x118
alu_entry:
  c.addi a3, 1
  c.beqz a4, alu_site
  c.addi a3, 2
alu_site:
  wide clz a1, a0
  c.addi a2, 1
  ret

  place lines, 0x158
branch_entry:
  c.addi a3, 1
  c.beqz a4, branch_site
  c.addi a3, 2
branch_site:
  wide bnez a5, branch_over
  c.addi a2, 3
branch_over:
  c.addi a2, 1
  ret

  # The lui is a fusion head whose addi is the first instruction of the
  # upper window, so the pair is split by the block boundary.
  place lines, 0x198
head_entry:
  c.addi a3, 1
  c.beqz a4, head_site
  c.addi a3, 2
head_site:
  wide lui t3, 0x12
  addi t3, t3, 5
  ret

  # The next two lines share the BTB set and tag of their partners 64 KiB
  # on (start bits 16 and 6 flipped), whose blocks start at halfword 15 and
  # are taken there. A restart at the line's 32-bit instruction then reads
  # a taken slot at halfword 15, which holds no transfer.
  place lines, 0x1d8
return_alias_entry:
  c.addi a3, 1
  c.beqz a4, return_alias_site
  c.addi a3, 2
return_alias_site:
  wide srai a0, a0, 0x29
  c.addi a2, 1
  ret

  place lines, 0x258
jump_alias_entry:
  c.addi a3, 1
  c.beqz a4, jump_alias_site
  c.addi a3, 2
jump_alias_site:
  wide clz a1, a2
  c.addi a2, 1
  ret

  # PARTNERS
  place lines, 0x1019e
return_partner:
  ret

  place lines, 0x1021e
jump_partner:
  c.j jump_partner_back
jump_partner_back:
  ret
