#include "axi_model.h"

void AxiModel::reset() {
  bursts_.clear();
  line_reads_.clear();
  set_reads_.fill(0);
  beat_ = AxiBeat{};
  have_current_ = false;
}

bool AxiModel::arready() {
  ready_this_cycle_ = random_.chance(settings_.arready_rate);
  return ready_this_cycle_;
}

void AxiModel::accept_ar(uint64_t cycle, uint32_t id, uint64_t address, uint32_t length, uint32_t size,
                         uint32_t burst) {
  if (length != 3 || size != 4 || burst != 2 || (address & 15) != 0) {
    failures_.report(cycle, "AR 0x%llx is not a wrapping burst of 4 beats of 16 bytes (len %u, size %u, burst %u)",
                     static_cast<unsigned long long>(address), length, size, burst);
  }
  if (bursts_.count(id)) {
    failures_.report(cycle, "ARID %u reused before its last beat", id);
    return;
  }
  if (id >= kBufferIds) {
    failures_.report(cycle, "ARID %u names no fill or prefetch buffer", id);
  }
  const bool prefetch = id >= kFillIds;

  Burst entry;
  entry.ready_cycle = cycle + random_.range(settings_.latency_min, settings_.latency_max);
  entry.line = address & ~uint64_t{63};
  entry.first_beat = static_cast<uint32_t>((address >> 4) & 3);
  entry.decode_error = !memory_.in_ram(entry.line, 64);
  for (int byte = 0; byte < 64; ++byte) {
    entry.bytes[byte] = memory_.read8(entry.line + byte);
  }
  auto& injected = prefetch ? prefetch_error_lines_ : error_lines_;
  auto error = injected.find(entry.line);
  if (!entry.decode_error && error != injected.end() && error->second > 0) {
    entry.error_beat = static_cast<int>(random_.below(4));
    --error->second;
    ++error_reads_;
    if (prefetch) {
      ++prefetch_error_reads_;
    } else {
      ++failed_lines_[entry.line];
    }
  }
  prefetch_reads_ += prefetch;
  memory_.mark_fetched(entry.line);
  if (prefetch && id < kBufferIds) {
    prefetched_[id - kFillIds] = PrefetchLine{entry.line, entry.bytes};
  }
  entry.serial = ++serial_;
  LineRead read;
  read.serial = entry.serial;
  read.prefetch = prefetch;
  read.clean = !entry.decode_error && entry.error_beat < 0;
  read.accepted = cycle;
  line_reads_[entry.line] = read;
  bursts_[id] = entry;
  line_active_[entry.line] = cycle;
  ++reads_;
}

const AxiBeat& AxiModel::beat(uint64_t cycle) {
  beat_ = AxiBeat{};
  beat_cycle_ = cycle;
  for (const auto& [id, burst] : bursts_) {
    line_active_[burst.line] = cycle;
  }

  // One burst at a time unless interleaving, in which case any ready ID can send
  if (!have_current_ || settings_.interleave) {
    std::vector<uint32_t> ready;
    for (const auto& [id, burst] : bursts_) {
      if (burst.ready_cycle <= cycle) {
        ready.push_back(id);
      }
    }
    if (ready.empty()) {
      return beat_;
    }
    current_id_ = ready[random_.below(ready.size())];
    have_current_ = true;
  }
  if (!random_.chance(settings_.beat_rate)) {
    return beat_;
  }

  const Burst& burst = bursts_.at(current_id_);
  const uint32_t index = (burst.first_beat + burst.sent) & 3;
  beat_.valid = true;
  beat_.id = current_id_;
  beat_.last = burst.sent == 3;
  if (burst.decode_error) {
    beat_.resp = kDecerr;
  } else if (burst.error_beat == static_cast<int>(burst.sent)) {
    beat_.resp = kSlverr;
  }
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int byte = 3; byte >= 0; --byte) {
      value = (value << 8) | burst.bytes[index * 16 + word * 4 + byte];
    }
    // Data of a failed beat must never be used, so it is made conspicuous
    beat_.data[word] = beat_.resp == kOkay ? value : 0xdead0000u | (index << 4) | static_cast<uint32_t>(word);
  }
  return beat_;
}

void AxiModel::beat_taken() {
  if (!beat_.valid) {
    return;
  }
  Burst& burst = bursts_.at(beat_.id);
  ++burst.sent;
  if (burst.sent == 4) {
    const auto read = line_reads_.find(burst.line);
    if (read != line_reads_.end() && read->second.serial == burst.serial) {
      read->second.outstanding = false;
      read->second.done = beat_cycle_;
      set_reads_[(burst.line >> 6) & 63] += read->second.clean && !read->second.poisoned;
    }
    const bool prefetch = beat_.id >= kFillIds;
    if (burst.flushes >= 1) {
      ++after_flush_[prefetch][0];
    }
    if (burst.flushes >= 2) {
      ++after_flush_[prefetch][1];
    }
    bursts_.erase(beat_.id);
    have_current_ = false;
  }
}

void AxiModel::fence_i() {
  set_reads_.fill(0);
  for (auto read = line_reads_.begin(); read != line_reads_.end();) {
    if (read->second.outstanding) {
      read->second.poisoned = true;
      ++read;
    } else {
      read = line_reads_.erase(read);
    }
  }
}

void AxiModel::demand_seen(uint64_t line_address, uint64_t cycle) {
  const auto read = line_reads_.find(line_address & ~uint64_t{63});
  if (read != line_reads_.end() && read->second.prefetch && !read->second.taken && cycle > read->second.accepted) {
    read->second.taken = true;
    read->second.taken_cycle = cycle;
  }
}

// A clean buffer writes its line two cycles after its last beat at the
// earliest. Taking that earliest cycle counts a line as cached as soon as it
// can be, so no hit is ever taken for a buffer.
bool AxiModel::line_cached(uint64_t line_address, uint64_t cycle) const {
  constexpr uint64_t kWriteCycles = 2;
  const auto found = line_reads_.find(line_address & ~uint64_t{63});
  if (found == line_reads_.end()) {
    return false;
  }
  const LineRead& read = found->second;
  if (read.outstanding || !read.clean || read.poisoned || read.done + kWriteCycles > cycle) {
    return false;
  }
  return !read.prefetch || (read.taken && read.taken_cycle + kWriteCycles <= cycle);
}

void AxiModel::flush_seen() {
  for (auto& [id, burst] : bursts_) {
    ++burst.flushes;
  }
}

void AxiModel::fence_prefetch_seen(uint64_t cycle, uint32_t id, bool done, bool taken, uint64_t line) {
  if (id < kFillIds || id >= kBufferIds) {
    failures_.report(cycle, "prefetch buffer %u reported at fence.i", id);
    return;
  }
  // A buffer whose AR has not been accepted yet has nothing to compare
  if (prefetched_[id - kFillIds].line != line || (!done && bursts_.count(id) == 0)) {
    return;
  }
  const PrefetchLine& entry = prefetched_[id - kFillIds];
  bool modified = false;
  for (int byte = 0; byte < 64; ++byte) {
    modified = modified || memory_.read8(line + byte) != entry.bytes[byte];
  }
  if (done && taken) {
    ++fence_prefetch_taken_;
  } else if (modified && done) {
    ++fence_prefetch_done_;
  } else if (modified) {
    ++fence_prefetch_flight_;
  }
}
