#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdarg>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_sc_top.h"
#include "clw_bench.h"
#include "clw_corrector.h"

namespace {

constexpr int kMetaWords = (sizeof(Vtb_sc_top::meta_s2) / sizeof(Vtb_sc_top::meta_s2[0]));
constexpr int kSumBits = 11;
constexpr int kInitLimit = 300;
constexpr int kDrainCycles = 8;

using Meta = std::array<uint32_t, kMetaWords>;

int signed_sum(uint32_t raw) {
  const int value = static_cast<int>(raw & ((1u << kSumBits) - 1));
  return value >= (1 << (kSumBits - 1)) ? value - (1 << kSumBits) : value;
}

// One block: its lookup inputs, the model's view at prediction and the RTL metadata
struct Block {
  uint64_t pc = 0;
  uint16_t path = 0;
  uint64_t recent = 0;
  std::array<bool, 2> dir{};
  std::array<uint8_t, 2> conf{};
  ClwScLookup expected;
  Meta meta{};
  bool compare = true;  // false for reads made while a job may still write
  bool seen = false;    // reached s2

  // update
  std::array<bool, 2> valid{};
  std::array<bool, 2> conditional{};
  std::array<bool, 2> exec{};
  std::array<bool, 2> taken{};
};

struct Counts : ClwBenchCounts {
  uint64_t reversals = 0;
  uint64_t threshold_moves = 0;
  uint64_t upper_corners = 0;
  uint64_t lower_corners = 0;
  uint64_t local_checks = 0;
  uint64_t back_to_back = 0;
};

class Bench : public ClwBench<Vtb_sc_top> {
 public:
  Bench(int argc, char** argv) : ClwBench(argc, argv) {}

  // RESET
  void reset() {
    top_->req_s0 = 0;
    top_->advance_s1 = 0;
    top_->update = 0;
    reset_and_sweep(kInitLimit, "sc_ifu_init_done");
    model_.reset();
    s1_ = nullptr;
    s2_ = nullptr;
  }

  // ONE CYCLE
  // Drives an s0 read and an update offer, checks the s2 block and clocks.
  // read_done and update_done say whether the read was made and the update accepted.
  void cycle(const std::shared_ptr<Block>& read, const Block* update, bool& read_done, bool& update_done) {
    top_->advance_s1 = s1_ != nullptr;
    if (s2_) {
      top_->tage_dir_s2 = (s2_->dir[1] << 1) | s2_->dir[0];
      top_->tage_conf_s2 = ((s2_->conf[1] & 3) << 2) | (s2_->conf[0] & 3);
    }
    top_->req_s0 = read != nullptr;
    if (read) {
      top_->pc_s0 = read->pc;
      top_->path_s0 = read->path;
      top_->recent_s0 = read->recent;
    }
    top_->update = 0;
    if (update) {
      drive_update(*update);
    }
    top_->eval();

    // s0 reads nothing while a job forces its table cycle
    if (read && top_->force_read_off) {
      top_->req_s0 = 0;
      ++counts.forced_cycles;
      top_->eval();
    }
    read_done = top_->req_s0;

    // The read sees the tables before this cycle's update
    if (read_done) {
      read->expected = model_.lookup(read->pc, read->dir, read->conf, read->path,
                                     ClwCorrector::global_folds(read->recent));
    }
    update_done = update && top_->update_ready;
    if (update_done) {
      top_->update = 1;
      top_->eval();
      apply_model_update(*update);
    }
    if (s2_) {
      check_s2(*s2_);
    }

    edge();
    s2_ = top_->advance_s1 ? s1_ : nullptr;
    s1_ = read_done ? read : nullptr;
  }

  void idle(int cycles) {
    bool read_done = false;
    bool update_done = false;
    for (int k = 0; k < cycles; ++k) {
      cycle(nullptr, nullptr, read_done, update_done);
    }
  }

  // Predicts one block, updates it and leaves the tables idle until its job has written
  void predict_and_update(const std::shared_ptr<Block>& block) {
    bool read_done = false;
    bool update_done = false;
    while (!read_done) {
      cycle(block, nullptr, read_done, update_done);
    }
    while (!block->seen) {
      cycle(nullptr, nullptr, read_done, update_done);
    }
    while (!update_done) {
      cycle(nullptr, block.get(), read_done, update_done);
    }
    idle(kDrainCycles);
  }

  const ClwCorrector& model() const { return model_; }

  Counts counts;

 private:
  void drive_update(const Block& block) {
    top_->update_pc = block.pc;
    top_->update_valid = (block.valid[1] << 1) | block.valid[0];
    top_->update_conditional = (block.conditional[1] << 1) | block.conditional[0];
    top_->update_exec = (block.exec[1] << 1) | block.exec[0];
    top_->update_taken = (block.taken[1] << 1) | block.taken[0];
    const int first = static_cast<int>((block.pc >> 1) & 0xf);
    top_->update_offset0 = first;
    top_->update_offset1 = std::min(first + 1, 16);
    for (int word = 0; word < kMetaWords; ++word) {
      top_->update_meta[word] = block.meta[word];
    }
  }

  void apply_model_update(const Block& block) {
    ++counts.updates;
    for (int slot = 0; slot < 2; ++slot) {
      if (!(block.valid[slot] && block.conditional[slot] && block.exec[slot])) {
        continue;
      }
      const int bucket = block.expected.slots[slot].bucket;
      const uint8_t before = model_.threshold(bucket);
      model_.update(block.expected, slot, block.taken[slot]);
      counts.threshold_moves += model_.threshold(bucket) != before;
      ++counts.trained_slots;
    }
  }

  void check_s2(Block& block) {
    for (int word = 0; word < kMetaWords; ++word) {
      block.meta[word] = top_->meta_s2[word];
    }
    block.seen = true;

    // The local history is written only by updates, so every read is checked
    const uint16_t local = static_cast<uint16_t>(block.meta[0] & 0xffff);
    ++counts.local_checks;
    if (local != block.expected.local) {
      fail("block 0x%" PRIx64 ": expected local history 0x%04x, seen 0x%04x", block.pc, block.expected.local, local);
    }
    if (!block.compare) {
      return;
    }
    ++counts.predictions;
    const std::array<int, 2> sums = {signed_sum(top_->sum0_s2), signed_sum(top_->sum1_s2)};
    for (int slot = 0; slot < 2; ++slot) {
      const ClwScSlot& want = block.expected.slots[slot];
      const bool reverse = (top_->reverse_s2 >> slot) & 1;
      counts.reversals += reverse;
      if (sums[slot] != want.sum || reverse != want.reversed) {
        fail("block 0x%" PRIx64 " slot %d (path 0x%04x, recent 0x%010" PRIx64 ", d %d, k %d, bucket %d, T %d): "
             "expected sum %d reverse %d, seen sum %d reverse %d",
             block.pc, slot, block.path, block.recent, block.dir[slot], block.conf[slot], want.bucket,
             want.threshold, want.sum, want.reversed, sums[slot], reverse);
      }
    }
  }

  ClwCorrector model_;
  std::shared_ptr<Block> s1_;
  std::shared_ptr<Block> s2_;
};

}  // namespace

namespace {

constexpr uint64_t kCodeBase = 0x80000000ull;
constexpr int kSearchTries = 20000;
constexpr int kCornerRounds = 200;

uint64_t random_pc(std::mt19937_64& random) { return kCodeBase + (random() & 0x7ffffe); }

// A start PC whose slot 0 uses bucket {group, 0}: a[4:2] is set to a[7:5] ^ group
uint64_t pc_in_group(std::mt19937_64& random, int group) {
  const uint64_t pc = random_pc(random);
  const uint64_t low = ((pc >> 5) ^ static_cast<uint64_t>(group)) & 7;
  return (pc & ~uint64_t{0x1c}) | (low << 2);
}

int group_of(uint64_t pc) { return static_cast<int>(((pc >> 5) ^ (pc >> 2)) & 7); }

std::shared_ptr<Block> make_block(uint64_t pc, uint16_t path, uint64_t recent, bool dir, uint8_t conf) {
  auto block = std::make_shared<Block>();
  block->pc = pc;
  block->path = path;
  block->recent = recent & ((uint64_t{1} << 40) - 1);
  block->dir = {dir, !dir};
  block->conf = {conf, static_cast<uint8_t>(3 - conf)};
  return block;
}

// Only slot 0 trains, with the given outcome
void train_slot0(Block& block, bool taken) {
  block.valid = {true, false};
  block.conditional = {true, true};
  block.exec = {true, false};
  block.taken = {taken, false};
}

// RANDOM BATCHES
// Up to four blocks are predicted back to back, then updated in order while
// other reads compete for the tables. Blocks of a batch use different buckets,
// so no threshold moves between a prediction and its update.
void run_batches(Bench& bench, int batches) {
  std::mt19937_64& random = bench.random();
  std::vector<uint64_t> pcs(48);
  std::vector<uint16_t> paths(12);
  std::vector<uint64_t> recents(24);
  for (auto& pc : pcs) {
    pc = random_pc(random);
  }
  for (auto& path : paths) {
    path = static_cast<uint16_t>(random());
  }
  for (auto& recent : recents) {
    recent = random();
  }

  for (int batch = 0; batch < batches; ++batch) {
    std::vector<std::shared_ptr<Block>> blocks;
    const int size = 1 + static_cast<int>(random() % 4);
    int groups = 0;
    while (static_cast<int>(blocks.size()) < size) {
      const uint64_t pc = pcs[random() % pcs.size()];
      if ((groups >> group_of(pc)) & 1) {
        continue;
      }
      groups |= 1 << group_of(pc);
      auto block = make_block(pc, paths[random() % paths.size()], recents[random() % recents.size()], random() & 1,
                              random() & 3);
      block->conf[1] = random() & 3;
      block->dir[1] = random() & 1;
      for (int slot = 0; slot < 2; ++slot) {
        block->valid[slot] = random() % 10 != 0;
        block->conditional[slot] = random() % 5 != 0;
        block->exec[slot] = random() % 7 != 0;
        // Outcomes lean on the block and history, so counters build up and sums clear the thresholds
        const bool lean = ((block->pc >> 3) ^ (block->recent >> slot) ^ block->path) & 1;
        block->taken[slot] = random() % 8 != 0 ? lean : !lean;
      }
      blocks.push_back(block);
    }

    clw_run_batch(bench, blocks, [&]() {
      return make_block(random_pc(random), static_cast<uint16_t>(random()), random(), false, 0);
    });
    bench.idle(kDrainCycles + 16);
  }
}

// THRESHOLD CORNER
// Looks for a slot 0 lookup in the group whose sum is exactly magnitude and, for
// visibility, whose corrector direction differs from the TAGE direction.
std::shared_ptr<Block> find_sum(Bench& bench, const std::vector<uint64_t>& pcs, const std::vector<uint16_t>& paths,
                                const std::vector<uint64_t>& recents, int magnitude) {
  std::mt19937_64& random = bench.random();
  for (int attempt = 0; attempt < kSearchTries; ++attempt) {
    auto block = make_block(pcs[random() % pcs.size()], paths[random() % paths.size()],
                            recents[random() % recents.size()], random() & 1, random() & 3);
    const ClwScLookup lookup = bench.model().lookup(block->pc, block->dir, block->conf, block->path,
                                                    ClwCorrector::global_folds(block->recent));
    const int sum = lookup.slots[0].sum;
    if (std::abs(sum) == magnitude && (sum >= 0) != block->dir[0]) {
      return block;
    }
  }
  return nullptr;
}

// One update on a fresh history in the group: wrong moves the bucket counter up,
// right and under threshold moves it down
void move_counter(Bench& bench, int group, bool up) {
  std::mt19937_64& random = bench.random();
  const int bucket = group << 1;
  for (int attempt = 0; attempt < kSearchTries; ++attempt) {
    auto block = make_block(pc_in_group(random, group), static_cast<uint16_t>(random()), random(), random() & 1,
                            random() & 3);
    const ClwScLookup lookup = bench.model().lookup(block->pc, block->dir, block->conf, block->path,
                                                    ClwCorrector::global_folds(block->recent));
    const int sum = lookup.slots[0].sum;
    if (!up && std::abs(sum) > bench.model().threshold(bucket)) {
      continue;
    }
    train_slot0(*block, up ? sum < 0 : sum >= 0);
    bench.predict_and_update(block);
    return;
  }
  bench.fail("no lookup under the threshold of bucket %d", bucket);
}

// Brings the bucket counter to target while the block's sum stays as found
bool settle_counter(Bench& bench, int group, int target, const std::shared_ptr<Block>& block) {
  const int bucket = group << 1;
  const int sum = bench.model()
                      .lookup(block->pc, block->dir, block->conf, block->path, ClwCorrector::global_folds(block->recent))
                      .slots[0]
                      .sum;
  for (int step = 0; step < 300 && bench.model().threshold_counter(bucket) != target; ++step) {
    move_counter(bench, group, bench.model().threshold_counter(bucket) < target);
  }
  const int after = bench.model()
                        .lookup(block->pc, block->dir, block->conf, block->path, ClwCorrector::global_folds(block->recent))
                        .slots[0]
                        .sum;
  return bench.model().threshold_counter(bucket) == target && after == sum &&
         std::abs(sum) == bench.model().threshold(bucket);
}

// Drives bucket {group, 0} to a sum exactly at its threshold while the counter
// sits at 63 (wrong outcome, upper) or -64 (right outcome, lower), then checks
// that the threshold moved by reading a sum that only the moved threshold lets through
bool run_corner(Bench& bench, int group, bool upper) {
  std::mt19937_64& random = bench.random();
  const int bucket = group << 1;
  const int target = upper ? 63 : -64;
  std::vector<uint64_t> pcs(4);
  std::vector<uint16_t> paths(4);
  std::vector<uint64_t> recents(4);
  for (auto& pc : pcs) {
    pc = pc_in_group(random, group);
  }
  for (auto& path : paths) {
    path = static_cast<uint16_t>(random());
  }
  for (auto& recent : recents) {
    recent = random();
  }

  // Training the pool towards taken spreads its sums over the values around the threshold
  bool done = false;
  for (int round = 0; round < kCornerRounds && !done; ++round) {
    auto shaping = make_block(pcs[random() % pcs.size()], paths[random() % paths.size()],
                              recents[random() % recents.size()], random() & 1, random() & 3);
    train_slot0(*shaping, true);
    bench.predict_and_update(shaping);

    // Sums are odd, so an even threshold is first moved one step the way the corner moves it
    if (bench.model().threshold(bucket) % 2 == 0) {
      const int even = bench.model().threshold(bucket);
      for (int step = 0; step < 200 && bench.model().threshold(bucket) == even; ++step) {
        move_counter(bench, group, upper);
      }
    }
    const int threshold = bench.model().threshold(bucket);
    std::shared_ptr<Block> corner = find_sum(bench, pcs, paths, recents, threshold);
    if (!corner || !settle_counter(bench, group, target, corner)) {
      continue;
    }
    const int sum = bench.model()
                        .lookup(corner->pc, corner->dir, corner->conf, corner->path,
                                ClwCorrector::global_folds(corner->recent))
                        .slots[0]
                        .sum;
    train_slot0(*corner, upper ? sum < 0 : sum >= 0);
    bench.predict_and_update(corner);
    const int moved = bench.model().threshold(bucket) - threshold;
    if (moved != (upper ? 1 : -1) || bench.model().threshold_counter(bucket) != 0) {
      bench.fail("model threshold of bucket %d moved by %d at the corner", bucket, moved);
    }
    std::printf("  %s corner: bucket %d, sum %d at threshold %d with the counter at %d, threshold now %d\n",
                upper ? "upper" : "lower", bucket, sum, threshold, target, bench.model().threshold(bucket));
    done = true;
  }
  if (!done) {
    bench.fail("the %s corner of bucket %d was not reached in %d rounds", upper ? "upper" : "lower", bucket,
               kCornerRounds);
    return false;
  }

  // A threshold one step off is told apart only by an odd sum just above the
  // lower of the two values, so the model's threshold must be odd after a missed
  // raise and even after a missed fall
  for (int wrap = 0; wrap < 3 && (bench.model().threshold(bucket) % 2 == 0) == upper; ++wrap) {
    const int threshold = bench.model().threshold(bucket);
    for (int step = 0; step < 200 && bench.model().threshold(bucket) == threshold; ++step) {
      move_counter(bench, group, upper);
    }
  }
  for (int round = 0; round < kCornerRounds; ++round) {
    const int threshold = bench.model().threshold(bucket);
    const int magnitude = upper ? threshold : threshold + 1;
    std::shared_ptr<Block> probe = find_sum(bench, pcs, paths, recents, magnitude);
    if (probe) {
      train_slot0(*probe, random() & 1);
      bench.predict_and_update(probe);
      std::printf("  %s probe: sum %d against threshold %d, %s\n", upper ? "upper" : "lower", magnitude, threshold,
                  upper ? "kept" : "reversed");
      return true;
    }
    auto shaping = make_block(pcs[random() % pcs.size()], paths[random() % paths.size()],
                              recents[random() % recents.size()], random() & 1, random() & 3);
    train_slot0(*shaping, upper);
    bench.predict_and_update(shaping);
  }
  bench.fail("no probe of the moved threshold of bucket %d", bucket);
  return false;
}

// LOCAL HISTORY BACK TO BACK
// Two predictions of one block read the same history. The first update is
// wrong and starts a job, the second is right above the threshold and needs
// none, so the two are accepted in consecutive cycles. Reads of the block in
// those cycles and the second update meet a history write that has not landed.
bool run_back_to_back(Bench& bench) {
  std::mt19937_64& random = bench.random();
  const uint64_t pc = random_pc(random);
  const uint16_t path = static_cast<uint16_t>(random());
  const uint64_t recent = random();
  const bool dir = random() & 1;
  const uint8_t conf = random() & 3;
  auto copy = [&]() { return make_block(pc, path, recent, dir, conf); };

  // train slot 0 taken until its sum clears the threshold
  for (int round = 0; round < kCornerRounds; ++round) {
    const ClwScLookup lookup = bench.model().lookup(pc, copy()->dir, copy()->conf, path,
                                                    ClwCorrector::global_folds(recent));
    if (lookup.slots[0].sum > bench.model().threshold(lookup.slots[0].bucket)) {
      break;
    }
    auto shaping = copy();
    train_slot0(*shaping, true);
    bench.predict_and_update(shaping);
  }

  bool read_done = false;
  bool update_done = false;
  auto first = copy();
  auto second = copy();
  for (const auto& block : {first, second}) {
    do {
      bench.cycle(block, nullptr, read_done, update_done);
    } while (!read_done);
  }
  while (!second->seen) {
    bench.cycle(nullptr, nullptr, read_done, update_done);
  }
  const int sum = first->expected.slots[0].sum;
  if (sum <= first->expected.slots[0].threshold) {
    bench.fail("block 0x%" PRIx64 " did not clear its threshold (sum %d)", pc, sum);
    return false;
  }

  train_slot0(*first, false);
  train_slot0(*second, true);
  do {
    bench.cycle(nullptr, first.get(), read_done, update_done);
  } while (!update_done);
  auto same_cycle = copy();
  same_cycle->compare = false;
  bench.cycle(same_cycle, second.get(), read_done, update_done);
  const bool reached = update_done && read_done;
  auto next_cycle = copy();
  next_cycle->compare = false;
  bench.cycle(next_cycle, nullptr, read_done, update_done);
  bench.idle(kDrainCycles + 16);

  auto settled = copy();
  train_slot0(*settled, true);
  bench.predict_and_update(settled);
  if (!reached) {
    bench.fail("block 0x%" PRIx64 ": the second update and its read were not taken in the next cycle", pc);
    return false;
  }
  std::printf("  block 0x%" PRIx64 ": history 0x%04x, then 0x%04x and 0x%04x\n", pc, first->expected.local,
              same_cycle->expected.local, next_cycle->expected.local);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  bench.reset();

  std::printf("random batches\n");
  run_batches(bench, 3000);

  std::printf("threshold corner\n");
  const bool upper = run_corner(bench, 5, true);
  const bool lower = run_corner(bench, 6, false);
  bench.counts.upper_corners = upper;
  bench.counts.lower_corners = lower;

  std::printf("local history back to back\n");
  for (int round = 0; round < 8; ++round) {
    bench.counts.back_to_back += run_back_to_back(bench);
  }

  const Counts& counts = bench.counts;
  std::printf("predictions checked %" PRIu64 ", reversals seen %" PRIu64 ", updates %" PRIu64
              ", slots trained %" PRIu64 ", threshold moves %" PRIu64 ", forced cycles %" PRIu64
              ", local histories checked %" PRIu64 ", back-to-back rounds %" PRIu64 "\n",
              counts.predictions, counts.reversals, counts.updates, counts.trained_slots, counts.threshold_moves,
              counts.forced_cycles, counts.local_checks, counts.back_to_back);
  const bool pass = bench.failures == 0 && upper && lower && counts.reversals > 0 && counts.forced_cycles > 0 &&
                    counts.back_to_back == 8;
  if (counts.reversals == 0 || counts.forced_cycles == 0) {
    std::printf("  the run made no %s\n", counts.reversals == 0 ? "reversal" : "forced cycle");
  }
  std::printf("%s test_sc (%d mismatches)\n", pass ? "PASS" : "FAIL", bench.failures);
  return pass ? 0 : 1;
}
