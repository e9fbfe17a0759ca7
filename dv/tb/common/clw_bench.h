#ifndef CLW_BENCH_H
#define CLW_BENCH_H

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

struct ClwBenchCounts {
  uint64_t predictions = 0;  // lookups compared with the model
  uint64_t updates = 0;
  uint64_t trained_slots = 0;
  uint64_t forced_cycles = 0;  // reads held off by a force
};

// Clock, reset and failure reports of a C++ unit bench around a Verilated
// wrapper with clk, rst_n and init_done ports
template <typename Top>
class ClwBench {
 public:
  static constexpr int kMaxReported = 10;

  ClwBench(int argc, char** argv) : random_(seed_of(argc, argv)) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Top>(context_.get());
  }

  virtual ~ClwBench() { top_->final(); }

  // +seed=N, 1 when absent
  static uint64_t seed_of(int argc, char** argv) {
    for (int arg = 1; arg < argc; ++arg) {
      const std::string text = argv[arg];
      if (text.rfind("+seed=", 0) == 0) {
        return std::strtoull(text.c_str() + 6, nullptr, 0);
      }
    }
    return 1;
  }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    ++failures;
    if (failures > kMaxReported) {
      return;
    }
    va_list args;
    va_start(args, format);
    std::printf("  cycle %" PRIu64 ": ", cycle_);
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  std::mt19937_64& random() { return random_; }

  int failures = 0;

 protected:
  // Asserts reset for two edges, then waits for the init sweep
  void reset_and_sweep(int limit, const char* name) {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    edge();
    edge();
    top_->rst_n = 1;
    top_->eval();
    int waited = 0;
    while (!top_->init_done && waited < limit) {
      edge();
      ++waited;
    }
    if (!top_->init_done) {
      fail("%s still low %d cycles after reset", name, limit);
    }
  }

  void edge() {
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    top_->clk = 0;
    top_->eval();
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  std::mt19937_64 random_;
  uint64_t cycle_ = 0;
};

// Predicts the blocks back to back, waits until the last one has passed s2,
// then offers their updates in order. In two cycles of three a read made by
// make_other competes with the update for the tables.
template <typename Bench, typename Block, typename MakeOther>
void clw_run_batch(Bench& bench, const std::vector<std::shared_ptr<Block>>& blocks, MakeOther make_other) {
  std::mt19937_64& random = bench.random();
  bool read_done = false;
  bool update_done = false;

  // PREDICTIONS
  for (const auto& block : blocks) {
    while (random() % 4 == 0) {
      bench.cycle(nullptr, nullptr, read_done, update_done);
    }
    do {
      bench.cycle(block, nullptr, read_done, update_done);
    } while (!read_done);
  }
  while (!blocks.back()->seen) {
    bench.cycle(nullptr, nullptr, read_done, update_done);
  }

  // UPDATES
  for (const auto& block : blocks) {
    do {
      std::shared_ptr<Block> other;
      if (random() % 3 != 0) {
        other = make_other();
        other->compare = false;
      }
      bench.cycle(other, block.get(), read_done, update_done);
    } while (!update_done);
  }
}

#endif
