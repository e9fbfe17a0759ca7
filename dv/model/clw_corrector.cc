#include "clw_corrector.h"

#include <cstdlib>

constexpr std::array<int, 4> ClwCorrector::kGlobalLength;
constexpr std::array<int, 3> ClwCorrector::kLocalLength;

void ClwCorrector::reset() {
  counters_[0].assign(kBiasEntries, 0);
  counters_[1].assign(kBiasEntries, 0);
  for (int table = 2; table < kTables; ++table) {
    counters_[table].assign(kGehlEntries, 0);
  }
  threshold_.fill(kThresholdReset);
  threshold_counter_.fill(0);
  local_.fill(0);
  threshold_corners_ = 0;
}

// INDICES
uint8_t ClwCorrector::bucket_of(uint64_t a, int slot) {
  return static_cast<uint8_t>(((((a >> 5) ^ (a >> 2)) & 7) << 1) | static_cast<uint64_t>(slot & 1));
}

uint8_t ClwCorrector::local_index_of(uint64_t a) { return static_cast<uint8_t>(((a >> 1) ^ (a >> 9)) & 0xff); }

uint16_t ClwCorrector::fold(uint64_t history, int length, int width) {
  uint64_t value = 0;
  for (int k = 0; k < length; ++k) {
    value ^= ((history >> k) & 1) << (k % width);
  }
  return static_cast<uint16_t>(value);
}

ClwScGlobalFolds ClwCorrector::global_folds(uint64_t recent) {
  ClwScGlobalFolds folds;
  for (size_t table = 0; table < folds.size(); ++table) {
    folds[table] = fold(recent, kGlobalLength[table], 9);
  }
  return folds;
}

// SUM AND DIRECTION
ClwScLookup ClwCorrector::lookup(uint64_t a, const std::array<bool, 2>& tage_taken,
                                 const std::array<uint8_t, 2>& confidence, uint16_t path,
                                 const ClwScGlobalFolds& global) const {
  ClwScLookup result;
  result.local_index = local_index_of(a);
  result.local = local_[result.local_index];

  const uint32_t row = static_cast<uint32_t>((a >> 1) & 0xff);
  const uint32_t q = static_cast<uint32_t>(((a >> 1) ^ (a >> 10)) & 0x1ff);
  for (int slot = 0; slot < 2; ++slot) {
    ClwScSlot& view = result.slots[slot];
    view.tage_taken = tage_taken[slot];
    view.confidence = confidence[slot] & 3;
    const uint32_t column = (static_cast<uint32_t>(view.tage_taken) << 2) | view.confidence;

    view.index[0] = static_cast<uint16_t>((((row << 1) | slot) << 3) | column);
    view.index[1] = static_cast<uint16_t>(((((row ^ (path & 0xff)) << 1) | slot) << 3) | column);
    for (int table = 0; table < 4; ++table) {
      view.index[2 + table] = static_cast<uint16_t>(((q ^ global[table]) << 1) | slot);
    }
    for (int table = 0; table < 3; ++table) {
      view.index[6 + table] = static_cast<uint16_t>(((q ^ fold(result.local, kLocalLength[table], 9)) << 1) | slot);
    }

    view.sum = 0;
    for (int table = 0; table < kTables; ++table) {
      view.sum += 2 * counters_[table][view.index[table]] + 1;
    }
    view.bucket = bucket_of(a, slot);
    view.threshold = threshold_[view.bucket];
    view.clears = std::abs(view.sum) > view.threshold;
    const bool corrector_taken = view.sum >= 0;
    view.reversed = view.clears && corrector_taken != view.tage_taken;
    view.taken = view.reversed ? corrector_taken : view.tage_taken;
  }
  return result;
}

// UPDATE
void ClwCorrector::update(const ClwScLookup& lookup, int slot, bool taken) {
  const ClwScSlot& view = lookup.slots[slot];
  const bool wrong = (view.sum >= 0) != taken;

  if (wrong || !view.clears) {
    for (int table = 0; table < kTables; ++table) {
      int8_t& counter = counters_[table][view.index[table]];
      if (taken && counter < 31) {
        ++counter;
      } else if (!taken && counter > -32) {
        --counter;
      }
    }

    int8_t& count = threshold_counter_[view.bucket];
    uint8_t& threshold = threshold_[view.bucket];
    if (std::abs(view.sum) == view.threshold && count == (wrong ? 63 : -64)) {
      ++threshold_corners_;
    }
    if (wrong) {
      if (count == 63) {
        count = 0;
        threshold = threshold < 255 ? threshold + 1 : threshold;
      } else {
        ++count;
      }
    } else if (count == -64) {
      count = 0;
      threshold = threshold > 0 ? threshold - 1 : threshold;
    } else {
      --count;
    }
  }

  // Local history moves whether or not the counters were trained
  uint16_t& local = local_[lookup.local_index];
  local = static_cast<uint16_t>((local << 1) | static_cast<uint16_t>(taken));
}
