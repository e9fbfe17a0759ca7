#include "clw_uop_stream.h"

void ClwUopStream::reset() {
  have_previous_ = false;
  previous_bits_ = 0;
  total_ = 0;
  fused_pairs_ = 0;
  cracked_ = 0;
}

uint32_t ClwUopStream::add(const ClwCommit& commit, bool block_start) {
  if (block_start) {
    have_previous_ = false;
  }

  // Same pairing rule as the group decoder, applied one instruction at a time
  const ClwDecoded current = clw_decode_inst(commit.inst);
  uint32_t uops = current.amo ? 2 : 1;
  bool fused = false;
  if (have_previous_) {
    ClwDecodeInst pair[2];
    pair[0].bits = previous_bits_;
    pair[1].bits = commit.inst;
    std::vector<ClwUop> decoded;
    clw_decode_group(pair, 2, decoded);
    fused = decoded.size() == 1 && decoded[0].inst_count == 2;
  }
  if (fused) {
    uops = 0;
    ++fused_pairs_;
  }
  if (current.amo) {
    ++cracked_;
  }

  have_previous_ = !fused && current.legal;
  previous_bits_ = commit.inst;
  total_ += uops;
  return uops;
}
