#ifndef CLW_UOP_STREAM_H
#define CLW_UOP_STREAM_H

#include <cstdint>

#include "clw_decode_model.h"
#include "clw_model.h"

// Micro-op count of the retired stream, one decode group per block
class ClwUopStream {
 public:
  void reset();
  uint32_t add(const ClwCommit& commit, bool block_start);
  uint64_t total() const { return total_; }
  uint64_t fused_pairs() const { return fused_pairs_; }
  uint64_t cracked() const { return cracked_; }

 private:
  bool have_previous_ = false;  // previous instruction of the group can head a pair
  uint32_t previous_bits_ = 0;
  uint64_t total_ = 0;
  uint64_t fused_pairs_ = 0;
  uint64_t cracked_ = 0;
};

#endif
