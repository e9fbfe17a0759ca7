#include "clw_commit_log.h"

#include <cstdlib>
#include <cstring>
#include <fstream>

namespace {

// Hand-written because sscanf dominated the run time on long traces
bool parse_commit(const std::string& line, unsigned& priv, uint64_t& pc, uint32_t& inst) {
  const char* text = line.c_str();
  if (std::strncmp(text, "core", 4) != 0) {
    return false;
  }
  const char* colon = std::strchr(text, ':');
  if (!colon) {
    return false;
  }
  const char* cursor = colon + 1;
  while (*cursor == ' ') {
    ++cursor;
  }
  if (*cursor < '0' || *cursor > '3' || cursor[1] != ' ' || cursor[2] != '0' || cursor[3] != 'x') {
    return false;
  }
  priv = static_cast<unsigned>(*cursor - '0');
  char* end = nullptr;
  pc = std::strtoull(cursor + 4, &end, 16);
  if (std::strncmp(end, " (0x", 4) != 0) {
    return false;
  }
  inst = static_cast<uint32_t>(std::strtoul(end + 4, &end, 16));
  return *end == ')';
}

}  // namespace

bool clw_read_commit_log(std::istream& in, std::vector<ClwCommit>& records, std::string& error) {
  std::string line;
  size_t line_number = 0;
  while (std::getline(in, line)) {
    ++line_number;

    // Trap lines
    const bool trap_line = line.find(": exception ") != std::string::npos || line.find(": interrupt ") != std::string::npos;
    if (trap_line) {
      const size_t epc = line.find("epc 0x");
      if (epc == std::string::npos) {
        error = "line " + std::to_string(line_number) + ": trap without epc";
        return false;
      }
      // A second trap before any retirement keeps the first epc, which is the real successor
      if (!records.empty() && !records.back().trap) {
        records.back().trap = true;
        records.back().trap_epc = std::strtoull(line.c_str() + epc + 4, nullptr, 16);
      }
      continue;
    }

    // Commit lines: core N: PRIV 0xPC (0xINST) ...
    unsigned priv = 0;
    uint64_t pc = 0;
    uint32_t inst = 0;
    if (!parse_commit(line, priv, pc, inst)) {
      continue;
    }
    if (!records.empty()) {
      records.back().next_pc = pc;
    }
    ClwCommit commit;
    commit.pc = pc;
    commit.inst = inst;
    commit.priv = static_cast<uint8_t>(priv);
    commit.next_pc = pc + ((inst & 3) == 3 ? 4 : 2);
    records.push_back(commit);
  }
  if (records.empty()) {
    error = "no commit lines";
    return false;
  }
  return true;
}

bool clw_read_commit_log_file(const std::string& path, std::vector<ClwCommit>& records, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  return clw_read_commit_log(in, records, error);
}
