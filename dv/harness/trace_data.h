#ifndef TRACE_DATA_H
#define TRACE_DATA_H

#include <cstdint>
#include <string>
#include <vector>

#include "clw_decode_model.h"
#include "clw_model.h"

struct StoreWrite {
  uint64_t address = 0;
  uint64_t value = 0;
  int bytes = 0;
};

// Flush that the back end sends after the instruction retires
enum class FlushAfter { kNone, kFenceI, kSfenceVma, kSatp, kPriv };

struct CommitInfo {
  ClwOutcome outcome;
  ClwDecoded decoded;
  std::vector<StoreWrite> stores;
  FlushAfter flush_after = FlushAfter::kNone;
  bool satp_written = false;
  uint64_t satp = 0;
  uint64_t sfence_vaddr = 0;
  uint64_t sfence_asid = 0;
  uint32_t sfence_rs1 = 0;
  uint32_t sfence_rs2 = 0;
};

// The stream the back end expects at rename: every retired instruction, and
// after a trap the instruction at the epc, which is delivered but never retires.
struct StreamItem {
  bool trapper = false;
  uint32_t commit = 0;  // the record, or for a trapper the record before it
  uint64_t pc = 0;
};

class TraceData {
 public:
  bool load(const std::string& path, std::string& error);

  // Interrupt flushes at chosen records; marks them as the model expects
  void mark_interrupt(uint32_t commit);
  bool interrupt_after(uint32_t commit) const { return interrupts_[commit]; }
  bool can_interrupt(uint32_t commit) const;

  void build_stream();

  std::vector<ClwCommit> records;
  std::vector<CommitInfo> info;
  std::vector<StreamItem> stream;

 private:
  std::vector<bool> interrupts_;
};

#endif
