#ifndef ARX_MON_MODEL_H
#define ARX_MON_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace mon {

constexpr uint64_t kCountMax = 0xFFFFFFFFull;
constexpr int kLevels = 4;
constexpr int kBins = 256;
constexpr int kLockRun = 16;

inline uint64_t saturating_add(uint64_t count, uint64_t step) {
  const uint64_t sum = count + step;
  return sum > kCountMax ? kCountMax : sum;
}

// PRBS_SEL 0 PRBS7, 1 PRBS15, 2 and 3 PRBS31
struct Taps {
  int k;
  int j;
};

inline Taps taps_of(int select) {
  if (select == 0) return {7, 6};
  if (select == 1) return {15, 14};
  return {31, 28};
}

inline int bin_of(int y) { return (y >> 2) + 128; }

// stream bit 2n is bit 2n+1 of symbol n with the swap clear, bit 2n with it set
inline void word_to_stream(const std::vector<uint8_t>& symbols, bool swap, std::vector<uint8_t>& bits) {
  bits.resize(2 * symbols.size());
  for (size_t n = 0; n < symbols.size(); ++n) {
    const uint8_t high = symbols[n] >> 1 & 1;
    const uint8_t low = symbols[n] & 1;
    bits[2 * n] = swap ? low : high;
    bits[2 * n + 1] = swap ? high : low;
  }
}

inline void stream_to_word(const std::vector<uint8_t>& bits, bool swap, std::vector<uint8_t>& symbols) {
  symbols.resize(bits.size() / 2);
  for (size_t n = 0; n < symbols.size(); ++n) {
    const uint8_t first = bits[2 * n];
    const uint8_t second = bits[2 * n + 1];
    symbols[n] = swap ? uint8_t(second << 1 | first) : uint8_t(first << 1 | second);
  }
}

// transmitter of x^k + x^j + 1, b[n] = b[n-k] xor b[n-j]
class PrbsSource {
 public:
  void seed(uint64_t state) { state_ = state ? state : 1; }
  void select(int prbs_select) { taps_ = taps_of(prbs_select); }

  uint8_t next() {
    const uint8_t bit = uint8_t(((state_ >> (taps_.k - 1)) ^ (state_ >> (taps_.j - 1))) & 1);
    state_ = state_ << 1 | bit;
    return bit;
  }

 private:
  uint64_t state_ = 1;
  Taps taps_ = {31, 28};
};

// the checker of the interface specification, one valid word at a time
class PrbsChecker {
 public:
  struct Word {
    int flags = 0;
    int defined_flags = 0;
    bool counted = false;
  };

  // the previous valid word is not known after a reset
  void reset() {
    history_known_ = false;
    unlock();
  }

  void unlock() {
    locked_ = false;
    clean_run_ = 0;
    flag_run_ = 0;
  }

  bool locked() const { return locked_; }
  bool history_known() const { return history_known_; }

  Word flags(const std::vector<uint8_t>& bits, int select) const {
    const Taps taps = taps_of(select);
    Word word;
    uint64_t state = history_;
    for (size_t n = 0; n < bits.size(); ++n) {
      const uint64_t bit = bits[n];
      const uint64_t flag = (bit ^ (state >> (taps.k - 1)) ^ (state >> (taps.j - 1))) & 1;
      word.flags += int(flag);
      if (n >= size_t(taps.k)) word.defined_flags += int(flag);
      state = state << 1 | bit;
    }
    return word;
  }

  Word take(const std::vector<uint8_t>& bits, int select) {
    Word word = flags(bits, select);
    word.counted = locked_;
    for (uint8_t bit : bits) history_ = history_ << 1 | bit;
    history_known_ = true;
    if (word.flags == 0) {
      flag_run_ = 0;
      if (clean_run_ < kLockRun) ++clean_run_;
      if (clean_run_ == kLockRun) locked_ = true;
    } else {
      clean_run_ = 0;
      if (flag_run_ < kLockRun) ++flag_run_;
      if (flag_run_ == kLockRun) locked_ = false;
    }
    return word;
  }

 private:
  uint64_t history_ = 0;
  bool history_known_ = false;
  bool locked_ = false;
  int clean_run_ = 0;
  int flag_run_ = 0;
};

// bins under both phases of the update slots, which the specification does not tie to any edge;
// guard slots may or may not have counted and go to the uncertain count
struct Histogram {
  struct Phase {
    bool alive = true;
    std::vector<uint32_t> count = std::vector<uint32_t>(kLevels * kBins, 0);
    uint64_t updates = 0;
    uint64_t uncertain = 0;
  };
  std::array<Phase, 2> phase;
  uint64_t reads = 0;
  bool defined = false;

  void clear(bool known) {
    for (auto& p : phase) {
      p.alive = true;
      std::fill(p.count.begin(), p.count.end(), 0);
      p.updates = 0;
      p.uncertain = 0;
    }
    reads = 0;
    defined = known;
  }

  static int index(int level, int bin) { return level * kBins + bin; }
};

}  // namespace mon

#endif
