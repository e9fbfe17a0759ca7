#include "backend_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstring>

#include "clw_rvc.h"
#include "tlb_model.h"

namespace {

const char* kFlushNames[] = {"exception", "interrupt", "privilege change", "fence.i", "sfence.vma", "satp write"};

int instruction_bytes(uint32_t raw) { return (raw & 3) == 3 ? 4 : 2; }

}  // namespace

BackendModel::BackendModel(TraceData& trace, MemoryModel& memory, AxiModel& axi, const TlbModel& tlb, Random& random,
                           Failures& failures, const BackendSettings& settings)
    : trace_(trace), memory_(memory), axi_(axi), tlb_(tlb), random_(random), failures_(failures),
      settings_(settings) {
  figures_.redirect_window.base = settings_.pass_window;
  figures_.uopc_window.base = settings_.uopc_window;
  figures_.cold_window.base = settings_.cold_window;
  for (const auto& [head, tail] : settings_.fused_pairs) {
    FusedEntryFigures pair;
    pair.head = head;
    pair.tail = tail;
    figures_.fused.push_back(pair);
  }
  model_.reset();
  priv_ = trace_.records.front().priv;
}

uint64_t BackendModel::boot_pc() const { return trace_.stream[retire_item_].pc; }

std::string BackendModel::position() const {
  char text[160];
  const uint32_t item = std::min<uint32_t>(retire_item_, static_cast<uint32_t>(trace_.stream.size()) - 1);
  std::snprintf(text, sizeof text, "record %u of %zu, next pc to retire 0x%" PRIx64, trace_.stream[item].commit,
                trace_.records.size(), trace_.stream[item].pc);
  return text;
}

void BackendModel::fail(uint64_t cycle, const char* format, ...) {
  char text[900];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  failures_.report(cycle, "%s", text);
}

// MODEL STATE
const ClwState& BackendModel::state_after(uint32_t commit) {
  while (model_position_ <= commit) {
    model_.retire(trace_.records[model_position_]);
    states_.push_back(model_.state());
    ++model_position_;
  }
  return states_[commit - states_base_];
}

ClwState BackendModel::retired_state() {
  return retired_since_reset_ ? state_after(last_retired_commit_) : ClwState{};
}

void BackendModel::trim_states() {
  // The last retired record stays, because a flush restores its state
  while (!states_.empty() && retired_since_reset_ && states_base_ < last_retired_commit_) {
    states_.pop_front();
    ++states_base_;
  }
}

// RESET IN MID-TRAFFIC
void BackendModel::reset_mid_run() {
  loop_armed_ = false;
  rob_.clear();
  shadow_.clear();
  shadow_closed_ = false;
  deliver_item_ = retire_item_;
  squashing_ = false;
  kill_ = false;
  amo_pending_ = false;
  chain_valid_ = false;
  pending_.clear();
  watch_ = Watch{};
  overtaken_ = Watch{};
  delivered_valid_ = false;
  retired_block_known_ = false;
  ftq_hold_start_ = 0;
  block_start_next_ = true;
  for (FusedEntryFigures& pair : figures_.fused) {
    pair.head_decoded = pair.tail_decoded = pair.window_entered = false;
  }

  // The front end restarts with cleared history and tables, so the model does too
  const StreamItem& item = trace_.stream[retire_item_];
  model_.reset();
  model_position_ = item.trapper ? item.commit + 1 : item.commit;
  states_.clear();
  states_base_ = model_position_;
  retired_since_reset_ = false;
}

// ONE CYCLE OF THE BACK END
void BackendModel::plan(uint64_t cycle, BackendDrive& drive) {
  drive = BackendDrive{};
  if (kill_) {
    block_start_next_ = true;
  }
  kill_ = false;
  // Rename stays open while an interrupt waits for a full FTQ, because 48
  // blocks can hold more micro-ops than the reorder buffer
  drive.rename_ready = (rob_.size() + kRenameLanes <= settings_.rob_entries || ftq_hold_start_ != 0) &&
                       (!settings_.rename_random || random_.chance(settings_.rename_ready_rate));

  // Branches that resolve at retirement take their ports first, and the
  // rest of the cycle's resolutions fill what is left
  if (settings_.resolve_at_retire || settings_.flush_at_mispredict_retire != 0) {
    retire(cycle, drive);
    resolve(cycle, drive);
  } else {
    resolve(cycle, drive);
    retire(cycle, drive);
  }

  // Of two mispredicts in one cycle only the older is applied
  bool mispredict = false;
  for (const BackendDrive::Resolve& resolve : drive.resolve) {
    mispredict |= resolve.valid && resolve.mispredict;
  }
  if (!drive.flush.valid && mispredict) {
    ++figures_.mispredicts_applied;
    figures_.last_mispredict_cycle = cycle;
  }
}

bool BackendModel::waits_for_retire(const Held& held) const {
  return settings_.resolve_at_retire || (settings_.flush_at_mispredict_retire != 0 && held.mispredict);
}

void BackendModel::resolve(uint64_t cycle, BackendDrive& drive) {
  std::vector<Held*> ready;
  for (Held& held : rob_) {
    if (held.cti && !held.resolved && held.ready_cycle <= cycle && !waits_for_retire(held)) {
      ready.push_back(&held);
    }
  }
  size_t correct_path = ready.size();
  for (Held& held : shadow_) {
    if (!held.resolved && held.ready_cycle <= cycle) {
      ready.push_back(&held);
    }
  }

  // Random order, at most two a cycle. Nothing on the correct path is
  // younger than a mispredicting branch, and a wrong-path resolution shares
  // a cycle with a correct-path mispredict only under --double-mispredict.
  std::array<Held*, kResolvePorts> picked{};
  std::array<bool, kResolvePorts> wrong_path{};
  bool real_mispredict = false;
  for (const BackendDrive::Resolve& resolve : drive.resolve) {
    real_mispredict |= resolve.valid && resolve.mispredict;
  }
  // Port 0 takes the oldest in half the cycles, so the retirement head
  // never starves behind a long list of ready branches
  for (int port = 0; port < kResolvePorts && !ready.empty(); ++port) {
    if (drive.resolve[port].valid) {
      continue;
    }
    const size_t pick = port == 0 && random_.chance(0.5) ? 0 : random_.below(ready.size());
    picked[port] = ready[pick];
    wrong_path[port] = pick >= correct_path;
    real_mispredict |= !wrong_path[port] && picked[port]->mispredict;
    ready.erase(ready.begin() + static_cast<long>(pick));
    if (!wrong_path[port]) {
      --correct_path;
    }
  }

  // Of two wrong-path picks, the younger waits when the older mispredicts
  if (wrong_path[0] && wrong_path[1]) {
    const int older = picked[0] < picked[1] ? 0 : 1;
    if (picked[older]->mispredict) {
      picked[1 - older] = nullptr;
    }
  }

  // A wrong-path branch may mispredict beside the correct-path mispredict
  // that it sits behind. Pick it before that mispredict drops the shadow.
  int double_port = -1;
  Held double_held;
  if (settings_.double_mispredict && real_mispredict && !shadow_closed_) {
    for (int port = 0; port < kResolvePorts; ++port) {
      const bool free = !drive.resolve[port].valid && (!picked[port] || wrong_path[port]);
      if (free && double_port < 0) {
        for (const Held& held : shadow_) {
          if (!held.resolved) {
            double_port = port;
            double_held = held;
            break;
          }
        }
      }
    }
  }

  for (int port = 0; port < kResolvePorts; ++port) {
    Held* held = picked[port];
    if (!held || (wrong_path[port] && (real_mispredict || shadow_closed_))) {
      continue;
    }
    send_resolution(cycle, drive.resolve[port], *held, wrong_path[port]);
  }
  if (double_port >= 0) {
    send_double_mispredict(drive.resolve[double_port], double_held);
  }
}

void BackendModel::send_resolution(uint64_t cycle, BackendDrive::Resolve& out, Held& held, bool wrong_path) {
  held.resolved = true;
  out.valid = true;
  out.ftq_idx = held.uop.ftq_idx;
  out.offset = held.uop.offset;
  out.kind = held.uop.cti_kind;
  out.taken = held.taken;
  out.target = held.target;
  out.mispredict = held.mispredict;

  // A wrong-path mispredict redirects the front end to another wrong path.
  // Everything after it stays discarded until the real redirect.
  if (wrong_path) {
    ++figures_.wrong_path_resolutions;
    if (held.mispredict) {
      ++figures_.wrong_path_mispredicts;
      kill_ = true;
      shadow_closed_ = true;
      delivered_valid_ = false;
    }
    return;
  }

  if (held.mispredict) {
    ++figures_.mispredicts_sent;
    kill_ = true;
    delivered_valid_ = false;
    squashing_ = false;
    chain_valid_ = false;
    shadow_.clear();
    shadow_closed_ = false;
    const ClwOutcome& outcome = trace_.info[held.last_commit].outcome;
    start_redirect(cycle, held.taken ? held.target : outcome.successor, state_after(held.last_commit), "mispredict",
                   held.last_commit);
  }
}

// The outcome is chosen so that the younger branch mispredicts as well
void BackendModel::send_double_mispredict(BackendDrive::Resolve& out, Held held) {
  const ClwUop& uop = held.uop;
  const uint64_t successor = (uop.pc & ~uint64_t{31}) + 2 * (uop.offset + 1);
  held.taken = uop.cti_kind == CLW_CTI_COND ? !uop.pred_taken : true;
  held.target = held.taken ? uop.pc + 2 * random_.range(1, 64) : successor;
  if (held.taken && uop.pred_taken && held.target == uop.pred_target) {
    held.target += 2;
  }
  out.valid = true;
  out.ftq_idx = uop.ftq_idx;
  out.offset = uop.offset;
  out.kind = uop.cti_kind;
  out.taken = held.taken;
  out.target = held.target;
  out.mispredict = true;
  ++figures_.double_mispredicts;
  ++figures_.wrong_path_resolutions;
  ++figures_.wrong_path_mispredicts;
}

void BackendModel::retire(uint64_t cycle, BackendDrive& drive) {
  const uint32_t width = settings_.retire_random ? static_cast<uint32_t>(random_.range(1, kRetireLanes))
                                                 : kRetireLanes;
  uint32_t lane = 0;
  while (!rob_.empty() && lane < width) {
    Held& head = rob_.front();
    if (head.ready_cycle > cycle) {
      break;
    }
    if (head.cti && !head.resolved) {
      int port = -1;
      for (int free = 0; free < kResolvePorts && waits_for_retire(head); ++free) {
        if (!drive.resolve[free].valid) {
          port = free;
          break;
        }
      }
      if (port < 0) {
        break;
      }
      ++figures_.resolved_at_retire;
      send_resolution(cycle, drive.resolve[port], head, false);
    }
    if (settings_.interrupt_ftq_full && trace_.interrupt_after(head.last_commit) && hold_for_full_ftq(cycle, head)) {
      break;
    }

    // A trapping instruction never retires. Its flush follows the older retirements.
    if (head.end == End::kTrap) {
      const StreamItem& item = trace_.stream[head.first_item];
      const ClwCommit& after = trace_.records[item.commit + 1];
      const uint32_t kind = after.priv != priv_ ? kFlushPriv : kFlushException;
      priv_ = after.priv;
      send_flush(cycle, drive, kind, after.pc, head.first_item + 1);
      return;
    }
    if (head.end == End::kRetry) {
      ++figures_.rresp_restarts;
      send_flush(cycle, drive, kFlushException, head.uop.pc, head.first_item);
      return;
    }

    // Both halves of a cracked AMO retire together
    if (head.amo_head) {
      if (rob_.size() < 2 || rob_[1].ready_cycle > cycle || lane + 2 > kRetireLanes) {
        break;
      }
      retire_one(cycle, rob_[0], drive.retire[lane++]);
      retire_one(cycle, rob_[1], drive.retire[lane++]);
      rob_.pop_front();
    } else {
      retire_one(cycle, head, drive.retire[lane++]);
    }
    const Held done = rob_.front();
    rob_.pop_front();
    retire_item_ = done.first_item + done.items;
    last_retired_commit_ = done.last_commit;
    retired_since_reset_ = true;
    trim_states();

    // Flushes that follow a retired instruction
    const CommitInfo& info = trace_.info[done.last_commit];
    const uint64_t restart = retire_item_ < trace_.stream.size() ? trace_.stream[retire_item_].pc : 0;
    if (done.end == End::kFlushAfter && retire_item_ < trace_.stream.size()) {
      switch (info.flush_after) {
        case FlushAfter::kFenceI:
          send_flush(cycle, drive, kFlushFenceI, restart, retire_item_);
          memory_.fence_i();
          break;
        case FlushAfter::kSfenceVma:
          drive.flush.vaddr_valid = info.sfence_rs1 != 0;
          drive.flush.vaddr = info.sfence_vaddr;
          drive.flush.asid_valid = info.sfence_rs2 != 0;
          drive.flush.asid = static_cast<uint32_t>(info.sfence_asid & 0xffff);
          send_flush(cycle, drive, kFlushSfenceVma, restart, retire_item_);
          memory_.tables_synced();
          break;
        case FlushAfter::kSatp:
          satp_ = info.satp;
          send_flush(cycle, drive, kFlushSatp, restart, retire_item_);
          memory_.tables_synced();
          break;
        default:
          priv_ = trace_.records[done.last_commit + 1].priv;
          send_flush(cycle, drive, kFlushPriv, restart, retire_item_);
          break;
      }
      return;
    }
    if (done.mispredict && settings_.flush_at_mispredict_retire != 0 && retire_item_ < trace_.stream.size() &&
        ++retire_mispredicts_ % settings_.flush_at_mispredict_retire == 0) {
      ++figures_.mispredict_retire_flushes;
      send_flush(cycle, drive, kFlushInterrupt, restart, retire_item_);
      return;
    }
    if (trace_.interrupt_after(done.last_commit) && retire_item_ < trace_.stream.size()) {
      send_flush(cycle, drive, kFlushInterrupt, restart, retire_item_);
      return;
    }
  }
}

// The harness cannot see the FTQ. With the head block unretired, a block
// delivered 47 entries after it means all 48 entries are allocated.
bool BackendModel::hold_for_full_ftq(uint64_t cycle, const Held& head) {
  const uint32_t span = delivered_valid_ ? (delivered_ftq_ + kFtqEntries - head.uop.ftq_idx) % kFtqEntries + 1 : 0;
  if (span >= kFtqEntries) {
    ++figures_.ftq_full_flushes;
    ftq_hold_start_ = 0;
    return false;
  }
  if (ftq_hold_start_ == 0) {
    ftq_hold_start_ = cycle;
  }
  if (cycle - ftq_hold_start_ >= settings_.ftq_full_wait) {
    ++figures_.ftq_full_timeouts;
    ftq_hold_start_ = 0;
    return false;
  }
  return true;
}

void BackendModel::retire_one(uint64_t cycle, const Held& held, BackendDrive::Retire& lane) {
  lane.valid = true;
  lane.ftq_idx = held.uop.ftq_idx;
  lane.offset = held.uop.offset;
  lane.eob = held.uop.eob;

  // Stores of the instructions that this micro-op completes
  for (uint32_t item = held.first_item; item < held.first_item + held.items; ++item) {
    for (const StoreWrite& store : trace_.info[trace_.stream[item].commit].stores) {
      memory_.write(store.address, store.value, store.bytes);
    }
  }

  // Consecutive blocks never share an FTQ index, so a new index starts a block
  if (!retired_block_known_ || held.uop.ftq_idx != retired_ftq_) {
    ++figures_.blocks_retired;
  }
  retired_block_known_ = true;
  retired_ftq_ = held.uop.ftq_idx;

  // Hit rate of record, by source at retirement
  ++figures_.uops_retired;
  figures_.insts_retired += held.items;
  if (held.uop.from_uopc) {
    ++figures_.uops_retired_uopc;
    figures_.insts_retired_uopc += held.items;
  } else {
    figures_.insts_retired_decoded += held.items;
  }

  // Passes through the watched windows
  figures_.redirect_window.retire(held.uop.pc);
  if (figures_.uopc_window.retire(held.uop.pc) && figures_.uopc_window.passes > settings_.uopc_window_warmup) {
    ++figures_.uopc_window_uops;
    if (!held.uop.from_uopc && figures_.uopc_window_decoded++ == 0) {
      fail(cycle, "micro-op at 0x%" PRIx64 " retired from the decoders in pass %" PRIu64
                  " through its window, after %" PRIu64 " warm-up passes",
           held.uop.pc, figures_.uopc_window.passes, settings_.uopc_window_warmup);
    }
  }
  const uint64_t cold_passes = figures_.cold_window.passes;
  if (figures_.cold_window.retire(held.uop.pc) && figures_.cold_window.passes != cold_passes) {
    ++figures_.cold_window_checked;
    if (held.uop.from_uopc) {
      fail(cycle, "micro-op at 0x%" PRIx64 " begins pass %" PRIu64 " through its window from the micro-op cache,"
                  " which the window's evicted I-cache line must have left without a copy",
           held.uop.pc, figures_.cold_window.passes);
    }
  }
  figures_.last_retire_cycle = cycle;
  if (held.cond) {
    ++figures_.cond_retired;
    if (held.uop.pred_taken != held.taken) {
      ++figures_.cond_mispredicted;
    }
  }
}

void BackendModel::send_flush(uint64_t cycle, BackendDrive& drive, uint32_t kind, uint64_t pc,
                              uint32_t restart_item) {
  drive.flush.valid = true;
  drive.flush.kind = kind;
  drive.flush.pc = pc;
  ++figures_.flushes[kind];

  rob_.clear();
  shadow_.clear();
  shadow_closed_ = false;
  deliver_item_ = restart_item;
  squashing_ = false;
  amo_pending_ = false;
  chain_valid_ = false;
  kill_ = true;
  delivered_valid_ = false;
  if (kind == kFlushFenceI || kind == kFlushSfenceVma || kind == kFlushSatp) {
    for (FusedEntryFigures& pair : figures_.fused) {
      pair.head_decoded = pair.tail_decoded = pair.window_entered = false;
    }
  }
  start_redirect(cycle, pc, retired_state(), kFlushNames[kind],
                 retired_since_reset_ ? static_cast<int64_t>(last_retired_commit_) : -1);
}

void BackendModel::start_redirect(uint64_t cycle, uint64_t pc, const ClwState& state, const char* what,
                                  int64_t commit) {
  Pending pending;
  pending.commit = commit;
  pending.cycle = cycle;
  pending.pc = pc;
  pending.state = state;
  pending.what = what;
  pending_.push_back(pending);

  // Two redirects of one cycle have no lanes between them, so the second
  // leaves the restart that the first overtook in place
  if (watch_.active && cycle > watch_.start) {
    overtaken_ = watch_;
  }
  watch_ = Watch{};
  watch_.active = true;
  watch_.start = cycle;
  watch_.pc = pc;
  watch_.what = what;
  watch_.straddle = straddles_window(pc);
  watch_.needs = 1;
  watch_.virtual_lines[0] = pc & ~uint64_t{63};
  if (runs_into_next_line(pc, commit)) {
    watch_.virtual_lines[watch_.needs++] = (pc & ~uint64_t{63}) + 64;
  }
}

// The restart block runs into the next line when, on the traced path, it
// reaches a 32-bit instruction at halfword 15 of an upper window without a
// taken transfer. Without a record at the restart pc, the bytes in memory
// decide, as if no transfer were taken.
bool BackendModel::runs_into_next_line(uint64_t pc, int64_t commit) const {
  if ((pc & 32) == 0) {
    return false;
  }
  size_t record = commit < 0 ? 0 : static_cast<size_t>(commit) + 1;
  if (commit >= 0 && record < trace_.records.size() && trace_.records[record].pc == pc) {
    for (; record < trace_.records.size() && (trace_.records[record].pc >> 5) == (pc >> 5); ++record) {
      const ClwCommit& instruction = trace_.records[record];
      const ClwOutcome& outcome = trace_.info[record].outcome;
      if ((instruction.pc & 63) == 62) {
        return outcome.length == 4;
      }
      if (outcome.taken || outcome.redirect || instruction.next_pc != instruction.pc + outcome.length) {
        return false;
      }
    }
    return false;
  }
  uint64_t address = pc;
  while ((address & 63) < 62) {
    uint64_t physical = 0;
    if (!fetch_address(address, physical) || !memory_.in_ram(physical, 2)) {
      return false;
    }
    address += instruction_bytes(memory_.read16(physical));
  }
  uint64_t physical = 0;
  return (address & 63) == 62 && fetch_address(address, physical) && memory_.in_ram(physical, 2) &&
         instruction_bytes(memory_.read16(physical)) == 4;
}

// A needed line is a miss when its page is not in the ITLB or the line is
// not in the I-cache array, a line in a fill or prefetch buffer included.
// This runs at the edge of the redirect cycle, after its fence.i or
// sfence.vma has acted.
void BackendModel::check_residency(uint64_t cycle) {
  const uint32_t asid = static_cast<uint32_t>((satp_ >> 44) & 0xffff);
  const uint32_t mode = static_cast<uint32_t>(satp_ >> 60);
  for (int need = 0; need < watch_.needs; ++need) {
    const uint64_t line = watch_.virtual_lines[need];
    uint64_t physical = 0;
    watch_.translated[need] = fetch_address(line, physical);
    watch_.lines[need] = physical & ~uint64_t{63};
    if (!watch_.translated[need] || (translation_on() && !tlb_.page_held(line, asid, mode)) ||
        !axi_.line_cached(physical, cycle)) {
      watch_.miss = true;
    }
  }
}

bool BackendModel::straddles_window(uint64_t pc) const {
  uint64_t physical = 0;
  if ((pc & 63) != 30 || !fetch_address(pc, physical) || !memory_.in_ram(physical, 2)) {
    return false;
  }
  return (memory_.read16(physical) & 3) == 3;
}

// RENAME LANES
void BackendModel::accept(uint64_t cycle, const std::array<ClwUop, kRenameLanes>& lanes, int valid_lanes,
                          const std::array<uint64_t, kRenameLanes>& shown) {
  for (int lane = 0; lane < valid_lanes; ++lane) {
    const ClwUop& uop = lanes[lane];
    ++figures_.delivered;
    figures_.delivered_uopc += uop.from_uopc;

    // A demand fetch took every prefetched line that the decoders read
    if (!uop.from_uopc && !uop.exc_valid) {
      uint64_t physical = 0;
      if (fetch_address(uop.pc, physical)) {
        axi_.demand_seen(physical, cycle);
        const bool wide = memory_.in_ram(physical, 2) && instruction_bytes(memory_.read16(physical)) == 4;
        if ((uop.pc & 63) == 62 && wide && fetch_address(uop.pc + 2, physical)) {
          axi_.demand_seen(physical, cycle);
        }
      }
    }

    // Lanes of a kill cycle were fetched before it, and a fence.i that
    // flushes in this cycle has already been applied to memory
    if (!kill_) {
      check_bytes(cycle, uop);
      delivered_valid_ = true;
      delivered_ftq_ = uop.ftq_idx;
    }

    // Lanes of a kill cycle are fetched before it, so the lane after them starts a block
    if (!kill_) {
      const bool block_start = block_start_next_;
      block_start_next_ = uop.eob;
      if (block_start) {
        note_block_start(cycle, uop, !squashing_ && !diverged_);
      }
    }

    // Lanes of a kill cycle and every lane behind a path end are the old path
    if (kill_ || squashing_ || diverged_) {
      ++figures_.discarded;
      if (!kill_ && squashing_ && !diverged_ && !shadow_closed_ && settings_.wrong_path_resolve) {
        hold_wrong_path(cycle, uop);
      }
      continue;
    }
    if (!figures_.accepted_any) {
      figures_.accepted_any = true;
      figures_.first_accept_cycle = cycle;
    }

    Held held;
    const Match result = match(cycle, uop, held);
    if (result == Match::kFail) {
      diverged_ = true;
      continue;
    }
    if (result == Match::kDrop) {
      continue;
    }
    held.ready_cycle = cycle + random_.range(settings_.execute_min, settings_.execute_max);
    rob_.push_back(held);

    // Redirect latency ends when the first micro-op of the new path reached
    // rename, which is earlier than now when the back end held it there
    if (watch_.active && cycle > watch_.start) {
      watch_.active = false;
      figures_.restarts_held += shown[lane] < cycle;
      end_redirect(cycle, shown[lane], watch_, "");
    }
  }
}

// A block at the second instruction of a fused pair cannot enter the window
// copy, because the pair is one micro-op there with no entry point at that
// instruction. It may come from the cache only once a block that starts
// there has come from the decoders and left a copy of its own. A wrong-path
// block counts for that, so the check errs towards passing.
void BackendModel::note_block_start(uint64_t cycle, const ClwUop& uop, bool live) {
  for (FusedEntryFigures& pair : figures_.fused) {
    if (uop.pc == pair.head) {
      if (!uop.from_uopc) {
        pair.head_decoded = true;
      } else if (!pair.head_decoded && live) {
        pair.window_entered = true;
        ++pair.window_entries;
      }
    } else if (uop.pc == pair.tail) {
      if (live) {
        ++pair.tail_entries;
        if (!pair.tail_decoded && uop.from_uopc) {
          fail(cycle, "block at 0x%" PRIx64 ", the second instruction of the fused pair at 0x%" PRIx64
                      ", came from the micro-op cache with no copy of its own since the last flush that clears it",
               uop.pc, pair.head);
        } else if (!pair.tail_decoded && pair.window_entered) {
          ++pair.tail_checked;
        }
      }
      pair.tail_decoded |= !uop.from_uopc;
    }
  }
}

// Wrong-path control transfers get an outcome of their own, as a back end
// executing down the wrong path would compute one
void BackendModel::hold_wrong_path(uint64_t cycle, const ClwUop& uop) {
  if (uop.cti_kind == CLW_CTI_NONE || uop.exc_valid) {
    return;
  }
  Held held;
  held.uop = uop;
  held.cti = true;
  held.ready_cycle = cycle + random_.range(settings_.execute_min, settings_.execute_max);
  const uint64_t successor = (uop.pc & ~uint64_t{31}) + 2 * (uop.offset + 1);
  held.taken = uop.cti_kind == CLW_CTI_COND ? random_.chance(0.5) : true;
  held.target = held.taken ? (random_.chance(0.5) && uop.pred_taken ? uop.pred_target : uop.pc + 2 * random_.range(1, 64))
                           : successor;
  held.mispredict = uop.pred_taken != held.taken || (held.taken && uop.pred_target != held.target);
  shadow_.push_back(held);
}

BackendModel::Match BackendModel::match(uint64_t cycle, const ClwUop& uop, Held& held) {
  held.uop = uop;

  // Second half of a cracked AMO
  if (amo_pending_) {
    amo_pending_ = false;
    ClwUop expected = amo_second_;
    expected.ftq_idx = uop.ftq_idx;
    expected.eob = uop.eob;
    if (uop.pc != expected.pc || uop.inst_count != 0) {
      fail(cycle, "expected the second half of the AMO at 0x%" PRIx64 ", got pc 0x%" PRIx64 " count %u",
           expected.pc, uop.pc, uop.inst_count);
      return Match::kFail;
    }
    compare_fields(cycle, expected, uop, trace_.stream[amo_item_].commit);
    held.first_item = amo_item_ + 1;
    held.items = 0;
    held.last_commit = trace_.stream[amo_item_].commit;
    chain_valid_ = true;
    chain_ftq_ = uop.ftq_idx;
    chain_eob_ = uop.eob;
    return Match::kTake;
  }

  if (deliver_item_ >= trace_.stream.size()) {
    // Past the end of the trace nothing is checked or retired
    squashing_ = true;
    ++figures_.discarded;
    return Match::kDrop;
  }
  const StreamItem& item = trace_.stream[deliver_item_];
  if (uop.pc != item.pc) {
    fail(cycle, "expected pc 0x%" PRIx64 " (record %u%s), rename delivered pc 0x%" PRIx64 " ftq %u offset %u",
         item.pc, item.commit, item.trapper ? ", the trapping instruction after it" : "", uop.pc, uop.ftq_idx,
         uop.offset);
    return Match::kFail;
  }

  // Block chaining on one path
  if (chain_valid_) {
    const uint32_t expected_ftq = chain_eob_ ? (chain_ftq_ + 1) % kFtqEntries : chain_ftq_;
    if (uop.ftq_idx != expected_ftq) {
      fail(cycle, "pc 0x%" PRIx64 " has ftq %u after a micro-op of ftq %u with eob %u", uop.pc, uop.ftq_idx,
           chain_ftq_, chain_eob_);
    }
  }
  chain_valid_ = true;
  chain_ftq_ = uop.ftq_idx;
  chain_eob_ = uop.eob;

  held.first_item = deliver_item_;

  // Trapping instruction: any micro-op, or a fetch fault, that ends the path
  if (item.trapper) {
    if (uop.inst_count == 2) {
      fail(cycle, "trapping instruction at 0x%" PRIx64 " delivered as a fused pair", uop.pc);
    }
    if (uop.exc_valid && uop.exc_cause != CLW_EXC_INST_PAGE_FAULT && uop.exc_cause != CLW_EXC_INST_ACCESS_FAULT &&
        uop.exc_cause != CLW_EXC_ILLEGAL_INST) {
      fail(cycle, "exception micro-op at 0x%" PRIx64 " with cause %u", uop.pc, uop.exc_cause);
    }
    held.items = 1;
    held.last_commit = item.commit;
    held.end = End::kTrap;
    squashing_ = true;
    ++deliver_item_;
    return Match::kTake;
  }

  const uint32_t commit = item.commit;
  const ClwCommit& record = trace_.records[commit];

  // Exception micro-op where Spike retired the instruction: only an injected AXI error or L2 TLB
  // access fault may do this
  if (uop.exc_valid) {
    uint64_t physical = uop.exc_tval;
    if (translation_on() && !translate(memory_, static_cast<uint32_t>(satp_ >> 60), satp_ & ((uint64_t{1} << 44) - 1),
                                       uop.exc_tval, physical)) {
      physical = ~uint64_t{0};
    }
    const bool second_page = uop.exc_tval == uop.pc + 2 && (uop.exc_tval >> 12) != (uop.pc >> 12);
    const bool walk_fault = tlb_.page_failed(uop.exc_tval) && (uop.exc_tval == uop.pc || second_page);
    const bool injected = axi_.line_failed(physical) || walk_fault;
    if (uop.exc_cause == CLW_EXC_INST_ACCESS_FAULT && injected) {
      held.items = 0;
      held.last_commit = commit;
      held.end = End::kRetry;
      squashing_ = true;
      return Match::kTake;
    }
    fail(cycle, "exception micro-op (cause %u, tval 0x%" PRIx64 ") at pc 0x%" PRIx64
                " where the trace retires record %u",
         uop.exc_cause, uop.exc_tval, uop.pc, commit);
    return Match::kFail;
  }

  // Expected micro-op from the decoder model, with a possible fusion partner
  std::vector<ClwDecodeInst> group;
  const uint64_t window = uop.pc & ~uint64_t{31};
  auto add_inst = [&](uint32_t index) {
    ClwDecodeInst inst;
    inst.pc = trace_.records[index].pc;
    inst.bits = trace_.records[index].inst;
    inst.ftq_idx = uop.ftq_idx;
    inst.offset = static_cast<uint8_t>((inst.pc + instruction_bytes(inst.bits) - 2 - window) / 2);
    group.push_back(inst);
  };
  add_inst(commit);
  const bool next_in_group = deliver_item_ + 1 < trace_.stream.size() && !trace_.stream[deliver_item_ + 1].trapper &&
                             trace_.records[commit + 1].pc == record.pc + instruction_bytes(record.inst);
  if (uop.inst_count == 2 || (uop.inst_count == 1 && !uop.eob && next_in_group)) {
    if (!next_in_group) {
      fail(cycle, "fused micro-op at 0x%" PRIx64 " but the next retired instruction does not follow it", uop.pc);
      return Match::kFail;
    }
    add_inst(commit + 1);
  }
  group.back().eob = uop.eob;
  group.back().pred_taken = uop.pred_taken;
  group.back().pred_target = uop.pred_target;
  std::vector<ClwUop> expected;
  clw_decode_group(group.data(), group.size(), expected);
  if (expected.empty()) {
    fail(cycle, "decoder model gives no micro-op for record %u", commit);
    return Match::kFail;
  }
  compare_fields(cycle, expected[0], uop, commit);

  held.items = uop.inst_count == 2 ? 2 : 1;
  held.last_commit = commit + held.items - 1;
  if (trace_.info[commit].decoded.amo && uop.inst_count == 1) {
    held.amo_head = true;
    amo_pending_ = true;
    amo_item_ = deliver_item_;
    amo_second_ = expected.size() > 1 ? expected[1] : expected[0];
  }
  deliver_item_ += held.items;

  // Control transfer outcome from the trace
  const ClwOutcome& outcome = trace_.info[held.last_commit].outcome;
  if (uop.cti_kind != CLW_CTI_NONE) {
    held.cti = true;
    held.cond = uop.cti_kind == CLW_CTI_COND;
    held.taken = outcome.taken;
    held.target = outcome.taken ? outcome.target : outcome.successor;
    held.mispredict = uop.pred_taken != outcome.taken || (outcome.taken && uop.pred_target != outcome.target);
    if (held.mispredict) {
      held.end = End::kMispredict;
      squashing_ = true;
    }
  }
  if (trace_.info[held.last_commit].flush_after != FlushAfter::kNone && held.end == End::kNone) {
    held.end = End::kFlushAfter;
    squashing_ = true;
  }
  if (held.end == End::kNone && trace_.records[held.last_commit].trap &&
      !trace_.interrupt_after(held.last_commit) && deliver_item_ < trace_.stream.size() &&
      !trace_.stream[deliver_item_].trapper) {
    fail(cycle, "record %u traps but has no trapping instruction after it", held.last_commit);
  }
  state_after(held.last_commit);
  return Match::kTake;
}

void BackendModel::compare_fields(uint64_t cycle, const ClwUop& expected_in, const ClwUop& actual, uint32_t commit) {
  ClwUop expected = expected_in;
  expected.ftq_idx = actual.ftq_idx;
  expected.eob = actual.eob;
  expected.from_uopc = actual.from_uopc;
  if (expected != actual) {
    fail(cycle, "micro-op at 0x%" PRIx64 " (record %u) differs from the decoder model: %s", actual.pc, commit,
         clw_uop_diff(expected, actual).c_str());
  }
}

// DELIVERED BYTES
bool BackendModel::translation_on() const { return priv_ != 3 && (satp_ >> 60) != 0; }

bool BackendModel::fetch_address(uint64_t virtual_address, uint64_t& physical_address) const {
  if (!translation_on()) {
    physical_address = virtual_address;
    return true;
  }
  return translate_fetch(memory_, static_cast<uint32_t>(satp_ >> 60), satp_ & ((uint64_t{1} << 44) - 1), priv_,
                         virtual_address, physical_address);
}

void BackendModel::check_bytes(uint64_t cycle, const ClwUop& uop) {
  // After a store to a page table the front end may still use the old
  // mapping until sfence.vma, so translated fetches are not checked then
  if (uop.exc_valid || (translation_on() && memory_.tables_changed())) {
    return;
  }
  uint64_t low_address = 0;
  if (!fetch_address(uop.pc, low_address) || !memory_.in_ram(low_address, 2)) {
    fail(cycle, "micro-op at 0x%" PRIx64 " delivered without a fault from an address that must fault", uop.pc);
    return;
  }
  ++figures_.bytes_checked;
  for (uint16_t low : memory_.halfword_versions(low_address)) {
    if ((low & 3) != 3) {
      uint32_t expanded = 0;
      if (clw_rvc_expand(low, expanded) && expanded == uop.inst) {
        return;
      }
      continue;
    }
    uint64_t high_address = low_address + 2;
    if (((uop.pc + 2) & (MemoryModel::kPageBytes - 1)) == 0 &&
        (!fetch_address(uop.pc + 2, high_address) || !memory_.in_ram(high_address, 2))) {
      fail(cycle, "micro-op at 0x%" PRIx64 " delivered without a fault on its second page", uop.pc);
      return;
    }
    for (uint16_t high : memory_.halfword_versions(high_address)) {
      if ((static_cast<uint32_t>(high) << 16 | low) == uop.inst) {
        return;
      }
    }
  }
  fail(cycle, "micro-op at 0x%" PRIx64 " carries inst 0x%08x, which memory never held there since the last fence.i",
       uop.pc, uop.inst);
}

// REDIRECT LATENCY AND RESTORED STATE
// The restart block is the first one looked up in the micro-op cache after the
// redirect. It reaches s0 two cycles after the request at the earliest, so
// lookups before that belong to blocks that the redirect kills.
void BackendModel::observe_events(uint64_t cycle, bool ar_valid, uint64_t ar_address, bool walk_valid,
                                  uint64_t walk_vpn, bool reads, bool uopc_lookup, bool uopc_hit) {
  if (!watch_.active || cycle < watch_.start) {
    return;
  }
  if (cycle == watch_.start) {
    check_residency(cycle);
    watch_.walk_until = cycle + kDecoderRedirectLimit;
    watch_.read_until = cycle + kDecoderRedirectLimit;
  }

  // Once replacement may have removed a needed page, a walk of it shows that
  // it did. The restart block's own walk waits for every walk of another
  // page that holds the L2 TLB port, so each such walk moves the end of the
  // walk window on by the limit.
  const uint32_t mode = static_cast<uint32_t>(satp_ >> 60);
  bool walk_needed = false;
  bool walk_other = tlb_.busy() || walk_valid;
  for (int need = 0; need < watch_.needs; ++need) {
    const uint64_t page = TlbModel::vpn_of(watch_.virtual_lines[need], mode);
    const bool walked = tlb_.walking(watch_.virtual_lines[need]) ||
                        (walk_valid && TlbModel::vpn_of(walk_vpn << 12, mode) == page);
    walk_needed |= walked;
    walk_other &= !walked;
  }
  if (cycle <= watch_.walk_until) {
    if (translation_on() && tlb_.replaced() && walk_needed) {
      watch_.miss = true;
    }
    if (walk_other) {
      watch_.walk_until = std::max(watch_.walk_until, cycle + kDecoderRedirectLimit);
    }
  }

  // Likewise a read within the limit shows a replaced line. A hit touches
  // its way, and no line write follows a redirect for six cycles, so a read
  // that the restart block's own hit leaves behind comes later than that.
  // The restart block's own read waits in the AR register behind a read of
  // another line until axi_arready, so each such read moves the end of the
  // read window on by the limit, as walks do for the walk window.
  if (cycle <= watch_.read_until) {
    bool read_other = ar_valid;
    for (int need = 0; need < watch_.needs; ++need) {
      const uint64_t line = watch_.lines[need];
      const bool read_needed = ar_valid && (ar_address & ~uint64_t{63}) == line;
      read_other &= !read_needed;
      if (watch_.translated[need] && axi_.set_replaced(line) && (axi_.line_active(line) >= cycle || read_needed)) {
        watch_.miss = true;
      }
    }
    if (read_other) {
      watch_.read_until = std::max(watch_.read_until, cycle + kDecoderRedirectLimit);
    }
  }
  if (cycle <= watch_.start + kDecoderRedirectLimit) {
    watch_.reads |= reads;
  }
  if (uopc_lookup && !watch_.uopc_looked_up && cycle >= watch_.start + kRestartCycles) {
    watch_.uopc_looked_up = true;
    watch_.uopc_hit = uopc_hit;
  }
}

// A restart that a newer redirect overtook is closed in the newer one's
// cycle. If lane 0 then holds the restart pc, the first micro-op did reach
// rename and only the back end dropped it, as the kill rule requires.
// Otherwise it had not reached rename by this cycle.
void BackendModel::rename_seen(uint64_t cycle, int valid_lanes, uint64_t lane0_pc, uint64_t lane0_shown) {
  if (!overtaken_.active) {
    return;
  }
  const Watch old = overtaken_;
  overtaken_ = Watch{};
  if (valid_lanes > 0 && lane0_pc == old.pc && lane0_shown > old.start) {
    ++figures_.restarts_dropped;
    end_redirect(cycle, lane0_shown, old, ", and the back end dropped it for a newer redirect");
    return;
  }
  ++figures_.restarts_overtaken;
  const uint32_t limit = redirect_limit(old);
  if (limit != 0 && cycle - old.start > limit) {
    fail(cycle, "%s sent in cycle %" PRIu64 " to 0x%" PRIx64 " had not reached rename after %" PRIu64
                " cycles %s (limit %u), when a newer redirect overtook it",
         old.what, old.start, old.pc, cycle - old.start,
         old.uopc_hit ? "from a micro-op cache hit" : "through the decoders with an I-cache hit", limit);
  }
}

// A restart that hit in the micro-op cache is held to its own limit whatever
// the I-cache did, because the I-cache is not on its path. A decoder restart
// with a miss in its window has no limit.
uint32_t BackendModel::redirect_limit(const Watch& watch) const {
  if (watch.uopc_hit) {
    return settings_.uopc_redirect_limit ? kUopcRedirectLimit : 0;
  }
  return watch.miss ? 0 : kDecoderRedirectLimit;
}

void BackendModel::end_redirect(uint64_t cycle, uint64_t shown, const Watch& watch, const char* how) {
  const uint64_t latency = shown - watch.start;
  if (watch.uopc_hit) {
    figures_.uopc.add(latency);
  } else if (watch.miss) {
    figures_.decoder_miss.add(latency);
  } else {
    figures_.decoder_hit.add(latency);
    figures_.restarts_beside_fills += watch.reads;
    if (watch.straddle && std::strcmp(watch.what, "mispredict") == 0) {
      ++figures_.straddle_mispredicts;
    } else if (watch.straddle && std::strcmp(watch.what, kFlushNames[kFlushInterrupt]) == 0) {
      ++figures_.straddle_interrupts;
    }
  }
  const uint32_t limit = redirect_limit(watch);
  if (limit != 0 && latency > limit) {
    fail(cycle, "%s sent in cycle %" PRIu64 " to 0x%" PRIx64 " reached rename after %" PRIu64 " cycles %s (limit %u)%s",
         watch.what, watch.start, watch.pc, latency,
         watch.uopc_hit ? "from a micro-op cache hit" : "through the decoders with an I-cache hit", limit, how);
  }
}

void BackendModel::restart_seen(uint64_t cycle, uint64_t start_pc, const std::array<uint64_t, 10>& ghist,
                                uint16_t path, bool ras_seen, uint8_t tos, const std::array<uint64_t, 32>& ras) {
  // The newest redirect to this pc; older ones were overtaken by it. A restart
  // that matches none comes from an early redirect and is not checked here.
  // The block of a redirect sent in c0 reaches s0 in c2 at the earliest, so
  // a restart seen sooner belongs to an older redirect to the same pc.
  int found = -1;
  for (int index = static_cast<int>(pending_.size()) - 1; index >= 0; --index) {
    if (pending_[index].pc == start_pc && cycle >= pending_[index].cycle + kRestartCycles) {
      found = index;
      break;
    }
  }
  if (found < 0) {
    return;
  }
  const Pending pending = pending_[found];
  pending_.erase(pending_.begin(), pending_.begin() + found + 1);
  ++figures_.restarts_checked;
  loop_armed_ = true;
  loop_armed_cycle_ = cycle;
  loop_pending_ = pending;

  const ClwState& state = pending.state;
  for (int word = 0; word < 10; ++word) {
    if (ghist[word] != state.ghist[word]) {
      const uint64_t differ = ghist[word] ^ state.ghist[word];
      const int bit = word * 64 + __builtin_ctzll(differ);
      fail(cycle, "after the %s, global history bit %d is %d, the model has %d", describe(pending).c_str(), bit, static_cast<int>((ghist[word] >> (bit % 64)) & 1),
           static_cast<int>((state.ghist[word] >> (bit % 64)) & 1));
      break;
    }
  }
  if (path != state.path) {
    fail(cycle, "after the %s, path history is 0x%04x, the model has 0x%04x", describe(pending).c_str(), path,
         state.path);
  }
  if (!ras_seen) {
    fail(cycle, "no return stack report in the restart cycle");
    return;
  }
  if (tos != state.ras_tos) {
    fail(cycle, "after the %s, return stack tos is %u, the model has %u", describe(pending).c_str(), tos,
         state.ras_tos);
  }
  for (int entry = 0; entry < 32; ++entry) {
    if (ras[entry] != state.ras[entry]) {
      fail(cycle, "after the %s, return stack entry %d is 0x%" PRIx64 ", the model has 0x%" PRIx64,
           describe(pending).c_str(), entry, ras[entry], state.ras[entry]);
      break;
    }
  }
}

// An exact overlay slot has counted every taken prediction of its branch since
// the last not-taken one, so it must hold the model's iteration whenever the
// model's entry is valid, holds the same tag and has some confidence.
void BackendModel::loop_overlay_seen(uint64_t cycle, bool reported, const std::array<OverlaySlot, 4>& overlay) {
  if (!loop_armed_ || cycle == loop_armed_cycle_) {
    return;
  }
  loop_armed_ = false;
  if (!reported) {
    fail(cycle, "no loop overlay report in the cycle after the restart block");
    return;
  }
  const ClwState& state = loop_pending_.state;
  for (int slot = 0; slot < 4; ++slot) {
    const OverlaySlot& held = overlay[slot];
    const ClwState::LoopEntry& trained = state.loop[held.entry];
    if (!held.valid || !held.exact || !trained.valid || trained.tag != held.tag || trained.confidence == 0 ||
        trained.gap) {
      continue;
    }
    ++figures_.loop_slots_checked;
    if (held.iteration != trained.iteration) {
      fail(cycle, "after the %s, loop overlay slot %d (entry %d, tag 0x%05x) has iteration %u, the model has %u",
           describe(loop_pending_).c_str(), slot, held.entry, held.tag, held.iteration, trained.iteration);
    }
  }
}

std::string BackendModel::describe(const Pending& pending) const {
  char text[240];
  if (pending.commit < 0) {
    std::snprintf(text, sizeof text, "%s sent in cycle %" PRIu64 " to 0x%" PRIx64 " with nothing retired since reset",
                  pending.what, pending.cycle, pending.pc);
  } else {
    const ClwCommit& record = trace_.records[pending.commit];
    const ClwOutcome& outcome = trace_.info[pending.commit].outcome;
    std::snprintf(text, sizeof text,
                  "%s sent in cycle %" PRIu64 " to 0x%" PRIx64 ", state after record %" PRId64
                  " (pc 0x%" PRIx64 ", inst 0x%08x, kind %u, %s)",
                  pending.what, pending.cycle, pending.pc, pending.commit, record.pc, record.inst, outcome.kind,
                  outcome.taken ? "taken" : "not taken");
  }
  return text;
}

void BackendModel::check_pending(uint64_t cycle) {
  constexpr uint64_t kRestartTimeout = 1000;
  if (!pending_.empty() && cycle - pending_.back().cycle > kRestartTimeout) {
    fail(cycle, "no restart block at 0x%" PRIx64 " in s0 within %" PRIu64 " cycles of the %s sent in cycle %" PRIu64,
         pending_.back().pc, kRestartTimeout, pending_.back().what, pending_.back().cycle);
    pending_.clear();
  }
}
