#include "memory_model.h"

#include <elf.h>

#include <algorithm>
#include <cstring>
#include <fstream>
#include <iterator>

bool MemoryModel::load_elf(const std::string& path, uint64_t& entry, std::string& error) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  const std::vector<uint8_t> image((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (image.size() < sizeof(Elf64_Ehdr)) {
    error = path + " is too short for an ELF header";
    return false;
  }
  Elf64_Ehdr header;
  std::memcpy(&header, image.data(), sizeof header);
  if (std::memcmp(header.e_ident, ELFMAG, SELFMAG) != 0 || header.e_ident[EI_CLASS] != ELFCLASS64 ||
      header.e_machine != EM_RISCV) {
    error = path + " is not a 64-bit RISC-V ELF file";
    return false;
  }
  entry = header.e_entry;

  for (int index = 0; index < header.e_phnum; ++index) {
    Elf64_Phdr segment;
    const uint64_t offset = header.e_phoff + static_cast<uint64_t>(index) * header.e_phentsize;
    if (offset + sizeof segment > image.size()) {
      error = path + ": program header out of range";
      return false;
    }
    std::memcpy(&segment, image.data() + offset, sizeof segment);
    if (segment.p_type != PT_LOAD || segment.p_memsz == 0) {
      continue;
    }
    if (!in_ram(segment.p_paddr, segment.p_memsz)) {
      error = path + ": segment outside the modelled RAM";
      return false;
    }
    if (segment.p_offset + segment.p_filesz > image.size()) {
      error = path + ": segment data out of range";
      return false;
    }
    for (uint64_t byte = 0; byte < segment.p_memsz; ++byte) {
      const uint8_t value = byte < segment.p_filesz ? image[segment.p_offset + byte] : 0;
      page_for_write(segment.p_paddr + byte)[(segment.p_paddr + byte) % kPageBytes] = value;
    }
  }
  return true;
}

uint8_t* MemoryModel::page_for_write(uint64_t address) {
  auto& page = pages_[address / kPageBytes];
  return page.data();
}

uint8_t MemoryModel::read8(uint64_t address) const {
  const auto found = pages_.find(address / kPageBytes);
  return found == pages_.end() ? 0 : found->second[address % kPageBytes];
}

uint64_t MemoryModel::read64(uint64_t address) const {
  uint64_t value = 0;
  for (int byte = 7; byte >= 0; --byte) {
    value = (value << 8) | read8(address + byte);
  }
  return value;
}

void MemoryModel::write(uint64_t address, uint64_t value, int bytes) {
  const bool code = fetched_pages_.count(address / kPageBytes) != 0;
  if (table_pages_.count(address / kPageBytes) != 0) {
    tables_changed_ = true;
  }
  for (int byte = 0; byte < bytes; ++byte) {
    const uint64_t target = address + byte;
    if (code) {
      const uint64_t halfword = target & ~uint64_t{1};
      auto& versions = older_versions_[halfword];
      const uint16_t old_value = read16(halfword);
      if (std::find(versions.begin(), versions.end(), old_value) == versions.end()) {
        versions.push_back(old_value);
      }
    }
    page_for_write(target)[target % kPageBytes] = static_cast<uint8_t>(value >> (8 * byte));
  }
}

void MemoryModel::mark_fetched(uint64_t line_address) { fetched_pages_.insert(line_address / kPageBytes); }

void MemoryModel::fence_i() { older_versions_.clear(); }

std::vector<uint16_t> MemoryModel::halfword_versions(uint64_t address) const {
  std::vector<uint16_t> versions = {read16(address)};
  const auto found = older_versions_.find(address);
  if (found != older_versions_.end()) {
    versions.insert(versions.end(), found->second.begin(), found->second.end());
  }
  return versions;
}
