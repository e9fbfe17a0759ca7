#include "tlb_model.h"

#include <cinttypes>
#include <cstdio>

namespace {

constexpr uint64_t kValid = 1 << 0;
constexpr uint64_t kRead = 1 << 1;
constexpr uint64_t kWrite = 1 << 2;
constexpr uint64_t kExecute = 1 << 3;
constexpr uint64_t kUser = 1 << 4;
constexpr uint64_t kAccessed = 1 << 6;
constexpr uint64_t kDirty = 1 << 7;
constexpr uint64_t kReservedHigh = ~uint64_t{0} << 54;  // reserved, PBMT and N without their extensions

}  // namespace

WalkResult page_walk(const MemoryModel& memory, uint32_t mode, uint64_t root_ppn, uint64_t vpn) {
  WalkResult result;
  const int levels = mode == 9 ? 4 : 3;
  uint64_t table = root_ppn << 12;

  for (int level = levels - 1; level >= 0; --level) {
    const uint64_t index = (vpn >> (9 * level)) & 0x1ff;
    const uint64_t pte_address = table + index * 8;
    if (!memory.in_ram(pte_address, 8)) {
      result.access_fault = true;
      return result;
    }
    memory.note_table_page(pte_address);
    const uint64_t pte = memory.read64(pte_address);
    const uint64_t ppn = (pte >> 10) & ((uint64_t{1} << 44) - 1);
    if (!(pte & kValid) || (!(pte & kRead) && (pte & kWrite)) || (pte & kReservedHigh)) {
      result.page_fault = true;
      return result;
    }

    // Leaf
    if (pte & (kRead | kExecute)) {
      if (level > 0 && (ppn & ((uint64_t{1} << (9 * level)) - 1)) != 0) {
        result.page_fault = true;  // misaligned superpage
        return result;
      }
      result.ppn = ppn;
      result.level = static_cast<uint32_t>(level);
      result.permissions = static_cast<uint32_t>((pte >> 1) & 0x7f);
      return result;
    }

    // Pointer. As in Spike, D, A and U set on a pointer fault the walk.
    if (pte & (kDirty | kAccessed | kUser)) {
      result.page_fault = true;
      return result;
    }
    table = ppn << 12;
  }
  result.page_fault = true;
  return result;
}

bool translate(const MemoryModel& memory, uint32_t mode, uint64_t root_ppn, uint64_t virtual_address,
               uint64_t& physical_address) {
  const uint64_t vpn = (virtual_address >> 12) & ((uint64_t{1} << 36) - 1);
  const WalkResult walk = page_walk(memory, mode, root_ppn, vpn);
  if (walk.page_fault || walk.access_fault) {
    return false;
  }
  const uint64_t page_mask = (uint64_t{1} << (12 + 9 * walk.level)) - 1;
  physical_address = ((walk.ppn << 12) & ~page_mask) | (virtual_address & page_mask);
  return true;
}

bool translate_fetch(const MemoryModel& memory, uint32_t mode, uint64_t root_ppn, uint32_t priv,
                     uint64_t virtual_address, uint64_t& physical_address) {
  const int va_bits = mode == 9 ? 48 : 39;
  const int64_t extended = static_cast<int64_t>(virtual_address << (64 - va_bits)) >> (64 - va_bits);
  if (static_cast<uint64_t>(extended) != virtual_address) {
    return false;
  }
  const uint64_t vpn = (virtual_address >> 12) & ((uint64_t{1} << 36) - 1);
  const WalkResult walk = page_walk(memory, mode, root_ppn, vpn);
  const bool execute = (walk.permissions >> 2) & 1;
  const bool user = (walk.permissions >> 3) & 1;
  const bool accessed = (walk.permissions >> 5) & 1;
  if (walk.page_fault || walk.access_fault || !execute || !accessed || user != (priv == 0)) {
    return false;
  }
  const uint64_t page_mask = (uint64_t{1} << (12 + 9 * walk.level)) - 1;
  physical_address = ((walk.ppn << 12) & ~page_mask) | (virtual_address & page_mask);
  return true;
}

bool TlbModel::ready() { return !busy_ && random_.chance(settings_.ready_rate); }

bool TlbModel::response(uint64_t cycle, WalkResult& result) const {
  if (!busy_ || cycle < response_cycle_) {
    return false;
  }
  result = result_;
  return true;
}

void TlbModel::offered(uint64_t cycle) {
  if (!offering_) {
    offering_ = true;
    offer_cycle_ = cycle;
  }
}

void TlbModel::accept(uint64_t cycle, uint64_t vpn, uint32_t asid, uint32_t mode, uint64_t root_ppn) {
  offered(cycle);
  offering_ = false;
  fill_window_start_ = offer_cycle_ > 0 ? offer_cycle_ - 1 : 0;
  request_vpn_ = vpn_of(vpn << 12, mode);
  request_asid_ = asid;
  request_mode_ = mode;
  if (busy_) {
    failures_.report(cycle, "L2 TLB request accepted while one is outstanding");
    return;
  }
  if (mode != 8 && mode != 9) {
    failures_.report(cycle, "L2 TLB request with satp mode %u", mode);
  }
  const uint64_t vpn_mask = (uint64_t{1} << (mode == 8 ? 27 : 36)) - 1;
  result_ = page_walk(memory_, mode, root_ppn, vpn & vpn_mask);

  // Injected access fault
  for (auto& [page, count] : fault_pages_) {
    if (count != 0 && (page & vpn_mask) == (vpn & vpn_mask)) {
      --count;
      result_ = WalkResult{};
      result_.access_fault = true;
      failed_pages_.insert(page);
      ++access_faults_;
      std::printf("L2 TLB access fault injected for VPN 0x%" PRIx64 " in cycle %" PRIu64 "\n", vpn, cycle);
      break;
    }
  }
  busy_ = true;
  response_cycle_ = cycle + random_.range(settings_.latency_min, settings_.latency_max);
  ++walks_;
}

void TlbModel::response_sent(uint64_t) {
  busy_ = false;
  if (result_.page_fault || result_.access_fault ||
      (translation_flushed_ && translation_flush_cycle_ >= fill_window_start_)) {
    return;
  }
  Entry entry;
  entry.level = result_.level;
  entry.vpn = request_vpn_ >> (9 * entry.level) << (9 * entry.level);
  entry.asid = request_asid_;
  entry.mode = request_mode_;
  entry.global = (result_.permissions >> 4) & 1;
  entries_.push_back(entry);
}

void TlbModel::sfence_vma(uint64_t cycle, bool vaddr_valid, uint64_t vaddr, bool asid_valid, uint32_t asid) {
  satp_write(cycle);
  std::vector<Entry> kept;
  for (const Entry& entry : entries_) {
    const bool address_match = !vaddr_valid || entry.covers(vaddr);
    const bool asid_match = !asid_valid || (!entry.global && entry.asid == asid);
    if (!(address_match && asid_match)) {
      kept.push_back(entry);
    }
  }
  entries_ = kept;
}

void TlbModel::satp_write(uint64_t cycle) {
  translation_flushed_ = true;
  translation_flush_cycle_ = cycle;
}

bool TlbModel::page_held(uint64_t vaddr, uint32_t asid, uint32_t mode) const {
  for (const Entry& entry : entries_) {
    if (entry.mode == mode && (entry.global || entry.asid == asid) && entry.covers(vaddr)) {
      return true;
    }
  }
  return false;
}
