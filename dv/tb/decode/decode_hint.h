#ifndef DECODE_HINT_H
#define DECODE_HINT_H

#include <cstdint>

#include "clw_decode_model.h"
#include "clw_model_types.h"

// Run selection hint of one record, taken from the model decoder. It packs as
// clw_pd_hint_t: cracked, fuse_head, fuse_tail, rd, rs1 from the top bit down.
inline uint64_t decode_hint(uint32_t bits) {
  const ClwDecoded decoded = clw_decode_inst(bits);
  const uint32_t rd = (decoded.inst >> 7) & 31;
  const uint32_t rs1 = (decoded.inst >> 15) & 31;
  uint64_t cracked = 0;
  uint64_t head = CLW_FUSE_NONE;
  uint64_t tail = CLW_FUSE_NONE;
  uint64_t hint_rd = 0;
  uint64_t hint_rs1 = 0;

  if (decoded.legal) {
    cracked = decoded.amo ? 1 : 0;
    if ((decoded.lui || decoded.auipc) && rd != 0) {
      head = decoded.lui ? CLW_FUSE_LUI_ADDI : CLW_FUSE_AUIPC_JALR;
      hint_rd = rd;
    }
    if (decoded.addi || decoded.jalr) {
      tail = decoded.addi ? CLW_FUSE_LUI_ADDI : CLW_FUSE_AUIPC_JALR;
      hint_rd = rd;
      hint_rs1 = rs1;
    }
  }
  return (cracked << 14) | (head << 12) | (tail << 10) | (hint_rd << 5) | hint_rs1;
}

constexpr int kHintBits = 15;

#endif
