#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vclw_decode.h"
#include "clw_decode_model.h"
#include "clw_rvc.h"
#include "decode_hint.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// PORT LAYOUT
constexpr int kSlots = 16;
constexpr int kLanes = 8;
constexpr int kRecordBits = 194;
constexpr uint64_t kTimeoutCycles = 2000;

// A full buffer of 32 records drains in about ten cycles behind the
// three-cycle pipeline, so a head that does not wait leaves well inside this.
constexpr uint64_t kCarryWaitLimit = 20;

// Field positions of clw_pd_inst_t, from bit 0
constexpr int kExcSecondLsb = 0;
constexpr int kExcCauseLsb = 1;
constexpr int kExcValidLsb = 5;
constexpr int kPredTargetLsb = 6;
constexpr int kPredTakenLsb = 70;
constexpr int kRawLsb = 71;
constexpr int kEobLsb = 103;
constexpr int kOffsetLsb = 104;
constexpr int kFtqIdxLsb = 109;
constexpr int kPcLsb = 115;
constexpr int kHintLsb = 179;

template <typename Words>
void put_bits(Words& words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

template <typename Words>
uint32_t get_bit(const Words& words, int position) {
  return (words[position / 32] >> (position % 32)) & 1;
}

// INSTRUCTION TABLE
struct Pattern {
  const char* name;
  uint32_t mask;
  uint32_t match;
};

constexpr uint32_t kMaskR = 0xfe00707f;
constexpr uint32_t kMaskI = 0x0000707f;
constexpr uint32_t kMaskOp = 0x0000007f;
constexpr uint32_t kMaskSh6 = 0xfc00707f;
constexpr uint32_t kMaskUnary = 0xfff0707f;
constexpr uint32_t kMaskFpRm = 0xfe00007f;
constexpr uint32_t kMaskFpRs2 = 0xfff0007f;

constexpr uint32_t r_type(uint32_t funct7, uint32_t funct3, uint32_t opcode) {
  return (funct7 << 25) | (funct3 << 12) | opcode;
}
constexpr uint32_t i_type(uint32_t funct3, uint32_t opcode) { return (funct3 << 12) | opcode; }
constexpr uint32_t fp_op(uint32_t funct5, uint32_t format) { return (funct5 << 27) | (format << 25) | 0x53; }

std::vector<Pattern> build_patterns() {
  std::vector<Pattern> table = {
      {"lui", kMaskOp, 0x37},
      {"auipc", kMaskOp, 0x17},
      {"jal", kMaskOp, 0x6f},
      {"jalr", kMaskI, i_type(0, 0x67)},
      {"fence", kMaskI, i_type(0, 0x0f)},
      {"fence.i", kMaskI, i_type(1, 0x0f)},
      {"ecall", 0xffffffff, 0x00000073},
      {"ebreak", 0xffffffff, 0x00100073},
      {"sret", 0xffffffff, 0x10200073},
      {"mret", 0xffffffff, 0x30200073},
      {"wfi", 0xffffffff, 0x10500073},
      {"sfence.vma", 0xfe007fff, 0x12000073},
      {"addiw", kMaskI, i_type(0, 0x1b)},
      {"slli", kMaskSh6, i_type(1, 0x13)},
      {"srli", kMaskSh6, i_type(5, 0x13)},
      {"srai", kMaskSh6, 0x40000000 | i_type(5, 0x13)},
      {"rori", kMaskSh6, 0x60000000 | i_type(5, 0x13)},
      {"bclri", kMaskSh6, 0x48000000 | i_type(1, 0x13)},
      {"bseti", kMaskSh6, 0x28000000 | i_type(1, 0x13)},
      {"binvi", kMaskSh6, 0x68000000 | i_type(1, 0x13)},
      {"bexti", kMaskSh6, 0x48000000 | i_type(5, 0x13)},
      {"clz", kMaskUnary, 0x60001013},
      {"ctz", kMaskUnary, 0x60101013},
      {"cpop", kMaskUnary, 0x60201013},
      {"sext.b", kMaskUnary, 0x60401013},
      {"sext.h", kMaskUnary, 0x60501013},
      {"orc.b", kMaskUnary, 0x28705013},
      {"rev8", kMaskUnary, 0x6b805013},
      {"slliw", kMaskR, r_type(0x00, 1, 0x1b)},
      {"srliw", kMaskR, r_type(0x00, 5, 0x1b)},
      {"sraiw", kMaskR, r_type(0x20, 5, 0x1b)},
      {"roriw", kMaskR, r_type(0x30, 5, 0x1b)},
      {"slli.uw", kMaskSh6, 0x08000000 | i_type(1, 0x1b)},
      {"clzw", kMaskUnary, 0x6000101b},
      {"ctzw", kMaskUnary, 0x6010101b},
      {"cpopw", kMaskUnary, 0x6020101b},
      {"zext.h", kMaskUnary, 0x0800403b},
      {"fsqrt.s", kMaskFpRs2, fp_op(0x0b, 0)},
      {"fsqrt.d", kMaskFpRs2, fp_op(0x0b, 1)},
      {"fcvt.s.d", kMaskFpRs2, fp_op(0x08, 0) | (1u << 20)},
      {"fcvt.d.s", kMaskFpRs2, fp_op(0x08, 1)},
      {"fmv.x.w", kMaskUnary, fp_op(0x1c, 0)},
      {"fmv.x.d", kMaskUnary, fp_op(0x1c, 1)},
      {"fclass.s", kMaskUnary, fp_op(0x1c, 0) | (1u << 12)},
      {"fclass.d", kMaskUnary, fp_op(0x1c, 1) | (1u << 12)},
      {"fmv.w.x", kMaskUnary, fp_op(0x1e, 0)},
      {"fmv.d.x", kMaskUnary, fp_op(0x1e, 1)},
  };

  const uint32_t op_funct3[] = {0, 1, 2, 3, 4, 5, 6, 7};
  for (uint32_t funct3 : op_funct3) {
    table.push_back({"op", kMaskR, r_type(0x00, funct3, 0x33)});
    table.push_back({"mul/div", kMaskR, r_type(0x01, funct3, 0x33)});
  }
  for (uint32_t funct3 : {0u, 5u, 4u, 6u, 7u}) {
    table.push_back({"sub/sra/xnor/orn/andn", kMaskR, r_type(0x20, funct3, 0x33)});
  }
  for (uint32_t funct3 : {2u, 4u, 6u}) {
    table.push_back({"shNadd", kMaskR, r_type(0x10, funct3, 0x33)});
    table.push_back({"shNadd.uw", kMaskR, r_type(0x10, funct3, 0x3b)});
  }
  for (uint32_t funct3 : {4u, 5u, 6u, 7u}) {
    table.push_back({"min/max", kMaskR, r_type(0x05, funct3, 0x33)});
    table.push_back({"divw/remw", kMaskR, r_type(0x01, funct3, 0x3b)});
  }
  for (uint32_t funct3 : {1u, 5u}) {
    table.push_back({"rol/ror", kMaskR, r_type(0x30, funct3, 0x33)});
    table.push_back({"rolw/rorw", kMaskR, r_type(0x30, funct3, 0x3b)});
    table.push_back({"bclr/bext", kMaskR, r_type(0x24, funct3, 0x33)});
  }
  table.push_back({"binv", kMaskR, r_type(0x34, 1, 0x33)});
  table.push_back({"bset", kMaskR, r_type(0x14, 1, 0x33)});
  for (uint32_t funct3 : {0u, 1u, 5u}) {
    table.push_back({"addw/sllw/srlw", kMaskR, r_type(0x00, funct3, 0x3b)});
  }
  table.push_back({"subw", kMaskR, r_type(0x20, 0, 0x3b)});
  table.push_back({"sraw", kMaskR, r_type(0x20, 5, 0x3b)});
  table.push_back({"mulw", kMaskR, r_type(0x01, 0, 0x3b)});
  table.push_back({"add.uw", kMaskR, r_type(0x04, 0, 0x3b)});
  for (uint32_t funct3 : {0u, 2u, 3u, 4u, 6u, 7u}) {
    table.push_back({"op-imm", kMaskI, i_type(funct3, 0x13)});
  }
  for (uint32_t funct3 : {0u, 1u, 4u, 5u, 6u, 7u}) {
    table.push_back({"branch", kMaskI, i_type(funct3, 0x63)});
  }
  for (uint32_t funct3 = 0; funct3 < 7; ++funct3) {
    table.push_back({"load", kMaskI, i_type(funct3, 0x03)});
  }
  for (uint32_t funct3 = 0; funct3 < 4; ++funct3) {
    table.push_back({"store", kMaskI, i_type(funct3, 0x23)});
  }
  for (uint32_t funct3 : {2u, 3u}) {
    table.push_back({"fp load", kMaskI, i_type(funct3, 0x07)});
    table.push_back({"fp store", kMaskI, i_type(funct3, 0x27)});
    table.push_back({"lr", 0xf9f0707f, (0x02u << 27) | i_type(funct3, 0x2f)});
    table.push_back({"sc", 0xf800707f, (0x03u << 27) | i_type(funct3, 0x2f)});
    for (uint32_t funct5 : {0x01u, 0x00u, 0x04u, 0x0cu, 0x08u, 0x10u, 0x14u, 0x18u, 0x1cu}) {
      table.push_back({"amo", 0xf800707f, (funct5 << 27) | i_type(funct3, 0x2f)});
    }
  }
  for (uint32_t funct3 : {1u, 2u, 3u, 5u, 6u, 7u}) {
    table.push_back({"csr", kMaskI, i_type(funct3, 0x73)});
  }
  for (uint32_t format : {0u, 1u}) {
    for (uint32_t funct5 : {0u, 1u, 2u, 3u}) {
      table.push_back({"fp arith", kMaskFpRm, fp_op(funct5, format)});
    }
    for (uint32_t funct3 : {0u, 1u, 2u}) {
      table.push_back({"fsgnj", kMaskR, fp_op(0x04, format) | (funct3 << 12)});
      table.push_back({"fcmp", kMaskR, fp_op(0x14, format) | (funct3 << 12)});
    }
    for (uint32_t funct3 : {0u, 1u}) {
      table.push_back({"fmin/fmax", kMaskR, fp_op(0x05, format) | (funct3 << 12)});
    }
    for (uint32_t rs2 = 0; rs2 < 4; ++rs2) {
      table.push_back({"fcvt to int", kMaskFpRs2, fp_op(0x18, format) | (rs2 << 20)});
      table.push_back({"fcvt from int", kMaskFpRs2, fp_op(0x1a, format) | (rs2 << 20)});
    }
    for (uint32_t opcode : {0x43u, 0x47u, 0x4bu, 0x4fu}) {
      table.push_back({"fma", 0x0600007f, (format << 25) | opcode});
    }
  }
  return table;
}

// CARRIED INSTRUCTIONS
// Role of the head delivered just before a carried instruction
enum CarryCase { kCarryNone, kCarryDropped, kCarryKeptFused, kCarryKeptOther };

// The head's role is kept when the carried first halfword has the opcode and
// funct3 of the head's tail kind and the head's rd.
bool carried_can_be_tail(uint32_t head_bits, uint32_t carried_halfword) {
  const ClwDecoded head = clw_decode_inst(head_bits);
  const uint32_t head_rd = (head.inst >> 7) & 31;
  const uint32_t opcode = carried_halfword & 0x7f;
  const uint32_t funct3 = (carried_halfword >> 12) & 7;
  const uint32_t rd = (carried_halfword >> 7) & 31;
  const uint32_t tail_opcode = head.lui ? 0x13 : 0x67;
  return opcode == tail_opcode && funct3 == 0 && rd == head_rd;
}

// Hint of a head whose role predecode dropped. lui and auipc have no tail
// role, so rd goes with it.
uint64_t decode_hint_without_head(uint32_t bits) {
  const uint64_t hint = decode_hint(bits) & ~(uint64_t{3} << 12);
  const bool tail = ((hint >> 10) & 3) != CLW_FUSE_NONE;
  return tail ? hint : hint & ~(uint64_t{31} << 5);
}

// One record of the feed with the hint the bench writes for it
struct FeedRecord {
  ClwDecodeInst inst;
  uint64_t hint = 0;
  bool held = false;           // carried record, written a block later
  bool timed = false;          // its head's timing is checked
  CarryCase carry = kCarryNone;
  uint64_t release_after = 0;  // checked micro-ops before the write may go
  uint64_t gap = 0;            // further cycles before the write
  uint64_t waited = 0;
  bool met = false;
};

// TESTBENCH
class Testbench {
 public:
  explicit Testbench(uint32_t seed) : random_(seed), patterns_(build_patterns()) {
    top_ = std::make_unique<Vclw_decode>();
    top_->clk = 0;
    top_->rst_n = 0;
    top_->uopq_dec_ready = 0;
    top_->rec_ifu_kill = 0;
    top_->pd_dec_count = 0;
    top_->eval();
    for (int cycle = 0; cycle < 3; ++cycle) {
      clock();
    }
    top_->rst_n = 1;
    top_->eval();
  }

  ~Testbench() { top_->final(); }

  int errors() const { return errors_; }
  uint64_t class_count(bool compressed, int uop_class) const { return class_count_[compressed][uop_class]; }
  uint64_t checked() const { return checked_; }

  uint32_t random_word() { return static_cast<uint32_t>(random_()); }
  uint32_t random_below(uint32_t limit) { return random_word() % limit; }

  // One instruction of a random class, or a random word
  uint32_t random_instruction() {
    const uint32_t choice = random_below(100);
    if (choice < 20) {
      uint32_t half = random_word() & 0xffff;
      if ((half & 3) == 3) {
        half &= ~1u;
      }
      return half;
    }
    if (choice < 24) {
      return random_word() | 3;
    }
    const Pattern& pattern = patterns_[random_below(static_cast<uint32_t>(patterns_.size()))];
    return (random_word() & ~pattern.mask) | pattern.match;
  }

  uint64_t random_window() { return (static_cast<uint64_t>(random_word()) << 5) & 0x0000ffffffffffe0ull; }

  // A group as one fetch block: consecutive instructions from a random window start
  std::vector<ClwDecodeInst> make_group(const std::vector<uint32_t>& words, int start_position = -1,
                                        uint64_t window = 0) {
    std::vector<ClwDecodeInst> group;
    if (window == 0) {
      window = random_window();
    }
    int position = start_position >= 0 ? start_position : static_cast<int>(random_below(4));
    for (uint32_t word : words) {
      ClwDecodeInst inst;
      const int halfwords = clw_inst_length(word) / 2;
      inst.pc = window + 2 * static_cast<uint64_t>(position);
      inst.bits = halfwords == 1 ? (word & 0xffff) : word;
      inst.ftq_idx = static_cast<uint8_t>(ftq_idx_);
      inst.offset = static_cast<uint8_t>(position + halfwords - 1);
      position += halfwords;
      group.push_back(inst);
    }
    group.back().eob = true;
    ftq_idx_ = (ftq_idx_ + 1) % 48;
    return group;
  }

  // A window that ends in a lui, auipc or c.lui head and a 32-bit instruction
  // at halfword 15, which is carried into the next block
  std::vector<ClwDecodeInst> random_carried_group(uint64_t window) {
    const uint32_t head_pick = random_below(3);
    uint32_t rd = 1 + random_below(31);
    uint32_t head;
    if (head_pick == 0) {
      rd = rd == 2 ? 3 : rd;
      const uint32_t value = 1 + random_below(63);
      head = 0x6001 | (((value >> 5) & 1) << 12) | (rd << 7) | ((value & 31) << 2);
    } else if (head_pick == 1) {
      head = clw_enc_u(0x37, rd, static_cast<int32_t>(random_word() & 0xfffff000));
    } else {
      head = clw_enc_u(0x17, rd, static_cast<int32_t>(random_word() & 0xfffff000));
    }
    const int head_start = clw_inst_length(head) == 2 ? 14 : 13;

    // Random instructions up to the head
    std::vector<uint32_t> words;
    int position = static_cast<int>(random_below(4));
    const int start_position = position;
    while (position < head_start) {
      uint32_t word = random_instruction();
      if (position + clw_inst_length(word) / 2 > head_start) {
        word = random_word() & 0xffff;
        word = (word & 3) == 3 ? word & ~1u : word;
      }
      words.push_back(word);
      position += clw_inst_length(word) / 2;
    }
    words.push_back(head);

    // Tail candidates, near misses of the tail rule and other 32-bit instructions
    const uint32_t tail_opcode = head_pick == 2 ? 0x67 : 0x13;
    const uint32_t other_opcode = head_pick == 2 ? 0x13 : 0x67;
    const uint32_t other_rd = (rd + 1 + random_below(30)) % 32;
    const uint32_t other_rs1 = (rd + 1 + random_below(31)) % 32;
    const int32_t imm = static_cast<int32_t>(random_word() % 4096) - 2048;
    const uint32_t pick = random_below(100);
    uint32_t carried;
    if (pick < 40) {
      carried = clw_enc_i(tail_opcode, rd, 0, rd, imm);
    } else if (pick < 52) {
      carried = clw_enc_i(tail_opcode, rd, 0, other_rs1, imm);
    } else if (pick < 64) {
      carried = clw_enc_i(tail_opcode, other_rd, 0, rd, imm);
    } else if (pick < 74) {
      carried = clw_enc_i(other_opcode, rd, 0, rd, imm);
    } else if (pick < 84) {
      carried = clw_enc_i(tail_opcode, rd, 1 + random_below(7), rd, imm);
    } else {
      do {
        carried = random_instruction();
      } while (clw_inst_length(carried) != 4);
    }
    words.push_back(carried);

    std::vector<ClwDecodeInst> group = make_group(words, start_position, window);
    group.back().offset = 16;
    if (group.back().pc != window + 30) {
      error("bench: carried instruction not at halfword 15");
    }
    return group;
  }

  std::vector<ClwDecodeInst> random_group(int start_position = -1, uint64_t window = 0) {
    std::vector<uint32_t> words;
    int halfwords = 0;
    const int limit = 1 + static_cast<int>(random_below(16));
    while (halfwords < limit) {
      uint32_t word;
      const uint32_t pick = random_below(100);
      if (pick < 8) {
        const uint32_t rd = random_below(4) == 0 ? 0 : 1 + random_below(31);
        const uint32_t rs1 = random_below(3) == 0 ? random_below(32) : rd;
        if (random_below(2)) {
          words.push_back(clw_enc_u(0x37, rd, static_cast<int32_t>(random_word() & 0xfffff000)));
          word = clw_enc_i(0x13, random_below(4) == 0 ? random_below(32) : rd, 0, rs1,
                           static_cast<int32_t>(random_word() % 4096) - 2048);
        } else {
          words.push_back(clw_enc_u(0x17, rd, static_cast<int32_t>(random_word() & 0xfffff000)));
          word = clw_enc_i(0x67, random_below(4) == 0 ? random_below(32) : rd, 0, rs1,
                           static_cast<int32_t>(random_word() % 4096) - 2048);
        }
        halfwords += 2;
      } else {
        word = random_instruction();
      }
      words.push_back(word);
      halfwords += clw_inst_length(word) / 2;
    }
    std::vector<ClwDecodeInst> group = make_group(words, start_position, window);
    for (ClwDecodeInst& inst : group) {
      if (random_below(8) == 0) {
        inst.pred_taken = true;
        inst.pred_target = (static_cast<uint64_t>(random_word()) << 16) ^ random_word();
      }
    }
    if (random_below(40) == 0) {
      ClwDecodeInst& inst = group[random_below(static_cast<uint32_t>(group.size()))];
      const bool second = clw_inst_length(inst.bits) == 4 && random_below(2);
      inst.fault = true;
      inst.fault_cause = random_below(2) ? CLW_EXC_INST_PAGE_FAULT : CLW_EXC_INST_ACCESS_FAULT;
      inst.fault_tval = inst.pc + (second ? 2 : 0);
    }
    return group;
  }

  // Queues a group for the decoder and its model micro-ops for the checker
  void send(const std::vector<ClwDecodeInst>& group) {
    for (const ClwDecodeInst& inst : group) {
      FeedRecord record;
      record.inst = inst;
      record.hint = decode_hint(inst.bits);
      feed_.push_back(record);
    }
    queue_expected(group, kCarryNone, 0);
  }

  // A group whose last instruction is carried into the next block, after a
  // head of a fusion pair
  void send_carried(const std::vector<ClwDecodeInst>& group) {
    const ClwDecodeInst& head = group[group.size() - 2];
    const ClwDecodeInst& carried = group.back();
    const bool kept = carried_can_be_tail(head.bits, carried.bits & 0xffff);
    std::vector<ClwUop> uops;
    clw_decode_group(group.data(), group.size(), uops);
    bool fused = false;
    bool early_exception = false;
    uint64_t before_head = 0;
    uint64_t before_carried = 0;
    for (const ClwUop& uop : uops) {
      fused |= uop.pc == head.pc && uop.fusion != CLW_FUSE_NONE;
      early_exception |= uop.exc_valid && uop.pc <= head.pc;
      before_head += uop.pc < head.pc ? 1 : 0;
      before_carried += uop.pc < carried.pc ? 1 : 0;
    }
    if (fused && !kept) {
      error("bench: a pair that fuses was given a dropped head role");
    }
    const CarryCase carry = !kept ? kCarryDropped : (fused ? kCarryKeptFused : kCarryKeptOther);

    for (const ClwDecodeInst& inst : group) {
      FeedRecord record;
      record.inst = inst;
      record.hint = decode_hint(inst.bits);
      feed_.push_back(record);
    }
    if (!kept) {
      feed_[feed_.size() - 2].hint = decode_hint_without_head(head.bits);
    }
    FeedRecord& held = feed_.back();
    held.held = true;
    held.carry = carry;
    held.timed = !stopped_ && !early_exception;
    held.release_after = checked_ + expected_.size() + (kept ? before_head : before_carried);
    held.gap = 2 + random_below(7);
    queue_expected(group, held.timed ? carry : kCarryNone, head.pc);
  }

  uint64_t carry_count(CarryCase carry) const { return carry_count_[carry]; }
  uint64_t carry_wait_max() const { return carry_wait_max_; }

  // Model micro-ops of a group, with the head's micro-op marked for the carry checks
  void queue_expected(const std::vector<ClwDecodeInst>& group, CarryCase carry, uint64_t head_pc) {
    if (stopped_) {
      return;
    }
    std::vector<ClwUop> uops;
    clw_decode_group(group.data(), group.size(), uops);
    for (const ClwUop& uop : uops) {
      bool compressed = false;
      for (const ClwDecodeInst& inst : group) {
        if (inst.pc == uop.pc) {
          compressed = clw_inst_length(inst.bits) == 2;
        }
      }
      expected_.push_back(uop);
      expected_compressed_.push_back(compressed);
      expected_carry_.push_back(carry != kCarryNone && uop.pc == head_pc ? carry : kCarryNone);
      if (uop.exc_valid) {
        stopped_ = true;
      }
    }
  }

  // Runs until the decoder has delivered every expected micro-op
  void drain(const std::string& name) {
    uint64_t idle = 0;
    while ((!expected_.empty() || !feed_.empty()) && idle < kTimeoutCycles) {
      const size_t before = expected_.size() + feed_.size();
      step();
      idle = (expected_.size() + feed_.size() == before) ? idle + 1 : 0;
    }
    if (!expected_.empty()) {
      error(name + ": decoder stopped with " + std::to_string(expected_.size()) + " micro-ops missing");
    }
    for (int cycle = 0; cycle < 4; ++cycle) {
      step();
    }
    if (stopped_) {
      kill();
    }
  }

  void kill() {
    kill_next_ = true;
    step();
  }

  // Reset with records and lanes in flight, then write in the first cycle after it
  void reset_in_traffic() {
    top_->rst_n = 0;
    top_->pd_dec_count = static_cast<uint8_t>(1 + random_below(kSlots));
    top_->uopq_dec_ready = 0;
    for (int cycle = 0; cycle < 2; ++cycle) {
      top_->eval();
      if (top_->dec_uopq_valid != 0) {
        error("micro-op lanes valid during reset");
      }
      clock();
    }
    top_->rst_n = 1;
    feed_.clear();
    expected_.clear();
    expected_compressed_.clear();
    expected_carry_.clear();
    stopped_ = false;
    top_->eval();
    if (top_->dec_uopq_valid != 0 || !top_->dec_pd_ready) {
      error("decode not empty after reset");
    }
    ++resets_;
  }

  uint64_t resets() const { return resets_; }

  // Keeps the feed short, and kills once an exception micro-op has come out,
  // so no group is sent while decode is stopped
  void pace() {
    uint64_t idle = 0;
    while ((feed_.size() > 48 || stopped_) && idle < kTimeoutCycles) {
      const size_t before = expected_.size() + feed_.size();
      step();
      if (stopped_ && expected_.empty()) {
        kill();
      }
      idle = (expected_.size() + feed_.size() == before) ? idle + 1 : 0;
    }
    if (idle >= kTimeoutCycles) {
      error("random: decoder stopped with " + std::to_string(expected_.size()) + " micro-ops missing");
      kill();
    }
  }

  // One clock cycle with the current stimulus settings
  void step() {
    top_->rec_ifu_kill = kill_next_;
    top_->uopq_dec_ready = (ready_percent_ >= 100) || random_below(100) < ready_percent_;

    // The queue stays ready while a carried record waits, so the wait is decode's own
    bool release = true;
    if (!feed_.empty() && feed_.front().held) {
      top_->uopq_dec_ready = 1;
      release = carry_release(feed_.front());
    }

    int count = 0;
    if (top_->dec_pd_ready) {
      const int limit = full_writes_ ? kSlots : 1 + static_cast<int>(random_below(kSlots));
      while (count < limit && static_cast<size_t>(count) < feed_.size()) {
        const FeedRecord& record = feed_[static_cast<size_t>(count)];
        if (record.held && (count > 0 || !release)) {
          break;
        }
        pack_record(count, record);
        ++count;
      }
    }
    top_->pd_dec_count = static_cast<uint8_t>(count);
    top_->eval();

    if (kill_next_) {
      feed_.clear();
      expected_.clear();
      expected_compressed_.clear();
      expected_carry_.clear();
      stopped_ = false;
    } else {
      for (int record = 0; record < count; ++record) {
        feed_.pop_front();
      }
      if (top_->uopq_dec_ready) {
        check_lanes();
      }
    }
    kill_next_ = false;
    clock();
    ++cycle_;
  }

  void set_ready_percent(uint32_t percent) { ready_percent_ = percent; }
  void set_full_writes(bool full) { full_writes_ = full; }
  uint64_t cycle() const { return cycle_; }
  uint64_t delivered() const { return delivered_; }
  uint64_t first_delivery_cycle() const { return first_delivery_cycle_; }
  uint64_t last_delivery_cycle() const { return last_delivery_cycle_; }
  void watch_first_delivery() { first_delivery_pending_ = true; }
  uint64_t fused_seen() const { return fused_seen_; }
  void error(const std::string& message) {
    ++errors_;
    if (errors_ <= 20) {
      std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, message.c_str());
    }
  }

 private:
  void clock() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  void pack_record(int slot, const FeedRecord& record) {
    const ClwDecodeInst& inst = record.inst;
    const int base = slot * kRecordBits;
    auto& words = top_->pd_dec_inst;
    put_bits(words, base + kPcLsb, 64, inst.pc);
    put_bits(words, base + kFtqIdxLsb, 6, inst.ftq_idx);
    put_bits(words, base + kOffsetLsb, 5, inst.offset);
    put_bits(words, base + kEobLsb, 1, inst.eob);
    put_bits(words, base + kRawLsb, 32, inst.bits);
    put_bits(words, base + kPredTakenLsb, 1, inst.pred_taken);
    put_bits(words, base + kPredTargetLsb, 64, inst.pred_target);
    put_bits(words, base + kExcValidLsb, 1, inst.fault);
    put_bits(words, base + kExcCauseLsb, 4, inst.fault_cause);
    put_bits(words, base + kExcSecondLsb, 1, inst.fault && inst.fault_tval != inst.pc);
    put_bits(words, base + kHintLsb, kHintBits, record.hint);
  }

  // Holds a carried record until the micro-ops before it have left and a gap
  // has passed. A dropped head must leave, a kept head must stay.
  bool carry_release(FeedRecord& record) {
    if (!record.timed) {
      return true;
    }
    ++record.waited;
    if (!record.met && checked_ >= record.release_after) {
      record.met = true;
      if (record.carry == kCarryDropped && record.waited > carry_wait_max_) {
        carry_wait_max_ = record.waited;
      }
    }
    if (record.met) {
      if (record.gap == 0) {
        return true;
      }
      --record.gap;
      return false;
    }
    if (record.waited > kCarryWaitLimit) {
      error(std::string(record.carry == kCarryDropped ? "head without a role before the carried instruction"
                                                      : "instructions before a head waiting for its carried tail") +
            " at 0x" + hex(record.inst.pc) + " not delivered within " + std::to_string(kCarryWaitLimit) +
            " cycles");
      record.timed = false;
      return true;
    }
    return false;
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof(text), "%" PRIx64, value);
    return text;
  }

  ClwUop lane_uop(int lane) const {
    uint32_t words[kClwUopWords] = {};
    const int base = lane * kClwUopBits;
    for (int bit = 0; bit < kClwUopBits; ++bit) {
      words[bit / 32] |= get_bit(top_->dec_uopq_uop, base + bit) << (bit % 32);
    }
    return clw_uop_unpack(words);
  }

  void check_lanes() {
    const uint32_t valid = top_->dec_uopq_valid;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!((valid >> lane) & 1)) {
        continue;
      }
      const ClwUop actual = lane_uop(lane);
      ++delivered_;
      if (first_delivery_pending_) {
        first_delivery_cycle_ = cycle_;
        first_delivery_pending_ = false;
      }
      last_delivery_cycle_ = cycle_;
      if (actual.fusion != CLW_FUSE_NONE) {
        ++fused_seen_;
      }
      if (expected_.empty()) {
        error("unexpected micro-op in lane " + std::to_string(lane) + ": " + clw_uop_string(actual));
        continue;
      }
      const ClwUop expected = expected_.front();
      const bool compressed = expected_compressed_.front();
      const CarryCase carry = expected_carry_.front();
      expected_.pop_front();
      expected_compressed_.pop_front();
      expected_carry_.pop_front();
      ++checked_;
      ++class_count_[compressed][expected.uop_class & 15];
      if (actual != expected) {
        error("lane " + std::to_string(lane) + " differs: " + clw_uop_diff(expected, actual));
      } else if (carry != kCarryNone) {
        ++carry_count_[carry];
      }
      if (carry == kCarryKeptOther && !feed_.empty() && feed_.front().held &&
          (feed_.front().inst.pc & ~uint64_t{31}) == (expected.pc & ~uint64_t{31})) {
        error("head at 0x" + hex(expected.pc) + " left before its carried tail candidate was written");
      }
    }
  }

  std::mt19937 random_;
  std::vector<Pattern> patterns_;
  std::unique_ptr<Vclw_decode> top_;
  std::deque<FeedRecord> feed_;
  std::deque<ClwUop> expected_;
  bool stopped_ = false;
  bool kill_next_ = false;
  bool full_writes_ = false;
  uint32_t ready_percent_ = 100;
  uint32_t ftq_idx_ = 0;
  uint64_t cycle_ = 0;
  uint64_t delivered_ = 0;
  uint64_t first_delivery_cycle_ = 0;
  uint64_t last_delivery_cycle_ = 0;
  bool first_delivery_pending_ = false;
  uint64_t fused_seen_ = 0;
  uint64_t checked_ = 0;
  uint64_t resets_ = 0;
  std::deque<bool> expected_compressed_;
  std::deque<CarryCase> expected_carry_;
  uint64_t carry_count_[4] = {};
  uint64_t carry_wait_max_ = 0;
  uint64_t class_count_[2][16] = {};
  int errors_ = 0;
};

// DIRECTED CASES
constexpr uint32_t kA0 = 10;
constexpr uint32_t kA1 = 11;
constexpr uint32_t kRa = 1;
constexpr uint32_t kT1 = 6;

uint32_t lui(uint32_t rd, int32_t value) { return clw_enc_u(0x37, rd, value); }
uint32_t auipc(uint32_t rd, int32_t value) { return clw_enc_u(0x17, rd, value); }
uint32_t addi(uint32_t rd, uint32_t rs1, int32_t imm) { return clw_enc_i(0x13, rd, 0, rs1, imm); }
uint32_t jalr(uint32_t rd, uint32_t rs1, int32_t imm) { return clw_enc_i(0x67, rd, 0, rs1, imm); }
uint32_t add(uint32_t rd, uint32_t rs1, uint32_t rs2) { return clw_enc_r(0x33, rd, 0, rs1, rs2, 0); }

// Runs groups and checks the count of fused micro-ops that the case intends
void fusion_case(Testbench& tb, const std::string& name, const std::vector<std::vector<uint32_t>>& groups,
                 uint64_t fused, int start_position = 0) {
  const uint64_t before = tb.fused_seen();
  for (const std::vector<uint32_t>& words : groups) {
    tb.send(tb.make_group(words, start_position));
  }
  tb.drain(name);
  const uint64_t seen = tb.fused_seen() - before;
  if (seen != fused) {
    tb.error(name + ": " + std::to_string(seen) + " fused micro-ops, expected " + std::to_string(fused));
  }
  std::printf("  %-44s fused %" PRIu64 "\n", name.c_str(), seen);
}

void directed_fusion(Testbench& tb) {
  const uint32_t filler = add(5, 6, 7);
  std::printf("directed fusion cases\n");
  fusion_case(tb, "lui+addi same rd", {{lui(kA0, 0x12345000), addi(kA0, kA0, -4)}}, 1);
  fusion_case(tb, "lui+addi other rs1", {{lui(kA0, 0x12345000), addi(kA0, kA1, 4)}}, 0);
  fusion_case(tb, "lui+addi other rd", {{lui(kA0, 0x12345000), addi(kA1, kA0, 4)}}, 0);
  fusion_case(tb, "lui x0+addi x0", {{lui(0, 0x1000), addi(0, 0, 1)}}, 0);
  fusion_case(tb, "auipc+jalr same rd", {{auipc(kRa, 0x7000), jalr(kRa, kRa, 0x10)}}, 1);
  fusion_case(tb, "auipc+jalr other rd", {{auipc(kT1, 0x7000), jalr(0, kT1, 0x10)}}, 0);
  fusion_case(tb, "auipc+jalr other rs1", {{auipc(kRa, 0x7000), jalr(kRa, kT1, 0x10)}}, 0);
  fusion_case(tb, "lui+addi across groups", {{filler, lui(kA0, 0x12345000)}, {addi(kA0, kA0, 8)}}, 0);
  fusion_case(tb, "auipc+jalr across groups", {{auipc(kRa, 0x1000)}, {jalr(kRa, kRa, 0)}}, 0);
  fusion_case(tb, "c.lui+c.addi", {{0x6505 /* c.lui a0,1 */, 0x0511 /* c.addi a0,4 */}}, 1);
  fusion_case(tb, "auipc+c.jalr ra", {{auipc(kRa, 0x2000), 0x9082 /* c.jalr ra */}}, 1);
  fusion_case(tb, "pair at decoder lanes 5 and 6",
              {{filler, filler, filler, filler, filler, lui(kA0, 0x5000), addi(kA0, kA0, 1)}}, 1);
  fusion_case(tb, "two pairs back to back",
              {{lui(kA0, 0x5000), addi(kA0, kA0, 1), auipc(kRa, 0), jalr(kRa, kRa, 4)}}, 2);

  // Head and tail written by predecode in different cycles
  tb.set_full_writes(false);
  for (int round = 0; round < 20; ++round) {
    fusion_case(tb, "pair split over buffer writes " + std::to_string(round),
                {{filler, lui(kA0, 0x5000), addi(kA0, kA0, 1), filler}}, 1);
  }
}

void directed_amo(Testbench& tb) {
  std::vector<uint32_t> words;
  for (uint32_t index = 0; index < 8; ++index) {
    const uint32_t funct5 = (index % 2) ? 0x01 : 0x00;
    words.push_back(clw_enc_r(0x2f, kA0, 3, kA1, kA0, funct5 << 2));
  }
  tb.send(tb.make_group(words, 0));
  tb.send(tb.make_group({lui(kA0, 0x1000), clw_enc_r(0x2f, kA0, 2, kA0, kA1, 0x04), addi(kA0, kA0, 1)}, 0));
  tb.drain("AMO groups");
  std::printf("directed AMO groups done\n");
}

// RVC encodings that random halfwords seldom hit, each in its own group
void directed_rvc(Testbench& tb) {
  const uint32_t encodings[] = {
      0x9002,  // c.ebreak
      0x0001,  // c.nop
      0x8082,  // c.jr ra
      0x8282,  // c.jr t0
      0x9282,  // c.jalr t0
      0x0000,  // illegal zero halfword
      0x6101,  // c.addi16sp with zero immediate
      0x6001,  // c.lui x0 with zero immediate
      0x2001,  // c.addiw x0
      0x4002,  // c.lwsp x0
      0x6002,  // c.ldsp x0
      0x8002,  // c.jr x0
      0x8000,  // quadrant 0 funct3 100
      0x9c41,  // reserved misc-alu
      0x9c01,  // c.subw
      0x9c21,  // c.addw
      0x9c61,  // reserved misc-alu
      0x1002,  // c.slli x0 with shamt 32
      0xa001,  // c.j 0
      0xc001,  // c.beqz s0, 0
  };
  for (uint32_t encoding : encodings) {
    tb.send(tb.make_group({encoding, 0x952e}, 0));
    tb.drain("RVC directed");
  }
  std::printf("directed RVC encodings done\n");
}

void throughput(Testbench& tb, bool compressed) {
  tb.set_ready_percent(100);
  tb.set_full_writes(true);
  const uint64_t cycle_start = tb.cycle();
  const uint64_t delivered_start = tb.delivered();
  tb.watch_first_delivery();
  constexpr int kGroups = 400;
  for (int group = 0; group < kGroups; ++group) {
    std::vector<uint32_t> words;
    const int count = compressed ? 16 : 8;
    for (int index = 0; index < count; ++index) {
      words.push_back(compressed ? 0x952e /* c.add a0,a1 */ : add(5 + index % 8, 6, 7));
    }
    tb.send(tb.make_group(words, 0));
  }
  tb.drain("throughput");
  const double cycles = static_cast<double>(tb.cycle() - cycle_start);
  const double rate = static_cast<double>(tb.delivered() - delivered_start) / cycles;
  std::printf("throughput %s: %.2f micro-ops a cycle\n", compressed ? "RVC" : "32-bit", rate);

  // Steady state leaves out the fill before the first micro-op and the drain after the last
  const double busy_cycles = static_cast<double>(tb.last_delivery_cycle() - tb.first_delivery_cycle() + 1);
  const double busy_rate = static_cast<double>(tb.delivered() - delivered_start) / busy_cycles;
  std::printf("throughput %s, steady state: %.2f micro-ops a cycle over %.0f of %.0f cycles\n",
              compressed ? "RVC" : "32-bit", busy_rate, busy_cycles, cycles);
  if (rate < 5.8) {
    tb.error("throughput below 6 micro-ops a cycle");
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  uint32_t random_groups = 20000;
  for (int arg = 1; arg < argc; ++arg) {
    std::string text = argv[arg];
    if (text.rfind("+seed=", 0) == 0) {
      seed = static_cast<uint32_t>(std::strtoul(text.c_str() + 6, nullptr, 0));
    } else if (text.rfind("+groups=", 0) == 0) {
      random_groups = static_cast<uint32_t>(std::strtoul(text.c_str() + 8, nullptr, 0));
    }
  }

  Testbench tb(seed);

  directed_fusion(tb);
  directed_amo(tb);
  directed_rvc(tb);
  throughput(tb, false);
  throughput(tb, true);

  // Random groups with back-pressure, split writes and kills
  tb.set_full_writes(false);
  tb.set_ready_percent(70);
  for (uint32_t group = 0; group < random_groups; ++group) {
    if (tb.random_below(8) == 0) {
      const uint64_t window = tb.random_window();
      tb.send_carried(tb.random_carried_group(window));
      tb.send(tb.random_group(1, window + 32));
    } else {
      tb.send(tb.random_group());
    }
    tb.pace();
    if (tb.random_below(4) == 0) {
      tb.step();
    }
    if (tb.random_below(300) == 0) {
      tb.kill();
    } else if (tb.random_below(1000) == 0) {
      tb.reset_in_traffic();
    }
  }
  tb.drain("random");

  // Every class must have been checked, and every class that RVC can encode also from RVC
  const char* class_names[] = {"INT", "MUL", "DIV", "LOAD", "STORE", "AMO_LOAD", "AMO_STORE",
                               "BRANCH", "JUMP", "FP", "CSR", "FENCE", "SYSTEM", "EXCEPTION"};
  const bool rvc_class[] = {true, false, false, true, true, false, false,
                            true, true, false, false, false, true, true};
  for (int uop_class = 0; uop_class < 14; ++uop_class) {
    const uint64_t full = tb.class_count(false, uop_class);
    const uint64_t compressed = tb.class_count(true, uop_class);
    std::printf("  %-10s %7" PRIu64 " from 32-bit, %7" PRIu64 " from RVC\n", class_names[uop_class], full,
                compressed);
    if (full == 0 || (rvc_class[uop_class] && compressed == 0)) {
      tb.error(std::string("class ") + class_names[uop_class] + " was not checked");
    }
  }

  if (tb.resets() == 0) {
    tb.error("no reset in traffic");
  }

  // Heads before a carried instruction, by role
  std::printf("heads before a carried instruction: %" PRIu64 " without a role, longest wait %" PRIu64
              " cycles, %" PRIu64 " kept and fused, %" PRIu64 " kept without fusing\n",
              tb.carry_count(kCarryDropped), tb.carry_wait_max(), tb.carry_count(kCarryKeptFused),
              tb.carry_count(kCarryKeptOther));
  if (tb.carry_count(kCarryDropped) == 0 || tb.carry_count(kCarryKeptFused) == 0) {
    tb.error("a head role before a carried instruction was not checked");
  }
  std::printf("decode testbench: %" PRIu64 " micro-ops checked, %" PRIu64 " resets in traffic, %d errors\n",
              tb.checked(), tb.resets(), tb.errors());
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write("coverage.dat");
#endif
  if (tb.errors() != 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
