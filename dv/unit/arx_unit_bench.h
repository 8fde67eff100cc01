#ifndef ARX_UNIT_BENCH_H
#define ARX_UNIT_BENCH_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

namespace bench {

// packed bus access, element i of width w in bits [w(i+1)-1:wi]
inline void put_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = uint32_t(1) << (bit % 32);
    if ((value >> b) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

inline uint32_t get_bits(const uint32_t* words, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

template <std::size_t N>
void put(VlWide<N>& bus, int index, int width, int value) {
  put_bits(bus.data(), index * width, width, uint32_t(value));
}

template <std::size_t N>
uint32_t get(const VlWide<N>& bus, int index, int width) {
  return get_bits(bus.data(), index * width, width);
}

template <typename T>
void put(T& bus, int index, int width, int value) {
  const uint64_t mask = ((uint64_t(1) << width) - 1) << (index * width);
  const uint64_t field = (uint64_t(uint32_t(value)) << (index * width)) & mask;
  bus = T((uint64_t(bus) & ~mask) | field);
}

template <typename T>
uint32_t get(const T& bus, int index, int width) {
  return uint32_t((uint64_t(bus) >> (index * width)) & ((uint64_t(1) << width) - 1));
}

inline int to_signed(uint32_t value, int width) {
  return (value >> (width - 1)) & 1 ? int(value) - (1 << width) : int(value);
}

struct Options {
  uint32_t seed = 1;
  int cycles = 3000;
};

inline Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i + 1 < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed")) options.seed = uint32_t(std::strtoul(argv[i + 1], nullptr, 0));
    if (!std::strcmp(argv[i], "--cycles")) options.cycles = std::atoi(argv[i + 1]);
  }
  return options;
}

class Random {
 public:
  explicit Random(uint32_t seed) : engine_(seed) {}
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(engine_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p; }

 private:
  std::mt19937 engine_;
};

// reset for the first four cycles, then pulses of one to six cycles at random in mid-traffic
template <typename R>
std::vector<bool> reset_pattern(R& random, int cycles, int size) {
  std::vector<bool> rst_n(size, true);
  for (int t = 0; t < 4; ++t) rst_n[t] = false;
  for (int t = 40; t < cycles - 10; ++t)
    if (random.chance(1.0 / 300)) {
      const int length = random.range(1, 6);
      for (int k = 0; k < length; ++k) rst_n[t + k] = false;
      t += length + 2;
    }
  return rst_n;
}

struct Report {
  const char* unit;
  int lanes;
  uint32_t seed;

  [[noreturn]] void fail(long cycle, const std::string& what, int lane, long expected,
                         long seen) const {
    std::printf("FAIL %s lanes=%d seed=%u cycle=%ld %s lane=%d expected=%ld seen=%ld\n", unit, lanes,
                seed, cycle, what.c_str(), lane, expected, seen);
    std::fflush(stdout);
    std::exit(1);
  }

  void require(bool condition, const char* what) const {
    if (condition) return;
    std::printf("FAIL %s lanes=%d seed=%u stimulus never reached: %s\n", unit, lanes, seed, what);
    std::fflush(stdout);
    std::exit(1);
  }
};

}  // namespace bench

#endif
