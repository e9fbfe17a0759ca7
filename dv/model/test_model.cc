#include <algorithm>
#include <cstdio>
#include <random>
#include <sstream>
#include <vector>

#include "clw_commit_log.h"
#include "clw_decode_model.h"
#include "clw_model.h"
#include "clw_predictor.h"
#include "clw_rvc.h"

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const char* what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("  failed: %s\n", what);
  }
}

// Instruction encodings for the traces
constexpr uint32_t kNop = 0x00000013;
constexpr uint16_t kCompressedNop = 0x0001;

uint32_t beq(int32_t offset) { return clw_enc_b(0, 10, 11, offset); }
uint32_t bne(int32_t offset) { return clw_enc_b(1, 10, 11, offset); }
uint32_t jal(uint32_t rd, int32_t offset) { return clw_enc_j(rd, offset); }
uint32_t jalr(uint32_t rd, uint32_t rs1) { return clw_enc_i(0x67, rd, 0, rs1, 0); }

// Feeds a trace of (pc, inst) pairs, with next_pc taken from the following record
struct Trace {
  std::vector<ClwCommit> records;

  void add(uint64_t pc, uint32_t inst) {
    if (!records.empty()) {
      records.back().next_pc = pc;
    }
    ClwCommit commit;
    commit.pc = pc;
    commit.inst = inst;
    commit.next_pc = pc + clw_inst_length(inst);
    records.push_back(commit);
  }
};

// HISTORY AND PATH
void test_history_update() {
  std::printf("history and path update\n");
  ClwHistory history;

  // x = 0x0801 ^ 0x0080 = 0x0881, even bits {0}, odd bits {7, 11}
  history.push_taken(0x80001002, 0x80000100);
  check(history.bit(0) == 1 && history.bit(1) == 0, "first transfer gives g0 1, g1 0");
  check(history.path() == 0x0801, "path after the first transfer");

  // x = 0x0083 ^ 0x0800 = 0x0883, even bits {0}, odd bits {1, 7, 11}
  history.push_taken(0x80000106, 0x80001000);
  check(history.words()[0] == 0x7, "history bits 1, 1, 1, 0 after the second transfer");
  check(history.path() == 0x1081, "path after the second transfer");

  // Bits leave at position 1,023 and never come back
  for (int step = 0; step < 511; ++step) {
    history.shift_in(false, false);
  }
  check(history.bit(1022) == 1 && history.bit(1023) == 1, "oldest bits at 1,022 and 1,023");
  history.shift_in(false, false);
  bool empty = true;
  for (uint64_t word : history.words()) {
    empty = empty && word == 0;
  }
  check(empty, "history empty after 1,024 more bits");
}

// FOLDED HISTORY
void test_folds() {
  std::printf("folded history\n");

  // h[0..4] = 1, 0, 1, 1, 0 gives 1 ^ 4 ^ 8 for L 5 and W 11
  ClwHistory example;
  example.shift_in(false, true);  // h = 0,1
  example.shift_in(true, true);   // h = 1,1,0,1
  example.shift_in(true, false);  // h = 1,0,1,1,0,1
  check(example.fold_direct(5, 11) == 13, "F(h, 5, 11) of 1,0,1,1,0 is 13");
  check(example.fold_index(0) == 13, "incremental index fold of table 1 is 13");

  // L 9 and W 8: bit 8 wraps onto bit 0
  ClwHistory wrap;
  wrap.shift_in(true, false);
  for (int step = 0; step < 4; ++step) {
    wrap.shift_in(false, false);
  }
  check(wrap.bit(8) == 1 && wrap.fold_direct(9, 8) == 1, "bit 8 folds onto bit 0 for W 8");
  check(wrap.fold_tag0(1) == 1, "incremental tag fold of table 2 wraps bit 8");

  std::mt19937_64 random(20261220);
  bool all_match = true;
  for (int run = 0; run < 20 && all_match; ++run) {
    ClwHistory random_history;
    for (int step = 0; step < 1200 && all_match; ++step) {
      random_history.shift_in(random() & 1, random() & 1);
      for (int table = 0; table < ClwHistory::kTables; ++table) {
        const int length = ClwHistory::kLength[table];
        const int tag_width = ClwHistory::kTagWidth[table];
        all_match = all_match && random_history.fold_index(table) == random_history.fold_direct(length, 11) &&
                    random_history.fold_tag0(table) == random_history.fold_direct(length, tag_width) &&
                    random_history.fold_tag1(table) == random_history.fold_direct(length, tag_width - 1);
      }
    }
  }
  check(all_match, "incremental folds equal F(h, L, W) over 20 runs of 1,200 random shifts");
}

// RETURN STACK
void test_return_stack() {
  std::printf("return stack\n");
  ClwReturnStack ras;
  for (uint64_t call = 1; call <= 33; ++call) {
    ras.apply(CLW_CTI_CALL, 0x1000 * call);
  }
  check(ras.tos() == 1, "tos wraps to 1 after 33 pushes");
  check(ras.entries()[1] == 0x21000, "push 33 overwrote slot 1");
  check(ras.entries()[0] == 0x20000, "push 32 is in slot 0");
  check(ras.top() == 0x21000, "top is the newest call");
  ras.apply(CLW_CTI_RET, 0);
  check(ras.tos() == 0 && ras.top() == 0x20000, "pop returns to slot 0");
  ras.apply(CLW_CTI_RET, 0);
  check(ras.tos() == 31 && ras.top() == 0x1f000, "pop wraps below 0 to slot 31");
  ras.apply(CLW_CTI_RET_CALL, 0x7777);
  check(ras.tos() == 31 && ras.top() == 0x7777, "return and call replaces the top");
  ras.apply(CLW_CTI_IND, 0x8888);
  ras.apply(CLW_CTI_JUMP, 0x8888);
  check(ras.tos() == 31 && ras.top() == 0x7777, "jumps leave the stack alone");

  // After reset every entry and tos are zero, so a pop from empty predicts 0 and wraps to 31
  ras.reset();
  ras.apply(CLW_CTI_RET, 0);
  check(ras.tos() == 31 && ras.top() == 0, "pop from empty stack wraps with zero entries");
}

// BTB INSERTION ORDER
struct Step {
  int position;  // halfword in the window
  uint32_t inst;
  uint64_t next_pc;  // 0 for the sequential successor
};

void run_block(ClwPredictor& predictor, uint64_t window, const std::vector<Step>& steps) {
  for (const Step& step : steps) {
    ClwCommit commit;
    commit.pc = window + 2 * step.position;
    commit.inst = step.inst;
    commit.next_pc = step.next_pc ? step.next_pc : commit.pc + clw_inst_length(step.inst);
    predictor.retire(commit);
  }
}

ClwBtbSlot make_slot(int offset, uint8_t kind, uint64_t target) {
  ClwBtbSlot slot;
  slot.valid = true;
  slot.offset = static_cast<uint8_t>(offset);
  slot.kind = kind;
  slot.target = target;
  return slot;
}

void preset(ClwPredictor& predictor, uint64_t a, const ClwBtbSlot& slot0, const ClwBtbSlot& slot1) {
  ClwBtbEntry entry;
  entry.valid = true;
  entry.tag = ClwBtb::tag_of(a);
  entry.slots[0] = slot0;
  entry.slots[1] = slot1;
  predictor.btb.write(ClwBtb::set_of(a), 0, entry);
  predictor.base.set(a, 0, 0);
  predictor.base.set(a, 1, 0);
}

const ClwBtbEntry* entry_of(const ClwPredictor& predictor, uint64_t a) {
  const int way = predictor.btb.lookup(a);
  return way < 0 ? nullptr : &predictor.btb.entry(ClwBtb::set_of(a), way);
}

void test_btb_insertion() {
  std::printf("BTB insertion order\n");
  const uint64_t a = 0x80000040;  // a nonzero tag, so the swept tagged entries miss
  const uint64_t far = a + 0x800;
  const uint64_t away = 0x80100000;
  auto jal_to = [&](int position, uint64_t target) {
    return jal(0, static_cast<int32_t>(target - (a + 2 * position)));
  };
  auto beq_to = [&](int position, uint64_t target) {
    return beq(static_cast<int32_t>(target - (a + 2 * position)));
  };

  // Miss: a taken beq ending at halfword 10 is allocated into slot 0
  {
    ClwPredictor predictor;
    run_block(predictor, a, {{0, kNop, 0}, {2, kNop, 0}, {4, kNop, 0}, {6, kCompressedNop, 0},
                             {7, kCompressedNop, 0}, {9, beq_to(9, far), far}});
    run_block(predictor, far, {{0, kNop, away}});
    const ClwBtbEntry* entry = entry_of(predictor, a);
    check(predictor.btb.lookup(a) == 0, "miss allocates the lowest invalid way");
    check(entry && entry->slots[0].valid && entry->slots[0].offset == 10 && !entry->slots[1].valid,
          "first transfer takes slot 0 at offset 10");
    check(entry && entry->slots[0].kind == CLW_CTI_COND && entry->slots[0].target == far, "slot kind and target");
    check(predictor.base.get(a, 0) == 2, "inserted conditional sets its counter to 2");
  }

  // Full entry, transfer above slot 0: it replaces slot 1
  {
    ClwPredictor predictor;
    preset(predictor, a, make_slot(5, CLW_CTI_COND, far), make_slot(9, CLW_CTI_COND, far));
    run_block(predictor, a, {{0, kNop, 0}, {2, kNop, 0}, {4, bne(0x100), 0}, {6, kNop, 0},
                             {8, beq(0x100), 0}, {10, kNop, 0}, {12, jal_to(12, far), far}});
    run_block(predictor, far, {{0, kNop, away}});
    const ClwBtbEntry* entry = entry_of(predictor, a);
    check(entry && entry->slots[0].offset == 5 && entry->slots[0].kind == CLW_CTI_COND && entry->slots[1].offset == 13 &&
              entry->slots[1].kind == CLW_CTI_JUMP,
          "transfer above slot 0 replaces slot 1");
    check(predictor.base.get(a, 0) == 0 && predictor.base.get(a, 1) == 0, "not-taken slots train towards 0");
  }

  // Full entry, transfer below slot 0: it becomes slot 0 and slot 0 moves to slot 1
  {
    ClwPredictor predictor;
    preset(predictor, a, make_slot(5, CLW_CTI_COND, far), make_slot(9, CLW_CTI_COND, far));
    run_block(predictor, a, {{0, kNop, 0}, {2, jal_to(2, far), far}});
    run_block(predictor, far, {{0, kNop, away}});
    const ClwBtbEntry* entry = entry_of(predictor, a);
    check(entry && entry->slots[0].offset == 3 && entry->slots[0].kind == CLW_CTI_JUMP && entry->slots[1].offset == 5 &&
              entry->slots[1].kind == CLW_CTI_COND,
          "transfer below slot 0 becomes slot 0, old slot 0 moves to slot 1");
  }

  // One free slot: the transfer takes it and the slots are put in offset order
  {
    ClwPredictor predictor;
    preset(predictor, a, make_slot(9, CLW_CTI_COND, far), ClwBtbSlot{});
    run_block(predictor, a, {{0, kNop, 0}, {2, beq_to(2, far), far}});
    run_block(predictor, far, {{0, kNop, away}});
    const ClwBtbEntry* entry = entry_of(predictor, a);
    check(entry && entry->slots[0].offset == 3 && entry->slots[1].offset == 9, "free slot taken, offset order kept");
    check(predictor.base.get(a, 0) == 2, "new conditional in slot 0 sets counter 0 to 2");
  }

  // Slots that hold no branch are removed, and a matching taken slot is rewritten
  {
    ClwPredictor predictor;
    preset(predictor, a, make_slot(5, CLW_CTI_COND, far), make_slot(13, CLW_CTI_JUMP, far));
    run_block(predictor, a, {{0, kNop, 0}, {2, kNop, 0}, {4, kNop, 0}, {6, kNop, 0}, {8, kNop, 0},
                             {10, kNop, 0}, {12, jal_to(12, away), away}});
    run_block(predictor, away, {{0, kNop, far}});
    const ClwBtbEntry* entry = entry_of(predictor, a);
    check(entry && entry->slots[0].offset == 13 && entry->slots[0].target == away && !entry->slots[1].valid,
          "false slot removed, taken slot takes the new target");
  }

  // An entry left with no valid slot is invalidated
  {
    ClwPredictor predictor;
    preset(predictor, a, make_slot(5, CLW_CTI_COND, far), ClwBtbSlot{});
    run_block(predictor, a, {{0, kNop, 0}, {2, kNop, 0}, {4, kNop, 0}, {6, kNop, 0}, {8, kNop, 0},
                             {10, kNop, 0}, {12, kNop, 0}, {14, kNop, 0}});
    check(predictor.btb.lookup(a) < 0, "entry with no slot left is invalidated");
  }
}

// BTB REPLACEMENT
void test_btb_replacement() {
  std::printf("BTB replacement\n");
  ClwPredictor predictor;
  const uint64_t far = 0x90000000;

  // Starts 1 << 25 apart share set 0 and differ in tag
  auto taken_block = [&](uint64_t start) {
    ClwCommit jump;
    jump.pc = start;
    jump.inst = jal(0, static_cast<int32_t>(far - start));
    jump.next_pc = far;
    predictor.retire(jump);
    ClwCommit landing;
    landing.pc = far;
    landing.inst = kNop;
    landing.next_pc = far + 4;
    predictor.retire(landing);
    ClwCommit exit;
    exit.pc = far + 4;
    exit.inst = kNop;
    exit.next_pc = 0x70000000;
    predictor.retire(exit);
  };
  std::vector<uint64_t> starts;
  for (uint64_t k = 0; k < 6; ++k) {
    starts.push_back(0x80000000 + (k << 25));
  }
  check(ClwBtb::set_of(starts[0]) == ClwBtb::set_of(starts[5]), "starts share a set");
  for (int k = 0; k < 4; ++k) {
    taken_block(starts[k]);
    check(predictor.btb.lookup(starts[k]) == k, "free ways fill from way 0");
  }
  check(predictor.btb.round_robin() == 0, "round-robin counter idle while ways are free");
  taken_block(starts[4]);
  check(predictor.btb.lookup(starts[4]) == 0 && predictor.btb.lookup(starts[0]) < 0, "fifth entry replaces way 0");
  check(predictor.btb.round_robin() == 1, "counter advances after a replacement");
  taken_block(starts[5]);
  check(predictor.btb.lookup(starts[5]) == 1 && predictor.btb.lookup(starts[1]) < 0, "sixth entry replaces way 1");

  // Set and tag of a known start
  // a[14:5] = 0x22b and a[24:15] = 0x246
  check(ClwBtb::set_of(0x0000000001234560ull) == 0x06d, "set is a[14:5] ^ a[24:15]");
  check(ClwBtb::set_of(0x000000000123457aull) == 0x32d, "start offset 13 moves the set by 13 << 6");
  check(ClwBtb::tag_of(0x000000400200001aull) == ((0xdu << 14) | 0x2001u), "tag is a[4:1] over a[38:25]");
  check(ClwBtb::stored_target(0x0000912345678ffeull) == 0xffff912345678ffeull, "target sign-extended from bit 47");
}

// CONDITIONAL LOOP
// nop and bne back to it, then a jal back to the nop after each pass
Trace loop_trace(uint64_t loop, int iterations, int passes) {
  Trace trace;
  for (int pass = 0; pass < passes; ++pass) {
    for (int iteration = 0; iteration < iterations; ++iteration) {
      trace.add(loop, kNop);
      trace.add(loop + 4, bne(-4));
    }
    trace.add(loop + 8, jal(0, -8));
  }
  return trace;
}

void test_loop_mpki() {
  std::printf("conditional loop\n");
  ClwModel model;
  const uint64_t loop = 0x80000100;
  Trace trace = loop_trace(loop, 10, 3);
  trace.add(loop, kNop);
  for (const ClwCommit& commit : trace.records) {
    model.retire(commit);
  }
  const ClwStats stats = model.stats();
  check(stats.cond_branches == 30, "30 conditional branches");
  // First pass: miss then weakly taken, and the exit. Later passes: only the exit.
  check(stats.cond_mispredicts == 4, "4 conditional mispredicts");
  std::printf("  instructions %llu, conditional mispredicts %llu, blocks %llu\n",
              static_cast<unsigned long long>(stats.instructions),
              static_cast<unsigned long long>(stats.cond_mispredicts), static_cast<unsigned long long>(stats.blocks));
}

// BLOCKS ACROSS A STRADDLE
void test_straddle() {
  std::printf("straddling instruction\n");
  ClwPredictor predictor;
  const uint64_t window = 0x80000200;
  Trace trace;
  for (int position = 0; position < 15; ++position) {
    trace.add(window + 2 * position, kCompressedNop);
  }
  trace.add(window + 30, kNop);
  trace.add(window + 34, kCompressedNop);
  std::vector<ClwRetireInfo> infos;
  for (const ClwCommit& commit : trace.records) {
    infos.push_back(predictor.retire(commit));
  }
  check(infos[15].block_end, "block ends with the straddling instruction");
  check(infos[16].block_start && infos[16].block_pc == window + 32, "next block starts at the window base");

  // A taken slot at halfword 0 of that block lies below its first instruction
  ClwPredictor emptied;
  const uint64_t next = window + 32;
  ClwBtbSlot slot;
  slot.valid = true;
  slot.offset = 0;
  slot.kind = CLW_CTI_JUMP;
  slot.target = 0x80004000;
  ClwBtbEntry entry;
  entry.valid = true;
  entry.tag = ClwBtb::tag_of(next);
  entry.slots[0] = slot;
  emptied.btb.write(ClwBtb::set_of(next), 0, entry);
  infos.clear();
  for (const ClwCommit& commit : trace.records) {
    infos.push_back(emptied.retire(commit));
  }
  check(infos[16].block_start && infos[16].block_pc == window + 34, "slot below the first instruction restarts there");
  check(emptied.btb.lookup(next) < 0 && emptied.stats.false_slots == 1, "the dropped block removes its only slot");
  check(emptied.stats.blocks == 2, "the dropped block is not counted");

  // With a second slot the entry stays, holding that slot alone
  ClwPredictor kept;
  ClwBtbSlot other = slot;
  other.offset = 9;
  other.kind = CLW_CTI_COND;
  entry.slots[1] = other;
  kept.btb.write(ClwBtb::set_of(next), 0, entry);
  for (const ClwCommit& commit : trace.records) {
    kept.retire(commit);
  }
  const ClwBtbEntry& left = kept.btb.entry(ClwBtb::set_of(next), 0);
  check(kept.btb.lookup(next) == 0 && left.slots[0].valid && left.slots[0].offset == 9 && !left.slots[1].valid,
        "the dropped block keeps the other slot in slot 0");

  // A second pass over the same code finds no empty block
  for (const ClwCommit& commit : trace.records) {
    emptied.retire(commit);
  }
  check(emptied.stats.false_slots == 1, "the removed slot does not drop the block again");
}

// STATE THROUGH THE MODEL
void test_state() {
  std::printf("state after calls and returns\n");
  ClwModel model;
  const uint64_t caller = 0x80000400;
  const uint64_t callee = 0x80000800;
  Trace trace;
  trace.add(caller, jal(1, static_cast<int32_t>(callee - caller)));
  trace.add(callee, kNop);
  trace.add(callee + 4, jalr(0, 1));
  trace.add(caller + 4, kNop);
  std::vector<ClwState> states;
  for (const ClwCommit& commit : trace.records) {
    model.retire(commit);
    states.push_back(model.state());
  }
  check(states[0].ras_tos == 1 && states[0].ras[1] == caller + 4, "call pushes the return address");
  check(states[2].ras_tos == 0, "return pops");

  ClwHistory expected;
  expected.push_taken(caller + 2, callee);
  check(states[0].ghist[0] == expected.words()[0] && states[0].path == expected.path(), "history after the call");
  expected.push_taken(callee + 6, caller + 4);
  check(states[2].ghist[0] == expected.words()[0] && states[2].path == expected.path(), "history after the return");
  check(states[3] == states[2], "a plain instruction changes nothing");
}

// TRACE RULES
void test_trace_rules() {
  std::printf("outcomes from the trace\n");
  const uint64_t pc = 0x80000040;

  // Taken branch whose target traps: the epc gives the direction
  ClwCommit branch;
  branch.pc = pc;
  branch.inst = beq(0x20);
  branch.next_pc = 0x80000800;
  branch.trap = true;
  branch.trap_epc = pc + 0x20;
  ClwOutcome outcome = clw_model_outcome(branch);
  check(outcome.kind == CLW_CTI_COND && outcome.taken && outcome.target == pc + 0x20 && outcome.redirect,
        "branch before a trap is taken to the epc");
  branch.trap_epc = pc + 4;
  outcome = clw_model_outcome(branch);
  check(!outcome.taken && outcome.redirect, "branch before a trap at its successor is not taken");

  ClwCommit plain;
  plain.pc = pc;
  plain.inst = kCompressedNop;
  plain.next_pc = 0x80000800;
  outcome = clw_model_outcome(plain);
  check(outcome.length == 2 && outcome.kind == CLW_CTI_NONE && outcome.redirect, "plain instruction with a jump is a redirect");

  ClwCommit ret;
  ret.pc = pc;
  ret.inst = 0x8082;  // c.jr ra
  ret.next_pc = 0x80000123;
  outcome = clw_model_outcome(ret);
  check(outcome.kind == CLW_CTI_RET && outcome.taken && outcome.target == 0x80000123 && !outcome.redirect,
        "c.jr ra is a return to the next pc");

  ClwCommit link_swap;
  link_swap.pc = pc;
  link_swap.inst = jalr(5, 1);
  link_swap.next_pc = 0x80000200;
  check(clw_model_outcome(link_swap).kind == CLW_CTI_RET_CALL, "jalr t0, ra is return and call");
  link_swap.inst = jalr(1, 1);
  check(clw_model_outcome(link_swap).kind == CLW_CTI_IND_CALL, "jalr ra, ra is a call");

  // Base table index {a[12:1] ^ a[24:13], s}: 0x003 ^ 0x801
  check(ClwBaseTable::index(0x0000000001002006ull, 1) == 0x1005, "base table index");

  // Returns predict from the stack top, so the second pass has no mispredict
  ClwModel model;
  const uint64_t caller = 0x80000400;
  const uint64_t callee = 0x80000800;
  Trace trace;
  for (int pass = 0; pass < 3; ++pass) {
    trace.add(caller, jal(1, static_cast<int32_t>(callee - caller)));
    trace.add(callee, 0x8082);
    trace.add(caller + 4, jal(0, -4));
  }
  trace.add(caller, kNop);
  uint64_t last_pass_mispredicts = 0;
  for (size_t n = 0; n < trace.records.size(); ++n) {
    const ClwRetireInfo info = model.retire(trace.records[n]);
    if (n >= 3 && info.mispredict) {
      ++last_pass_mispredicts;
    }
  }
  check(model.stats().mispredicts == 3 && last_pass_mispredicts == 0, "call, return and jump mispredict only on the first pass");
}

// RANDOM STREAM
// Random control transfers checked against history and stack rebuilt from the list of taken transfers
void test_random_stream() {
  std::printf("random stream against direct recomputation\n");
  std::mt19937_64 random(99);
  ClwModel model;
  std::vector<bool> history;  // newest first
  uint16_t path = 0;
  std::vector<uint64_t> stack(32, 0);
  unsigned tos = 0;

  uint64_t pc = 0x80000000;
  bool all_match = true;
  for (int step = 0; step < 20000 && all_match; ++step) {
    const unsigned pick = random() % 8;
    const int32_t offset = static_cast<int32_t>((random() % 512) * 2) - 512;
    ClwCommit commit;
    commit.pc = pc;
    uint8_t kind = CLW_CTI_NONE;
    bool taken = false;
    uint64_t target = 0;
    const uint32_t link = (random() & 1) ? 1 : 5;
    switch (pick) {
      case 0:
        commit.inst = beq(offset & ~1);
        kind = CLW_CTI_COND;
        taken = (offset & ~1) != 4 && (random() & 1);
        target = pc + static_cast<int64_t>(offset & ~1);
        break;
      case 1:
        commit.inst = jal(link, offset);
        kind = CLW_CTI_CALL;
        taken = true;
        target = pc + static_cast<int64_t>(offset);
        break;
      case 2:
        commit.inst = jalr(0, link);
        kind = CLW_CTI_RET;
        taken = true;
        target = 0x80000000 + (random() % 4096) * 2;
        break;
      case 3:
        commit.inst = jalr(link, link == 1 ? 5 : 1);
        kind = CLW_CTI_RET_CALL;
        taken = true;
        target = 0x80000000 + (random() % 4096) * 2;
        break;
      case 4:
        commit.inst = 0x8082;  // c.jr ra
        kind = CLW_CTI_RET;
        taken = true;
        target = 0x80000000 + (random() % 4096) * 2;
        break;
      case 5:
        commit.inst = jal(0, offset);
        kind = CLW_CTI_JUMP;
        taken = true;
        target = pc + static_cast<int64_t>(offset);
        break;
      default:
        commit.inst = (random() & 1) ? kNop : kCompressedNop;
        break;
    }
    const uint64_t length = clw_inst_length(commit.inst);
    commit.next_pc = taken ? target : pc + length;
    model.retire(commit);

    if (taken) {
      const uint64_t b = pc + length - 2;
      const uint32_t x = static_cast<uint32_t>(((b >> 1) ^ (target >> 1)) & 0xffff);
      int even = 0;
      int odd = 0;
      for (int bit = 0; bit < 16; ++bit) {
        if ((x >> bit) & 1) {
          (bit % 2 ? odd : even) += 1;
        }
      }
      history.insert(history.begin(), {static_cast<bool>(even & 1), static_cast<bool>(odd & 1)});
      history.resize(std::min<size_t>(history.size(), ClwState::kHistoryBits));
      path = static_cast<uint16_t>((path << 1) ^ ((b >> 1) & 0xffff));
      if (kind == CLW_CTI_RET || kind == CLW_CTI_RET_CALL) {
        tos = (tos + 31) % 32;
      }
      if (kind == CLW_CTI_CALL || kind == CLW_CTI_RET_CALL) {
        tos = (tos + 1) % 32;
        stack[tos] = pc + length;
      }
    }

    const ClwState state = model.state();
    bool match = state.path == path && state.ras_tos == tos;
    for (int slot = 0; slot < 32; ++slot) {
      match = match && state.ras[slot] == stack[slot];
    }
    for (int k = 0; k < ClwState::kHistoryBits; ++k) {
      const bool expected = k < static_cast<int>(history.size()) && history[k];
      match = match && state.ghist_bit(k) == expected;
    }
    all_match = all_match && match;
    pc = commit.next_pc;
  }
  check(all_match, "history, path and stack after each of 20,000 random instructions");
}

// COMMIT LOG
void test_commit_log() {
  std::printf("commit log reader\n");
  std::istringstream log(
      "core   0: 3 0x0000000080002010 (0xff440413) x8  0x0000000080003000\n"
      "core   0: 3 0x0000000080002014 (0x4481) x9  0x0000000000000000\n"
      "core   0: exception trap_illegal_instruction, epc 0x0000000080002016\n"
      "core   0:           tval 0x0000000000000000\n"
      "core   0: exception trap_instruction_page_fault, epc 0x00000000800020c0\n"
      "core   0: 1 0x00000000800020c0 (0x34102573) x10 0x0000000080002016\n");
  std::vector<ClwCommit> records;
  std::string error;
  const bool ok = clw_read_commit_log(log, records, error);
  check(ok && records.size() == 3, "three commit records");
  if (records.size() == 3) {
    check(records[0].next_pc == 0x80002014 && !records[0].trap, "sequential record");
    check(records[1].inst == 0x4481 && records[1].next_pc == 0x800020c0 && records[1].trap &&
              records[1].trap_epc == 0x80002016,
          "record before a trap keeps the first epc");
    check(records[2].priv == 1, "privilege from the log");
  }
}

// DECODE GROUPS
std::vector<ClwUop> decode(const std::vector<uint32_t>& words, uint64_t pc = 0x80001000) {
  std::vector<ClwDecodeInst> group;
  for (uint32_t word : words) {
    ClwDecodeInst inst;
    inst.pc = pc;
    inst.bits = word;
    inst.ftq_idx = 7;
    inst.offset = static_cast<uint8_t>(((pc >> 1) & 0xf) + clw_inst_length(word) / 2 - 1);
    group.push_back(inst);
    pc += clw_inst_length(word);
  }
  if (!group.empty()) {
    group.back().eob = true;
  }
  std::vector<ClwUop> uops;
  clw_decode_group(group.data(), group.size(), uops);
  return uops;
}

ClwReg x(uint8_t index) {
  ClwReg reg;
  reg.valid = true;
  reg.index = index;
  return reg;
}

void test_fusion() {
  std::printf("fusion\n");
  const uint32_t lui_a0 = clw_enc_u(0x37, 10, 0x12345000);
  const uint32_t addi_a0_a1 = clw_enc_i(0x13, 10, 0, 11, 4);
  const uint32_t addi_a0_a0 = clw_enc_i(0x13, 10, 0, 10, -4);

  std::vector<ClwUop> uops = decode({lui_a0, addi_a0_a1});
  check(uops.size() == 2 && uops[0].fusion == CLW_FUSE_NONE && uops[1].fusion == CLW_FUSE_NONE,
        "lui a0 then addi a0, a1, 4 does not fuse");

  uops = decode({lui_a0, addi_a0_a0});
  check(uops.size() == 1, "lui a0 then addi a0, a0 fuse");
  if (uops.size() == 1) {
    const ClwUop& fused = uops[0];
    check(fused.fusion == CLW_FUSE_LUI_ADDI && fused.uop_class == CLW_UC_INT && fused.inst_count == 2,
          "lui pair class and count");
    check(fused.imm == 0x12345000ull - 4 && fused.rd == x(10) && !fused.rs1.valid && !fused.rs2.valid,
          "lui pair value and registers");
    check(fused.pc == 0x80001000 && fused.inst == lui_a0 && fused.offset == 3 && fused.eob, "lui pair pc, inst, offset and eob");
  }

  uops = decode({clw_enc_u(0x37, 10, static_cast<int32_t>(0x80000000u)), clw_enc_i(0x13, 10, 0, 10, 0x7ff)});
  check(uops.size() == 1 && uops[0].imm == 0xffffffff800007ffull, "U immediate sign-extends before the add");

  uops = decode({0x6505, 0x0505});
  check(uops.size() == 1 && uops[0].imm == 0x1001 && uops[0].inst == clw_enc_u(0x37, 10, 0x1000) && uops[0].offset == 1,
        "c.lui and c.addi fuse, inst expanded");

  uops = decode({clw_enc_u(0x17, 6, 0x1000), clw_enc_i(0x67, 0, 0, 6, 8)});
  check(uops.size() == 2, "auipc t1 then jalr x0, 8(t1) does not fuse");

  std::vector<ClwDecodeInst> group(2);
  group[0].pc = 0x80002000;
  group[0].bits = clw_enc_u(0x17, 1, 0x10000);
  group[0].offset = 1;
  group[1].pc = 0x80002004;
  group[1].bits = clw_enc_i(0x67, 1, 0, 1, -16);
  group[1].offset = 3;
  group[1].eob = true;
  group[1].pred_taken = true;
  group[1].pred_target = 0x80012000;
  uops.clear();
  clw_decode_group(group.data(), group.size(), uops);
  check(uops.size() == 1 && uops[0].fusion == CLW_FUSE_AUIPC_JALR && uops[0].uop_class == CLW_UC_JUMP &&
            uops[0].cti_kind == CLW_CTI_IND_CALL && uops[0].imm == 0x10000 - 16 && uops[0].pred_taken &&
            uops[0].pred_target == 0x80012000 && uops[0].offset == 3 && uops[0].rd == x(1),
        "auipc ra then jalr ra, -16(ra) fuse into an indirect call");

  uops = decode({clw_enc_u(0x37, 0, 0x1000), clw_enc_i(0x13, 0, 0, 0, 1)});
  check(uops.size() == 2, "rd x0 does not fuse");

  uops = decode({lui_a0, lui_a0, addi_a0_a0});
  check(uops.size() == 2 && uops[0].fusion == CLW_FUSE_NONE && uops[1].fusion == CLW_FUSE_LUI_ADDI,
        "second lui pairs with the addi");

  const std::vector<ClwUop> first = decode({kNop, lui_a0});
  const std::vector<ClwUop> second = decode({addi_a0_a0}, 0x80001008);
  check(first.size() == 2 && second.size() == 1 && second[0].fusion == CLW_FUSE_NONE, "pair split across groups does not fuse");
}

void test_decode_fields() {
  std::printf("decode fields\n");

  // amoswap.w a0, a0, (a1)
  std::vector<ClwUop> uops = decode({clw_enc_r(0x2f, 10, 2, 11, 10, 0x04)});
  check(uops.size() == 2, "AMO cracks into two micro-ops");
  if (uops.size() == 2) {
    check(uops[0].uop_class == CLW_UC_AMO_LOAD && uops[0].inst_count == 1 && !uops[0].rd.valid &&
              uops[0].rs1 == x(11) && !uops[0].rs2.valid && !uops[0].eob,
          "load half");
    check(uops[1].uop_class == CLW_UC_AMO_STORE && uops[1].inst_count == 0 && uops[1].rd == x(10) &&
              uops[1].rs1 == x(11) && uops[1].rs2 == x(10) && uops[1].eob,
          "store half");
    check(uops[0].pc == uops[1].pc && uops[0].inst == uops[1].inst && uops[0].offset == uops[1].offset,
          "halves share pc, inst and offset");
  }

  uops = decode({clw_enc_r(0x2f, 10, 3, 11, 0, 0x08)});
  check(uops.size() == 1 && uops[0].uop_class == CLW_UC_LOAD && !uops[0].rs2.valid, "lr.d is one load");
  uops = decode({clw_enc_r(0x2f, 10, 3, 11, 1, 0x08)});
  check(uops.size() == 1 && uops[0].exc_valid, "lr.d with rs2 not 0 is illegal");

  uops = decode({clw_enc_r(0x33, 0, 0, 0, 1, 0)});
  check(uops.size() == 1 && !uops[0].rd.valid && !uops[0].rs1.valid && uops[0].rs2 == x(1), "x0 fields are invalid");

  uops = decode({clw_enc_r(0x53, 1, 7, 0, 2, 0x01)});
  check(uops.size() == 1 && uops[0].rs1.valid && uops[0].rs1.fp && uops[0].rs1.index == 0, "f0 is a valid FP source");

  uops = decode({clw_enc_i(0x73, 10, 5, 5, 0x300)});
  check(uops.size() == 1 && uops[0].uop_class == CLW_UC_CSR && uops[0].imm == ((5u << 12) | 0x300) && !uops[0].rs1.valid,
        "csrrwi immediate holds uimm and CSR");

  uops = decode({clw_enc_i(0x13, 10, 1, 11, 63)});
  check(uops.size() == 1 && uops[0].imm == 63, "slli takes a 6-bit shift");
  uops = decode({clw_enc_i(0x1b, 10, 1, 11, 32)});
  check(uops.size() == 1 && uops[0].exc_valid, "slliw with bit 25 set is illegal");

  // Prediction fields only on control transfers
  std::vector<ClwDecodeInst> group(2);
  group[0].bits = kNop;
  group[0].pred_taken = true;
  group[0].pred_target = 0x1234;
  group[1].pc = 4;
  group[1].bits = beq(0x40);
  group[1].pred_target = 0x5678;
  uops.clear();
  clw_decode_group(group.data(), group.size(), uops);
  check(uops.size() == 2 && !uops[0].pred_taken && uops[0].pred_target == 0, "no prediction on a plain micro-op");
  check(uops.size() == 2 && uops[1].cti_kind == CLW_CTI_COND && !uops[1].pred_taken && uops[1].pred_target == 0,
        "target zero when not predicted taken");
}

void test_exceptions() {
  std::printf("exception micro-ops\n");
  std::vector<ClwUop> uops = decode({kNop, 0x0000, kNop});
  check(uops.size() == 2, "group ends at an illegal instruction");
  if (uops.size() == 2) {
    const ClwUop& exception = uops[1];
    check(exception.uop_class == CLW_UC_EXCEPTION && exception.exc_valid && exception.exc_cause == CLW_EXC_ILLEGAL_INST &&
              exception.exc_tval == 0 && exception.inst == 0 && exception.eob && exception.inst_count == 1,
          "illegal RVC zero");
    check(exception.pc == 0x80001004 && exception.offset == 2, "exception keeps pc and offset");
  }

  uops = decode({0xffffffff});
  check(uops.size() == 1 && uops[0].exc_tval == 0xffffffff && uops[0].inst == 0xffffffff, "illegal 32-bit bits in tval");

  uops = decode({0x6101});
  check(uops.size() == 1 && uops[0].exc_valid && uops[0].exc_tval == 0x6101, "c.addi16sp with nzimm 0 is illegal");

  std::vector<ClwDecodeInst> group(2);
  group[0].pc = 0x80000ffe;
  group[0].bits = kNop;
  group[0].offset = 16;
  group[0].fault = true;
  group[0].fault_cause = CLW_EXC_INST_PAGE_FAULT;
  group[0].fault_tval = 0x80001000;
  group[1].bits = kNop;
  uops.clear();
  clw_decode_group(group.data(), group.size(), uops);
  check(uops.size() == 1 && uops[0].exc_cause == CLW_EXC_INST_PAGE_FAULT && uops[0].exc_tval == 0x80001000 &&
            uops[0].inst == 0 && uops[0].offset == 16 && uops[0].eob,
        "fetch fault on the second halfword");
}

void test_packing() {
  std::printf("micro-op packing\n");
  std::mt19937_64 random(7);
  bool round_trip = true;
  for (int n = 0; n < 1000; ++n) {
    ClwUop uop;
    uop.pc = random();
    uop.ftq_idx = random() & 0x3f;
    uop.offset = random() & 0x1f;
    uop.eob = random() & 1;
    uop.inst_count = random() & 3;
    uop.inst = static_cast<uint32_t>(random());
    uop.uop_class = random() & 0xf;
    uop.fusion = random() & 3;
    uop.rd = ClwReg{static_cast<bool>(random() & 1), static_cast<bool>(random() & 1), static_cast<uint8_t>(random() & 0x1f)};
    uop.rs3 = ClwReg{true, false, 31};
    uop.imm = random();
    uop.cti_kind = random() & 7;
    uop.pred_taken = random() & 1;
    uop.pred_target = random();
    uop.exc_valid = random() & 1;
    uop.exc_cause = random() & 0xf;
    uop.exc_tval = random();
    uop.from_uopc = random() & 1;
    uint32_t words[kClwUopWords];
    clw_uop_pack(uop, words);
    round_trip = round_trip && clw_uop_unpack(words) == uop;
  }
  check(round_trip, "pack and unpack round trip");

  // from_uopc is the struct's bit 0, exc_tval the 64 bits above it and pc its top 64
  ClwUop uop;
  uop.from_uopc = true;
  uop.exc_tval = 0x0123456789abcdefull;
  uop.pc = 0x8000000000000001ull;
  uint32_t words[kClwUopWords];
  clw_uop_pack(uop, words);
  check(words[0] == 0x13579bdf && words[1] == 0x02468acf && (words[2] & 1) == 0,
        "from_uopc and exc_tval in words 0 to 2");
  check(((words[10] >> 25) & 1) == 1 && ((words[8] >> 26) & 1) == 1, "pc occupies bits 345 down to 282");
}

// TAGGED TABLES
void test_tagged() {
  std::printf("tagged tables\n");
  ClwTageHistory history;
  history.path = 0xabcd;
  history.fold_index[0] = 0x155;
  history.fold_tag0[0] = 0x3c;
  history.fold_tag1[0] = 0x55;
  // a[11:1] = 0x33c, a[22:12] = 0x345, a[12:1] = 0xb3c
  const uint64_t a = 0x12345678;
  check(ClwTage::index_of(1, a, history) == 0x121, "table 1 index with a 5-bit path term");
  check(ClwTage::tag_of(1, a, history) == 0xaa, "table 1 tag cut to 8 bits");
  check(ClwTage::index_of(10, a, history) == 0x3a1, "table 10 index folds 16 path bits to 11");
  check(ClwTage::tag_of(10, a, history) == 0xb3c, "table 10 tag with zero folds");

  // A miss allocates in table 1, which then hands over the base direction while new
  ClwTage tage;
  const ClwTageHistory zero;
  const uint64_t b = 0x80000040;
  ClwTageLookup first = tage.lookup(b, zero, {1, 1});
  check(first.slots[0].provider == 0 && !first.slots[0].taken && first.slots[0].conf == 0, "no hit predicts from base");
  tage.update(first, 0, true);
  const ClwTageEntry& allocated = tage.entry(1, first.index[0]);
  check(allocated.tag == first.tag[0] && allocated.ctr == 0 && allocated.u == 0, "allocation in table 1, ctr 0");
  check(tage.allocations() == 1, "allocation counted");

  ClwTageLookup second = tage.lookup(b, zero, {1, 1});
  check(second.slots[0].provider == 1 && second.slots[0].new_provider, "new provider in table 1");
  check(!second.slots[0].taken && second.slots[0].conf == 1 && second.slots[0].weak, "new provider hands over base");
  check(second.slots[1].provider == 0, "slot 1 reads the other entry");
  tage.update(second, 0, true);
  check(tage.entry(1, second.index[0]).ctr == 1 && tage.entry(1, second.index[0]).u == 1, "provider trained and useful");
  check(tage.use_alt() == -1, "use-alternate counts down when the alternate was wrong");
  check(tage.entry(2, second.index[1]).tag == second.tag[1] && tage.allocations() == 2, "next allocation in table 2");

  ClwTageLookup third = tage.lookup(b, zero, {1, 1});
  check(third.slots[0].provider == 2 && third.slots[0].alternate == 1, "provider 2 over alternate 1");
  check(third.slots[0].taken && third.slots[0].pp, "negative use-alternate keeps the new provider");
  check(third.slots[0].conf == 1 && third.slots[0].ctr == 0, "hand-over describes the new provider");

  // No free entry above the provider: every u drops by one
  ClwTage full;
  const uint64_t c = 0x80000080;
  for (int table = 1; table <= ClwTage::kTables; ++table) {
    ClwTageEntry entry;
    entry.tag = static_cast<uint16_t>(ClwTage::tag_of(table, c, zero) ^ 1);
    entry.u = 2;
    full.set_entry(table, ClwTage::index_of(table, c, zero), entry);
  }
  ClwTageLookup busy = full.lookup(c, zero, {0, 0});
  full.update(busy, 0, true);
  bool all_dropped = true;
  for (int table = 1; table <= ClwTage::kTables; ++table) {
    all_dropped = all_dropped && full.entry(table, busy.index[table - 1]).u == 1;
  }
  check(all_dropped && full.allocations() == 1, "useful counters drop and the allocation is counted");

  // The 4,096th allocation halves every useful counter after its block
  ClwTage wrap;
  ClwTageEntry marked;
  marked.tag = 0x55;
  marked.u = 3;
  wrap.set_entry(7, 100, marked);
  std::mt19937_64 random(5);
  for (int count = 0; count < ClwTage::kUsefulPeriod; ++count) {
    const uint64_t pc = 0x80000000 + (random() & 0xffffe);
    ClwTageLookup lookup = wrap.lookup(pc, zero, {0, 0});
    wrap.update(lookup, 0, !lookup.slots[0].taken);
    if (count + 1 < ClwTage::kUsefulPeriod) {
      wrap.end_block();
    }
  }
  check(wrap.useful_resets() == 0 && wrap.entry(7, 100).u == 3, "no reset before the block ends");
  wrap.end_block();
  check(wrap.useful_resets() == 1 && wrap.entry(7, 100).u == 1 && wrap.allocations() == 0, "halved at the wrap");
}

// STATISTICAL CORRECTOR
// Sets the nine counters of slot 0 so that they sum to target, which must be odd
void preset_sum(ClwCorrector& corrector, const ClwScLookup& lookup, int target) {
  std::array<int, 9> values{};
  int sum = 9;
  for (int table = 0; table < 9 && sum != target; ++table) {
    const int step = std::max(-32, std::min(31, (target - sum) / 2));
    values[table] = step;
    sum += 2 * step;
  }
  for (int table = 0; table < 9; ++table) {
    corrector.set_counter(table, lookup.slots[0].index[table], static_cast<int8_t>(values[table]));
  }
}

void test_corrector() {
  std::printf("statistical corrector\n");
  const uint64_t a = 0x80001234;
  check(ClwCorrector::bucket_of(a, 0) == 8 && ClwCorrector::bucket_of(a, 1) == 9, "bucket {a[7:5] ^ a[4:2], s}");
  check(ClwCorrector::local_index_of(a) == ((0x1au ^ 0x09u) & 0xff), "local history index a[8:1] ^ a[16:9]");
  const ClwScGlobalFolds folds{};
  const int bucket = ClwCorrector::bucket_of(a, 0);

  struct Corner {
    const char* name;
    int sum;
    uint8_t threshold;
    int8_t count;
    bool outcome;
    uint8_t new_threshold;
  };
  const Corner corners[] = {
      {"wrong at threshold with the count at 63 raises T", 35, 35, 63, false, 36},
      {"right at threshold with the count at -64 lowers T", -35, 35, -64, false, 34},
      {"T stays at 255 and the count wraps to 0", 255, 255, 63, false, 255},
      {"right at threshold 1 with the count at -64 lowers T to 0", -1, 1, -64, false, 0},
  };
  for (const Corner& corner : corners) {
    ClwCorrector corrector;
    ClwScLookup lookup = corrector.lookup(a, {false, false}, {0, 0}, 0, folds);
    preset_sum(corrector, lookup, corner.sum);
    corrector.set_bucket(bucket, corner.threshold, corner.count);
    lookup = corrector.lookup(a, {false, false}, {0, 0}, 0, folds);
    const int8_t before = corrector.counter(0, lookup.slots[0].index[0]);
    check(lookup.slots[0].sum == corner.sum && !lookup.slots[0].clears && !lookup.slots[0].reversed &&
              !lookup.slots[0].taken,
          "a sum at the threshold keeps the TAGE direction");
    corrector.update(lookup, 0, corner.outcome);
    check(corrector.threshold(bucket) == corner.new_threshold && corrector.threshold_counter(bucket) == 0, corner.name);
    check(corrector.counter(0, lookup.slots[0].index[0]) == before - 1, "counters trained at the threshold");
  }

  // One above the threshold reverses, and a right reversal trains nothing
  ClwCorrector corrector;
  ClwScLookup lookup = corrector.lookup(a, {false, false}, {0, 0}, 0, folds);
  preset_sum(corrector, lookup, 37);
  lookup = corrector.lookup(a, {false, false}, {0, 0}, 0, folds);
  check(lookup.slots[0].clears && lookup.slots[0].reversed && lookup.slots[0].taken, "a sum above T reverses TAGE");
  const int8_t before = corrector.counter(0, lookup.slots[0].index[0]);
  corrector.update(lookup, 0, true);
  check(corrector.counter(0, lookup.slots[0].index[0]) == before && corrector.threshold_counter(bucket) == 0,
        "a right corrector above T trains nothing");
  check(corrector.local(ClwCorrector::local_index_of(a)) == 1, "local history takes the outcome anyway");
}

// LOOP PREDICTOR
void test_loop_predictor() {
  std::printf("loop predictor\n");
  // a[8:5] = 0x3, a[20:9] = 0xa2b, a[32:21] = 0x091
  const uint64_t a = 0x12345660;
  check(ClwLoopPredictor::set_of(a) == 0x3, "set a[8:5]");
  check(ClwLoopPredictor::tag_of(a, 7) == ((7u << 12) | 0xabau), "tag offset over a[20:9] ^ a[32:21]");

  ClwLoopPredictor loop;
  loop.update(a, 7, false, false);
  check(loop.lookup(a, 7).entry < 0, "an exit predicted not taken does not allocate");
  loop.update(a, 7, false, true);
  const int entry = loop.lookup(a, 7).entry;
  check(entry == 4 * 3, "a missed exit allocates the lowest way");
  for (int pass = 0; pass < 4; ++pass) {
    for (int iteration = 0; iteration < 30; ++iteration) {
      loop.update(a, 7, true, true);
    }
    loop.update(a, 7, false, true);
  }
  check(loop.entry(entry).trip == 30 && loop.entry(entry).confidence == 3, "trip 30 confirmed three times");
  bool body_taken = true;
  for (int iteration = 0; iteration < 30; ++iteration) {
    body_taken = body_taken && loop.lookup(a, 7).confident && loop.lookup(a, 7).taken;
    loop.update(a, 7, true, true);
  }
  check(body_taken, "a confident entry predicts the body taken");
  const ClwLoopHit exit = loop.lookup(a, 7);
  check(exit.confident && !exit.taken, "and the exit not taken");

  // A branch that always falls through keeps a trip of 0 and never becomes confident
  ClwLoopPredictor straight;
  for (int k = 0; k < 6; ++k) {
    straight.update(a, 2, false, true);
  }
  const int flat = straight.lookup(a, 2).entry;
  check(flat >= 0 && straight.entry(flat).trip == 0 && straight.entry(flat).confidence == 0,
        "a trip of 0 gains no confidence");

  // A full set of young entries ages instead of allocating
  ClwLoopPredictor full;
  for (int offset = 0; offset < 4; ++offset) {
    full.update(a, offset, false, true);
  }
  full.update(a, 9, false, true);
  check(full.lookup(a, 9).entry < 0 && full.entry(4 * 3).age == 6, "no victim, every age drops by one");
  int attempts = 0;
  while (full.lookup(a, 9).entry < 0 && attempts < 10) {
    full.update(a, 9, false, true);
    ++attempts;
  }
  check(attempts == 7 && full.lookup(a, 9).entry == 4 * 3, "the lowest way replaced once its age reaches 0");
}

// INDIRECT PREDICTOR
void test_indirect() {
  std::printf("indirect predictor\n");
  ClwTageHistory history;
  history.path = 0x0f0f;
  history.fold_index[1] = 0x6aa;  // table 2 of the tagged tables
  history.fold_tag0[1] = 0x0f;
  history.fold_tag1[1] = 0x81;
  // a[9:1] = 0x13c, a[18:10] = 0x115
  const uint64_t a = 0x12345678;
  check(ClwIndirect::index_of(1, a, history) == ((0x13cu ^ 0x115u ^ 0x0aau ^ 0x3u ^ 0x10fu) & 0x1ff),
        "table 1 index from a, FI of table 2 and p[8:0]");
  check(ClwIndirect::tag_of(1, a, history) == ((0x115u ^ 0x0fu ^ 0x102u) & 0x1ff), "table 1 tag cut to 9 bits");

  ClwIndirect indirect;
  const uint64_t first = 0x80004000;
  const uint64_t second = 0x80005000;
  ClwIndirectLookup lookup = indirect.lookup(a, history);
  indirect.update(lookup, first, true, 0x80009000);
  lookup = indirect.lookup(a, history);
  check(lookup.provider == 1 && lookup.entries[0].target == first && lookup.entries[0].counter == 0,
        "a wrong target allocates in table 1");
  indirect.update(lookup, second, true, first);
  lookup = indirect.lookup(a, history);
  check(lookup.provider == 3 && lookup.entries[0].target == second && lookup.entries[2].target == second &&
            !lookup.entries[1].valid,
        "counter 0 takes the new target, and the skip bit passes over table 2");
  check(!indirect.skip(), "the skip bit flips with every allocation");
  indirect.update(lookup, second, true, second);
  lookup = indirect.lookup(a, history);
  check(lookup.entries[2].counter == 1 && lookup.entries[2].useful && lookup.entries[0].counter == 0,
        "a right provider counts up and becomes useful, no allocation");
}

// LOOP OVERRIDE IN THE MODEL
// 300 taken back-edges are more than the longest history can tell apart, so only the loop entry predicts the exit
void test_loop_override() {
  std::printf("loop override\n");
  ClwModel model;
  const Trace trace = loop_trace(0x80000400, 301, 7);
  uint64_t before_last = 0;
  for (size_t k = 0; k < trace.records.size(); ++k) {
    if (k == trace.records.size() - 603) {
      before_last = model.stats().cond_mispredicts;
    }
    model.retire(trace.records[k]);
  }
  const ClwStats stats = model.stats();
  check(stats.cond_mispredicts == before_last, "the last pass has no conditional mispredict");
  check(stats.loop_overrides >= 1, "the exit came from the loop entry");
  std::printf("  conditional mispredicts %llu, loop overrides %llu\n",
              static_cast<unsigned long long>(stats.cond_mispredicts),
              static_cast<unsigned long long>(stats.loop_overrides));
}

}  // namespace

int main() {
  test_history_update();
  test_folds();
  test_return_stack();
  test_btb_insertion();
  test_btb_replacement();
  test_loop_mpki();
  test_tagged();
  test_corrector();
  test_loop_predictor();
  test_indirect();
  test_loop_override();
  test_straddle();
  test_state();
  test_trace_rules();
  test_commit_log();
  test_random_stream();
  test_fusion();
  test_decode_fields();
  test_exceptions();
  test_packing();
  std::printf("%d checks, %d failed\n", checks, failures);
  std::printf("%s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
