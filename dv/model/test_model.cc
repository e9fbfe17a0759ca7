#include <cstdio>
#include <random>
#include <vector>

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
  ClwHistory history;
  history.shift_in(true, false);
  history.shift_in(true, true);
  history.shift_in(false, true);
  // Sequence is now h = 0,1,1,1,1,0: shift once more to place the example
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
  const uint64_t a = 0x80000000;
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
  check(ClwBtb::set_of(0x0000000001234560ull) == ((0x23456 >> 0 & 0) | (((0x1234560ull >> 5) ^ (0x1234560ull >> 15)) & 0x3ff)),
        "set hash");
  check(ClwBtb::tag_of(0x000000400200001aull) == ((0xdu << 14) | 0x2001u), "tag is a[4:1] over a[38:25]");
  check(ClwBtb::stored_target(0x0000912345678ffeull) == 0xffff912345678ffeull, "target sign-extended from bit 47");
}

// CONDITIONAL LOOP
void test_loop_mpki() {
  std::printf("conditional loop\n");
  ClwModel model;
  const uint64_t loop = 0x80000100;
  const int iterations = 10;
  Trace trace;
  for (int repeat = 0; repeat < 3; ++repeat) {
    for (int iteration = 0; iteration < iterations; ++iteration) {
      trace.add(loop, kNop);
      trace.add(loop + 4, bne(-4));
    }
    trace.add(loop + 8, jal(0, -8));
  }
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

}  // namespace

int main() {
  test_history_update();
  test_folds();
  test_return_stack();
  test_btb_insertion();
  test_btb_replacement();
  test_loop_mpki();
  test_straddle();
  test_state();
  std::printf("%d checks, %d failed\n", checks, failures);
  std::printf("%s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
