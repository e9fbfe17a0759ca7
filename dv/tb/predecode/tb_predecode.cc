#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vclw_predecode.h"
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
constexpr int kRecordBits = 194;

// clw_fetch_block_t, from bit 0
constexpr int kNextExcCauseLsb = 0;
constexpr int kNextExcValidLsb = 4;
constexpr int kNextDataLsb = 5;
constexpr int kNextValidLsb = 21;
constexpr int kExcCauseLsb = 22;
constexpr int kExcValidLsb = 26;
constexpr int kDataLsb = 27;
constexpr int kTargetLsb = 283;
constexpr int kTakenKindLsb = 347;
constexpr int kTakenLsb = 350;
constexpr int kEndOffsetLsb = 351;
constexpr int kStartPcLsb = 356;
constexpr int kFtqIdxLsb = 420;

// clw_pd_inst_t, from bit 0
constexpr int kRecExcSecondLsb = 0;
constexpr int kRecExcCauseLsb = 1;
constexpr int kRecExcValidLsb = 5;
constexpr int kRecPredTargetLsb = 6;
constexpr int kRecPredTakenLsb = 70;
constexpr int kRecRawLsb = 71;
constexpr int kRecEobLsb = 103;
constexpr int kRecOffsetLsb = 104;
constexpr int kRecFtqIdxLsb = 109;
constexpr int kRecPcLsb = 115;
constexpr int kRecHintLsb = 179;

// clw_early_redirect_t, from bit 0
constexpr int kEarlyTargetLsb = 0;
constexpr int kEarlyTakenLsb = 64;
constexpr int kEarlyKindLsb = 65;
constexpr int kEarlyOffsetLsb = 68;
constexpr int kEarlyFtqIdxLsb = 73;
constexpr int kEarlyFixSlotLsb = 79;
constexpr int kEarlyEmptyLsb = 80;
constexpr int kEarlyValidLsb = 81;

constexpr uint64_t kCodeBase = 0x80000000ull;
constexpr uint32_t kCodeHalfwords = 2048;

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
uint64_t get_bits(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    value |= static_cast<uint64_t>((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

// RECORDS
struct Block {
  uint8_t ftq_idx = 0;
  uint64_t start_pc = 0;
  uint8_t end_offset = 15;
  bool taken = false;
  uint8_t taken_kind = 0;
  uint64_t target = 0;
  uint16_t data[16] = {};
  bool exc_valid = false;
  uint8_t exc_cause = 0;
  bool next_valid = false;
  uint16_t next_data = 0;
  bool next_exc_valid = false;
  uint8_t next_exc_cause = 0;
};

struct Record {
  uint64_t pc = 0;
  uint8_t ftq_idx = 0;
  uint8_t offset = 0;
  bool eob = false;
  uint32_t raw = 0;
  bool pred_taken = false;
  uint64_t pred_target = 0;
  bool exc_valid = false;
  uint8_t exc_cause = 0;
  bool exc_second = false;
  uint64_t hint = 0;  // checked apart, and only without a fault

  bool operator==(const Record& other) const {
    return pc == other.pc && ftq_idx == other.ftq_idx && offset == other.offset && eob == other.eob &&
           raw == other.raw && pred_taken == other.pred_taken && pred_target == other.pred_target &&
           exc_valid == other.exc_valid && exc_cause == other.exc_cause && exc_second == other.exc_second;
  }
};

std::string record_string(const Record& record) {
  char text[256];
  std::snprintf(text, sizeof(text),
                "pc %" PRIx64 " ftq %u offset %u eob %d raw %08x pred %d %" PRIx64 " exc %d cause %u second %d",
                record.pc, record.ftq_idx, record.offset, record.eob, record.raw, record.pred_taken,
                record.pred_target, record.exc_valid, record.exc_cause, record.exc_second);
  return text;
}

struct Early {
  bool valid = false;
  uint8_t ftq_idx = 0;
  uint8_t offset = 0;
  uint8_t kind = CLW_CTI_NONE;
  bool taken = false;
  uint64_t target = 0;
  bool empty = false;
  bool fix_slot = false;  // the predicted-taken slot is corrected in the BTB

  bool operator==(const Early& other) const {
    if (!valid || !other.valid) {
      return valid == other.valid;
    }
    return ftq_idx == other.ftq_idx && offset == other.offset && kind == other.kind && taken == other.taken &&
           target == other.target && empty == other.empty && fix_slot == other.fix_slot;
  }
};

std::string early_string(const Early& early) {
  char text[208];
  std::snprintf(text, sizeof(text),
                "valid %d ftq %u offset %u kind %u taken %d target %" PRIx64 " empty %d fix %d", early.valid,
                early.ftq_idx, early.offset, early.kind, early.taken, early.target, early.empty, early.fix_slot);
  return text;
}

// REFERENCE
// Written from the alignment, fault and early redirect rules of the predecode
// notes. Control-transfer kinds and immediates come from the model decoder.
class Reference {
 public:
  struct Result {
    std::vector<Record> records;
    Early early;
    bool exception = false;
    bool carry = false;  // the next block completes the last instruction
    bool skip = false;   // the next block starts at its second halfword
    int reason = kNoRedirect;
    int carry_head = kNoHead;  // role of the record delivered before a carried instruction
  };

  enum CarryHead { kNoHead, kHeadCleared, kHeadKept };

  enum Reason { kNoRedirect, kCarriedJump, kJump, kEmpty, kNoNext, kNoTransfer, kTarget, kKind, kReasons };

  void reset() { straddle_ = Straddle::kNone; }

  Result process(const Block& block) {
    Result result;
    const uint64_t window = block.start_pc & ~31ull;
    const bool carry = straddle_ == Straddle::kCarry;
    const int first = straddle_ != Straddle::kNone ? 1 : static_cast<int>((block.start_pc >> 1) & 15);
    straddle_ = Straddle::kNone;

    if (carry) {
      Record record;
      record.pc = carry_pc_;
      record.ftq_idx = carry_ftq_idx_;
      record.offset = 16;
      record.eob = true;
      record.raw = (static_cast<uint32_t>(block.data[0]) << 16) | carry_half_;
      record.hint = decode_hint(record.raw);
      if (block.exc_valid) {
        record.exc_valid = true;
        record.exc_cause = block.exc_cause;
        record.exc_second = true;
        result.records.push_back(record);
        result.exception = true;
        return result;
      }
      const ClwDecoded decoded = clw_decode_inst(record.raw);
      if (decoded.legal && is_jal(decoded)) {
        record.pred_taken = true;
        record.pred_target = carry_pc_ + decoded.uop.imm;
        result.records.push_back(record);
        result.early = {true, carry_ftq_idx_, 16, decoded.uop.cti_kind, true, record.pred_target};
        result.reason = kCarriedJump;
        return result;
      }
      result.records.push_back(record);
    } else if (block.exc_valid) {
      Record record;
      record.pc = window + 2 * static_cast<uint64_t>(first);
      record.ftq_idx = block.ftq_idx;
      record.offset = static_cast<uint8_t>(first);
      record.eob = true;
      record.exc_valid = true;
      record.exc_cause = block.exc_cause;
      result.records.push_back(record);
      result.exception = true;
      return result;
    }

    // Instructions of the block
    struct Inst {
      Record record;
      int position;
      int last;
      bool complete;
      ClwDecoded decoded;
    };
    std::vector<Inst> insts;
    const int limit = block.end_offset > 15 ? 15 : block.end_offset;
    for (int position = first; position <= limit;) {
      Inst inst;
      const bool wide = (block.data[position] & 3) == 3;
      inst.position = position;
      inst.last = position + (wide ? 1 : 0);
      inst.complete = !(wide && position == 15 && !block.next_valid);
      uint32_t raw = block.data[position];
      if (wide) {
        raw |= static_cast<uint32_t>(position == 15 ? block.next_data : block.data[position + 1]) << 16;
      }
      inst.record.pc = window + 2 * static_cast<uint64_t>(position);
      inst.record.ftq_idx = block.ftq_idx;
      inst.record.offset = static_cast<uint8_t>(inst.last);
      inst.record.raw = raw;
      inst.record.hint = decode_hint(raw);
      if (wide && position == 15 && block.next_valid && block.next_exc_valid) {
        inst.record.exc_valid = true;
        inst.record.exc_cause = block.next_exc_cause;
        inst.record.exc_second = true;
      }
      inst.decoded = clw_decode_inst(raw);
      insts.push_back(inst);
      position = inst.last + 1;
    }

    auto kind_of = [](const Inst& inst) -> uint8_t {
      return inst.decoded.legal && inst.complete && !inst.record.exc_valid ? inst.decoded.uop.cti_kind
                                                                              : CLW_CTI_NONE;
    };
    auto stack_action = [](uint8_t kind) {
      const bool push = kind == CLW_CTI_CALL || kind == CLW_CTI_IND_CALL || kind == CLW_CTI_RET_CALL;
      const bool pop = kind == CLW_CTI_RET || kind == CLW_CTI_RET_CALL;
      return (push ? 2 : 0) | (pop ? 1 : 0);
    };
    auto target_of = [](const Inst& inst) { return inst.record.pc + inst.decoded.uop.imm; };
    auto direct = [&](const Inst& inst) {
      const uint8_t kind = kind_of(inst);
      return kind == CLW_CTI_COND || kind == CLW_CTI_JUMP || kind == CLW_CTI_CALL;
    };
    const bool slot_match = block.taken && !insts.empty() && insts.back().last == block.end_offset &&
                            kind_of(insts.back()) != CLW_CTI_NONE;

    // An unpredicted jump cuts the block after it
    for (size_t index = 0; index < insts.size(); ++index) {
      Inst& inst = insts[index];
      const uint8_t kind = kind_of(inst);
      const bool at_slot = slot_match && index + 1 == insts.size();
      if ((kind == CLW_CTI_JUMP || kind == CLW_CTI_CALL) && !at_slot) {
        for (size_t kept = 0; kept <= index; ++kept) {
          result.records.push_back(insts[kept].record);
        }
        Record& last = result.records.back();
        last.eob = true;
        last.pred_taken = true;
        last.pred_target = target_of(inst);
        result.early = {true, block.ftq_idx, static_cast<uint8_t>(inst.last), kind, true, target_of(inst)};
        result.reason = kJump;
        return result;
      }
    }

    const bool straddles = !insts.empty() && insts.back().position == 15 && insts.back().last == 16;
    size_t delivered = insts.size();
    if (block.taken) {
      if (insts.empty()) {
        // The block holds no instruction, so its FTQ entry is dropped as well
        result.early = {true, block.ftq_idx, static_cast<uint8_t>(first - 1), CLW_CTI_NONE, false,
                        window + 2 * static_cast<uint64_t>(first), true, true};
        result.reason = kEmpty;
      } else if (straddles && !block.next_valid) {
        // The slot is dropped and the instruction completes from the next window
        delivered = insts.size() - 1;
        straddle_ = Straddle::kCarry;
        carry_half_ = block.data[15];
        carry_pc_ = insts.back().record.pc;
        carry_ftq_idx_ = block.ftq_idx;
        result.early = {true, block.ftq_idx, 16, CLW_CTI_NONE, false, window + 32};
        result.reason = kNoNext;
      } else if (insts.back().record.exc_valid) {
        result.exception = true;
      } else if (!slot_match) {
        const Inst& last = insts.back();
        result.early = {true, block.ftq_idx, static_cast<uint8_t>(last.last), CLW_CTI_NONE, false,
                        window + 2 * static_cast<uint64_t>(last.last + 1), false, true};
        result.reason = kNoTransfer;
      } else {
        Inst& last = insts.back();
        last.record.pred_taken = true;
        last.record.pred_target = direct(last) ? target_of(last) : block.target;
        if (direct(last) && target_of(last) != block.target) {
          result.early = {true, block.ftq_idx, static_cast<uint8_t>(last.last), kind_of(last), true,
                          target_of(last)};
          result.reason = kTarget;
        } else if (stack_action(kind_of(last)) != stack_action(block.taken_kind)) {
          // The slot's kind came from another block, so the stack is repaired
          result.early = {true, block.ftq_idx, static_cast<uint8_t>(last.last), kind_of(last), true,
                          block.target, false, true};
          result.reason = kKind;
        }
      }
    } else if (straddles && !block.next_valid) {
      delivered = insts.size() - 1;
      straddle_ = Straddle::kCarry;
      carry_half_ = block.data[15];
      carry_pc_ = insts.back().record.pc;
      carry_ftq_idx_ = block.ftq_idx;
    } else if (straddles) {
      if (insts.back().record.exc_valid) {
        result.exception = true;
      } else {
        straddle_ = Straddle::kSkip;
      }
    }

    if (straddle_ == Straddle::kCarry && delivered > 0) {
      result.carry_head = carry_head(insts[delivered - 1].record, block.data[15]);
    }
    for (size_t index = 0; index < delivered; ++index) {
      result.records.push_back(insts[index].record);
    }
    if (delivered > 0 && straddle_ != Straddle::kCarry) {
      result.records.back().eob = true;
    }
    result.carry = straddle_ == Straddle::kCarry;
    result.skip = straddle_ == Straddle::kSkip;
    return result;
  }

 private:
  enum class Straddle { kNone, kSkip, kCarry };

  // A fusion head delivered just before a carried instruction loses its role
  // when the carried first halfword (opcode, funct3 and rd) cannot be its
  // tail. Decoded with a zero upper halfword, addi and jalr keep their class
  // and rd.
  static int carry_head(Record& record, uint16_t carried_half) {
    const ClwDecoded head = clw_decode_inst(record.raw);
    const uint32_t head_rd = (head.inst >> 7) & 31;
    if (!head.legal || !(head.lui || head.auipc) || head_rd == 0) {
      return kNoHead;
    }
    const ClwDecoded tail = clw_decode_inst(carried_half);
    const uint32_t tail_rd = (tail.inst >> 7) & 31;
    const bool tail_kind = tail.legal && (head.lui ? tail.addi : tail.jalr);
    if (tail_kind && tail_rd == head_rd) {
      return kHeadKept;
    }
    constexpr uint64_t kHeadField = 3ull << 12;
    constexpr uint64_t kRdField = 31ull << 5;
    record.hint &= ~(kHeadField | kRdField);
    return kHeadCleared;
  }

  static bool is_jal(const ClwDecoded& decoded) {
    return decoded.uop.cti_kind == CLW_CTI_JUMP || decoded.uop.cti_kind == CLW_CTI_CALL;
  }

  Straddle straddle_ = Straddle::kNone;
  uint16_t carry_half_ = 0;
  uint64_t carry_pc_ = 0;
  uint8_t carry_ftq_idx_ = 0;
};

// TESTBENCH
class Testbench {
 public:
  explicit Testbench(uint32_t seed) : random_(seed), code_(kCodeHalfwords) {
    fill_code();
    top_ = std::make_unique<Vclw_predecode>();
    top_->clk = 0;
    top_->rst_n = 0;
    top_->icache_pd_valid = 0;
    top_->dec_pd_ready = 0;
    top_->dec_pd_stop = 0;
    top_->dec_pd_drained = 1;
    top_->rec_ifu_kill = 0;
    top_->rec_ifu_redirect_valid = 0;
    top_->eval();
    for (int cycle = 0; cycle < 3; ++cycle) {
      clock();
    }
    top_->rst_n = 1;
    top_->eval();
  }

  ~Testbench() { top_->final(); }

  uint32_t random_word() { return static_cast<uint32_t>(random_()); }
  uint32_t random_below(uint32_t limit) { return random_word() % limit; }
  bool chance(uint32_t percent) { return random_below(100) < percent; }

  int errors() const { return errors_; }
  void set_trace(bool trace) { trace_ = trace; }
  uint64_t blocks() const { return blocks_; }
  uint64_t records() const { return records_; }
  uint64_t earlies() const { return earlies_; }
  uint64_t carries() const { return carries_; }
  uint64_t exceptions() const { return exceptions_; }
  uint64_t resets() const { return resets_; }
  uint64_t reasons(int reason) const { return reasons_[reason]; }
  uint64_t carry_heads(int role) const { return carry_heads_[role]; }

  void error(const std::string& message) {
    ++errors_;
    if (errors_ <= 20) {
      std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, message.c_str());
    }
  }

  // Runs one path of blocks until it ends in an exception or a kill
  void run_path(int blocks) {
    uint64_t pc = kCodeBase + 2 * static_cast<uint64_t>(random_below(kCodeHalfwords));
    reference_.reset();
    bool after_straddle = false;
    for (int block_index = 0; block_index < blocks; ++block_index) {
      Block block = make_block(pc, after_straddle);
      const Reference::Result expected = reference_.process(block);
      if (trace_) {
        std::printf("block ftq %u start %" PRIx64 " end %u taken %d target %" PRIx64
                    " exc %d next %d nexc %d: %zu records, carry %d skip %d early %s\n",
                    block.ftq_idx, block.start_pc, block.end_offset, block.taken, block.target, block.exc_valid,
                    block.next_valid, block.next_exc_valid, expected.records.size(), expected.carry, expected.skip,
                    early_string(expected.early).c_str());
      }
      deliver(block, expected);
      ++blocks_;
      ++carry_heads_[expected.carry_head];

      if (expected.exception) {
        ++exceptions_;
        wrong_path(static_cast<int>(random_below(3)));
        kill();
        return;
      }
      if (expected.early.valid) {
        ++earlies_;
        ++reasons_[expected.reason];
        wrong_path(static_cast<int>(random_below(3)));
        redirect();
        pc = expected.early.target;
        after_straddle = expected.carry;
        if (expected.carry) {
          ++carries_;
        }
        continue;
      }
      if (chance(1)) {
        kill();
        return;
      }
      if (random_below(400) == 0) {
        reset_in_traffic(block);
        return;
      }
      const uint64_t window = block.start_pc & ~31ull;
      if (block.taken) {
        pc = block.target;
        after_straddle = false;
      } else {
        pc = window + 32;
        after_straddle = expected.carry || expected.skip;
        if (expected.carry) {
          ++carries_;
        }
      }
    }
    kill();
  }

 private:
  // ENCODINGS
  void put32(uint32_t& index, uint32_t word) {
    code_[index % kCodeHalfwords] = static_cast<uint16_t>(word);
    code_[(index + 1) % kCodeHalfwords] = static_cast<uint16_t>(word >> 16);
    index += 2;
  }

  void fill_code() {
    uint32_t index = 0;
    while (index < kCodeHalfwords) {
      const uint32_t pick = random_below(100);
      const int32_t reach = static_cast<int32_t>(random_below(512)) * 2 - 512;
      if (pick < 30) {
        uint16_t half = static_cast<uint16_t>(random_word());
        if ((half & 3) == 3) {
          half &= 0xfffe;
        }
        code_[index++] = half;
      } else if (pick < 65) {
        put32(index, clw_enc_r(0x33, random_below(32), 0, random_below(32), random_below(32), 0));
      } else if (pick < 75) {
        put32(index, clw_enc_j(random_below(4) == 0 ? 1 : random_below(32), reach));
      } else if (pick < 80) {
        // c.j with a short reach
        const uint32_t offset = static_cast<uint32_t>(reach / 4) & 0xffe;
        uint32_t half = 0xa001;
        half |= ((offset >> 11) & 1) << 12 | ((offset >> 4) & 1) << 11 | ((offset >> 8) & 3) << 9 |
                ((offset >> 10) & 1) << 8 | ((offset >> 6) & 1) << 7 | ((offset >> 7) & 1) << 6 |
                ((offset >> 1) & 7) << 3 | ((offset >> 5) & 1) << 2;
        code_[index++] = static_cast<uint16_t>(half);
      } else if (pick < 90) {
        put32(index, clw_enc_b(random_below(2), random_below(32), random_below(32), reach));
      } else if (pick < 94) {
        put32(index, clw_enc_i(0x67, random_below(2) ? 1 : 0, 0, random_below(2) ? 1 : 5, 0));
      } else if (pick < 97) {
        put_fusion_pair(index, chance(20), chance(50));
      } else {
        put32(index, random_word() | 3);
      }
    }

    // Every eighth window ends in a pair whose tail straddles. A c.nop just
    // before the head makes the head an instruction start.
    for (uint32_t window = 0; window < kCodeHalfwords / 16; window += 8) {
      const bool compressed = chance(30);
      uint32_t position = window * 16 + (compressed ? 14 : 13);
      code_[position - 1] = 0x0001;
      put_fusion_pair(position, compressed, chance(50));
    }
  }

  // A lui, auipc or c.lui and an addi or jalr after it. A pair that can
  // fuse has the tail of its head's kind with the same rd.
  void put_fusion_pair(uint32_t& index, bool compressed, bool can_fuse) {
    const uint32_t rd = compressed ? 3 + random_below(29) : 1 + random_below(31);
    const bool lui = compressed || chance(50);
    if (compressed) {
      const uint32_t value = 1 + random_below(31);
      code_[index % kCodeHalfwords] = static_cast<uint16_t>(0x6001 | rd << 7 | (value & 31) << 2);
      ++index;
    } else {
      put32(index, clw_enc_u(lui ? 0x37 : 0x17, rd, static_cast<int32_t>(random_word() & 0xfffff000u)));
    }
    bool tail_lui = lui;
    uint32_t tail_rd = rd;
    if (!can_fuse) {
      if (chance(50)) {
        tail_lui = !lui;
      } else {
        tail_rd = (rd + 1 + random_below(31)) % 32;
      }
    }
    const int32_t imm = static_cast<int32_t>(random_below(4096)) - 2048;
    put32(index, clw_enc_i(tail_lui ? 0x13 : 0x67, tail_rd, 0, chance(80) ? rd : random_below(32), imm));
  }

  uint16_t halfword_at(uint64_t address) const {
    return code_[((address - kCodeBase) / 2) % kCodeHalfwords];
  }

  Block make_block(uint64_t pc, bool after_straddle) {
    Block block;
    const uint64_t window = pc & ~31ull;
    block.ftq_idx = static_cast<uint8_t>(ftq_idx_);
    ftq_idx_ = (ftq_idx_ + 1) % 48;
    block.start_pc = pc;
    for (int position = 0; position < 16; ++position) {
      block.data[position] = halfword_at(window + 2 * static_cast<uint64_t>(position));
    }
    block.next_data = halfword_at(window + 32);
    const int first = after_straddle ? 1 : static_cast<int>((pc >> 1) & 15);

    block.taken_kind = static_cast<uint8_t>(random_below(8));
    if (chance(45)) {
      block.taken = true;
      const uint32_t how = random_below(10);
      if (how < 6) {
        // End at an instruction boundary found by walking from the start
        std::vector<int> ends;
        for (int position = first; position < 16;) {
          const int last = position + ((block.data[position] & 3) == 3 ? 1 : 0);
          ends.push_back(last);
          position = last + 1;
        }
        block.end_offset = static_cast<uint8_t>(ends[random_below(static_cast<uint32_t>(ends.size()))]);
      } else {
        block.end_offset = static_cast<uint8_t>(random_below(17));
      }
      block.target = chance(60) ? 0 : kCodeBase + 2 * static_cast<uint64_t>(random_below(kCodeHalfwords));
    } else {
      block.end_offset = 15;
    }
    if (block.taken && block.target == 0) {
      // Predict the computed target of the slot's transfer when there is one
      const int position = block.end_offset == 16 ? 15 : block.end_offset;
      uint32_t raw = block.data[position];
      uint64_t inst_pc = window + 2 * static_cast<uint64_t>(position);
      if (position > 0 && (block.data[position - 1] & 3) == 3 && (block.data[position] & 3) != 3) {
        raw = block.data[position - 1] | static_cast<uint32_t>(block.data[position]) << 16;
        inst_pc -= 2;
      } else if (position == 15 && (raw & 3) == 3) {
        raw |= static_cast<uint32_t>(block.next_data) << 16;
      }
      const ClwDecoded decoded = clw_decode_inst(raw);
      block.target = inst_pc + decoded.uop.imm;
    }

    block.next_valid = block.end_offset == 16 || chance(10);
    if (chance(3)) {
      block.exc_valid = true;
      block.exc_cause = chance(50) ? CLW_EXC_INST_PAGE_FAULT : CLW_EXC_INST_ACCESS_FAULT;
    }
    if (block.next_valid && chance(5)) {
      block.next_exc_valid = true;
      block.next_exc_cause = chance(50) ? CLW_EXC_INST_PAGE_FAULT : CLW_EXC_INST_ACCESS_FAULT;
    }
    return block;
  }

  // DRIVING
  void clock() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
    check_early();
  }

  void drive_block(const Block& block) {
    auto& words = top_->icache_pd_block;
    put_bits(words, kFtqIdxLsb, 6, block.ftq_idx);
    put_bits(words, kStartPcLsb, 64, block.start_pc);
    put_bits(words, kEndOffsetLsb, 5, block.end_offset);
    put_bits(words, kTakenLsb, 1, block.taken);
    put_bits(words, kTakenKindLsb, 3, block.taken_kind);
    put_bits(words, kTargetLsb, 64, block.target);
    for (int position = 0; position < 16; ++position) {
      put_bits(words, kDataLsb + 16 * position, 16, block.data[position]);
    }
    put_bits(words, kExcValidLsb, 1, block.exc_valid);
    put_bits(words, kExcCauseLsb, 4, block.exc_cause);
    put_bits(words, kNextValidLsb, 1, block.next_valid);
    put_bits(words, kNextDataLsb, 16, block.next_data);
    put_bits(words, kNextExcValidLsb, 1, block.next_exc_valid);
    put_bits(words, kNextExcCauseLsb, 4, block.next_exc_cause);
  }

  Record read_record(int slot) const {
    const auto& words = top_->pd_dec_inst;
    const int base = slot * kRecordBits;
    Record record;
    record.pc = get_bits(words, base + kRecPcLsb, 64);
    record.ftq_idx = static_cast<uint8_t>(get_bits(words, base + kRecFtqIdxLsb, 6));
    record.offset = static_cast<uint8_t>(get_bits(words, base + kRecOffsetLsb, 5));
    record.eob = get_bits(words, base + kRecEobLsb, 1);
    record.raw = static_cast<uint32_t>(get_bits(words, base + kRecRawLsb, 32));
    record.pred_taken = get_bits(words, base + kRecPredTakenLsb, 1);
    record.pred_target = get_bits(words, base + kRecPredTargetLsb, 64);
    record.exc_valid = get_bits(words, base + kRecExcValidLsb, 1);
    record.exc_cause = static_cast<uint8_t>(get_bits(words, base + kRecExcCauseLsb, 4));
    record.exc_second = get_bits(words, base + kRecExcSecondLsb, 1);
    if ((record.raw & 3) != 3) {
      record.raw &= 0xffff;
    }
    return record;
  }

  Early read_early() const {
    const auto& words = top_->pd_rec_early;
    Early early;
    early.valid = get_bits(words, kEarlyValidLsb, 1);
    early.ftq_idx = static_cast<uint8_t>(get_bits(words, kEarlyFtqIdxLsb, 6));
    early.offset = static_cast<uint8_t>(get_bits(words, kEarlyOffsetLsb, 5));
    early.kind = static_cast<uint8_t>(get_bits(words, kEarlyKindLsb, 3));
    early.taken = get_bits(words, kEarlyTakenLsb, 1);
    early.target = get_bits(words, kEarlyTargetLsb, 64);
    early.empty = get_bits(words, kEarlyEmptyLsb, 1);
    early.fix_slot = get_bits(words, kEarlyFixSlotLsb, 1);
    return early;
  }

  // The early redirect register shows the previous accepted block's request
  void check_early() {
    const Early actual = read_early();
    if (!(actual == pending_early_)) {
      error("early redirect " + early_string(actual) + ", expected " + early_string(pending_early_));
    }
    pending_early_ = Early();
  }

  // Hands a block over, then checks its records in the cycle predecode processes it
  void deliver(const Block& block, const Reference::Result& expected) {
    drive_block(block);
    top_->icache_pd_valid = 1;
    top_->dec_pd_ready = chance(80);
    top_->eval();
    if (!top_->pd_icache_ready) {
      error("predecode refuses a block with its input register empty");
    }
    if (top_->pd_dec_count != 0) {
      error("records written with no block registered");
    }
    clock();
    top_->icache_pd_valid = 0;

    for (;;) {
      top_->dec_pd_ready = chance(80);
      top_->eval();
      if (top_->dec_pd_ready) {
        break;
      }
      if (top_->pd_dec_count != 0) {
        error("records written while the buffer is full");
      }
      if (top_->pd_icache_ready) {
        error("predecode takes a block while its register is held");
      }
      clock();
    }

    const int count = top_->pd_dec_count;
    if (count != static_cast<int>(expected.records.size())) {
      error("block at " + std::to_string(block.start_pc) + ": " + std::to_string(count) + " records, expected " +
            std::to_string(expected.records.size()));
    }
    for (int slot = 0; slot < count && slot < static_cast<int>(expected.records.size()); ++slot) {
      const Record actual = read_record(slot);
      if (!(actual == expected.records[static_cast<size_t>(slot)])) {
        error("slot " + std::to_string(slot) + ": " + record_string(actual) + "\n    expected " +
              record_string(expected.records[static_cast<size_t>(slot)]));
      }
      const uint64_t hint = get_bits(top_->pd_dec_inst, slot * kRecordBits + kRecHintLsb, kHintBits);
      const uint64_t expected_hint = expected.records[static_cast<size_t>(slot)].hint;
      if (!actual.exc_valid && hint != expected_hint) {
        error("slot " + std::to_string(slot) + ": selection hint " + std::to_string(hint) + " for raw " +
              std::to_string(actual.raw) + ", expected " + std::to_string(expected_hint));
      }
    }
    records_ += static_cast<uint64_t>(count);
    clock();
    if (expected.early.valid) {
      drain(expected.early);
    }
    idle(static_cast<int>(random_below(2)));
  }

  // Decode takes the buffered records before predecode raises the redirect
  void drain(const Early& early) {
    const int wait = static_cast<int>(random_below(3));
    for (int cycle = 0; cycle <= wait; ++cycle) {
      top_->dec_pd_drained = cycle == wait;
      top_->dec_pd_ready = chance(80);
      top_->eval();
      if (top_->pd_icache_ready || top_->pd_dec_count != 0) {
        error("predecode moves a block while an early redirect waits for decode");
      }
      if (cycle == wait) {
        pending_early_ = early;
      }
      clock();
    }
    top_->dec_pd_drained = 1;
  }

 public:
  // An illegal word, c.nop and an unpredicted c.j in one block. Decode takes
  // the illegal word as soon as the block is written, so predecode must raise
  // no redirect for the c.j and take no later block until the kill.
  void illegal_before_jump() {
    reference_.reset();
    Block block;
    block.ftq_idx = static_cast<uint8_t>(ftq_idx_);
    ftq_idx_ = (ftq_idx_ + 1) % 48;
    block.start_pc = kCodeBase;
    for (int position = 0; position < 16; ++position) {
      block.data[position] = 0x0001;  // c.nop
    }
    block.data[0] = 0x500b;  // 0x1234500b, custom-0 opcode
    block.data[1] = 0x1234;
    block.data[3] = 0xa021;  // c.j +8
    block.next_data = 0x0001;
    const Reference::Result expected = reference_.process(block);
    if (!expected.early.valid) {
      error("directed block raises no early redirect in the reference");
    }

    drive_block(block);
    top_->icache_pd_valid = 1;
    top_->dec_pd_ready = 1;
    top_->eval();
    clock();
    top_->eval();
    if (top_->pd_dec_count != static_cast<int>(expected.records.size())) {
      error("directed block: " + std::to_string(top_->pd_dec_count) + " records, expected " +
            std::to_string(expected.records.size()));
    }
    clock();

    Block next = block;
    next.ftq_idx = static_cast<uint8_t>(ftq_idx_);
    ftq_idx_ = (ftq_idx_ + 1) % 48;
    next.start_pc = kCodeBase + 32;
    drive_block(next);
    for (int cycle = 0; cycle < 6; ++cycle) {
      top_->dec_pd_drained = 0;
      top_->dec_pd_stop = cycle > 0;
      top_->dec_pd_ready = 1;
      top_->icache_pd_valid = 1;
      top_->eval();
      if (top_->pd_icache_ready) {
        error("predecode takes a block after decode met an illegal instruction");
      }
      if (top_->pd_dec_count != 0) {
        error("predecode delivers records after decode met an illegal instruction");
      }
      clock();
    }

    top_->rec_ifu_kill = 1;
    top_->eval();
    clock();
    top_->rec_ifu_kill = 0;
    top_->dec_pd_stop = 0;
    top_->dec_pd_drained = 1;
    top_->icache_pd_valid = 0;
    ++directed_;
    redirect();
  }

  uint64_t directed() const { return directed_; }

  // A block that starts at position 15 in front of a clz, with a taken
  // ret slot at 15 from an aliased BTB entry, as a restart can meet it. With
  // the next halfword the clz is delivered at once and the slot is removed.
  // Without it the clz is carried into the next window's block.
  void aliased_slot_at_last(bool next_valid) {
    reference_.reset();
    Block block;
    block.ftq_idx = static_cast<uint8_t>(ftq_idx_);
    ftq_idx_ = (ftq_idx_ + 1) % 48;
    block.start_pc = kCodeBase + 0x40 + 30;
    for (int position = 0; position < 16; ++position) {
      block.data[position] = 0x0001;  // c.nop
    }
    block.data[15] = 0x1593;  // clz a1, a0
    block.next_data = 0x6005;
    block.taken = true;
    block.end_offset = 15;
    block.taken_kind = 6;  // CTI_RET
    block.target = kCodeBase + 0x400;
    block.next_valid = next_valid;

    const Reference::Result expected = reference_.process(block);
    const Reference::Reason reason = next_valid ? Reference::kNoTransfer : Reference::kNoNext;
    if (expected.reason != reason || expected.records.size() != (next_valid ? 1u : 0u)) {
      error("aliased slot at 15: the reference gives another outcome");
    }
    deliver(block, expected);
    redirect();

    if (expected.carry) {
      Block next;
      next.ftq_idx = static_cast<uint8_t>(ftq_idx_);
      ftq_idx_ = (ftq_idx_ + 1) % 48;
      next.start_pc = expected.early.target;
      next.data[0] = block.next_data;
      for (int position = 1; position < 16; ++position) {
        next.data[position] = 0x0001;
      }
      deliver(next, reference_.process(next));
    }
    kill();
    ++aliased_;
  }

  uint64_t aliased() const { return aliased_; }

 private:

  void idle(int cycles) {
    top_->icache_pd_valid = 0;
    for (int cycle = 0; cycle < cycles; ++cycle) {
      top_->dec_pd_ready = chance(80);
      top_->eval();
      clock();
    }
  }

  // Blocks that predecode must take and drop
  void wrong_path(int blocks) {
    for (int block_index = 0; block_index < blocks; ++block_index) {
      Block block = make_block(kCodeBase + 2 * static_cast<uint64_t>(random_below(kCodeHalfwords)), false);
      drive_block(block);
      top_->icache_pd_valid = 1;
      top_->dec_pd_ready = chance(50);
      top_->eval();
      if (!top_->pd_icache_ready) {
        error("predecode stalls a block it must drop");
      }
      if (top_->pd_dec_count != 0) {
        error("predecode delivered a dropped block");
      }
      clock();
    }
    top_->icache_pd_valid = 0;
  }

  // The applied redirect, with an old block presented in the same cycle
  void redirect() {
    Block block = make_block(kCodeBase, false);
    drive_block(block);
    top_->icache_pd_valid = chance(50);
    top_->rec_ifu_redirect_valid = 1;
    top_->dec_pd_ready = 1;
    top_->eval();
    if (top_->pd_dec_count != 0) {
      error("predecode delivered a block in the redirect cycle");
    }
    if (top_->pd_icache_ready) {
      error("predecode takes a block in the redirect cycle");
    }
    clock();
    top_->rec_ifu_redirect_valid = 0;
    top_->icache_pd_valid = 0;
  }

  // Reset with a block presented and a redirect possibly pending
  void reset_in_traffic(const Block& block) {
    drive_block(block);
    top_->icache_pd_valid = 1;
    top_->rst_n = 0;
    top_->eval();
    for (int cycle = 0; cycle < 2; ++cycle) {
      pending_early_ = Early();
      clock();
    }
    top_->rst_n = 1;
    top_->icache_pd_valid = 0;
    top_->eval();
    ++resets_;
  }

  void kill() {
    top_->rec_ifu_kill = 1;
    top_->icache_pd_valid = chance(50);
    top_->eval();
    clock();
    top_->rec_ifu_kill = 0;
    top_->icache_pd_valid = 0;
    // A kill also drops a pending early redirect
    if (read_early().valid) {
      error("early redirect survived a kill");
    }
    // Recovery applies the flush or mispredict a cycle later
    if (chance(50)) {
      redirect();
    }
  }

  std::mt19937 random_;
  std::vector<uint16_t> code_;
  std::unique_ptr<Vclw_predecode> top_;
  Reference reference_;
  Early pending_early_;
  uint32_t ftq_idx_ = 0;
  uint64_t cycle_ = 0;
  uint64_t blocks_ = 0;
  uint64_t records_ = 0;
  uint64_t earlies_ = 0;
  uint64_t carries_ = 0;
  uint64_t exceptions_ = 0;
  uint64_t resets_ = 0;
  uint64_t directed_ = 0;
  uint64_t aliased_ = 0;
  uint64_t reasons_[Reference::kReasons] = {};
  uint64_t carry_heads_[3] = {};
  int errors_ = 0;
  bool trace_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  uint32_t paths = 3000;
  for (int arg = 1; arg < argc; ++arg) {
    const std::string text = argv[arg];
    if (text.rfind("+seed=", 0) == 0) {
      seed = static_cast<uint32_t>(std::strtoul(text.c_str() + 6, nullptr, 0));
    } else if (text.rfind("+paths=", 0) == 0) {
      paths = static_cast<uint32_t>(std::strtoul(text.c_str() + 7, nullptr, 0));
    }
  }

  Testbench tb(seed);
  for (int arg = 1; arg < argc; ++arg) {
    if (std::string(argv[arg]) == "+trace") {
      tb.set_trace(true);
    }
  }
  tb.illegal_before_jump();
  for (uint32_t path = 0; path < paths; ++path) {
    tb.run_path(1 + static_cast<int>(tb.random_below(40)));
  }
  tb.aliased_slot_at_last(true);
  tb.aliased_slot_at_last(false);

  std::printf("predecode testbench: %" PRIu64 " blocks, %" PRIu64 " records, %" PRIu64 " early redirects, %" PRIu64
              " carried straddles, %" PRIu64 " exceptions, %d errors\n",
              tb.blocks(), tb.records(), tb.earlies(), tb.carries(), tb.exceptions(), tb.errors());
  const char* reason_names[] = {"", "carried jump", "unpredicted jump", "slot before the block",
                                "missing next halfword", "slot without a transfer", "wrong target",
                                "wrong stack action"};
  for (int reason = Reference::kCarriedJump; reason < Reference::kReasons; ++reason) {
    std::printf("  early redirect, %-24s %7" PRIu64 "\n", reason_names[reason], tb.reasons(reason));
    if (tb.reasons(reason) == 0) {
      tb.error(std::string("no early redirect for ") + reason_names[reason]);
    }
  }
  if (tb.carries() == 0 || tb.exceptions() == 0 || tb.resets() == 0) {
    tb.error("no carried straddle, exception or reset in traffic");
  }
  std::printf("  fusion head before a carry, role cleared %" PRIu64 ", kept %" PRIu64 "\n",
              tb.carry_heads(Reference::kHeadCleared), tb.carry_heads(Reference::kHeadKept));
  if (tb.carry_heads(Reference::kHeadCleared) == 0 || tb.carry_heads(Reference::kHeadKept) == 0) {
    tb.error("no fusion head before a carried instruction with its role cleared and kept");
  }
  std::printf("  resets in traffic %" PRIu64 "\n", tb.resets());
  std::printf("  illegal instruction before a jump %" PRIu64 "\n", tb.directed());
  std::printf("  aliased taken slot at 15 before a 32-bit instruction %" PRIu64 "\n", tb.aliased());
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
