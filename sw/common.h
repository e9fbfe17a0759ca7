#ifndef CLW_SW_COMMON_H
#define CLW_SW_COMMON_H

#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPP_MASK (3 << 11)
#define MSTATUS_FS_INITIAL (1 << 13)

#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9
#define CAUSE_ECALL_M 11
#define CAUSE_FETCH_PAGE 12

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80

#define SATP_BARE 0
#define SATP_SV39 8
#define SATP_SV48 9

/* Test address map of the paged programs */
#define VA_PAGES 0x10000000
#define VA_STRADDLE_FIRST 0x10000000
#define VA_STRADDLE_SECOND 0x10001000
#define VA_JUMP_FIRST 0x10002000
#define VA_JUMP_SECOND 0x10003000
#define VA_USER 0x10004000
#define VA_SWAP 0x10005000
#define VA_NO_EXECUTE 0x10006000
#define VA_UNMAPPED 0x10008000
#define VA_NOT_ACCESSED 0x10009000
#define VA_EDGE 0x1000a000
#define VA_EDGE_NEXT 0x1000b000
#define VA_STRADDLE_FAULT 0x1000c000
#define VA_STRADDLE_FAULT_NEXT 0x1000d000
#define VA_BAD_PPN 0x1000e000
#define VA_MEGA 0x40200000
#define VA_GIGA 0xc0000000
#define VA_TOP39 0x3ffffff000
#define VA_TOP48 0x7ffffffff000
#define RAM_BASE 0x80000000

/* Kernel alias base, the kernel sees physical address p at p + ALIAS */
#define ALIAS39 0xffffffc000000000
#define ALIAS48 0xffff800000000000

/* Phase record of the trap runner, in bytes */
#define PHASE_ENTRY 0
#define PHASE_PRIV 8
#define PHASE_SATP 16
#define PHASE_CAUSE 24
#define PHASE_TVAL 32
#define PHASE_EPC 40
#define PHASE_A0 48
#define PHASE_HOOK 56
#define PHASE_SEEN 64
#define PHASE_SIZE 96

/* Instruction words for code that is split across pages */
#define ENCODE_ADDI(rd, rs1, imm) ((((imm) & 0xfff) << 20) | ((rs1) << 15) | ((rd) << 7) | 0x13)
#define ENCODE_JAL(rd, off) (((((off) >> 20) & 1) << 31) | ((((off) >> 1) & 0x3ff) << 21) | ((((off) >> 11) & 1) << 20) | ((((off) >> 12) & 0xff) << 12) | ((rd) << 7) | 0x6f)
#define LOW_HALF(word) ((word) & 0xffff)
#define HIGH_HALF(word) (((word) >> 16) & 0xffff)

#ifdef __ASSEMBLER__

/* Emit the enclosed instruction in its 32-bit form even where RVC is on. */
.macro wide op:vararg
  .option push
  .option norvc
  \op
  .option pop
.endm

/* Place the next instruction at base + offset. Code that runs long stops the assembler,
   code that runs short leaves zero halfwords (c.unimp) that trap if they are reached. */
.macro place base, offset
  .org \base + \offset, 0
.endm

/* One xorshift64 step on \state, as random_next in random.h */
.macro xorshift state, scratch
  slli \scratch, \state, 13
  xor \state, \state, \scratch
  srli \scratch, \state, 7
  xor \state, \state, \scratch
  slli \scratch, \state, 17
  xor \state, \state, \scratch
.endm

#endif

#endif
