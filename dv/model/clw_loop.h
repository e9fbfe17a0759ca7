#ifndef CLW_LOOP_H
#define CLW_LOOP_H

#include <array>
#include <cstdint>

struct ClwLoopEntry {
  bool valid = false;
  uint32_t tag = 0;        // 17 bits, offset on top
  uint16_t trip = 0;       // 10 bits
  uint16_t iteration = 0;  // 10 bits
  uint8_t confidence = 0;  // 0 to 3
  uint8_t age = 0;         // 0 to 7
};

// A tracked slot at prediction: the entry it hit, or -1
struct ClwLoopHit {
  int entry = -1;
  bool confident = false;
  bool taken = false;  // the loop direction, used only when confident
};

class ClwLoopPredictor {
 public:
  static constexpr int kSets = 16;
  static constexpr int kWays = 4;
  static constexpr int kEntries = kSets * kWays;
  static constexpr uint16_t kIterationMax = 1023;

  ClwLoopPredictor() { reset(); }
  void reset() { entries_.fill(ClwLoopEntry{}); }

  static int set_of(uint64_t a);
  static uint32_t tag_of(uint64_t a, int offset);

  ClwLoopHit lookup(uint64_t a, int offset) const;

  // A tracked slot executed in the retired part of its block. predicted_taken
  // is the final direction of the slot.
  void update(uint64_t a, int offset, bool taken, bool predicted_taken);

  const ClwLoopEntry& entry(int index) const { return entries_[index]; }

 private:
  std::array<ClwLoopEntry, kEntries> entries_{};
};

#endif
