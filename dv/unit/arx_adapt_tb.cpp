#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Varx_adapt.h"
#include "arx_adapt_model.h"
#include "arx_rx_regs.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kSampleW = 8;
constexpr int kSymW = 2;
constexpr int kErrW = 8;
constexpr int kYW = 10;
constexpr int kCoefW = 10;
constexpr int kLevelW = 10;

using adapt::Inputs;
using adapt::kLevels;
using adapt::kMain;
using adapt::kPost;
using adapt::kPre;
using adapt::kTaps;

// the specification's reset of ADAPT_SAT.SAT_MAX for the build: the small and large builds keep
// 16,384, and a wider word scales it with LANES within the 16-bit field (32,768 at 288 lanes)
int sat_max_reset(int lanes) { return lanes <= 144 ? 16384 : std::min(65535, 16384 * lanes / 144); }

// the register map's reset of the same field, -1 where the map gives none for this lane count
long register_map_sat_reset(int lanes) {
#if defined(ARX_ADAPT_SAT_SAT_MAX_RST)
  (void)lanes;
  return long(ARX_ADAPT_SAT_SAT_MAX_RST);
#elif defined(ARX_ADAPT_SAT_SAT_MAX_RST_LARGE) && defined(ARX_ADAPT_SAT_SAT_MAX_RST_SMALL)
  if (lanes == 72) return long(ARX_ADAPT_SAT_SAT_MAX_RST_SMALL);
  if (lanes == 144) return long(ARX_ADAPT_SAT_SAT_MAX_RST_LARGE);
#if defined(ARX_ADAPT_SAT_SAT_MAX_RST_200G)
  if (lanes == 288) return long(ARX_ADAPT_SAT_SAT_MAX_RST_200G);
#endif
  return -1;
#else
  (void)lanes;
  return -1;
#endif
}

struct Control {
  int freeze = 0;
  int force = 0;
  bool restart = false;
};

struct Published {
  std::array<int, kTaps> coef{};
  std::array<int, kLevels> level{};
  int rho = 0;

  bool group_equal(const Published& o, int g) const {
    if (g == 0) {
      for (int i = 0; i < kTaps; ++i)
        if (i != kMain && coef[i] != o.coef[i]) return false;
      return true;
    }
    if (g == 1) return level == o.level;
    return rho == o.rho;
  }
};

class Checks {
 public:
  Checks(int lanes, uint32_t seed) : lanes_(lanes), seed_(seed) {}

  void segment(const char* name) { segment_ = name; }

  void fail(const std::string& what, long cycle, long expected, long seen, int index = -1) {
    auto& count = counts_[what + "@" + segment_];
    if (count++ == 0) {
      std::printf("FAIL %s segment=%s lanes=%d seed=%u cycle=%ld index=%d expected=%ld seen=%ld\n", what.c_str(),
                  segment_.c_str(), lanes_, seed_, cycle, index, expected, seen);
      std::fflush(stdout);
    }
  }

  void expect(bool condition, const std::string& what, long cycle, long expected, long seen, int index = -1) {
    ++evaluated_[what];
    if (!condition) fail(what, cycle, expected, seen, index);
  }

  void reach(bool condition, const std::string& what) {
    if (!condition) fail("not reached: " + what, -1, 1, 0);
  }

  bool failed() const { return !counts_.empty(); }
  long evaluated(const std::string& what) const {
    const auto it = evaluated_.find(what);
    return it == evaluated_.end() ? 0 : it->second;
  }

  std::string summary() const {
    std::string text;
    for (const auto& [name, count] : counts_) text += " " + name + "=" + std::to_string(count);
    return text;
  }

 private:
  int lanes_;
  uint32_t seed_;
  std::string segment_ = "start";
  std::map<std::string, long> counts_;
  std::map<std::string, long> evaluated_;
};

struct Coverage {
  std::set<int> lanes_decoded;
  long lane_decodes = 0;
  long window_ends = 0, kept_windows = 0, discarded_windows = 0;
  long sat_under = 0, sat_at = 0, sat_over = 0;
  long sat_under_moved = 0, sat_at_moved = 0;
  long level_short = 0, level_at = 0, level_at_moved = 0;
  long reset_limit_under = 0, reset_limit_at = 0, reset_limit_over = 0, strong_postcursor_kept = 0;
  long direction_cases = 0, blind_cases = 0;
  long frozen_held = 0, forces = 0, force_commits = 0, commits = 0, starts = 0, restarts = 0;
  long resets = 0, first_cycle_loads = 0, blind_windows = 0, pre_held = 0, post_held = 0, rho_capped = 0;
  long invalid_word_windows = 0, sat_stop_windows = 0, tap_rails = 0, level_rails = 0;
  long inverted_windows = 0, zero_errors = 0, track_updates = 0, pending_waits = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const bench::Options& options)
      : context_(context),
        dut_(std::make_unique<Varx_adapt>(context)),
        model_(kLanes),
        random_(options.seed),
        checks_(kLanes, options.seed) {
    dut_->clk = 0;
    dut_->eval();
  }

  Checks& checks() { return checks_; }
  Coverage& coverage() { return coverage_; }
  bench::Random& random() { return random_; }
  const adapt::Model& model() const { return model_; }
  long cycle() const { return cycle_; }
  Control& next_control() { return after_; }
  const Control& control() const { return now_; }

  // one rx_clk cycle with the inputs of that cycle; freeze, force and restart come from the control
  // that was scheduled one cycle ahead, so their _next ports hold the values of the coming cycle
  adapt::EdgeEvents run(Inputs in) {
    in.freeze = now_.freeze;
    in.force = now_.force;
    in.restart = now_.restart;
    in.freeze_next = after_.freeze;
    in.force_next = after_.force;
    in.restart_next = after_.restart;
    in.commit_ready = !ready_hold_ && cycle_ > ready_low_until_;
    in.commit_ready_early = !ready_hold_ && cycle_ + 2 > ready_low_until_;
    drive(in);
    dut_->clk = 0;
    dut_->eval();

    const bool commit_expected = in.rst_n && model_.commit(in);
    const bool commit_seen = dut_->m_commit;
    if (checked_ && in.rst_n) {
      checks_.expect(commit_seen == commit_expected, "m_commit", cycle_, commit_expected, commit_seen);
      checks_.expect(!(commit_seen && last_commit_seen_), "commit_twice", cycle_, 0, 1);
      checks_.expect(!commit_seen || in.commit_ready, "commit_not_ready", cycle_, 0, 1);
      if (force_commit_due_ && in.commit_ready)
        checks_.expect(commit_seen, "force_commit", cycle_, 1, commit_seen);
      if (commit_seen) {
        ++coverage_.commits;
        if (force_commit_due_) ++coverage_.force_commits;
      }
      if (model_.request_window() && !in.enable && in.commit_ready && !model_.request_force())
        ++coverage_.pending_waits;
    }
    last_commit_seen_ = commit_seen && in.rst_n;

    const Published before = read();
    dut_->clk = 1;
    dut_->eval();
    const adapt::EdgeEvents ev = model_.edge(in);
    const Published after = read();
    if (context_->gotError()) {
      checks_.fail("assertion", cycle_, 0, 1);
      context_->gotError(false);
    }

    if (!in.rst_n) {
      if (cycle_ > 0 && last_rst_n_) ++coverage_.resets;
      checked_ = true;
    }
    if (checked_) compare(in, after);
    if (checked_ && in.rst_n) direct_checks(in, ev, before, after);

    force_commit_due_ = in.rst_n && (ev.forced[0] || ev.forced[1] || ev.forced[2]);
    if (commit_expected) ready_low_until_ = cycle_ + drain();
    last_rst_n_ = in.rst_n;
    older_in_ = last_in_;
    have_older_ = have_last_;
    last_in_ = in;
    have_last_ = true;
    dut_->clk = 0;
    dut_->eval();
    now_ = after_;
    after_.force = 0;
    after_.restart = false;
    ++cycle_;
    return ev;
  }

  void hold_ready(bool hold) { ready_hold_ = hold; }
  void set_drain(int low, int high) {
    drain_low_ = low;
    drain_high_ = high;
  }
  Published published() const { return read(); }
  int dut_discards() const { return int(dut_->m_discard_count); }
  bool dut_frozen() const { return dut_->m_frozen; }
  void final() { dut_->final(); }

 private:
  int drain() { return random_.range(drain_low_, drain_high_); }

  void drive(const Inputs& in) {
    Varx_adapt& d = *dut_;
    d.rst_n = in.rst_n;
    for (int n = 0; n < kLanes; ++n) {
      bench::put(d.s_data, n, kSampleW, in.data[n]);
      bench::put(d.s_dec, n, kSymW, in.dec[n]);
      bench::put(d.s_err, n, kErrW, in.err[n]);
      bench::put(d.s_y, n, kYW, in.y[n]);
    }
    d.s_valid = in.valid;
    d.s_sat_count = in.sat_count;
    d.enable = in.enable;
    d.track = in.track;
    d.commit_ready = in.commit_ready;
    d.commit_ready_early = in.commit_ready_early;
    d.restart = in.restart;
    d.restart_next = in.restart_next;
    d.start = in.start;
    d.s_mag = in.mag;
    d.s_outer = in.outer;
    d.gain_write = 0;
    d.gain_blocked = 0;
    d.s_common = 512;
    d.cfg_gain_scale = 256;
    d.step_peak_valid = 0;
    d.s_step_peak = 0;
    d.cfg_step_enable = 0;
    d.cfg_step_windows = 2;
    d.cfg_step_limit = 127;
    d.cfg_step_hysteresis = 8;
    d.cfg_step_interval = 2;
    d.cfg_main = in.main_tap & 0x3ff;
    d.cfg_pre_min = in.pre_min & 0x3ff;
    d.cfg_pre_max = in.pre_max & 0x3ff;
    d.cfg_post_min = in.post_min & 0x3ff;
    d.cfg_post_max = in.post_max & 0x3ff;
    d.cfg_rho_max = in.rho_max & 0xff;
    d.cfg_tap_shift_acq = in.tap_shift_acq;
    d.cfg_tap_shift_trk = in.tap_shift_trk;
    d.cfg_level_shift_acq = in.level_shift_acq;
    d.cfg_level_shift_trk = in.level_shift_trk;
    d.cfg_rho_shift_acq = in.rho_shift_acq;
    d.cfg_rho_shift_trk = in.rho_shift_trk;
    d.cfg_blind_shift = in.blind_shift;
    d.cfg_blind_windows = in.blind_windows;
    d.cfg_window = in.window;
    d.cfg_level_min = in.level_min;
    d.cfg_sat_max = in.sat_max;
    d.cfg_freeze = in.freeze;
    d.cfg_force = in.force;
    d.cfg_freeze_next = in.freeze_next;
    d.cfg_force_next = in.force_next;
    for (int i = 0; i < kTaps; ++i) bench::put(d.cfg_force_coef, i, kCoefW, in.force_coef[i]);
    for (int j = 0; j < kLevels; ++j) bench::put(d.cfg_force_level, j, kLevelW, in.force_level[j]);
    d.cfg_force_rho = in.force_rho & 0xff;
  }

  Published read() const {
    Published p;
    for (int i = 0; i < kTaps; ++i) p.coef[i] = bench::to_signed(bench::get(dut_->m_coef, i, kCoefW), kCoefW);
    for (int j = 0; j < kLevels; ++j)
      p.level[j] = bench::to_signed(bench::get(dut_->m_level, j, kLevelW), kLevelW);
    p.rho = int(dut_->m_rho);
    return p;
  }

  void compare(const Inputs& in, const Published& after) {
    for (int i = 0; i < kTaps; ++i)
      checks_.expect(after.coef[i] == model_.coef(i), "m_coef", cycle_, model_.coef(i), after.coef[i], i);
    for (int j = 0; j < kLevels; ++j)
      checks_.expect(after.level[j] == model_.level(j), "m_level", cycle_, model_.level(j), after.level[j], j);
    checks_.expect(after.rho == model_.rho(), "m_rho", cycle_, model_.rho(), after.rho);
    checks_.expect(bool(dut_->m_frozen) == model_.frozen(), "m_frozen", cycle_, model_.frozen(), dut_->m_frozen);
    checks_.expect(int(dut_->m_discard_count) == model_.discard_count(), "m_discard_count", cycle_,
                   model_.discard_count(), dut_->m_discard_count);
    if (have_last_ && last_in_.blind_windows == in.blind_windows) {
      const bool blind = model_.blind(in.blind_windows);
      checks_.expect(bool(dut_->m_blind) == blind, "m_blind", cycle_, blind, dut_->m_blind);
    }
    checks_.expect(!dut_->m_gain_apply, "m_gain_apply", cycle_, 0, dut_->m_gain_apply);
    checks_.expect(dut_->m_gain_steps == 0, "m_gain_steps", cycle_, 0, dut_->m_gain_steps);
  }

  // checks that follow from the specification directly, beside the model comparison
  void direct_checks(const Inputs& in, const adapt::EdgeEvents& ev, const Published& before,
                     const Published& after) {
    checks_.expect(after.coef[kMain] == in.main_tap, "main_pinned", cycle_, in.main_tap, after.coef[kMain]);

    // the limits act one edge after their settings, so published values stand still only when the
    // settings of the two edges before were the same
    const Inputs& a = older_in_;
    const Inputs& b = last_in_;
    const bool bounds_steady = have_older_ && a.pre_min == b.pre_min && a.pre_max == b.pre_max &&
                               a.post_min == b.post_min && a.post_max == b.post_max && a.rho_max == b.rho_max;
    if (have_last_ && last_rst_n_) {
      const int pre_low = std::min(b.pre_min, b.pre_max), post_low = std::min(b.post_min, b.post_max);
      checks_.expect(after.coef[kPre] >= pre_low && after.coef[kPre] <= b.pre_max, "pre_window", cycle_,
                     b.pre_max, after.coef[kPre]);
      checks_.expect(after.coef[kPost] >= post_low && after.coef[kPost] <= b.post_max, "post_window", cycle_,
                     b.post_max, after.coef[kPost]);
      const int cap = std::min(b.rho_max & 0xff, 127);
      checks_.expect(after.rho >= 0 && after.rho <= cap, "rho_cap", cycle_, cap, after.rho);
      coverage_.pre_held += after.coef[kPre] == b.pre_max || after.coef[kPre] == b.pre_min;
      coverage_.post_held += after.coef[kPost] == b.post_max || after.coef[kPost] == b.post_min;
      coverage_.rho_capped += after.rho == cap && cap > 0;
      coverage_.inverted_windows += b.pre_min > b.pre_max || b.post_min > b.post_max;
    }

    const bool loads = ev.started || ev.restarted || ev.forced[0] || ev.forced[1] || ev.forced[2];
    if (!loads && bounds_steady && have_last_ && last_rst_n_) {
      for (int g = 0; g < 3; ++g)
        if ((in.freeze >> g) & 1) {
          checks_.expect(after.group_equal(before, g), "freeze_held", cycle_, 1, 0, g);
          ++coverage_.frozen_held;
        }
      if (ev.window_end && !ev.qualified)
        for (int g = 0; g < 3; ++g) checks_.expect(after.group_equal(before, g), "discard_moved", cycle_, 1, 0, g);
    }

    if (have_last_ && last_rst_n_) {
      if (ev.forced[0]) {
        ++coverage_.forces;
        for (int i = 0; i < kTaps; ++i) {
          if (i == kMain) continue;
          int v = in.force_coef[i];
          if (i == kPre) v = std::min(std::max(v, b.pre_min), b.pre_max);
          if (i == kPost) v = std::min(std::max(v, b.post_min), b.post_max);
          checks_.expect(after.coef[i] == v, "force_taps", cycle_, v, after.coef[i], i);
        }
      }
      if (ev.forced[1])
        for (int j = 0; j < kLevels; ++j)
          checks_.expect(after.level[j] == in.force_level[j], "force_levels", cycle_, in.force_level[j],
                         after.level[j], j);
      if (ev.forced[2]) {
        const int v = std::min(std::max(in.force_rho, 0), std::min(b.rho_max & 0xff, 127));
        checks_.expect(after.rho == v, "force_rho", cycle_, v, after.rho);
      }
    }
    for (int i = 0; i < kTaps; ++i)
      if (i != kMain && i != kPre && i != kPost) coverage_.tap_rails += after.coef[i] == 511 || after.coef[i] == -512;
    for (int j = 0; j < kLevels; ++j) coverage_.level_rails += after.level[j] == 511 || after.level[j] == -512;
    if (ev.started) ++coverage_.starts;
    if (ev.restarted) ++coverage_.restarts;
    if (ev.taken && ev.error_sign == 0) ++coverage_.zero_errors;
    if (ev.taken && in.track) ++coverage_.track_updates;
    if (ev.window_end) {
      ++coverage_.window_ends;
      ev.qualified ? ++coverage_.kept_windows : ++coverage_.discarded_windows;
      if (ev.blind_sample) ++coverage_.blind_windows;
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Varx_adapt> dut_;
  adapt::Model model_;
  bench::Random random_;
  Checks checks_;
  Coverage coverage_;
  long cycle_ = 0;
  Control now_, after_;
  bool checked_ = false;
  bool last_commit_seen_ = false, last_rst_n_ = false, have_last_ = false, force_commit_due_ = false;
  bool ready_hold_ = false;
  long ready_low_until_ = -1;
  int drain_low_ = 1, drain_high_ = 8;
  Inputs last_in_{kLanes}, older_in_{kLanes};
  bool have_older_ = false;
};

int random_sample(bench::Random& r, int sign) {
  return sign > 0 ? r.range(0, 127) : r.range(-128, -1);
}

int random_error(bench::Random& r, int sign) { return sign > 0 ? r.range(1, 127) : r.range(-128, -1); }

// settings of the directed segments
Inputs plain_settings() {
  Inputs in(kLanes);
  in.rst_n = true;
  in.valid = true;
  in.outer = 96;
  in.pre_min = in.post_min = -512;
  in.pre_max = in.post_max = 511;
  in.rho_max = 127;
  in.blind_windows = 0;
  in.tap_shift_acq = in.tap_shift_trk = 0;
  in.level_shift_acq = in.level_shift_trk = 0;
  in.rho_shift_acq = in.rho_shift_trk = 1;
  in.window = 64;
  in.level_min = 0;
  in.sat_max = 65535;
  return in;
}

void fill_random(bench::Random& r, Inputs& in) {
  for (int n = 0; n < kLanes; ++n) {
    in.data[n] = r.range(-128, 127);
    in.dec[n] = r.range(0, 3);
    in.err[n] = r.range(-128, 127);
    in.y[n] = r.range(-512, 511);
  }
}

// data whose sign pattern names the lane: the 15 signs that move the free taps differ for every lane,
// so the lane of an update shows in the directions of the published taps
std::vector<int> lane_pattern(bench::Random& r, Checks& checks, std::map<int, int>& lane_of_key) {
  for (int attempt = 0; attempt < 20000; ++attempt) {
    std::vector<int> bits(kLanes);
    for (auto& b : bits) b = r.chance(0.5) ? 1 : -1;
    lane_of_key.clear();
    bool unique = true;
    for (int lane = 0; lane < kLanes && unique; ++lane) {
      int key = 0;
      for (int i = 0; i < kTaps; ++i)
        if (i != kMain) key = key * 2 + (bits[(lane - i + kLanes) % kLanes] > 0);
      unique = lane_of_key.emplace(key, lane).second;
    }
    if (unique) return bits;
  }
  checks.fail("lane_pattern", -1, 1, 0);
  return std::vector<int>(kLanes, 1);
}

void reset_cycles(Bench& bench, int count) {
  Inputs in = plain_settings();
  in.rst_n = false;
  for (int k = 0; k < count; ++k) {
    fill_random(bench.random(), in);
    bench.run(in);
  }
}

// every lane of the word is drawn, seen through the taps that a one-sample window publishes
void lane_segment(Bench& bench, int cycles) {
  bench::Random& r = bench.random();
  std::map<int, int> lane_of_key;
  const std::vector<int> bits = lane_pattern(r, bench.checks(), lane_of_key);
  Inputs in = plain_settings();
  in.window = 1;
  in.enable = true;
  in.level_shift_acq = 12;
  in.rho_shift_acq = 12;
  bench.set_drain(1, 3);
  for (int t = 0; t < cycles; ++t) {
    const int sign = r.chance(0.5) ? 1 : -1;
    for (int n = 0; n < kLanes; ++n) {
      in.data[n] = random_sample(r, bits[n]);
      in.err[n] = random_error(r, sign);
      in.dec[n] = r.range(0, 3);
      in.y[n] = r.range(-512, 511);
    }
    in.sat_count = r.range(0, kLanes);
    const Published before = bench.published();
    const adapt::EdgeEvents ev = bench.run(in);
    const Published after = bench.published();

    int largest = 0;
    for (int i = 0; i < kTaps; ++i)
      if (i != kMain) largest = std::max(largest, std::abs(after.coef[i]));
    if (largest > 300) {
      bench.next_control().force = 1;
      in.force_coef.fill(0);
    }
    if (!ev.taken || ev.forced[0] || ev.error_sign == 0) continue;
    int key = 0;
    bool steps = true;
    for (int i = 0; i < kTaps; ++i) {
      if (i == kMain) continue;
      const int delta = after.coef[i] - before.coef[i];
      steps = steps && (delta == 1 || delta == -1);
      key = key * 2 + (-delta * ev.error_sign > 0);
    }
    // the first samples reach back into a word of the reset, which carries no pattern
    if (t < 6) continue;
    const auto it = lane_of_key.find(key);
    const bool found = steps && it != lane_of_key.end();
    bench.checks().expect(found, "lane_decode", bench.cycle() - 1, ev.lane, -1);
    if (!found) continue;
    bench.checks().expect(it->second == ev.lane, "lane_draw", bench.cycle() - 1, ev.lane, it->second);
    bench.coverage().lanes_decoded.insert(it->second);
    ++bench.coverage().lane_decodes;
  }
  in.enable = false;
  for (int t = 0; t < 8; ++t) bench.run(in);
}

// one window of constant signs and its closed-form result
void direction_segment(Bench& bench) {
  bench::Random& r = bench.random();
  const std::array<int, kLevels> start_levels = {-200, -100, 100, 200};
  struct Case {
    int error_sign, data_sign, level;
    bool blind, alternate;
  };
  const Case cases[] = {{1, 1, 0, false, false},  {1, -1, 3, false, false}, {-1, 1, 1, false, false},
                        {-1, -1, 2, false, false}, {1, 1, 0, true, false},   {1, 1, 0, true, true}};
  bench.set_drain(1, 8);
  for (const Case& c : cases) {
    Inputs in = plain_settings();
    in.blind_windows = c.blind ? 1 : 0;
    in.force_coef.fill(0);
    in.force_level = start_levels;
    const int rho_start = c.blind ? 32 : 64;
    in.force_rho = rho_start;
    const int amplitude = 100;
    auto fill = [&]() {
      for (int n = 0; n < kLanes; ++n) {
        in.data[n] = random_sample(r, c.data_sign);
        in.err[n] = random_error(r, c.error_sign);
        in.dec[n] = c.level;
        in.y[n] = c.alternate ? (n % 2 ? -amplitude : amplitude) : amplitude;
      }
      in.sat_count = r.range(0, kLanes);
    };
    in.enable = false;
    for (int t = 0; t < 8; ++t) {
      if (t == 1) bench.next_control().force = 7;
      fill();
      bench.run(in);
    }
    const Published start = bench.published();
    in.enable = true;
    adapt::EdgeEvents ev;
    Published end;
    int guard = 0;
    do {
      fill();
      ev = bench.run(in);
      end = bench.published();
    } while (!ev.window_end && ++guard < 200);
    bench.checks().reach(ev.window_end, "direction window end");
    const long cycle = bench.cycle() - 1;

    for (int i = 0; i < kTaps; ++i) {
      if (i == kMain) continue;
      const int expected = c.blind ? 0 : -64 * c.error_sign * c.data_sign;
      bench.checks().expect(start.coef[i] == 0, "direction_start", cycle, 0, start.coef[i], i);
      bench.checks().expect(end.coef[i] == expected, "direction_taps", cycle, expected, end.coef[i], i);
    }
    for (int j = 0; j < kLevels; ++j) {
      const int expected = start_levels[j] + (!c.blind && j == c.level ? 64 * c.error_sign : 0);
      bench.checks().expect(end.level[j] == expected, "direction_levels", cycle, expected, end.level[j], j);
    }
    int rho_expected;
    if (!c.blind) {
      // 64 samples of half an LSB, each signed by sgn(e) sgn(T[p]) with p the same level
      rho_expected = rho_start + 32 * c.error_sign * (start_levels[c.level] >= 0 ? 1 : -1);
    } else {
      const int magnitude = c.alternate ? (128 + rho_start) * amplitude : (128 - rho_start) * amplitude;
      const long step = std::min(magnitude >> in.blind_shift, 4096);
      const long integrator = long(rho_start) * 4096 + (c.alternate ? -64 : 64) * step;
      rho_expected = int(integrator >> 12);
    }
    bench.checks().expect(end.rho == rho_expected, c.blind ? "direction_blind_rho" : "direction_rho", cycle,
                          rho_expected, end.rho);
    c.blind ? ++bench.coverage().blind_cases : ++bench.coverage().direction_cases;
    in.enable = false;
    for (int t = 0; t < 4; ++t) {
      fill();
      bench.run(in);
    }
  }
}

// saturation sums steered so that each window ends on a chosen sum
class SatSteer {
 public:
  void target(long sum) { target_ = sum; }

  int next(const adapt::Model& model, const Inputs& in, bench::Random& r) {
    const long sum = model.sat_sum();
    const int taken_now = model.update_valid() && in.enable ? 1 : 0;
    const long remaining = std::max<long>(1, long(in.window) - model.window_count() - taken_now + 1);
    const long need = target_ - sum;
    long value;
    if (remaining <= 1)
      value = need;
    else
      value = need / remaining + r.range(-1, 1);
    return int(std::min<long>(std::max<long>(value, 0), std::min<long>(need, kLanes)));
  }

 private:
  long target_ = 0;
};

void biased_word(bench::Random& r, Inputs& in) {
  for (int n = 0; n < kLanes; ++n) {
    in.data[n] = random_sample(r, r.chance(0.8) ? 1 : -1);
    in.err[n] = random_error(r, r.chance(0.8) ? 1 : -1);
    in.y[n] = r.range(-300, 300);
  }
}

void classify_window(Bench& bench, const adapt::EdgeEvents& ev, const Inputs& in, const Published& before,
                     const Published& after, bool reset_limit) {
  Coverage& cov = bench.coverage();
  Checks& checks = bench.checks();
  const long cycle = bench.cycle() - 1;
  bool moved = false;
  for (int g = 0; g < 3; ++g) moved = moved || !after.group_equal(before, g);
  int fewest = ev.counts[0];
  for (int j = 1; j < kLevels; ++j) fewest = std::min(fewest, ev.counts[j]);
  const bool levels_ok = fewest >= in.level_min;
  const long delta = ev.sat_sum - in.sat_max;
  if (levels_ok) {
    if (delta == -1) {
      reset_limit ? ++cov.reset_limit_under : ++cov.sat_under;
      checks.expect(moved, "window_under_limit_adapts", cycle, 1, moved);
      cov.sat_under_moved += moved;
    } else if (delta == 0) {
      reset_limit ? ++cov.reset_limit_at : ++cov.sat_at;
      checks.expect(moved, "window_at_limit_adapts", cycle, 1, moved);
      cov.sat_at_moved += moved;
    } else if (delta == 1) {
      reset_limit ? ++cov.reset_limit_over : ++cov.sat_over;
      checks.expect(!moved, "window_over_limit_moves", cycle, 0, moved);
    }
  }
  if (delta <= 0) {
    if (fewest == in.level_min - 1) {
      ++cov.level_short;
      checks.expect(!moved, "window_level_short_moves", cycle, 0, moved);
    } else if (fewest == in.level_min) {
      ++cov.level_at;
      checks.expect(moved, "window_level_at_adapts", cycle, 1, moved);
      cov.level_at_moved += moved;
    }
  }
}

// windows of the reset limit for the build: just under, at and just over it, then one window at the
// saturation rate of the strong-postcursor channel
void reset_limit_segment(Bench& bench) {
  bench::Random& r = bench.random();
  Inputs in(kLanes);
  in.rst_n = true;
  in.valid = true;
  in.outer = 96;
  in.pre_min = in.post_min = -128;
  in.pre_max = in.post_max = 127;
  in.blind_windows = 0;
  in.sat_max = sat_max_reset(kLanes);
  bench.set_drain(1, 64);
  in.enable = false;
  for (int t = 0; t < 8; ++t) {
    biased_word(r, in);
    for (auto& d : in.dec) d = r.range(0, 3);
    bench.run(in);
  }
  in.enable = true;
  SatSteer steer;
  const long targets[] = {in.sat_max - 1L, in.sat_max, in.sat_max + 1L, -1};
  for (long target : targets) {
    steer.target(target);
    adapt::EdgeEvents ev;
    int guard = 0;
    do {
      biased_word(r, in);
      for (auto& d : in.dec) d = r.range(0, 3);
      if (target >= 0) {
        in.sat_count = steer.next(bench.model(), in, r);
      } else {
        int count = 0;
        for (int n = 0; n < kLanes; ++n) count += r.chance(0.13);
        in.sat_count = count;
      }
      const Published before = bench.published();
      ev = bench.run(in);
      if (ev.window_end) {
        const Published after = bench.published();
        classify_window(bench, ev, in, before, after, true);
        if (target < 0) {
          // 13 percent of the samples clipped, which at 288 lanes sums to more than 16,384
          const bool moved = !after.group_equal(before, 0) || !after.group_equal(before, 1);
          bench.checks().expect(ev.sat_sum <= in.sat_max && moved, "strong_postcursor_window", bench.cycle() - 1,
                                in.sat_max, ev.sat_sum);
          bench.coverage().strong_postcursor_kept += ev.qualified;
        } else {
          bench.checks().expect(ev.sat_sum == target, "sat_steer", bench.cycle() - 1, target, ev.sat_sum);
        }
      }
    } while (!ev.window_end && ++guard < 2000);
  }
  in.enable = false;
  for (int t = 0; t < 4; ++t) bench.run(in);
}

// short windows with one level held just under or at its least count, and sums around a small limit
void limit_segment(Bench& bench, int rounds) {
  bench::Random& r = bench.random();
  Inputs in(kLanes);
  in.rst_n = true;
  in.valid = true;
  in.outer = 96;
  in.pre_min = in.post_min = -128;
  in.pre_max = in.post_max = 127;
  in.blind_windows = 0;
  in.tap_shift_acq = 2;
  in.level_shift_acq = 2;
  in.rho_shift_acq = 3;
  in.window = 64;
  in.level_min = 10;
  in.sat_max = 200 + r.range(0, 40) * kLanes / 4;
  bench.set_drain(1, 8);
  in.enable = false;
  for (int t = 0; t < 8; ++t) {
    biased_word(r, in);
    bench.run(in);
  }
  in.enable = true;
  struct Plan {
    int level_case, sat_case, scarce;
  };
  std::vector<Plan> plans;
  for (int round = 0; round < rounds; ++round)
    for (int level_case = 0; level_case < 3; ++level_case)
      for (int sat_case = -1; sat_case <= 1; ++sat_case) plans.push_back({level_case, sat_case, r.range(0, 3)});
  SatSteer steer;
  size_t ended = 0;
  int guard = 0;
  while (ended < plans.size() && ++guard < 200 * int(plans.size())) {
    // the word's decisions are taken at the next edge, by the window that holds that edge's sample
    const adapt::Model& m = bench.model();
    const int taken_now = m.update_valid() && in.enable ? 1 : 0;
    const bool ends_now = taken_now && m.window_count() + 1 >= in.window;
    const size_t next_window = std::min(plans.size() - 1, ended + (ends_now ? 1 : 0));
    const Plan& plan = plans[next_window];
    const int done = ends_now ? 0 : m.window_count() + taken_now;
    const int scarce_count = plan.level_case == 0 ? in.level_min - 1 : plan.level_case == 1 ? in.level_min : -1;
    int level;
    if (scarce_count >= 0 && done < scarce_count)
      level = plan.scarce;
    else if (scarce_count >= 0)
      level = (plan.scarce + 1 + done % 3) % kLevels;
    else
      level = done % kLevels;
    biased_word(r, in);
    for (auto& d : in.dec) d = level;
    const Plan& current = plans[ended];
    steer.target(in.sat_max + current.sat_case);
    in.sat_count = steer.next(m, in, r);
    const Published before = bench.published();
    const adapt::EdgeEvents ev = bench.run(in);
    if (!ev.window_end) continue;
    classify_window(bench, ev, in, before, bench.published(), false);
    bench.checks().expect(ev.sat_sum == in.sat_max + current.sat_case, "sat_steer", bench.cycle() - 1,
                          in.sat_max + current.sat_case, ev.sat_sum);
    ++ended;
  }
  bench.checks().reach(ended == plans.size(), "every planned limit window");
  in.enable = false;
  for (int t = 0; t < 4; ++t) bench.run(in);
}

// the saturation sum at the top of its range: 65,535 passes the largest limit, and a sum that stops
// at 65,536 fails it
void sat_stop_segment(Bench& bench) {
  bench::Random& r = bench.random();
  Inputs in = plain_settings();
  in.tap_shift_acq = in.tap_shift_trk = 3;
  in.window = (65536 + kLanes - 1) / kLanes * 9 / 8 + 8;
  in.sat_max = 65535;
  in.enable = false;
  for (int t = 0; t < 8; ++t) {
    biased_word(r, in);
    bench.run(in);
  }
  in.enable = true;
  SatSteer steer;
  steer.target(65535);
  for (int pass = 0; pass < 2; ++pass) {
    adapt::EdgeEvents ev;
    int guard = 0;
    do {
      biased_word(r, in);
      for (auto& d : in.dec) d = r.range(0, 3);
      in.sat_count = pass == 0 ? steer.next(bench.model(), in, r) : kLanes;
      const Published before = bench.published();
      ev = bench.run(in);
      if (!ev.window_end) continue;
      bool moved = false;
      for (int g = 0; g < 3; ++g) moved = moved || !bench.published().group_equal(before, g);
      if (pass == 0)
        bench.checks().expect(ev.sat_sum == 65535 && moved, "sat_sum_top_adapts", bench.cycle() - 1, 65535,
                              ev.sat_sum);
      else
        bench.checks().expect(!moved && bench.dut_frozen(), "sat_sum_stop_discards", bench.cycle() - 1, 0, moved);
      ++bench.coverage().sat_stop_windows;
    } while (!ev.window_end && ++guard < 4 * in.window);
  }
  in.enable = false;
  for (int t = 0; t < 4; ++t) bench.run(in);
}

// taps and targets driven into both ends of their range with whole steps, then moved back with
// fractional ones, so the published value shows where the integrator stopped
void rail_segment(Bench& bench) {
  bench::Random& r = bench.random();
  Inputs in = plain_settings();
  in.window = 1;
  in.rho_shift_acq = 12;
  for (int i = 0; i < kTaps; ++i) in.force_coef[i] = i % 2 ? -505 : 505;
  in.force_level = {-505, -100, 100, 505};
  in.enable = false;
  for (int t = 0; t < 8; ++t) {
    if (t == 1) bench.next_control().force = 3;
    fill_random(r, in);
    for (auto& x : in.data) x = random_sample(r, 1);
    bench.run(in);
  }
  struct Step {
    int samples, error_sign, level, shift;
  };
  const Step steps[] = {{24, -1, 0, 0}, {24, -1, 0, 5}, {40, 1, 3, 5}, {30, 1, 3, 0}, {40, -1, 3, 5}};
  in.enable = true;
  for (const Step& step : steps) {
    in.tap_shift_acq = in.level_shift_acq = step.shift;
    for (int t = 0; t < step.samples; ++t) {
      for (int n = 0; n < kLanes; ++n) {
        in.data[n] = random_sample(r, 1);
        in.err[n] = random_error(r, step.error_sign);
        in.dec[n] = step.level;
        in.y[n] = r.range(-300, 300);
      }
      in.sat_count = r.range(0, kLanes);
      bench.run(in);
    }
  }
  in.enable = false;
  for (int t = 0; t < 8; ++t) bench.run(in);
}

// windows over words of which about half are invalid: a window ends at its last taken sample
void invalid_word_segment(Bench& bench, int cycles) {
  bench::Random& r = bench.random();
  Inputs in = plain_settings();
  in.window = 8;
  in.level_min = 1;
  in.enable = false;
  for (int t = 0; t < 8; ++t) {
    fill_random(r, in);
    bench.run(in);
  }
  in.enable = true;
  int taken = 0;
  for (int t = 0; t < cycles; ++t) {
    fill_random(r, in);
    for (auto& d : in.dec) d = 0;
    in.valid = r.chance(0.5);
    const int before = bench.dut_discards();
    const adapt::EdgeEvents ev = bench.run(in);
    taken += ev.taken;
    // every window here lacks three levels, so each end the unit makes shows as a discard
    if (bench.dut_discards() != before) {
      bench.checks().expect(taken == in.window, "window_taken_samples", bench.cycle() - 1, in.window, taken);
      taken = 0;
    }
    bench.coverage().invalid_word_windows += ev.window_end;
  }
  in.enable = false;
  for (int t = 0; t < 4; ++t) bench.run(in);
}

struct Phase {
  int length = 0;
  double valid = 1.0, enable = 1.0, zero_error = 0.0, positive_error = 0.5, positive_data = 0.5;
  double force = 0.0, start = 0.0, freeze_change = 0.0, outer_change = 0.0, bound_change = 0.0;
  bool constant_level = false, hold_ready = false;
  int sat_high = 0;
};

void random_settings(bench::Random& r, Inputs& in) {
  static const int windows[] = {0, 1, 2, 3, 5, 8, 16, 33, 64};
  in.window = windows[r.range(0, 8)];
  const int per_level = std::max(1, in.window / 4);
  in.level_min = r.chance(0.2) ? 0 : r.range(0, per_level + 2);
  in.blind_windows = r.chance(0.5) ? 0 : r.range(1, 3);
  auto shift = [&]() { return r.chance(0.85) ? r.range(0, 6) : r.range(7, 31); };
  in.tap_shift_acq = shift();
  in.tap_shift_trk = shift();
  in.level_shift_acq = shift();
  in.level_shift_trk = shift();
  in.rho_shift_acq = shift();
  in.rho_shift_trk = shift();
  in.blind_shift = r.range(0, 12);
  in.track = r.chance(0.3);
  in.main_tap = r.chance(0.5) ? 256 : r.range(-512, 511);
}

void random_bounds(bench::Random& r, Inputs& in) {
  auto bound = [&](int& low, int& high) {
    low = r.range(-200, 100);
    high = r.chance(0.3) ? low - r.range(1, 50) : low + r.range(0, 300);
    high = std::min(high, 511);
    low = std::max(low, -512);
    high = std::max(high, -512);
  };
  bound(in.pre_min, in.pre_max);
  bound(in.post_min, in.post_max);
  in.rho_max = r.chance(0.2) ? r.range(128, 255) : r.range(0, 127);
}

void random_forces(bench::Random& r, Inputs& in) {
  for (int i = 0; i < kTaps; ++i) in.force_coef[i] = r.chance(0.3) ? 0 : r.range(-512, 511);
  for (int j = 0; j < kLevels; ++j) in.force_level[j] = r.chance(0.3) ? (j - 1.5) * 64 : r.range(-512, 511);
  in.force_rho = r.range(0, 127);
}

void random_segment(Bench& bench, int cycles) {
  bench::Random& r = bench.random();
  const std::vector<bool> rst_n = bench::reset_pattern(r, cycles, cycles + 2);
  Inputs in(kLanes);
  in.outer = 96;
  random_settings(r, in);
  random_bounds(r, in);
  random_forces(r, in);
  Phase phase;
  int low_cycles = 0;
  for (int t = 0; t < cycles; ++t) {
    if (--phase.length <= 0) {
      phase.length = r.range(20, 300);
      const double valids[] = {1.0, 1.0, 0.7, 0.2};
      phase.valid = valids[r.range(0, 3)];
      const double enables[] = {1.0, 1.0, 0.98, 0.6};
      phase.enable = enables[r.range(0, 3)];
      phase.zero_error = r.chance(0.3) ? 0.2 : 0.0;
      phase.positive_error = r.chance(0.5) ? 0.5 : (r.chance(0.5) ? 0.85 : 0.15);
      phase.positive_data = r.chance(0.5) ? 0.5 : (r.chance(0.5) ? 0.85 : 0.15);
      phase.force = r.chance(0.5) ? 0.0 : 0.01;
      phase.start = r.chance(0.5) ? 0.0 : 0.02;
      phase.freeze_change = r.chance(0.5) ? 0.0 : 0.02;
      phase.outer_change = r.chance(0.5) ? 0.0 : 0.02;
      phase.bound_change = r.chance(0.5) ? 0.0 : 0.01;
      phase.constant_level = r.chance(0.2);
      phase.hold_ready = r.chance(0.1);
      phase.sat_high = r.chance(0.3) ? kLanes : kLanes / 8;
      bench.set_drain(1, r.chance(0.3) ? 64 : 8);
      if (r.chance(0.5)) random_bounds(r, in);
      low_cycles = 6;
    }
    in.rst_n = rst_n[t];
    // invalid words only in one-sample windows, because the unit closes a longer window on a count of
    // cycles rather than of taken samples (window_taken_samples), which would mask every later check
    in.valid = in.window > 1 || low_cycles > 0 || r.chance(phase.valid);
    bool enable = r.chance(phase.enable);
    if (low_cycles > 0) {
      // window length and blind count change only while the unit is idle
      if (low_cycles == 6) {
        random_settings(r, in);
        const double average = phase.sat_high / 2.0 * std::max(in.window, 1);
        in.sat_max = r.chance(0.2) ? 65535 : int(average * (0.7 + 0.6 * r.range(0, 100) / 100.0));
      }
      enable = false;
      --low_cycles;
    }
    // the sequencer is reset with the unit and holds en_adapt low until the pipeline has refilled
    for (int k = 0; k <= 6; ++k) enable = enable && (t < k || rst_n[t - k]);
    in.enable = enable;
    bench.hold_ready(phase.hold_ready && t % 200 < 150);
    const int constant = r.range(0, 3);
    for (int n = 0; n < kLanes; ++n) {
      in.data[n] = random_sample(r, r.chance(phase.positive_data) ? 1 : -1);
      if (r.chance(0.05)) in.data[n] = r.chance(0.5) ? -128 : 127;
      in.err[n] = r.chance(phase.zero_error) ? 0 : random_error(r, r.chance(phase.positive_error) ? 1 : -1);
      in.dec[n] = phase.constant_level ? constant : r.range(0, 3);
      in.y[n] = r.chance(0.05) ? (r.chance(0.5) ? -512 : 511) : r.range(-400, 400);
    }
    in.sat_count = r.range(0, phase.sat_high);
    if (r.chance(0.002)) in.sat_max = r.range(0, 65535);
    if (r.chance(0.002)) in.level_min = r.range(0, 20);
    if (r.chance(phase.outer_change)) in.outer = r.range(1, 511);
    if (r.chance(phase.bound_change)) random_bounds(r, in);
    if (r.chance(0.01)) in.main_tap = r.range(-512, 511);
    if (r.chance(0.01)) random_forces(r, in);

    // control of the coming cycle
    Control& next = bench.next_control();
    if (r.chance(phase.freeze_change)) next.freeze = r.range(0, 7);
    if (r.chance(phase.force)) next.force = r.range(1, 7);
    if (r.chance(0.002)) next.force = 7;
    // an access in the first cycle after reset: a force or a start
    const bool first_after_reset = t + 1 < cycles && !rst_n[t] && rst_n[t + 1];
    if (first_after_reset && (t < 8 || r.chance(0.5))) {
      next.force = r.range(1, 7);
      bench.coverage().first_cycle_loads++;
    }
    // restart comes with the stage timeout, so with the unit idle and some group free
    if (low_cycles >= 1 && next.freeze != 7 && r.chance(0.1)) next.restart = true;
    const bool levels_free = !((bench.control().freeze >> 1) & 1);
    in.start = levels_free && (r.chance(phase.start) || (t > 0 && rst_n[t] && !rst_n[t - 1] && r.chance(0.3)));
    in.mag = r.chance(0.1) ? 0 : r.range(1, 255);
    if (in.start && t > 0 && rst_n[t] && !rst_n[t - 1]) bench.coverage().first_cycle_loads++;
    bench.run(in);
  }
  bench.hold_ready(false);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const bench::Options options = bench::parse(argc, argv);
  Bench bench(context.get(), options);
  Checks& checks = bench.checks();

  // the limit is a port of the unit, so the directed windows drive the specification's reset for the
  // build, and the register map's reset of it is checked here
  checks.expect(register_map_sat_reset(kLanes) == sat_max_reset(kLanes), "sat_max_reset", 0,
                sat_max_reset(kLanes), register_map_sat_reset(kLanes));

  const int lane_cycles = 16 * kLanes;
  reset_cycles(bench, 4);
  checks.segment("lane");
  lane_segment(bench, lane_cycles);
  checks.segment("direction");
  direction_segment(bench);
  checks.segment("reset_limit");
  reset_limit_segment(bench);
  checks.segment("limit");
  limit_segment(bench, 2);
  checks.segment("rail");
  rail_segment(bench);
  checks.segment("sat_stop");
  sat_stop_segment(bench);
  checks.segment("invalid_words");
  invalid_word_segment(bench, 200);
  const long directed = bench.cycle();
  checks.segment("random");
  random_segment(bench, options.cycles);
  checks.segment("end");

  const Coverage& cov = bench.coverage();
  checks.reach(int(cov.lanes_decoded.size()) == kLanes, "every lane drawn");
  checks.reach(cov.direction_cases == 4 && cov.blind_cases == 2, "six direction windows");
  checks.reach(cov.reset_limit_under == 1 && cov.reset_limit_at == 1 && cov.reset_limit_over == 1,
               "reset limit under, at and over");
  checks.reach(cov.strong_postcursor_kept == 1, "strong-postcursor window");
  checks.reach(cov.sat_under >= 2 && cov.sat_at >= 2 && cov.sat_over >= 2, "small limit under, at and over");
  checks.reach(cov.level_short >= 2 && cov.level_at >= 2, "least level count short and at");
  checks.reach(cov.resets >= 2, "two resets in traffic");
  checks.reach(cov.frozen_held > 100, "frozen groups held");
  checks.reach(cov.forces > 5 && cov.force_commits > 5, "forces and their commits");
  checks.reach(cov.starts > 0 && cov.restarts > 0, "start and restart loads");
  checks.reach(cov.first_cycle_loads > 0, "a load in the first cycle after reset");
  checks.reach(cov.blind_windows > 0, "blind windows in traffic");
  checks.reach(cov.discarded_windows > 20 && cov.kept_windows > 20, "kept and discarded windows in traffic");
  checks.reach(cov.inverted_windows > 0, "a tap window with min above max");
  checks.reach(cov.pre_held > 0 && cov.post_held > 0 && cov.rho_capped > 0, "taps and rho at their limits");
  checks.reach(cov.zero_errors > 0 && cov.track_updates > 0, "zero errors and tracking updates");
  checks.reach(cov.pending_waits > 0, "a window commit waiting for enable");
  checks.reach(cov.invalid_word_windows >= 10, "ten windows over invalid words");
  checks.reach(cov.tap_rails > 0 && cov.level_rails > 0, "taps and targets at the ends of their range");
  checks.reach(cov.sat_stop_windows == 2, "two windows at the top of the saturation sum");
  for (const char* name : {"lane_draw", "direction_taps", "direction_blind_rho", "window_under_limit_adapts",
                           "window_at_limit_adapts", "window_over_limit_moves", "window_level_short_moves",
                           "window_level_at_adapts", "discard_moved", "freeze_held", "force_taps", "force_levels",
                           "force_rho", "force_commit", "pre_window", "post_window", "rho_cap", "main_pinned"})
    checks.reach(checks.evaluated(name) > 0, name);

  const long total = bench.cycle();
  std::printf(
      "coverage lanes_drawn=%zu lane_decodes=%ld windows=%ld kept=%ld discarded=%ld limit_under/at/over=%ld/%ld/%ld "
      "level_short/at=%ld/%ld reset_limit=%d commits=%ld forces=%ld force_commits=%ld starts=%ld restarts=%ld "
      "resets=%ld first_cycle_loads=%ld blind_windows=%ld frozen_held=%ld\n",
      cov.lanes_decoded.size(), cov.lane_decodes, cov.window_ends, cov.kept_windows, cov.discarded_windows,
      cov.sat_under, cov.sat_at, cov.sat_over, cov.level_short, cov.level_at, sat_max_reset(kLanes), cov.commits,
      cov.forces, cov.force_commits, cov.starts, cov.restarts, cov.resets, cov.first_cycle_loads, cov.blind_windows,
      cov.frozen_held);
  if (checks.failed()) {
    std::printf("FAIL arx_adapt lanes=%d seed=%u cycles=%ld directed=%ld failing:%s\n", kLanes, options.seed, total,
                directed, checks.summary().c_str());
    bench.final();
    return 1;
  }
  std::printf("PASS arx_adapt lanes=%d seed=%u cycles=%ld directed=%ld random=%d\n", kLanes, options.seed, total,
              directed, options.cycles);
  bench.final();
  return 0;
}
