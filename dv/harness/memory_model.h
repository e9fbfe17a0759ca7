#ifndef MEMORY_MODEL_H
#define MEMORY_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

// Sparse RAM behind the AXI port and the L2 TLB. Stores come from the
// commit trace and are applied when their instruction retires.
class MemoryModel {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  MemoryModel(uint64_t base, uint64_t size) : base_(base), size_(size) {}

  bool load_elf(const std::string& path, uint64_t& entry, std::string& error);

  bool in_ram(uint64_t address, uint64_t bytes = 1) const {
    return address >= base_ && address - base_ + bytes <= size_;
  }
  uint8_t read8(uint64_t address) const;
  uint16_t read16(uint64_t address) const { return read8(address) | (read8(address + 1) << 8); }
  uint64_t read64(uint64_t address) const;
  void write(uint64_t address, uint64_t value, int bytes);

  // Code bytes: every version of a fetched halfword since the last fence.i
  void mark_fetched(uint64_t line_address);
  void fence_i();
  std::vector<uint16_t> halfword_versions(uint64_t address) const;

  // Page-table pages: a store to one makes translations stale until the next sfence.vma or satp write
  void note_table_page(uint64_t address) const { table_pages_.insert(address / kPageBytes); }
  bool tables_changed() const { return tables_changed_; }
  void tables_synced() { tables_changed_ = false; }

 private:
  uint8_t* page_for_write(uint64_t address);

  uint64_t base_;
  uint64_t size_;
  std::unordered_map<uint64_t, std::array<uint8_t, kPageBytes>> pages_;
  std::unordered_set<uint64_t> fetched_pages_;
  std::unordered_map<uint64_t, std::vector<uint16_t>> older_versions_;
  mutable std::unordered_set<uint64_t> table_pages_;
  bool tables_changed_ = false;
};

#endif
