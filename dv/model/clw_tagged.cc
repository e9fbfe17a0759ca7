#include "clw_tagged.h"

#include "clw_predictor.h"

namespace {

int8_t step_ctr(int8_t ctr, bool taken) {
  if (taken) {
    return ctr < 3 ? ctr + 1 : ctr;
  }
  return ctr > -4 ? ctr - 1 : ctr;
}

bool weak_ctr(int8_t ctr) { return ctr == -1 || ctr == 0; }

}  // namespace

void ClwTage::reset() {
  tables_.assign(kTables, std::array<ClwTageEntry, kEntries>{});
  use_alt_ = 0;
  allocations_ = 0;
  wrapped_ = false;
  useful_resets_ = 0;
  useful_decrements_ = 0;
}

// INDEX AND TAG
uint16_t ClwTage::index_of(int table, uint64_t a, const ClwTageHistory& history) {
  const int length = ClwHistory::kLength[table - 1];
  const int path_bits = length < 16 ? length : 16;
  const uint32_t q = history.path & ((1u << path_bits) - 1);
  const uint32_t path_term = (q ^ (q >> 11)) & 0x7ff;
  const uint32_t pc_term = ((a >> 1) ^ (a >> 12)) & 0x7ff;
  return static_cast<uint16_t>((pc_term ^ history.fold_index[table - 1] ^ path_term) & 0x7ff);
}

uint16_t ClwTage::tag_of(int table, uint64_t a, const ClwTageHistory& history) {
  const int width = ClwHistory::kTagWidth[table - 1];
  const uint32_t value = static_cast<uint32_t>((a >> 1) & 0xfff) ^ history.fold_tag0[table - 1] ^
                         (static_cast<uint32_t>(history.fold_tag1[table - 1]) << 1);
  return static_cast<uint16_t>(value & ((1u << width) - 1));
}

// PROVIDER AND ALTERNATE
ClwTageLookup ClwTage::lookup(uint64_t a, const ClwTageHistory& history, const std::array<uint8_t, 2>& base_ctr) const {
  ClwTageLookup result;
  result.use_alt = use_alt_;
  for (int table = 1; table <= kTables; ++table) {
    result.index[table - 1] = index_of(table, a, history);
    result.tag[table - 1] = tag_of(table, a, history);
  }

  for (int slot = 0; slot < 2; ++slot) {
    ClwTageSlot& view = result.slots[slot];
    view.base_ctr = base_ctr[slot];
    for (int table = 1; table <= kTables; ++table) {
      view.entries[table - 1] = entry(table, result.index[table - 1] ^ slot);
      if (view.entries[table - 1].tag == result.tag[table - 1]) {
        view.alternate = view.provider;
        view.provider = table;
      }
    }

    const bool base_taken = view.base_ctr >= 2;
    const int8_t base_signed = static_cast<int8_t>(view.base_ctr - 2);
    const ClwTageEntry& provider = view.entries[view.provider > 0 ? view.provider - 1 : 0];
    const ClwTageEntry& alternate = view.entries[view.alternate > 0 ? view.alternate - 1 : 0];
    view.pp = view.provider > 0 ? provider.ctr >= 0 : base_taken;
    view.ap = view.alternate > 0 ? alternate.ctr >= 0 : base_taken;
    view.new_provider = view.provider > 0 && provider.u == 0 && weak_ctr(provider.ctr);
    const bool use_alternate = view.new_provider && use_alt_ >= 0;
    view.taken = use_alternate ? view.ap : view.pp;

    view.ctr = view.provider > 0 ? provider.ctr : base_signed;
    view.weak = weak_ctr(view.ctr);
    if (view.provider == 0) {
      view.conf = 0;
    } else if (weak_ctr(provider.ctr)) {
      view.conf = 1;
    } else if (provider.ctr == -4 || provider.ctr == 3) {
      view.conf = 3;
    } else {
      view.conf = 2;
    }
  }
  return result;
}

// UPDATE
void ClwTage::update(const ClwTageLookup& lookup, int slot, bool taken) {
  const ClwTageSlot& view = lookup.slots[slot];
  const int provider = view.provider;
  const int alternate = view.alternate;

  if (provider > 0) {
    ClwTageEntry& entry = tables_[provider - 1][lookup.index[provider - 1] ^ slot];
    entry.ctr = step_ctr(view.entries[provider - 1].ctr, taken);
    if (view.pp != view.ap) {
      uint8_t u = view.entries[provider - 1].u;
      if (view.pp == taken) {
        u = u < 3 ? u + 1 : u;
      } else {
        u = u > 0 ? u - 1 : u;
      }
      entry.u = u;
    }
  }

  if (view.new_provider && view.pp != view.ap) {
    if (view.ap == taken) {
      use_alt_ = use_alt_ < 7 ? use_alt_ + 1 : use_alt_;
    } else {
      use_alt_ = use_alt_ > -8 ? use_alt_ - 1 : use_alt_;
    }
  }

  if (provider > 0 && alternate > 0 && view.entries[provider - 1].u == 0) {
    ClwTageEntry& entry = tables_[alternate - 1][lookup.index[alternate - 1] ^ slot];
    entry.ctr = step_ctr(view.entries[alternate - 1].ctr, taken);
  }

  if (view.taken != taken && provider < kTables) {
    int chosen = 0;
    for (int table = provider + 1; table <= kTables && chosen == 0; ++table) {
      if (view.entries[table - 1].u == 0) {
        chosen = table;
      }
    }
    if (chosen > 0) {
      ClwTageEntry& entry = tables_[chosen - 1][lookup.index[chosen - 1] ^ slot];
      entry.tag = lookup.tag[chosen - 1];
      entry.ctr = taken ? 0 : -1;
      entry.u = 0;
    } else {
      ++useful_decrements_;
      for (int table = provider + 1; table <= kTables; ++table) {
        ClwTageEntry& entry = tables_[table - 1][lookup.index[table - 1] ^ slot];
        entry.u = view.entries[table - 1].u - 1;
      }
    }
    allocations_ = (allocations_ + 1) & (useful_period_ - 1);
    if (allocations_ == 0) {
      wrapped_ = true;
    }
  }
}

void ClwTage::end_block() {
  if (!wrapped_) {
    return;
  }
  for (auto& table : tables_) {
    for (auto& entry : table) {
      entry.u >>= 1;
    }
  }
  wrapped_ = false;
  ++useful_resets_;
}
