#ifndef ARX_ADAPT_MODEL_H
#define ARX_ADAPT_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

namespace adapt {

constexpr int kTaps = 16;
constexpr int kMain = 4;
constexpr int kPre = 3;
constexpr int kPost = 5;
constexpr int kLevels = 4;
constexpr int kFrac = 12;
constexpr int64_t kOne = int64_t(1) << kFrac;
constexpr uint32_t kSeed = 0x2545F491u;
constexpr int64_t kSatStop = 65536;
constexpr int kEventMax = 65535;
constexpr int kBlindMax = 255;
// the free taps and the targets stop at -512 and 511 with a zero fraction, as C[3] and C[5] stop at
// their windows, so one fractional step down from the top publishes 510
constexpr int64_t kWideLow = -512 * kOne;
constexpr int64_t kWideHigh = 511 * kOne;
constexpr int16_t kResetLevel[kLevels] = {-96, -32, 32, 96};

enum Group { kGroupTaps = 0, kGroupLevels = 1, kGroupRho = 2 };

inline int sign_of(int value) { return value >= 0 ? 1 : -1; }

inline int64_t step_of(int shift) { return shift > kFrac ? 0 : kOne >> shift; }

inline int leading_one(int value) {
  int q = -1;
  for (int b = 0; b < 16; ++b)
    if ((value >> b) & 1) q = b;
  return q;
}

inline uint32_t lfsr_step(uint32_t s) {
  const uint32_t feedback = ((s >> 30) ^ (s >> 27)) & 1u;
  return ((s << 1) | feedback) & 0x7fffffffu;
}

inline uint32_t lfsr_advance(uint32_t s) {
  for (int k = 0; k < 16; ++k) s = lfsr_step(s);
  return s;
}

inline int lane_of(uint32_t s, int lanes) { return int((uint64_t(s & 0xffffu) * uint64_t(lanes)) >> 16); }

// port values of one cycle, as sampled by the edge that ends it
struct Inputs {
  bool rst_n = false;
  std::vector<int> data, dec, err, y;
  bool valid = false;
  int sat_count = 0;
  bool enable = false, track = false;
  bool commit_ready = false, commit_ready_early = false;
  bool restart = false, restart_next = false, start = false;
  int mag = 0, outer = 96;
  int main_tap = 256, pre_min = 0, pre_max = 0, post_min = 0, post_max = 0, rho_max = 96;
  int tap_shift_acq = 5, tap_shift_trk = 8, level_shift_acq = 5, level_shift_trk = 8;
  int rho_shift_acq = 6, rho_shift_trk = 9, blind_shift = 5, blind_windows = 8;
  int window = 512, level_min = 32, sat_max = 16384;
  int freeze = 0, force = 0, freeze_next = 0, force_next = 0;
  std::array<int, kTaps> force_coef{};
  std::array<int, kLevels> force_level{-96, -32, 32, 96};
  int force_rho = 0;

  explicit Inputs(int lanes = 0) : data(lanes, 0), dec(lanes, 0), err(lanes, 0), y(lanes, 0) {}
};

struct Set {
  std::array<int64_t, kTaps> coef{};
  std::array<int64_t, kLevels> level{};
  int64_t rho = 0;
};

// what the edge did, for the bench's own checks and coverage
struct EdgeEvents {
  bool taken = false, blind_sample = false;
  bool window_end = false, qualified = false;
  int64_t sat_sum = 0;
  std::array<int, kLevels> counts{};
  int lane = -1, error_sign = 0;
  bool forced[3] = {false, false, false};
  bool started = false, restarted = false;
};

class Model {
 public:
  explicit Model(int lanes) : lanes_(lanes), tail_(15, 1), dec_last_(0), y_last_(0) { clear(); }

  // published values after the last edge
  int coef(int i) const { return i == kMain ? main_reg_ : int(kept_.coef[i] >> kFrac); }
  int level(int j) const { return int(kept_.level[j] >> kFrac); }
  int rho() const { return int(kept_.rho >> kFrac); }
  bool frozen() const { return frozen_; }
  int discard_count() const { return discards_; }
  // no window is in progress while enable is low, so none is blind
  bool blind(int blind_windows) const { return enabled_ && blind_count_ < blind_windows; }
  int window_count() const { return count_; }
  int64_t sat_sum() const { return sat_sum_; }
  bool request_window() const { return request_window_; }
  bool request_force() const { return request_force_; }
  bool update_valid() const { return update_.valid; }

  // combinational commit of the cycle whose inputs are given
  bool commit(const Inputs& in) const {
    return in.commit_ready && (request_force_ || (request_window_ && in.enable));
  }

  EdgeEvents edge(const Inputs& in) {
    EdgeEvents ev;
    const bool commit_now = commit(in);
    const int rho_before = rho();

    // lane register and LFSR
    const int lane_before = lane_;
    const bool lane_known_before = lane_known_;
    if (lfsr_known_) {
      lane_ = lane_of(lfsr_, lanes_);
      lane_known_ = true;
    } else {
      lane_known_ = false;
    }

    if (!in.rst_n) {
      clear();
      enabled_ = in.enable;
      lfsr_ = kSeed;
      lfsr_known_ = true;
      // the lane register resets with the LFSR, so the first word after reset is sampled at lane 0
      lane_ = 0;
      lane_known_ = true;
      shift_pipeline(in, lane_before, lane_known_before, rho_before, false);
      register_settings(in);
      return ev;
    }
    lfsr_ = lfsr_advance(lfsr_);
    enabled_ = in.enable;

    // update of the sample registered at the edge before
    const Sample& s = update_;
    const bool taken = s.valid && in.enable;
    ev.taken = taken;
    const bool blind_now = blind_count_ < in.blind_windows;
    Set next_working = working_;
    Set next_kept = kept_;
    bool request_window = false;
    if (!in.enable) {
      next_working = kept_;
      count_ = 0;
      counts_.fill(0);
      sat_sum_ = 0;
      blind_count_ = 0;
    } else {
      sat_sum_ = std::min(kSatStop, sat_sum_ + in.sat_count);
      if (taken) {
        ev.lane = s.lane;
        ev.error_sign = s.err_zero ? 0 : (s.err_negative ? -1 : 1);
        ++count_;
        ++counts_[s.dec];
        apply_update(s, in, blind_now, next_working);
        ev.blind_sample = blind_now;
        if (count_ >= std::max(in.window, 1)) {
          ev.window_end = true;
          bool qualified = sat_sum_ <= in.sat_max;
          for (int j = 0; j < kLevels; ++j) qualified = qualified && counts_[j] >= in.level_min;
          ev.qualified = qualified;
          ev.sat_sum = sat_sum_;
          ev.counts = counts_;
          for (int g = 0; g < 3; ++g) {
            const bool keep = qualified && !((in.freeze >> g) & 1);
            if (keep)
              copy_group(g, next_working, next_kept);
            else
              copy_group(g, next_kept, next_working);
          }
          frozen_ = !qualified;
          if (!qualified) discards_ = std::min(kEventMax, discards_ + 1);
          if (qualified) {
            blind_count_ = std::min(kBlindMax, blind_count_ + 1);
            request_window = (in.freeze & 7) != 7;
          }
          count_ = 0;
          counts_.fill(0);
          sat_sum_ = 0;
        }
      }
    }

    // loads: start, restart, force, in rising order of priority
    bool request_force = false;
    if (in.start && in.mag != 0 && !((in.freeze >> kGroupLevels) & 1)) {
      const int64_t m = in.mag, h = (m + 1) >> 1;
      const int64_t start[kLevels] = {-(m + h), -h, h, m + h};
      for (int j = 0; j < kLevels; ++j) next_working.level[j] = next_kept.level[j] = start[j] * kOne;
      request_force = true;
      ev.started = true;
    }
    for (int g = 0; g < 3; ++g) {
      const bool by_restart = in.restart && !((in.freeze >> g) & 1);
      const bool by_force = (in.force >> g) & 1;
      if (by_restart || by_force) {
        load_group(g, in, next_working);
        load_group(g, in, next_kept);
        request_force = true;
        ev.forced[g] = by_force;
        ev.restarted = ev.restarted || by_restart;
      }
    }
    limit(next_working);
    limit(next_kept);
    working_ = next_working;
    kept_ = next_kept;

    if (commit_now) {
      request_window_ = false;
      request_force_ = false;
    }
    request_window_ = request_window_ || request_window;
    request_force_ = request_force_ || request_force;

    shift_pipeline(in, lane_before, lane_known_before, rho_before, true);
    register_settings(in);
    return ev;
  }

 private:
  struct Sample {
    bool valid = false;
    int lane = 0;
    std::array<int, kTaps> sign{};
    int y0 = 0, y1 = 0;
    int64_t product = 0;
    bool err_negative = false, err_zero = true;
    int dec = 0, prev = 0;
    int blind_dir = 0;
    int64_t blind_step = 0;
  };

  void clear() {
    for (int i = 0; i < kTaps; ++i) kept_.coef[i] = 0;
    for (int j = 0; j < kLevels; ++j) kept_.level[j] = int64_t(kResetLevel[j]) * kOne;
    kept_.rho = 0;
    working_ = kept_;
    count_ = 0;
    counts_.fill(0);
    sat_sum_ = 0;
    frozen_ = false;
    discards_ = 0;
    blind_count_ = 0;
    request_window_ = false;
    request_force_ = false;
    enabled_ = false;
    for (auto& p : pipe_) p.valid = false;
    update_.valid = false;
  }

  void register_settings(const Inputs& in) {
    main_reg_ = in.main_tap;
    pre_low_ = int64_t(in.pre_min) * kOne;
    pre_high_ = int64_t(in.pre_max) * kOne;
    post_low_ = int64_t(in.post_min) * kOne;
    post_high_ = int64_t(in.post_max) * kOne;
    rho_high_ = int64_t(std::min(in.rho_max & 0xff, 127)) * kOne;
    tap_step_[0] = step_of(in.tap_shift_acq);
    tap_step_[1] = step_of(in.tap_shift_trk);
    rho_step_[0] = step_of(in.rho_shift_acq);
    rho_step_[1] = step_of(in.rho_shift_trk);
    const int q = leading_one(in.outer);
    level_step_[0] = step_of(std::min(std::max(in.level_shift_acq + 6 - q, 0), 31));
    level_step_[1] = step_of(std::min(std::max(in.level_shift_trk + 6 - q, 0), 31));
  }

  static int64_t clamp(int64_t v, int64_t low, int64_t high) { return std::min(std::max(v, low), high); }

  void limit(Set& set) const {
    for (int i = 0; i < kTaps; ++i) {
      if (i == kPre)
        set.coef[i] = clamp(set.coef[i], pre_low_, pre_high_);
      else if (i == kPost)
        set.coef[i] = clamp(set.coef[i], post_low_, post_high_);
      else
        set.coef[i] = clamp(set.coef[i], kWideLow, kWideHigh);
    }
    set.coef[kMain] = 0;
    for (auto& t : set.level) t = clamp(t, kWideLow, kWideHigh);
    set.rho = clamp(set.rho, 0, rho_high_);
  }

  static void copy_group(int g, const Set& from, Set& to) {
    if (g == kGroupTaps) to.coef = from.coef;
    if (g == kGroupLevels) to.level = from.level;
    if (g == kGroupRho) to.rho = from.rho;
  }

  static void load_group(int g, const Inputs& in, Set& to) {
    if (g == kGroupTaps)
      for (int i = 0; i < kTaps; ++i) to.coef[i] = i == kMain ? 0 : int64_t(in.force_coef[i]) * kOne;
    if (g == kGroupLevels)
      for (int j = 0; j < kLevels; ++j) to.level[j] = int64_t(in.force_level[j]) * kOne;
    if (g == kGroupRho) to.rho = int64_t(in.force_rho) * kOne;
  }

  void apply_update(const Sample& s, const Inputs& in, bool blind_now, Set& w) const {
    const int gear = in.track ? 1 : 0;
    if (blind_now) {
      if (!((in.freeze >> kGroupRho) & 1) && s.blind_dir != 0) w.rho += s.blind_dir * s.blind_step;
      return;
    }
    if (s.err_zero) return;
    const int se = s.err_negative ? -1 : 1;
    if (!((in.freeze >> kGroupTaps) & 1))
      for (int i = 0; i < kTaps; ++i)
        if (i != kMain) w.coef[i] -= tap_step_[gear] * se * s.sign[i];
    if (!((in.freeze >> kGroupLevels) & 1)) w.level[s.dec] += level_step_[gear] * se;
    if (!((in.freeze >> kGroupRho) & 1)) w.rho += rho_step_[gear] * se * sign_of(level(s.prev));
  }

  // stages after edges a .. a + 4 of the word sampled at edge a
  void shift_pipeline(const Inputs& in, int lane_before, bool lane_known_before, int rho_before, bool running) {
    Sample next_update = pipe_[4];
    Sample& s4 = next_update;
    const int lane = s4.lane;
    s4.err_negative = in.err[lane] < 0;
    s4.err_zero = in.err[lane] == 0;
    s4.dec = in.dec[lane];
    s4.prev = lane == 0 ? dec_last_ : in.dec[lane - 1];
    const int64_t z = 128 * int64_t(s4.y0) - s4.product;
    s4.blind_dir = z == 0 ? 0 : (z > 0 ? 1 : -1) * sign_of(s4.y1);
    s4.blind_step = std::min<int64_t>((z < 0 ? -z : z) >> in.blind_shift, kOne);

    Sample s3 = pipe_[3];
    s3.product = int64_t(rho_before) * s3.y1;
    Sample s2 = pipe_[2];
    s2.y0 = in.y[s2.lane];
    s2.y1 = s2.lane == 0 ? y_last_ : in.y[s2.lane - 1];
    Sample s1 = pipe_[1];
    Sample s0;
    s0.valid = in.valid && lane_known_before;
    s0.lane = lane_known_before ? lane_before : 0;
    for (int i = 0; i < kTaps; ++i) {
      const int index = s0.lane - i;
      s0.sign[i] = index >= 0 ? sign_of(in.data[index]) : tail_[15 + index];
    }

    update_ = s4;
    pipe_[4] = s3;
    pipe_[3] = s2;
    pipe_[2] = s1;
    pipe_[1] = s0;
    if (!running || !in.rst_n) {
      update_.valid = false;
      for (auto& p : pipe_) p.valid = false;
    }
    for (int k = 0; k < 15; ++k) tail_[k] = sign_of(in.data[lanes_ - 15 + k]);
    dec_last_ = in.dec[lanes_ - 1];
    y_last_ = in.y[lanes_ - 1];
  }

  int lanes_;
  uint32_t lfsr_ = 0;
  bool lfsr_known_ = false;
  int lane_ = 0;
  bool lane_known_ = false;
  std::array<Sample, 5> pipe_{};
  Sample update_{};
  std::vector<int> tail_;
  int dec_last_, y_last_;
  Set working_{}, kept_{};
  int count_ = 0;
  std::array<int, kLevels> counts_{};
  int64_t sat_sum_ = 0;
  bool frozen_ = false;
  int discards_ = 0;
  int blind_count_ = 0;
  bool request_window_ = false, request_force_ = false;
  bool enabled_ = false;
  int main_reg_ = 256;
  int64_t pre_low_ = 0, pre_high_ = 0, post_low_ = 0, post_high_ = 0, rho_high_ = 96 * kOne;
  int64_t tap_step_[2] = {0, 0}, level_step_[2] = {0, 0}, rho_step_[2] = {0, 0};
};

}  // namespace adapt

#endif
