#ifndef CLW_INDIRECT_H
#define CLW_INDIRECT_H

#include <array>
#include <cstdint>
#include <vector>

#include "clw_tagged.h"

struct ClwIndirectEntry {
  bool valid = false;
  uint16_t tag = 0;     // 9 bits
  uint64_t target = 0;  // bits 47 to 1, sign-extended from bit 47
  uint8_t counter = 0;  // 0 to 3
  bool useful = false;
};

// The tables as read for one block
struct ClwIndirectLookup {
  std::array<uint16_t, 4> index{};
  std::array<uint16_t, 4> tag{};
  std::array<ClwIndirectEntry, 4> entries{};
  int provider = 0;  // table 1 to 4, 0 for none
};

class ClwIndirect {
 public:
  static constexpr int kTables = 4;
  static constexpr int kEntries = 512;

  ClwIndirect() { reset(); }
  void reset();

  // The history inputs are those of the tagged tables, of which table i uses table 2i
  static uint16_t index_of(int table, uint64_t a, const ClwTageHistory& history);
  static uint16_t tag_of(int table, uint64_t a, const ClwTageHistory& history);

  ClwIndirectLookup lookup(uint64_t a, const ClwTageHistory& history) const;

  // has_predicted is false when the block did not predict a taken end at the transfer
  void update(const ClwIndirectLookup& lookup, uint64_t target, bool has_predicted, uint64_t predicted);

  const ClwIndirectEntry& entry(int table, int index) const { return tables_[table - 1][index]; }
  bool skip() const { return skip_; }

 private:
  std::vector<std::array<ClwIndirectEntry, kEntries>> tables_;
  bool skip_ = false;  // allocate in the second lowest qualifying table
};

#endif
