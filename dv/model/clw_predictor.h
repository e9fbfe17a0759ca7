#ifndef CLW_PREDICTOR_H
#define CLW_PREDICTOR_H

#include <array>
#include <cstdint>
#include <vector>

#include "clw_corrector.h"
#include "clw_indirect.h"
#include "clw_loop.h"
#include "clw_model.h"
#include "clw_model_types.h"
#include "clw_tagged.h"

// GLOBAL AND PATH HISTORY
class ClwHistory {
 public:
  static constexpr int kBits = 1024;
  static constexpr int kWords = kBits / 64;
  static constexpr int kTables = 10;
  static constexpr int kIndexWidth = 11;
  static constexpr std::array<int, kTables> kLength = {5, 9, 15, 25, 43, 74, 127, 218, 373, 640};
  static constexpr std::array<int, kTables> kTagWidth = {8, 8, 9, 9, 10, 10, 11, 11, 12, 12};

  ClwHistory() { reset(); }
  void reset();

  // b is the address of the transfer's last halfword, t its target
  static void hash(uint64_t b, uint64_t t, bool& g0, bool& g1);
  void push_taken(uint64_t b, uint64_t t);
  void shift_in(bool g0, bool g1);

  bool bit(int k) const { return (words_[k / 64] >> (k % 64)) & 1; }
  uint16_t path() const { return path_; }
  uint32_t fold_index(int table) const { return fold_index_[table]; }
  uint32_t fold_tag0(int table) const { return fold_tag0_[table]; }
  uint32_t fold_tag1(int table) const { return fold_tag1_[table]; }
  const std::array<uint64_t, kWords>& words() const { return words_; }
  ClwTageHistory tage_view() const;
  uint64_t recent() const { return words_[0] & ((uint64_t{1} << 40) - 1); }

  // F(h, L, W) from its definition, and the two-bit incremental step
  uint32_t fold_direct(int length, int width) const;
  static uint32_t fold_step(uint32_t fold, int length, int width, bool g0, bool g1, bool oldest, bool second_oldest);

 private:
  std::array<uint64_t, kWords> words_{};
  uint16_t path_ = 0;
  std::array<uint32_t, kTables> fold_index_{};
  std::array<uint32_t, kTables> fold_tag0_{};
  std::array<uint32_t, kTables> fold_tag1_{};
};

// RETURN STACK
class ClwReturnStack {
 public:
  static constexpr int kEntries = 32;

  ClwReturnStack() { reset(); }
  void reset();
  uint64_t top() const { return stack_[tos_]; }
  void apply(uint8_t kind, uint64_t return_address);
  uint8_t tos() const { return tos_; }
  const std::array<uint64_t, kEntries>& entries() const { return stack_; }

 private:
  std::array<uint64_t, kEntries> stack_{};
  uint8_t tos_ = 0;
};

// BASE TABLE
class ClwBaseTable {
 public:
  static constexpr int kEntries = 8192;

  ClwBaseTable() { reset(); }
  void reset() { counters_.fill(1); }
  static uint32_t index(uint64_t a, int slot);
  uint8_t get(uint64_t a, int slot) const { return counters_[index(a, slot)]; }
  void set(uint64_t a, int slot, uint8_t value) { counters_[index(a, slot)] = value; }
  void train(uint64_t a, int slot, bool taken);

 private:
  std::array<uint8_t, kEntries> counters_{};
};

// BRANCH TARGET BUFFER
struct ClwBtbSlot {
  bool valid = false;
  uint8_t offset = 0;  // last halfword of the branch, 0 to 16
  uint8_t kind = CLW_CTI_NONE;
  uint64_t target = 0;  // kept as bits 47 to 1, sign-extended from bit 47

  bool operator==(const ClwBtbSlot& other) const {
    return valid == other.valid && offset == other.offset && kind == other.kind && target == other.target;
  }
};

struct ClwBtbEntry {
  bool valid = false;
  uint32_t tag = 0;
  std::array<ClwBtbSlot, 2> slots{};

  bool operator==(const ClwBtbEntry& other) const {
    return valid == other.valid && tag == other.tag && slots == other.slots;
  }
  bool operator!=(const ClwBtbEntry& other) const { return !(*this == other); }
};

class ClwBtb {
 public:
  static constexpr int kSets = 1024;
  static constexpr int kWays = 4;

  ClwBtb() { reset(); }
  void reset();
  static uint32_t set_of(uint64_t a);
  static uint32_t tag_of(uint64_t a);
  static uint64_t stored_target(uint64_t target);

  // way that hits, or -1
  int lookup(uint64_t a) const;
  const ClwBtbEntry& entry(uint32_t set, int way) const { return sets_[set][way]; }
  void write(uint32_t set, int way, const ClwBtbEntry& entry) { sets_[set][way] = entry; }
  void invalidate(uint32_t set, int way) { sets_[set][way].valid = false; }
  // way for a new entry: the lowest invalid way, else the round-robin way
  int allocate(uint32_t set);
  uint8_t round_robin() const { return round_robin_; }

 private:
  std::vector<std::array<ClwBtbEntry, kWays>> sets_;
  uint8_t round_robin_ = 0;
};

// BLOCKS AND TRAINING AT RETIRE
class ClwPredictor {
 public:
  ClwPredictor() { reset(); }
  void reset();
  ClwRetireInfo retire(const ClwCommit& commit);
  // The loop table with the open block's executed slots already applied,
  // which is its state after the last retired instruction
  ClwLoopPredictor loop_after_retired() const;
  // The entry's branch retired outside a BTB slot since its last exit, so
  // its iteration may differ from a front end whose BTB held the slot
  bool loop_gap(int entry) const { return loop_gap_[entry]; }

  ClwHistory history;
  ClwReturnStack ras;
  ClwBaseTable base;
  ClwBtb btb;
  ClwTage tage;
  ClwCorrector corrector;
  ClwLoopPredictor loop;
  ClwIndirect indirect;
  ClwStats stats;

 private:
  struct Block {
    uint64_t start = 0;
    uint64_t base = 0;
    uint32_t set = 0;
    int way = -1;
    ClwBtbEntry entry;  // as predicted
    std::array<bool, 2> considered{};
    int end_slot = -1;
    int end_offset = 15;
    std::array<bool, 2> seen{};  // a control transfer ends at the slot's offset
    std::array<bool, 2> executed{};
    std::array<bool, 2> taken{};
    int judged_upto = -1;
    std::array<bool, 2> predicted_taken{};  // final direction of each conditional slot
    ClwTageLookup tage;
    ClwScLookup corrector;
    ClwIndirectLookup indirect;
    uint64_t indirect_target = 0;
    uint64_t predicted_target = 0;  // target of the end slot, set when its instruction retires
  };

  void predict_directions();
  void train_directions();
  void train_loop(ClwLoopPredictor& table) const;

  void open_block(uint64_t pc);
  void close_block(bool taken_end, int end_offset, uint8_t end_kind, uint64_t end_target);
  void remove_end_slot();

  bool open_ = false;
  Block block_;
  std::array<bool, ClwLoopPredictor::kEntries> loop_gap_{};
  bool next_valid_ = false;
  uint64_t next_start_ = 0;
  bool next_skip_ = false;  // previous block ended with an instruction running into this window
};

#endif
