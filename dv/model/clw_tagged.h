#ifndef CLW_TAGGED_H
#define CLW_TAGGED_H

#include <array>
#include <cstdint>
#include <vector>

// History inputs of one lookup, as a checkpoint holds them
struct ClwTageHistory {
  static constexpr int kTables = 10;

  uint16_t path = 0;
  std::array<uint16_t, kTables> fold_index{};
  std::array<uint16_t, kTables> fold_tag0{};
  std::array<uint16_t, kTables> fold_tag1{};
};

struct ClwTageEntry {
  uint16_t tag = 0;
  int8_t ctr = 0;  // -4 to 3
  uint8_t u = 0;   // 0 to 3

  bool operator==(const ClwTageEntry& other) const {
    return tag == other.tag && ctr == other.ctr && u == other.u;
  }
};

// One slot as the tagged tables saw it at prediction
struct ClwTageSlot {
  int provider = 0;   // table 1 to 10, 0 for the base table
  int alternate = 0;
  uint8_t base_ctr = 1;
  bool pp = false;
  bool ap = false;
  bool new_provider = false;
  bool taken = false;  // tp
  int8_t ctr = 0;      // hand-over counter
  bool weak = false;
  uint8_t conf = 0;
  std::array<ClwTageEntry, 10> entries{};  // entry I_i,s of every table as read
};

struct ClwTageLookup {
  std::array<uint16_t, 10> index{};  // H_i
  std::array<uint16_t, 10> tag{};    // G_i
  int8_t use_alt = 0;                // as read
  std::array<ClwTageSlot, 2> slots{};
};

class ClwTage {
 public:
  static constexpr int kTables = 10;
  static constexpr int kEntries = 2048;
  static constexpr int kIndexWidth = 11;
  static constexpr int kUsefulPeriod = 4096;

  explicit ClwTage(int useful_period = kUsefulPeriod) : useful_period_(useful_period) { reset(); }
  void reset();

  // Allocations between useful resets, a power of two; the design takes it as a parameter
  void set_useful_period(int period) { useful_period_ = period; }
  int useful_period() const { return useful_period_; }

  static uint16_t index_of(int table, uint64_t a, const ClwTageHistory& history);
  static uint16_t tag_of(int table, uint64_t a, const ClwTageHistory& history);

  ClwTageLookup lookup(uint64_t a, const ClwTageHistory& history, const std::array<uint8_t, 2>& base_ctr) const;

  // Steps 1 to 5 for one trained slot, slot 0 first
  void update(const ClwTageLookup& lookup, int slot, bool taken);

  // Useful reset when this block carried the allocation count past a multiple of the period
  void end_block();

  const ClwTageEntry& entry(int table, int index) const { return tables_[table - 1][index]; }
  void set_entry(int table, int index, const ClwTageEntry& value) { tables_[table - 1][index] = value; }
  int8_t use_alt() const { return use_alt_; }
  uint16_t allocations() const { return allocations_; }
  uint64_t useful_resets() const { return useful_resets_; }
  uint64_t useful_decrements() const { return useful_decrements_; }  // step 5 found no free entry

 private:
  std::vector<std::array<ClwTageEntry, kEntries>> tables_;
  int8_t use_alt_ = 0;
  int useful_period_ = kUsefulPeriod;
  uint16_t allocations_ = 0;  // modulo the period
  bool wrapped_ = false;
  uint64_t useful_resets_ = 0;
  uint64_t useful_decrements_ = 0;
};

#endif
