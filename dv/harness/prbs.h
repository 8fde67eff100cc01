#ifndef ARX_PRBS_H
#define ARX_PRBS_H

#include <cstdint>

namespace arx {

// fibonacci generator for x^order + x^tap + 1
class Prbs {
 public:
  Prbs() = default;
  Prbs(int order, uint32_t seed) : order_(order) {
    tap_ = order == 7 ? 6 : order == 15 ? 14 : 28;
    mask_ = order == 31 ? 0x7fffffffu : (1u << order) - 1u;
    state_ = seed & mask_;
    if (state_ == 0) state_ = 1;
  }

  int next() {
    const uint32_t bit = ((state_ >> (order_ - 1)) ^ (state_ >> (tap_ - 1))) & 1u;
    state_ = ((state_ << 1) | bit) & mask_;
    return int(bit);
  }

  int order() const { return order_; }

 private:
  int order_ = 31;
  int tap_ = 28;
  uint32_t mask_ = 0x7fffffffu;
  uint32_t state_ = 1;
};

}  // namespace arx

#endif
