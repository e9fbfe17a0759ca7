#include "common.h"

  .text
  .option norelax
  .option norvc

  .set check_number, 0

.macro expect reg, value
  .set check_number, check_number + 1
  li t6, \value
  li s11, check_number
  bne \reg, t6, isa_fail
.endm

.macro expect_register reg, other
  .set check_number, check_number + 1
  li s11, check_number
  bne \reg, \other, isa_fail
.endm

.macro set_single freg, bits
  li t5, \bits
  fmv.w.x \freg, t5
.endm

.macro set_double freg, bits
  li t5, \bits
  fmv.d.x \freg, t5
.endm

.macro expect_single freg, bits
  fmv.x.w t5, \freg
  zext.w t5, t5
  expect t5, \bits
.endm

.macro expect_double freg, bits
  fmv.x.d t5, \freg
  expect t5, \bits
.endm

.macro taken op, first, second
  .set check_number, check_number + 1
  li t0, \first
  li t1, \second
  li s11, check_number
  \op t0, t1, 1f
  j isa_fail
1:
.endm

.macro not_taken op, first, second
  .set check_number, check_number + 1
  li t0, \first
  li t1, \second
  li s11, check_number
  \op t0, t1, 1f
  j 2f
1:
  j isa_fail
2:
.endm

.macro amo_word op, operand, result
  li a2, 5
  sw a2, 0(s0)
  li a2, \operand
  \op a0, a2, (s0)
  expect a0, 5
  lw a1, 0(s0)
  expect a1, \result
.endm

.macro amo_double op, operand, result
  li a2, 0x500000005
  sd a2, 0(s1)
  li a2, \operand
  \op a0, a2, (s1)
  expect a0, 0x500000005
  ld a1, 0(s1)
  expect a1, \result
.endm

  .globl main
main:
  mv s10, ra
  la s0, word_area
  la s1, double_area

  # UPPER IMMEDIATES AND JUMPS
  lui a0, 0xfffff
  expect a0, 0xfffffffffffff000
1:
  auipc a0, 0
  la a1, 1b
  expect_register a0, a1

  jal ra, 2f
3:
  j isa_fail
2:
  la a1, 3b
  expect_register ra, a1
  la t0, 4f
  jalr a2, 4(t0)
4:
  j isa_fail
  la a1, 4b
  expect_register a2, a1

  # BRANCHES
  taken beq, 7, 7
  not_taken beq, 7, 8
  taken bne, 7, 8
  not_taken bne, 7, 7
  taken blt, -1, 1
  not_taken blt, 1, -1
  taken bge, 1, -1
  taken bge, 3, 3
  not_taken bge, -1, 1
  taken bltu, 1, -1
  not_taken bltu, -1, 1
  taken bgeu, -1, 1
  not_taken bgeu, 1, -1

  # LOADS AND STORES
  li a0, 0x8081828384858687
  sd a0, 0(s1)
  lb a1, 0(s1)
  expect a1, 0xffffffffffffff87
  lbu a1, 0(s1)
  expect a1, 0x87
  lh a1, 2(s1)
  expect a1, 0xffffffffffff8485
  lhu a1, 2(s1)
  expect a1, 0x8485
  lw a1, 4(s1)
  expect a1, 0xffffffff80818283
  lwu a1, 4(s1)
  expect a1, 0x80818283
  ld a1, 0(s1)
  expect a1, 0x8081828384858687
  li a2, 0x11
  sb a2, 1(s1)
  li a2, 0x2233
  sh a2, 2(s1)
  li a2, 0x44556677
  sw a2, 4(s1)
  ld a1, 0(s1)
  expect a1, 0x4455667722331187
  li a2, -2
  sd a2, 8(s1)
  ld a1, 8(s1)
  expect a1, -2

  # IMMEDIATE ARITHMETIC
  li a0, 100
  addi a1, a0, -101
  expect a1, -1
  slti a1, a1, 0
  expect a1, 1
  li a0, 5
  sltiu a1, a0, -1
  expect a1, 1
  sltiu a1, a0, 5
  expect a1, 0
  li a0, 0xff
  xori a1, a0, -1
  expect a1, 0xffffffffffffff00
  ori a1, a0, 0x700
  expect a1, 0x7ff
  andi a1, a0, 0x3c
  expect a1, 0x3c
  li a0, 1
  slli a1, a0, 63
  expect a1, 0x8000000000000000
  srli a2, a1, 63
  expect a2, 1
  srai a2, a1, 63
  expect a2, -1

  # REGISTER ARITHMETIC
  li a0, 40
  li a1, -12
  add a2, a0, a1
  expect a2, 28
  sub a2, a1, a0
  expect a2, -52
  slt a2, a1, a0
  expect a2, 1
  sltu a2, a1, a0
  expect a2, 0
  li a0, 0xf0f0
  li a1, 0xff00
  xor a2, a0, a1
  expect a2, 0x0ff0
  or a2, a0, a1
  expect a2, 0xfff0
  and a2, a0, a1
  expect a2, 0xf000
  li a0, 0x8000000000000010
  li a1, 65
  sll a2, a0, a1
  expect a2, 0x20
  srl a2, a0, a1
  expect a2, 0x4000000000000008
  sra a2, a0, a1
  expect a2, 0xc000000000000008

  # WORD FORMS
  li a0, 0x7fffffff
  addiw a1, a0, 1
  expect a1, 0xffffffff80000000
  li a0, 1
  slliw a1, a0, 31
  expect a1, 0xffffffff80000000
  srliw a2, a1, 31
  expect a2, 1
  sraiw a2, a1, 31
  expect a2, -1
  li a0, 0x7fffffff
  li a1, 1
  addw a2, a0, a1
  expect a2, 0xffffffff80000000
  li a0, 0x100000000
  subw a2, a0, a1
  expect a2, -1
  li a0, 0x40000000
  li a1, 33
  sllw a2, a0, a1
  expect a2, 0xffffffff80000000
  li a0, 0x80000000
  srlw a2, a0, a1
  expect a2, 0x40000000
  sraw a2, a0, a1
  expect a2, 0xffffffffc0000000

  # MULTIPLY AND DIVIDE
  li a0, 7
  li a1, -3
  mul a2, a0, a1
  expect a2, -21
  li a0, 0x8000000000000000
  li a1, 4
  mulh a2, a0, a1
  expect a2, -2
  mulhu a2, a0, a1
  expect a2, 2
  li a0, -1
  li a1, -1
  mulhsu a2, a0, a1
  expect a2, -1
  li a0, 0x7fffffff
  li a1, 2
  mulw a2, a0, a1
  expect a2, -2
  li a0, -21
  li a1, 4
  div a2, a0, a1
  expect a2, -5
  rem a2, a0, a1
  expect a2, -1
  li a0, 100
  li a1, 7
  divu a2, a0, a1
  expect a2, 14
  remu a2, a0, a1
  expect a2, 2
  div a2, a0, zero
  expect a2, -1
  divu a2, a0, zero
  expect a2, -1
  rem a2, a0, zero
  expect a2, 100
  remu a2, a0, zero
  expect a2, 100
  li a0, 0x1ffffffec
  li a1, 3
  divw a2, a0, a1
  expect a2, -6
  remw a2, a0, a1
  expect a2, -2
  li a0, 0xfffffff0
  li a1, 16
  divuw a2, a0, a1
  expect a2, 0x0fffffff
  li a1, 7
  remuw a2, a0, a1
  expect a2, 2

  # ZBA
  li a0, 5
  li a1, 3
  sh1add a2, a0, a1
  expect a2, 13
  sh2add a2, a0, a1
  expect a2, 23
  sh3add a2, a0, a1
  expect a2, 43
  li a0, 0xffffffff80000001
  li a1, 0x10
  add.uw a2, a0, a1
  expect a2, 0x80000011
  sh1add.uw a2, a0, a1
  expect a2, 0x100000012
  sh2add.uw a2, a0, a1
  expect a2, 0x200000014
  sh3add.uw a2, a0, a1
  expect a2, 0x400000018
  slli.uw a2, a0, 4
  expect a2, 0x800000010

  # ZBB LOGIC AND COUNTS
  li a0, 0xff00
  li a1, 0x0ff0
  andn a2, a0, a1
  expect a2, 0xf000
  li a0, 0xf0
  li a1, 0xfffffffffffffff0
  orn a2, a0, a1
  expect a2, 0xff
  li a0, 0xff
  li a1, 0x0f
  xnor a2, a0, a1
  expect a2, 0xffffffffffffff0f
  li a0, 0x100000000
  clz a2, a0
  expect a2, 31
  ctz a2, a0
  expect a2, 32
  ctzw a2, a0
  expect a2, 32
  clz a2, zero
  expect a2, 64
  clzw a2, zero
  expect a2, 32
  li a0, 0x10000
  clzw a2, a0
  expect a2, 15
  li a0, 0x80
  ctzw a2, a0
  expect a2, 7
  li a0, 0xff00ff
  cpop a2, a0
  expect a2, 16
  li a0, 0xffffffff0000000f
  cpopw a2, a0
  expect a2, 4

  # ZBB MIN, MAX AND EXTENSION
  li a0, -1
  li a1, 1
  max a2, a0, a1
  expect a2, 1
  maxu a2, a0, a1
  expect a2, -1
  min a2, a0, a1
  expect a2, -1
  minu a2, a0, a1
  expect a2, 1
  li a0, 0x80
  sext.b a2, a0
  expect a2, 0xffffffffffffff80
  li a0, 0x8001
  sext.h a2, a0
  expect a2, 0xffffffffffff8001
  li a0, 0xfffffffffff12345
  zext.h a2, a0
  expect a2, 0x2345

  # ZBB ROTATES AND BYTES
  li a0, 0x8000000000000001
  li a1, 4
  rol a2, a0, a1
  expect a2, 0x18
  ror a2, a0, a1
  expect a2, 0x1800000000000000
  rori a2, a0, 4
  expect a2, 0x1800000000000000
  li a0, 0x80000001
  rolw a2, a0, a1
  expect a2, 0x18
  rorw a2, a0, a1
  expect a2, 0x18000000
  li a0, 1
  roriw a2, a0, 1
  expect a2, 0xffffffff80000000
  li a0, 0x01000000ff000010
  orc.b a2, a0
  expect a2, 0xff000000ff0000ff
  li a0, 0x0102030405060708
  rev8 a2, a0
  expect a2, 0x0807060504030201

  # ZBS
  li a0, 0xff
  li a1, 3
  bclr a2, a0, a1
  expect a2, 0xf7
  bclri a2, a0, 7
  expect a2, 0x7f
  li a0, 0x100
  li a1, 72
  bext a2, a0, a1
  expect a2, 1
  bexti a2, a0, 63
  expect a2, 0
  li a1, 63
  binv a2, zero, a1
  expect a2, 0x8000000000000000
  li a0, 0xff
  binvi a2, a0, 0
  expect a2, 0xfe
  li a1, 40
  bset a2, zero, a1
  expect a2, 0x10000000000
  bseti a2, zero, 1
  expect a2, 2

  # SINGLE ARITHMETIC
  set_single fa0, 0x40400000
  set_single fa1, 0x3fc00000
  set_single fa2, 0xbf800000
  fadd.s fa3, fa0, fa1
  expect_single fa3, 0x40900000
  fsub.s fa3, fa0, fa1
  expect_single fa3, 0x3fc00000
  fmul.s fa3, fa0, fa1
  expect_single fa3, 0x40900000
  fdiv.s fa3, fa0, fa1
  expect_single fa3, 0x40000000
  set_single fa4, 0x41100000
  fsqrt.s fa3, fa4
  expect_single fa3, 0x40400000
  fmin.s fa3, fa0, fa1
  expect_single fa3, 0x3fc00000
  fmax.s fa3, fa0, fa1
  expect_single fa3, 0x40400000
  fsgnj.s fa3, fa0, fa2
  expect_single fa3, 0xc0400000
  fsgnjn.s fa3, fa0, fa2
  expect_single fa3, 0x40400000
  fsgnjx.s fa3, fa3, fa2
  expect_single fa3, 0xc0400000
  fmv.x.w a0, fa3
  expect a0, 0xffffffffc0400000

  # SINGLE COMPARE AND CLASS
  feq.s a0, fa0, fa0
  expect a0, 1
  flt.s a0, fa1, fa0
  expect a0, 1
  fle.s a0, fa0, fa1
  expect a0, 0
  fclass.s a0, fa3
  expect a0, 0x2
  fmv.w.x fa4, zero
  fclass.s a0, fa4
  expect a0, 0x10
  set_single fa4, 0x00000001
  fclass.s a0, fa4
  expect a0, 0x20
  set_single fa4, 0x7f800000
  fclass.s a0, fa4
  expect a0, 0x80

  # SINGLE CONVERSIONS
  fcvt.w.s a0, fa3, rtz
  expect a0, -3
  fadd.s fa4, fa0, fa1
  fcvt.wu.s a0, fa4, rtz
  expect a0, 4
  fcvt.l.s a0, fa3, rtz
  expect a0, -3
  fcvt.lu.s a0, fa0, rtz
  expect a0, 3
  li a0, -7
  fcvt.s.w fa4, a0
  expect_single fa4, 0xc0e00000
  li a0, 0xffffffff
  fcvt.s.wu fa4, a0
  expect_single fa4, 0x4f800000
  li a0, 0x10000000000
  fcvt.s.l fa4, a0
  expect_single fa4, 0x53800000
  li a0, -1
  fcvt.s.lu fa4, a0
  expect_single fa4, 0x5f800000

  # SINGLE FUSED MULTIPLY-ADD
  fmadd.s fa3, fa0, fa1, fa1
  expect_single fa3, 0x40c00000
  fmsub.s fa3, fa0, fa1, fa1
  expect_single fa3, 0x40400000
  fnmsub.s fa3, fa0, fa1, fa1
  expect_single fa3, 0xc0400000
  fnmadd.s fa3, fa0, fa1, fa1
  expect_single fa3, 0xc0c00000

  # DOUBLE ARITHMETIC
  set_double fs0, 0x4008000000000000
  set_double fs1, 0x3ff8000000000000
  set_double fs2, 0xbff0000000000000
  fadd.d fs3, fs0, fs1
  expect_double fs3, 0x4012000000000000
  fsub.d fs3, fs0, fs1
  expect_double fs3, 0x3ff8000000000000
  fmul.d fs3, fs0, fs1
  expect_double fs3, 0x4012000000000000
  fdiv.d fs3, fs0, fs1
  expect_double fs3, 0x4000000000000000
  set_double fs4, 0x4022000000000000
  fsqrt.d fs3, fs4
  expect_double fs3, 0x4008000000000000
  fmin.d fs3, fs0, fs1
  expect_double fs3, 0x3ff8000000000000
  fmax.d fs3, fs0, fs1
  expect_double fs3, 0x4008000000000000
  fsgnj.d fs3, fs0, fs2
  expect_double fs3, 0xc008000000000000
  fsgnjn.d fs3, fs0, fs2
  expect_double fs3, 0x4008000000000000
  fsgnjx.d fs3, fs3, fs2
  expect_double fs3, 0xc008000000000000

  # DOUBLE COMPARE AND CLASS
  feq.d a0, fs0, fs1
  expect a0, 0
  flt.d a0, fs1, fs0
  expect a0, 1
  fle.d a0, fs0, fs0
  expect a0, 1
  fclass.d a0, fs3
  expect a0, 0x2
  set_double fs4, 0x7ff8000000000000
  fclass.d a0, fs4
  expect a0, 0x200

  # DOUBLE CONVERSIONS
  fcvt.w.d a0, fs3, rtz
  expect a0, -3
  fcvt.wu.d a0, fs0, rtz
  expect a0, 3
  fcvt.l.d a0, fs3, rtz
  expect a0, -3
  fadd.d fs4, fs0, fs1
  fcvt.lu.d a0, fs4, rtz
  expect a0, 4
  li a0, -7
  fcvt.d.w fs4, a0
  expect_double fs4, 0xc01c000000000000
  li a0, 0xffffffff
  fcvt.d.wu fs4, a0
  expect_double fs4, 0x41efffffffe00000
  li a0, 0x10000000000
  fcvt.d.l fs4, a0
  expect_double fs4, 0x4270000000000000
  li a0, -1
  fcvt.d.lu fs4, a0
  expect_double fs4, 0x43f0000000000000
  fcvt.s.d fa4, fs1
  expect_single fa4, 0x3fc00000
  fcvt.d.s fs4, fa0
  expect_double fs4, 0x4008000000000000

  # DOUBLE FUSED MULTIPLY-ADD
  fmadd.d fs3, fs0, fs1, fs1
  expect_double fs3, 0x4018000000000000
  fmsub.d fs3, fs0, fs1, fs1
  expect_double fs3, 0x4008000000000000
  fnmsub.d fs3, fs0, fs1, fs1
  expect_double fs3, 0xc008000000000000
  fnmadd.d fs3, fs0, fs1, fs1
  expect_double fs3, 0xc018000000000000

  # FLOATING-POINT LOADS AND STORES
  fsw fa0, 16(s1)
  lwu a0, 16(s1)
  expect a0, 0x40400000
  flw fa5, 16(s1)
  expect_single fa5, 0x40400000
  fsd fs0, 24(s1)
  ld a0, 24(s1)
  expect a0, 0x4008000000000000
  fld fs5, 24(s1)
  expect_double fs5, 0x4008000000000000

  # ATOMICS
  amo_word amoswap.w, -3, -3
  amo_word amoadd.w, -3, 2
  amo_word amoxor.w, -3, -8
  amo_word amoand.w, -3, 5
  amo_word amoor.w, -3, -3
  amo_word amomin.w, -3, -3
  amo_word amomax.w, -3, 5
  amo_word amominu.w, -3, 5
  amo_word amomaxu.w, -3, -3
  amo_double amoswap.d, -3, -3
  amo_double amoadd.d, -3, 0x500000002
  amo_double amoxor.d, -3, 0xfffffffafffffff8
  amo_double amoand.d, -3, 0x500000005
  amo_double amoor.d, -3, -3
  amo_double amomin.d, -3, -3
  amo_double amomax.d, -3, 0x500000005
  amo_double amominu.d, -3, 0x500000005
  amo_double amomaxu.d, -3, -3

  li a2, 9
  sw a2, 0(s0)
  lr.w a0, (s0)
  addi a0, a0, 1
  sc.w a1, a0, (s0)
  bnez a1, isa_fail
  lw a0, 0(s0)
  expect a0, 10
  li a2, 0x900000000
  sd a2, 0(s1)
  lr.d a0, (s1)
  addi a0, a0, 1
  sc.d a1, a0, (s1)
  bnez a1, isa_fail
  ld a0, 0(s1)
  expect a0, 0x900000001

  # CSR ACCESS
  li a1, 0xf0
  csrrw zero, mscratch, a1
  li a1, 0x0f
  csrrs a0, mscratch, a1
  expect a0, 0xf0
  li a1, 0x30
  csrrc a0, mscratch, a1
  expect a0, 0xff
  csrrwi a0, mscratch, 0x15
  expect a0, 0xcf
  csrrsi a0, mscratch, 0x0a
  expect a0, 0x15
  csrrci a0, mscratch, 0x03
  expect a0, 0x1f
  csrr a0, mscratch
  expect a0, 0x1c

  # FENCES
  fence
  fence r, r
  fence.tso
  fence.i

  # ECALL AND EBREAK
  la t0, isa_trap
  csrw mtvec, t0
  li s9, 0
  ecall
  expect s9, CAUSE_ECALL_M
  ebreak
  expect s9, 3
  la t0, trap_unexpected
  csrw mtvec, t0

  # COMPRESSED
  .option push
  .option rvc
  mv s2, sp
  c.addi16sp sp, -64
  addi a0, s2, -64
  expect_register sp, a0
  c.addi4spn a0, sp, 16
  addi a1, sp, 16
  expect_register a0, a1

  li a1, 0x1122334489abcdef
  c.sd a1, 0(a0)
  c.ld a2, 0(a0)
  expect a2, 0x1122334489abcdef
  c.sw a1, 8(a0)
  c.lw a3, 8(a0)
  expect a3, 0xffffffff89abcdef
  fmv.d.x fa0, a1
  c.fsd fa0, 16(a0)
  c.fld fa1, 16(a0)
  expect_double fa1, 0x1122334489abcdef
  c.sdsp a1, 40(sp)
  c.ldsp a4, 40(sp)
  expect a4, 0x1122334489abcdef
  c.swsp a1, 48(sp)
  c.lwsp a4, 48(sp)
  expect a4, 0xffffffff89abcdef
  c.fsdsp fa0, 56(sp)
  c.fldsp fa2, 56(sp)
  expect_double fa2, 0x1122334489abcdef

  c.nop
  c.li a5, -32
  expect a5, -32
  c.addi a5, 31
  expect a5, -1
  li a5, 0x7fffffff
  c.addiw a5, 1
  expect a5, 0xffffffff80000000
  c.lui a3, 0xfffe0
  expect a3, 0xfffffffffffe0000
  c.lui a3, 1
  expect a3, 0x1000

  li s0, 0x8000000000000f00
  c.srli s0, 4
  expect s0, 0x08000000000000f0
  li s0, 0x8000000000000f00
  c.srai s0, 4
  expect s0, 0xf8000000000000f0
  c.andi s0, 0x1f
  expect s0, 0x10
  li a4, 1
  c.slli a4, 63
  expect a4, 0x8000000000000000

  li s0, 0x50
  li s1, 0x3c
  mv a2, s0
  c.sub a2, s1
  expect a2, 0x14
  mv a2, s0
  c.xor a2, s1
  expect a2, 0x6c
  mv a2, s0
  c.or a2, s1
  expect a2, 0x7c
  mv a2, s0
  c.and a2, s1
  expect a2, 0x10
  li a2, 0x100000000
  li a3, 1
  c.subw a2, a3
  expect a2, -1
  li a2, 0x7fffffff
  c.addw a2, a3
  expect a2, 0xffffffff80000000
  c.mv a4, a3
  expect a4, 1
  c.add a4, a3
  expect a4, 2

  .set check_number, check_number + 1
  li s11, check_number
  c.j 5f
  j isa_fail
5:
  li a2, 0
  c.beqz a2, 6f
  j isa_fail
6:
  c.bnez a2, isa_compressed_fail
  li a2, 1
  c.bnez a2, 7f
  j isa_fail
7:
  c.beqz a2, isa_compressed_fail
  la t0, 8f
  c.jr t0
  j isa_fail
8:
  la t0, isa_compressed_leaf
  li a2, 0
  c.jalr t0
9:
  expect a2, 0x66
  la a1, 9b
  expect_register ra, a1

  c.addi16sp sp, 64
  expect_register sp, s2
  .option pop

  mv ra, s10
  li a0, 0
  ret

  .option push
  .option rvc
isa_compressed_leaf:
  c.li a2, 6
  c.slli a2, 4
  c.addi a2, 6
  c.jr ra

isa_compressed_fail:
  c.j isa_fail
  .option pop

isa_fail:
  mv a0, s11
  mv ra, s10
  ret

  # Leave the trap with mepc past the 32-bit ecall or ebreak.
  .balign 4
isa_trap:
  csrr s9, mcause
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret

  .data
  .balign 8
word_area:
  .space 8
double_area:
  .space 32
