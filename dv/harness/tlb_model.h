#ifndef TLB_MODEL_H
#define TLB_MODEL_H

#include <cstdint>
#include <map>
#include <set>
#include <vector>

#include "harness_util.h"
#include "memory_model.h"

struct WalkResult {
  uint64_t ppn = 0;  // leaf PTE's PPN
  uint32_t level = 0;
  uint32_t permissions = 0;  // d a g u x w r, bit 6 down to 0
  bool page_fault = false;
  bool access_fault = false;
};

// Page walk of the privileged spec over the memory model. Mode is satp's
// mode field (8 Sv39, 9 Sv48).
WalkResult page_walk(const MemoryModel& memory, uint32_t mode, uint64_t root_ppn, uint64_t vpn);

// Full translation for checks in the harness. False when the walk faults.
bool translate(const MemoryModel& memory, uint32_t mode, uint64_t root_ppn, uint64_t virtual_address,
               uint64_t& physical_address);

// Translation of an instruction fetch, with the canonical, X, U and A checks
// of the front end. False when the fetch must fault.
bool translate_fetch(const MemoryModel& memory, uint32_t mode, uint64_t root_ppn, uint32_t priv,
                     uint64_t virtual_address, uint64_t& physical_address);

struct TlbSettings {
  uint32_t latency_min = 5;
  uint32_t latency_max = 5;
  double ready_rate = 1.0;
};

// L2 TLB with one request outstanding.
class TlbModel {
 public:
  TlbModel(const MemoryModel& memory, Random& random, Failures& failures, const TlbSettings& settings)
      : memory_(memory), random_(random), failures_(failures), settings_(settings) {}

  void reset() {
    busy_ = false;
    offering_ = false;
    entries_.clear();
  }
  bool busy() const { return busy_; }
  void inject_access_fault(uint64_t virtual_address, uint32_t count) { fault_pages_[virtual_address >> 12] += count; }

  // Inputs of the coming clock edge
  bool ready();
  bool response(uint64_t cycle, WalkResult& result) const;

  // Transfers at the clock edge
  void offered(uint64_t cycle);
  void accept(uint64_t cycle, uint64_t vpn, uint32_t asid, uint32_t mode, uint64_t root_ppn);
  void response_sent(uint64_t cycle);

  // ITLB contents as the walks show them. A response fills an entry unless
  // it faults or an sfence.vma or satp write came from the cycle before the
  // request was first offered up to the response.
  void sfence_vma(uint64_t cycle, bool vaddr_valid, uint64_t vaddr, bool asid_valid, uint32_t asid);
  void satp_write(uint64_t cycle);
  bool page_held(uint64_t vaddr, uint32_t asid, uint32_t mode) const;
  // More fills than entries, so the round-robin pointer may have replaced one
  bool replaced() const { return entries_.size() > kEntries; }
  bool walking(uint64_t vaddr) const { return busy_ && request_vpn_ == vpn_of(vaddr, request_mode_); }
  // Sv39 keeps 27 VPN bits and Sv48 36
  static uint64_t vpn_of(uint64_t vaddr, uint32_t mode) {
    return (vaddr >> 12) & ((uint64_t{1} << (mode == 8 ? 27 : 36)) - 1);
  }

  uint64_t walks() const { return walks_; }
  uint64_t access_faults() const { return access_faults_; }
  bool page_failed(uint64_t virtual_address) const { return failed_pages_.count(virtual_address >> 12) != 0; }

 private:
  static constexpr size_t kEntries = 48;

  struct Entry {
    uint64_t vpn = 0;
    uint32_t level = 0;
    uint32_t asid = 0;
    uint32_t mode = 0;
    bool global = false;
    bool covers(uint64_t vaddr) const { return vpn_of(vaddr, mode) >> (9 * level) == vpn >> (9 * level); }
  };

  const MemoryModel& memory_;
  Random& random_;
  Failures& failures_;
  TlbSettings settings_;
  bool busy_ = false;
  uint64_t response_cycle_ = 0;
  WalkResult result_;
  uint64_t walks_ = 0;
  std::map<uint64_t, uint32_t> fault_pages_;  // by virtual page number
  std::set<uint64_t> failed_pages_;
  uint64_t access_faults_ = 0;
  bool offering_ = false;
  uint64_t offer_cycle_ = 0;
  uint64_t fill_window_start_ = 0;
  uint64_t request_vpn_ = 0;
  uint32_t request_asid_ = 0;
  uint32_t request_mode_ = 0;
  bool translation_flushed_ = false;
  uint64_t translation_flush_cycle_ = 0;
  std::vector<Entry> entries_;
};

#endif
