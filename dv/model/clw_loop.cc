#include "clw_loop.h"

int ClwLoopPredictor::set_of(uint64_t a) { return static_cast<int>((a >> 5) & 0xf); }

uint32_t ClwLoopPredictor::tag_of(uint64_t a, int offset) {
  const uint32_t hashed = static_cast<uint32_t>(((a >> 9) ^ (a >> 21)) & 0xfff);
  return (static_cast<uint32_t>(offset & 0x1f) << 12) | hashed;
}

ClwLoopHit ClwLoopPredictor::lookup(uint64_t a, int offset) const {
  ClwLoopHit hit;
  const int set = set_of(a);
  const uint32_t tag = tag_of(a, offset);
  for (int way = 0; way < kWays; ++way) {
    const ClwLoopEntry& entry = entries_[set * kWays + way];
    if (entry.valid && entry.tag == tag) {
      hit.entry = set * kWays + way;
      hit.confident = entry.confidence == 3;
      hit.taken = entry.iteration != entry.trip;
      break;
    }
  }
  return hit;
}

void ClwLoopPredictor::update(uint64_t a, int offset, bool taken, bool predicted_taken) {
  const ClwLoopHit hit = lookup(a, offset);
  const int set = set_of(a);

  // HIT
  if (hit.entry >= 0) {
    ClwLoopEntry& entry = entries_[hit.entry];
    if (taken && entry.iteration == kIterationMax) {
      entry.valid = false;
    } else if (taken) {
      ++entry.iteration;
    } else if (entry.iteration == entry.trip && entry.trip > 0) {
      entry.confidence = entry.confidence < 3 ? entry.confidence + 1 : 3;
      entry.age = 7;
      entry.iteration = 0;
    } else {
      entry.trip = entry.iteration;
      entry.confidence = 0;
      entry.iteration = 0;
    }
    return;
  }

  // ALLOCATION ON A MISSED EXIT
  if (taken || !predicted_taken) {
    return;
  }
  int victim = -1;
  for (int way = 0; way < kWays && victim < 0; ++way) {
    if (!entries_[set * kWays + way].valid) {
      victim = set * kWays + way;
    }
  }
  for (int way = 0; way < kWays && victim < 0; ++way) {
    if (entries_[set * kWays + way].age == 0) {
      victim = set * kWays + way;
    }
  }
  if (victim < 0) {
    for (int way = 0; way < kWays; ++way) {
      uint8_t& age = entries_[set * kWays + way].age;
      age = age > 0 ? age - 1 : 0;
    }
    return;
  }
  ClwLoopEntry& entry = entries_[victim];
  entry = ClwLoopEntry{};
  entry.valid = true;
  entry.tag = tag_of(a, offset);
  entry.age = 7;
}
