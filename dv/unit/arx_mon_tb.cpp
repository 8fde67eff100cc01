#include <algorithm>
#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "Varx_mon.h"
#include "arx_mon_model.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kBits = 2 * kLanes;
constexpr int kSlices = 36;
constexpr int kYW = 10;
constexpr int kErrW = 8;
constexpr int kSymW = 2;
constexpr int kCountW = 9;
constexpr int kOuterW = 9;
constexpr int kIngressToData = 35;
constexpr int kFinalToData = 24;
constexpr int kCountLatency = 2;
constexpr int kClearCycles = 256;
constexpr int kGuardLevel = 2;
constexpr int kGuardBin = 7;
// delivered words stay invalid this long after a reset, so that the counters' delay lines refill
constexpr int kValidHold = 40;
// a read's answer is accepted one to three edges after the edge that samples its request, because
// the answer's two or three cycles can be counted from the request cycle or from that edge
constexpr int kReadFirst = 1;
constexpr int kReadLast = 3;
// windows of the SNR draw check: lane a at error 1 and lane b at error 17, so a window sum of
// n_a + 289 n_b decodes while n_a <= 256
constexpr int kSnrWindowLog = 8;
constexpr int kSnrLaneB = 17;
constexpr int kSnrTries = 24;
// histogram draw check, updates every other cycle, so about 32 draws per lane
constexpr int kHistDrawCycles = 64 * kLanes;

int slice_of(int lane) { return ((lane - 4) % kSlices + kSlices) % kSlices; }

int hist_bin_of_lane(int lane) { return 8 + 3 * (lane / 4); }
int hist_level_of_lane(int lane) { return lane % 4; }

// a word at the final slicer, y presented two edges before its decisions and errors
struct Final {
  std::vector<int16_t> y = std::vector<int16_t>(kLanes, 0);
  std::vector<uint8_t> dec = std::vector<uint8_t>(kLanes, 0);
  std::vector<int16_t> err = std::vector<int16_t>(kLanes, 0);
  bool valid = false;
  bool distinct = false;
};

enum class FinalMode { equal, distinct, snr_pairs };

struct Drive {
  bool rst_n = true;
  std::vector<uint8_t> data = std::vector<uint8_t>(kLanes, 0);
  bool valid = false;
  int sat = 0;
  int disagree = 0;
  int outer = 96;
  bool bit_swap = false;
  int prbs_sel = 2;
  bool freeze = false;
  int snr_window = 16;
  int pe_thr = 32;
  int sat_thr = 0;
  bool clear_counters = false;
  bool clear_hist = false;
  bool read = false;
  int read_level = 0;
  int read_bin = 0;
};

struct Read {
  long edge = 0;
  int level = 0;
  int bin = 0;
  bool any = false;
  bool after_reset = false;
  std::array<bool, 2> exact{};
  std::array<uint64_t, 2> low{};
  std::array<uint64_t, 2> high{};
  uint32_t value = 0;
};

struct Coverage {
  int resets = 0;
  int clears = 0;
  int hist_clears = 0;
  int reads = 0;
  int exact_reads = 0;
  int nonzero_reads = 0;
  int guard_reads = 0;
  int reset_reads = 0;
  std::array<int, 4> read_delay{};
  int words = 0;
  int counted_flags = 0;
  int locks = 0;
  int unlocks = 0;
  int exact_windows = 0;
  int bound_windows = 0;
  int window_changes = 0;
  int sat_events = 0;
  int sat_quiet = 0;
  int pe_partial = 0;
  int pe_full = 0;
  int outer_changes = 0;
  int swap_words = 0;
  std::array<int, 4> select_words{};
};

class Bench {
 public:
  Bench(VerilatedContext* context, const bench::Options& options)
      : dut_(std::make_unique<Varx_mon>(context)),
        report_{"arx_mon", kLanes, options.seed},
        random_(options.seed * 7919u + 17u) {
    dut_->clk = 0;
    dut_->eval();
    for (auto& f : finals_) f = Final();
  }

  const bench::Report& report() const { return report_; }
  bench::Random& random() { return random_; }
  Coverage& coverage() { return cov_; }
  Varx_mon& dut() { return *dut_; }
  long now() const { return t_; }
  const mon::PrbsChecker& checker() const { return checker_; }

  FinalMode mode = FinalMode::equal;
  bool exact_errors = true;
  double final_valid = 1.0;
  std::array<int, 8> favourite{};
  std::array<int, 2> snr_pair{-1, -1};

  void add_guard(long first, long last) { guards_.push_back({first, last}); }

  bool guarded(long k) const {
    for (const auto& g : guards_)
      if (k >= g[0] && k <= g[1]) return true;
    return false;
  }

  void plan_reset(long first, long length) { resets_.push_back({first, first + length - 1}); }

  bool reset_at(long k) const {
    for (const auto& r : resets_)
      if (k >= r[0] && k <= r[1]) return true;
    return false;
  }

  long release_before(long k) const {
    long release = -1;
    for (const auto& r : resets_)
      if (r[1] + 1 <= k) release = std::max(release, r[1] + 1);
    return release;
  }

  // window of the SNR check that an edge belongs to, -1 before the check is aligned
  long snr_window_of(long k) const {
    if (!snr_aligned_ || window_log_ != kSnrWindowLog || k < snr_origin_) return -1;
    return snr_closed_ + ((k - snr_origin_) >> kSnrWindowLog);
  }
  bool snr_window_starts(long k) const {
    return snr_aligned_ && window_log_ == kSnrWindowLog && k >= snr_origin_ &&
           ((k - snr_origin_) & ((1 << kSnrWindowLog) - 1)) == 0;
  }
  long snr_closed() const { return snr_closed_; }
  bool snr_aligned() const { return snr_aligned_ && window_log_ == kSnrWindowLog; }

  void step(Drive& d);

  // whether a word presented now can be delivered valid
  bool deliverable(bool rst_n) const {
    const long t = t_;
    const bool final_valid_then = t >= kFinalToData && dec_valid_[t - kFinalToData];
    const long release = release_before(t);
    const bool held = release >= 0 && t - release < kValidHold;
    return final_valid_then && rst_n && !held;
  }
  int select_before() const { return prbs_select_port_.empty() ? 2 : prbs_select_port_.back(); }

  // sum of the last SNR window seen and the edge at which it closed
  uint32_t snr_seen = 0;
  long snr_seen_edge = -1;

  mon::Histogram hist;
  std::vector<Read> answered;

 private:
  Final make_final(long k);
  void drive_ports(const Drive& d, const Final& y_word, const Final& dec_word);
  void model_edge(const Drive& d, const Final& word);
  void check_counters();
  void check_snr(const Final& word);
  void check_hist(const Drive& d, const Final& word);

  std::unique_ptr<Varx_mon> dut_;
  bench::Report report_;
  bench::Random random_;
  Coverage cov_;
  long t_ = 0;

  std::array<Final, 4> finals_;
  std::vector<std::array<long, 2>> guards_;
  std::vector<std::array<long, 2>> resets_;

  // per edge history
  std::vector<bool> rst_;
  std::vector<bool> valid_;
  std::vector<int> sat_;
  std::vector<int> disagree_;
  std::vector<int> pe_;
  std::vector<int> prbs_add_;
  std::vector<bool> lock_after_;
  std::vector<int> sat_thr_;
  std::vector<bool> freeze_;
  std::vector<int> window_port_;
  std::vector<bool> dec_valid_;
  std::vector<int> prbs_select_port_;

  mon::PrbsChecker checker_;
  int limit_ = 0;
  bool limit_known_ = false;

  uint64_t words_ = 0, prbs_err_ = 0, sat_count_ = 0, disagree_count_ = 0, pe_count_ = 0;

  // SNR windows, one sample per valid final word
  std::vector<uint64_t> low_sum_{0};
  std::vector<uint64_t> high_sum_{0};
  std::vector<long> sample_edge_;
  std::vector<long> sample_at_edge_;
  int window_log_ = -1;
  bool snr_aligned_ = false;
  long snr_end_ = -1;
  // first edge of the next window and windows closed, while every edge gives a sample
  long snr_origin_ = -1;
  long snr_closed_ = 0;
  long snr_epoch_first_ = 0;
  long snr_epoch_edge_ = -1;
  bool old_aligned_ = false;
  long old_end_ = -1;
  int old_log_ = 0;
  uint32_t snr_prev_ = 0;
  bool snr_prev_known_ = false;

  // histogram epochs, each from the start of a clear
  long clear_start_ = -1000;
  mon::Histogram old_hist_;
  std::vector<Read> reads_;
  long last_read_answer_ = -100;
  long read_drop_until_ = -1;
};

Final Bench::make_final(long k) {
  Final f;
  const bool in_reset = reset_at(k);
  const long release = release_before(k);
  const bool settling = release >= 0 && k - release < 2 + (release % 19);
  const bool guard = guarded(k);
  f.valid = !in_reset && !settling && (guard || random_.chance(final_valid));

  // errors
  if (mode == FinalMode::snr_pairs) {
    const long window = snr_window_of(k);
    for (int n = 0; n < kLanes; ++n) f.err[n] = 0;
    if (window >= 0 && snr_pair[0] != -2) {
      if (snr_pair[0] >= 0) f.err[snr_pair[0]] = random_.chance(0.5) ? 1 : -1;
      if (snr_pair[1] >= 0) f.err[snr_pair[1]] = random_.chance(0.5) ? kSnrLaneB : -kSnrLaneB;
    } else {
      const int magnitude = random_.range(1, 127);
      for (int n = 0; n < kLanes; ++n) f.err[n] = int16_t(random_.chance(0.5) ? magnitude : -magnitude);
    }
  } else if (exact_errors) {
    const int pick = random_.range(0, 9);
    const int magnitude = pick == 0 ? 0 : pick == 1 ? 128 : pick == 2 ? limit_ : random_.range(0, 128);
    for (int n = 0; n < kLanes; ++n) {
      const int m = std::min(magnitude, 128);
      f.err[n] = int16_t(m == 128 ? -128 : random_.chance(0.5) ? m : -m);
    }
  } else {
    for (int n = 0; n < kLanes; ++n) {
      const int pick = random_.range(0, 9);
      int e = pick == 0 ? -128 : pick == 1 ? 127 : pick < 5 ? limit_ + random_.range(-2, 1) : random_.range(-128, 127);
      e = std::max(-128, std::min(127, e));
      if (random_.chance(0.5) && e != -128) e = -e;
      f.err[n] = int16_t(std::max(-128, std::min(127, e)));
    }
  }

  // samples and decisions
  if (mode == FinalMode::distinct) {
    f.distinct = true;
    for (int n = 0; n < kLanes; ++n) {
      f.dec[n] = uint8_t(hist_level_of_lane(n));
      f.y[n] = int16_t(4 * (hist_bin_of_lane(n) - 128) + random_.range(0, 3));
    }
    return f;
  }
  int level = kGuardLevel, bin = kGuardBin;
  if (!guard) {
    do {
      bin = random_.chance(0.6) ? favourite[random_.range(0, 7)] : random_.range(0, 255);
      level = random_.range(0, 3);
    } while (level == kGuardLevel && bin == kGuardBin);
  }
  const int y = 4 * (bin - 128) + random_.range(0, 3);
  for (int n = 0; n < kLanes; ++n) {
    f.dec[n] = uint8_t(level);
    f.y[n] = int16_t(y);
  }
  return f;
}

void Bench::drive_ports(const Drive& d, const Final& y_word, const Final& dec_word) {
  auto& m = *dut_;
  m.rst_n = d.rst_n;
  for (int n = 0; n < kLanes; ++n) bench::put(m.s_data, n, kSymW, d.data[n]);
  m.s_valid = d.valid;
  for (int n = 0; n < kLanes; ++n) bench::put(m.s_y, n, kYW, y_word.y[n]);
  m.s_y_valid = y_word.valid;
  for (int n = 0; n < kLanes; ++n) {
    bench::put(m.s_dec, n, kSymW, dec_word.dec[n]);
    bench::put(m.s_err, n, kErrW, dec_word.err[n]);
  }
  m.s_dec_valid = dec_word.valid;
  m.s_sat_count = uint16_t(d.sat);
  m.s_disagree = uint16_t(d.disagree);
  m.s_outer = uint16_t(d.outer);
  m.cfg_bit_swap = d.bit_swap;
  m.cfg_prbs_sel = uint8_t(d.prbs_sel);
  m.cfg_hist_freeze = d.freeze;
  m.cfg_snr_window = uint8_t(d.snr_window);
  m.cfg_pe_thr = uint8_t(d.pe_thr);
  m.cfg_sat_thr = uint16_t(d.sat_thr);
  m.clear_counters = d.clear_counters;
  m.clear_hist = d.clear_hist;
  m.hist_rd_req = d.read;
  m.hist_rd_level = uint8_t(d.read_level);
  m.hist_rd_bin = uint8_t(d.read_bin);
}

void Bench::step(Drive& d) {
  const long t = t_;
  if (t == 0) {
    finals_[0] = make_final(0);
    finals_[1] = make_final(1);
  }
  finals_[(t + 2) % 4] = make_final(t + 2);
  const Final& word = finals_[t % 4];
  const Final& ahead = finals_[(t + 2) % 4];

  // the delivered word follows the final slicer's valid flag
  d.valid = d.valid && deliverable(d.rst_n);

  drive_ports(d, ahead, word);
  dut_->clk = 1;
  dut_->eval();

  model_edge(d, word);
  check_counters();
  check_snr(word);
  check_hist(d, word);

  dut_->clk = 0;
  dut_->eval();
  const auto expired = [t](const std::array<long, 2>& g) { return g[1] < t - 8; };
  guards_.erase(std::remove_if(guards_.begin(), guards_.end(), expired), guards_.end());
  ++t_;
}

void Bench::model_edge(const Drive& d, const Final& word) {
  const long t = t_;
  rst_.push_back(d.rst_n);
  valid_.push_back(d.valid);
  sat_.push_back(d.sat);
  disagree_.push_back(d.disagree);
  sat_thr_.push_back(d.sat_thr);
  freeze_.push_back(d.freeze);
  window_port_.push_back(d.snr_window);
  dec_valid_.push_back(word.valid);

  // pseudo-errors against the limit registered at the edge before
  int flags = 0;
  for (int n = 0; n < kLanes; ++n) flags += std::abs(int(word.err[n])) >= limit_;
  pe_.push_back(limit_known_ ? flags : -1);
  if (flags > 0 && flags < kLanes) ++cov_.pe_partial;
  if (flags == kLanes) ++cov_.pe_full;
  limit_ = std::min((d.pe_thr * d.outer) >> 7, 255);
  limit_known_ = true;

  // PRBS checker, its pattern one register behind the port
  int add = 0;
  bool lock = false;
  if (!d.rst_n) {
    checker_.reset();
  } else if (!d.valid) {
    if (checker_.locked()) ++cov_.unlocks;
    checker_.unlock();
  } else {
    const int select = t >= 1 ? prbs_select_port_[t - 1] : d.prbs_sel;
    std::vector<uint8_t> bits;
    mon::word_to_stream(d.data, d.bit_swap, bits);
    const bool known = checker_.history_known();
    const bool was_locked = checker_.locked();
    const mon::PrbsChecker::Word w = checker_.take(bits, select);
    if (!known && w.defined_flags == 0)
      report_.fail(t, "stimulus: first word after reset without a defined flag", -1, 1, 0);
    add = w.counted ? w.flags : 0;
    lock = checker_.locked();
    if (lock && !was_locked) ++cov_.locks;
    if (!lock && was_locked) ++cov_.unlocks;
    cov_.counted_flags += add;
    ++cov_.words;
    cov_.swap_words += d.bit_swap;
    ++cov_.select_words[select];
  }
  prbs_add_.push_back(add);
  lock_after_.push_back(lock);
  prbs_select_port_.push_back(d.prbs_sel);

  // counters, which add the figures of the word sampled two edges before
  if (!d.rst_n || d.clear_counters) {
    words_ = prbs_err_ = sat_count_ = disagree_count_ = pe_count_ = 0;
    if (d.rst_n) ++cov_.clears;
  } else if (t >= kCountLatency && valid_[t - kCountLatency] && rst_[t - 1]) {
    const long w = t - kCountLatency;
    if (w < kIngressToData || w < kFinalToData)
      report_.fail(t, "stimulus: a word counted before its figures", -1, 0, 1);
    const int pe = pe_[w - kFinalToData];
    if (pe < 0) report_.fail(t, "stimulus: pseudo-errors of a word before the first limit", -1, 0, 1);
    words_ = mon::saturating_add(words_, 1);
    prbs_err_ = mon::saturating_add(prbs_err_, prbs_add_[w]);
    sat_count_ = mon::saturating_add(sat_count_, sat_[w - kIngressToData]);
    disagree_count_ = mon::saturating_add(disagree_count_, disagree_[w]);
    pe_count_ = mon::saturating_add(pe_count_, pe);
  }
}

void Bench::check_counters() {
  const long t = t_;
  auto& m = *dut_;
  if (m.m_word_count != words_) report_.fail(t, "m_word_count", -1, long(words_), long(m.m_word_count));
  if (m.m_prbs_err_count != prbs_err_)
    report_.fail(t, "m_prbs_err_count", -1, long(prbs_err_), long(m.m_prbs_err_count));
  if (m.m_sat_count != sat_count_) report_.fail(t, "m_sat_count", -1, long(sat_count_), long(m.m_sat_count));
  if (m.m_disagree_count != disagree_count_)
    report_.fail(t, "m_disagree_count", -1, long(disagree_count_), long(m.m_disagree_count));
  if (m.m_pe_count != pe_count_) report_.fail(t, "m_pe_count", -1, long(pe_count_), long(m.m_pe_count));

  const bool lock = rst_[t] && t >= 1 && lock_after_[t - 1];
  if (bool(m.m_prbs_lock) != lock) report_.fail(t, "m_prbs_lock", -1, lock, m.m_prbs_lock);

  if (t >= 1 && rst_[t] && rst_[t - 1]) {
    const bool event = sat_[t] > sat_thr_[t - 1];
    if (bool(m.m_sat_event) != event) report_.fail(t, "m_sat_event", -1, event, m.m_sat_event);
    cov_.sat_events += event;
    cov_.sat_quiet += !event && sat_[t] > 0;
  }
}

void Bench::check_snr(const Final& word) {
  const long t = t_;
  const uint32_t seen = dut_->m_snr_sum;
  sample_at_edge_.push_back(-1);

  if (!rst_[t]) {
    snr_aligned_ = false;
    old_aligned_ = false;
    snr_epoch_first_ = long(sample_edge_.size());
    snr_epoch_edge_ = t;
    window_log_ = -1;
    snr_prev_ = seen;
    snr_prev_known_ = true;
    return;
  }

  // the window length in use is one register behind the port
  const int log = t >= 1 ? window_port_[t - 1] : window_port_[t];
  if (log != window_log_) {
    if (window_log_ >= 0) ++cov_.window_changes;
    old_aligned_ = snr_aligned_;
    old_end_ = snr_end_;
    old_log_ = window_log_;
    snr_aligned_ = false;
    snr_epoch_first_ = long(sample_edge_.size());
    snr_epoch_edge_ = t;
    window_log_ = log;
  }

  if (word.valid) {
    uint64_t low = UINT64_MAX, high = 0;
    for (int n = 0; n < kLanes; ++n) {
      const uint64_t square = uint64_t(int64_t(word.err[n]) * word.err[n]);
      low = std::min(low, square);
      high = std::max(high, square);
    }
    sample_at_edge_[t] = long(sample_edge_.size());
    sample_edge_.push_back(t);
    low_sum_.push_back(low_sum_.back() + low);
    high_sum_.push_back(high_sum_.back() + high);
  }

  const bool steady = t >= 2 && rst_[t - 1] && rst_[t - 2];
  const bool changed = snr_prev_known_ && seen != snr_prev_;
  snr_prev_ = seen;
  snr_prev_known_ = true;
  if (!steady) return;

  const long last = sample_at_edge_[t - 2];
  auto in_bound = [&](long end, int window) {
    const long first = end - (long(1) << window) + 1;
    const uint64_t low = std::min(low_sum_[end + 1] - low_sum_[first], mon::kCountMax);
    const uint64_t high = std::min(high_sum_[end + 1] - high_sum_[first], mon::kCountMax);
    if (seen < low) report_.fail(t, "m_snr_sum below the least sum of its window", -1, long(low), long(seen));
    if (seen > high) report_.fail(t, "m_snr_sum above the largest sum of its window", -1, long(high), long(seen));
    if (low == high && low > 0)
      ++cov_.exact_windows;
    else
      ++cov_.bound_windows;
    snr_seen = seen;
    snr_seen_edge = t;
  };

  if (snr_aligned_) {
    const long due = snr_end_ + (long(1) << window_log_);
    if (last >= 0 && last == due) {
      in_bound(last, window_log_);
      snr_end_ = last;
      snr_origin_ = t - 1;
      ++snr_closed_;
    } else if (changed) {
      report_.fail(t, "m_snr_sum changed between window ends", -1, long(snr_prev_), long(seen));
    }
    return;
  }

  const long epoch_samples = long(sample_edge_.size()) - snr_epoch_first_;
  if (changed) {
    if (last < 0) report_.fail(t, "m_snr_sum changed without a sample two edges before", -1, 0, long(seen));
    const long first = last - (long(1) << window_log_) + 1;
    if (first >= snr_epoch_first_ - 2 && first >= 0) {
      in_bound(last, window_log_);
      snr_aligned_ = true;
      snr_end_ = last;
      snr_origin_ = t - 1;
      ++snr_closed_;
      return;
    }
    if (old_aligned_ && old_log_ >= 0 && t - snr_epoch_edge_ <= 4 && last == old_end_ + (long(1) << old_log_)) {
      in_bound(last, old_log_);
      old_end_ = last;
      return;
    }
    report_.fail(t, "m_snr_sum window reaching before its start", -1, snr_epoch_first_, first);
  }
  if (epoch_samples > (long(1) << window_log_) + 4)
    report_.fail(t, "m_snr_sum no window closed", -1, long(1) << window_log_, epoch_samples);
}

void Bench::check_hist(const Drive& d, const Final& word) {
  const long t = t_;
  auto& m = *dut_;

  // epochs
  if (!d.rst_n) {
    if (t >= 1 && rst_[t - 1]) {
      old_hist_ = hist;
      ++cov_.resets;
    }
    hist.clear(true);
    clear_start_ = t + 1;
    if (!reads_.empty()) read_drop_until_ = t + kReadLast + 1;
    reads_.clear();
    return;
  }
  if (d.clear_hist) {
    old_hist_ = hist;
    hist.clear(true);
    clear_start_ = t;
    ++cov_.hist_clears;
  }

  // update slots under both phases
  const bool frozen = t >= 1 && freeze_[t - 1];
  const bool clearing = t < clear_start_ + kClearCycles;
  for (int p = 0; p < 2; ++p) {
    if (t % 2 != p) continue;
    auto& phase = hist.phase[p];
    if (guarded(t)) {
      ++phase.uncertain;
    } else if (!clearing && !frozen && word.valid) {
      ++phase.updates;
      if (word.distinct)
        hist.defined = false;
      else
        ++phase.count[mon::Histogram::index(word.dec[0], mon::bin_of(word.y[0]))];
    }
  }

  // requests
  if (d.read) {
    Read r;
    r.edge = t;
    r.level = d.read_level;
    r.bin = d.read_bin;
    const int index = mon::Histogram::index(r.level, r.bin);
    const bool guard_bin = r.level == kGuardLevel && r.bin == kGuardBin;
    auto expect = [&](const mon::Histogram& h) {
      for (int p = 0; p < 2; ++p) {
        const auto& phase = h.phase[p];
        r.exact[p] = !guard_bin;
        const uint64_t count = phase.count[index];
        r.low[p] = guard_bin ? (count > h.reads ? count - h.reads : 0) : count;
        r.high[p] = guard_bin ? count + phase.uncertain : count;
      }
    };
    if (t == clear_start_ && !d.clear_hist) {
      // a bin that the clear has not reached yet keeps its count
      r.after_reset = true;
      r.any = !old_hist_.defined;
      expect(old_hist_);
      ++cov_.reset_reads;
    } else if (clearing && t > clear_start_) {
      report_.fail(t, "stimulus: histogram read during a clear", -1, 0, 1);
    } else if (!hist.defined) {
      r.any = true;
    } else {
      expect(hist);
      cov_.guard_reads += guard_bin;
    }
    if (!clearing && !frozen) ++hist.reads;
    reads_.push_back(r);
    ++cov_.reads;
  }

  // answers
  if (m.hist_rd_valid) {
    if (reads_.empty()) {
      if (t <= read_drop_until_) return;
      report_.fail(t, "hist_rd_valid without a request", -1, 0, 1);
    }
    Read r = reads_.front();
    reads_.erase(reads_.begin());
    const long delay = t - r.edge;
    if (delay < kReadFirst || delay > kReadLast) report_.fail(t, "hist_rd_valid delay", -1, kReadLast, delay);
    ++cov_.read_delay[delay];
    if (t - last_read_answer_ < 1) report_.fail(t, "hist_rd_valid twice", -1, 1, 0);
    last_read_answer_ = t;
    const uint64_t seen = m.hist_rd_data;
    r.value = uint32_t(seen);
    cov_.nonzero_reads += seen != 0;
    if (r.any) {
    } else if (r.after_reset) {
      bool match = seen == 0;
      for (int p = 0; p < 2; ++p)
        match = match || (old_hist_.phase[p].alive && seen >= r.low[p] && seen <= r.high[p]);
      if (!match) report_.fail(t, "hist_rd_data of the first cycle after reset", r.bin, 0, long(seen));
    } else {
      bool match = false;
      long expected = -1;
      for (int p = 0; p < 2; ++p) {
        auto& phase = hist.phase[p];
        if (!phase.alive) continue;
        if (expected < 0) expected = long(r.low[p]);
        const bool fits = seen >= r.low[p] && seen <= r.high[p];
        if (r.exact[p] && !fits) phase.alive = false;
        match = match || fits;
      }
      if (!match) report_.fail(t, "hist_rd_data level " + std::to_string(r.level), r.bin, expected, long(seen));
      cov_.exact_reads += r.exact[0];
    }
    answered.push_back(r);
  }
  if (!reads_.empty() && t - reads_.front().edge > kReadLast)
    report_.fail(t, "hist_rd_valid missing", reads_.front().bin, 1, 0);
}

// transmitted words, PRBS of the selected pattern in the chosen bit order, with injected bit errors
class Traffic {
 public:
  explicit Traffic(Bench& bench) : bench_(bench) { source_.seed(0x5A5A5A5Aull + bench.random().range(1, 1 << 30)); }

  int select = 2;
  bool swap = false;

  void pattern(int prbs_select) {
    select = prbs_select;
    source_.select(prbs_select);
  }

  // a stream position from the start, the end and the reach-back of the word
  int position() {
    const mon::Taps taps = mon::taps_of(select);
    const int choices[] = {0, 1, taps.j - 1, taps.k - 1, taps.k, kBits - taps.k - 1, kBits - 2, kBits - 1};
    return bench_.random().chance(0.7) ? choices[bench_.random().range(0, 7)] : bench_.random().range(0, kBits - 1);
  }

  void clean(Drive& d) { word(d, std::vector<int>()); }

  void word(Drive& d, const std::vector<int>& errors) {
    std::vector<uint8_t> bits(kBits);
    for (auto& b : bits) b = source_.next();
    for (int e : errors) bits[e] ^= 1;
    mon::stream_to_word(bits, swap, d.data);
  }

  // random symbols, with a defined flag when the checker has no previous word
  void garbage(Drive& d) {
    std::vector<uint8_t> bits;
    do {
      for (auto& s : d.data) s = uint8_t(bench_.random().range(0, 3));
      mon::word_to_stream(d.data, d.bit_swap, bits);
    } while (bench_.checker().flags(bits, bench_.select_before()).defined_flags == 0);
  }

 private:
  Bench& bench_;
  mon::PrbsSource source_;
};

struct Schedule {
  std::vector<bool> rst_n;
  std::vector<bool> read;
  std::vector<bool> freeze;
  std::vector<bool> clear_hist;
  std::vector<bool> clear_counters;
  std::vector<long> releases;
};

// resets with long gaps, so that SNR windows close between them, and the histogram events around them
Schedule plan(Bench& bench, int cycles) {
  auto& random = bench.random();
  Schedule s;
  const int size = cycles + 8;
  s.rst_n.assign(size, true);
  s.read.assign(size, false);
  s.freeze.assign(size, false);
  s.clear_hist.assign(size, false);
  s.clear_counters.assign(size, false);
  std::vector<bool> busy(size, false);
  auto mark = [&](long first, long last) {
    for (long k = std::max(0L, first); k <= std::min(long(size) - 1, last); ++k) busy[k] = true;
  };

  std::vector<std::array<long, 2>> pulses = {{0, 4}};
  for (long t = 4 + random.range(300, 700); t < cycles - 400; t += random.range(420, 900))
    pulses.push_back({t, random.range(1, 6)});
  for (const auto& p : pulses) {
    bench.plan_reset(p[0], p[1]);
    // an update in flight at the reset edge may or may not be written
    if (p[0] > 0) bench.add_guard(p[0] - 12, p[0] + 1);
    for (long k = p[0]; k < p[0] + p[1]; ++k) s.rst_n[k] = false;
    s.releases.push_back(p[0] + p[1]);
  }
  for (long r : s.releases) {
    s.read[r] = true;
    s.clear_counters[r] = true;
    bench.add_guard(r + kClearCycles - 8, r + kClearCycles + 12);
    mark(r - 30, r + kClearCycles + 20);
  }
  for (long t = 0; t < size; ++t)
    if (!s.rst_n[t]) mark(t - 12, t);

  // clears of the histograms, at least one, each ending before the next reset
  auto free_from = [&](long t) {
    for (long k = t; k < std::min(long(size), t + kClearCycles + 40); ++k)
      if (busy[k]) return false;
    return true;
  };
  auto clear_at = [&](long t) {
    s.clear_hist[t] = true;
    bench.add_guard(t + kClearCycles - 8, t + kClearCycles + 12);
    mark(t - 12, t + kClearCycles + 20);
  };
  int clears = 0;
  for (long t = 0; t < cycles - 300; ++t)
    if (free_from(t) && random.chance(1.0 / 900)) {
      clear_at(t);
      ++clears;
      t += kClearCycles + 20;
    }
  for (long t = 0; t < cycles - 300 && clears == 0; ++t)
    if (free_from(t)) {
      clear_at(t);
      ++clears;
    }

  // freeze periods
  bool frozen = false;
  for (long t = 0; t < size; ++t) {
    if (!busy[t] && random.chance(frozen ? 1.0 / 60 : 1.0 / 400)) {
      frozen = !frozen;
      bench.add_guard(t - 4, t + 6);
    }
    s.freeze[t] = frozen;
  }

  // reads away from the clears, one at a time
  long last = -100;
  for (long t = 8; t < cycles - 8; ++t)
    if (!busy[t] && t - last > 12 && random.chance(1.0 / 40)) {
      s.read[t] = true;
      bench.add_guard(t - 6, t + 6);
      last = t;
    }
  for (long t = 0; t < cycles; ++t)
    if (random.chance(1.0 / 250)) s.clear_counters[t] = true;
  return s;
}

void pick_read(Bench& bench, Drive& d) {
  auto& random = bench.random();
  d.read = true;
  const int pick = random.range(0, 9);
  d.read_level = random.range(0, 3);
  if (pick < 2) {
    d.read_level = kGuardLevel;
    d.read_bin = kGuardBin;
  } else if (pick < 8) {
    d.read_bin = bench.favourite[random.range(0, 7)];
  } else {
    d.read_bin = random.range(0, 255);
  }
  if (d.read_level == kGuardLevel && d.read_bin == kGuardBin && pick >= 2) d.read_bin = kGuardBin + 1;
}

void random_phase(Bench& bench, Traffic& traffic, Drive& d, int cycles) {
  auto& random = bench.random();
  const Schedule s = plan(bench, cycles);
  bench.mode = FinalMode::equal;
  bool link = true;
  int segment = 0;
  int outer_burst = 0;
  int swap_lag = -1, select_lag = -1;
  for (int t = 0; t < cycles; ++t) {
    d.rst_n = s.rst_n[t];
    d.clear_counters = s.clear_counters[t];
    d.clear_hist = s.clear_hist[t];
    d.freeze = s.freeze[t];
    d.read = false;
    if (s.read[t]) pick_read(bench, d);

    // settings, held still around the reset edges
    const bool quiet = !s.rst_n[t] || (t >= 1 && !s.rst_n[t - 1]) || !s.rst_n[t + 1] || !s.rst_n[t + 2];
    if (!quiet) {
      if (random.chance(0.01)) d.pe_thr = random.chance(0.2) ? (random.chance(0.5) ? 0 : 255) : random.range(8, 80);
      if (random.chance(0.01) || outer_burst > 0) {
        d.outer = random.chance(0.8) ? random.range(16, 200) : random.range(16, (1 << kOuterW) - 1);
        bench.coverage().outer_changes++;
      }
      outer_burst = std::max(0, outer_burst - 1);
      if (random.chance(0.002)) outer_burst = 20;
      if (random.chance(0.005)) d.sat_thr = random.range(0, std::min(kLanes + 10, (1 << kCountW) - 1));
      if (random.chance(1.0 / 1500)) d.snr_window = random.chance(0.7) ? 8 : random.range(9, 10);
      if (random.chance(1.0 / 400)) {
        d.prbs_sel = random.range(0, 3);
        select_lag = random.range(0, 40);
      }
      if (random.chance(1.0 / 700)) {
        d.bit_swap = !d.bit_swap;
        swap_lag = random.chance(0.8) ? random.range(0, 40) : -1;
      }
    }
    if (select_lag >= 0 && select_lag-- == 0) traffic.pattern(d.prbs_sel);
    if (swap_lag >= 0 && swap_lag-- == 0) traffic.swap = d.bit_swap;

    // final words, in segments of equal or lane-varied error magnitudes
    if (--segment <= 0) {
      bench.exact_errors = !bench.exact_errors;
      const double valids[] = {1.0, 1.0, 0.97, 0.6};
      bench.final_valid = valids[random.range(0, 3)];
      segment = bench.exact_errors ? random.range(500, 1000) : random.range(100, 250);
    }

    // delivered words, with gaps of the link
    if (random.chance(link ? 1.0 / 800 : 1.0 / 30)) link = !link;
    if (random.chance(0.6))
      d.sat = 0;
    else if (random.chance(0.1))
      d.sat = kLanes;
    else if (random.chance(0.3))
      d.sat = std::max(0, std::min(kLanes, d.sat_thr + random.range(-1, 1)));
    else
      d.sat = random.range(0, kLanes);
    d.disagree = random.chance(0.5) ? 0 : random.chance(0.1) ? kLanes : random.range(0, kLanes);
    d.valid = link && bench.deliverable(d.rst_n);
    if (d.valid && !bench.checker().history_known()) {
      traffic.garbage(d);
    } else if (d.valid || random.chance(0.5)) {
      std::vector<int> errors;
      if (random.chance(0.01)) {
        traffic.garbage(d);
      } else {
        if (random.chance(0.08))
          for (int e = random.range(1, 3); e > 0; --e) errors.push_back(traffic.position());
        traffic.word(d, errors);
      }
    }
    bench.step(d);
  }
}

// a delivered word whenever the final slicer's valid flag allows it
void send(Bench& bench, Drive& d) {
  d.valid = true;
  bench.step(d);
}

struct PrbsResult {
  int cases = 0;
  int injected = 0;
  long counted = 0;
};

// lock, a clean run, isolated errors, unlock and the wrong bit order for every pattern and order
void prbs_phase(Bench& bench, Traffic& traffic, Drive& d, PrbsResult& result) {
  const auto& report = bench.report();
  auto& m = bench.dut();
  bench.mode = FinalMode::equal;
  bench.final_valid = 1.0;
  d.clear_counters = d.clear_hist = d.read = false;
  d.freeze = false;
  for (int w = 0; w < kFinalToData + 8; ++w) {
    traffic.clean(d);
    send(bench, d);
  }
  for (int select = 0; select < 4; ++select)
    for (int swap = 0; swap < 2; ++swap) {
      d.prbs_sel = select;
      d.bit_swap = swap;
      traffic.pattern(select);
      traffic.swap = swap;
      for (int w = 0; w < 40; ++w) {
        traffic.clean(d);
        send(bench, d);
      }
      if (!m.m_prbs_lock) report.fail(bench.now(), "PRBS lock after 40 clean words", select, 1, 0);

      // one error in every other word, three flags each
      const uint32_t before = m.m_prbs_err_count;
      const mon::Taps taps = mon::taps_of(select);
      const int positions[] = {0, 1, taps.j - 1, taps.k - 1, taps.k, kBits - taps.k - 1, kBits - 2, kBits - 1};
      for (int position : positions) {
        traffic.word(d, {position});
        send(bench, d);
        traffic.clean(d);
        send(bench, d);
        ++result.injected;
      }
      for (int w = 0; w < 4; ++w) {
        traffic.clean(d);
        send(bench, d);
      }
      const long delta = long(m.m_prbs_err_count) - long(before);
      result.counted += delta;
      if (delta != 3 * 8) report.fail(bench.now(), "PRBS flags of eight isolated errors", select, 24, delta);
      if (!m.m_prbs_lock) report.fail(bench.now(), "PRBS lock through isolated errors", select, 1, 0);

      // sixteen flagged words in a row unlock
      for (int w = 0; w < 16; ++w) {
        traffic.word(d, {traffic.position()});
        send(bench, d);
      }
      send(bench, d);
      if (m.m_prbs_lock) report.fail(bench.now(), "PRBS unlock after sixteen flagged words", select, 0, 1);

      // the other bit order never locks
      traffic.swap = !swap;
      bool locked = false;
      for (int w = 0; w < 40; ++w) {
        traffic.clean(d);
        send(bench, d);
        locked = locked || m.m_prbs_lock;
      }
      if (locked) report.fail(bench.now(), "PRBS lock in the wrong bit order", select, 0, 1);
      ++result.cases;
    }
}

struct DrawResult {
  std::vector<int> draws = std::vector<int>(kLanes, 0);
  long cycles = 0;
  long windows = 0;
  long first_edge = 0;
};

// two lanes with errors in every SNR window, until every lane has been drawn or has had its tries
void snr_draw_phase(Bench& bench, Traffic& traffic, Drive& d, DrawResult& result) {
  const auto& report = bench.report();
  const long start = bench.now();
  result.first_edge = start;
  bench.mode = FinalMode::snr_pairs;
  bench.final_valid = 1.0;
  d.snr_window = kSnrWindowLog;
  d.clear_counters = d.clear_hist = d.read = false;
  std::vector<int> tries(kLanes, 0);
  std::vector<std::array<int, 2>> pairs;
  // three windows of equal error magnitudes first, whose sums are exact
  bench.snr_pair = {-2, -2};
  constexpr int kExactWindows = 3;
  long next_lane = 0;
  auto pick = [&]() {
    for (int k = 0; k < kLanes; ++k) {
      const int lane = int((next_lane + k) % kLanes);
      if (result.draws[lane] == 0 && tries[lane] < kSnrTries) {
        next_lane = lane + 1;
        ++tries[lane];
        return lane;
      }
    }
    return -1;
  };
  long decoded_edge = -1;
  long assigned = -1;
  // window edges follow from the first close after every edge has carried a sample
  long anchored = -1;
  const long limit = long(kSnrTries) * kLanes / 2 * (2 << kSnrWindowLog) + 40000;
  for (long c = 0; c < limit; ++c) {
    // windows are assigned one edge ahead of the final word that is generated
    if (anchored < 0 && bench.snr_aligned() && bench.snr_seen_edge >= start + 4) anchored = bench.snr_closed();
    const long window = bench.snr_window_of(bench.now() + 2);
    if (anchored >= 0 && window >= anchored + kExactWindows && bench.snr_window_starts(bench.now() + 2) &&
        window > assigned) {
      assigned = window;
      std::array<int, 2> pair = {pick(), pick()};
      if (pair[0] < 0 && pair[1] >= 0) std::swap(pair[0], pair[1]);
      if (long(pairs.size()) <= window) pairs.resize(window + 1, {-2, -2});
      pairs[window] = pair;
      bench.snr_pair = pair;
    }
    traffic.clean(d);
    send(bench, d);

    // a window closes two edges after its last sample
    if (bench.snr_seen_edge == bench.now() - 1 && bench.snr_seen_edge != decoded_edge && bench.snr_aligned()) {
      decoded_edge = bench.snr_seen_edge;
      const long closed = bench.snr_closed() - 1;
      if (closed >= 0 && closed < long(pairs.size()) && pairs[closed][0] != -2) {
        const auto pair = pairs[closed];
        const uint32_t sum = bench.snr_seen;
        const uint32_t b_square = kSnrLaneB * kSnrLaneB;
        const uint32_t nb = sum / b_square;
        const uint32_t na = sum % b_square;
        if (na + nb > (1u << kSnrWindowLog)) report.fail(bench.now(), "SNR draws of one window", pair[0], 256, na + nb);
        if (pair[0] < 0 && na) report.fail(bench.now(), "SNR draws of a lane without error", -1, 0, na);
        if (pair[1] < 0 && nb) report.fail(bench.now(), "SNR draws of a lane without error", -1, 0, nb);
        if (pair[0] >= 0) result.draws[pair[0]] += int(na);
        if (pair[1] >= 0) result.draws[pair[1]] += int(nb);
        ++result.windows;
        bool open = false;
        for (int n = 0; n < kLanes; ++n) open = open || (result.draws[n] == 0 && tries[n] < kSnrTries);
        if (!open && pair[0] < 0 && pair[1] < 0) break;
      }
    }
  }
  result.cycles = bench.now() - start;
  bench.snr_pair = {-1, -1};
  bench.mode = FinalMode::equal;
}

// one lane, level and bin for every lane, then a read of every lane's bin
void hist_draw_phase(Bench& bench, Traffic& traffic, Drive& d, DrawResult& result, long& total, long& low,
                     long& high) {
  const auto& report = bench.report();
  const long start = bench.now();
  result.first_edge = start;
  bench.final_valid = 1.0;
  d.clear_counters = d.read = false;
  d.freeze = false;
  auto idle = [&](int cycles) {
    for (int c = 0; c < cycles; ++c) {
      traffic.clean(d);
      send(bench, d);
      d.clear_hist = false;
    }
  };
  idle(12);
  bench.mode = FinalMode::distinct;
  const long clear = bench.now() + 4;
  bench.add_guard(clear + kClearCycles - 8, clear + kClearCycles + 12);
  idle(4);
  d.clear_hist = true;
  idle(kClearCycles + kHistDrawCycles);
  const long freeze = bench.now() + 10;
  bench.add_guard(freeze - 4, freeze + 8);
  idle(10);
  d.freeze = true;
  idle(12);
  const auto phases = bench.hist.phase;
  bench.mode = FinalMode::equal;

  auto read = [&](int level, int bin) {
    d.read = true;
    d.read_level = level;
    d.read_bin = bin;
    const size_t answers = bench.answered.size();
    idle(1);
    d.read = false;
    for (int c = 0; c < kReadLast + 1 && bench.answered.size() == answers; ++c) idle(1);
    if (bench.answered.size() == answers) report.fail(bench.now(), "hist_rd_valid missing", bin, 1, 0);
    return bench.answered.back().value;
  };
  total = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    result.draws[lane] = int(read(hist_level_of_lane(lane), hist_bin_of_lane(lane)));
    total += result.draws[lane];
  }
  for (int level = 0; level < 4; ++level)
    for (int bin : {0, 1, 6, hist_bin_of_lane(kLanes - 1) + 3, 254, 255}) {
      const uint32_t value = read(level, bin);
      if (value) report.fail(bench.now(), "hist_rd_data of a bin that no lane reaches", bin, 0, value);
    }
  low = high = -1;
  bool fits = false;
  for (const auto& p : phases) {
    if (!p.alive) continue;
    if (low < 0 || long(p.updates) < low) low = long(p.updates);
    high = std::max(high, long(p.updates + p.uncertain));
    fits = fits || (total >= long(p.updates) && total <= long(p.updates + p.uncertain));
  }
  if (!fits) report.fail(bench.now(), "histogram updates of the draw phase", -1, low, total);
  result.cycles = bench.now() - start;
  d.freeze = false;
}

std::string unreached(const std::vector<int>& draws, int& count) {
  std::vector<bool> slice(kSlices, false);
  std::string lanes;
  count = 0;
  for (int n = 0; n < kLanes; ++n)
    if (draws[n] == 0) {
      ++count;
      slice[slice_of(n)] = true;
      if (count <= 40) lanes += " " + std::to_string(n);
    }
  std::string slices;
  for (int s = 0; s < kSlices; ++s)
    if (slice[s]) slices += " " + std::to_string(s);
  return "lanes" + (lanes.empty() ? std::string(" none") : lanes) + (count > 40 ? " ..." : "") + " slices" +
         (slices.empty() ? std::string(" none") : slices);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  Bench bench(context.get(), options);
  const auto& report = bench.report();
  auto& random = bench.random();

  bench.favourite = {0, 255, 128, 127, 1, 254, random.range(8, 250), random.range(8, 250)};
  Traffic traffic(bench);
  Drive d;
  d.snr_window = 8;
  random_phase(bench, traffic, d, options.cycles);
  const long random_cycles = bench.now();
  const Coverage random_cov = bench.coverage();

  PrbsResult prbs;
  prbs_phase(bench, traffic, d, prbs);
  const long prbs_cycles = bench.now() - random_cycles;

  DrawResult snr_draws;
  snr_draw_phase(bench, traffic, d, snr_draws);

  DrawResult hist_draws;
  long total = 0, low = 0, high = 0;
  hist_draw_phase(bench, traffic, d, hist_draws, total, low, high);

  const auto range = std::minmax_element(hist_draws.draws.begin(), hist_draws.draws.end());
  const Coverage& cov = bench.coverage();
  std::printf(
      "run lanes=%d seed=%u cycles=%ld random=%ld prbs=%ld snr_draw=%ld hist_draw=%ld resets=%d clears=%d "
      "hist_clears=%d reads=%d exact_reads=%d reset_reads=%d read_delay=%d/%d/%d words=%d counted_flags=%d "
      "locks=%d unlocks=%d exact_windows=%d bound_windows=%d window_changes=%d sat_events=%d pe_partial=%d "
      "pe_full=%d injected=%d hist_draws=%d..%d snr_windows=%ld\n",
      kLanes, options.seed, bench.now(), random_cycles, prbs_cycles, snr_draws.cycles, hist_draws.cycles, cov.resets,
      cov.clears, cov.hist_clears, cov.reads, cov.exact_reads, cov.reset_reads, cov.read_delay[1], cov.read_delay[2],
      cov.read_delay[3], cov.words, cov.counted_flags, cov.locks, cov.unlocks, cov.exact_windows, cov.bound_windows,
      cov.window_changes, cov.sat_events, cov.pe_partial, cov.pe_full, prbs.injected, *range.first, *range.second,
      snr_draws.windows);

  report.require(random_cov.resets >= 2, "two resets in traffic");
  report.require(random_cov.reset_reads >= 2, "histogram reads in the first cycle after reset");
  report.require(random_cov.exact_reads >= 10 && random_cov.nonzero_reads >= 5, "ten exact histogram reads");
  report.require(random_cov.guard_reads >= 1, "a read of the guard bin");
  report.require(random_cov.hist_clears >= 1, "a histogram clear in traffic");
  report.require(random_cov.clears >= 5, "counter clears");
  report.require(random_cov.locks >= 1 && random_cov.unlocks >= 1, "PRBS locks and unlocks in traffic");
  report.require(cov.locks >= 10 && cov.unlocks >= 10, "ten PRBS locks and unlocks");
  report.require(random_cov.counted_flags > 0, "counted PRBS flags in traffic");
  report.require(random_cov.exact_windows + random_cov.bound_windows >= 1, "an SNR window in traffic");
  report.require(cov.exact_windows >= 4, "four SNR windows with an exact nonzero sum");
  report.require(random_cov.sat_events > 10 && random_cov.sat_quiet > 10, "saturation counts on both sides of SAT_THR");
  report.require(random_cov.pe_partial > 100 && random_cov.pe_full > 10,
                 "words with some and with all lanes pseudo-errors");
  report.require(random_cov.outer_changes > 20, "scale changes");
  report.require(prbs.cases == 8, "every pattern in both bit orders");
  report.require(cov.swap_words > 0 && *std::min_element(cov.select_words.begin(), cov.select_words.end()) > 0,
                 "words checked in both bit orders and with every PRBS_SEL");

  // every lane drawn, for the histograms and for the SNR
  int snr_missing = 0, hist_missing = 0;
  const std::string snr_text = unreached(snr_draws.draws, snr_missing);
  const std::string hist_text = unreached(hist_draws.draws, hist_missing);
  std::printf("histogram draws: %ld cycles from cycle %ld, %ld updates (bound %ld to %ld), per lane %d to %d, "
              "%d lanes never drawn: %s\n",
              hist_draws.cycles, hist_draws.first_edge, total, low, high, *range.first, *range.second, hist_missing,
              hist_text.c_str());
  std::printf("SNR draws: %ld cycles from cycle %ld, %ld windows of %d samples, %d lanes never drawn: %s\n",
              snr_draws.cycles, snr_draws.first_edge, snr_draws.windows, 1 << kSnrWindowLog, snr_missing,
              snr_text.c_str());
  for (int n = 0; n < kLanes; ++n)
    if (hist_draws.draws[n] == 0)
      report.fail(hist_draws.first_edge + hist_draws.cycles, "histogram lane never drawn", n, 1, 0);
  for (int n = 0; n < kLanes; ++n)
    if (snr_draws.draws[n] == 0)
      report.fail(snr_draws.first_edge + snr_draws.cycles, "SNR lane never drawn", n, 1, 0);

  std::printf("PASS arx_mon lanes=%d seed=%u cycles=%ld\n", kLanes, options.seed, bench.now());
  bench.dut().final();
  return 0;
}
