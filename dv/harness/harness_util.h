#ifndef HARNESS_UTIL_H
#define HARNESS_UTIL_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

// BIT FIELDS OF VERILATOR PORTS
inline uint64_t field_mask(int width) { return width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1); }

template <typename T>
uint64_t get_field(const T& signal, int lsb, int width) {
  return (static_cast<uint64_t>(signal) >> lsb) & field_mask(width);
}

template <std::size_t N>
uint64_t get_field(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    if ((signal[position / 32] >> (position % 32)) & 1) {
      value |= uint64_t{1} << bit;
    }
  }
  return value;
}

template <typename T>
void set_field(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = field_mask(width) << lsb;
  signal = static_cast<T>((static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void set_field(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      signal[position / 32] |= mask;
    } else {
      signal[position / 32] &= ~mask;
    }
  }
}

// RANDOM SOURCE
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t below(uint64_t limit) { return limit ? engine_() % limit : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability; }

 private:
  std::mt19937_64 engine_;
};

// FAILURES
// Every check reports here. Only the first 20 are printed, and the first is
// repeated above the result line.
class Failures {
 public:
  void report(uint64_t cycle, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    char text[1024];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    ++count_;
    if (count_ <= kPrinted) {
      std::printf("error: cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text);
    }
    if (first_.empty()) {
      first_ = text;
    }
  }
  uint64_t count() const { return count_; }
  const std::string& first() const { return first_; }

 private:
  static constexpr uint64_t kPrinted = 20;
  uint64_t count_ = 0;
  std::string first_;
};

#endif
