#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_tage_top.h"
#include "clw_bench.h"
#include "clw_predictor.h"
#include "clw_tagged.h"

namespace {

constexpr int kMetaWords = sizeof(Vtb_tage_top::meta_s2) / sizeof(Vtb_tage_top::meta_s2[0]);
constexpr int kTables = ClwTage::kTables;
constexpr int kInitLimit = 600;
constexpr int kBusyLimit = 5000;
constexpr uint64_t kCodeBase = 0x80000000ull;
constexpr int kUsefulPeriod = TAGE_TB_USEFUL_PERIOD;

using Meta = std::array<uint32_t, kMetaWords>;

int signed3(uint32_t raw) { return (raw & 4) ? static_cast<int>(raw & 7) - 8 : static_cast<int>(raw & 7); }

struct Block {
  uint64_t pc = 0;
  ClwTageHistory history;
  ClwTageLookup expected;
  Meta meta{};
  bool compare = true;  // cleared when an update or busy cycle falls between s0 and s2
  bool seen = false;
  bool in_sweep = false;

  std::array<bool, 2> valid{};
  std::array<bool, 2> conditional{};
  std::array<bool, 2> exec{};
  std::array<bool, 2> taken{};
  std::array<int, 2> offset{};
  int end_offset = 15;
  bool end_taken = false;
  bool end_conditional = false;
  bool insert = false;  // the taken end is a new branch, which the BTB puts in insert_slot
  int insert_slot = 0;
};

struct Counts : ClwBenchCounts {
  uint64_t inexact = 0;
  uint64_t provider_hits = 0;
  uint64_t alternate_used = 0;
  uint64_t inserts = 0;
  uint64_t busy_cycles = 0;
  uint64_t sweep_updates = 0;  // updates accepted while a useful reset sweep runs
  uint64_t sweep_lookups = 0;  // exact lookups read while a sweep runs
};

class Bench : public ClwBench<Vtb_tage_top> {
 public:
  Bench(int argc, char** argv) : ClwBench(argc, argv), tage_(kUsefulPeriod) {}

  // RESET
  void reset() {
    top_->req_s0 = 0;
    top_->valid_s1 = 0;
    top_->update = 0;
    top_->insert = 0;
    reset_and_sweep(kInitLimit, "tage_ifu_init_done");
    tage_.reset();
    base_.reset();
  }

  // ONE CYCLE
  void cycle(const std::shared_ptr<Block>& read, const Block* update, bool& read_done, bool& update_done) {
    top_->valid_s1 = s1_ != nullptr;
    top_->req_s0 = read != nullptr;
    if (read) {
      drive_read(*read);
    }
    top_->update = 0;
    top_->insert = 0;
    if (update) {
      drive_update(*update);
    }
    top_->eval();

    if (read && top_->force_read_off) {
      top_->req_s0 = 0;
      ++counts.forced_cycles;
      top_->eval();
    }
    read_done = top_->req_s0;
    if (read_done) {
      read->expected = tage_.lookup(read->pc, read->history, {base_.get(read->pc, 0), base_.get(read->pc, 1)});
      read->in_sweep = top_->sweeping;
    }
    update_done = update && top_->update_ready;
    if (update_done) {
      top_->update = 1;
      top_->eval();
      apply_model_update(*update);
      counts.sweep_updates += top_->sweeping;
    }

    // A lookup is exact only with no update accepted and busy low from s0 to s2
    const bool quiet = !update_done && !top_->busy;
    counts.busy_cycles += top_->busy;
    if (!quiet) {
      for (Block* block : {read_done ? read.get() : nullptr, s1_.get(), s2_.get()}) {
        if (block) {
          block->compare = false;
        }
      }
    }
    if (s2_) {
      check_s2(*s2_);
    }

    edge();
    s2_ = top_->valid_s1 ? s1_ : nullptr;
    s1_ = read_done ? read : nullptr;
  }

  void idle(int cycles) {
    bool read_done = false;
    bool update_done = false;
    for (int k = 0; k < cycles; ++k) {
      cycle(nullptr, nullptr, read_done, update_done);
    }
  }

  void wait_idle() {
    int waited = 0;
    idle(1);
    while (top_->busy && waited < kBusyLimit) {
      idle(1);
      ++waited;
    }
    if (top_->busy) {
      fail("tage_bp_busy still high %d cycles after the last update", kBusyLimit);
    }
    idle(2);
  }

  const ClwTage& tage() const { return tage_; }
  bool engine_busy() const { return top_->engine_busy; }

  Counts counts;

 private:
  void drive_read(const Block& block) {
    top_->pc_s0 = block.pc;
    top_->path_s0 = block.history.path;
    for (int table = 0; table < kTables; ++table) {
      top_->fold_index_s0[table] = block.history.fold_index[table];
      top_->fold_tag0_s0[table] = block.history.fold_tag0[table];
      top_->fold_tag1_s0[table] = block.history.fold_tag1[table];
    }
  }

  void drive_update(const Block& block) {
    top_->update_pc = block.pc;
    top_->update_valid = (block.valid[1] << 1) | block.valid[0];
    top_->update_conditional = (block.conditional[1] << 1) | block.conditional[0];
    top_->update_exec = (block.exec[1] << 1) | block.exec[0];
    top_->update_taken = (block.taken[1] << 1) | block.taken[0];
    top_->update_offset0 = block.offset[0];
    top_->update_offset1 = block.offset[1];
    for (int word = 0; word < kMetaWords; ++word) {
      top_->update_meta[word] = block.meta[word];
    }
    top_->update_end_offset = block.end_offset;
    top_->update_end_taken = block.end_taken;
    top_->update_end_conditional = block.end_conditional;
    // The lanes' ready depends on the insertion, so it is offered with the record
    top_->insert = block.insert;
    top_->insert_slot = block.insert_slot;
  }

  // The update takes the useful bits from the tables as they are when it is
  // applied, so a useful reset since the lookup halves them.
  ClwTageLookup at_update(const ClwTageLookup& lookup) const {
    ClwTageLookup view = lookup;
    for (int slot = 0; slot < 2; ++slot) {
      ClwTageSlot& seen = view.slots[slot];
      for (int table = 1; table <= kTables; ++table) {
        seen.entries[table - 1].u = tage_.entry(table, lookup.index[table - 1] ^ slot).u;
      }
      if (seen.provider > 0) {
        const ClwTageEntry& provider = seen.entries[seen.provider - 1];
        seen.new_provider = provider.u == 0 && (provider.ctr == 0 || provider.ctr == -1);
      }
    }
    return view;
  }

  // Base lanes first, then the tagged tables slot by slot, then the useful reset
  void apply_model_update(const Block& block) {
    ++counts.updates;
    bool trained = false;
    const ClwTageLookup view = at_update(block.expected);
    for (int slot = 0; slot < 2; ++slot) {
      if (block.valid[slot] && block.conditional[slot] && block.exec[slot]) {
        base_.train(block.pc, slot, block.taken[slot]);
        tage_.update(view, slot, block.taken[slot]);
        trained = true;
        ++counts.trained_slots;
      }
    }
    if (block.insert && block.end_conditional) {
      base_.set(block.pc, block.insert_slot, 2);
      ++counts.inserts;
    }
    if (trained) {
      tage_.end_block();
    }
  }

  void check_s2(Block& block) {
    for (int word = 0; word < kMetaWords; ++word) {
      block.meta[word] = top_->meta_s2[word];
    }
    block.seen = true;
    if (!block.compare) {
      ++counts.inexact;
      return;
    }
    ++counts.predictions;
    counts.sweep_lookups += block.in_sweep;
    const ClwTageLookup& want = block.expected;
    std::string differences;
    for (int table = 0; table < kTables; ++table) {
      const uint64_t index = top_->index_s2[table];
      const uint64_t tag = top_->tag_s2[table];
      if (index != want.index[table] || tag != want.tag[table]) {
        char text[96];
        std::snprintf(text, sizeof(text), " table %d index 0x%03" PRIx64 "/0x%03x tag 0x%03" PRIx64 "/0x%03x",
                      table + 1, index, want.index[table], tag, want.tag[table]);
        differences += text;
      }
    }
    for (int slot = 0; slot < 2; ++slot) {
      const ClwTageSlot& view = want.slots[slot];
      const bool taken = (top_->taken_s2 >> slot) & 1;
      const int ctr = signed3(top_->ctr_s2 >> (3 * slot));
      const bool weak = (top_->weak_s2 >> slot) & 1;
      const int conf = (top_->conf_s2 >> (2 * slot)) & 3;
      const bool meta_taken = (top_->meta_taken_s2 >> slot) & 1;
      const int base_ctr = (top_->base_ctr_s2 >> (2 * slot)) & 3;
      counts.provider_hits += view.provider > 0;
      counts.alternate_used += view.new_provider && want.use_alt >= 0;
      // Every table's useful counter, which a lookup during a sweep must see halved
      for (int table = 0; table < kTables; ++table) {
        const int useful = static_cast<int>((top_->useful_s2 >> (2 * (kTables * slot + table))) & 3);
        if (useful != view.entries[table].u) {
          char text[80];
          std::snprintf(text, sizeof(text), " slot %d table %d useful %d/%d", slot, table + 1, useful,
                        view.entries[table].u);
          differences += text;
        }
      }
      if (taken != view.taken || ctr != view.ctr || weak != view.weak || conf != view.conf ||
          meta_taken != view.taken || base_ctr != view.base_ctr) {
        char text[160];
        std::snprintf(text, sizeof(text),
                      " slot %d (provider %d, alternate %d, use-alt %d) taken %d/%d ctr %d/%d weak %d/%d conf %d/%d"
                      " base %d/%d",
                      slot, view.provider, view.alternate, want.use_alt, taken, view.taken, ctr, view.ctr, weak,
                      view.weak, conf, view.conf, base_ctr, view.base_ctr);
        differences += text;
      }
    }
    if (!differences.empty()) {
      fail("block 0x%" PRIx64 " path 0x%04x, seen/expected:%s", block.pc, block.history.path, differences.c_str());
    }
  }

  ClwTage tage_;
  ClwBaseTable base_;
  std::shared_ptr<Block> s1_;
  std::shared_ptr<Block> s2_;
};

ClwTageHistory random_history(std::mt19937_64& random) {
  ClwTageHistory history;
  history.path = static_cast<uint16_t>(random());
  for (int table = 0; table < kTables; ++table) {
    history.fold_index[table] = static_cast<uint16_t>(random() & 0x7ff);
    history.fold_tag0[table] = static_cast<uint16_t>(random() & ((1u << ClwHistory::kTagWidth[table]) - 1));
    history.fold_tag1[table] = static_cast<uint16_t>(random() & ((1u << (ClwHistory::kTagWidth[table] - 1)) - 1));
  }
  return history;
}

// Entries a block's update can touch: the row pair of every table, and its base counters
std::vector<uint32_t> footprint(uint64_t pc, const ClwTageHistory& history) {
  std::vector<uint32_t> keys;
  for (int table = 1; table <= kTables; ++table) {
    keys.push_back(static_cast<uint32_t>(table << 16) | (ClwTage::index_of(table, pc, history) >> 1));
  }
  keys.push_back(ClwBaseTable::index(pc, 0) >> 1);
  return keys;
}

// RETIRED BLOCK
// Slots run in offset order until one is taken or the block is cut. A block
// that runs past both slots may end with a taken branch that the BTB inserts.
void retire(Block& block, std::mt19937_64& random) {
  const int first = static_cast<int>((block.pc >> 1) & 0xf);
  block.offset = {first, first + 1 + static_cast<int>(random() % (14 - first))};
  bool running = true;
  for (int slot = 0; slot < 2; ++slot) {
    block.valid[slot] = random() % 10 != 0;
    block.conditional[slot] = random() % 7 != 0;
    if (!running || !block.valid[slot]) {
      continue;
    }
    // A cut block (a mispredict before the slot, or predecode finding no branch) stops here
    if (random() % 10 == 0) {
      running = false;
      continue;
    }
    block.exec[slot] = true;
    // Outcomes lean on the block and history, so entries become useful and providers confident
    const bool lean = ((block.pc >> 4) ^ block.history.path ^ (block.history.fold_index[3] >> slot)) & 1;
    block.taken[slot] = block.conditional[slot] ? (random() % 6 != 0 ? lean : !lean) : true;
    if (block.taken[slot]) {
      running = false;
      block.end_taken = true;
      block.end_offset = block.offset[slot];
      block.end_conditional = block.conditional[slot];
    }
  }
  const int free_slot = !block.valid[0] ? 0 : (!block.valid[1] ? 1 : -1);
  if (running && free_slot >= 0 && random() % 4 == 0) {
    block.insert = true;
    block.insert_slot = free_slot;
    block.end_taken = true;
    block.end_offset = 15;
    block.end_conditional = random() % 4 != 0;
  }
}

// RANDOM BATCHES
// Up to four blocks whose updates touch different entries are predicted back
// to back, then updated in order while other reads compete for the banks.
void run_batches(Bench& bench, int batches) {
  std::mt19937_64& random = bench.random();
  std::vector<uint64_t> pcs(32);
  std::vector<ClwTageHistory> histories(12);
  for (auto& pc : pcs) {
    pc = kCodeBase + (random() & 0x3fffe0) + 2 * (random() % 12);
  }
  for (auto& history : histories) {
    history = random_history(random);
  }

  for (int batch = 0; batch < batches; ++batch) {
    std::vector<std::shared_ptr<Block>> blocks;
    std::set<uint32_t> used;
    const int size = 1 + static_cast<int>(random() % 4);
    for (int attempt = 0; attempt < 50 && static_cast<int>(blocks.size()) < size; ++attempt) {
      auto block = std::make_shared<Block>();
      block->pc = pcs[random() % pcs.size()];
      block->history = histories[random() % histories.size()];
      const std::vector<uint32_t> keys = footprint(block->pc, block->history);
      if (std::any_of(keys.begin(), keys.end(), [&](uint32_t key) { return used.count(key) != 0; })) {
        continue;
      }
      used.insert(keys.begin(), keys.end());
      retire(*block, random);
      blocks.push_back(block);
    }

    clw_run_batch(bench, blocks, [&]() {
      auto other = std::make_shared<Block>();
      other->pc = kCodeBase + (random() & 0x3ffffe);
      other->history = random_history(random);
      return other;
    });
    bench.wait_idle();
  }
}

// ROWS WRITTEN AFTER A READ
// Y mispredicts and allocates while X and Z wait behind it. X shares no row
// with Y and must be accepted with the engine left idle. Z reads the other
// bank of Y's rows, so it must go through the engine although its metadata
// shows no change. Both are checked against the model by a later lookup.
std::shared_ptr<Block> one_slot(uint64_t pc, const ClwTageHistory& history, int slot) {
  auto block = std::make_shared<Block>();
  block->pc = pc;
  block->history = history;
  block->offset = {2, 9};
  block->valid[slot] = true;
  block->conditional[slot] = true;
  block->exec[slot] = true;
  return block;
}

bool shares_row(const Block& a, const Block& b) {
  for (int table = 1; table <= kTables; ++table) {
    if ((ClwTage::index_of(table, a.pc, a.history) >> 2) == (ClwTage::index_of(table, b.pc, b.history) >> 2)) {
      return true;
    }
  }
  return false;
}

void predict(Bench& bench, const std::shared_ptr<Block>& block) {
  bool read_done = false;
  bool update_done = false;
  do {
    bench.cycle(block, nullptr, read_done, update_done);
  } while (!read_done);
}

// Returns whether the engine ran after the block was taken.
bool update(Bench& bench, Block& block, int slot, bool taken) {
  bool read_done = false;
  bool update_done = false;
  block.taken[slot] = taken;
  block.end_taken = taken;
  block.end_offset = taken ? block.offset[slot] : 15;
  block.end_conditional = taken;
  do {
    bench.cycle(nullptr, &block, read_done, update_done);
  } while (!update_done);
  return bench.engine_busy();
}

void run_row_log(Bench& bench, int rounds, int& skipped, int& engine_runs) {
  std::mt19937_64& random = bench.random();
  for (int round = 0; round < rounds; ++round) {
    const uint64_t pc_y = kCodeBase + 0x400000 + (random() & 0x3fffe0);
    const ClwTageHistory history_y = random_history(random);
    auto y = one_slot(pc_y, history_y, 0);
    auto z = one_slot(pc_y, history_y, 1);
    std::shared_ptr<Block> x;
    do {
      x = one_slot(kCodeBase + 0x400000 + (random() & 0x3fffe0), random_history(random), 0);
    } while (shares_row(*x, *y));

    predict(bench, y);
    predict(bench, x);
    predict(bench, z);
    bool read_done = false;
    bool update_done = false;
    while (!z->seen) {
      bench.cycle(nullptr, nullptr, read_done, update_done);
    }
    // Only a slot with no tagged provider is sure to allocate or to be quiet
    if (y->expected.slots[0].provider != 0 || x->expected.slots[0].provider != 0 ||
        z->expected.slots[1].provider != 0 || !y->compare || !x->compare || !z->compare) {
      bench.wait_idle();
      continue;
    }
    const uint64_t resets = bench.tage().useful_resets();
    const bool y_ran = update(bench, *y, 0, !y->expected.slots[0].taken);
    const bool x_ran = update(bench, *x, 0, x->expected.slots[0].taken);
    const bool z_ran = update(bench, *z, 1, z->expected.slots[1].taken);
    // A useful reset between the reads and the updates sends every block through the engine
    if (bench.tage().useful_resets() != resets) {
      bench.wait_idle();
      continue;
    }
    if (!y_ran) {
      bench.fail("round %d: the allocating block 0x%" PRIx64 " did not start the engine", round, y->pc);
    }
    if (x_ran) {
      bench.fail("round %d: block 0x%" PRIx64 " shares no row with the write but started the engine", round, x->pc);
    }
    if (!z_ran) {
      bench.fail("round %d: block 0x%" PRIx64 " slot 1 reads a written row but skipped the engine", round, z->pc);
    }
    skipped += !x_ran;
    engine_runs += z_ran;
    bench.wait_idle();

    // The tables as the model has them after all three updates
    for (const auto& block : {y, x, z}) {
      auto again = std::make_shared<Block>(*block);
      again->compare = true;
      again->seen = false;
      predict(bench, again);
      while (!again->seen) {
        bench.cycle(nullptr, nullptr, read_done, update_done);
      }
    }
    bench.wait_idle();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  bench.reset();

  std::printf("random batches\n");
  run_batches(bench, 8000);

  std::printf("rows written after a read\n");
  int skipped = 0;
  int engine_runs = 0;
  run_row_log(bench, 200, skipped, engine_runs);
  std::printf("blocks skipped past a write to other rows %d, sent through the engine by a written row %d\n",
              skipped, engine_runs);

  const Counts& counts = bench.counts;
  const ClwTage& tage = bench.tage();
  std::printf("lookups checked %" PRIu64 " (%" PRIu64 " not exact, skipped), slot provider hits %" PRIu64
              ", alternate handed over %" PRIu64 "\n",
              counts.predictions, counts.inexact, counts.provider_hits, counts.alternate_used);
  std::printf("updates %" PRIu64 ", slots trained %" PRIu64 ", base insertions %" PRIu64
              ", model useful resets %" PRIu64 ", misses with no free entry %" PRIu64 "\n",
              counts.updates, counts.trained_slots, counts.inserts, tage.useful_resets(), tage.useful_decrements());
  std::printf("forced cycles %" PRIu64 ", busy cycles %" PRIu64 "\n", counts.forced_cycles, counts.busy_cycles);
  std::printf("useful reset period %d, updates during a sweep %" PRIu64 ", exact lookups during a sweep %" PRIu64
              "\n",
              kUsefulPeriod, counts.sweep_updates, counts.sweep_lookups);
  // Allocations that find no free entry are rare in random traffic, so they are counted but not required
  const bool exercised = tage.useful_resets() > 0 && counts.forced_cycles > 0 && counts.alternate_used > 0 &&
                         counts.sweep_updates > 0 && counts.sweep_lookups > 0 && skipped >= 50 &&
                         engine_runs >= 50;
  if (!exercised) {
    std::printf("  the run missed a useful reset, a forced cycle, an alternate hand-over, an update or\n"
                "  lookup during a sweep, or 50 blocks of each kind past a write\n");
  }
  const bool pass = bench.failures == 0 && exercised;
  std::printf("%s test_tage (%d mismatches)\n", pass ? "PASS" : "FAIL", bench.failures);
  return pass ? 0 : 1;
}
