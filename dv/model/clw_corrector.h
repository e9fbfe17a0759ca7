#ifndef CLW_CORRECTOR_H
#define CLW_CORRECTOR_H

#include <array>
#include <cstdint>
#include <vector>

// Global history folds F(h, L, 9) for L of 6, 11, 22 and 40
using ClwScGlobalFolds = std::array<uint16_t, 4>;

// One slot as the corrector saw it at prediction
struct ClwScSlot {
  bool tage_taken = false;    // d
  uint8_t confidence = 0;     // k
  std::array<uint16_t, 9> index{};  // counter index in each table, bias 0 and 1 first
  int sum = 0;                // S
  uint8_t bucket = 0;
  uint8_t threshold = 0;      // T[u] as read
  bool clears = false;        // |S| > T[u]
  bool taken = false;         // direction after the corrector
  bool reversed = false;
};

struct ClwScLookup {
  uint16_t local = 0;  // local history of the block as read
  uint8_t local_index = 0;
  std::array<ClwScSlot, 2> slots{};
};

class ClwCorrector {
 public:
  static constexpr int kTables = 9;
  static constexpr int kBiasEntries = 256 * 2 * 8;
  static constexpr int kGehlEntries = 512 * 2;
  static constexpr int kBuckets = 16;
  static constexpr int kLocalEntries = 256;
  static constexpr std::array<int, 4> kGlobalLength = {6, 11, 22, 40};
  static constexpr std::array<int, 3> kLocalLength = {5, 10, 16};
  static constexpr uint8_t kThresholdReset = 35;

  ClwCorrector() { reset(); }
  void reset();

  static uint8_t bucket_of(uint64_t a, int slot);
  static uint8_t local_index_of(uint64_t a);
  static uint16_t fold(uint64_t history, int length, int width);
  // recent holds h[39:0], h[0] in bit 0
  static ClwScGlobalFolds global_folds(uint64_t recent);

  // TAGE direction d and confidence k per slot, path history and global folds before the block
  ClwScLookup lookup(uint64_t a, const std::array<bool, 2>& tage_taken, const std::array<uint8_t, 2>& confidence,
                     uint16_t path, const ClwScGlobalFolds& global) const;

  // One trained slot, slot 0 first
  void update(const ClwScLookup& lookup, int slot, bool taken);

  int8_t counter(int table, int index) const { return counters_[table][index]; }
  void set_counter(int table, int index, int8_t value) { counters_[table][index] = value; }
  uint8_t threshold(int bucket) const { return threshold_[bucket]; }
  int8_t threshold_counter(int bucket) const { return threshold_counter_[bucket]; }
  void set_bucket(int bucket, uint8_t threshold, int8_t counter) {
    threshold_[bucket] = threshold;
    threshold_counter_[bucket] = counter;
  }
  uint16_t local(int index) const { return local_[index]; }
  // updates with a sum exactly at the threshold while the bucket counter wraps
  uint64_t threshold_corners() const { return threshold_corners_; }

 private:
  std::array<std::vector<int8_t>, kTables> counters_;
  std::array<uint8_t, kBuckets> threshold_{};
  std::array<int8_t, kBuckets> threshold_counter_{};
  std::array<uint16_t, kLocalEntries> local_{};
  uint64_t threshold_corners_ = 0;
};

#endif
