#ifndef BACKEND_MODEL_H
#define BACKEND_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "axi_model.h"
#include "clw_decode_model.h"
#include "clw_model.h"
#include "harness_util.h"
#include "memory_model.h"
#include "tlb_model.h"
#include "trace_data.h"

constexpr int kRenameLanes = 8;
constexpr int kRetireLanes = 8;
constexpr int kResolvePorts = 2;
constexpr int kFtqEntries = 48;
constexpr uint32_t kDecoderRedirectLimit = 12;
constexpr uint32_t kUopcRedirectLimit = 8;
constexpr uint64_t kRestartCycles = 2;

enum FlushKind : uint32_t {
  kFlushException = 0,
  kFlushInterrupt = 1,
  kFlushPriv = 2,
  kFlushFenceI = 3,
  kFlushSfenceVma = 4,
  kFlushSatp = 5
};

struct BackendSettings {
  bool rename_random = false;
  double rename_ready_rate = 0.6;
  uint32_t execute_min = 1;
  uint32_t execute_max = 6;
  bool retire_random = false;
  bool wrong_path_resolve = false;
  bool resolve_at_retire = false;
  uint32_t flush_at_mispredict_retire = 0;  // every Nth mispredict, 0 never
  bool interrupt_ftq_full = false;
  bool double_mispredict = false;
  uint64_t ftq_full_wait = 4000;  // cycles an interrupt waits for a full FTQ
  uint32_t rob_entries = 192;
  bool check_uopc_redirect = false;  // at least one restart must hit in the micro-op cache
  bool uopc_redirect_limit = true;   // restarts that hit within kUopcRedirectLimit
  uint64_t pass_window = 0;          // window whose entries on the retired stream count passes, 0 for none
  uint64_t uopc_window = 0;          // window whose micro-ops must retire from the micro-op cache, 0 for none
  uint64_t uopc_window_warmup = 0;   // passes through it before the check
  uint64_t cold_window = 0;  // window whose every pass must begin from the decoders, 0 for none
  std::vector<std::pair<uint64_t, uint64_t>> fused_pairs;  // first and second instruction of --uopc-fused-entry
};

// Entries into one aligned 32-byte window on the retired stream
struct WindowPasses {
  uint64_t base = 0;  // 0 for none
  uint64_t passes = 0;
  bool inside = false;

  // True when pc lies in the window
  bool retire(uint64_t pc) {
    const bool now = base != 0 && (pc & ~uint64_t{31}) == base;
    passes += now && !inside;
    inside = now;
    return now;
  }
};

// Entries into a window copy at both halves of a fused pair. The copy
// state is known only since the last fence.i, sfence.vma or satp write,
// which clear every line of the micro-op cache.
struct FusedEntryFigures {
  uint64_t head = 0;
  uint64_t tail = 0;
  bool head_decoded = false;   // a block at the head came from the decoders since the flush
  bool tail_decoded = false;   // the same for the second instruction, which then has a copy of its own
  bool window_entered = false;  // a block at the head came from the cache with no copy of its own
  uint64_t window_entries = 0;
  uint64_t tail_entries = 0;
  uint64_t tail_checked = 0;  // second-instruction blocks with no copy of their own after a window entry
};

// What the back end drives in one cycle
struct BackendDrive {
  bool rename_ready = true;
  struct Resolve {
    bool valid = false;
    uint32_t ftq_idx = 0;
    uint32_t offset = 0;
    uint32_t kind = 0;
    bool taken = false;
    uint64_t target = 0;
    bool mispredict = false;
  };
  struct Retire {
    bool valid = false;
    uint32_t ftq_idx = 0;
    uint32_t offset = 0;
    bool eob = false;
  };
  struct Flush {
    bool valid = false;
    uint32_t kind = 0;
    uint64_t pc = 0;
    bool vaddr_valid = false;
    uint64_t vaddr = 0;
    bool asid_valid = false;
    uint32_t asid = 0;
  };
  std::array<Resolve, kResolvePorts> resolve{};
  std::array<Retire, kRetireLanes> retire{};
  Flush flush;
};

struct LatencyFigures {
  uint64_t count = 0;
  uint64_t total = 0;
  uint64_t worst = 0;
  void add(uint64_t value) {
    ++count;
    total += value;
    worst = value > worst ? value : worst;
  }
  double mean() const { return count ? static_cast<double>(total) / static_cast<double>(count) : 0.0; }
};

struct BackendFigures {
  uint64_t delivered = 0;
  uint64_t discarded = 0;
  uint64_t uops_retired = 0;
  uint64_t insts_retired = 0;
  uint64_t blocks_retired = 0;  // FTQ blocks with a retired micro-op
  uint64_t cond_retired = 0;
  uint64_t cond_mispredicted = 0;
  uint64_t mispredicts_sent = 0;
  uint64_t wrong_path_resolutions = 0;
  uint64_t wrong_path_mispredicts = 0;
  uint64_t mispredicts_applied = 0;  // not overtaken by a flush of the same cycle
  uint64_t last_mispredict_cycle = 0;  // cycle of the last one applied
  std::array<uint64_t, 6> flushes{};
  uint64_t rresp_restarts = 0;
  uint64_t first_accept_cycle = 0;
  uint64_t last_retire_cycle = 0;
  bool accepted_any = false;
  LatencyFigures decoder_hit;  // decoder path, no I-cache or ITLB miss
  LatencyFigures decoder_miss;
  LatencyFigures uopc;
  uint64_t restarts_held = 0;       // first micro-op held at rename by the back end
  uint64_t restarts_dropped = 0;    // first micro-op dropped by a newer redirect in its cycle
  uint64_t restarts_overtaken = 0;  // newer redirect before the first micro-op reached rename
  uint64_t restarts_checked = 0;
  uint64_t loop_slots_checked = 0;  // exact overlay slots compared with a confident model entry
  uint64_t bytes_checked = 0;
  uint64_t resolved_at_retire = 0;
  uint64_t mispredict_retire_flushes = 0;
  uint64_t ftq_full_flushes = 0;
  uint64_t ftq_full_timeouts = 0;
  uint64_t double_mispredicts = 0;
  WindowPasses redirect_window;  // passes of --early-redirect-once
  WindowPasses uopc_window;      // passes of --uopc-window
  WindowPasses cold_window;      // passes of --uopc-window-cold
  uint64_t cold_window_checked = 0;
  uint64_t uopc_window_uops = 0;     // retired there after the warm-up passes
  uint64_t uopc_window_decoded = 0;  // of those, delivered by the decoders
  uint64_t uops_retired_uopc = 0;    // retired micro-ops that carried from_uopc
  uint64_t insts_retired_uopc = 0;
  uint64_t insts_retired_decoded = 0;
  uint64_t delivered_uopc = 0;  // taken at rename with from_uopc, wrong path included
  uint64_t straddle_mispredicts = 0;  // decoder restarts with an I-cache hit at a 32-bit
  uint64_t straddle_interrupts = 0;   // instruction in halfword 15 of a lower window
  uint64_t restarts_beside_fills = 0;  // decoder restarts held to the limit with reads of other lines in flight
  std::vector<FusedEntryFigures> fused;
};

// Replays the commit trace as the core's back end: takes micro-ops from the
// rename lanes, checks them against the trace, resolves, retires and flushes.
class BackendModel {
 public:
  BackendModel(TraceData& trace, MemoryModel& memory, AxiModel& axi, const TlbModel& tlb, Random& random,
               Failures& failures, const BackendSettings& settings);

  // CSR state driven on the ports
  uint32_t priv() const { return priv_; }
  uint64_t satp() const { return satp_; }
  uint64_t boot_pc() const;

  // One cycle: plan decides what is driven, accept takes the rename lanes at
  // the edge, then perf and restart reports of that edge are fed back.
  void plan(uint64_t cycle, BackendDrive& drive);
  // shown gives the cycle since which each lane has been valid and unchanged
  void accept(uint64_t cycle, const std::array<ClwUop, kRenameLanes>& lanes, int valid_lanes,
              const std::array<uint64_t, kRenameLanes>& shown);
  // The AR and L2 TLB requests offered in this cycle, and whether any AXI read is in flight
  void observe_events(uint64_t cycle, bool ar_valid, uint64_t ar_address, bool walk_valid, uint64_t walk_vpn,
                      bool reads, bool uopc_lookup, bool uopc_hit);
  void rename_seen(uint64_t cycle, int valid_lanes, uint64_t lane0_pc, uint64_t lane0_shown);
  void restart_seen(uint64_t cycle, uint64_t start_pc, const std::array<uint64_t, 10>& ghist, uint16_t path,
                    bool ras_seen, uint8_t tos, const std::array<uint64_t, 32>& ras);
  void check_pending(uint64_t cycle);

  // clw_loop overlay of this edge, slot 0 newest
  struct OverlaySlot {
    bool valid = false;
    bool exact = false;
    int entry = 0;
    uint32_t tag = 0;
    uint16_t iteration = 0;
  };
  void loop_overlay_seen(uint64_t cycle, bool reported, const std::array<OverlaySlot, 4>& overlay);

  void reset_mid_run();
  bool done() const { return retire_item_ >= trace_.stream.size(); }
  bool diverged() const { return diverged_; }
  uint64_t last_retire_cycle() const { return figures_.last_retire_cycle; }
  std::string position() const;
  const BackendFigures& figures() const { return figures_; }

 private:
  enum class End { kNone, kMispredict, kFlushAfter, kTrap, kRetry };
  enum class Match { kTake, kDrop, kFail };

  struct Held {
    ClwUop uop;
    uint32_t first_item = 0;
    uint32_t items = 0;
    uint32_t last_commit = 0;
    End end = End::kNone;
    bool amo_head = false;
    bool cti = false;
    bool resolved = false;
    bool taken = false;
    uint64_t target = 0;
    bool mispredict = false;
    bool cond = false;
    uint64_t ready_cycle = 0;
  };

  struct Pending {
    uint64_t cycle = 0;
    uint64_t pc = 0;
    ClwState state;
    const char* what = "";
    int64_t commit = -1;  // record whose state is expected, -1 after reset
  };

  // The overlay is rebuilt in the cycle after the restart block's s0, so the
  // restart armed here is checked against the next edge's report.
  bool loop_armed_ = false;
  uint64_t loop_armed_cycle_ = 0;
  Pending loop_pending_;

  struct Watch {
    bool active = false;
    uint64_t start = 0;
    uint64_t pc = 0;
    const char* what = "";
    bool miss = false;
    bool uopc_looked_up = false;  // the restart block's lookup has been seen
    bool uopc_hit = false;
    bool straddle = false;  // a 32-bit instruction in halfword 15 of a lower window
    int needs = 0;  // lines the restart block needs, the next one only when its last instruction runs into it
    std::array<uint64_t, 2> virtual_lines{};
    std::array<uint64_t, 2> lines{};  // physical, where the fetch translates
    std::array<bool, 2> translated{};
    bool reads = false;  // AXI reads of other lines in flight
    uint64_t walk_until = 0;  // last cycle in which a walk of a needed page shows a replaced page
    uint64_t read_until = 0;  // last cycle in which a read of a needed line shows a replaced line
  };

  const ClwState& state_after(uint32_t commit);
  ClwState retired_state();
  void trim_states();

  void resolve(uint64_t cycle, BackendDrive& drive);
  void send_resolution(uint64_t cycle, BackendDrive::Resolve& out, Held& held, bool wrong_path);
  void send_double_mispredict(BackendDrive::Resolve& out, Held held);
  bool waits_for_retire(const Held& held) const;
  bool hold_for_full_ftq(uint64_t cycle, const Held& head);
  void retire(uint64_t cycle, BackendDrive& drive);
  void retire_one(uint64_t cycle, const Held& held, BackendDrive::Retire& lane);
  void send_flush(uint64_t cycle, BackendDrive& drive, uint32_t kind, uint64_t pc, uint32_t restart_item);
  void start_redirect(uint64_t cycle, uint64_t pc, const ClwState& state, const char* what, int64_t commit);
  void end_redirect(uint64_t cycle, uint64_t shown, const Watch& watch, const char* how);
  uint32_t redirect_limit(const Watch& watch) const;
  std::string describe(const Pending& pending) const;

  Match match(uint64_t cycle, const ClwUop& uop, Held& held);
  void hold_wrong_path(uint64_t cycle, const ClwUop& uop);
  void note_block_start(uint64_t cycle, const ClwUop& uop, bool live);
  bool straddles_window(uint64_t pc) const;
  bool runs_into_next_line(uint64_t pc, int64_t commit) const;
  void check_residency(uint64_t cycle);
  void compare_fields(uint64_t cycle, const ClwUop& expected, const ClwUop& actual, uint32_t commit);
  void check_bytes(uint64_t cycle, const ClwUop& uop);
  bool translation_on() const;
  bool fetch_address(uint64_t virtual_address, uint64_t& physical_address) const;
  void fail(uint64_t cycle, const char* format, ...) __attribute__((format(printf, 3, 4)));

  TraceData& trace_;
  MemoryModel& memory_;
  AxiModel& axi_;
  const TlbModel& tlb_;
  Random& random_;
  Failures& failures_;
  BackendSettings settings_;

  uint32_t priv_ = 3;
  uint64_t satp_ = 0;

  std::deque<Held> rob_;
  std::vector<Held> shadow_;  // wrong-path control transfers that may still be resolved
  bool shadow_closed_ = false;
  uint32_t deliver_item_ = 0;
  uint32_t retire_item_ = 0;
  bool squashing_ = false;
  bool kill_ = false;
  bool diverged_ = false;

  bool amo_pending_ = false;
  ClwUop amo_second_;
  uint32_t amo_item_ = 0;

  bool block_start_next_ = true;  // the next lane taken at rename starts a block

  bool chain_valid_ = false;
  uint32_t chain_ftq_ = 0;
  bool chain_eob_ = false;

  // Lockstep model, stepped at first delivery, with the state after every
  // record that is delivered but not yet retired
  ClwModel model_;
  uint32_t model_position_ = 0;
  std::deque<ClwState> states_;
  uint32_t states_base_ = 0;
  bool retired_since_reset_ = false;
  uint32_t last_retired_commit_ = 0;

  // FTQ block of the last retired micro-op, for the block count
  bool retired_block_known_ = false;
  uint32_t retired_ftq_ = 0;

  // Newest block delivered on a live path, for the full-FTQ hold
  bool delivered_valid_ = false;
  uint32_t delivered_ftq_ = 0;
  uint64_t ftq_hold_start_ = 0;
  uint64_t retire_mispredicts_ = 0;

  std::vector<Pending> pending_;
  Watch watch_;
  Watch overtaken_;  // restart still open when a newer redirect started in this cycle
  BackendFigures figures_;
};

#endif
