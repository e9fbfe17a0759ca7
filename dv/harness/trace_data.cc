#include "trace_data.h"

#include <array>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

#include "clw_commit_log.h"

namespace {

bool is_commit_line(const std::string& line) {
  if (line.compare(0, 4, "core") != 0) {
    return false;
  }
  const size_t colon = line.find(':');
  if (colon == std::string::npos) {
    return false;
  }
  size_t cursor = colon + 1;
  while (cursor < line.size() && line[cursor] == ' ') {
    ++cursor;
  }
  return cursor + 3 < line.size() && line[cursor] >= '0' && line[cursor] <= '3' && line[cursor + 1] == ' ' &&
         line[cursor + 2] == '0' && line[cursor + 3] == 'x';
}

uint64_t hex(const std::string& token) { return std::strtoull(token.c_str(), nullptr, 16); }

bool is_hex(const std::string& token) { return token.size() > 2 && token[0] == '0' && token[1] == 'x'; }

}  // namespace

bool TraceData::load(const std::string& path, std::string& error) {
  if (!clw_read_commit_log_file(path, records, error)) {
    return false;
  }

  // Side data that the model does not keep: stores, register and CSR writes
  std::ifstream in(path);
  std::string line;
  std::array<uint64_t, 32> registers{};
  info.clear();
  info.reserve(records.size());
  while (std::getline(in, line)) {
    if (!is_commit_line(line)) {
      continue;
    }
    if (info.size() >= records.size()) {
      error = "more commit lines than the model read";
      return false;
    }
    const ClwCommit& record = records[info.size()];
    CommitInfo entry;
    entry.decoded = clw_decode_inst(record.inst);
    entry.outcome = clw_model_outcome(record);

    // sfence.vma reads its operands before this line's writes
    const uint32_t inst = entry.decoded.inst;
    if ((inst & 0xfe007fff) == 0x12000073) {
      entry.flush_after = FlushAfter::kSfenceVma;
      entry.sfence_rs1 = (inst >> 15) & 31;
      entry.sfence_rs2 = (inst >> 20) & 31;
      entry.sfence_vaddr = registers[entry.sfence_rs1];
      entry.sfence_asid = registers[entry.sfence_rs2];
    } else if ((inst & 0x707f) == 0x100f) {
      entry.flush_after = FlushAfter::kFenceI;
    } else if (inst == 0x30200073 || inst == 0x10200073) {
      entry.flush_after = FlushAfter::kPriv;
    }

    // Tokens after the instruction: x, f and CSR writes, then mem entries
    std::istringstream tokens(line.substr(line.find(')') + 1));
    std::vector<std::string> words;
    for (std::string word; tokens >> word;) {
      words.push_back(word);
    }
    for (size_t index = 0; index < words.size(); ++index) {
      const std::string& word = words[index];
      const bool has_value = index + 1 < words.size() && is_hex(words[index + 1]);
      if (word == "mem") {
        if (index + 2 < words.size() && is_hex(words[index + 1]) && is_hex(words[index + 2])) {
          StoreWrite store;
          store.address = hex(words[index + 1]);
          store.value = hex(words[index + 2]);
          store.bytes = static_cast<int>((words[index + 2].size() - 2) / 2);
          entry.stores.push_back(store);
          index += 2;
        } else {
          index += 1;
        }
      } else if (word.size() > 1 && word[0] == 'x' && has_value) {
        const int number = std::atoi(word.c_str() + 1);
        if (number > 0 && number < 32) {
          registers[number] = hex(words[index + 1]);
        }
        ++index;
      } else if (word.rfind("c384_", 0) == 0 && has_value) {
        entry.satp_written = true;
        entry.satp = hex(words[index + 1]);
        ++index;
      } else if (has_value) {
        ++index;
      }
    }
    if (entry.satp_written && entry.flush_after == FlushAfter::kNone) {
      entry.flush_after = FlushAfter::kSatp;
    }

    // Any other break in the stream that is not a trap is a privilege flush
    if (entry.flush_after == FlushAfter::kNone && !record.trap && entry.outcome.redirect) {
      entry.flush_after = FlushAfter::kPriv;
    }
    info.push_back(entry);
  }
  if (info.size() != records.size()) {
    error = "the model read " + std::to_string(records.size()) + " commit lines, the harness " +
            std::to_string(info.size());
    return false;
  }
  interrupts_.assign(records.size(), false);
  return true;
}

bool TraceData::can_interrupt(uint32_t commit) const {
  if (commit + 1 >= records.size() || records[commit].trap || info[commit].flush_after != FlushAfter::kNone) {
    return false;
  }
  // The head of a fusion pair retires with its partner
  const ClwDecoded& decoded = info[commit].decoded;
  return !decoded.lui && !decoded.auipc;
}

void TraceData::mark_interrupt(uint32_t commit) {
  interrupts_[commit] = true;
  records[commit].trap = true;
  records[commit].trap_epc = records[commit].next_pc;
  info[commit].outcome = clw_model_outcome(records[commit]);
}

void TraceData::build_stream() {
  stream.clear();
  stream.reserve(records.size() + 16);
  for (uint32_t index = 0; index < records.size(); ++index) {
    StreamItem item;
    item.commit = index;
    item.pc = records[index].pc;
    stream.push_back(item);
    if (records[index].trap && !interrupts_[index] && index + 1 < records.size()) {
      StreamItem trapper;
      trapper.trapper = true;
      trapper.commit = index;
      trapper.pc = records[index].trap_epc;
      stream.push_back(trapper);
    }
  }
}
