#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Varx_cdr.h"
#include "Varx_cdr___024root.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kSlices = 36;
constexpr int kSymW = 2;
constexpr int kErrW = 8;
constexpr int kTedW = 18;
constexpr int kSliceTedW = 13;
constexpr int kFreqW = 28;
constexpr int kFrac = 24;
// slew limit of the specification, 8 codes per cycle above 144 lanes
constexpr int kSlew = kLanes > 144 ? 8 : 4;
// a word's saturation count leads its detector sum by this many cycles
constexpr int kSatLatency = 4;
constexpr int kSatLimit = kLanes / 2;
// restarts of the rate estimate in tracking: a fit over blocks of 2^9 words or more is checked for a
// step of 2^3 codes of phase over a block, and F is checked for a gap of 1/4 code per cycle at 72
// lanes
constexpr int kRateStepLog = 3;
constexpr int kRateCheckLog = 9;
constexpr int64_t kRateGap = (int64_t(kLanes) << (kFrac - 2)) / 72;

int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  return std::min(std::max(value, -high - 1), high);
}

// arithmetic shift, rounds toward minus infinity
int64_t shift_right(int64_t value, int bits) { return value >> bits; }

// a register of `bits` bits in two's complement
int64_t wrap(int64_t value, int bits) {
  const int spare = 64 - bits;
  return int64_t(uint64_t(value) << spare) >> spare;
}

int slice_of(int lane) { return ((lane - 4) % kSlices + kSlices) % kSlices; }

// a gain times the reciprocal as two shifted terms: shift_a, and shift_b added or subtracted
struct Terms {
  int shift_a = 0, shift_b = 0;
  bool second = false, subtract = false;
  int choice = 0;
};

int leading_one(uint32_t value) {
  int lead = 0;
  for (int b = 0; b < 32; ++b)
    if (value >> b & 1) lead = b;
  return lead;
}

// nearest of 1, 17/16, 9/8, 5/4, 3/2, 7/4, 15/8, 31/16 and 2 to m / 128, m from 128 to 255, as
// 2^up (1 + sign 2^-offset)
Terms mantissa_terms(int m) {
  static const int kBelow[] = {132, 140, 152, 176, 208, 232, 244, 252};
  static const int kUp[] = {0, 0, 0, 0, 0, 1, 1, 1, 1};
  static const int kOffset[] = {0, 4, 3, 2, 1, 3, 4, 5, 0};
  int choice = 0;
  while (choice < 8 && m >= kBelow[choice]) ++choice;
  Terms t;
  t.shift_a = kUp[choice];
  t.shift_b = kOffset[choice];
  t.second = kOffset[choice] != 0;
  t.subtract = kUp[choice] && kOffset[choice] != 0;
  t.choice = choice;
  return t;
}

// value / 2^frac as 2^-shift_a (+/-) 2^-shift_b, shifts counted from a head of `head` bits
Terms fold(uint32_t value, int width, int frac, int head, int shift) {
  const int lead = leading_one(value);
  const int m = int(((value << (width - 1 - lead)) & ((1u << width) - 1)) >> (width - 8));
  Terms t = mantissa_terms(m);
  const int base = head + frac - lead - t.shift_a;
  t.shift_a = shift + base;
  t.shift_b = shift + base + t.shift_b;
  return t;
}

int64_t apply(int64_t x, const Terms& t) {
  const int64_t b = t.second ? shift_right(x, t.shift_b) : 0;
  return shift_right(x, t.shift_a) + (t.subtract ? -b : b);
}

struct Config {
  int kp_acq = 12, ki_acq = 17, kp_trk = 12, ki_trk = 18, kf_acq = 3;
  int min_trans = 8;
  int flock_win = 0;
  int flock_thr = 128;
  int hold_shift = 12;
};

struct Inputs {
  std::vector<uint8_t> dec = std::vector<uint8_t>(kLanes);
  std::vector<int> err = std::vector<int>(kLanes);
  int trans = 0;
  int err_sum = 0;
  int sat_count = 0;
  bool enable = false;
  bool track = false;
  bool restart = false;
  int recip = 63;
};

struct Coverage {
  long clamped_steps = 0, wraps = 0, phase_saturations = 0, freq_saturations = 0;
  long unqualified = 0, detector_terms = 0, tracking = 0, acquiring = 0, held = 0;
  long lock_rises = 0, lock_falls = 0, restarts = 0, lock_held_runs = 0;
  long rate_advances = 0, rate_blocks = 0, short_blocks = 0, growths = 0, wide_blocks = 0, full_spans = 0;
  long acquiring_clears = 0, tracking_keeps = 0;
  long step_restarts = 0, gap_restarts = 0, steps_passed = 0, young_ends = 0, young_fits = 0;
  long rates_kept = 0, rates_dropped = 0, kept_holds = 0, young_holds = 0;
  long gaps_dropped = 0, gaps_cleared = 0;
  long overloaded = 0;
  std::array<long, 9> gain_choices{}, detector_choices{};
};

class Cdr {
 public:
  // detector sums, never reset
  int64_t ted = 0;
  std::array<int64_t, kSlices> slice_ted{};
  int code = 0;
  int64_t phase = 0;
  int64_t freq = 0;
  bool lock = false;
  // demand of the last update, in whole codes, and whether the code took a step from it
  int64_t demand = 0;
  bool moved = false;
  // rate estimate
  int64_t increment = 0;
  bool increment_pending = false;
  int64_t rise = 0, phase_sum = 0;
  int64_t rise_old = 0, phase_sum_old = 0;
  int count = 0;
  int block = 4;
  bool block_old = false;
  int64_t rate = 0;
  bool rate_valid = false;
  // fit of the last full block, its b and whether its blocks no longer grow, waiting to be taken
  int64_t fit = 0;
  int fit_block = 4;
  bool fit_fixed = false;
  bool fit_waiting = false;
  // G, the last fit taken since the restart, the young estimate after a restart in tracking, and
  // the gap of F to H registered for the edge after next, which every clear drops
  int64_t taken_fit = 0;
  bool taken_valid = false;
  bool young = false;
  bool gap = false;

  bool hold_ready() const { return !young; }

  void reset_loop() {
    code = 0;
    phase = 0;
    freq = 0;
    clear_rate();
    overload_.fill(false);
    clear_lock();
    clear_detector();
  }

  void clear_rate() {
    clear_blocks();
    young = false;
    rate = 0;
    rate_valid = false;
  }

  // blocks, fits and the registered gap
  void clear_blocks() {
    increment_pending = false;
    fit_waiting = false;
    taken_fit = 0;
    taken_valid = false;
    gap = false;
    rise = 0;
    phase_sum = 0;
    rise_old = 0;
    phase_sum_old = 0;
    count = 0;
    block = 4;
    block_old = false;
  }

  // the word after the detector's word, the word itself and the word before it
  bool overloaded() const {
    return overload_[kSatLatency - 2] || overload_[kSatLatency - 1] || overload_[kSatLatency];
  }

  // the qualifier is the detector's only reset state, so D is 0 for the next three updates
  void clear_detector() {
    prev_qualified_ = false;
    product_qualified_ = false;
    difference_valid_ = false;
    detector_ = 0;
  }

  void clear_lock() {
    lock = false;
    window_sum_ = 0;
    window_count_ = 0;
    done_ = false;
    quiet_valid_ = false;
    prev_sum_ = 0;
    prev_quiet_ = false;
  }

  void step(const Inputs& in, const Config& cfg, bool rst, Coverage& cov) {
    const int64_t ted_old = ted;

    // timing detector, the last lane waits for lane 0 of this word
    int64_t total = 0;
    std::array<int64_t, kSlices> slices{};
    const int tail = kLanes - 1;
    const int64_t u_tail = int64_t(last_err_) * (before_last_dec_ - in.dec[0]);
    total += u_tail;
    slices[slice_of(tail)] += u_tail;
    for (int n = 0; n < tail; ++n) {
      const int before = n == 0 ? last_dec_ : in.dec[n - 1];
      const int64_t u = int64_t(in.err[n]) * (before - in.dec[n + 1]);
      total += u;
      slices[slice_of(n)] += u;
    }
    ted = total;
    slice_ted = slices;
    last_err_ = in.err[tail];
    last_dec_ = in.dec[tail];
    before_last_dec_ = in.dec[tail - 1];

    // saturation flags of the words around the detector's word
    const bool overload = overloaded();
    for (int k = kSatLatency; k > 0; --k) overload_[k] = overload_[k - 1];
    overload_[0] = in.sat_count > kSatLimit;

    // frequency detector pipeline runs in every cycle
    const bool qualified = in.trans >= cfg.min_trans && !overload;
    const int64_t d_old = detector_;
    detector_ = difference_valid_ ? apply(difference_ * 16, fd_terms_) : 0;
    if (difference_valid_) ++cov.detector_choices[fd_terms_.choice];
    difference_ = shift_right(product_a_ - product_b_, cfg.kf_acq);
    difference_valid_ = product_qualified_;
    product_a_ = prev_ted_ * int64_t(in.err_sum);
    product_b_ = ted_old * int64_t(prev_err_sum_);
    product_qualified_ = qualified && prev_qualified_;
    prev_ted_ = ted_old;
    prev_err_sum_ = in.err_sum;
    prev_qualified_ = qualified;

    // folded gains as registered at the edge before, the square one edge earlier
    const Gains gains = gains_;
    gains_.prop_acq = fold(uint32_t(in.recip), 8, 6, 2, cfg.kp_acq);
    gains_.prop_trk = fold(uint32_t(in.recip), 8, 6, 2, cfg.kp_trk);
    gains_.integral_acq = fold(uint32_t(in.recip), 8, 6, 2, cfg.ki_acq);
    gains_.integral_trk = fold(uint32_t(in.recip), 8, 6, 2, cfg.ki_trk);
    fd_terms_ = fold(square_, 16, 12, 4, 0);
    square_ = uint32_t(in.recip * in.recip);

    moved = false;
    if (rst) {
      reset_loop();
      return;
    }
    if (in.restart) {
      phase = 0;
      freq = 0;
      clear_rate();
      clear_lock();
      clear_detector();
      ++cov.restarts;
      return;
    }
    // The gap of F to a valid H is registered off the loop and restarts the estimate one edge later,
    // only if track is still high in the cycle before that edge.
    const bool gap_restart = gap && in.track;
    cov.gaps_dropped += gap && !in.track;
    const bool gap_next = in.track && rate_valid && std::llabs(freq - rate) >= kRateGap;

    // a word without a detector update is no evidence for or against frequency lock
    if (!in.enable) {
      const bool noisy = advance_lock(cfg, false, 0, cov);
      advance_rate(cfg, in.track, noisy, gap_restart, gap_next, false, 0, cov);
      ++cov.held;
      return;
    }

    // loop filter
    const Terms& kp = in.track ? gains.prop_trk : gains.prop_acq;
    const Terms& ki = in.track ? gains.integral_trk : gains.integral_acq;
    const int64_t g = qualified ? 1 : 0;
    const int64_t a = in.track ? 0 : 1;
    const int64_t scaled = ted_old * (int64_t(1) << (kFrac + 2));
    const int64_t second = kp.second ? saturate(shift_right(scaled, kp.shift_b), 32) : 0;
    const int64_t proportional =
        g * (saturate(shift_right(scaled, kp.shift_a), 32) + (kp.subtract ? -second : second));
    const int64_t freq_sum = freq + g * apply(scaled, ki) + a * d_old;
    const int64_t freq_next = saturate(freq_sum, kFreqW);
    const bool by_rate = in.track && !qualified && rate_valid;
    cov.kept_holds += by_rate && young && rate != freq;
    cov.young_holds += in.track && !qualified && !rate_valid && young;
    const int64_t advance = by_rate ? rate : freq;
    const int64_t accumulated = phase + proportional + advance;
    const int64_t integer = shift_right(accumulated, kFrac);
    const int64_t step = std::min<int64_t>(std::max<int64_t>(integer, -kSlew), kSlew);
    const int64_t phase_next = saturate(accumulated - step * (int64_t(1) << kFrac), 32);
    const int code_next = int((code + step) & 63);
    demand = integer;
    moved = true;
    const bool noisy = advance_lock(cfg, qualified, step, cov);
    advance_rate(cfg, in.track, noisy, gap_restart, gap_next, true, proportional + advance, cov);

    cov.clamped_steps += step != integer;
    cov.wraps += (code + step) != code_next;
    cov.phase_saturations += phase_next != accumulated - step * (int64_t(1) << kFrac);
    cov.freq_saturations += freq_next != freq_sum;
    cov.unqualified += !qualified;
    cov.overloaded += overload && in.trans >= cfg.min_trans;
    cov.detector_terms += a && d_old != 0;
    cov.tracking += in.track;
    cov.acquiring += !in.track;
    cov.rate_advances += by_rate && rate != freq;
    if (g) ++cov.gain_choices[kp.choice];

    code = code_next;
    phase = phase_next;
    freq = freq_next;
  }

 private:
  // window end at k, difference at k + 1, flag at k + 2. Only the window sum waits for a counted
  // word, because the flag must change exactly two edges after the window. The result tells whether
  // the flag was judged at this edge on a window that was not quiet.
  bool advance_lock(const Config& cfg, bool counted, int64_t advance, Coverage& cov) {
    const bool noisy = quiet_valid_ && !quiet_;
    if (quiet_valid_) {
      const bool was = lock;
      if (!quiet_) lock = false;
      else if (prev_quiet_) lock = true;
      prev_quiet_ = quiet_;
      cov.lock_rises += lock && !was;
      cov.lock_falls += !lock && was;
    }
    quiet_valid_ = done_;
    if (done_) {
      const int64_t difference = done_sum_ > prev_sum_ ? done_sum_ - prev_sum_ : prev_sum_ - done_sum_;
      quiet_ = (difference << 21) < (int64_t(cfg.flock_thr) << (2 * (cfg.flock_win + 4)));
      prev_sum_ = done_sum_;
    }
    done_ = false;
    if (!counted) return noisy;
    window_sum_ += advance;
    done_ = ++window_count_ == (1 << (cfg.flock_win + 4));
    if (done_) {
      done_sum_ = window_sum_;
      window_sum_ = 0;
      window_count_ = 0;
    }
    return noisy;
  }

  // The increment of an enabled cycle joins the estimate at the next edge. A window that clears the
  // estimate drops both the increment taken at its edge and the one of its own cycle, so the estimate
  // starts again with the word after the clear. A restart in tracking clears the blocks in the same
  // way and leaves the estimate young.
  void advance_rate(const Config& cfg, bool track, bool noisy, bool gap_restart, bool gap_next, bool enabled,
                    int64_t next, Coverage& cov) {
    const bool taken = increment_pending;
    const int64_t taken_increment = increment;
    increment = next;
    increment_pending = enabled;

    // the fit of the last full block is taken at the edge after it, unless it steps away from G
    const bool settled = fit_block >= kRateCheckLog || fit_fixed;
    const bool checked = fit_waiting && track && taken_valid && settled;
    const bool step_restart =
        checked && std::llabs(fit - taken_fit) >= (int64_t(1) << (kFrac + kRateStepLog - fit_block));
    if (noisy && !track) {
      clear_rate();
      ++cov.acquiring_clears;
      return;
    }
    if (step_restart || gap_restart) {
      cov.gaps_cleared += gap_next;
      cov.rates_kept += step_restart && !gap_restart && rate_valid;
      cov.rates_dropped += gap_restart && rate_valid;
      clear_blocks();
      // a step comes from a phase move inside the new fit, so H still holds, and a gap shows H to be
      // the rate from before a pull-in
      if (gap_restart) {
        rate = 0;
        rate_valid = false;
      }
      young = true;
      cov.step_restarts += step_restart;
      cov.gap_restarts += gap_restart;
      return;
    }
    cov.tracking_keeps += noisy;
    gap = gap_next;
    if (fit_waiting) {
      cov.steps_passed += checked;
      taken_fit = fit;
      taken_valid = true;
      if (!young || settled) {
        cov.young_ends += young;
        rate = fit;
        rate_valid = true;
        young = false;
      } else {
        ++cov.young_fits;
      }
      fit_waiting = false;
    }
    if (!taken) return;

    const int64_t rise_next = wrap(rise + taken_increment, 48);
    const int64_t phase_sum_next = wrap(phase_sum + shift_right(rise, 8), 54);
    if (count < (1 << block) - 1) {
      rise = rise_next;
      phase_sum = phase_sum_next;
      ++count;
      return;
    }

    // block full
    if (block_old) {
      fit = saturate(shift_right(rise_old, block) + shift_right(phase_sum_next - phase_sum_old, 2 * block - 8),
                     kFreqW);
      fit_block = block;
      fit_fixed = block + 1 >= cfg.hold_shift;
      fit_waiting = true;
      ++cov.rate_blocks;
      cov.short_blocks += cfg.hold_shift <= 5;
    }
    if (block_old && block + 1 < cfg.hold_shift) {
      phase_sum_old = wrap(phase_sum_old + phase_sum_next + (shift_right(rise_old, 8) << block), 54);
      rise_old = wrap(rise_old + rise_next, 48);
      ++block;
      ++cov.growths;
      cov.wide_blocks += block >= 8;
      cov.full_spans += block + 1 == cfg.hold_shift && cfg.hold_shift >= 6;
    } else {
      rise_old = rise_next;
      phase_sum_old = phase_sum_next;
    }
    block_old = true;
    rise = 0;
    phase_sum = 0;
    count = 0;
  }

  struct Gains {
    Terms prop_acq, prop_trk, integral_acq, integral_trk;
  };
  Gains gains_;
  Terms fd_terms_;
  uint32_t square_ = 0;
  int64_t difference_ = 0;
  bool difference_valid_ = false;
  std::array<bool, kSatLatency + 1> overload_{};
  int last_err_ = 0;
  int last_dec_ = 0;
  int before_last_dec_ = 0;
  int64_t prev_ted_ = 0;
  int prev_err_sum_ = 0;
  bool prev_qualified_ = false;
  int64_t product_a_ = 0;
  int64_t product_b_ = 0;
  bool product_qualified_ = false;
  int64_t detector_ = 0;
  int64_t window_sum_ = 0;
  int window_count_ = 0;
  bool done_ = false;
  int64_t done_sum_ = 0;
  bool quiet_valid_ = false;
  bool quiet_ = false;
  int64_t prev_sum_ = 0;
  bool prev_quiet_ = false;
};

int pick_shift(bench::Random& random) {
  const int mode = random.range(0, 4);
  return mode == 0 ? random.range(0, 31) : mode == 1 ? random.range(0, 6) : random.range(8, 20);
}

}  // namespace

// one word of inputs and the settings on the ports
void present(Varx_cdr* dut, const Inputs& in, const Config& cfg) {
  for (int n = 0; n < kLanes; ++n) {
    bench::put(dut->s_dec, n, kSymW, in.dec[n]);
    bench::put(dut->s_err, n, kErrW, in.err[n]);
  }
  dut->s_trans = uint16_t(in.trans);
  dut->s_err_sum = uint16_t(in.err_sum);
  dut->s_sat_count = uint16_t(in.sat_count);
  dut->enable = in.enable;
  dut->track = in.track;
  dut->restart = in.restart;
  dut->s_recip = uint8_t(in.recip);
  dut->cfg_kp_acq = uint8_t(cfg.kp_acq);
  dut->cfg_ki_acq = uint8_t(cfg.ki_acq);
  dut->cfg_kp_trk = uint8_t(cfg.kp_trk);
  dut->cfg_ki_trk = uint8_t(cfg.ki_trk);
  dut->cfg_kf_acq = uint8_t(cfg.kf_acq);
  dut->cfg_min_trans = uint16_t(cfg.min_trans);
  dut->cfg_flock_win = uint8_t(cfg.flock_win);
  dut->cfg_flock_thr = uint16_t(cfg.flock_thr);
  dut->cfg_hold_shift = uint8_t(cfg.hold_shift);
}

// R and the registers of the rate estimate, which the ports show only through the code
void compare_state(Varx_cdr* dut, const Cdr& model, const bench::Report& report, long time,
                   const std::string& prefix) {
  const auto* root = dut->rootp;
  const auto check = [&](const char* what, int64_t expected, int64_t seen) {
    if (seen != expected) report.fail(time, prefix + what, -1, long(expected), long(seen));
  };
  check("m_hold_ready", model.hold_ready(), dut->m_hold_ready);
  check("R", model.phase, wrap(root->arx_cdr__DOT__residual_reg, 32));
  check("H", model.rate, wrap(root->arx_cdr__DOT__rate_reg, kFreqW));
  check("H valid", model.rate_valid, root->arx_cdr__DOT__rate_valid_reg);
  check("G valid", model.taken_valid, root->arx_cdr__DOT__fit_known_reg);
  if (model.taken_valid) check("G", model.taken_fit, wrap(root->arx_cdr__DOT__fit_reg, kFreqW));
  check("b", model.block, root->arx_cdr__DOT__block_log_reg);
  check("k", model.count, root->arx_cdr__DOT__block_count_reg);
  check("Y", model.rise, wrap(int64_t(root->arx_cdr__DOT__rise_reg), 48));
  check("Z", model.phase_sum, wrap(int64_t(root->arx_cdr__DOT__level_reg), 54));
  check("Y0", model.rise_old, wrap(int64_t(root->arx_cdr__DOT__rise_last_reg), 48));
  check("Z0", model.phase_sum_old, wrap(int64_t(root->arx_cdr__DOT__level_last_reg), 54));
}

// Steady drift of F at a rate set by a constant detector sum, as in a loop that still slips while
// the frequency detector pulls F slowly. The lock rule allows a drift of the code rate below
// cfg_flock_thr x 2^-21 code per cycle squared, 8 x cfg_flock_thr in units of F per cycle. The rate
// is measured on the model and must lie on the intended side of that limit before the flag is judged.
struct Drift {
  int error = 0;
  int windows = 0;
  bool faster = false;
};

void drift_check(Varx_cdr* dut, const bench::Report& report, const Drift& drift, long& time) {
  Config cfg;
  cfg.kp_acq = 12;
  // the detector sum doubles with the lanes, and one more shift per doubling keeps the drift rates
  // of every build
  cfg.ki_acq = kLanes > 144 ? 24 : kLanes > 72 ? 23 : 22;
  cfg.flock_win = 5;
  cfg.flock_thr = 128;
  Inputs in;
  Coverage cov;
  Cdr model;
  // a repeating ramp of decisions gives every lane a slope of magnitude 2, so every word has the
  // same detector sum
  for (int n = 0; n < kLanes; ++n) in.dec[n] = uint8_t(n % 4);
  for (int n = 0; n < kLanes; ++n) {
    const int before = (n + 3) % 4;
    const int after = (n + 1) % 4;
    in.err[n] = before > after ? drift.error : -drift.error;
  }
  in.trans = kLanes;
  in.err_sum = 1000;
  in.recip = 64;
  in.enable = true;

  const int window = 1 << (cfg.flock_win + 4);
  const int reset_cycles = 5;
  const int cycles = reset_cycles + drift.windows * window + 4;
  int64_t freq_start = 0;
  long rise = -1;
  for (int t = 0; t < cycles; ++t, ++time) {
    const bool rst = t < reset_cycles;
    dut->rst_n = !rst;
    present(dut, in, cfg);
    dut->clk = 1;
    dut->eval();
    model.step(in, cfg, rst, cov);

    const long freq = bench::to_signed(dut->m_freq & ((1u << kFreqW) - 1), kFreqW);
    if (freq != model.freq) report.fail(time, "drift m_freq", -1, long(model.freq), freq);
    if (dut->m_pi_code != model.code) report.fail(time, "drift m_pi_code", -1, model.code, dut->m_pi_code);
    if (dut->m_freq_lock != model.lock) report.fail(time, "drift m_freq_lock", -1, model.lock, dut->m_freq_lock);
    compare_state(dut, model, report, time, "drift ");
    if (t == reset_cycles + window) freq_start = model.freq;
    if (rise < 0 && dut->m_freq_lock) rise = t;
    dut->clk = 0;
    dut->eval();
  }

  const double rate = double(model.freq - freq_start) / double((drift.windows - 1) * window);
  const double limit = 8.0 * cfg.flock_thr;
  if (drift.faster) {
    report.require(rate > 1.5 * limit, "drift check: F drifting at over 1.5 times the lock limit");
    if (rise >= 0) report.fail(time, "m_freq_lock under a drift of F", -1, 0, 1);
  } else {
    report.require(rate < 0.7 * limit, "drift check: F drifting at under 0.7 times the lock limit");
    // the first window is judged against an advance of 0, so the flag may need a fourth window
    if (rise < 0 || rise > reset_cycles + 4 * window + 2)
      report.fail(time, "m_freq_lock under a slow drift", -1, 1, 0);
  }
  std::printf("drift error %d rate %.0f limit %.0f lock %s\n", drift.error, rate, limit,
              rise >= 0 ? "rose" : "never");
}

enum class Demand { kExact, kAbove, kRail };

struct Segment {
  Demand demand;
  int direction;
  int cycles;
  // a restart clears R, F and the lock detector, so the turns run without one
  bool restart;
  bool turn;
};

// errors on the decision ramp whose detector sum is direction x total, total even
void spread_errors(Inputs& in, int direction, int total) {
  const int half = total / 2;
  for (int n = 0; n < kLanes; ++n) {
    const int before = (n + 3) % 4;
    const int after = (n + 1) % 4;
    const int magnitude = half / kLanes + (n < half % kLanes ? 1 : 0);
    in.err[n] = (before > after ? 1 : -1) * direction * magnitude;
  }
}

// Demand held at the slew limit and beyond it in both directions. With r = 64 the proportional
// term is TED / 2^kp codes, so a detector sum of exactly kSlew x 2^kp asks for exactly the limit.
void slew_check(Varx_cdr* dut, const bench::Report& report, bench::Random& random, long& time) {
  Config cfg;
  cfg.kp_trk = 10;
  cfg.ki_trk = 31;
  cfg.flock_win = 0;
  cfg.flock_thr = 128;
  Inputs in;
  Coverage cov;
  Cdr model;
  for (int n = 0; n < kLanes; ++n) in.dec[n] = uint8_t(n % 4);
  in.trans = kLanes;
  in.err_sum = 1000;
  in.recip = 64;
  in.enable = true;
  in.track = true;

  const int exact = kSlew << cfg.kp_trk;
  // the reset words carry the errors of the first segment, so that its first update sees the whole
  // detector sum
  spread_errors(in, 1, exact);
  const std::vector<Segment> segments = {
      {Demand::kExact, 1, 400, true, false},  {Demand::kExact, -1, 400, true, false},
      {Demand::kAbove, 1, 300, true, false},  {Demand::kAbove, -1, 300, true, false},
      {Demand::kRail, 1, 200, true, false},   {Demand::kRail, -1, 200, true, false},
      {Demand::kExact, 1, 160, true, true},   {Demand::kExact, -1, 160, false, true},
      {Demand::kExact, 1, 160, false, true},  {Demand::kExact, -1, 160, false, true},
  };

  long exact_up = 0, exact_down = 0, beyond_up = 0, beyond_down = 0;
  long held_run = 0, longest_run = 0, turn_rises = 0, turn_falls = 0;
  int previous_code = 0;
  bool previous_lock = false;

  // reset
  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < 5; ++t, ++time) {
    dut->rst_n = 0;
    present(dut, in, cfg);
    dut->clk = 1;
    dut->eval();
    model.step(in, cfg, true, cov);
    dut->clk = 0;
    dut->eval();
  }
  previous_code = dut->m_pi_code;

  for (const Segment& segment : segments) {
    int total = exact;
    if (segment.demand == Demand::kAbove)
      total = exact + (random.range(1, kSlew) << cfg.kp_trk) + 2 * random.range(0, (1 << (cfg.kp_trk - 1)) - 1);
    if (segment.demand == Demand::kRail) total = 254 * kLanes;
    report.require((total / 2 + kLanes - 1) / kLanes <= 127, "slew check: errors within the error range");
    spread_errors(in, segment.direction, total);
    // the rail segments saturate the proportional term itself
    cfg.kp_trk = segment.demand == Demand::kRail ? 2 : 10;

    const int first = segment.restart ? 1 : 0;
    for (int k = 0; k < first + segment.cycles; ++k, ++time) {
      in.restart = k < first;
      dut->rst_n = 1;
      present(dut, in, cfg);
      dut->clk = 1;
      dut->eval();
      model.step(in, cfg, false, cov);

      // a demand at or beyond the limit moves the code by exactly the limit
      const int seen = bench::to_signed((dut->m_pi_code - previous_code) & 63, 6);
      if (model.moved && model.demand >= kSlew && seen != kSlew)
        report.fail(time, "slew step at a demand of the limit or more", -1, kSlew, seen);
      if (model.moved && model.demand <= -kSlew && seen != -kSlew)
        report.fail(time, "slew step at a demand of minus the limit or less", -1, -kSlew, seen);
      // the detector sum and the loop register take a few words to follow a turn
      if (k >= first + 4 && seen * segment.direction < 0)
        report.fail(time, "slew step against the demand", -1, segment.direction * kSlew, seen);

      const long freq = bench::to_signed(dut->m_freq & ((1u << kFreqW) - 1), kFreqW);
      if (freq != model.freq) report.fail(time, "slew m_freq", -1, long(model.freq), freq);
      if (dut->m_pi_code != model.code) report.fail(time, "slew m_pi_code", -1, model.code, dut->m_pi_code);
      if (dut->m_freq_lock != model.lock) report.fail(time, "slew m_freq_lock", -1, model.lock, dut->m_freq_lock);
      compare_state(dut, model, report, time, "slew ");

      const bool held = model.moved && model.demand * segment.direction >= kSlew;
      exact_up += model.moved && model.demand == kSlew;
      exact_down += model.moved && model.demand == -kSlew;
      beyond_up += model.moved && model.demand > kSlew;
      beyond_down += model.moved && model.demand < -kSlew;
      held_run = held ? held_run + 1 : 0;
      longest_run = std::max(longest_run, held_run);
      if (segment.turn && !in.restart) {
        turn_rises += dut->m_freq_lock && !previous_lock;
        turn_falls += !dut->m_freq_lock && previous_lock;
      }
      previous_code = dut->m_pi_code;
      previous_lock = dut->m_freq_lock;
      dut->clk = 0;
      dut->eval();
    }
  }
  in.restart = false;

  report.require(exact_up >= 300 && exact_down >= 300, "slew check: demand of exactly the limit");
  report.require(beyond_up >= 300 && beyond_down >= 300, "slew check: demand beyond the limit");
  report.require(longest_run >= 300, "slew check: demand held at the limit for 300 cycles");
  // each turn changes the window advance by twice the limit times the window, and the window
  // advance of the lock detector must see it
  report.require(turn_rises >= 4 && turn_falls >= 3, "slew check: lock rising and falling at the turns");
  std::printf("slew limit %d exact %ld %ld beyond %ld %ld longest run %ld lock rises %ld falls %ld\n", kSlew,
              exact_up, exact_down, beyond_up, beyond_down, longest_run, turn_rises, turn_falls);
}

// Settings and inputs of a closed loop at a steady rate with a slow tracking loop. One more shift
// per doubling of the lanes keeps the gains of every build.
Config slow_tracking_config() {
  const int extra = kLanes > 144 ? 2 : kLanes > 72 ? 1 : 0;
  Config cfg;
  cfg.kp_acq = 12 + extra;
  cfg.ki_acq = 21 + extra;
  cfg.kp_trk = 11 + extra;
  cfg.ki_trk = 21 + extra;
  cfg.kf_acq = 0;
  cfg.flock_win = 0;
  cfg.hold_shift = 12;
  return cfg;
}

Inputs steady_inputs() {
  Inputs in;
  for (int n = 0; n < kLanes; ++n) in.dec[n] = uint8_t(n % 4);
  in.err_sum = 0;
  in.recip = 64;
  in.enable = true;
  return in;
}

// errors of the input phase against the code, or a quiet word without transitions
void drive_errors(Inputs& in, double input, long code, bool quiet) {
  const double error =
      quiet ? 0.0 : std::min(127.0, std::max(-127.0, std::round(4.0 * (input - double(code)))));
  for (int n = 0; n < kLanes; ++n) {
    const int before = (n + 3) % 4;
    const int after = (n + 1) % 4;
    in.err[n] = (before > after ? 1 : -1) * int(error);
  }
  in.trans = quiet ? 0 : kLanes;
}

// the code unwrapped from the 6-bit interpolator code
void follow_code(Varx_cdr* dut, long& code, int& previous) {
  code += bench::to_signed((dut->m_pi_code - previous) & 63, 6);
  previous = dut->m_pi_code;
}

// A closed loop at a steady rate r: the errors follow the distance of the input phase from the
// code, so the detector sum is about 8 x kLanes per code. The integral shifts are those of a slow
// tracking loop, so F is still well off the rate when tracking starts, and the runs of words without
// transitions come 236, 1,417 and 4,417 words into tracking. The code must follow the input phase
// through each run within its bound, which is the specification's 0.1 UI over 10,000 words for the
// last run, widened by one code for the whole code that the bench sees.
struct HoldRun {
  int gap;
  int length;
  double limit;
};

void hold_check(Varx_cdr* dut, const bench::Report& report, double rate, long& time) {
  const Config cfg = slow_tracking_config();
  Inputs in = steady_inputs();
  Coverage cov;
  Cdr model;

  const int acquisition = 1200, tracking = 136;
  const std::vector<HoldRun> runs = {{100, 181, 0.01}, {1000, 1500, 0.002}, {3000, 10000, 0.00064}};

  double input = 0.0;
  long code = 0;
  int previous = 0;
  std::string mismatch;
  long mismatch_time = -1, expected = 0, seen = 0;

  auto cycle = [&](bool rst, bool track, bool quiet) {
    drive_errors(in, input, code, quiet);
    in.track = track;
    dut->rst_n = !rst;
    present(dut, in, cfg);
    dut->clk = 1;
    dut->eval();
    model.step(in, cfg, rst, cov);
    const long freq = bench::to_signed(dut->m_freq & ((1u << kFreqW) - 1), kFreqW);
    if (mismatch.empty() && (freq != model.freq || dut->m_pi_code != model.code)) {
      mismatch = freq != model.freq ? "hold check m_freq" : "hold check m_pi_code";
      mismatch_time = time;
      expected = freq != model.freq ? long(model.freq) : long(model.code);
      seen = freq != model.freq ? freq : long(dut->m_pi_code);
    }
    follow_code(dut, code, previous);
    if (!rst) input += rate;
    dut->clk = 0;
    dut->eval();
    ++time;
  };

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < 5; ++t) cycle(true, false, false);
  previous = dut->m_pi_code;
  code = 0;
  for (int t = 0; t < acquisition; ++t) cycle(false, false, false);
  const double freq_off = double(model.freq) / double(int64_t(1) << kFrac) - rate;
  for (int t = 0; t < tracking; ++t) cycle(false, true, false);

  for (const HoldRun& run : runs) {
    for (int t = 0; t < run.gap; ++t) cycle(false, true, false);
    const long code_start = code;
    const double input_start = input;
    for (int t = 0; t < run.length; ++t) cycle(false, true, true);
    const double drift = double(code - code_start) - (input - input_start);
    std::printf("hold check: rate %.3f, F off %.4f when tracking starts, run of %d words %d words on, "
                "drift %.2f codes\n",
                rate, freq_off, run.length, run.gap, drift);
    if (std::fabs(drift) > 1.0 + run.limit * run.length)
      report.fail(time, "hold check: drift over a run, codes x 100", run.length,
                  long(std::lround(100 * (1.0 + run.limit * run.length))), long(std::lround(100 * drift)));
  }
  if (!mismatch.empty()) report.fail(mismatch_time, mismatch, -1, expected, seen);
  report.require(std::fabs(freq_off) > 0.04, "hold check: F off the rate by 0.04 code per cycle when tracking starts");
}

// A closed loop as in the hold check whose input rate steps in tracking. A step of the rate beyond
// the gap limit restarts the rate estimate through the gap of F to H, which drops H, and a smaller
// one restarts it through the step check of the next settled fit, which keeps H with its valid flag.
// A run of quiet words starts at the restart, and every word of it must be held by F after a gap and
// by the kept H after a step, with H off F, so that a hold by the wrong one moves R. A second change
// beyond the gap limit after that run must drop the kept H of the young estimate. m_hold_ready stays
// low until a settled fit becomes H, and the code must then follow the input through a run of 400
// quiet words within 0.1 UI.
struct RateChange {
  double from;
  double to;
  bool by_gap;
  // second change of the rate after the first quiet run, 0 for none
  double then;
};

void rate_change_check(Varx_cdr* dut, const bench::Report& report, const RateChange& change, Coverage& total,
                       long& time) {
  const Config cfg = slow_tracking_config();
  Inputs in = steady_inputs();
  Coverage cov;
  Cdr model;

  double rate = change.from;
  double input = 0.0;
  long code = 0;
  int previous = 0;
  const std::string name = change.by_gap          ? "rate change by gap "
                           : change.then != 0.0 ? "rate change by step and gap "
                                                : "rate change by step ";
  // H and the flags of the estimate before the last edge
  int64_t rate_before = 0;
  bool valid_before = false, young_before = false;

  auto cycle = [&](bool rst, bool track, bool quiet) {
    drive_errors(in, input, code, quiet);
    in.track = track;
    rate_before = model.rate;
    valid_before = model.rate_valid;
    young_before = model.young;
    dut->rst_n = !rst;
    present(dut, in, cfg);
    dut->clk = 1;
    dut->eval();
    model.step(in, cfg, rst, cov);
    const long freq = bench::to_signed(dut->m_freq & ((1u << kFreqW) - 1), kFreqW);
    if (freq != model.freq) report.fail(time, name + "m_freq", -1, long(model.freq), freq);
    if (dut->m_pi_code != model.code) report.fail(time, name + "m_pi_code", -1, model.code, dut->m_pi_code);
    compare_state(dut, model, report, time, name);
    follow_code(dut, code, previous);
    if (!rst) input += rate;
    dut->clk = 0;
    dut->eval();
    ++time;
  };

  // a run of quiet words from a restart, with the words held by a kept H and by F counted
  auto young_run = [&](long& kept, long& by_freq) {
    const long kept_start = cov.kept_holds, freq_start = cov.young_holds;
    for (int t = 0; t < 100; ++t) cycle(false, true, true);
    kept = cov.kept_holds - kept_start;
    by_freq = cov.young_holds - freq_start;
    report.require(!model.hold_ready(), "rate change: a young estimate through the quiet run after a restart");
  };

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < 5; ++t) cycle(true, false, false);
  previous = dut->m_pi_code;
  code = 0;
  for (int t = 0; t < 1200; ++t) cycle(false, false, false);

  // tracking until a settled fit has passed the step check
  int wait = 0;
  while (cov.steps_passed == 0 && wait++ < 12000) cycle(false, true, false);
  report.require(cov.steps_passed > 0 && model.hold_ready(),
                 "rate change: a settled fit taken before the change");

  // the change and the restart it causes
  rate = change.to;
  long gaps = cov.gap_restarts;
  const long steps = cov.step_restarts;
  wait = 0;
  while (cov.gap_restarts == gaps && cov.step_restarts == steps && wait++ < 6000) cycle(false, true, false);
  const bool by_gap = cov.gap_restarts > gaps;
  report.require(by_gap == change.by_gap && (by_gap || cov.step_restarts > steps),
                 change.by_gap ? "rate change: restart by the gap of F to H"
                               : "rate change: restart by a step of the fit");
  const int restart_after = wait;
  if (change.by_gap)
    report.require(valid_before && !model.rate_valid, "rate change: a valid H dropped at the gap restart");
  else
    report.require(valid_before && model.rate_valid && model.rate == rate_before,
                   "rate change: a valid H kept at the step restart");

  long kept = 0, by_freq = 0;
  young_run(kept, by_freq);
  if (change.by_gap)
    report.require(by_freq == 100, "rate change: the quiet run after a gap restart held by F");
  else
    report.require(kept == 100, "rate change: the quiet run after a step restart held by the kept H, off F");

  // a gap in the young estimate drops the H that the step restart kept
  int second_after = -1;
  if (change.then != 0.0) {
    rate += change.then;
    gaps = cov.gap_restarts;
    wait = 0;
    while (cov.gap_restarts == gaps && wait++ < 6000) cycle(false, true, false);
    second_after = wait;
    report.require(cov.gap_restarts > gaps && young_before && valid_before && !model.rate_valid,
                   "rate change: the H kept by a step restart dropped by a gap in the young estimate");
    young_run(kept, by_freq);
    report.require(by_freq == 100, "rate change: the quiet run after the second restart held by F");
  }

  wait = 0;
  while (!model.hold_ready() && wait++ < 12000) cycle(false, true, false);
  report.require(model.hold_ready(), "rate change: m_hold_ready rises again");
  const int young_for = wait + 100;

  for (int t = 0; t < 100; ++t) cycle(false, true, false);
  const long code_start = code;
  const double input_start = input;
  for (int t = 0; t < 400; ++t) cycle(false, true, true);
  const double drift = double(code - code_start) - (input - input_start);
  std::printf("%s%.3f to %.3f: restart %d words after the change", name.c_str(), change.from, change.to,
              restart_after);
  if (second_after >= 0) std::printf(", gap %d words after a change to %.3f", second_after, rate);
  std::printf(", young for %d words, drift %.2f codes over 400 words\n", young_for, drift);
  if (std::fabs(drift) > 6.4)
    report.fail(time, name + "drift over 400 words, codes x 100", -1, 640, long(std::lround(100 * drift)));

  total.rates_kept += cov.rates_kept;
  total.rates_dropped += cov.rates_dropped;
  total.kept_holds += cov.kept_holds;
  total.young_holds += cov.young_holds;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_cdr", kLanes, options.seed};
  auto dut = std::make_unique<Varx_cdr>(context.get());
  bench::Random random(options.seed);
  // bursts draw from a stream of their own, so the rest of the stimulus is that of the seed
  bench::Random burst_random(options.seed ^ 0x5a7b0u);
  bench::Random slew_random(options.seed ^ 0x51e3u);
  const int cycles = options.cycles;

  // the folded terms must stay within the table's step of the scale they stand for
  for (int r = 1; r < 256; ++r) {
    const Terms gain = fold(uint32_t(r), 8, 6, 2, 0);
    const double value = std::ldexp(1.0, 2 - gain.shift_a) +
                         (gain.second ? (gain.subtract ? -1 : 1) * std::ldexp(1.0, 2 - gain.shift_b) : 0.0);
    if (std::fabs(value / (r / 64.0) - 1.0) > 0.0910) report.fail(0, "folded gain", r, r, long(value * 64));
    const Terms square = fold(uint32_t(r * r), 16, 12, 4, 0);
    const double squared = std::ldexp(1.0, 4 - square.shift_a) +
                           (square.second ? (square.subtract ? -1 : 1) * std::ldexp(1.0, 4 - square.shift_b) : 0.0);
    if (std::fabs(squared / (r * r / 4096.0) - 1.0) > 0.0910)
      report.fail(0, "folded square", r, r * r, long(squared * 4096));
  }

  // directed slew and hold phases ahead of the random run, which starts with a reset of its own
  long slew_time = 0;
  slew_check(dut.get(), report, slew_random, slew_time);
  const double hold_rate = 0.61 * kLanes / 72;
  hold_check(dut.get(), report, hold_rate, slew_time);
  hold_check(dut.get(), report, -hold_rate, slew_time);
  // steps of the rate in tracking, beyond the gap limit and below it
  const double gap_step = 0.5 * kLanes / 72;
  const double small_step = 0.03 * kLanes / 72;
  const std::vector<RateChange> changes = {
      {hold_rate, hold_rate - gap_step, true, 0.0},
      {-hold_rate, -hold_rate + gap_step, true, 0.0},
      {hold_rate, hold_rate - small_step, false, 0.0},
      {-hold_rate, -hold_rate + small_step, false, 0.0},
      // the second change crosses zero, so F finds the gap well before the estimate settles
      {hold_rate, hold_rate - small_step, false, -2 * gap_step},
      {-hold_rate, -hold_rate + small_step, false, 2 * gap_step},
  };
  Coverage directed;
  for (const RateChange& change : changes) rate_change_check(dut.get(), report, change, directed, slew_time);

  Cdr model;
  Config cfg;
  Inputs in;
  Coverage cov;
  int reset_left = 4, resets = 0, gain_changes = 0, form_turn = 0;
  bool ted_known = false;
  int idle_run = 0;

  int phase_left = 0;
  int data_mode = 0, trans_mode = 0, bias = 1;
  bool kick = false;
  int burst_left = 0;
  bool quiet = false, long_hold = false;
  double p_enable = 1.0, p_track = 0.0, p_restart = 0.0;

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < cycles; ++t) {
    // resets are long enough to flush the detector pipeline
    if (reset_left == 0 && !long_hold && t > 40 && t < cycles - 10 && random.chance(1.0 / 400)) {
      reset_left = random.range(3, 6);
      ++resets;
    }
    const bool rst = reset_left > 0;
    if (rst) {
      --reset_left;
      cfg.flock_win = random.range(0, 2);
      const int thr = random.range(0, 9);
      cfg.flock_thr = thr < 4 ? 128 : thr < 5 ? 65535 : thr < 7 ? random.range(0, 20) : random.range(0, 1000);
    }

    if (phase_left-- <= 0) {
      phase_left = random.range(20, 250);
      data_mode = random.range(0, 3);
      trans_mode = random.range(0, 3);
      bias = random.chance(0.5) ? 1 : -1;
      p_enable = random.chance(0.6) ? 1.0 : random.chance(0.5) ? 0.9 : 0.5;
      p_track = random.range(0, 2) / 2.0;
      p_restart = random.chance(0.5) ? 0.0 : 1.0 / 60;
      kick = random.chance(0.5);
      quiet = false;
      // quiet phases: small errors on counted words let the lock rise, and words without
      // transitions must leave it where it was
      if (random.chance(0.3)) {
        data_mode = 2;
        trans_mode = random.chance(0.6) ? 4 : 3;
        p_enable = 1.0;
        p_restart = 0.0;
        quiet = true;
      }
      // long tracking phases without restarts or resets, with many held words, let the blocks of the
      // rate estimate grow to 2^8 words and more
      long_hold = !quiet && random.chance(0.1);
      if (long_hold) {
        phase_left = random.range(700, 1600);
        data_mode = random.range(0, 2);
        trans_mode = random.range(0, 2);
        p_enable = random.chance(0.5) ? 1.0 : 0.9;
        p_track = 1.0;
        p_restart = 0.0;
        cfg.hold_shift = random.range(6, 15);
      }
    }
    if (random.chance(1.0 / 150)) {
      cfg.kp_acq = pick_shift(random);
      cfg.ki_acq = pick_shift(random);
      cfg.kp_trk = pick_shift(random);
      cfg.ki_trk = pick_shift(random);
      cfg.kf_acq = random.chance(0.5) ? random.range(0, 6) : random.range(0, 31);
      cfg.min_trans = random.chance(0.15) ? 0 : random.range(1, kLanes);
      // the other phases mostly draw short spans, which the blocks reach within a phase
      if (long_hold)
        cfg.hold_shift = random.range(6, 15);
      else
        cfg.hold_shift = random.chance(0.3)   ? random.range(0, 1) * 15
                         : random.chance(0.5) ? random.range(2, 7)
                                              : random.range(0, 15);
      ++gain_changes;
    }

    // decisions and errors: uniform, rails, or biased so that every product has one sign
    int previous = t > 0 ? in.dec[kLanes - 1] : 0;
    // a locked loop is pushed off frequency to make the lock fall
    const bool push = kick && model.lock;
    if (push) data_mode = 3;
    for (int n = 0; n < kLanes; ++n) in.dec[n] = uint8_t(random.range(0, 3));
    for (int n = 0; n < kLanes; ++n) {
      if (data_mode == 0) {
        in.err[n] = random.range(-128, 127);
      } else if (data_mode == 1) {
        in.err[n] = random.chance(0.5) ? -128 : 127;
      } else if (data_mode == 2) {
        in.err[n] = random.range(-6, 6);
      } else {
        const int before = n == 0 ? previous : in.dec[n - 1];
        const int after = n + 1 < kLanes ? in.dec[n + 1] : random.range(0, 3);
        const int slope = before - after;
        in.err[n] = slope == 0 ? random.range(-128, 127) : (slope * bias > 0 ? 127 : -128);
      }
    }
    switch (trans_mode) {
      case 0: in.trans = random.range(0, kLanes); break;
      case 1: in.trans = std::max(0, cfg.min_trans + random.range(-1, 0)); break;
      case 2: in.trans = random.chance(0.5) ? cfg.min_trans : random.range(0, 511); break;
      case 3: in.trans = 0; break;
      default: in.trans = kLanes; break;
    }
    in.err_sum = random.chance(0.1) ? 65535 : random.range(0, 65535);

    // saturation bursts of whole words outside the quiet phases, and counts on either side of the
    // limit
    if (burst_left == 0 && !push && !quiet && burst_random.chance(1.0 / 150))
      burst_left = burst_random.range(1, 8);
    if (burst_left > 0) {
      --burst_left;
      in.sat_count =
          burst_random.chance(0.3) ? kSatLimit + 1 : burst_random.range(kSatLimit + 1, kLanes);
    } else {
      in.sat_count = burst_random.chance(0.05) ? kSatLimit : burst_random.range(0, kLanes / 5);
    }
    // the signal scale moves now and then, mostly near the reference
    if (t == 0 || random.chance(1.0 / 40)) {
      // a third of the draws lands in one of the nine two-term forms, taken in turn, so that every
      // form is reached whatever the seed
      static const int kForm[9][2] = {{128, 131}, {132, 139}, {140, 151}, {152, 175}, {176, 207},
                                      {208, 231}, {232, 243}, {244, 251}, {252, 255}};
      const int pick = random.range(0, 11);
      if (pick < 4) {
        in.recip = pick == 0 ? 63 : random.range(0, 255);
      } else if (pick < 8) {
        in.recip = random.range(12, 255);
      } else {
        const int form = form_turn++ % 9;
        in.recip = random.range(kForm[form][0], kForm[form][1]);
      }
    }
    in.enable = random.chance(p_enable);
    in.track = random.chance(p_track < 0.25 ? 0.0 : p_track > 0.75 ? 1.0 : 0.5);
    in.restart = !push && random.chance(p_restart);
    if (push) {
      in.trans = 511;
      in.enable = true;
    }

    dut->rst_n = !rst;
    present(dut.get(), in, cfg);
    dut->clk = 1;
    dut->eval();

    model.step(in, cfg, rst, cov);

    // the carried lane is unknown until one word has been presented
    if (ted_known) {
      const long seen = bench::to_signed(dut->m_ted & ((1u << kTedW) - 1), kTedW);
      if (seen != model.ted) report.fail(t, "m_ted", -1, long(model.ted), seen);
      for (int s = 0; s < kSlices; ++s) {
        const long slice = bench::to_signed(bench::get(dut->m_slice_ted, s, kSliceTedW), kSliceTedW);
        if (slice != model.slice_ted[s]) report.fail(t, "m_slice_ted", s, long(model.slice_ted[s]), slice);
      }
    }
    ted_known = true;
    const long freq = bench::to_signed(dut->m_freq & ((1u << kFreqW) - 1), kFreqW);
    if (freq != model.freq) report.fail(t, "m_freq", -1, long(model.freq), freq);
    if (dut->m_pi_code != model.code) report.fail(t, "m_pi_code", -1, model.code, dut->m_pi_code);
    if (dut->m_freq_lock != model.lock) report.fail(t, "m_freq_lock", -1, model.lock, dut->m_freq_lock);
    compare_state(dut.get(), model, report, t, "");
    // after the edge the flags already hold this cycle's count
    const bool qualified = in.trans >= cfg.min_trans && !model.overloaded();
    if (dut->m_ted_update != qualified) report.fail(t, "m_ted_update", -1, qualified, dut->m_ted_update);

    // a run of words without transitions long enough to hold two lock windows
    idle_run = !rst && in.enable && !in.restart && !qualified ? idle_run + 1 : 0;
    if (idle_run == 2 << (cfg.flock_win + 4)) ++cov.lock_held_runs;

    dut->clk = 0;
    dut->eval();
  }

  // directed drift phases after the random run
  long time = cycles;
  drift_check(dut.get(), report, Drift{4, 10, true}, time);
  drift_check(dut.get(), report, Drift{1, 10, false}, time);

  report.require(cov.clamped_steps >= 20 && cov.wraps >= 5, "slew-clamped steps and code wraps");
  report.require(cov.phase_saturations >= 1 && cov.freq_saturations >= 1, "phase and frequency saturation");
  report.require(cov.unqualified >= 50 && cov.detector_terms >= 50, "unqualified words and detector terms");
  report.require(cov.tracking >= 100 && cov.acquiring >= 100 && cov.held >= 20, "both gain sets and holds");
  report.require(cov.lock_rises >= 2 && cov.lock_falls >= 1, "frequency lock rising and falling");
  report.require(cov.restarts >= 2 && resets >= 2 && gain_changes >= 5, "restarts, resets and gain changes");
  report.require(cov.overloaded >= 20, "words with transitions held back by a saturation burst");
  report.require(cov.lock_held_runs >= 2, "runs without detector updates over two lock windows");
  report.require(cov.rate_advances >= 50, "words advanced by a valid rate other than F");
  report.require(cov.acquiring_clears >= 20 && cov.tracking_keeps >= 5,
                 "rate estimate cleared by windows that are not quiet while acquiring, and kept while tracking");
  report.require(cov.growths >= 50 && cov.wide_blocks >= 2 && cov.full_spans >= 5,
                 "blocks growing, to 2^8 words and to the span of a cfg_hold_shift of 6 or more");
  report.require(cov.short_blocks >= 20, "rates formed at a cfg_hold_shift of 5 or less");
  report.require(cov.step_restarts >= 3 && cov.gap_restarts >= 5 && cov.steps_passed >= 10,
                 "restarts in tracking by a step of the fit and by the gap of F to H, and settled fits accepted");
  report.require(cov.gaps_dropped >= 3 && cov.gaps_cleared >= 5,
                 "registered gaps dropped by track falling and gaps cleared by a restart");
  // random detector sums move F far and fast, so most restarts in tracking of the random run are gaps,
  // and the step restarts that keep a valid H come from the rate-step phases
  report.require(directed.rates_kept >= 4 && directed.kept_holds >= 400,
                 "step restarts that keep a valid H, and quiet words held by it, in the rate-step phases");
  report.require(directed.rates_dropped >= 4 && cov.rates_dropped >= 20,
                 "gap restarts that drop a valid H, in the rate-step phases and in the random run");
  report.require(cov.young_ends >= 5 && cov.young_fits >= 20,
                 "young estimates ended by a settled fit, and unsettled fits taken in a young estimate");
  report.require(cov.young_holds >= 20, "held words advanced by F while young without H");
  for (int c = 0; c < 9; ++c) {
    report.require(cov.gain_choices[c] >= 10, "every two-term form of the loop gain");
    report.require(cov.detector_choices[c] >= 1, "every two-term form of the detector scale");
  }
  std::printf(
      "PASS arx_cdr lanes=%d seed=%u cycles=%d clamped=%ld wraps=%ld phase_sat=%ld freq_sat=%ld "
      "unqualified=%ld detector_terms=%ld lock_rises=%ld lock_falls=%ld held_runs=%ld restarts=%ld resets=%d "
      "rate_advances=%ld rates=%ld growths=%ld wide=%ld spans=%ld short=%ld clears=%ld keeps=%ld overloaded=%ld "
      "restarts_in_tracking=%ld/%ld kept=%ld/%ld dropped=%ld/%ld passed=%ld young=%ld/%ld holds=%ld/%ld "
      "gaps=%ld/%ld\n",
      kLanes, options.seed, cycles, cov.clamped_steps, cov.wraps, cov.phase_saturations, cov.freq_saturations,
      cov.unqualified, cov.detector_terms, cov.lock_rises, cov.lock_falls, cov.lock_held_runs, cov.restarts, resets,
      cov.rate_advances, cov.rate_blocks, cov.growths, cov.wide_blocks, cov.full_spans, cov.short_blocks,
      cov.acquiring_clears, cov.tracking_keeps, cov.overloaded, cov.step_restarts, cov.gap_restarts,
      cov.rates_kept, directed.rates_kept, cov.rates_dropped, directed.rates_dropped, cov.steps_passed,
      cov.young_ends, cov.young_fits, cov.kept_holds, cov.young_holds, cov.gaps_dropped, cov.gaps_cleared);
  dut->final();
  return 0;
}
