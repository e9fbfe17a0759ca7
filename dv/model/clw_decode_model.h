#ifndef CLW_DECODE_MODEL_H
#define CLW_DECODE_MODEL_H

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

#include "clw_model_types.h"

// One register field of clw_uop_t
struct ClwReg {
  bool valid = false;
  bool fp = false;
  uint8_t index = 0;

  bool operator==(const ClwReg& other) const {
    return valid == other.valid && fp == other.fp && index == other.index;
  }
  bool operator!=(const ClwReg& other) const { return !(*this == other); }
};

// Mirror of clw_uop_t, one member per field
struct ClwUop {
  uint64_t pc = 0;
  uint8_t ftq_idx = 0;
  uint8_t offset = 0;
  bool eob = false;
  uint8_t inst_count = 0;
  uint32_t inst = 0;
  uint8_t uop_class = CLW_UC_INT;
  uint8_t fusion = CLW_FUSE_NONE;
  ClwReg rd;
  ClwReg rs1;
  ClwReg rs2;
  ClwReg rs3;
  uint64_t imm = 0;
  uint8_t cti_kind = CLW_CTI_NONE;
  bool pred_taken = false;
  uint64_t pred_target = 0;
  bool exc_valid = false;
  uint8_t exc_cause = 0;
  uint64_t exc_tval = 0;
  bool from_uopc = false;  // delivered by the micro-op cache

  bool operator==(const ClwUop& other) const;
  bool operator!=(const ClwUop& other) const { return !(*this == other); }
};

// One instruction of a decode group, oldest first
struct ClwDecodeInst {
  uint64_t pc = 0;
  uint32_t bits = 0;  // raw encoding, RVC in bits 15:0
  uint8_t ftq_idx = 0;
  uint8_t offset = 0;
  bool eob = false;
  bool pred_taken = false;
  uint64_t pred_target = 0;
  bool fault = false;  // fetch fault
  uint8_t fault_cause = 0;
  uint64_t fault_tval = 0;
};

// Appends the micro-ops of one decode group to out, in program order
void clw_decode_group(const ClwDecodeInst* insts, size_t count, std::vector<ClwUop>& out);

// Decoded form of one instruction, before fusion
struct ClwDecoded {
  bool legal = false;
  uint32_t inst = 0;  // expanded encoding
  bool compressed = false;
  bool amo = false;  // cracked into two micro-ops
  bool lui = false;
  bool auipc = false;
  bool addi = false;
  bool jalr = false;
  ClwUop uop;  // fields that come from the encoding alone
};

ClwDecoded clw_decode_inst(uint32_t bits);

// clw_uop_t as Verilator packs it, 32-bit words with bit 0 of word 0 the struct's bit 0
constexpr int kClwUopBits = 346;
constexpr int kClwUopWords = (kClwUopBits + 31) / 32;
void clw_uop_pack(const ClwUop& uop, uint32_t* words);
ClwUop clw_uop_unpack(const uint32_t* words);

// Names of the fields that differ, with both values, for test messages
std::string clw_uop_diff(const ClwUop& expected, const ClwUop& actual);
std::string clw_uop_string(const ClwUop& uop);

#endif
