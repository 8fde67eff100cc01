#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Varx_seq.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kTimerMax = 65535;
constexpr int kEventMax = 65535;

enum Stage { kSigDet = 0, kCal, kFreqAcq, kPhaseLock, kAdapt, kDetect, kValid, kStages };

struct Config {
  int sigdet_min = 8;
  int cal_min = 8;
  int adapt_min = 8;
  int det_min = 8;
  int timeout_cal = 40;
  int timeout_facq = 40;
  int timeout_plock = 40;
  int timeout_adapt = 40;
  int timeout_det = 40;
  int lock_win = 2;
  int lock_thr = 256;
  int unlock_thr = 320;
  int ted_thr = 43;
  int outer[2] = {96, 96};
};

// a relative setting applies at (R * outer) >> 7
int64_t effective(int setting, int outer) { return (int64_t(setting) * outer) >> 7; }

int64_t floor_div(int64_t a, int64_t b) { return a / b - (a % b != 0 && (a < 0) != (b < 0)); }
int64_t ceil_div(int64_t a, int64_t b) { return -floor_div(-a, b); }

struct Inputs {
  bool sig_det = false;
  bool cal_done = false;
  bool freq_lock = false;
  int err_sum = 0;
  int ted = 0;
  bool ted_update = true;
  bool adapt_blind = false;
  bool hold_ready = true;
  int version_next = 0;
};

// applied thresholds of one word, at the scale of its own bank
struct Thresholds {
  int64_t lock = 0;
  int64_t unlock = 0;
  int64_t ted = 0;
  int bank = 0;
  int scale = 0;
};

Thresholds thresholds(const Config& cfg, int bank) {
  const int scale = cfg.outer[bank];
  return {effective(cfg.lock_thr, scale), effective(cfg.unlock_thr, scale), effective(cfg.ted_thr, scale), bank,
          scale};
}

struct Window {
  uint64_t error = 0;
  int64_t timing = 0;
  int64_t lock = 0;
  int64_t unlock = 0;
  int64_t ted_limit = 0;
  bool update = true;
  int words = 0;
  int banks = 0;
  int low_scale = 0;
  int high_scale = 0;
  Thresholds last;

  void add(int err_sum, int ted, bool ted_update, const Thresholds& word) {
    error += uint64_t(err_sum);
    timing += ted;
    lock += word.lock;
    unlock += word.unlock;
    ted_limit += word.ted;
    update = update && ted_update;
    low_scale = words ? std::min(low_scale, word.scale) : word.scale;
    high_scale = words ? std::max(high_scale, word.scale) : word.scale;
    banks |= 1 << word.bank;
    last = word;
    ++words;
  }
};

struct Verdict {
  bool found = false;
  bool over = false;
  bool lost = false;
  bool inside = false;
  bool steady = false;
};

Verdict judge(const Window& window, int lock_win, int64_t lock, int64_t unlock, int64_t ted_limit) {
  const int64_t error = int64_t(window.error) * 16;
  const int64_t timing = window.timing * 16;
  Verdict v;
  v.found = error < lock * kLanes;
  v.over = error >= unlock * kLanes;
  v.lost = v.over && window.update;
  v.inside = (int64_t(1) << lock_win) - ted_limit * kLanes <= timing && timing < ted_limit * kLanes;
  v.steady = window.update && v.inside;
  return v;
}

// the verdict that the stage acts on
bool differs(int stage, const Verdict& a, const Verdict& b) {
  if (stage == kPhaseLock) return a.steady != b.steady;
  if (stage == kAdapt) return a.found != b.found;
  if (stage == kValid) return a.lost != b.lost;
  return false;
}

// events of one edge, for the coverage counts
struct Events {
  bool timeout = false;
  bool lock_loss = false;
  bool signal_loss = false;
  bool entered = false;
  bool boundary = false;
  bool spoiled = false;
  bool held = false;
  bool phase_found = false;
  bool stale_done = false;
  bool blind_held = false;
  bool ready_held = false;
  bool judged = false;
  bool mixed = false;
  bool rounding = false;
  bool rounding_inner = false;
  Window window;
  Verdict verdict;
  Verdict newest;
};

class Sequencer {
 public:
  int state = kSigDet;
  bool hold = true;
  bool restart = false;
  bool lock_loss = false;
  int timeout_count = 0;
  int relock_count = 0;

  void reset() { *this = Sequencer(); }

  // thresholds of the word whose version is presented in this cycle, registered at its edge
  void present(const Inputs& in, const Config& cfg) { word_ = thresholds(cfg, in.version_next); }

  const Window& window() const { return window_; }
  const Thresholds& word() const { return word_; }
  int age() const { return age_; }

  Events step(const Inputs& in, const Config& cfg) {
    Events events;
    // a result lives until the next one or the next stage change, and acts once
    const bool current = result_seen_ && result_epoch_ == epoch_;
    const bool below = current && result_found_;
    const bool steady = result_valid_ && current && result_steady_;
    const bool lost = result_valid_ && current && result_lost_;

    // stage decision, signal loss first
    int next = state;
    bool timeout = false;
    if (state != kSigDet && !in.sig_det) {
      next = kSigDet;
      events.signal_loss = true;
    } else {
      switch (state) {
        case kSigDet:
          if (in.sig_det && run_ + 1 >= cfg.sigdet_min) next = kCal;
          break;
        case kCal:
          // cal_done in the cycle of a restart is that of the calibration before
          events.stale_done = restart && in.cal_done && age_ >= cfg.cal_min;
          if (in.cal_done && !restart && age_ >= cfg.cal_min)
            next = kFreqAcq;
          else
            timeout = age_ >= cfg.timeout_cal;
          break;
        case kFreqAcq:
          if (in.freq_lock)
            next = kPhaseLock;
          else
            timeout = age_ >= cfg.timeout_facq;
          break;
        case kPhaseLock:
          if (steady) {
            next = kAdapt;
            events.phase_found = true;
          } else {
            timeout = age_ >= cfg.timeout_plock;
          }
          break;
        case kAdapt:
          events.blind_held = age_ >= cfg.adapt_min && below && in.adapt_blind && in.hold_ready;
          events.ready_held = age_ >= cfg.adapt_min && below && !in.adapt_blind && !in.hold_ready;
          if (age_ >= cfg.adapt_min && below && !in.adapt_blind && in.hold_ready)
            next = kDetect;
          else
            timeout = age_ >= cfg.timeout_adapt;
          break;
        case kDetect:
          if (age_ >= cfg.det_min)
            next = kValid;
          else
            timeout = age_ >= cfg.timeout_det;
          break;
        case kValid:
          if (lost) {
            next = kFreqAcq;
            events.lock_loss = true;
          }
          break;
      }
    }
    if (timeout) next = kCal;
    const bool changed = next != state || timeout;

    // lock monitor, window result two edges after its last cycle
    if (done_) {
      const int w = cfg.lock_win;
      const Window& window = done_window_;
      const Verdict verdict = judge(window, w, window.lock, window.unlock, window.ted_limit);
      // every word at the thresholds of the last word of the window
      const Verdict newest = judge(window, w, window.last.lock * window.words, window.last.unlock * window.words,
                                   window.last.ted * window.words);
      const bool same_stage = done_epoch_ == epoch_;
      const bool acts = same_stage && !changed;
      result_found_ = verdict.found;
      // a window with a word that gave the clock loop no update cannot lose the lock
      result_lost_ = verdict.lost;
      result_steady_ = verdict.steady;
      events.held = verdict.over && !window.update && same_stage && state == kValid;
      events.spoiled = !window.update && verdict.inside && same_stage;

      const int64_t error = int64_t(window.error) * 16;
      const int64_t timing = window.timing * 16;
      const int64_t ted_bound = window.ted_limit * kLanes;
      const int64_t low = (int64_t(1) << w) - ted_bound;
      events.boundary = error == window.lock * kLanes || error == window.unlock * kLanes || timing == ted_bound ||
                        timing == low;
      // detector sums that only the 2^w term of the lower bound keeps from a steady window
      events.rounding = acts && state == kPhaseLock && window.update && timing >= -ted_bound && timing < low;
      events.rounding_inner = events.rounding && timing > -ted_bound;
      events.mixed = acts && window.banks == 3 && window.low_scale != window.high_scale &&
                     differs(state, verdict, newest);
      events.judged = true;
      events.window = window;
      events.verdict = verdict;
      events.newest = newest;
      result_epoch_ = done_epoch_;
      result_seen_ = true;
    }
    result_valid_ = done_;
    window_.add(in.err_sum, in.ted, in.ted_update, word_);
    done_ = window_.words % (1 << cfg.lock_win) == 0;
    if (done_) {
      done_window_ = window_;
      done_epoch_ = epoch_;
      window_ = Window();
    }
    if (changed) {
      ++epoch_;
      window_ = Window();
    }

    run_ = in.sig_det ? std::min(run_ + 1, kTimerMax) : 0;
    age_ = changed ? 1 : std::min(age_ + 1, kTimerMax);
    hold = !in.sig_det;
    restart = timeout;
    lock_loss = events.lock_loss;
    if (timeout) timeout_count = std::min(timeout_count + 1, kEventMax);
    if (events.lock_loss) relock_count = std::min(relock_count + 1, kEventMax);
    events.timeout = timeout;
    events.entered = changed;
    state = next;
    return events;
  }

 private:
  int run_ = 0;
  int age_ = 1;
  long epoch_ = 0;
  Window window_;
  Thresholds word_;
  bool done_ = false;
  Window done_window_;
  long done_epoch_ = 0;
  bool result_valid_ = false;
  bool result_seen_ = false;
  bool result_found_ = false;
  bool result_lost_ = false;
  bool result_steady_ = false;
  long result_epoch_ = 0;
};

int pick_time(bench::Random& random) { return random.chance(0.1) ? random.range(0, 1) : random.range(2, 30); }

// thresholds whose level falls on a whole err_sum, so that a window mean can sit exactly on them
void draw_thresholds(bench::Random& random, Config& c) {
  c.lock_thr = random.chance(0.7) ? 16 * random.range(3, 18) : random.range(40, 300);
  c.unlock_thr = random.chance(0.7) ? c.lock_thr + 16 * random.range(0, 4) : random.range(40, 400);
  c.ted_thr = random.chance(0.7) ? 16 * random.range(1, 8) : random.range(0, 200);
}

int draw_scale(bench::Random& random) {
  // at a scale of 128 the thresholds apply as written, and a multiple of 16 keeps a threshold of
  // 16 n on a whole err_sum
  return random.chance(0.5) ? 128 : random.chance(0.5) ? 96 : 16 * random.range(1, 31);
}

Config draw_config(bench::Random& random, int sigdet_min) {
  Config c;
  c.sigdet_min = sigdet_min;
  c.cal_min = pick_time(random);
  c.adapt_min = pick_time(random);
  c.det_min = pick_time(random);
  c.lock_win = random.range(0, 4);
  c.timeout_cal = random.chance(0.1) ? random.range(0, c.cal_min + 2) : random.range(c.cal_min, 60);
  c.timeout_facq = random.chance(0.1) ? random.range(0, 2) : random.range(5, 60);
  c.timeout_plock = random.chance(0.1) ? random.range(0, (1 << c.lock_win) + 3) : random.range((1 << c.lock_win) + 3, 80);
  c.timeout_adapt = random.chance(0.15) ? random.range(0, c.adapt_min + 1) : random.range(c.adapt_min, 60);
  c.timeout_det = random.chance(0.15) ? random.range(0, c.det_min + 1) : random.range(c.det_min, 60);
  draw_thresholds(random, c);
  c.outer[0] = draw_scale(random);
  c.outer[1] = random.chance(0.5) ? c.outer[0] : draw_scale(random);
  return c;
}

// scale of a bank loaded with every target multiplied by factor / 256, as a gain write makes
int scaled(int outer, int factor) { return std::min(511, std::max(16, (outer * factor + 128) >> 8)); }

void drive(Varx_seq* dut, const Inputs& in, const Config& cfg, bool rst) {
  dut->rst_n = !rst;
  dut->sig_det = in.sig_det;
  dut->cal_done = in.cal_done;
  dut->freq_lock = in.freq_lock;
  dut->err_sum = uint16_t(in.err_sum);
  dut->ted = uint32_t(in.ted) & 0x3ffff;
  dut->ted_update = in.ted_update;
  dut->adapt_blind = in.adapt_blind;
  dut->hold_ready = in.hold_ready;
  dut->outer = uint32_t(cfg.outer[0]) | uint32_t(cfg.outer[1]) << 9;
  dut->version_next = in.version_next;
  dut->cfg_sigdet_min = uint16_t(cfg.sigdet_min);
  dut->cfg_cal_min = uint16_t(cfg.cal_min);
  dut->cfg_adapt_min = uint16_t(cfg.adapt_min);
  dut->cfg_det_min = uint16_t(cfg.det_min);
  dut->cfg_timeout_cal = uint16_t(cfg.timeout_cal);
  dut->cfg_timeout_facq = uint16_t(cfg.timeout_facq);
  dut->cfg_timeout_plock = uint16_t(cfg.timeout_plock);
  dut->cfg_timeout_adapt = uint16_t(cfg.timeout_adapt);
  dut->cfg_timeout_det = uint16_t(cfg.timeout_det);
  dut->cfg_lock_win = uint8_t(cfg.lock_win);
  dut->cfg_lock_thr = uint16_t(cfg.lock_thr);
  dut->cfg_unlock_thr = uint16_t(cfg.unlock_thr);
  dut->cfg_ted_thr = uint16_t(cfg.ted_thr);
}

}  // namespace

// Phase lock times out with cal_done still high from the calibration before. ADC calibration must
// outlast the restart cycle even with a minimum of 0.
void restart_case(Varx_seq* dut, const bench::Report& report) {
  int restarts = 0;
  bool restart_before = false;
  for (int t = 0; t < 400; ++t) {
    dut->rst_n = t >= 4;
    dut->sig_det = 1;
    dut->cal_done = 1;
    dut->freq_lock = 1;
    dut->err_sum = 0;
    dut->ted = 0x1ffff;
    dut->ted_update = 1;
    dut->adapt_blind = 0;
    dut->hold_ready = 1;
    dut->cfg_sigdet_min = 8;
    dut->cfg_cal_min = 0;
    dut->cfg_adapt_min = 8;
    dut->cfg_det_min = 8;
    dut->cfg_timeout_cal = 40;
    dut->cfg_timeout_facq = 40;
    dut->cfg_timeout_plock = 20;
    dut->cfg_timeout_adapt = 40;
    dut->cfg_timeout_det = 40;
    dut->cfg_lock_win = 2;
    dut->cfg_lock_thr = 256;
    dut->cfg_unlock_thr = 320;
    dut->cfg_ted_thr = 43;
    dut->outer = 96 | 96 << 9;
    dut->version_next = t % 2;
    dut->clk = 1;
    dut->eval();
    if (restart_before && dut->m_state != kCal)
      report.fail(t, "m_state after the restart cycle", -1, kCal, dut->m_state);
    restart_before = dut->restart;
    restarts += dut->restart;
    dut->clk = 0;
    dut->eval();
  }
  report.require(restarts >= 3, "three phase-lock timeouts with cal_done high");
}

// Adaptation with its minimum time and a lock-found window met while adapt_blind is still high, or
// while hold_ready is still low. The stage must stay until the flag changes and leave at that edge, or
// time out when the flag outlasts the adaptation timeout.
void blind_case(Varx_seq* dut, const bench::Report& report) {
  Config cfg;
  cfg.sigdet_min = 2;
  cfg.cal_min = 2;
  cfg.adapt_min = 6;
  cfg.det_min = 3;
  cfg.timeout_adapt = 30;
  cfg.lock_win = 1;
  cfg.outer[0] = 128;
  cfg.outer[1] = 128;
  Inputs in;
  in.sig_det = true;
  in.cal_done = true;
  in.freq_lock = true;

  // the first window of the stage ends in its second cycle and acts from its fourth
  const int first_result = (1 << cfg.lock_win) + 2;
  static const int lengths[] = {0, 4, 5, 6, 12, 29, 30, 40};
  int held[2] = {}, exits[2] = {};
  for (int flag_index = 0; flag_index < 2; ++flag_index) {
    for (const int length : lengths) {
      const bool by_ready = flag_index == 1;
      Sequencer model;
      int age = 0, left_at = 0, left_to = -1, left_cycle = 0;
      for (int t = 0; t < 100 && left_to < 0; ++t) {
        const bool rst = t < 4;
        age = model.state == kAdapt ? age + 1 : 0;
        const bool flag = model.state != kAdapt || age <= length;
        in.adapt_blind = !by_ready && flag;
        in.hold_ready = !(by_ready && flag);
        drive(dut, in, cfg, rst);
        dut->clk = 1;
        dut->eval();

        const int before = model.state;
        if (rst) {
          model.reset();
        } else {
          const Events events = model.step(in, cfg);
          held[flag_index] += by_ready ? events.ready_held : events.blind_held;
        }
        model.present(in, cfg);
        if (model.state != dut->m_state) report.fail(t, "m_state in the blind case", -1, model.state, dut->m_state);
        if (model.restart != dut->restart) report.fail(t, "restart in the blind case", -1, model.restart, dut->restart);
        if (before == kAdapt && model.state != kAdapt) {
          left_at = age;
          left_to = model.state;
          left_cycle = t;
        }
        dut->clk = 0;
        dut->eval();
      }

      // exit or timeout cycle of the stage from the stage table
      const int ready = std::max({cfg.adapt_min, first_result, length + 1});
      const int expected_at = std::min(ready, cfg.timeout_adapt);
      const int expected_to = ready <= cfg.timeout_adapt ? kDetect : kCal;
      const std::string flag =
          (by_ready ? " with hold_ready low for " : " with adapt_blind high for ") + std::to_string(length) + " cycles";
      if (left_at != expected_at) report.fail(left_cycle, "adaptation cycles" + flag, -1, expected_at, left_at);
      if (left_to != expected_to) report.fail(left_cycle, "stage after adaptation" + flag, -1, expected_to, left_to);
      exits[flag_index] += left_to == kDetect;
    }
  }
  report.require(held[0] >= 20 && exits[0] >= 5, "adaptation held by adapt_blind in the blind case");
  report.require(held[1] >= 20 && exits[1] >= 5, "adaptation held by hold_ready in the blind case");
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_seq", kLanes, options.seed};
  auto dut = std::make_unique<Varx_seq>(context.get());
  bench::Random random(options.seed);
  // adapt_blind and the table banks draw from generators of their own, to leave the draws of the
  // other inputs in order
  bench::Random blind_random(options.seed + 7919);
  bench::Random bank_random(options.seed + 104729);
  bench::Random ready_random(options.seed + 15485863);
  const int cycles = options.cycles;
  bool trace = false;
  for (int i = 1; i < argc; ++i) trace = trace || !std::strcmp(argv[i], "--trace");

  Sequencer model;
  Config cfg = draw_config(random, random.range(1, 20));
  Inputs in;
  int reset_left = 4, next_reset = random.range(200, 600);
  int resets = 0, timeouts[kStages] = {}, entries[kStages] = {}, lock_losses = 0, signal_losses = 0;
  int valid_signal_losses = 0, boundaries = 0, configs = 1;
  int phase_locks = 0, spoiled = 0, held = 0, fine_exits = 0, fine_valid = 0, scale_changes = 0;
  int stale_done = 0, adapt_exits = 0, blind_held = 0, blind_releases = 0, blind_timeouts = 0;
  int ready_held = 0, ready_releases = 0;
  int versions = 0, gain_writes[2] = {}, threshold_commits = 0, mixed = 0, mixed_gain = 0;
  int rounding = 0, rounding_inner = 0, window_commits = 0, odd_windows = 0;
  bool held_before = false, ready_before = false;

  // stimulus phases
  int phase_left = 0;
  double p_sig_drop = 0.0, p_cal = 1.0, p_freq = 0.5;
  enum Goal { kGoalValid, kGoalTimeout, kGoalRandom, kGoalFine };
  int err_mode = 0, boundary_offset = 0, valid_dwell = 0, valid_cycles = 0, valid_exit = 0;
  int valid_held = 0, valid_phases = 0;
  int ted_mode = 0, ted_sign = 1, withhold_variant = 0;
  bool adapt_on_time = false;
  double p_ted_update = 1.0, p_ted_other = 1.0;
  int goal = kGoalRandom, target = kCal, phase = 0;
  bool boundary_unlock = false;
  int sig_low_left = 0;
  enum Blind { kBlindLow, kBlindFalls, kBlindToggles };
  int blind_mode = kBlindLow, blind_length = 0, blind_stage = kSigDet, blind_age = 0, adapt_visits = 0;
  bool blind_outside = false;
  double p_blind_toggle = 0.1;
  // hold_ready high, low for the first cycles of every adaptation stage, or toggled
  enum Ready { kReadyHigh, kReadyRises, kReadyToggles };
  int ready_mode = kReadyHigh, ready_length = 0, directed_visits = 0;
  bool ready_outside = true, ready_stuck_variant = false;
  double p_ready_toggle = 0.1;

  // table banks and lock thresholds in traffic
  enum Aim { kAimNone, kAimGap, kAimSteady, kAimTop, kAimError };
  int version = 0, toggle_in = -1, gain_in = 0, aim = kAimNone, window_aim = kAimNone, aim_below = 0;
  double p_commit = 0.0, p_threshold = 0.0, p_aim = 0.0;
  int gain_stage = kSigDet;
  bool gain_phase = false, gain_down = false, gap_first = false, wide_window = false, aim_unlock = false;

  dut->clk = 0;
  dut->eval();
  restart_case(dut.get(), report);
  blind_case(dut.get(), report);
  for (int t = 0; t < cycles; ++t) {
    if (reset_left == 0 && t >= next_reset && t < cycles - 10) {
      next_reset = t + random.range(300, 700);
      reset_left = random.range(1, 5);
      ++resets;
    }
    const bool rst = reset_left > 0;
    if (rst) --reset_left;

    if (phase_left-- <= 0) {
      phase_left = random.range(120, 250);
      const int drop = random.range(0, 9);
      p_sig_drop = drop < 4 ? 0.0 : drop < 8 ? 1.0 / 500 : 1.0 / 40;
      const int cal = random.range(0, 9);
      p_cal = cal < 5 ? 1.0 : cal < 7 ? 0.5 : cal < 9 ? 0.05 : 0.0;
      const int freq = random.range(0, 9);
      p_freq = freq < 4 ? 1.0 : freq < 7 ? 0.3 : freq < 9 ? 0.03 : 0.0;
      const int err = random.range(0, 19);
      err_mode = err < 8 ? 0 : err < 11 ? 1 : err < 14 ? 2 : err < 17 ? 3 : 4;
      boundary_unlock = random.chance(0.5);
      boundary_offset = random.chance(0.7) ? 0 : random.range(-2, 1);
      const int ted = random.range(0, 9);
      ted_mode = ted < 4 ? 0 : ted < 6 ? 1 : ted < 8 ? 2 : 3;
      ted_sign = random.chance(0.5) ? 1 : -1;
      withhold_variant = random.range(0, 2);
      // the first adaptation timeouts of a run wait on the error level or on adapt_blind, the next on
      // the time
      adapt_on_time = phase / 14 % 2 == 1;
      p_ted_other = random.chance(0.5) ? 1.0 : random.chance(0.5) ? 0.9 : 0.5;
      p_ted_update = random.chance(0.6) ? 1.0 : random.chance(0.5) ? 0.99 : 0.7;
      // goals in turn, so that every stage times out and data valid is left in every run
      static const int plan[14][2] = {
          {kGoalValid, 0},         {kGoalTimeout, kCal},       {kGoalFine, 0},          {kGoalTimeout, kDetect},
          {kGoalValid, 0},         {kGoalTimeout, kFreqAcq},   {kGoalRandom, 0},        {kGoalTimeout, kPhaseLock},
          {kGoalFine, 0},          {kGoalTimeout, kAdapt},     {kGoalTimeout, kDetect}, {kGoalValid, 0},
          {kGoalRandom, 0},        {kGoalTimeout, kPhaseLock}};
      goal = plan[phase % 14][0];
      target = plan[phase % 14][1];
      // the first phase-lock timeout of every turn aims each window into the rounding gap of the lower
      // detector bound
      if (phase % 14 == 7) withhold_variant = 3;
      // the gain writes need windows of four cycles or more, so the link takes longer to come up
      if (goal == kGoalValid) phase_left += 60;
      const int blind = blind_random.range(0, 9);
      // directed phases hold adaptation by adapt_blind, by hold_ready or by both, in turn
      blind_mode = goal != kGoalRandom ? kBlindFalls : blind < 3 ? kBlindLow : blind < 8 ? kBlindFalls : kBlindToggles;
      blind_outside = blind_random.chance(0.5);
      p_blind_toggle = blind_random.chance(0.5) ? 0.05 : 0.3;
      const int ready_draw = ready_random.range(0, 9);
      ready_mode = goal != kGoalRandom ? kReadyRises : ready_draw < 4 ? kReadyHigh : ready_draw < 8 ? kReadyRises : kReadyToggles;
      ready_outside = ready_random.chance(0.7);
      p_ready_toggle = ready_random.chance(0.5) ? 0.05 : 0.3;
      ready_stuck_variant = ready_random.chance(0.5);
      adapt_visits = 0;
      ++phase;
      valid_dwell = random.range(0, 20);
      valid_exit = random.range(0, 3);
      // the first two phases that bring the link up leave data valid by a lock loss
      if (goal == kGoalValid && valid_phases++ < 2 && valid_exit == 2) valid_exit = 3;
      // the exits without a signal loss are held for 5 to 45 cycles
      valid_held = valid_exit == 2 ? 0 : 5 + 2 * valid_dwell;
      // a short signal loss opens every phase, so that new settings are taken in signal detect
      sig_low_left = random.range(2, 4);
      if (goal != kGoalRandom) p_sig_drop = 0.0;

      // commits of new targets, gain writes of 0.25 or 4 mid-window, and threshold commits
      static const double commit_rates[4] = {0.0, 0.01, 0.05, 0.3};
      p_commit = goal == kGoalRandom ? commit_rates[bank_random.range(0, 3)] : goal == kGoalTimeout ? 0.02 : 0.0;
      gain_phase = goal == kGoalValid || (goal == kGoalRandom && bank_random.chance(0.3));
      gain_in = 1 << cfg.lock_win;
      p_threshold = goal == kGoalFine ? 0.0 : bank_random.chance(0.5) ? 0.03 : 0.01;
      // window sums aimed at a compare bound in the last word of a window
      aim = kAimNone;
      p_aim = 0.0;
      gap_first = false;
      if (goal == kGoalRandom) {
        aim = bank_random.range(kAimGap, kAimError);
        p_aim = 0.5;
      } else if (goal == kGoalValid) {
        aim = kAimSteady;
        p_aim = 0.5;
        gap_first = bank_random.chance(0.75);
      } else if (goal == kGoalTimeout && target == kPhaseLock && withhold_variant == 3) {
        aim = kAimGap;
        p_aim = 1.0;
      }
      // windows of 32 cycles put multiples of 16 inside the gap
      wide_window = aim == kAimGap && goal == kGoalTimeout;
      if (trace)
        std::printf("phase cycle=%d goal=%d target=%d variant=%d gain_writes=%d commit=%g threshold=%g aim=%d\n", t,
                    goal, target, withhold_variant, gain_phase, p_commit, p_threshold, aim);
    }

    // blind length of each adaptation stage, shorter than the timeout except in some random phases.
    // Directed phases keep the flag within 12 cycles of the first possible exit, so that they still
    // reach data valid.
    if (model.state != blind_stage) {
      blind_stage = model.state;
      blind_age = 0;
      if (model.state == kAdapt) {
        const int limit = std::max(0, cfg.timeout_adapt - 1);
        const int ready = std::min(limit, std::max(cfg.adapt_min, (1 << cfg.lock_win) + 2));
        if (goal != kGoalRandom && blind_random.chance(0.3))
          blind_length = blind_random.range(0, ready);
        else if (goal != kGoalRandom)
          blind_length = blind_random.range(ready, std::min(limit, ready + 12));
        else if (blind_random.chance(0.2))
          blind_length = cfg.timeout_adapt + blind_random.range(0, 10);
        else if (blind_random.chance(0.5))
          blind_length = blind_random.range(std::min(cfg.adapt_min, limit), limit);
        else
          blind_length = blind_random.range(0, limit);
        if (goal != kGoalRandom && ready_random.chance(0.3))
          ready_length = ready_random.range(0, ready);
        else if (goal != kGoalRandom)
          ready_length = ready_random.range(ready, std::min(limit, ready + 12));
        else if (ready_random.chance(0.2))
          ready_length = cfg.timeout_adapt + ready_random.range(0, 10);
        else
          ready_length = ready_random.range(std::min(cfg.adapt_min, limit), limit);
        const int holder = goal != kGoalRandom ? directed_visits++ % 3 : 2;
        if (holder == 0) ready_length = 0;
        if (holder == 1) blind_length = 0;
        ++adapt_visits;
      }
    }
    ++blind_age;

    // directed phases bring the link up and then either leave data valid or time out one stage
    bool blind_stuck = false, ready_stuck = false;
    if (goal != kGoalRandom) {
      const bool withhold = goal == kGoalTimeout && model.state == target;
      p_cal = 1.0;
      p_freq = 1.0;
      // words near their own limits, so that a window across a gain write is judged by the scale of
      // each word
      err_mode = goal == kGoalFine ? 5 : gain_phase ? 6 : 0;
      // the detector update matters in phase lock only, so the other stages spoil windows freely
      ted_mode = gain_phase ? 4 : 0;
      p_ted_update = model.state == kPhaseLock ? 1.0 : p_ted_other;
      if (withhold && target == kCal) p_cal = 0.0;
      if (withhold && target == kFreqAcq) p_freq = 0.0;
      if (withhold && target == kPhaseLock) {
        ted_mode = withhold_variant == 0 ? 1 : withhold_variant == 1 ? 2 : 0;
        p_ted_update = withhold_variant == 2 ? 0.5 : 1.0;
      }
      // adaptation is held by the error level and, in every second stage, by adapt_blind or hold_ready
      // alone
      if (withhold && target == kAdapt && !adapt_on_time && adapt_visits % 2 == 0) {
        blind_stuck = !ready_stuck_variant;
        ready_stuck = ready_stuck_variant;
      } else if (withhold && target == kAdapt && !adapt_on_time) {
        err_mode = phase % 2 ? 1 : 2;
        boundary_offset = 0;
      }
      if (goal == kGoalValid && model.state == kValid && ++valid_cycles > valid_dwell) {
        err_mode = valid_exit == 0 ? 2 : 1;
        boundary_unlock = true;
        boundary_offset = 0;
        // a high error leaves data valid only in windows whose every word updated the clock loop, so
        // the exit is held off for a while by words without an update
        p_ted_update = valid_cycles <= valid_dwell + valid_held ? 0.5 : 1.0;
        if (valid_exit == 2 && sig_low_left == 0) sig_low_left = random.range(2, 4);
      }
      if (goal == kGoalFine && model.state == kValid && ++valid_cycles > valid_dwell + 20 && sig_low_left == 0) {
        sig_low_left = random.range(2, 4);
      }
      if (model.state != kValid) valid_cycles = 0;
    }

    // sig_det drops for short runs, and settings change while the link sits in signal detect
    if (sig_low_left > 0) {
      --sig_low_left;
    } else if (random.chance(p_sig_drop)) {
      sig_low_left = random.range(1, 6);
    }
    in.sig_det = sig_low_left == 0 && !(random.chance(0.02) && p_sig_drop > 0.01);
    if (rst) {
      cfg = draw_config(random, random.range(1, 20));
      ++configs;
    } else if (goal == kGoalFine && model.state == kSigDet && !in.sig_det) {
      // one-cycle windows and odd thresholds put a window mean within 1/16 LSB below a threshold,
      // where the 72-lane build keeps a fraction that the fixed-point compare must not round away
      cfg.lock_win = 0;
      cfg.lock_thr = 2 * random.range(20, 100) + 1;
      cfg.unlock_thr = cfg.lock_thr + 2 * random.range(1, 20);
      cfg.timeout_cal = cfg.cal_min + random.range(0, 20);
      cfg.timeout_facq = random.range(5, 40);
      cfg.timeout_plock = random.range(10, 40);
      cfg.ted_thr = 16 * random.range(1, 8);
      cfg.outer[0] = 128;
      cfg.outer[1] = 128;
      cfg.adapt_min = random.range(2, 10);
      cfg.timeout_adapt = cfg.adapt_min + random.range(10, 20);
      cfg.det_min = random.range(2, 10);
      cfg.timeout_det = cfg.det_min + random.range(0, 20);
      ++configs;
    } else if (model.state == kSigDet && !in.sig_det && model.hold && random.chance(0.5)) {
      cfg = draw_config(random, cfg.sigdet_min);
      ++configs;
    } else if (goal != kGoalRandom && goal != kGoalFine && model.state <= kFreqAcq) {
      // stages past phase lock pass unless they are the target, and their settings are not looked
      // at before phase lock has passed
      // adaptation fails either on its minimum time or, with the time met, on the error level
      const bool adapt_fails = goal == kGoalTimeout && target == kAdapt && adapt_on_time;
      const bool det_fails = goal == kGoalTimeout && target == kDetect;
      if (adapt_fails != (cfg.timeout_adapt < cfg.adapt_min)) {
        cfg.adapt_min = random.range(2, 30);
        cfg.timeout_adapt = adapt_fails ? random.range(0, cfg.adapt_min - 1) : cfg.adapt_min + random.range(0, 20);
        ++configs;
      }
      // the first window of adaptation acts in its cycle 2^w + 2
      const int adapt_least = std::max(cfg.adapt_min, (1 << cfg.lock_win) + 2);
      if (!adapt_fails && cfg.timeout_adapt < adapt_least) {
        cfg.timeout_adapt = adapt_least + random.range(0, 20);
        ++configs;
      }
      // a ted threshold of 16 keeps P at 2 or more at the smallest scale
      if (cfg.ted_thr < 16) {
        cfg.ted_thr = 16;
        ++configs;
      }
      // a gain write needs windows of four cycles or more to fall inside one
      const bool other_width = wide_window ? cfg.lock_win != 5 : cfg.lock_win == 5 || (gain_phase && cfg.lock_win < 2);
      if (model.state == kSigDet && other_width) {
        cfg.lock_win = wide_window ? 5 : random.range(gain_phase ? 2 : 0, 4);
        ++configs;
      }
      const int plock_least = (gap_first ? 2 : 1) * (1 << cfg.lock_win) + 3;
      if (cfg.timeout_plock < plock_least) {
        cfg.timeout_plock = plock_least + random.range(0, 37);
        ++configs;
      }
      // a timeout past calibration with a calibration minimum of 0 or 1 returns to calibration with
      // cal_done still high and the minimum met in the restart cycle
      if (model.state == kSigDet && goal == kGoalTimeout && target != kCal && cfg.cal_min > 1 &&
          random.chance(0.5)) {
        cfg.cal_min = random.range(0, 1);
        ++configs;
      }
      if (model.state == kSigDet && cfg.timeout_cal < cfg.cal_min) {
        cfg.timeout_cal = cfg.cal_min + random.range(0, 20);
        ++configs;
      }
      if (det_fails != (cfg.timeout_det < cfg.det_min)) {
        cfg.det_min = random.range(2, 30);
        cfg.timeout_det = det_fails ? random.range(0, cfg.det_min - 1) : cfg.det_min + random.range(0, 20);
        ++configs;
      }
    }
    // small moves of either bank's scale at any time
    if (!rst && goal == kGoalRandom && random.chance(0.08)) {
      int& scale = cfg.outer[random.range(0, 1)];
      scale = std::min(511, std::max(16, scale + (random.chance(0.5) ? 1 : -1) * random.range(1, 3)));
      ++scale_changes;
    }

    // A commit loads the bank that is not named and the version follows 0 to 3 cycles later. The first
    // gain write of a monitored stage falls in the first half of its first window and quarters the
    // scale where it can, which the thresholds of the newest bank alone would misjudge.
    const bool monitored = model.state == kPhaseLock || model.state == kAdapt || model.state == kValid;
    if (model.state != gain_stage) {
      gain_stage = model.state;
      if (gain_phase && monitored) {
        gain_in = bank_random.range(std::max(1, (1 << cfg.lock_win) / 4), std::max(1, (1 << cfg.lock_win) / 2));
        gain_down = true;
      }
    }
    if (!rst && toggle_in < 0 && gain_phase && (monitored || goal == kGoalRandom) && --gain_in <= 0) {
      const int now = cfg.outer[version];
      const bool up = now * 4 <= 511 && (now < 64 || (!gain_down && bank_random.chance(0.5)));
      cfg.outer[1 - version] = scaled(now, up ? 1024 : 64);
      toggle_in = bank_random.range(0, gain_down ? 1 : 3);
      gain_in = bank_random.range(std::max(2, (1 << cfg.lock_win) / 2), 2 << cfg.lock_win);
      gain_down = false;
      ++gain_writes[up];
    } else if (!rst && toggle_in < 0 && bank_random.chance(p_commit)) {
      const int now = cfg.outer[version];
      const int kind = bank_random.range(0, 9);
      const int step = (bank_random.chance(0.5) ? 1 : -1) * bank_random.range(1, 3);
      cfg.outer[1 - version] = kind < 3   ? now
                               : kind < 7 ? std::min(511, std::max(16, now + step))
                               : kind < 8 ? bank_random.range(16, 511)
                                          : scaled(now, bank_random.chance(0.5) ? 64 : 1024);
      scale_changes += cfg.outer[1 - version] != now;
      toggle_in = bank_random.range(0, 3);
    }
    if (toggle_in == 0) {
      version ^= 1;
      ++versions;
    }
    if (toggle_in >= 0) --toggle_in;
    in.version_next = version;

    if (!rst && p_threshold > 0.0 && bank_random.chance(p_threshold)) {
      draw_thresholds(bank_random, cfg);
      if (goal != kGoalRandom) {
        cfg.ted_thr = std::max(cfg.ted_thr, 16);
        cfg.unlock_thr = std::max(cfg.unlock_thr, cfg.lock_thr);
      }
      ++threshold_commits;
    }
    // a new window length ends the open window at the first multiple of the new length
    if (!rst && goal == kGoalRandom && bank_random.chance(0.04)) {
      cfg.lock_win = bank_random.range(0, 4);
      ++window_commits;
    }

    in.cal_done = random.chance(p_cal);
    in.freq_lock = random.chance(p_freq);

    // adapt_blind low, toggled, or high for the first cycles of every adaptation stage
    if (blind_mode == kBlindLow)
      in.adapt_blind = false;
    else if (blind_mode == kBlindFalls)
      in.adapt_blind = model.state == kAdapt ? blind_age <= blind_length : blind_outside;
    else if (blind_random.chance(p_blind_toggle))
      in.adapt_blind = !in.adapt_blind;
    if (blind_stuck) in.adapt_blind = true;

    if (ready_mode == kReadyHigh)
      in.hold_ready = true;
    else if (ready_mode == kReadyRises)
      in.hold_ready = model.state == kAdapt ? blind_age > ready_length : ready_outside;
    else if (ready_random.chance(p_ready_toggle))
      in.hold_ready = !in.hold_ready;
    if (ready_stuck) in.hold_ready = false;

    // err_sum per lane below the lock threshold, above the unlock threshold, on either, or anywhere,
    // at the thresholds of the word on the inputs now. The levels are rounded up, so a window on
    // them never finds the lock and always loses it.
    const Thresholds& word = model.word();
    const int64_t lock_level = (word.lock * kLanes + 15) / 16;
    const int64_t unlock_level = (word.unlock * kLanes + 15) / 16;
    int64_t err = 0;
    switch (err_mode) {
      case 0: err = random.range(0, int(std::min<int64_t>(65535, lock_level * 3 / 4))); break;
      case 1: err = random.range(int(std::min<int64_t>(65535, unlock_level + unlock_level / 4)),
                                 int(std::min<int64_t>(65535, unlock_level * 2 + 10))); break;
      case 2: err = (boundary_unlock ? unlock_level : lock_level) + boundary_offset; break;
      case 3: err = random.range(0, int(std::min<int64_t>(65535, lock_level * 2 + 20))); break;
      case 5: {
        // the largest sum whose one-cycle mean lies below the threshold of the stage
        const int64_t thr = model.state == kValid ? word.unlock : word.lock;
        err = (thr * kLanes - 1) / 16;
        break;
      }
      case 6: {
        const int64_t top = std::min<int64_t>(65535, lock_level - 1);
        err = top <= 0 ? 0 : random.range(int(top * 3 / 5), int(top));
        break;
      }
      default: err = random.chance(0.05) ? 65535 : random.range(0, 65535); break;
    }
    in.err_sum = int(std::min<int64_t>(65535, std::max<int64_t>(0, err)));

    // timing detector sum per word: well inside the phase-lock limit, outside it, on it, anywhere, or
    // of one sign close inside it
    const int ted_max = 131071;
    const int ted_level = int(std::min<int64_t>(ted_max, (word.ted * kLanes + 15) / 16));
    int ted = 0;
    switch (ted_mode) {
      case 0: ted = random.range(-ted_level / 2, ted_level / 2); break;
      case 1: ted = ted_sign * random.range(ted_level + 1, ted_level * 3 + 10); break;
      case 2: ted = ted_sign * ted_level; break;
      case 4: ted = ted_level <= 1 ? 0 : ted_sign * random.range((ted_level - 1) * 3 / 5, ted_level - 1); break;
      default: ted = random.chance(0.05) ? (random.chance(0.5) ? ted_max : -ted_max - 1) : random.range(-ted_max, ted_max); break;
    }
    in.ted = std::min(ted_max, std::max(-ted_max - 1, ted));
    in.ted_update = random.chance(p_ted_update);

    // An aimed window leans every word toward a compare bound, and its last word puts the window sum
    // on the bound or next to it. Large thresholds need the lean, because one word cannot reach the
    // bound of a whole window.
    const Window& open = model.window();
    if (open.words == 0) {
      int kind = goal == kGoalRandom || model.state == kPhaseLock ? aim : kAimNone;
      if (goal == kGoalValid && kind != kAimNone) kind = gap_first && model.age() == 1 ? kAimGap : kAimSteady;
      window_aim = kind != kAimNone && ((kind == kAimGap && goal != kGoalRandom) || bank_random.chance(p_aim))
                       ? kind
                       : kAimNone;
      aim_unlock = bank_random.chance(0.5);
      aim_below = bank_random.range(0, 1);
    }
    const bool last_word = (open.words + 1) % (1 << cfg.lock_win) == 0;
    if (!rst && window_aim == kAimError) {
      const int64_t edge = (aim_unlock ? open.unlock + word.unlock : open.lock + word.lock) * kLanes;
      const int64_t sum = last_word ? ceil_div(edge, 16) - aim_below - int64_t(open.error)
                                    : (aim_unlock ? word.unlock : word.lock) * kLanes / 16;
      if (sum >= 0 && sum <= 65535) in.err_sum = int(sum);
    } else if (!rst && window_aim != kAimNone) {
      const int64_t bound = (open.ted_limit + word.ted) * kLanes;
      const int64_t low = (int64_t(1) << cfg.lock_win) - bound;
      // the gap holds the sums 16 T from -bound up to low, which only the 2^w term keeps from steady
      const int64_t total = window_aim == kAimGap      ? floor_div(low - 1, 16)
                            : window_aim == kAimSteady ? ceil_div(low, 16)
                                                       : ceil_div(bound, 16) - aim_below;
      const int64_t lean = word.ted * kLanes / 16;
      const int64_t sum = last_word ? total - open.timing : window_aim == kAimTop ? lean : -lean;
      if (sum >= -ted_max - 1 && sum <= ted_max) {
        in.ted = int(sum);
        in.ted_update = true;
      }
    }

    drive(dut.get(), in, cfg, rst);
    dut->clk = 1;
    dut->eval();

    const int before = model.state;
    if (rst) {
      model.reset();
      held_before = false;
      ready_before = false;
    } else {
      const Events events = model.step(in, cfg);
      if (events.timeout) ++timeouts[before];
      if (events.entered) ++entries[model.state];
      lock_losses += events.lock_loss;
      signal_losses += events.signal_loss;
      valid_signal_losses += events.signal_loss && before == kValid;
      boundaries += events.boundary;
      phase_locks += events.phase_found;
      spoiled += events.spoiled;
      held += events.held;
      stale_done += events.stale_done;
      const bool adapt_exit = before == kAdapt && model.state == kDetect;
      adapt_exits += adapt_exit;
      blind_held += events.blind_held;
      blind_releases += adapt_exit && held_before;
      blind_timeouts += events.timeout && events.blind_held;
      held_before = events.blind_held;
      ready_held += events.ready_held;
      ready_releases += adapt_exit && ready_before;
      ready_before = events.ready_held;
      fine_exits += goal == kGoalFine && before == kAdapt && model.state == kDetect;
      fine_valid += goal == kGoalFine && before == kValid && model.state == kValid && err_mode == 5;
      mixed += events.mixed;
      mixed_gain += events.mixed && events.window.high_scale >= 3 * events.window.low_scale;
      rounding += events.rounding;
      rounding_inner += events.rounding_inner;
      odd_windows += events.judged && events.window.words != 1 << cfg.lock_win;
      if (trace && events.entered) std::printf("stage cycle=%d from=%d to=%d\n", t, before, model.state);
      if (trace && events.judged) {
        const Window& w = events.window;
        std::printf(
            "window cycle=%d stage=%d words=%d S=%llu T=%lld Lw=%lld Uw=%lld Pw=%lld update=%d banks=%d scales=%d..%d "
            "found=%d lost=%d steady=%d newest=%d/%d/%d\n",
            t, before, w.words, (unsigned long long)w.error, (long long)w.timing, (long long)w.lock,
            (long long)w.unlock, (long long)w.ted_limit, w.update, w.banks, w.low_scale, w.high_scale,
            events.verdict.found, events.verdict.lost, events.verdict.steady, events.newest.found,
            events.newest.lost, events.newest.steady);
      }
    }
    model.present(in, cfg);

    const int s = model.state;
    auto check = [&](const char* name, long expected, long seen) {
      if (expected != seen) report.fail(t, name, -1, expected, seen);
    };
    check("m_state", s, dut->m_state);
    check("en_cal", s >= kCal, dut->en_cal);
    check("en_cdr", s >= kFreqAcq, dut->en_cdr);
    check("cdr_track", s >= kPhaseLock, dut->cdr_track);
    check("en_skew", s >= kPhaseLock, dut->en_skew);
    check("en_adapt", s >= kAdapt, dut->en_adapt);
    check("adapt_track", s >= kDetect, dut->adapt_track);
    check("en_det", s >= kDetect, dut->en_det);
    check("link_up", s == kValid, dut->link_up);
    check("hold", model.hold, dut->hold);
    check("restart", model.restart, dut->restart);
    check("lock_loss", model.lock_loss, dut->lock_loss);
    check("timeout_count", model.timeout_count, dut->timeout_count);
    check("relock_count", model.relock_count, dut->relock_count);

    dut->clk = 0;
    dut->eval();
  }

  for (int s = kCal; s < kStages; ++s) report.require(entries[s] >= 3, "every stage entered three times");
  for (int s = kCal; s <= kDetect; ++s) report.require(timeouts[s] >= 1, "a timeout in every timed stage");
  report.require(lock_losses >= 2, "two lock losses");
  report.require(signal_losses >= 5 && valid_signal_losses >= 1, "signal losses, one in data valid");
  report.require(boundaries >= 1, "a window mean on a threshold");
  report.require(resets >= 2, "two resets");
  report.require(phase_locks >= 3 && spoiled >= 1, "phase locks, and a window spoiled by a word without update");
  report.require(held >= 1, "a window over the lock-loss threshold in data valid kept by a word without update");
  report.require(fine_exits >= 1 && fine_valid >= 20, "window means just below a threshold, in adaptation and data valid");
  report.require(scale_changes >= 10, "ten changes of the signal scale in traffic");
  report.require(versions >= 20 && gain_writes[0] >= 2 && gain_writes[1] >= 2 && threshold_commits >= 5,
                 "20 version changes, gain writes of 0.25 and 4, and five threshold commits in traffic");
  report.require(window_commits >= 3 && odd_windows >= 1,
                 "three window lengths committed in traffic, one window ended at a multiple of a new length");
  report.require(mixed >= 3 && mixed_gain >= 1,
                 "three windows of both banks that the thresholds of the last word alone would judge otherwise, one "
                 "across a gain write");
  report.require(rounding >= 3 && rounding_inner >= 1,
                 "three phase-lock windows that the 2^w term of the lower detector bound keeps from steady, one above "
                 "-Pw x LANES");
  report.require(stale_done >= 1, "cal_done high in the cycle of a restart, with the minimum time met");
  report.require(adapt_exits >= 5, "five adaptation exits");
  report.require(blind_held >= 20 && blind_releases >= 3,
                 "20 adaptation cycles held by adapt_blind alone, and three exits as it falls");
  report.require(ready_held >= 20 && ready_releases >= 3,
                 "20 adaptation cycles held by hold_ready alone, and three exits as it rises");
  std::printf(
      "PASS arx_seq lanes=%d seed=%u cycles=%d valid_entries=%d timeouts=%d/%d/%d/%d/%d lock_losses=%d "
      "signal_losses=%d boundaries=%d phase_locks=%d spoiled=%d held=%d fine=%d/%d configs=%d scale_changes=%d "
      "resets=%d stale_done=%d adapt_exits=%d blind=%d/%d/%d ready=%d/%d versions=%d gain_writes=%d/%d threshold_commits=%d "
      "mixed=%d/%d rounding=%d/%d window_commits=%d/%d\n",
      kLanes, options.seed, cycles, entries[kValid], timeouts[kCal], timeouts[kFreqAcq], timeouts[kPhaseLock],
      timeouts[kAdapt], timeouts[kDetect], lock_losses, signal_losses, boundaries, phase_locks, spoiled, held, fine_exits,
      fine_valid, configs, scale_changes, resets, stale_done, adapt_exits, blind_held, blind_releases, blind_timeouts,
      ready_held, ready_releases, versions, gain_writes[0], gain_writes[1], threshold_commits, mixed, mixed_gain, rounding, rounding_inner,
      window_commits, odd_windows);
  dut->final();
  return 0;
}
