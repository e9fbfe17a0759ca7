#ifndef CLW_UOP_STREAM_H
#define CLW_UOP_STREAM_H

#include <cstdint>

#include "clw_model.h"

// Micro-op count of the retired stream
class ClwUopStream {
 public:
  void reset() {
    total_ = 0;
    fused_pairs_ = 0;
    cracked_ = 0;
  }
  uint32_t add(const ClwCommit& commit, bool block_start, bool redirect);
  uint64_t total() const { return total_; }
  uint64_t fused_pairs() const { return fused_pairs_; }
  uint64_t cracked() const { return cracked_; }

 private:
  uint64_t total_ = 0;
  uint64_t fused_pairs_ = 0;
  uint64_t cracked_ = 0;
};

#endif
