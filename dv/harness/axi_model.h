#ifndef AXI_MODEL_H
#define AXI_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "harness_util.h"
#include "memory_model.h"

struct AxiSettings {
  uint32_t latency_min = 4;
  uint32_t latency_max = 4;
  double arready_rate = 1.0;
  double beat_rate = 1.0;  // chance that a ready beat is sent in a cycle
  bool interleave = false;
};

struct AxiBeat {
  bool valid = false;
  uint32_t id = 0;
  std::array<uint32_t, 4> data{};
  uint32_t resp = 0;
  bool last = false;
};

// AXI4 read slave that answers wrapping line bursts from the memory model.
class AxiModel {
 public:
  static constexpr uint32_t kOkay = 0;
  static constexpr uint32_t kSlverr = 2;
  static constexpr uint32_t kDecerr = 3;
  static constexpr uint32_t kFillIds = 4;      // demand fill buffers, IDs 0 to 3
  static constexpr uint32_t kBufferIds = 6;    // prefetch buffers are IDs 4 and 5
  static constexpr uint32_t kWays = 8;

  AxiModel(MemoryModel& memory, Random& random, Failures& failures, const AxiSettings& settings)
      : memory_(memory), random_(random), failures_(failures), settings_(settings) {}

  void reset();
  // Errors on demand reads may be reported as access faults. Errors on
  // prefetch reads never may, so they leave no mark in failed_lines_.
  void inject_error(uint64_t line_address, uint32_t count) { error_lines_[line_address & ~uint64_t{63}] += count; }
  void inject_prefetch_error(uint64_t line_address, uint32_t count) {
    prefetch_error_lines_[line_address & ~uint64_t{63}] += count;
  }

  // Inputs of the coming clock edge
  bool arready();
  const AxiBeat& beat(uint64_t cycle);

  // Transfers at the clock edge
  void accept_ar(uint64_t cycle, uint32_t id, uint64_t address, uint32_t length, uint32_t size, uint32_t burst);
  void beat_taken();

  // A prefetch buffer that a fence.i found live, as the observer reports it.
  // The line is compared with memory as it was when the read was accepted.
  void fence_prefetch_seen(uint64_t cycle, uint32_t id, bool done, bool taken, uint64_t line);
  // Reads that return after one or two flushes, fill and prefetch apart
  void flush_seen();
  uint64_t returned_after_flush(bool prefetch, uint32_t flushes) const {
    return after_flush_[prefetch][flushes - 1];
  }
  uint64_t fence_prefetch_done() const { return fence_prefetch_done_; }
  uint64_t fence_prefetch_flight() const { return fence_prefetch_flight_; }
  uint64_t fence_prefetch_taken() const { return fence_prefetch_taken_; }

  // I-cache contents as the reads show them. fence.i empties the cache and
  // poisons every read in flight, and a demand fetch seen at rename takes a
  // prefetched line into the cache.
  void fence_i();
  void demand_seen(uint64_t line_address, uint64_t cycle);
  bool line_cached(uint64_t line_address, uint64_t cycle) const;
  // More clean reads than ways into the line's set since the last fence.i
  // or reset, so the pseudo-LRU may have replaced a line there
  bool set_replaced(uint64_t line_address) const { return set_reads_[(line_address >> 6) & 63] > kWays; }

  bool busy() const { return !bursts_.empty(); }
  // Last cycle in which a read of the line was outstanding, 0 for never
  uint64_t line_active(uint64_t line_address) const {
    const auto found = line_active_.find(line_address & ~uint64_t{63});
    return found == line_active_.end() ? 0 : found->second;
  }
  uint64_t reads() const { return reads_; }
  uint64_t error_reads() const { return error_reads_; }
  uint64_t prefetch_reads() const { return prefetch_reads_; }
  uint64_t prefetch_error_reads() const { return prefetch_error_reads_; }
  bool line_failed(uint64_t line_address) const { return failed_lines_.count(line_address & ~uint64_t{63}) != 0; }

 private:
  struct Burst {
    uint64_t ready_cycle = 0;
    uint64_t line = 0;
    uint32_t first_beat = 0;
    uint32_t sent = 0;
    int error_beat = -1;
    uint32_t flushes = 0;
    bool decode_error = false;
    uint64_t serial = 0;
    std::array<uint8_t, 64> bytes{};
  };

  // Newest read of a line
  struct LineRead {
    uint64_t serial = 0;
    bool prefetch = false;
    bool outstanding = true;
    bool clean = true;
    bool poisoned = false;
    uint64_t accepted = 0;
    uint64_t done = 0;  // cycle of the last beat
    bool taken = false;  // a demand fetch used the prefetched line
    uint64_t taken_cycle = 0;
  };

  struct PrefetchLine {
    uint64_t line = 0;
    std::array<uint8_t, 64> bytes{};
  };

  MemoryModel& memory_;
  Random& random_;
  Failures& failures_;
  AxiSettings settings_;
  std::map<uint32_t, Burst> bursts_;  // by ID
  std::map<uint64_t, uint64_t> line_active_;
  std::map<uint64_t, LineRead> line_reads_;
  std::array<uint32_t, 64> set_reads_{};
  uint64_t serial_ = 0;
  uint64_t beat_cycle_ = 0;
  std::map<uint64_t, uint32_t> error_lines_;
  std::map<uint64_t, uint32_t> prefetch_error_lines_;
  std::map<uint64_t, uint32_t> failed_lines_;
  bool ready_this_cycle_ = false;
  AxiBeat beat_;
  uint32_t current_id_ = 0;
  bool have_current_ = false;
  uint64_t reads_ = 0;
  uint64_t error_reads_ = 0;
  uint64_t prefetch_reads_ = 0;
  uint64_t prefetch_error_reads_ = 0;
  std::array<PrefetchLine, kBufferIds - kFillIds> prefetched_{};
  uint64_t fence_prefetch_done_ = 0;
  uint64_t fence_prefetch_flight_ = 0;
  uint64_t fence_prefetch_taken_ = 0;
  uint64_t after_flush_[2][2] = {};
};

#endif
