#include "clw_predictor.h"

#include <algorithm>

#include "clw_decode_model.h"
#include "clw_rvc.h"

namespace {

bool parity16(uint32_t value) {
  value &= 0xffff;
  value ^= value >> 8;
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return value & 1;
}

uint32_t width_mask(int width) { return (1u << width) - 1; }

constexpr int kLastHalfword = 15;

bool is_return(uint8_t kind) { return kind == CLW_CTI_RET || kind == CLW_CTI_RET_CALL; }

}  // namespace

constexpr std::array<int, ClwHistory::kTables> ClwHistory::kLength;
constexpr std::array<int, ClwHistory::kTables> ClwHistory::kTagWidth;

// HISTORY
void ClwHistory::reset() {
  words_.fill(0);
  path_ = 0;
  fold_index_.fill(0);
  fold_tag0_.fill(0);
  fold_tag1_.fill(0);
}

void ClwHistory::hash(uint64_t b, uint64_t t, bool& g0, bool& g1) {
  const uint32_t x = static_cast<uint32_t>(((b >> 1) ^ (t >> 1)) & 0xffff);
  g0 = parity16(x & 0x5555);
  g1 = parity16(x & 0xaaaa);
}

void ClwHistory::push_taken(uint64_t b, uint64_t t) {
  bool g0 = false;
  bool g1 = false;
  hash(b, t, g0, g1);
  shift_in(g0, g1);
  path_ = static_cast<uint16_t>(((path_ << 1) ^ (b >> 1)) & 0xffff);
}

void ClwHistory::shift_in(bool g0, bool g1) {
  // Folds first, because they need the two bits about to leave each length
  for (int table = 0; table < kTables; ++table) {
    const int length = kLength[table];
    const bool oldest = bit(length - 1);
    const bool second_oldest = bit(length - 2);
    fold_index_[table] = fold_step(fold_index_[table], length, kIndexWidth, g0, g1, oldest, second_oldest);
    fold_tag0_[table] = fold_step(fold_tag0_[table], length, kTagWidth[table], g0, g1, oldest, second_oldest);
    fold_tag1_[table] = fold_step(fold_tag1_[table], length, kTagWidth[table] - 1, g0, g1, oldest, second_oldest);
  }

  for (int word = kWords - 1; word > 0; --word) {
    words_[word] = (words_[word] << 2) | (words_[word - 1] >> 62);
  }
  words_[0] = (words_[0] << 2) | (static_cast<uint64_t>(g1) << 1) | static_cast<uint64_t>(g0);
}

uint32_t ClwHistory::fold_direct(int length, int width) const {
  uint32_t fold = 0;
  for (int k = 0; k < length; ++k) {
    fold ^= static_cast<uint32_t>(bit(k)) << (k % width);
  }
  return fold;
}

ClwTageHistory ClwHistory::tage_view() const {
  ClwTageHistory view;
  view.path = path_;
  for (int table = 0; table < kTables; ++table) {
    view.fold_index[table] = static_cast<uint16_t>(fold_index_[table]);
    view.fold_tag0[table] = static_cast<uint16_t>(fold_tag0_[table]);
    view.fold_tag1[table] = static_cast<uint16_t>(fold_tag1_[table]);
  }
  return view;
}

uint32_t ClwHistory::fold_step(uint32_t fold, int length, int width, bool g0, bool g1, bool oldest,
                               bool second_oldest) {
  const uint32_t mask = width_mask(width);
  uint32_t value = fold ^ (static_cast<uint32_t>(oldest) << ((length - 1) % width)) ^
                   (static_cast<uint32_t>(second_oldest) << ((length - 2) % width));
  value = ((value << 2) | (value >> (width - 2))) & mask;
  return value ^ (static_cast<uint32_t>(g1) << 1) ^ static_cast<uint32_t>(g0);
}

// RETURN STACK
void ClwReturnStack::reset() {
  stack_.fill(0);
  tos_ = 0;
}

void ClwReturnStack::apply(uint8_t kind, uint64_t return_address) {
  const bool pop = kind == CLW_CTI_RET || kind == CLW_CTI_RET_CALL;
  const bool push = kind == CLW_CTI_CALL || kind == CLW_CTI_IND_CALL || kind == CLW_CTI_RET_CALL;
  if (pop) {
    tos_ = (tos_ - 1) & (kEntries - 1);
  }
  if (push) {
    tos_ = (tos_ + 1) & (kEntries - 1);
    stack_[tos_] = return_address;
  }
}

// BASE TABLE
uint32_t ClwBaseTable::index(uint64_t a, int slot) {
  const uint32_t hashed = static_cast<uint32_t>(((a >> 1) ^ (a >> 13)) & 0xfff);
  return (hashed << 1) | static_cast<uint32_t>(slot & 1);
}

void ClwBaseTable::train(uint64_t a, int slot, bool taken) {
  uint8_t& counter = counters_[index(a, slot)];
  if (taken && counter < 3) {
    ++counter;
  } else if (!taken && counter > 0) {
    --counter;
  }
}

// BTB
void ClwBtb::reset() {
  sets_.assign(kSets, std::array<ClwBtbEntry, kWays>{});
  round_robin_ = 0;
}

uint32_t ClwBtb::set_of(uint64_t a) {
  return static_cast<uint32_t>(((a >> 5) ^ (a >> 15) ^ (((a >> 1) & 0xf) << 6)) & 0x3ff);
}

uint32_t ClwBtb::tag_of(uint64_t a) {
  return static_cast<uint32_t>((((a >> 1) & 0xf) << 14) | ((a >> 25) & 0x3fff));
}

uint64_t ClwBtb::stored_target(uint64_t target) {
  const uint64_t low = target & 0x0000fffffffffffeull;
  return (low & (1ull << 47)) ? (low | 0xffff000000000000ull) : low;
}

int ClwBtb::lookup(uint64_t a) const {
  const auto& ways = sets_[set_of(a)];
  const uint32_t tag = tag_of(a);
  for (int way = 0; way < kWays; ++way) {
    if (ways[way].valid && ways[way].tag == tag) {
      return way;
    }
  }
  return -1;
}

int ClwBtb::allocate(uint32_t set) {
  for (int way = 0; way < kWays; ++way) {
    if (!sets_[set][way].valid) {
      return way;
    }
  }
  const int way = round_robin_;
  round_robin_ = (round_robin_ + 1) & (kWays - 1);
  return way;
}

// OUTCOME FROM THE TRACE
ClwOutcome clw_model_outcome(const ClwCommit& commit) {
  ClwOutcome outcome;
  outcome.length = static_cast<uint8_t>(clw_inst_length(commit.inst));
  outcome.successor = commit.pc + outcome.length;

  // A trap hides the successor behind the handler, so the epc stands in for it
  const uint64_t observed = commit.trap ? commit.trap_epc : commit.next_pc;

  const ClwDecoded decoded = clw_decode_inst(commit.inst);
  outcome.kind = decoded.legal ? decoded.uop.cti_kind : static_cast<uint8_t>(CLW_CTI_NONE);
  if (outcome.kind == CLW_CTI_COND) {
    const uint64_t target = commit.pc + decoded.uop.imm;
    if (observed != outcome.successor && observed == target) {
      outcome.taken = true;
      outcome.target = target;
      outcome.successor = target;
    }
  } else if (outcome.kind != CLW_CTI_NONE) {
    outcome.taken = true;
    outcome.target = decoded.jalr ? observed : commit.pc + decoded.uop.imm;
    outcome.successor = outcome.target;
  }

  outcome.redirect = commit.trap || commit.next_pc != outcome.successor;
  return outcome;
}

// BLOCKS
void ClwPredictor::reset() {
  history.reset();
  ras.reset();
  base.reset();
  btb.reset();
  tage.reset();
  corrector.reset();
  loop.reset();
  indirect.reset();
  loop_gap_.fill(false);
  stats = ClwStats{};
  open_ = false;
  block_ = Block{};
  next_valid_ = false;
  next_start_ = 0;
  next_skip_ = false;
}

void ClwPredictor::open_block(uint64_t pc) {
  block_ = Block{};
  const bool expected = next_valid_ && (pc == next_start_ || (next_skip_ && pc == next_start_ + 2));
  block_.start = expected ? next_start_ : pc;
  block_.base = block_.start & ~uint64_t{31};
  block_.set = ClwBtb::set_of(block_.start);
  block_.way = btb.lookup(block_.start);
  if (block_.way >= 0) {
    block_.entry = btb.entry(block_.set, block_.way);
  }

  const int first = static_cast<int>((block_.start >> 1) & 0xf);
  for (int slot = 0; slot < 2; ++slot) {
    block_.considered[slot] = block_.entry.slots[slot].valid && block_.entry.slots[slot].offset >= first;
  }
  predict_directions();

  // First taken slot in offset order
  std::array<int, 2> order = {0, 1};
  if (block_.entry.slots[1].offset < block_.entry.slots[0].offset) {
    std::swap(order[0], order[1]);
  }
  for (int slot : order) {
    if (!block_.considered[slot]) {
      continue;
    }
    const ClwBtbSlot& entry_slot = block_.entry.slots[slot];
    const bool taken = entry_slot.kind != CLW_CTI_COND || block_.predicted_taken[slot];
    if (taken) {
      block_.end_slot = slot;
      block_.end_offset = entry_slot.offset;
      break;
    }
  }

  // Indirect target of the end slot
  if (block_.end_slot >= 0) {
    const ClwBtbSlot& end = block_.entry.slots[block_.end_slot];
    block_.indirect_target = end.target;
    if ((end.kind == CLW_CTI_IND || end.kind == CLW_CTI_IND_CALL) && block_.indirect.provider > 0) {
      block_.indirect_target = block_.indirect.entries[block_.indirect.provider - 1].target;
      ++stats.indirect_provided;
    }
  }

  open_ = true;
  next_valid_ = false;
  next_skip_ = false;
  ++stats.blocks;
}

// DIRECTIONS
// Tagged tables, then the corrector, then a confident loop entry. The tables
// are read with the history before the block, which is the history now.
void ClwPredictor::predict_directions() {
  const uint64_t a = block_.start;
  const ClwTageHistory view = history.tage_view();
  block_.indirect = indirect.lookup(a, view);

  const bool conditional = (block_.considered[0] && block_.entry.slots[0].kind == CLW_CTI_COND) ||
                           (block_.considered[1] && block_.entry.slots[1].kind == CLW_CTI_COND);
  if (!conditional) {
    return;
  }
  block_.tage = tage.lookup(a, view, {base.get(a, 0), base.get(a, 1)});
  const std::array<bool, 2> tage_taken = {block_.tage.slots[0].taken, block_.tage.slots[1].taken};
  const std::array<uint8_t, 2> confidence = {block_.tage.slots[0].conf, block_.tage.slots[1].conf};
  block_.corrector =
      corrector.lookup(a, tage_taken, confidence, history.path(), ClwCorrector::global_folds(history.recent()));

  for (int slot = 0; slot < 2; ++slot) {
    if (!block_.considered[slot] || block_.entry.slots[slot].kind != CLW_CTI_COND) {
      continue;
    }
    bool taken = block_.corrector.slots[slot].taken;
    if (block_.corrector.slots[slot].reversed) {
      ++stats.corrector_reversals;
    }
    const ClwLoopHit hit = loop.lookup(a, block_.entry.slots[slot].offset);
    if (hit.entry >= 0 && hit.confident) {
      if (hit.taken != taken) {
        ++stats.loop_overrides;
      }
      taken = hit.taken;
    }
    block_.predicted_taken[slot] = taken;
  }
}

void ClwPredictor::train_directions() {
  const uint64_t a = block_.start;
  bool trained = false;
  for (int slot = 0; slot < 2; ++slot) {
    if (block_.considered[slot] && block_.entry.slots[slot].kind == CLW_CTI_COND && block_.executed[slot]) {
      base.train(a, slot, block_.taken[slot]);
      if (block_.tage.slots[slot].taken != block_.taken[slot]) {
        ++stats.tage_wrong;
      }
      if (block_.corrector.slots[slot].taken != block_.taken[slot]) {
        ++stats.corrector_wrong;
      }
      tage.update(block_.tage, slot, block_.taken[slot]);
      corrector.update(block_.corrector, slot, block_.taken[slot]);
      trained = true;
    }
  }
  if (trained) {
    tage.end_block();
  }

  train_loop(loop);

  // An exit or an allocation starts the entry's count afresh
  for (int slot = 0; slot < 2; ++slot) {
    if (block_.considered[slot] && block_.entry.slots[slot].kind == CLW_CTI_COND && block_.executed[slot] &&
        !block_.taken[slot]) {
      const int entry = loop.lookup(a, block_.entry.slots[slot].offset).entry;
      if (entry >= 0) {
        loop_gap_[entry] = false;
      }
    }
  }
}

// Loop entries in offset order
void ClwPredictor::train_loop(ClwLoopPredictor& table) const {
  std::array<int, 2> order = {0, 1};
  if (block_.entry.slots[1].offset < block_.entry.slots[0].offset) {
    std::swap(order[0], order[1]);
  }
  for (int slot : order) {
    if (block_.considered[slot] && block_.entry.slots[slot].kind == CLW_CTI_COND && block_.executed[slot]) {
      table.update(block_.start, block_.entry.slots[slot].offset, block_.taken[slot], block_.predicted_taken[slot]);
    }
  }
}

ClwLoopPredictor ClwPredictor::loop_after_retired() const {
  ClwLoopPredictor table = loop;
  if (open_) {
    train_loop(table);
  }
  return table;
}

void ClwPredictor::close_block(bool taken_end, int end_offset, uint8_t end_kind, uint64_t end_target) {
  const uint64_t a = block_.start;
  train_directions();

  // Indirect tables
  if (taken_end && (end_kind == CLW_CTI_IND || end_kind == CLW_CTI_IND_CALL)) {
    const bool has_predicted = block_.end_slot >= 0 && block_.end_offset == end_offset;
    indirect.update(block_.indirect, end_target, has_predicted, block_.predicted_target);
  }

  // Drop slots that hold no such branch
  ClwBtbEntry updated = block_.entry;
  for (int slot = 0; slot < 2; ++slot) {
    if (block_.considered[slot] && !block_.seen[slot] && block_.entry.slots[slot].offset <= block_.judged_upto) {
      updated.slots[slot].valid = false;
    }
  }

  // Rewrite or insert the taken transfer
  bool inserted = false;
  if (taken_end) {
    ClwBtbSlot transfer;
    transfer.valid = true;
    transfer.offset = static_cast<uint8_t>(end_offset);
    transfer.kind = end_kind;
    transfer.target = ClwBtb::stored_target(end_target);

    int match = -1;
    for (int slot = 0; slot < 2; ++slot) {
      if (updated.slots[slot].valid && updated.slots[slot].offset == end_offset) {
        match = slot;
      }
    }
    if (match >= 0) {
      updated.slots[match].kind = end_kind;
      updated.slots[match].target = transfer.target;
    } else {
      inserted = true;
      if (!updated.slots[0].valid) {
        updated.slots[0] = transfer;
      } else if (!updated.slots[1].valid) {
        updated.slots[1] = transfer;
      } else if (end_offset > updated.slots[0].offset) {
        updated.slots[1] = transfer;
      } else {
        updated.slots[1] = updated.slots[0];
        updated.slots[0] = transfer;
      }
    }
  }

  // Valid slots first, in offset order
  const bool swap = (!updated.slots[0].valid && updated.slots[1].valid) ||
                    (updated.slots[0].valid && updated.slots[1].valid && updated.slots[1].offset < updated.slots[0].offset);
  if (swap) {
    std::swap(updated.slots[0], updated.slots[1]);
  }
  for (auto& slot : updated.slots) {
    if (!slot.valid) {
      slot = ClwBtbSlot{};
    }
  }

  if (inserted && end_kind == CLW_CTI_COND) {
    const int slot = (updated.slots[0].valid && updated.slots[0].offset == end_offset) ? 0 : 1;
    base.set(a, slot, 2);
  }

  // Write back or allocate
  const bool any_valid = updated.slots[0].valid || updated.slots[1].valid;
  if (block_.way >= 0) {
    if (!any_valid) {
      btb.invalidate(block_.set, block_.way);
    } else if (updated != block_.entry) {
      btb.write(block_.set, block_.way, updated);
    }
  } else if (inserted) {
    updated.valid = true;
    updated.tag = ClwBtb::tag_of(a);
    btb.write(block_.set, btb.allocate(block_.set), updated);
  }

  open_ = false;
}

// The entry keeps its other slot, moved down to slot 0, or is invalidated
void ClwPredictor::remove_end_slot() {
  ClwBtbEntry updated = block_.entry;
  updated.slots[block_.end_slot] = ClwBtbSlot{};
  if (block_.end_slot == 0) {
    std::swap(updated.slots[0], updated.slots[1]);
  }
  if (updated.slots[0].valid) {
    btb.write(block_.set, block_.way, updated);
  } else {
    btb.invalidate(block_.set, block_.way);
  }
}

ClwRetireInfo ClwPredictor::retire(const ClwCommit& commit) {
  ClwRetireInfo info;
  info.outcome = clw_model_outcome(commit);
  const ClwOutcome& outcome = info.outcome;

  // Block that holds the instruction
  if (open_) {
    const bool inside = commit.pc >= block_.start && commit.pc < block_.base + 32;
    if (!inside) {
      close_block(false, 0, CLW_CTI_NONE, 0);
    }
  }
  if (!open_) {
    open_block(commit.pc);
    info.block_start = true;
  }
  const int position = static_cast<int>((commit.pc - block_.base) >> 1);

  // A taken slot below the first instruction, after a straddle, leaves the block empty.
  // Predecode drops it, and the first instruction starts a block of its own. The
  // early redirect removes the slot, and no other table trains.
  if (block_.judged_upto < 0 && block_.end_slot >= 0 && block_.end_offset < position) {
    ++stats.false_slots;
    --stats.blocks;
    remove_end_slot();
    open_ = false;
    next_valid_ = false;
    open_block(commit.pc);
  }
  info.block_pc = block_.start;

  const int last = position + outcome.length / 2 - 1;
  const bool cti = outcome.kind != CLW_CTI_NONE;

  // Prediction for this instruction
  for (int slot = 0; slot < 2; ++slot) {
    if (!block_.considered[slot] || block_.entry.slots[slot].offset != last || !cti) {
      continue;
    }
    block_.seen[slot] = true;
    block_.executed[slot] = true;
    block_.taken[slot] = outcome.taken;
    if (slot == block_.end_slot) {
      const ClwBtbSlot& entry_slot = block_.entry.slots[slot];
      info.pred_taken = true;
      info.pred_target = is_return(entry_slot.kind) ? ras.top() : block_.indirect_target;
      block_.predicted_target = info.pred_target;
    }
  }
  block_.judged_upto = last;

  // A conditional branch outside every slot of its block is not counted by its loop entry
  if (outcome.kind == CLW_CTI_COND) {
    bool tracked = false;
    for (int slot = 0; slot < 2; ++slot) {
      tracked = tracked || (block_.considered[slot] && block_.entry.slots[slot].offset == last &&
                            block_.entry.slots[slot].kind == CLW_CTI_COND);
    }
    const int entry = tracked ? -1 : loop.lookup(block_.start, last).entry;
    if (entry >= 0) {
      loop_gap_[entry] = true;
    }
  }

  // Statistics
  ++stats.instructions;
  if (cti) {
    ++stats.ctis;
    info.mispredict = info.pred_taken != outcome.taken || (outcome.taken && info.pred_target != outcome.target);
    if (info.mispredict) {
      ++stats.mispredicts;
    }
  }
  if (outcome.taken) {
    ++stats.taken_ctis;
  }
  if (outcome.kind == CLW_CTI_COND) {
    ++stats.cond_branches;
    info.cond_mispredict = info.pred_taken != outcome.taken;
    if (info.cond_mispredict) {
      ++stats.cond_mispredicts;
    }
  }
  if (outcome.redirect) {
    ++stats.redirects;
  }

  // Architectural state
  if (outcome.taken) {
    history.push_taken(commit.pc + outcome.length - 2, outcome.target);
    ras.apply(outcome.kind, commit.pc + outcome.length);
  }

  // End of block
  const bool reached_end = last >= block_.end_offset || last >= kLastHalfword;
  if (outcome.taken) {
    close_block(true, last, outcome.kind, outcome.target);
    next_start_ = commit.next_pc;
  } else if (outcome.redirect) {
    close_block(false, 0, CLW_CTI_NONE, 0);
    next_start_ = commit.next_pc;
  } else if (block_.end_slot >= 0 && reached_end) {
    // Predicted-taken slot not taken, or holding no such branch
    if (!(cti && last == block_.end_offset)) {
      ++stats.false_slots;
      block_.judged_upto = std::max(block_.judged_upto, block_.end_offset);
    }
    close_block(false, 0, CLW_CTI_NONE, 0);
    next_start_ = outcome.successor;
  } else if (reached_end) {
    close_block(false, 0, CLW_CTI_NONE, 0);
    next_start_ = block_.base + 32;
    next_skip_ = last > kLastHalfword;
  }
  if (!open_) {
    info.block_end = true;
    next_valid_ = true;
  }
  return info;
}
