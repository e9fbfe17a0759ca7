#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vclw_tb_top.h"
#include "Vclw_tb_top__Dpi.h"
#include "axi_model.h"
#include "backend_model.h"
#include "clw_decode_model.h"
#include "clw_model.h"
#include "clw_tagged.h"
#include "harness_util.h"
#include "memory_model.h"
#include "tlb_model.h"
#include "trace_data.h"
#include "verilated.h"

#ifndef CLW_USEFUL_RESET_PERIOD
#define CLW_USEFUL_RESET_PERIOD 4096
#endif

namespace {

// Allocations between useful resets, the USEFUL_RESET_PERIOD this harness was built with
constexpr int kUsefulResetPeriod = CLW_USEFUL_RESET_PERIOD;

// OPTIONS
struct Options {
  std::string elf;
  std::string commits;
  std::string name;
  uint64_t seed = 1;
  bool model_only = false;
  BackendSettings backend;
  AxiSettings axi;
  TlbSettings tlb;
  std::vector<std::pair<uint64_t, uint32_t>> rresp_errors;
  std::vector<std::pair<uint64_t, uint32_t>> prefetch_rresp_errors;
  std::vector<std::pair<uint64_t, uint32_t>> tlb_access_faults;
  uint32_t interrupts = 0;
  uint32_t straddle_interrupts = 0;
  uint64_t cold_window_least = 0;
  std::vector<std::pair<uint64_t, uint64_t>> fused_entries;  // first instruction of the pair and least count
  bool reset_random = false;
  uint64_t reset_at = 0;
  bool ready_after_reset = false;
  bool fence_prefetch_done = false;
  bool fence_prefetch_flight = false;
  bool flush_reads = false;
  uint64_t watchdog = 20000;
  uint64_t max_cycles = 20000000;
  uint64_t ram_base = 0x80000000;
  uint64_t ram_size = 0x10000000;
  double min_uops_per_cycle = 0.0;
  double min_uopc_hit_rate = 0.0;  // percent
  uint64_t min_uopc_switches = 0;
  int useful_reset_period = 0;  // 0 when the run does not ask for a build
  double max_mpki_gap = -1.0;   // percent above the model, negative when not checked
  uint64_t early_redirect_block = 0;  // block whose early redirects may come in its first pass only
  bool check_restart_held = false;
  std::vector<std::pair<std::string, uint64_t>> min_counts;  // event name and least count
  std::string port_log;
};

// Events that --min-count can hold to a least count
constexpr std::array<const char*, 20> kCountNames = {
    "uopc_hit",      "uopc_miss",     "uopc_switch",   "uopc_restart_hit", "uopc_miss_bypassed", "uopc_miss_replaced",
    "uopc_miss_removed", "icache_miss", "early_redirect", "override",       "mispredict",         "restart_held",
    "decoder_restart_hit", "straddle_mispredict", "straddle_interrupt", "restart_beside_fill",
    "access_fault_restart", "restart_checked", "loop_slot_checked", "ftq_full"};

// PORT LOG
// One line a cycle, inputs then outputs in port order, each in hex. The
// netlist replay bench reads the same order.
template <typename T>
void log_port(FILE* file, T value) {
  std::fprintf(file, "%llx ", static_cast<unsigned long long>(value));
}

template <std::size_t Words>
void log_port(FILE* file, const VlWide<Words>& value) {
  for (std::size_t word = Words; word-- > 0;) std::fprintf(file, "%08x", value[word]);
  std::fputc(' ', file);
}

void log_ports(FILE* file, const Vclw_tb_top& top) {
  log_port(file, top.rst_n);
  log_port(file, top.boot_pc);
  log_port(file, top.csr_priv);
  log_port(file, top.csr_satp_mode);
  log_port(file, top.csr_satp_asid);
  log_port(file, top.csr_satp_ppn);
  log_port(file, top.rename_ready);
  log_port(file, top.resolve_valid);
  log_port(file, top.resolve_ftq_idx);
  log_port(file, top.resolve_offset);
  log_port(file, top.resolve_kind);
  log_port(file, top.resolve_taken);
  log_port(file, top.resolve_target);
  log_port(file, top.resolve_mispredict);
  log_port(file, top.retire_valid);
  log_port(file, top.retire_ftq_idx);
  log_port(file, top.retire_offset);
  log_port(file, top.retire_eob);
  log_port(file, top.flush_valid);
  log_port(file, top.flush_kind);
  log_port(file, top.flush_pc);
  log_port(file, top.flush_vaddr_valid);
  log_port(file, top.flush_vaddr);
  log_port(file, top.flush_asid_valid);
  log_port(file, top.flush_asid);
  log_port(file, top.axi_arready);
  log_port(file, top.axi_rvalid);
  log_port(file, top.axi_rid);
  log_port(file, top.axi_rdata);
  log_port(file, top.axi_rresp);
  log_port(file, top.axi_rlast);
  log_port(file, top.ptw_req_ready);
  log_port(file, top.ptw_resp_valid);
  log_port(file, top.ptw_resp_ppn);
  log_port(file, top.ptw_resp_level);
  log_port(file, top.ptw_resp_perm);
  log_port(file, top.ptw_resp_page_fault);
  log_port(file, top.ptw_resp_access_fault);

  log_port(file, top.rename_valid);
  log_port(file, top.rename_uop);
  log_port(file, top.axi_arvalid);
  log_port(file, top.axi_arid);
  log_port(file, top.axi_araddr);
  log_port(file, top.axi_arlen);
  log_port(file, top.axi_arsize);
  log_port(file, top.axi_arburst);
  log_port(file, top.axi_rready);
  log_port(file, top.ptw_req_valid);
  log_port(file, top.ptw_req_vpn);
  log_port(file, top.ptw_req_asid);
  log_port(file, top.ptw_req_mode);
  log_port(file, top.perf_uopc_hit);
  log_port(file, top.perf_uopc_miss);
  log_port(file, top.perf_icache_miss);
  log_port(file, top.perf_itlb_miss);
  log_port(file, top.perf_mispredict);
  log_port(file, top.perf_override);
  log_port(file, top.perf_early_redirect);
  log_port(file, top.perf_prefetch_hit);
  std::fputc('\n', file);
}

void usage() {
  std::printf(
      "usage: clw_harness --elf FILE --commits FILE [options]\n"
      "  --seed N                 random seed (default 1)\n"
      "  --model-only             run the reference model alone\n"
      "  --name NAME              name on the PASS or FAIL line\n"
      "  --rename-backpressure    random rename ready instead of always ready\n"
      "  --execute-delay MIN:MAX  cycles from rename to resolution or completion (default 1:6)\n"
      "  --retire-random          retire a random 1 to 8 micro-ops a cycle\n"
      "  --wrong-path-resolve     resolve wrong-path control transfers before the real redirect\n"
      "  --double-mispredict      with --wrong-path-resolve, a wrong-path mispredict beside every\n"
      "                           correct-path mispredict that has one behind it\n"
      "  --resolve-at-retire      resolve every control transfer in the cycle it retires\n"
      "  --flush-at-mispredict-retire N\n"
      "                           every Nth mispredict resolves and retires with an interrupt flush\n"
      "  --interrupt-ftq-full     each interrupt waits until the FTQ must be full\n"
      "  --axi-latency MIN:MAX    cycles from AR to the first beat (default 4:4)\n"
      "  --axi-random             random AR ready and gaps between beats\n"
      "  --axi-interleave         interleave beats of different IDs\n"
      "  --rresp-error ADDR[:N]   SLVERR on one beat of the first N demand reads of the line (default 1)\n"
      "  --rresp-error-prefetch ADDR[:N]\n"
      "                           SLVERR on one beat of the first N prefetch reads of the line (default 1)\n"
      "  --tlb-latency MIN:MAX    cycles from L2 TLB request to response (default 5:5)\n"
      "  --tlb-random             random L2 TLB request ready\n"
      "  --tlb-access-fault VA[:N]\n"
      "                           access fault on the first N walks of the page at VA (default 1)\n"
      "  --interrupts N           N interrupt flushes at random instructions\n"
      "  --straddle-interrupts N  N interrupt flushes before a 32-bit instruction in halfword 15 of\n"
      "                           a lower window, at random among those the trace reaches\n"
      "  --reset-at CYCLE|random  reset in mid-traffic, then resume at the next instruction\n"
      "                           (random: soon after a record from 10%% to 60%% of the trace retires)\n"
      "  --ready-after-reset      every ready input high from reset until each port's first transfer\n"
      "  --flush-reads-in-flight  fail unless a fill and a prefetch read each return after two flushes\n"
      "  --fence-i-prefetch-done  fail unless a fence.i finds a modified line complete in a prefetch buffer\n"
      "  --fence-i-prefetch-flight\n"
      "                           fail unless a fence.i finds a modified line whose prefetch read is due\n"
      "  --watchdog N             fail after N cycles without a retirement (default 20000)\n"
      "  --port-log FILE          write every port of the front end, one line a cycle\n"
      "  --max-cycles N           fail after N cycles (default 20000000)\n"
      "  --min-uops-per-cycle X   fail when micro-ops per cycle fall below X\n"
      "  --min-uopc-hit-rate P    fail when the micro-op cache hit rate falls below P percent\n"
      "  --min-uopc-switches N    fail when fewer than N micro-op cache lookups differ in outcome\n"
      "                           from the lookup before them\n"
      "  --check-uopc-redirect    fail when no restart hits in the micro-op cache\n"
      "  --check-restart-held     fail when no restart's first micro-op waits at rename\n"
      "  --min-count EVENT:N      fail when EVENT counted fewer than N times, EVENT one of uopc_hit,\n"
      "                           uopc_miss, uopc_switch, uopc_restart_hit, uopc_miss_bypassed,\n"
      "                           uopc_miss_replaced, uopc_miss_removed, icache_miss, early_redirect,\n"
      "                           override, mispredict, restart_held, decoder_restart_hit (a restart\n"
      "                           through the decoders with an I-cache hit), straddle_mispredict and\n"
      "                           straddle_interrupt (the same by a mispredict or an interrupt, to a\n"
      "                           32-bit instruction in halfword 15 of a lower window),\n"
      "                           restart_beside_fill (a decoder restart with an I-cache hit and\n"
      "                           reads of other lines in flight), and\n"
      "                           access_fault_restart (an access fault from an injected AXI\n"
      "                           read error that the back end retries), restart_checked (a restart\n"
      "                           block whose state was compared with the model), loop_slot_checked\n"
      "                           (an exact loop overlay slot compared after a restart) and ftq_full\n"
      "                           (a cycle with no free FTQ entry)\n"
      "  --no-uopc-redirect-limit do not hold restarts that hit in the micro-op cache to 8 cycles\n"
      "  --useful-reset-period N  fail unless the harness was built for a useful reset every N\n"
      "                           allocations, or when an update waited for a useful reset sweep\n"
      "  --max-mpki-gap P         fail when conditional MPKI exceeds the model's by over P percent\n"
      "  --uopc-window PC:N       fail when a micro-op of the window at PC retires from the decoders\n"
      "                           after the first N passes through the window\n"
      "  --uopc-window-cold PC:N  fail when a pass through the window at PC begins with a micro-op from\n"
      "                           the micro-op cache, or when fewer than N passes were checked\n"
      "  --uopc-fused-entry PC:N  fail when a block at the second instruction of the fused pair at PC\n"
      "                           comes from the micro-op cache without a copy of its own, or when\n"
      "                           fewer than N such blocks follow an entry at PC into the window copy\n"
      "  --early-redirect-once PC fail when the block at PC takes an early redirect after the first\n"
      "                           pass through its window, or never takes one\n"
      "  +uopc_miss_trace         print every micro-op cache miss with its cause, line write and\n"
      "                           block end\n");
}

bool parse_range(const char* text, uint32_t& low, uint32_t& high) {
  char* end = nullptr;
  low = static_cast<uint32_t>(std::strtoul(text, &end, 0));
  high = low;
  if (*end == ':') {
    high = static_cast<uint32_t>(std::strtoul(end + 1, &end, 0));
  }
  return *end == 0 && low <= high && low > 0;
}

bool parse_options(int argc, char** argv, Options& options) {
  for (int index = 1; index < argc; ++index) {
    const std::string option = argv[index];
    const bool has_value = index + 1 < argc;
    const char* value = has_value ? argv[index + 1] : "";
    auto needs_value = [&]() {
      if (!has_value) {
        std::printf("error: %s needs a value\n", option.c_str());
        return false;
      }
      ++index;
      return true;
    };

    if (option == "--elf") {
      if (!needs_value()) return false;
      options.elf = value;
    } else if (option == "--commits") {
      if (!needs_value()) return false;
      options.commits = value;
    } else if (option == "--name") {
      if (!needs_value()) return false;
      options.name = value;
    } else if (option == "--seed") {
      if (!needs_value()) return false;
      options.seed = std::strtoull(value, nullptr, 0);
    } else if (option == "--flush-reads-in-flight") {
      options.flush_reads = true;
    } else if (option == "--fence-i-prefetch-done") {
      options.fence_prefetch_done = true;
    } else if (option == "--fence-i-prefetch-flight") {
      options.fence_prefetch_flight = true;
    } else if (option == "--model-only") {
      options.model_only = true;
    } else if (option == "--rename-backpressure") {
      options.backend.rename_random = true;
    } else if (option == "--execute-delay") {
      if (!needs_value() || !parse_range(value, options.backend.execute_min, options.backend.execute_max)) {
        return false;
      }
    } else if (option == "--wrong-path-resolve") {
      options.backend.wrong_path_resolve = true;
    } else if (option == "--double-mispredict") {
      options.backend.double_mispredict = true;
    } else if (option == "--resolve-at-retire") {
      options.backend.resolve_at_retire = true;
    } else if (option == "--flush-at-mispredict-retire") {
      if (!needs_value()) return false;
      options.backend.flush_at_mispredict_retire = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
      if (options.backend.flush_at_mispredict_retire == 0) return false;
    } else if (option == "--interrupt-ftq-full") {
      options.backend.interrupt_ftq_full = true;
    } else if (option == "--ready-after-reset") {
      options.ready_after_reset = true;
    } else if (option == "--retire-random") {
      options.backend.retire_random = true;
    } else if (option == "--axi-latency") {
      if (!needs_value() || !parse_range(value, options.axi.latency_min, options.axi.latency_max)) return false;
    } else if (option == "--axi-random") {
      options.axi.arready_rate = 0.5;
      options.axi.beat_rate = 0.7;
    } else if (option == "--axi-interleave") {
      options.axi.interleave = true;
    } else if (option == "--rresp-error" || option == "--rresp-error-prefetch") {
      if (!needs_value()) return false;
      char* end = nullptr;
      const uint64_t line = std::strtoull(value, &end, 0);
      const uint32_t count = *end == ':' ? static_cast<uint32_t>(std::strtoul(end + 1, nullptr, 0)) : 1;
      auto& errors = option == "--rresp-error" ? options.rresp_errors : options.prefetch_rresp_errors;
      errors.emplace_back(line, count);
    } else if (option == "--tlb-latency") {
      if (!needs_value() || !parse_range(value, options.tlb.latency_min, options.tlb.latency_max)) return false;
    } else if (option == "--tlb-random") {
      options.tlb.ready_rate = 0.5;
    } else if (option == "--tlb-access-fault") {
      if (!needs_value()) return false;
      char* end = nullptr;
      const uint64_t address = std::strtoull(value, &end, 0);
      const uint32_t count = *end == ':' ? static_cast<uint32_t>(std::strtoul(end + 1, nullptr, 0)) : 1;
      options.tlb_access_faults.emplace_back(address, count);
    } else if (option == "--interrupts") {
      if (!needs_value()) return false;
      options.interrupts = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    } else if (option == "--straddle-interrupts") {
      if (!needs_value()) return false;
      options.straddle_interrupts = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    } else if (option == "--uopc-fused-entry") {
      if (!needs_value()) return false;
      char* end = nullptr;
      const uint64_t head = std::strtoull(value, &end, 0);
      if (*end != ':' || head == 0 || (head & 1) != 0) return false;
      const uint64_t least = std::strtoull(end + 1, &end, 0);
      if (*end != 0 || least == 0) return false;
      options.fused_entries.emplace_back(head, least);
    } else if (option == "--reset-at") {
      if (!needs_value()) return false;
      if (std::strcmp(value, "random") == 0) {
        options.reset_random = true;
      } else {
        options.reset_at = std::strtoull(value, nullptr, 0);
      }
    } else if (option == "--watchdog") {
      if (!needs_value()) return false;
      options.watchdog = std::strtoull(value, nullptr, 0);
    } else if (option == "--max-cycles") {
      if (!needs_value()) return false;
      options.max_cycles = std::strtoull(value, nullptr, 0);
    } else if (option == "--min-uops-per-cycle") {
      if (!needs_value()) return false;
      options.min_uops_per_cycle = std::strtod(value, nullptr);
    } else if (option == "--min-uopc-hit-rate") {
      if (!needs_value()) return false;
      options.min_uopc_hit_rate = std::strtod(value, nullptr);
    } else if (option == "--min-uopc-switches") {
      if (!needs_value()) return false;
      options.min_uopc_switches = std::strtoull(value, nullptr, 0);
    } else if (option == "--check-restart-held") {
      options.check_restart_held = true;
    } else if (option == "--min-count") {
      if (!needs_value()) return false;
      const char* colon = std::strchr(value, ':');
      if (colon == nullptr) return false;
      const std::string event(value, colon - value);
      if (std::find(kCountNames.begin(), kCountNames.end(), event) == kCountNames.end()) {
        std::printf("error: --min-count names no known event %s\n", event.c_str());
        return false;
      }
      char* end = nullptr;
      const uint64_t least = std::strtoull(colon + 1, &end, 0);
      if (*end != 0 || least == 0) return false;
      options.min_counts.emplace_back(event, least);
    } else if (option == "--check-uopc-redirect") {
      options.backend.check_uopc_redirect = true;
    } else if (option == "--no-uopc-redirect-limit") {
      options.backend.uopc_redirect_limit = false;
    } else if (option == "--useful-reset-period") {
      if (!needs_value()) return false;
      options.useful_reset_period = static_cast<int>(std::strtol(value, nullptr, 0));
      if (options.useful_reset_period != kUsefulResetPeriod) {
        std::printf("error: --useful-reset-period %s needs a harness built with that period, this one has %d\n",
                    value, kUsefulResetPeriod);
        return false;
      }
    } else if (option == "--uopc-window") {
      if (!needs_value()) return false;
      char* end = nullptr;
      const uint64_t window = std::strtoull(value, &end, 0);
      if (*end != ':' || window == 0 || (window & 31) != 0) return false;
      options.backend.uopc_window = window;
      options.backend.uopc_window_warmup = std::strtoull(end + 1, nullptr, 0);
    } else if (option == "--uopc-window-cold") {
      if (!needs_value()) return false;
      char* end = nullptr;
      const uint64_t window = std::strtoull(value, &end, 0);
      if (*end != ':' || window == 0 || (window & 31) != 0) return false;
      options.backend.cold_window = window;
      options.cold_window_least = std::strtoull(end + 1, &end, 0);
      if (*end != 0 || options.cold_window_least == 0) return false;
    } else if (option == "--early-redirect-once") {
      if (!needs_value()) return false;
      options.early_redirect_block = std::strtoull(value, nullptr, 0);
      if (options.early_redirect_block == 0) return false;
      options.backend.pass_window = options.early_redirect_block & ~uint64_t{31};
    } else if (option == "--port-log") {
      if (!needs_value()) return false;
      options.port_log = value;
    } else if (option == "--max-mpki-gap") {
      if (!needs_value()) return false;
      options.max_mpki_gap = std::strtod(value, nullptr);
    } else if (option == "--help" || option == "-h") {
      usage();
      std::exit(0);
    } else if (option.rfind("+verilator", 0) == 0) {
      continue;
    } else if (option.rfind("+", 0) == 0) {
      // Plusargs are read by the simulation itself
    } else {
      std::printf("error: unknown option %s\n", option.c_str());
      return false;
    }
  }
  if (options.backend.double_mispredict && !options.backend.wrong_path_resolve) {
    std::printf("error: --double-mispredict needs --wrong-path-resolve\n");
    return false;
  }
  if (options.elf.empty() || options.commits.empty()) {
    std::printf("error: --elf and --commits are required\n");
    return false;
  }
  if (options.name.empty()) {
    std::string base = options.elf.substr(options.elf.find_last_of('/') + 1);
    base = base.substr(0, base.find('.'));
    options.name = (options.model_only ? "model_" : "top_") + base + "_" + std::to_string(options.seed);
  }
  return true;
}

// RESTART REPORTS FROM THE STATE CHECKER
struct RestartReport {
  uint64_t start_pc = 0;
  std::array<uint64_t, 10> ghist{};
  uint16_t path = 0;
};

std::vector<RestartReport> restart_reports;
bool loop_reported = false;
std::array<BackendModel::OverlaySlot, 4> loop_overlay{};

// PREFETCH BUFFERS AT FENCE.I FROM THE OBSERVER
struct FencePrefetchReport {
  uint32_t id = 0;
  bool done = false;
  bool taken = false;
  uint64_t line = 0;
};

std::vector<FencePrefetchReport> fence_prefetch_reports;

// USEFUL RESET SWEEPS AND PREFETCH BUFFER WAITS FROM THE OBSERVERS
struct UsefulResetFigures {
  uint64_t sweeps = 0;
  uint64_t sweep_cycles = 0;
  uint64_t held_cycles = 0;  // an update waited for a sweep
};

UsefulResetFigures useful_resets;
uint64_t prefetch_waits = 0;
uint64_t prefetch_wait_cycles = 0;
uint64_t prefetch_held_cycles = 0;  // waits while a completed line is held for its block
uint64_t ftq_full_cycles = 0;

// FTQ COMMITS FROM THE OBSERVER
uint64_t ftq_commit_blocks = 0;
uint64_t ftq_commit_pairs = 0;  // cycles with two commits

// MICRO-OP CACHE MISSES BY CAUSE FROM THE OBSERVER
// Names in the order of the observer's cause numbers
constexpr std::array<const char*, 9> kUopcMissCauses = {
    "cold",     "no copy for this end", "not filled",         "set full and bypassed", "replaced",
    "removed by eviction or flush",     "forced after an early redirect", "waiting on predecode", "other"};
std::array<uint64_t, kUopcMissCauses.size()> uopc_miss_causes{};

// EARLY REDIRECTS FROM THE OBSERVER
struct EarlyRedirectReport {
  uint64_t start_pc = 0;
  bool empty = false;
};

std::vector<EarlyRedirectReport> early_redirect_reports;

bool ras_reported = false;
uint8_t ras_tos = 0;
std::array<uint64_t, 32> ras_entries{};

// UOP LANES
constexpr int kUopBits = kClwUopBits;

ClwUop lane_uop(const Vclw_tb_top& top, int lane) {
  uint32_t words[kClwUopWords] = {};
  for (int word = 0; word < kClwUopWords; ++word) {
    const int width = std::min(32, kUopBits - word * 32);
    words[word] = static_cast<uint32_t>(get_field(top.rename_uop, lane * kUopBits + word * 32, width));
  }
  return clw_uop_unpack(words);
}

void print_model_figures(const ClwStats& stats) {
  std::printf("model instructions          %" PRIu64 "\n", stats.instructions);
  std::printf("model micro-ops             %" PRIu64 " (%.3f per instruction)\n", stats.uops,
              stats.uops_per_inst());
  std::printf("model blocks                %" PRIu64 "\n", stats.blocks);
  std::printf("model conditional branches  %" PRIu64 "\n", stats.cond_branches);
  std::printf("model conditional MPKI      %.3f (%" PRIu64 " mispredicted)\n", stats.cond_mpki(),
              stats.cond_mispredicts);
  std::printf("model mispredicts           %" PRIu64 " of %" PRIu64 " control transfers\n", stats.mispredicts,
              stats.ctis);
  std::printf("model false slots           %" PRIu64 "\n", stats.false_slots);
  std::printf("model wrong directions      %" PRIu64 " from TAGE, %" PRIu64 " after the corrector\n",
              stats.tage_wrong, stats.corrector_wrong);
  std::printf("model direction changes     %" PRIu64 " by the corrector, %" PRIu64 " by loop entries\n",
              stats.corrector_reversals, stats.loop_overrides);
  std::printf("model indirect targets      %" PRIu64 " from the indirect tables\n", stats.indirect_provided);
  std::printf("model threshold corners     %" PRIu64 " updates at the threshold with the counter wrapping\n",
              stats.threshold_corners);
  std::printf("model fused pairs           %" PRIu64 ", cracked AMOs %" PRIu64 "\n", stats.fused_pairs,
              stats.cracked);
}

ClwStats run_model(const TraceData& trace) {
  ClwModel model;
  model.set_useful_period(kUsefulResetPeriod);
  model.reset();
  for (const ClwCommit& record : trace.records) {
    model.retire(record);
  }
  return model.stats();
}

// MICRO-OP CACHE FIGURES
// Lookups pulse in FTQ order, so a lookup whose outcome differs from the one
// before it is a switch between cache and decode mode. Lookups of killed
// blocks can only add switches, never hide one.
struct UopcSwitches {
  uint64_t count = 0;
  int last = -1;
  void lookup(bool hit, bool miss) {
    if (hit == miss) {
      return;
    }
    count += last >= 0 && last != static_cast<int>(hit);
    last = hit;
  }
};

// A figure that was asked for and cannot be measured fails the run. The
// figure of record counts retired micro-ops by source. The rate per lookup
// and the share at rename, wrong path included, are printed beside it.
void report_uopc(const Options& options, const BackendFigures& figures, uint64_t records, uint64_t hits,
                 uint64_t misses, uint64_t conflicts, uint64_t switches, uint64_t cycle, Failures& failures) {
  const bool events = hits + misses != 0 && conflicts == 0;
  const uint64_t counted = figures.insts_retired_uopc + figures.insts_retired_decoded;
  const bool retired = figures.uops_retired != 0;
  const double rate = retired ? 100.0 * figures.uops_retired_uopc / figures.uops_retired : 0.0;
  if (conflicts != 0) {
    std::printf("micro-op cache events       hit and miss pulsed together in %" PRIu64 " cycles, so not driven\n",
                conflicts);
  }
  if (counted != records) {
    failures.report(cycle, "micro-ops counted by source complete %" PRIu64 " instructions, the trace has %" PRIu64,
                    counted, records);
  }
  if (!retired) {
    std::printf("micro-op cache hit rate     not measured: no micro-op retired\n");
  } else {
    std::printf("micro-op cache hit rate     %.2f%% of retired micro-ops (%" PRIu64 " of %" PRIu64
                " from the cache, completing %" PRIu64 " of %" PRIu64 " instructions)\n",
                rate, figures.uops_retired_uopc, figures.uops_retired, figures.insts_retired_uopc, counted);
  }
  if (figures.delivered != 0) {
    std::printf("micro-op cache at rename    %.2f%% of %" PRIu64 " micro-ops taken, wrong path included\n",
                100.0 * figures.delivered_uopc / figures.delivered, figures.delivered);
  }
  if (!events) {
    std::printf("redirect latency, uop cache not measured: the micro-op cache is not built yet\n");
    std::printf("micro-op cache per lookup   not measured: the micro-op cache is not built yet\n");
  } else {
    std::printf("redirect latency, uop cache worst %" PRIu64 ", mean %.2f over %" PRIu64 " restarts that hit\n",
                figures.uopc.worst, figures.uopc.mean(), figures.uopc.count);
    std::printf("micro-op cache per lookup   %.2f%% (%" PRIu64 " hits, %" PRIu64 " misses)\n",
                100.0 * hits / (hits + misses), hits, misses);
    std::printf("micro-op cache mode switches %" PRIu64 "\n", switches);
    std::printf("micro-op cache miss causes ");
    for (size_t cause = 0; cause < kUopcMissCauses.size(); ++cause) {
      std::printf("%s %s %" PRIu64, cause == 0 ? "" : ",", kUopcMissCauses[cause], uopc_miss_causes[cause]);
    }
    std::printf("\n");
  }
  if (options.backend.uopc_window != 0) {
    std::printf("micro-op cache window 0x%" PRIx64 " %" PRIu64 " passes, %" PRIu64 " micro-ops retired after %" PRIu64
                " warm-up passes, %" PRIu64 " of them from the decoders\n",
                options.backend.uopc_window, figures.uopc_window.passes, figures.uopc_window_uops,
                options.backend.uopc_window_warmup, figures.uopc_window_decoded);
    if (figures.uopc_window_uops == 0) {
      failures.report(cycle, "no micro-op of the window at 0x%" PRIx64 " retired after its warm-up",
                      options.backend.uopc_window);
    }
  }

  if (options.min_uopc_hit_rate > 0.0) {
    if (!retired) {
      failures.report(cycle, "no micro-op cache hit rate to hold to %.1f%%", options.min_uopc_hit_rate);
    } else if (rate < options.min_uopc_hit_rate) {
      failures.report(cycle, "micro-op cache hit rate %.2f%% of retired micro-ops, below the target of %.1f%%",
                      rate, options.min_uopc_hit_rate);
    }
  }
  if (options.min_uopc_switches != 0 && (!events || switches < options.min_uopc_switches)) {
    failures.report(cycle, "%" PRIu64 " switches between cache and decode mode, below the %" PRIu64 " the program makes",
                    events ? switches : 0, options.min_uopc_switches);
  }
  if (options.backend.check_uopc_redirect && (!events || figures.uopc.count == 0)) {
    failures.report(cycle, "no restart hit in the micro-op cache, so its redirect latency was not checked");
  }
}

int finish(const Options& options, const Failures& failures) {
  if (failures.count() == 0) {
    std::printf("PASS %s\n", options.name.c_str());
    return 0;
  }
  std::printf("%" PRIu64 " errors, first: %s\n", failures.count(), failures.first().c_str());
  std::printf("FAIL %s\n", options.name.c_str());
  return 1;
}

}  // namespace

// DPI FUNCTIONS OF CLW_STATE_CHECKER
void clw_state_restart(unsigned long long start_pc, const svBitVecVal* ghist, unsigned short path) {
  RestartReport report;
  report.start_pc = start_pc;
  for (int word = 0; word < 10; ++word) {
    report.ghist[word] = static_cast<uint64_t>(ghist[2 * word]) | static_cast<uint64_t>(ghist[2 * word + 1]) << 32;
  }
  report.path = path;
  restart_reports.push_back(report);
}

void clw_state_ras(unsigned char tos, const svBitVecVal* entries) {
  ras_reported = true;
  ras_tos = tos;
  for (int entry = 0; entry < 32; ++entry) {
    ras_entries[entry] =
        static_cast<uint64_t>(entries[2 * entry]) | static_cast<uint64_t>(entries[2 * entry + 1]) << 32;
  }
}

// Slot k holds {valid, exact, entry[5:0], tag[16:0], iteration[9:0]} from bit 35k
void clw_state_loop(const svBitVecVal* overlay) {
  constexpr int kSlotBits = 35;
  auto bits = [&](int lsb, int width) {
    uint32_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      value |= ((overlay[(lsb + bit) / 32] >> ((lsb + bit) % 32)) & 1u) << bit;
    }
    return value;
  };
  loop_reported = true;
  for (int slot = 0; slot < 4; ++slot) {
    const int base = slot * kSlotBits;
    loop_overlay[slot].iteration = static_cast<uint16_t>(bits(base, 10));
    loop_overlay[slot].tag = bits(base + 10, 17);
    loop_overlay[slot].entry = static_cast<int>(bits(base + 27, 6));
    loop_overlay[slot].exact = bits(base + 33, 1);
    loop_overlay[slot].valid = bits(base + 34, 1);
  }
}

void clw_fence_prefetch(unsigned int id, unsigned char done, unsigned char taken, unsigned long long line) {
  fence_prefetch_reports.push_back(FencePrefetchReport{id, done != 0, taken != 0, line});
}

void clw_useful_reset_cycle(unsigned char start, unsigned char active, unsigned char held) {
  useful_resets.sweeps += start != 0;
  useful_resets.sweep_cycles += active != 0;
  useful_resets.held_cycles += held != 0;
}

void clw_ftq_commit(unsigned int count) {
  ftq_commit_blocks += count;
  ftq_commit_pairs += count == 2;
}

void clw_prefetch_buffer_wait(unsigned char first, unsigned char held) {
  prefetch_waits += first != 0;
  ++prefetch_wait_cycles;
  prefetch_held_cycles += held != 0;
}

void clw_ftq_full_cycle() { ++ftq_full_cycles; }

void clw_early_redirect(unsigned long long start_pc, unsigned char empty) {
  early_redirect_reports.push_back(EarlyRedirectReport{start_pc, empty != 0});
}

// Causes past the known names count as other
void clw_uopc_miss(unsigned int cause) {
  ++uopc_miss_causes[std::min<size_t>(cause, kUopcMissCauses.size() - 1)];
}

int main(int argc, char** argv) {
  Options options;
  if (!parse_options(argc, argv, options)) {
    usage();
    std::printf("FAIL harness_options\n");
    return 2;
  }
  Failures failures;
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  // PROGRAM AND TRACE
  MemoryModel memory(options.ram_base, options.ram_size);
  uint64_t entry = 0;
  std::string error;
  TraceData trace;
  if (!memory.load_elf(options.elf, entry, error) || !trace.load(options.commits, error)) {
    std::printf("error: %s\n", error.c_str());
    failures.report(0, "%s", error.c_str());
    return finish(options, failures);
  }
  if (trace.records.front().pc != entry) {
    failures.report(0, "trace starts at 0x%" PRIx64 ", the ELF entry is 0x%" PRIx64, trace.records.front().pc, entry);
    return finish(options, failures);
  }

  Random random(options.seed);
  for (uint32_t count = 0, tries = 0; count < options.interrupts && tries < 100 * options.interrupts; ++tries) {
    const uint32_t commit = static_cast<uint32_t>(random.below(trace.records.size()));
    if (trace.can_interrupt(commit) && !trace.interrupt_after(commit)) {
      trace.mark_interrupt(commit);
      ++count;
    }
  }
  // Each directed interrupt restarts at a straddling instruction of a lower window
  std::vector<uint32_t> straddle_sites;
  for (uint32_t commit = 0; commit + 1 < trace.records.size(); ++commit) {
    const ClwCommit& next = trace.records[commit + 1];
    if ((next.pc & 63) == 30 && (next.inst & 3) == 3 && trace.records[commit].next_pc == next.pc &&
        trace.can_interrupt(commit) && !trace.interrupt_after(commit)) {
      straddle_sites.push_back(commit);
    }
  }
  for (uint32_t count = 0; count < options.straddle_interrupts && !straddle_sites.empty(); ++count) {
    const size_t pick = random.below(straddle_sites.size());
    trace.mark_interrupt(straddle_sites[pick]);
    straddle_sites[pick] = straddle_sites.back();
    straddle_sites.pop_back();
  }
  trace.build_stream();

  for (const auto& [head, least] : options.fused_entries) {
    if (!memory.in_ram(head, 2)) {
      failures.report(0, "--uopc-fused-entry 0x%" PRIx64 " is outside the program", head);
      return finish(options, failures);
    }
    options.backend.fused_pairs.emplace_back(head, head + ((memory.read16(head) & 3) == 3 ? 4 : 2));
  }

  std::printf("program %s, %zu instructions, seed %" PRIu64 "\n", options.elf.c_str(), trace.records.size(),
              options.seed);
  if (kUsefulResetPeriod != ClwTage::kUsefulPeriod) {
    std::printf("useful reset period         %d allocations in the design and the model\n", kUsefulResetPeriod);
  }
  const ClwStats model_stats = run_model(trace);
  if (options.model_only) {
    print_model_figures(model_stats);
    return finish(options, failures);
  }

  // DESIGN
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  context->randSeed(static_cast<int>(options.seed & 0x7fffffff));
  context->fatalOnError(false);
  context->errorLimit(1 << 30);
  auto top = std::make_unique<Vclw_tb_top>(context.get(), "top");

  AxiModel axi(memory, random, failures, options.axi);
  for (const auto& [line, count] : options.rresp_errors) {
    axi.inject_error(line, count);
  }
  for (const auto& [line, count] : options.prefetch_rresp_errors) {
    axi.inject_prefetch_error(line, count);
  }
  TlbModel tlb(memory, random, failures, options.tlb);
  for (const auto& [address, count] : options.tlb_access_faults) {
    tlb.inject_access_fault(address, count);
  }
  BackendModel backend(trace, memory, axi, tlb, random, failures, options.backend);

  // A random reset comes a few cycles after a record between 10% and 60% of
  // the trace retires, so that traffic is in flight whatever the run length
  uint64_t reset_at = options.reset_at;
  uint64_t reset_after_insts = 0;
  if (options.reset_random) {
    reset_after_insts = random.range(trace.records.size() / 10 + 1, trace.records.size() * 6 / 10 + 1);
  }

  uint64_t cycle = 0;
  uint64_t last_progress = 0;
  uint64_t reset_cycles = 6;  // rst_n low at the start
  bool release_cycle = false;
  uint64_t retired_before = 0;
  int assertion_errors = 0;
  uint64_t overrides = 0;
  uint64_t mispredict_pulses = 0;
  uint64_t early_redirects = 0;
  uint64_t early_redirects_raised = 0;
  std::map<uint64_t, uint64_t> block_redirects;  // by pass, from 0
  uint64_t block_empty_redirects = 0;
  uint64_t icache_misses = 0;
  uint64_t prefetch_hits = 0;
  uint64_t itlb_misses = 0;
  uint64_t uopc_hits = 0;
  uint64_t uopc_misses = 0;
  uint64_t uopc_conflicts = 0;
  UopcSwitches uopc_switches;
  uint64_t resets = 0;
  BackendDrive drive;
  std::array<uint64_t, kRenameLanes> lane_shown{};  // first cycle each lane held its micro-op
  int lanes_held = 0;                                // lanes valid and not taken in the last cycle

  // First transfer of each port after the latest reset, for --ready-after-reset
  enum Port { kRename, kAddress, kWalk, kPorts };
  const char* port_names[kPorts] = {"rename", "AR", "L2 TLB"};
  std::array<bool, kPorts> ready_window{};
  std::array<uint64_t, kPorts> first_offer{};
  uint64_t release_at = 0;
  ready_window.fill(options.ready_after_reset);

  std::unique_ptr<FILE, int (*)(FILE*)> port_log(nullptr, std::fclose);
  if (!options.port_log.empty()) {
    port_log.reset(std::fopen(options.port_log.c_str(), "w"));
    if (!port_log) {
      std::printf("error: cannot write %s\n", options.port_log.c_str());
      return 1;
    }
  }

  // Reset is released once first, so that asserting it is an edge the
  // asynchronous reset of every flop sees
  top->rst_n = 1;
  top->clk = 0;
  top->eval();
  context->timeInc(1);

  while (true) {
    ++cycle;
    if (reset_at != 0 && cycle == reset_at) {
      reset_cycles = 4;
      ++resets;
      ready_window.fill(options.ready_after_reset);
      first_offer.fill(0);
      std::printf("reset asserted in cycle %" PRIu64 " at %s\n", cycle, backend.position().c_str());
    }
    const bool in_reset = reset_cycles > 0;

    // INPUTS
    // In reset and in the first cycle after it, every ready is high, so a
    // transfer the front end offered there would be taken.
    if (in_reset) {
      drive = BackendDrive{};
      axi.reset();
      tlb.reset();
    } else {
      backend.plan(cycle, drive);
    }
    const bool ready_all = in_reset || release_cycle;
    top->rst_n = in_reset ? 0 : 1;
    top->boot_pc = backend.boot_pc();
    top->csr_priv = backend.priv();
    top->csr_satp_mode = static_cast<uint8_t>(backend.satp() >> 60);
    top->csr_satp_asid = static_cast<uint16_t>(backend.satp() >> 44);
    top->csr_satp_ppn = backend.satp() & ((uint64_t{1} << 44) - 1);
    top->rename_ready = ready_all || ready_window[kRename] || drive.rename_ready;
    for (int port = 0; port < kResolvePorts; ++port) {
      const BackendDrive::Resolve& resolve = drive.resolve[port];
      set_field(top->resolve_valid, port, 1, resolve.valid);
      set_field(top->resolve_ftq_idx, port * 6, 6, resolve.ftq_idx);
      set_field(top->resolve_offset, port * 5, 5, resolve.offset);
      set_field(top->resolve_kind, port * 3, 3, resolve.kind);
      set_field(top->resolve_taken, port, 1, resolve.taken);
      set_field(top->resolve_target, port * 64, 64, resolve.target);
      set_field(top->resolve_mispredict, port, 1, resolve.mispredict);
    }
    for (int lane = 0; lane < kRetireLanes; ++lane) {
      const BackendDrive::Retire& retire = drive.retire[lane];
      set_field(top->retire_valid, lane, 1, retire.valid);
      set_field(top->retire_ftq_idx, lane * 6, 6, retire.ftq_idx);
      set_field(top->retire_offset, lane * 5, 5, retire.offset);
      set_field(top->retire_eob, lane, 1, retire.eob);
    }
    top->flush_valid = drive.flush.valid;
    top->flush_kind = drive.flush.kind;
    top->flush_pc = drive.flush.pc;
    top->flush_vaddr_valid = drive.flush.vaddr_valid;
    top->flush_vaddr = drive.flush.vaddr;
    top->flush_asid_valid = drive.flush.asid_valid;
    top->flush_asid = drive.flush.asid;

    const bool arready = ready_all || ready_window[kAddress] || axi.arready();
    top->axi_arready = arready;
    const AxiBeat beat = in_reset ? AxiBeat{} : axi.beat(cycle);
    top->axi_rvalid = beat.valid;
    top->axi_rid = beat.id;
    for (int word = 0; word < 4; ++word) {
      top->axi_rdata[word] = beat.data[word];
    }
    top->axi_rresp = beat.resp;
    top->axi_rlast = beat.last;

    const bool ptw_ready = ready_all || ready_window[kWalk] || tlb.ready();
    top->ptw_req_ready = ptw_ready;
    WalkResult walk;
    const bool ptw_response = !in_reset && tlb.response(cycle, walk);
    top->ptw_resp_valid = ptw_response;
    top->ptw_resp_ppn = walk.ppn;
    top->ptw_resp_level = walk.level;
    top->ptw_resp_perm = walk.permissions;
    top->ptw_resp_page_fault = walk.page_fault;
    top->ptw_resp_access_fault = walk.access_fault;

    top->clk = 0;
    top->eval();
    context->timeInc(1);
    if (port_log) log_ports(port_log.get(), *top);

    // OUTPUTS AND TRANSFERS AT THE EDGE
    const uint32_t rename_valid = top->rename_valid;
    int valid_lanes = 0;
    while (valid_lanes < kRenameLanes && ((rename_valid >> valid_lanes) & 1)) {
      ++valid_lanes;
    }
    if (in_reset && (rename_valid || top->axi_arvalid || top->ptw_req_valid)) {
      failures.report(cycle, "rename valid, ARVALID or L2 TLB request while rst_n is low");
    }
    const bool ar_fire = top->axi_arvalid && arready;
    if (!in_reset) {
      const std::array<bool, kPorts> offered = {valid_lanes > 0, static_cast<bool>(top->axi_arvalid),
                                                static_cast<bool>(top->ptw_req_valid)};
      for (int port = 0; port < kPorts; ++port) {
        if (offered[port] && ready_window[port]) {
          ready_window[port] = false;
          first_offer[port] = cycle;
        }
      }
      if (ar_fire) {
        axi.accept_ar(cycle, top->axi_arid, top->axi_araddr, top->axi_arlen, top->axi_arsize, top->axi_arburst);
      }
      if (beat.valid && top->axi_rready) {
        axi.beat_taken();
      }
      if (top->ptw_req_valid) {
        tlb.offered(cycle);
      }
      if (top->ptw_req_valid && ptw_ready) {
        tlb.accept(cycle, top->ptw_req_vpn, top->ptw_req_asid, top->ptw_req_mode,
                   backend.satp() & ((uint64_t{1} << 44) - 1));
      }
      if (ptw_response) {
        tlb.response_sent(cycle);
      }
      mispredict_pulses += top->perf_mispredict;
      overrides += top->perf_override;
      early_redirects += top->perf_early_redirect;
      icache_misses += top->perf_icache_miss;
      prefetch_hits += top->perf_prefetch_hit;
      if (top->flush_valid) {
        axi.flush_seen();
        if (drive.flush.kind == kFlushFenceI) {
          axi.fence_i();
        } else if (drive.flush.kind == kFlushSfenceVma) {
          tlb.sfence_vma(cycle, drive.flush.vaddr_valid, drive.flush.vaddr, drive.flush.asid_valid, drive.flush.asid);
        } else if (drive.flush.kind == kFlushSatp) {
          tlb.satp_write(cycle);
        }
      }
      itlb_misses += top->perf_itlb_miss;
      // Both pulses in one cycle means the outputs are not driven
      const bool uopc_hit = top->perf_uopc_hit && !top->perf_uopc_miss;
      const bool uopc_miss = top->perf_uopc_miss && !top->perf_uopc_hit;
      uopc_hits += uopc_hit;
      uopc_misses += uopc_miss;
      uopc_conflicts += top->perf_uopc_hit && top->perf_uopc_miss;
      uopc_switches.lookup(uopc_hit, uopc_miss);
      backend.observe_events(cycle, top->axi_arvalid, top->axi_araddr, top->ptw_req_valid, top->ptw_req_vpn,
                             ar_fire || axi.busy(), uopc_hit || uopc_miss, uopc_hit);

      // A lane left untaken holds its micro-op until taken or killed, so it
      // reached rename in the first cycle it was valid
      bool kill = drive.flush.valid;
      for (const BackendDrive::Resolve& resolve : drive.resolve) {
        kill |= resolve.valid && resolve.mispredict;
      }
      for (int lane = std::min(lanes_held, valid_lanes); lane < valid_lanes; ++lane) {
        lane_shown[lane] = cycle;
      }
      std::array<ClwUop, kRenameLanes> lanes;
      for (int lane = 0; lane < valid_lanes; ++lane) {
        lanes[lane] = lane_uop(*top, lane);
      }
      backend.rename_seen(cycle, valid_lanes, valid_lanes > 0 ? lanes[0].pc : 0, lane_shown[0]);
      if (top->rename_ready && valid_lanes > 0) {
        backend.accept(cycle, lanes, valid_lanes, lane_shown);
      }
      lanes_held = top->rename_ready || kill ? 0 : valid_lanes;
    } else {
      lanes_held = 0;
    }

    restart_reports.clear();
    fence_prefetch_reports.clear();
    early_redirect_reports.clear();
    ras_reported = false;
    loop_reported = false;
    top->clk = 1;
    top->eval();
    context->timeInc(1);

    // CHECKS OF THE EDGE
    for (const RestartReport& report : restart_reports) {
      backend.restart_seen(cycle, report.start_pc, report.ghist, report.path, ras_reported, ras_tos, ras_entries);
    }
    // The front end reports nothing while it is held in reset
    if (!in_reset) {
      backend.loop_overlay_seen(cycle, loop_reported, loop_overlay);
    }
    for (const FencePrefetchReport& report : fence_prefetch_reports) {
      axi.fence_prefetch_seen(cycle, report.id, report.done, report.taken, report.line);
    }

    // A block moved 2 bytes in after a straddle keeps its BTB entry
    for (const EarlyRedirectReport& report : early_redirect_reports) {
      ++early_redirects_raised;
      const uint64_t block = options.early_redirect_block;
      if (block == 0 || (report.start_pc != block && report.start_pc != block + 2)) {
        continue;
      }
      const uint64_t pass = backend.figures().redirect_window.passes;
      ++block_redirects[pass];
      block_empty_redirects += report.empty;
      if (pass != 0) {
        failures.report(cycle, "early redirect of the block at 0x%" PRIx64 " in pass %" PRIu64
                               " through its window, after the first",
                        report.start_pc, pass + 1);
      }
    }
    backend.check_pending(cycle);
    if (context->errorCount() != assertion_errors) {
      failures.report(cycle, "%d assertion failures in the design or its checkers (printed above)",
                      context->errorCount() - assertion_errors);
      assertion_errors = context->errorCount();
    }

    if (in_reset) {
      --reset_cycles;
      if (reset_cycles == 0) {
        release_cycle = true;
        release_at = cycle;
        last_progress = cycle;
        if (cycle > 10) {
          backend.reset_mid_run();
        }
      }
      continue;
    }
    release_cycle = false;

    if (reset_after_insts != 0 && backend.figures().insts_retired >= reset_after_insts) {
      reset_at = cycle + random.range(1, 20);
      reset_after_insts = 0;
    }
    if (backend.figures().uops_retired != retired_before) {
      retired_before = backend.figures().uops_retired;
      last_progress = cycle;
    }
    if (backend.done() || backend.diverged()) {
      break;
    }
    if (cycle - last_progress > options.watchdog) {
      failures.report(cycle, "watchdog: no retirement for %" PRIu64 " cycles, %s", options.watchdog,
                      backend.position().c_str());
      break;
    }
    if (cycle >= options.max_cycles) {
      failures.report(cycle, "no end after %" PRIu64 " cycles, %s", cycle, backend.position().c_str());
      break;
    }
  }
  top->final();

  // FIGURES
  const BackendFigures& figures = backend.figures();
  const uint64_t active = figures.accepted_any && figures.last_retire_cycle >= figures.first_accept_cycle
                              ? figures.last_retire_cycle - figures.first_accept_cycle + 1
                              : 0;
  auto per_cycle = [&](uint64_t count) { return active ? static_cast<double>(count) / active : 0.0; };
  auto per_kilo = [&](uint64_t count) {
    return figures.insts_retired ? 1000.0 * static_cast<double>(count) / figures.insts_retired : 0.0;
  };
  std::printf("cycles                      %" PRIu64 " (%" PRIu64 " from first rename to last retirement)\n", cycle,
              active);
  std::printf("instructions retired        %" PRIu64 " of %zu\n", figures.insts_retired, trace.records.size());
  std::printf("micro-ops retired           %" PRIu64 ", delivered %" PRIu64 ", discarded %" PRIu64 "\n",
              figures.uops_retired, figures.delivered, figures.discarded);
  std::printf("micro-ops per cycle         %.3f\n", per_cycle(figures.uops_retired));
  std::printf("blocks per cycle            %.3f (%" PRIu64 " blocks retired, %.2f micro-ops a block)\n",
              per_cycle(figures.blocks_retired), figures.blocks_retired,
              figures.blocks_retired ? static_cast<double>(figures.uops_retired) / figures.blocks_retired : 0.0);
  std::printf("conditional MPKI            %.3f (%" PRIu64 " of %" PRIu64 " mispredicted), model %.3f\n",
              per_kilo(figures.cond_mispredicted), figures.cond_mispredicted, figures.cond_retired,
              model_stats.cond_mpki());
  std::printf("conditional counts          rtl %" PRIu64 " model %" PRIu64 " instructions %" PRIu64 "\n",
              figures.cond_mispredicted, model_stats.cond_mispredicts, model_stats.instructions);
  std::printf("mispredicts sent            %" PRIu64 ", and %" PRIu64 " of %" PRIu64 " wrong-path resolutions\n",
              figures.mispredicts_sent, figures.wrong_path_mispredicts, figures.wrong_path_resolutions);
  std::printf("flushes                     exception %" PRIu64 ", interrupt %" PRIu64 ", privilege %" PRIu64
              ", fence.i %" PRIu64 ", sfence.vma %" PRIu64 ", satp %" PRIu64 "\n",
              figures.flushes[0], figures.flushes[1], figures.flushes[2], figures.flushes[3], figures.flushes[4],
              figures.flushes[5]);
  std::printf("redirect latency, decoders  worst %" PRIu64 ", mean %.2f over %" PRIu64
              " with an I-cache hit; worst %" PRIu64 ", mean %.2f over %" PRIu64 " with a miss\n",
              figures.decoder_hit.worst, figures.decoder_hit.mean(), figures.decoder_hit.count,
              figures.decoder_miss.worst, figures.decoder_miss.mean(), figures.decoder_miss.count);
  std::printf("restarts at straddles       %" PRIu64 " by mispredict, %" PRIu64
              " by interrupt, through the decoders with an I-cache hit\n",
              figures.straddle_mispredicts, figures.straddle_interrupts);
  std::printf("restarts beside fills       %" PRIu64 " through the decoders with an I-cache hit and reads of other"
              " lines in flight\n",
              figures.restarts_beside_fills);
  std::printf("restarts the back end delayed %" PRIu64 " held at rename, %" PRIu64 " dropped at rename for a newer"
              " redirect, %" PRIu64 " overtaken before rename\n",
              figures.restarts_held, figures.restarts_dropped, figures.restarts_overtaken);
  report_uopc(options, figures, trace.records.size(), uopc_hits, uopc_misses, uopc_conflicts, uopc_switches.count,
              cycle, failures);
  std::printf("mispredict events            %" PRIu64 " pulses for %" PRIu64 " mispredicts applied\n",
              mispredict_pulses, figures.mispredicts_applied);
  std::printf("override bubbles            %" PRIu64 " (%" PRIu64 " overrides)\n", 2 * overrides, overrides);
  std::printf("FTQ commits per cycle       %.3f (%" PRIu64 " blocks, %" PRIu64 " cycles with two)\n",
              per_cycle(ftq_commit_blocks), ftq_commit_blocks, ftq_commit_pairs);
  std::printf("micro-BTB hit rate          not observable at the ports\n");
  std::printf("early redirects             %" PRIu64 " applied, %" PRIu64 " raised by predecode\n", early_redirects,
              early_redirects_raised);
  if (options.early_redirect_block != 0) {
    uint64_t total = 0;
    std::string passes;
    for (const auto& [pass, count] : block_redirects) {
      total += count;
      passes += (passes.empty() ? "" : ", ") + std::string("pass ") + std::to_string(pass + 1) + ": " +
                std::to_string(count);
    }
    std::printf("early redirects of 0x%" PRIx64 " %" PRIu64 " over %" PRIu64 " passes, %" PRIu64
                " dropping the block (%s)\n",
                options.early_redirect_block, total, figures.redirect_window.passes, block_empty_redirects,
                passes.empty() ? "none" : passes.c_str());
    if (total == 0) {
      failures.report(cycle, "the block at 0x%" PRIx64 " took no early redirect, so the case did not occur",
                      options.early_redirect_block);
    }
  }
  std::printf("I-cache misses              %" PRIu64 ", prefetch hits %" PRIu64 ", AXI reads %" PRIu64
              " (%" PRIu64 " with an error), prefetch reads %" PRIu64 " (%" PRIu64 " with an error)\n",
              icache_misses, prefetch_hits, axi.reads(), axi.error_reads(), axi.prefetch_reads(),
              axi.prefetch_error_reads());
  std::printf("reads returning after flush fill %" PRIu64 " (%" PRIu64 " after two), prefetch %" PRIu64 " (%" PRIu64
              " after two)\n",
              axi.returned_after_flush(false, 1), axi.returned_after_flush(false, 2), axi.returned_after_flush(true, 1),
              axi.returned_after_flush(true, 2));
  if (axi.fence_prefetch_done() + axi.fence_prefetch_flight() + axi.fence_prefetch_taken() != 0) {
    std::printf("fence.i over prefetched     %" PRIu64 " modified lines complete, %" PRIu64
                " with the read due, %" PRIu64 " lines taken by demand\n",
                axi.fence_prefetch_done(), axi.fence_prefetch_flight(), axi.fence_prefetch_taken());
  }
  std::printf("prefetch buffer waits       %" PRIu64 " (%" PRIu64 " cycles with a block to prefetch and no free buffer, %" PRIu64
              " of them with a completed line held for its block)\n",
              prefetch_waits, prefetch_wait_cycles, prefetch_held_cycles);
  std::printf("useful reset sweeps         %" PRIu64 " over %" PRIu64 " cycles, updates held %" PRIu64 " cycles\n",
              useful_resets.sweeps, useful_resets.sweep_cycles, useful_resets.held_cycles);
  std::printf("ITLB misses                 %" PRIu64 ", L2 TLB walks %" PRIu64 " (%" PRIu64 " with an access fault)\n",
              itlb_misses, tlb.walks(), tlb.access_faults());
  std::printf("restarts checked            %" PRIu64 ", bytes checked on %" PRIu64 " micro-ops, resets %" PRIu64
              ", access-fault restarts %" PRIu64 "\n",
              figures.restarts_checked, figures.bytes_checked, resets, figures.rresp_restarts);
  std::printf("loop overlay slots checked  %" PRIu64 " after restarts\n", figures.loop_slots_checked);
  std::printf("FTQ full                    %" PRIu64 " cycles (%.1f%% of the cycles from first rename to last"
              " retirement)\n",
              ftq_full_cycles, active ? 100.0 * static_cast<double>(ftq_full_cycles) / active : 0.0);
  if (options.backend.resolve_at_retire || options.backend.flush_at_mispredict_retire != 0) {
    std::printf("resolved at retirement      %" PRIu64 ", with an interrupt flush %" PRIu64 "\n",
                figures.resolved_at_retire, figures.mispredict_retire_flushes);
  }
  if (options.backend.interrupt_ftq_full) {
    std::printf("interrupts at a full FTQ    %" PRIu64 ", %" PRIu64 " gave up after %" PRIu64 " cycles\n",
                figures.ftq_full_flushes, figures.ftq_full_timeouts, options.backend.ftq_full_wait);
  }
  if (options.backend.double_mispredict) {
    std::printf("double mispredicts          %" PRIu64 "\n", figures.double_mispredicts);
  }
  if (options.ready_after_reset) {
    for (int port = 0; port < kPorts; ++port) {
      if (first_offer[port] != 0) {
        std::printf("first %-6s after reset    %" PRIu64 " cycles after release, taken at once\n", port_names[port],
                    first_offer[port] - release_at);
      } else {
        std::printf("first %-6s after reset    none\n", port_names[port]);
      }
    }
    if (first_offer[kRename] == 0 || first_offer[kAddress] == 0) {
      failures.report(cycle, "no rename or AR transfer after the last reset");
    }
  }

  // Each directed option must have made its case at least once
  if (options.backend.resolve_at_retire && figures.resolved_at_retire == 0) {
    failures.report(cycle, "no control transfer resolved at its retirement");
  }
  if (options.backend.flush_at_mispredict_retire != 0 && figures.mispredict_retire_flushes == 0) {
    failures.report(cycle, "no mispredict resolved and retired with an interrupt flush");
  }
  if (options.backend.interrupt_ftq_full && figures.ftq_full_flushes == 0) {
    failures.report(cycle, "no interrupt flush found the FTQ full");
  }
  if (options.check_restart_held && figures.restarts_held == 0) {
    failures.report(cycle, "no restart's first micro-op waited at rename, so the held case did not occur");
  }
  // Events asked for by --min-count, so that a run fails when its hazard did not occur
  if (!options.min_counts.empty()) {
    const std::map<std::string, uint64_t> counts = {
        {"uopc_hit", uopc_hits},
        {"uopc_miss", uopc_misses},
        {"uopc_switch", uopc_switches.count},
        {"uopc_restart_hit", figures.uopc.count},
        {"uopc_miss_bypassed", uopc_miss_causes[3]},
        {"uopc_miss_replaced", uopc_miss_causes[4]},
        {"uopc_miss_removed", uopc_miss_causes[5]},
        {"icache_miss", icache_misses},
        {"early_redirect", early_redirects},
        {"override", overrides},
        {"mispredict", mispredict_pulses},
        {"restart_held", figures.restarts_held},
        {"decoder_restart_hit", figures.decoder_hit.count},
        {"straddle_mispredict", figures.straddle_mispredicts},
        {"straddle_interrupt", figures.straddle_interrupts},
        {"restart_beside_fill", figures.restarts_beside_fills},
        {"access_fault_restart", figures.rresp_restarts},
        {"restart_checked", figures.restarts_checked},
        {"loop_slot_checked", figures.loop_slots_checked},
        {"ftq_full", ftq_full_cycles}};
    std::string line;
    for (const auto& [event, least] : options.min_counts) {
      const uint64_t count = counts.at(event);
      line += (line.empty() ? "" : ", ") + event + " " + std::to_string(count) + " of " + std::to_string(least);
      if (uopc_conflicts != 0 && event.rfind("uopc_", 0) == 0) {
        failures.report(cycle, "%s cannot be counted, the micro-op cache events are not driven", event.c_str());
      } else if (count < least) {
        failures.report(cycle, "%s counted %" PRIu64 " times, below the %" PRIu64 " the run needs", event.c_str(),
                        count, least);
      }
    }
    std::printf("events held to a least count %s\n", line.c_str());
  }
  if (options.backend.cold_window != 0) {
    std::printf("window 0x%" PRIx64 " from cold    %" PRIu64 " passes checked to begin from the decoders\n",
                options.backend.cold_window, figures.cold_window_checked);
    if (figures.cold_window_checked < options.cold_window_least) {
      failures.report(cycle, "%" PRIu64 " passes through the window at 0x%" PRIx64 " checked, below the %" PRIu64
                      " the run needs", figures.cold_window_checked, options.backend.cold_window,
                      options.cold_window_least);
    }
  }
  for (size_t index = 0; index < figures.fused.size(); ++index) {
    const FusedEntryFigures& pair = figures.fused[index];
    std::printf("fused pair at 0x%" PRIx64 "     %" PRIu64 " entries into the window copy, %" PRIu64
                " blocks at 0x%" PRIx64 ", %" PRIu64 " of them after such an entry with no copy of their own\n",
                pair.head, pair.window_entries, pair.tail_entries, pair.tail, pair.tail_checked);
    if (pair.tail_checked < options.fused_entries[index].second) {
      failures.report(cycle, "%" PRIu64 " blocks at 0x%" PRIx64 " checked after an entry into the window copy, below the %"
                      PRIu64 " the run needs", pair.tail_checked, pair.tail, options.fused_entries[index].second);
    }
  }
  if (options.backend.double_mispredict && figures.double_mispredicts == 0) {
    failures.report(cycle, "no cycle carried two mispredicts");
  }
  // A fill buffer allocated in the last cycles may not have sent its AR yet
  const uint64_t demand_reads = axi.reads() - axi.prefetch_reads();
  if (resets == 0 && (icache_misses < demand_reads || icache_misses > demand_reads + 4)) {
    failures.report(cycle, "perf_icache_miss pulsed %" PRIu64 " times for %" PRIu64 " demand reads", icache_misses,
                    demand_reads);
  }
  if (resets == 0 && prefetch_hits > axi.prefetch_reads()) {
    failures.report(cycle, "perf_prefetch_hit pulsed %" PRIu64 " times for %" PRIu64 " prefetch reads", prefetch_hits,
                    axi.prefetch_reads());
  }
  if (options.flush_reads && (axi.returned_after_flush(false, 2) == 0 || axi.returned_after_flush(true, 2) == 0)) {
    failures.report(cycle, "no fill read or no prefetch read returned after two flushes");
  }
  if (options.fence_prefetch_done && axi.fence_prefetch_done() == 0) {
    failures.report(cycle, "no fence.i found a modified line complete in a prefetch buffer");
  }
  if (options.fence_prefetch_flight && axi.fence_prefetch_flight() == 0) {
    failures.report(cycle, "no fence.i found a modified line with its prefetch read due");
  }
  if (!options.prefetch_rresp_errors.empty() && axi.prefetch_error_reads() == 0) {
    failures.report(cycle, "no prefetch read took an injected error");
  }
  if (!options.tlb_access_faults.empty() && (tlb.access_faults() == 0 || figures.rresp_restarts == 0)) {
    failures.report(cycle, "no injected L2 TLB access fault ended in a restart (%" PRIu64 " walks answered with one)",
                    tlb.access_faults());
  }
  if (options.useful_reset_period != 0 && useful_resets.sweeps == 0) {
    failures.report(cycle, "no useful reset sweep ran");
  }
  if (options.useful_reset_period != 0 && useful_resets.held_cycles != 0) {
    failures.report(cycle, "updates waited %" PRIu64 " cycles for a useful reset sweep", useful_resets.held_cycles);
  }
  if (options.max_mpki_gap >= 0.0) {
    const double rtl_mpki = per_kilo(figures.cond_mispredicted);
    const double model_mpki = model_stats.cond_mpki();
    if (model_mpki <= 0.0 || rtl_mpki > model_mpki * (1.0 + options.max_mpki_gap / 100.0)) {
      failures.report(cycle, "conditional MPKI %.3f against the model's %.3f, over %.1f%% above it", rtl_mpki,
                      model_mpki, options.max_mpki_gap);
    }
  }
  if (options.min_uops_per_cycle > 0.0 && per_cycle(figures.uops_retired) < options.min_uops_per_cycle) {
    failures.report(cycle, "%.3f micro-ops per cycle, below the target of %.2f", per_cycle(figures.uops_retired),
                    options.min_uops_per_cycle);
  }
  // A mispredict applied in the last cycle pulses after the run has ended
  const uint64_t pulses_due = figures.mispredicts_applied - (figures.last_mispredict_cycle == cycle ? 1 : 0);
  if (resets == 0 && mispredict_pulses != pulses_due) {
    failures.report(cycle, "perf_mispredict pulsed %" PRIu64 " times for %" PRIu64 " mispredicts applied",
                    mispredict_pulses, figures.mispredicts_applied);
  }
  if ((options.reset_random || options.reset_at != 0) && resets == 0) {
    failures.report(cycle, "the run ended before the reset in mid-traffic");
  }
  if (!backend.done() && failures.count() == 0) {
    failures.report(cycle, "run ended before the trace did, %s", backend.position().c_str());
  }
  return finish(options, failures);
}
