#include "clw_indirect.h"

#include "clw_predictor.h"

void ClwIndirect::reset() {
  tables_.assign(kTables, std::array<ClwIndirectEntry, kEntries>{});
  skip_ = false;
}

uint16_t ClwIndirect::index_of(int table, uint64_t a, const ClwTageHistory& history) {
  const uint32_t fold = history.fold_index[2 * table - 1];
  const uint32_t path = (static_cast<uint32_t>(history.path) >> (table - 1)) & 0x1ff;
  const uint32_t value = static_cast<uint32_t>((a >> 1) ^ (a >> 10)) ^ (fold & 0x1ff) ^ ((fold >> 9) & 0x3) ^ path;
  return static_cast<uint16_t>(value & 0x1ff);
}

uint16_t ClwIndirect::tag_of(int table, uint64_t a, const ClwTageHistory& history) {
  const uint32_t value = static_cast<uint32_t>(a >> 10) ^ history.fold_tag0[2 * table - 1] ^
                         (static_cast<uint32_t>(history.fold_tag1[2 * table - 1]) << 1);
  return static_cast<uint16_t>(value & 0x1ff);
}

ClwIndirectLookup ClwIndirect::lookup(uint64_t a, const ClwTageHistory& history) const {
  ClwIndirectLookup result;
  for (int table = 1; table <= kTables; ++table) {
    result.index[table - 1] = index_of(table, a, history);
    result.tag[table - 1] = tag_of(table, a, history);
    result.entries[table - 1] = entry(table, result.index[table - 1]);
    if (result.entries[table - 1].valid && result.entries[table - 1].tag == result.tag[table - 1]) {
      result.provider = table;
    }
  }
  return result;
}

void ClwIndirect::update(const ClwIndirectLookup& lookup, uint64_t target, bool has_predicted, uint64_t predicted) {
  const uint64_t stored = ClwBtb::stored_target(target);
  const int provider = lookup.provider;

  // PROVIDER
  if (provider > 0) {
    const ClwIndirectEntry& read = lookup.entries[provider - 1];
    ClwIndirectEntry& entry = tables_[provider - 1][lookup.index[provider - 1]];
    if (read.target == stored) {
      entry.counter = read.counter < 3 ? read.counter + 1 : 3;
      entry.useful = true;
    } else if (read.counter == 0) {
      entry.target = stored;
    } else {
      entry.counter = read.counter - 1;
    }
  }

  // ALLOCATION ABOVE THE PROVIDER
  if (has_predicted && ClwBtb::stored_target(predicted) == stored) {
    return;
  }
  std::vector<int> qualifying;
  for (int table = provider + 1; table <= kTables; ++table) {
    const ClwIndirectEntry& read = lookup.entries[table - 1];
    if (!read.valid || !read.useful) {
      qualifying.push_back(table);
    }
  }
  if (qualifying.empty()) {
    for (int table = provider + 1; table <= kTables; ++table) {
      tables_[table - 1][lookup.index[table - 1]].useful = false;
    }
    return;
  }
  const int chosen = skip_ && qualifying.size() >= 2 ? qualifying[1] : qualifying[0];
  ClwIndirectEntry& entry = tables_[chosen - 1][lookup.index[chosen - 1]];
  entry.valid = true;
  entry.tag = lookup.tag[chosen - 1];
  entry.target = stored;
  entry.counter = 0;
  entry.useful = false;
  skip_ = !skip_;
}
