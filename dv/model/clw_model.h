#ifndef CLW_MODEL_H
#define CLW_MODEL_H

#include <array>
#include <cstdint>
#include <memory>

#include "clw_model_types.h"

// One retired instruction of the commit trace
struct ClwCommit {
  uint64_t pc = 0;
  uint32_t inst = 0;     // raw bits, an RVC instruction in bits 15:0
  uint64_t next_pc = 0;  // pc of the next retired instruction
  uint8_t priv = CLW_PRIV_M;
  bool trap = false;     // an exception or interrupt came before next_pc
  uint64_t trap_epc = 0;  // with trap, the epc, which is where this instruction itself continued
};

// Outcome of one instruction as the model reads it from the trace
struct ClwOutcome {
  uint8_t length = 4;          // bytes
  uint8_t kind = CLW_CTI_NONE;
  bool taken = false;
  uint64_t target = 0;         // taken target, valid when taken
  uint64_t successor = 0;      // where the instruction itself continues
  bool redirect = false;       // next_pc is not the successor (trap or flush after it)
};

ClwOutcome clw_model_outcome(const ClwCommit& commit);

// Architectural predictor state after an instruction
struct ClwState {
  static constexpr int kHistoryBits = 640;
  static constexpr int kTables = 10;

  std::array<uint64_t, kHistoryBits / 64> ghist{};  // bit k of the sequence is word k/64, bit k%64
  uint16_t path = 0;
  uint8_t ras_tos = 0;
  std::array<uint64_t, 32> ras{};
  std::array<uint16_t, kTables> fold_index{};
  std::array<uint16_t, kTables> fold_tag0{};
  std::array<uint16_t, kTables> fold_tag1{};

  // Loop entries, compared only with the overlay and left out of operator==
  struct LoopEntry {
    bool valid = false;
    uint32_t tag = 0;
    uint16_t iteration = 0;
    uint8_t confidence = 0;
    bool gap = false;  // the branch retired outside a BTB slot since its last exit
  };
  std::array<LoopEntry, 64> loop{};

  bool ghist_bit(int k) const { return (ghist[k / 64] >> (k % 64)) & 1; }
  bool operator==(const ClwState& other) const;
  bool operator!=(const ClwState& other) const { return !(*this == other); }
};

// What the model saw at one retired instruction
struct ClwRetireInfo {
  ClwOutcome outcome;
  bool block_start = false;      // first instruction of a new block
  uint64_t block_pc = 0;         // start PC of the block that holds it
  bool block_end = false;        // the block closed after this instruction
  bool pred_taken = false;       // block prediction for this instruction
  uint64_t pred_target = 0;
  bool cond_mispredict = false;  // conditional branch, direction wrong
  bool mispredict = false;       // direction or taken target wrong
  uint32_t uops = 1;             // micro-ops it adds to the stream (0 for the second of a fused pair)
};

struct ClwStats {
  uint64_t instructions = 0;
  uint64_t uops = 0;
  uint64_t blocks = 0;
  uint64_t ctis = 0;
  uint64_t taken_ctis = 0;
  uint64_t cond_branches = 0;
  uint64_t cond_mispredicts = 0;
  uint64_t mispredicts = 0;       // every direction or target mispredict
  uint64_t false_slots = 0;       // predicted-taken slot that held no such branch
  uint64_t redirects = 0;         // traps and flushes seen in the trace
  uint64_t fused_pairs = 0;
  uint64_t cracked = 0;
  uint64_t tage_wrong = 0;           // trained slots whose TAGE direction was wrong
  uint64_t corrector_wrong = 0;      // the same after the corrector
  uint64_t corrector_reversals = 0;  // slots whose TAGE direction the corrector reversed
  uint64_t loop_overrides = 0;       // slots whose direction a confident loop entry changed
  uint64_t indirect_provided = 0;    // indirect block ends whose target came from the indirect tables
  uint64_t threshold_corners = 0;    // corrector updates at the threshold while the bucket counter wraps

  double cond_mpki() const {
    return instructions ? 1000.0 * static_cast<double>(cond_mispredicts) / static_cast<double>(instructions) : 0.0;
  }
  double uops_per_inst() const {
    return instructions ? static_cast<double>(uops) / static_cast<double>(instructions) : 0.0;
  }
};

class ClwModel {
 public:
  ClwModel();
  ~ClwModel();
  ClwModel(const ClwModel&) = delete;
  ClwModel& operator=(const ClwModel&) = delete;

  void reset();
  void set_useful_period(int period);  // kept by reset
  ClwRetireInfo retire(const ClwCommit& commit);
  ClwState state() const;
  ClwStats stats() const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

#endif
