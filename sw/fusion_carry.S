#include "common.h"

  .text
  .option norelax
  .option norvc

#define ITERATIONS 32
#define SWEEP_LINES 512

.macro rvc op:vararg
  .option push
  .option rvc
  \op
  .option pop
.endm

.macro expect reg, value
  li t6, \value
  bne \reg, t6, fail
.endm

# Fills up to an offset from a label with addi (32-bit) or c.addi (RVC)
.macro fill_to base, offset, compressed
  .if \compressed
    .rept ((\offset) - (. - \base)) / 2
      rvc c.addi t2, 1
    .endr
  .else
    .rept ((\offset) - (. - \base)) / 4
      addi t2, t2, 1
    .endr
    .rept ((\offset) - (. - \base)) / 2
      rvc c.nop
    .endr
  .endif
.endm

# Head at halfword 13 (14 for c.lui) of the upper window of a line, and a
# 32-bit second instruction at halfword 15 that runs into the next line
.macro pair kind
  .ifc \kind,lui_addi
    lui a0, 0x12345
    addi a0, a0, 0x678
    expect a0, 0x12345678
  .endif
  .ifc \kind,clui_addi
    rvc c.lui a0, 5
    addi a0, a0, 0x33
    expect a0, 0x5033
  .endif
  .ifc \kind,auipc_jalr
1:
    auipc ra, %pcrel_hi(callee)
    jalr ra, %pcrel_lo(1b)(ra)
  .endif
  .ifc \kind,lui_addi_rs1
    lui a0, 0x34567
    addi a0, s7, 5
    expect a0, 105
  .endif
  .ifc \kind,lui_addi_rd
    lui a0, 0x23456
    addi a1, a0, 0x11
    expect a1, 0x23456011
  .endif
  .ifc \kind,lui_addiw
    lui a0, 0x45678
    addiw a0, a0, 0x22
    expect a0, 0x45678022
  .endif
  .ifc \kind,clui_addi_rd
    rvc c.lui a0, 6
    addi a1, a0, 1
    expect a1, 0x6001
  .endif
  .ifc \kind,auipc_jalr_rd
1:
    auipc t1, %pcrel_hi(callee)
    jalr ra, %pcrel_lo(1b)(t1)
  .endif
  .ifc \kind,auipc_addi
1:
    auipc a0, %pcrel_hi(datum)
    addi a0, a0, %pcrel_lo(1b)
    la t6, datum
    bne a0, t6, fail
  .endif
.endm

# One line per site. The lower window holds the entry, the upper window the
# fill and the pair. Entries: straight on, a jump to halfword 8 of the upper
# window, a random branch to the head, a random branch just before the head
# whose taken path jumps back to it, and a call that returns to the head.
.macro site id, kind, entry, compressed
  .balign 64
site_\id:
  .ifc \entry,mid
    j mid_\id
    .balign 32
  .endif
  .ifc \entry,branch
    srli t0, s5, \id % 61
    andi t0, t0, 1
    bnez t0, head_\id
    .balign 32
  .endif
  .ifc \entry,jumpback
    srli t0, s5, \id % 61
    andi t0, t0, 1
  .endif
  .ifnc \entry,mid
    .ifnc \entry,branch
      fill_to site_\id, 0x20, \compressed
    .endif
  .endif
upper_\id:
  fill_to upper_\id, 0x10, \compressed
mid_\id:
  .set .Lhead_offset_\id, 0x1a
  .ifc \kind,clui_addi
    .set .Lhead_offset_\id, 0x1c
  .endif
  .ifc \kind,clui_addi_rd
    .set .Lhead_offset_\id, 0x1c
  .endif
  .ifc \entry,jumpback
    fill_to upper_\id, .Lhead_offset_\id - 4, \compressed
    bnez t0, away_\id
  .else
    .ifc \entry,callret
      fill_to upper_\id, .Lhead_offset_\id - 4, \compressed
      jal ra, back_\id
    .else
      fill_to upper_\id, .Lhead_offset_\id, \compressed
    .endif
  .endif
head_\id:
  pair \kind
  .ifc \entry,jumpback
    j done_\id
away_\id:
    addi s6, s6, 1
    j head_\id
  .endif
  .ifc \entry,callret
    j done_\id
back_\id:
    addi s6, s6, 1
    ret
  .endif
done_\id:
.endm

  .globl main
main:
  mv s9, ra
  li s0, ITERATIONS
  li s1, 0x2545f4914f6cdd1d
  li s6, 0
  li s7, 100

pass:
  # per-pass random bits
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  mv s5, s1

  # fence.i every eighth pass, and an I-cache sweep four passes later
  andi t0, s0, 7
  bnez t0, 1f
  fence.i
1:
  li t1, 4
  bne t0, t1, 2f
  la t3, sweep
  li t4, SWEEP_LINES
3:
  jalr ra, t3
  addi t3, t3, 64
  addi t4, t4, -1
  bnez t4, 3b
2:
  jal s10, sites
  addi s0, s0, -1
  bnez s0, pass

  li a0, 0
  mv ra, s9
  ret

fail:
  li a0, 1
  mv ra, s9
  ret

callee:
  addi s6, s6, 1
  ret

  # SITES
  .balign 64
sites:
  site 0, lui_addi, straight, 0
  site 1, clui_addi, straight, 1
  site 2, auipc_jalr, straight, 0
  site 3, lui_addi_rs1, straight, 1
  site 4, lui_addi_rd, straight, 0
  site 5, lui_addiw, straight, 1
  site 6, clui_addi_rd, straight, 0
  site 7, auipc_jalr_rd, straight, 1
  site 8, auipc_addi, straight, 0
  site 9, lui_addi, mid, 1
  site 10, clui_addi, mid, 0
  site 11, auipc_jalr, mid, 1
  site 12, lui_addi_rs1, mid, 0
  site 13, lui_addi_rd, mid, 1
  site 14, lui_addiw, mid, 0
  site 15, clui_addi_rd, mid, 1
  site 16, auipc_jalr_rd, mid, 0
  site 17, auipc_addi, mid, 1
  site 18, lui_addi, branch, 0
  site 19, clui_addi, branch, 1
  site 20, auipc_jalr, branch, 0
  site 21, lui_addi_rs1, branch, 1
  site 22, lui_addi_rd, branch, 0
  site 23, lui_addiw, branch, 1
  site 24, clui_addi_rd, branch, 0
  site 25, auipc_jalr_rd, branch, 1
  site 26, auipc_addi, branch, 0
  site 27, lui_addi, jumpback, 1
  site 28, clui_addi, jumpback, 0
  site 29, auipc_jalr, jumpback, 1
  site 30, lui_addi_rs1, jumpback, 0
  site 31, lui_addi_rd, jumpback, 1
  site 32, lui_addiw, jumpback, 0
  site 33, clui_addi_rd, jumpback, 1
  site 34, auipc_jalr_rd, jumpback, 0
  site 35, auipc_addi, jumpback, 1
  site 36, lui_addi, callret, 0
  site 37, clui_addi, callret, 1
  site 38, auipc_jalr, callret, 0
  site 39, lui_addi_rs1, callret, 1
  site 40, lui_addi_rd, callret, 0
  site 41, lui_addiw, callret, 1
  site 42, clui_addi_rd, callret, 0
  site 43, auipc_jalr_rd, callret, 1
  site 44, auipc_addi, callret, 0
  site 45, lui_addi, branch, 1
  site 46, clui_addi, branch, 0
  site 47, auipc_jalr, branch, 1
  site 48, lui_addi_rs1, branch, 0
  jr s10

  # One return per line over 32 KiB, every line of the I-cache once
  .balign 4096
sweep:
  .rept SWEEP_LINES
  ret
  .balign 64
  .endr

  .data
  .balign 8
datum:
  .dword 0
