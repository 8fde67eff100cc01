#include "link.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <sstream>
#include <sys/stat.h>

#include "Varx_top.h"
#include "Varx_top___024root.h"
#include "arx_rx_regs.h"
#include "verilated.h"

namespace arx {

namespace {

constexpr double kRxMhz = 368.9;
constexpr double kPclkMhz = 100.0;
// the transmitter keeps at least 455 words of symbols in every build
constexpr int kSymbolRing = kLanes > 144 ? 1 << 17 : 1 << 16;
constexpr int kWordRing = 64;
constexpr int kDropRelockWindow = 4000;
// words after an SNR drop still carry the noise of the drop in the detector and the adaptation
constexpr int kDropTail = 600;
constexpr int kReportLimit = 5;
// window ends against the edges at which trims step and corrections change
constexpr long long kSkewStepLag = 74;
constexpr long long kCorrectionLag = 5;
// an ADC word reaches the calibration windows after the two ingress stages, give or take a few
// cycles, so a burst this close to a window boundary may belong to either window
constexpr long long kIngressLag = 2;
constexpr long long kBoundaryMargin = 8;
constexpr long long kLimitDelay = 100;
constexpr long long kMinSkewPairs = 3;
// rx_clk cycles between two polls of the stage trace
constexpr long long kStagePollGap = 8;
// The rail check of a run with an SNR step or a gain ramp starts this long after the step or the
// ramp's end, which leaves time for four background gain steps at the reset settings (each at most
// five calibration windows of 512 cycles after the one before), and covers at least the span after.
constexpr long long kRailSettle = 10240;
constexpr long long kRailSpan = 8192;
// window commits come about every 512 cycles while adaptation runs
constexpr long long kAdaptOnWait = 4096;

template <typename T>
uint32_t field(const T& value, int lsb, int width) {
  return uint32_t((uint64_t(value) >> lsb) & ((1ull << width) - 1));
}

// Whatever way a burst of LEN rail words splits between two windows, exactly one of them must pass
// the limit. Background saturation is left the margin between the limit and (LEN - 1)/2 words.
bool one_discard_per_burst(const Options& options) {
  const long long limit = std::llround(options.cal_sat_words * kLanes);
  const long long window = 1LL << (ARX_CAL_CTRL_WINDOW_RST + 4);
  if (options.sat_len < 1 || options.sat_gap < window || limit < 0) return false;
  for (long long words = 0; words <= options.sat_len; ++words) {
    const long long rest = options.sat_len - words;
    const int discards = int(words * kLanes > limit) + int(rest * kLanes > limit);
    if (discards != 1) return false;
  }
  return true;
}

template <std::size_t N>
uint32_t field(const VlWide<N>& value, int lsb, int width) {
  const int index = lsb / 32;
  uint64_t bits = value[index];
  if (index + 1 < int(N)) bits |= uint64_t(value[index + 1]) << 32;
  return uint32_t((bits >> (lsb % 32)) & ((1ull << width) - 1));
}

int signed_field(uint32_t value, int width) {
  return int(value ^ (1u << (width - 1))) - (1 << (width - 1));
}

int level_of_code(int code) {
  static const int level[4] = {0, 1, 3, 2};
  return level[code & 3];
}

int code_of_level(int level) {
  static const int code[4] = {0, 1, 3, 2};
  return code[level & 3];
}

// m_rx_rel of a delivered lane, which is zero until the detector drives it
bool has_reliability(const arx::Word& word) {
#if ARX_DETECTOR
  return !word.rx_rel.empty();
#else
  return !word.bits.empty();
#endif
}

int reliability(const arx::Word& word, int lane) {
#if ARX_DETECTOR
  return word.rx_rel[size_t(lane)];
#else
  (void)word;
  (void)lane;
  return 0;
#endif
}

bool exists(const std::string& path) {
  struct stat info;
  return stat(path.c_str(), &info) == 0;
}

}  // namespace

std::string find_case_dir(const std::string& given, const char* argv0) {
  if (!given.empty()) return given;
  if (exists("dv/tests/cases")) return "dv/tests/cases";
  std::string binary(argv0 ? argv0 : "");
  const size_t slash = binary.rfind('/');
  const std::string here = slash == std::string::npos ? "." : binary.substr(0, slash);
  return here + "/../../dv/tests/cases";
}

Link::Link(const Options& options) : options_(options) {}

Link::~Link() {
  if (top_) top_->final();
}

void Link::fail(const std::string& text) {
  if (failures_.size() < 20) failures_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  else ++failures_dropped_;
}

bool Link::setup(std::string* error) {
  const std::string path = options_.case_dir + "/channel_" + options_.channel + ".txt";
  if (!channel_.load(path, error)) return false;

  // checks that this build cannot make
  const char* missing = nullptr;
  if (options_.expect_detector && !kDetector)
    missing = "the design has no sequence detector, so data valid cannot come with it on";
  else if ((options_.min_commits > 0 || options_.wrap_commit.set || options_.freeze ||
            options_.blind_rho >= 0.0) &&
           !kObserveAdapt)
    missing = "adapt_commit, adapt_blind, adapt_coef, adapt_level and adapt_rho are not "
              "observation points";
  else if ((options_.freeze || options_.cal_sat_words >= 0.0) &&
           (!kTical || !kObserveIngress))
    missing = "the design has no interleave calibration whose corrections can be observed";
  else if ((options_.trim_tolerance >= 0.0 || options_.trim_centre ||
            options_.skew_interval >= 0) &&
           !kTical)
    missing = "the design has no interleave calibration to drive m_skew_trim";
  else if (options_.cal_sat_words >= 0.0 &&
           !(options_.sat_burst.set && options_.sat_burst.relative))
    missing = "a lowered calibration saturation limit needs saturation bursts after data valid";
  else if ((options_.readback[0].set || options_.readback[1].set) &&
           !(options_.readback[0].set && options_.readback[1].set))
    missing = "a calibration readback takes two reads";
  else if (options_.readback[0].set && (!kTical || !kObserveIngress))
    missing = "the design has no interleave calibration whose corrections can be observed";
  else if (options_.readback[0].set &&
           !((options_.idle.set && options_.idle.relative) ||
             (options_.sat_burst.set && options_.sat_burst.relative && options_.cal_sat_words >= 0.0)))
    missing = "a calibration readback needs a single-level run after data valid, or bursts after "
              "data valid with a lowered calibration saturation limit";
  else if (options_.readback[0].set && options_.sat_burst.set &&
           (options_.sat_len * kLanes <= std::llround(options_.cal_sat_words * kLanes) ||
            options_.sat_len + options_.sat_gap >
                (1LL << (ARX_CAL_CTRL_WINDOW_RST + 4)) - options_.sat_len))
    missing = "every calibration window of a burst train must hold a whole burst over SAT_MAX, "
              "which takes LEN words above SAT_MAX and LEN + GAP no longer than a window less LEN";
  else if (options_.cal_sat_words >= 0.0 && !options_.readback[0].set &&
           !one_discard_per_burst(options_))
    missing = "a burst must be discarded in exactly one window however it splits between two, "
              "which takes an odd length LEN, SAT_MAX between (LEN - 1)/2 and (LEN + 1)/2 words "
              "and a gap of at least one calibration window";
  else if (options_.force.set && !kObserveAdapt)
    missing = "a force cannot be followed without the adaptation observation points";
  else if (scenario() && !kObserveAdapt)
    missing = "the freezes and forces of a scenario are checked at the adaptation observation "
              "points";
  else if (options_.snr_check.set && !options_.check_model)
    missing = "the SNR window is checked against the final-slicer errors of the model, so it needs "
              "--check-model";
  else if (options_.rails_check && (!kTical || !kObserveIngress))
    missing = "the ingress output is computed from ingress_offset and ingress_gain, which this "
              "build does not observe";
  else if ((options_.gain_write.set || options_.gain_refused.set || options_.gain_series.set) &&
           (!kTical || !kObserveIngress || !kObserveAdapt))
    missing = "a gain write is followed at ingress_gain and at the adaptation observation points, "
              "which this build does not observe";
  else if (int(options_.gain_write.set) + int(options_.gain_refused.set) +
               int(options_.gain_series.set) > 1)
    missing = "--gain-write, --gain-refused and --gain-series each place their own writes";
  else if (options_.check_model && kAdapt && !kObserveAdapt)
    missing = "commits cannot be replayed to the model without the adaptation observation points";
  else if (options_.check_model && kTical && !kObserveIngress)
    missing = "calibration updates cannot be replayed to the model without ingress_offset and "
              "ingress_gain";
  if (missing) {
    *error = std::string("cannot run: ") + missing;
    return false;
  }
  const std::string gaps = reset_gaps();
  if (!gaps.empty()) {
    *error = "cannot run: " + gaps;
    return false;
  }

  random_.seed(options_.seed * 0x9e3779b97f4a7c15ull + 1);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);

  scale_ = 96.0 / (channel_.outer_level() * channel_.main_cursor()) * options_.analog_gain;
  signal_power_ = scale_ * scale_ * channel_.sampled_power();
  set_snr(options_.snr_db, 0);
  normal_snr_ = options_.snr_db;
  epsilon_ = options_.ppm * 1e-6;
  phase0_ = options_.phase >= 0.0 ? options_.phase : 0.5 * (unit(random_) + 1.0);
  sj_phase_ = M_PI * unit(random_);
  for (int s = 0; s < 36; ++s) {
    offset_[s] = options_.adc_offset * unit(random_);
    gain_[s] = options_.adc_gain * unit(random_);
    skew_[s] = options_.adc_skew * unit(random_);
    if (options_.skew_alternate) skew_[s] = s % 2 ? -options_.adc_skew : options_.adc_skew;
    // six slices against thirty, so the trims of the six travel five times as far
    if (options_.skew_split) skew_[s] = s % 6 ? -options_.adc_skew / 5.0 : options_.adc_skew;
  }
  prbs_ = Prbs(options_.pattern, uint32_t(random_()));

  rx_half_ = 0.5e6 / kRxMhz;
  p_half_ = 0.5e6 / kPclkMhz;
  rx_next_ = rx_half_;
  p_next_ = 2.0 * p_half_ * 0.5 * (unit(random_) + 1.0);

  symbols_.assign(kSymbolRing, Symbol());
  words_.assign(kWordRing, WordInfo());
  pi_phase_.assign(kWordRing, 0.0);
  trims_.assign(kWordRing, std::array<int, 36>{});
  final_valid_.reserve(size_t(options_.cycles > 0 ? options_.cycles : 1 << 20));
  reset_shadow();
  in_force_ = in_force_reset();
  status_causes_ = ARX_INT_STATUS_RX_RESET_MASK;

  context_.reset(new VerilatedContext);
  context_->randReset(2);
  context_->randSeed(int(options_.seed % 2147483647u) + 1);
  context_->fatalOnError(true);
  if (options_.argc) context_->commandArgs(options_.argc, options_.argv);
  top_.reset(new Varx_top(context_.get(), "arx_top"));

  replay_ = reset_settings();
  std::copy(replay_.coef, replay_.coef + 16, held_.coef);
  std::copy(replay_.level, replay_.level + 4, held_.level);
  held_.rho = replay_.rho;
  if (options_.check_model) {
    model_.reset(new arx::Model(kLanes));
    model_->set(replay_);
  }

  // absolute events
  auto absolute = [](const When& when) { return when.set && !when.relative ? when.value : -1; };
  sigloss_at_ = absolute(options_.sigloss);
  sat_at_ = absolute(options_.sat_burst);
  idle_at_ = absolute(options_.idle);
  reset_rx_at_ = absolute(options_.reset_rx);
  reset_p_at_ = absolute(options_.reset_p);
  drop_at_ = absolute(options_.drop);
  snr_step_at_ = absolute(options_.snr_step);
  offset_ring_.assign(kWordRing, std::array<int16_t, 36>{});
  gain_ring_.assign(kWordRing, std::array<uint16_t, 36>{});
  stage_entered_.fill(-1);
  stage_after_.fill(-1);
  stage_by_.fill(-1);
  plan_gain_writes();
  plan_range();
  if (options_.inject.set && !options_.inject.relative) inject_symbol_ = options_.inject.value;
  if (idle_at_ >= 0) {
    idle_first_ = idle_at_ * kLanes;
    idle_last_ = idle_first_ + options_.idle_len * kLanes - 1;
  }
  add_windows();

  // idle inputs, both resets low
  top_->rx_clk = 0;
  top_->pclk = 0;
  top_->rx_rst_n = 0;
  top_->presetn = 0;
  top_->sig_det = options_.sigdet_after_commit ? 0 : 1;
  if (options_.sigdet_after_commit) status_causes_ |= ARX_INT_STATUS_SIGNAL_LOSS_MASK;
  top_->s_apb_psel = 0;
  top_->s_apb_penable = 0;
  top_->s_apb_pwrite = 0;
  top_->s_apb_paddr = 0;
  top_->s_apb_pwdata = 0;
  top_->s_apb_pstrb = 0;
  top_->s_apb_pprot = 0;
  make_word(1);
  eval();
  note_rx_reset(true);
  low_since_ = 0;
  return true;
}

void Link::set_snr(double snr_db, int tag) {
  options_.snr_db = snr_db;
  const bool noisy = options_.noise && std::isfinite(snr_db);
  noise_sigma_ = noisy ? std::sqrt(signal_power_ / std::pow(10.0, snr_db / 10.0)) : 0.0;
  tag_ = tag;
}

void Link::eval() { top_->eval(); }

void Link::add_windows() {
  if (sigloss_at_ >= 0)
    windows_.push_back({sigloss_at_, sigloss_at_ + options_.sigloss_len + kSigLossValidBound,
                        sigloss_at_ + options_.sigloss_len, "signal loss"});
  if (reset_rx_at_ >= 0)
    windows_.push_back({reset_rx_at_, reset_rx_at_ + kResetCycles + kResetValidBound,
                        reset_rx_at_ + kResetCycles, "rx_rst_n pulse"});
  if (sat_at_ >= 0) {
    const long long end =
        sat_at_ + options_.sat_count * (options_.sat_len + options_.sat_gap) + kSatRelockWindow;
    windows_.push_back({sat_at_, end, sat_at_, "saturation burst"});
  }
  if (drop_at_ >= 0)
    windows_.push_back({drop_at_, drop_at_ + options_.drop_len + kDropRelockWindow,
                        drop_at_ + options_.drop_len, "SNR drop"});
}

void Link::resolve_events() {
  if (events_resolved_) return;
  events_resolved_ = true;
  const long long lock = cycle_;
  const long long offset = llround(word(cycle_).phase);
  auto relative = [lock](const When& when, long long current) {
    return when.set && when.relative ? lock + when.value : current;
  };
  const long long sigloss = sigloss_at_;
  const long long sat = sat_at_;
  const long long reset_rx = reset_rx_at_;
  const long long drop = drop_at_;
  drop_at_ = relative(options_.drop, drop_at_);
  snr_step_at_ = relative(options_.snr_step, snr_step_at_);
  gain_ramp_at_ = relative(options_.gain_ramp, gain_ramp_at_);
  if (snr_step_at_ >= 0) settled_from_ = snr_step_at_ + kRailSettle;
  if (gain_ramp_at_ >= 0)
    settled_from_ =
        std::max(settled_from_, gain_ramp_at_ + options_.gain_ramp_cycles + kRailSettle);
  plan_step_count();
  sigloss_at_ = relative(options_.sigloss, sigloss_at_);
  sat_at_ = relative(options_.sat_burst, sat_at_);
  reset_rx_at_ = relative(options_.reset_rx, reset_rx_at_);
  reset_p_at_ = relative(options_.reset_p, reset_p_at_);
  if (options_.idle.set && options_.idle.relative) {
    idle_at_ = lock + options_.idle.value;
    idle_first_ = idle_at_ * kLanes + offset;
    idle_last_ = idle_first_ + options_.idle_len * kLanes - 1;
  }
  if (options_.inject.set && options_.inject.relative)
    inject_symbol_ = lock * kLanes + offset + options_.inject.value;

  if (idle_first_ >= 0 && idle_first_ <= generated_) fail("idle run starts before lock");
  if (inject_symbol_ >= 0 && inject_symbol_ <= generated_) fail("error injection before lock");
  if (sigloss != sigloss_at_ || sat != sat_at_ || reset_rx != reset_rx_at_ || drop != drop_at_) {
    windows_.clear();
    add_windows();
  }

  // register traffic and resets cut into commits, counted from data valid
  if (options_.irq_enable) schedule(lock, [this]() { enable_interrupts(); });
  if (options_.extra_commits > 0)
    schedule(lock + 100, [this]() {
      for (long long n = 0; n < options_.extra_commits; ++n)
        commit_all("extra COMMIT of every set");
    });
  if (options_.traffic.set)
    schedule(options_.traffic.relative ? lock + options_.traffic.value : options_.traffic.value,
             [this]() { traffic_round(); });
  if (options_.commit_fields.set)
    schedule(options_.commit_fields.relative ? lock + options_.commit_fields.value
                                             : options_.commit_fields.value,
             [this]() { commit_fields_round(); });
  if (options_.commit_data.set)
    schedule(relative(options_.commit_data, options_.commit_data.value),
             [this]() { commit_data_round(); });
  if (options_.reset_rx_commit.set)
    schedule(relative(options_.reset_rx_commit, options_.reset_rx_commit.value),
             [this]() { commit_into_reset(true); });
  if (options_.reset_p_commit.set)
    schedule(relative(options_.reset_p_commit, options_.reset_p_commit.value),
             [this]() { commit_into_reset(false); });
  if (options_.snr_check.set) schedule(lock + options_.snr_check.value, [this]() { snr_check(); });
  if (options_.force.set) schedule(lock + options_.force.value, [this]() { force_step(); });
  if (options_.plock_timeout.set)
    schedule(lock + options_.plock_timeout.value, [this]() { timeout_step(); });
  if (options_.main_force.set)
    schedule(lock + options_.main_force.value, [this]() { main_force_step(); });
  if (options_.skew_flip.set) skew_flip_at_ = lock + options_.skew_flip.value;
  if (options_.cal_sat_words >= 0.0) schedule(lock + kLimitDelay, [this]() { lower_sat_max(); });
  for (int which = 0; which < 2; ++which)
    if (options_.readback[which].set)
      schedule(lock + options_.readback[which].value, [this, which]() { cal_readback(which); });
  if (scenario()) resolve_stimuli(lock);
  next_gain_write();
}

bool Link::excused(long long index) {
  if (drop_at_ >= 0 && index >= drop_at_ && index <= drop_at_ + options_.drop_len + kDropTail)
    return true;
  return burst_reaches(index);
}

// Word w is formed from ADC words w - 2 to w + 1: the equalizer reaches 15 samples back, and the
// timing correction adds the detector sums of words w - 1 to w + 1, whose first lanes take two
// lanes of the word before. The detector's windows reach into the corrected words on either side,
// so when it delivers the span is w - 3 to w + 2.
bool Link::burst_reaches(long long index) const {
  const bool detector = kDetector && in_force_.det_enable;
  for (long long rail = index - (detector ? 3 : 2); rail <= index + (detector ? 2 : 1); ++rail)
    if (excused_last(rail) >= 0) return true;
  return false;
}

void Link::generate_to(long long index) {
  while (generated_ < index) {
    ++generated_;
    Symbol& symbol = symbols_[size_t(generated_ + (1ll << 40)) % kSymbolRing];
    int line;
    if (generated_ >= idle_first_ && generated_ <= idle_last_ && idle_first_ >= 0) {
      line = options_.idle_level;
      symbol.data = uint8_t(code_of_level(line));
    } else {
      const int first = prbs_.next();
      const int second = prbs_.next();
      symbol.data = uint8_t((first << 1) | second);
      const int level = level_of_code(symbol.data);
      line = precode_at(generated_) ? (level - previous_line_) & 3 : level;
    }
    previous_line_ = line;
    symbol.planned = uint8_t(line);
    if (generated_ == inject_symbol_) line = line == 3 ? 2 : line + 1;
    symbol.line = uint8_t(line);
  }
}

const Link::Symbol& Link::symbol(long long index) {
  generate_to(index);
  if (index <= generated_ - kSymbolRing || index < -1024) {
    fprintf(stderr, "arx_sim: symbol %lld left the transmitter window\n", index);
    std::exit(3);
  }
  return symbols_[size_t(index + (1ll << 40)) % kSymbolRing];
}

void Link::make_word(long long index) {
  WordInfo& info = word(index);
  info.index = index;
  info.first_sample = index * kLanes;
  const double pi = pi_phase_[size_t(index) % kWordRing];
  const auto& trim = trims_[size_t(index) % kWordRing];
  info.phase =
      double(info.first_sample) * epsilon_ + phase0_ + pi + extra_phase(double(info.first_sample));
  info.tag = tag_;
  if (options_.count_from >= 0 && (lock_at_ < 0 || index < lock_at_ + options_.count_from))
    info.tag = -1;
  info.adc.assign(kLanes, 0);
  const bool rail = excused_last(index) >= 0;

  const double span_low = channel_.first();
  const double span_high = channel_.last();
  const double* levels = channel_.levels();
  for (int lane = 0; lane < kLanes; ++lane) {
    const long long sample = info.first_sample + lane;
    const int slice = lane % 36;
    double t = double(sample) * (1.0 + epsilon_) + phase0_ + pi + skew_[slice] +
               trim[slice] / 512.0 + extra_phase(double(sample));
    if (options_.rj_ui > 0.0) t += options_.rj_ui * gauss_(random_);
    if (options_.sj_uipp > 0.0)
      t += 0.5 * options_.sj_uipp *
           std::sin(2.0 * M_PI * double(sample) / options_.sj_divider + sj_phase_);

    double signal = 0.0;
    if (signal_on_) {
      const long long first = (long long)std::ceil(t - span_high);
      const long long last = (long long)std::floor(t - span_low);
      for (long long j = first; j <= last; ++j)
        signal += levels[symbol(j).line] * channel_.pulse(t - double(j));
      signal *= scale_;
    }
    double value = (1.0 + gain_[slice]) * (signal + noise_sigma_ * gauss_(random_)) + offset_[slice];
    if (rail)
      value = options_.sat_high ? 127.0 : options_.sat_low ? -128.0 : value >= 0.0 ? 127.0 : -128.0;
    const long quantized = std::lround(value);
    info.adc[lane] = int8_t(std::min(127L, std::max(-128L, quantized)));
  }

  for (int lane = 0; lane < kLanes; lane += 4) {
    uint32_t packed = 0;
    for (int byte = 0; byte < 4; ++byte)
      packed |= uint32_t(uint8_t(info.adc[lane + byte])) << (8 * byte);
    top_->s_adc_data[lane / 4] = packed;
  }
}

double Link::extra_phase(double sample) const {
  if (options_.phase_shift_at < 0) return 0.0;
  const double cycle = sample / kLanes - double(options_.phase_shift_at);
  const double length = double(std::max(1LL, options_.phase_shift_len));
  return options_.phase_shift * std::min(1.0, std::max(0.0, cycle / length));
}

long long Link::excused_last(long long index) const {
  for (const Burst& burst : bursts_)
    if (index >= burst.first && index < burst.first + burst.length)
      return burst.first + burst.length - 1;
  if (sat_at_ < 0) return -1;
  for (long long burst = 0; burst < options_.sat_count; ++burst) {
    const long long first = sat_at_ + burst * (options_.sat_len + options_.sat_gap);
    if (index >= first && index < first + options_.sat_len) return first + options_.sat_len - 1;
  }
  return -1;
}

void Link::cycle() {
  // simulation time is in ps, so an assertion message gives the cycle as time / 2711
  while (true) {
    if (p_next_ < rx_next_) {
      context_->time(uint64_t(p_next_));
      p_level_ = !p_level_;
      p_next_ += p_half_;
      if (p_level_) {
        pclk_edge();
      } else {
        top_->pclk = 0;
        eval();
      }
      continue;
    }
    context_->time(uint64_t(rx_next_));
    rx_level_ = !rx_level_;
    rx_next_ += rx_half_;
    if (rx_level_) break;
    top_->rx_clk = 0;
    eval();
  }
  rx_edge();
}

void Link::pclk_edge() {
  const bool ready = top_->s_apb_pready;
  const bool error = top_->s_apb_pslverr;
  const uint32_t data = top_->s_apb_prdata;
  const bool irq = top_->irq;
  top_->pclk = 1;
  eval();
  ++pclk_cycle_;

  if (presetn_) apb_step(ready, error, data);
  watch_irq(irq);

  // presetn, held low for kResetCycles pclk cycles
  if (!presetn_ && pclk_cycle_ == kResetCycles && p_reset_release_ < 0 && !bring_up_started_) {
    top_->presetn = 1;
    presetn_ = true;
    p_release_ps_ = p_time_now();
    bring_up();
  }
  if (p_reset_low_ == 1) {
    if (options_.verbose)
      printf("trace: cycle %lld pclk %lld presetn falls, apb %s\n", cycle_, pclk_cycle_,
             apb_ == Apb::kIdle ? "idle" : apb_ == Apb::kSetup ? "setup" : "access");
    top_->presetn = 0;
    presetn_ = false;
    p_reset_low_ = 0;
    p_reset_release_ = pclk_cycle_ + kResetCycles;
    ++p_resets_;
    if (apb_ != Apb::kIdle) {
      Transfer cut = std::move(current_);
      current_ = Transfer();
      apb_ = Apb::kIdle;
      top_->s_apb_psel = 0;
      top_->s_apb_penable = 0;
      Response response;
      response.abandoned = true;
      if (cut.done) cut.done(response);
    }
    // firmware starts again after the reset, so transfers it had queued are dropped
    if (scenario()) {
      std::deque<Transfer> queued;
      queued.swap(queue_);
      for (Transfer& transfer : queued) {
        Response response;
        response.abandoned = true;
        if (transfer.done) transfer.done(response);
      }
    }
  } else if (p_reset_release_ == pclk_cycle_) {
    if (options_.verbose)
      printf("trace: cycle %lld pclk %lld presetn rises\n", cycle_, pclk_cycle_);
    top_->presetn = 1;
    presetn_ = true;
    p_reset_release_ = -1;
    p_release_ps_ = p_time_now();
    after_p_reset();
  }

  if (presetn_ && apb_ == Apb::kIdle && !queue_.empty()) {
    Transfer next = std::move(queue_.front());
    queue_.pop_front();
    start_transfer(std::move(next));
  }
  eval();
}

void Link::rx_edge() {
  top_->rx_clk = 1;
  eval();
  ++cycle_;
  observe();
  drive_events();
  run_actions();
  make_word(cycle_ + 1);
  eval();
}

void Link::observe() {
  const int code = top_->m_pi_code;

#if !ARX_NETLIST
  const int steps = int(top_->rootp->arx_top__DOT__gain_steps);
  if (steps != gain_steps_seen_) {
    if (steps > gain_steps_seen_ && steps <= kReportLimit)
      notes_.push_back("background gain step at cycle " + std::to_string(cycle_) + ", stage " +
                       std::to_string(int(top_->rootp->arx_top__DOT__seq_state)) +
                       (lock_at_ >= 0 ? ", " + std::to_string(cycle_ - lock_at_) +
                                            " cycles after data valid"
                                      : ", before data valid"));
    gain_steps_seen_ = steps;
  }
#endif

  // the pulse starts after edge reset_rx_at_, so the code may step to 0 at the second or third
  // edge after that and must hold 0 until the release can be seen
  const long long pulse_edge = reset_rx_at_ >= 0 ? cycle_ - reset_rx_at_ : -1;
  const bool reset_step = pulse_edge >= kResetSeenFirst && pulse_edge <= kResetSeenLast;
  const bool reset_held =
      pulse_edge >= kResetSeenLast && pulse_edge < kResetCycles + kResetSeenFirst;
  const bool in_reset =
      cycle_ <= rx_reset_release_ + kResetSeenLast || (reset_step && code == 0);

  // interpolator, a code after edge m phases the word sampled at edge m + 2
  int step = 0;
  if (code_known_ && !options_.open_loop) step = ((code - code_previous_ + 32) & 63) - 32;
  if (!code_known_) code_origin_ = code;
  code_known_ = true;
  const bool wrapped = valid_ && (code_previous_ + step < 0 || code_previous_ + step > 63);
  if (wrapped) ++wraps_;
  if (!in_reset && !options_.open_loop && std::abs(step) > kCodeSlew)
    fail("m_pi_code stepped from " + std::to_string(code_previous_) + " to " +
         std::to_string(code) + ", more than " + std::to_string(kCodeSlew) + " codes");

  // rx_rst_n alone
  if (reset_step && code == 0 && !zero_seen_) {
    zero_seen_ = true;
    notes_.push_back("m_pi_code reached 0 at edge " + std::to_string(pulse_edge) +
                     " after rx_rst_n fell");
  }
  if (reset_held && code != 0)
    fail("m_pi_code is " + std::to_string(code) + ", not 0, " + std::to_string(pulse_edge) +
         " edges after rx_rst_n fell (the reset must be seen by edge " +
         std::to_string(kResetSeenLast) + " and held until the release)");
  if (reset_held && top_->m_rx_valid)
    fail("m_rx_valid high " + std::to_string(pulse_edge) + " edges after rx_rst_n fell");
  code_previous_ = code;
  pi_integral_ += step;
  pi_phase_[size_t(cycle_ + kPiLatency) % kWordRing] = double(pi_integral_) / 64.0;
  auto& trim = trims_[size_t(cycle_ + kPiLatency) % kWordRing];
  for (int s = 0; s < 36; ++s) trim[s] = signed_field(field(top_->m_skew_trim, 6 * s, 6), 6);
  code_history_.push_back(code_origin_ + pi_integral_);

  // adaptation and calibration, replayed to the model before it takes this cycle's ADC word
  read_observed(&seen_);
  watch_gain(seen_, int(top_->rootp->arx_top__DOT__seq_state));
  if (model_) replay(seen_);
  watch_settings(seen_, wrapped);
  if (model_ && options_.snr_check.set) record_squares();

  if (options_.verbose && (cycle_ % 250 == 0 || cycle_ < 12))
    printf("trace: cycle %lld code %d integral %lld phase %.4f valid %d seq %d freq %d\n", cycle_,
           code, pi_integral_, word(cycle_).phase, int(top_->m_rx_valid),
           int(top_->rootp->arx_top__DOT__seq_state), int(top_->rootp->arx_top__DOT__cdr_freq));
#if ARX_NETLIST
  // the loop internals are gone from the netlist, so only its observation points are traced
  if (cycle_ >= options_.loop_trace_first && cycle_ <= options_.loop_trace_last)
    printf("loop: cycle %lld seq %d code %d phase %.4f freq %d\n", cycle_,
           int(top_->rootp->arx_top__DOT__seq_state), code, word(cycle_).phase,
           signed_field(top_->rootp->arx_top__DOT__cdr_freq, 28));
#else
  if (cycle_ >= options_.loop_trace_first && cycle_ <= options_.loop_trace_last) {
    const auto* root = top_->rootp;
    // the held rate, F until the first estimate
    const int rate = root->arx_top__DOT__u_cdr__DOT__rate_valid_reg
                         ? signed_field(root->arx_top__DOT__u_cdr__DOT__rate_reg, 28)
                         : signed_field(root->arx_top__DOT__cdr_freq, 28);
    printf("loop: cycle %lld seq %d code %d phase %.4f freq %d mean %lld residual %d ted %d "
           "update %d trans %d sat %d err_sum %d outer %d\n",
           cycle_, int(root->arx_top__DOT__seq_state), code, word(cycle_).phase,
           signed_field(root->arx_top__DOT__cdr_freq, 28), (long long)rate,
           int32_t(root->arx_top__DOT__u_cdr__DOT__residual_reg),
           signed_field(root->arx_top__DOT__cdr_ted, 18), int(root->arx_top__DOT__cdr_ted_update),
           int(root->arx_top__DOT__slicer_trans), int(root->arx_top__DOT__ingress_sat_count),
           int(root->arx_top__DOT__slicer_err_sum), int(root->arx_top__DOT__scale_outer));
  }
#endif


  final_valid_.push_back(uint8_t(top_->rootp->arx_top__DOT__ffe_valid & 1));
  watch_stage();
  watch_stage_bounds();
  watch_timeout();
  watch_range();
  if (word(cycle_).index == cycle_ && !excused(cycle_)) {
    for (int8_t sample : word(cycle_).adc) run_adc_rails_ += sample == 127 || sample == -128;
    run_samples_ += kLanes;
  }
  offset_ring_[size_t(cycle_) % offset_ring_.size()] = [this]() {
    std::array<int16_t, 36> values{};
    std::copy(seen_.offset, seen_.offset + 36, values.begin());
    return values;
  }();
  gain_ring_[size_t(cycle_) % gain_ring_.size()] = [this]() {
    std::array<uint16_t, 36> values{};
    std::copy(seen_.gain, seen_.gain + 36, values.begin());
    return values;
  }();

  // valid flag, ignored until the first reset has been seen
  if (top_->m_rx_valid && cycle_ > 3 && cycle_ <= rx_reset_release_)
    fail("m_rx_valid high while rx_rst_n is low");
  const bool valid = top_->m_rx_valid && cycle_ > rx_reset_release_;
  if (valid && epoch_first_valid_ < 0) epoch_first_valid_ = cycle_;
  if (valid) prbs_word();
  else prbs_invalid();
  if (valid && !valid_) {
    last_valid_rise_ = cycle_;
    if (lock_cycle_ < 0) {
      lock_cycle_ = cycle_ - lock_origin();
      lock_at_ = cycle_;
      if (options_.expect_detector && !detector_stage_seen_)
        fail("data valid without the detector stage before it");
      if (lock_cycle_ > kSpecLockBound)
        fail("lock after " + std::to_string(lock_cycle_) + " cycles, bound " +
             std::to_string(kSpecLockBound));
      resolve_events();
    }
    if (relock_pending_) {
      const long long took = cycle_ - relock_from_;
      notes_.push_back("relock after " + relock_reason_ + ": " + std::to_string(took) +
                       " cycles");
      if (took > kSpecLockBound)
        fail("relock after " + relock_reason_ + " took " + std::to_string(took) + " cycles");
      relock_pending_ = false;
    }
    find_alignment(cycle_ - kAdcToData);
  } else if (!valid && valid_) {
    bool allowed = false;
    for (const Window& window : windows_) {
      if (cycle_ >= window.first && cycle_ <= window.last) {
        allowed = true;
        relock_pending_ = true;
        relock_from_ = window.relock_from;
        relock_reason_ = window.reason;
      }
    }
    if (!allowed) fail("m_rx_valid fell without a loss event (gap)");
    close_group_windows(cycle_, "m_rx_valid fell");
    if (drop_at_ >= 0 && cycle_ >= drop_at_ && cycle_ <= drop_at_ + options_.drop_len + kDropTail)
      add_event(ARX_INT_STATUS_LOCK_LOSS_MASK, "lock loss", 0.0);
    aligned_ = false;
    low_since_ = cycle_;
  }
  valid_ = valid;
  if (!valid_ && options_.watchdog > 0 && cycle_ - low_since_ > options_.watchdog && !hung_) {
    hung_ = true;
    fail("watchdog, m_rx_valid low for " + std::to_string(options_.watchdog) + " cycles");
  }
  if (lock_cycle_ < 0 && cycle_ - lock_origin() > kSpecLockBound && !late_) {
    late_ = true;
    fail("no data valid within " + std::to_string(kSpecLockBound) + " cycles of " +
         (gain_returns() ? "the gain return" : "reset"));
  }
  if (sigloss_at_ >= 0 && cycle_ >= sigloss_at_ + kSigLossValidBound &&
      cycle_ <= sigloss_at_ + options_.sigloss_len && valid_)
    fail("m_rx_valid high " + std::to_string(cycle_ - sigloss_at_) + " cycles after sig_det fell");
  if (!valid_) return;
  ++valid_cycles_;
  count_rails();

  // bit-exact model, ffe_y, retime_y, m_rx_data and m_rx_rel
  if (model_) {
    const arx::Word& ffe_model = word(cycle_ - kAdcToFfe).model;
    const arx::Word& retime_model = word(cycle_ - kAdcToRetime).model;
    const arx::Word& data_model = word(cycle_ - kAdcToData).model;
    const bool ready = !ffe_model.y.empty() && !retime_model.y_corrected.empty() &&
                       !data_model.bits.empty() && has_reliability(data_model);
    int mismatches = 0;
    if (!ready) fail("the model has no output for a word delivered with m_rx_valid high");
    for (int lane = 0; ready && lane < kLanes; ++lane) {
      const int y = signed_field(field(top_->rootp->arx_top__DOT__ffe_y, 10 * lane, 10), 10);
      const int corrected =
          signed_field(field(top_->rootp->arx_top__DOT__retime_y, 10 * lane, 10), 10);
      const int bits = int(field(top_->m_rx_data, 2 * lane, 2));
      const int rel = int(field(top_->m_rx_rel, 2 * lane, 2));
      const int model_y = ffe_model.y[size_t(lane)];
      const int model_corrected = retime_model.y_corrected[size_t(lane)];
      const int model_bits = data_model.bits[size_t(lane)];
      const int model_rel = reliability(data_model, lane);
      if (y != model_y || corrected != model_corrected || bits != model_bits || rel != model_rel) {
        ++mismatches;
        if (model_reported_++ < kReportLimit) {
          char text[300];
          snprintf(text, sizeof text,
                   "model mismatch: cycle %lld lane %d ffe_y %d model %d, retime_y %d model %d, "
                   "m_rx_data %d model %d, m_rx_rel %d model %d",
                   cycle_, lane, y, model_y, corrected, model_corrected, bits, model_bits, rel,
                   model_rel);
          fail(text);
        }
      }
    }
    ++model_words_;
    if (mismatches) ++model_bad_words_;
    if (!gain_writes_.empty()) check_gain_slicer();
  }

  if (!aligned_) find_alignment(cycle_ - kAdcToData);
  if (!aligned_) return;

  // delivered data against the transmitted stream
  const WordInfo& data_word = word(cycle_ - kAdcToData);
  if (!excused(data_word.index) && switch_word(data_word.tag == count_tag_)) {
    // counted when the switch is resolved
  } else if (!excused(data_word.index)) {
    const bool counted = data_word.tag == count_tag_;
    int wrong_lanes = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      const long long index = data_word.first_sample + lane - 4 + alignment_;
      const Symbol& sent = symbol(index);
      const int seen = int(field(top_->m_rx_data, 2 * lane, 2));
      const int grade = int(field(top_->m_rx_rel, 2 * lane, 2));
      const int wrong = seen ^ expected_data(sent.data);
      wrong_lanes += wrong != 0;
      if (wrong && (error_words_.empty() || error_words_.back() != data_word.index) &&
          error_words_.size() < kErrorLanes)
        error_words_.push_back(data_word.index);
      if (wrong && error_lanes_.size() < kErrorLanes)
        error_lanes_.push_back({data_word.index, lane});
      if (!counted) continue;
      ++counters_.symbols;
      ++counters_.grade_symbols[grade];
      counters_.bits += 2;
      if (wrong) {
        ++counters_.symbol_errors;
        ++counters_.grade_errors[grade];
        counters_.bit_errors += __builtin_popcount(unsigned(wrong));
        if (reported_errors_++ < kReportLimit) {
          char text[200];
          snprintf(text, sizeof text,
                   "data error: cycle %lld lane %d symbol %lld expected %d%d seen %d%d", cycle_,
                   lane, index, sent.data >> 1, sent.data & 1, seen >> 1, seen & 1);
          notes_.push_back(text);
        }
        if (error_symbols_.size() < 16) error_symbols_.push_back(index);
      }
    }
    if (wrong_lanes > kLanes / 2) {
      fail(std::to_string(wrong_lanes) + " of " + std::to_string(kLanes) +
           " symbols of a valid word wrong (slip, loss or duplicate)");
      find_alignment(data_word.index);
    }
  } else {
    ++excused_words_;
  }

  // tentative and final decisions against the line levels
  const WordInfo& slicer_word = word(cycle_ - kAdcToSlicer);
  if (!excused(slicer_word.index) && slicer_word.tag == count_tag_) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const long long index = slicer_word.first_sample + lane - 4 + alignment_;
      const int decision = int(field(top_->rootp->arx_top__DOT__slicer_dec, 2 * lane, 2));
      ++counters_.slicer_symbols;
      if (decision != symbol(index).line) ++counters_.slicer_errors;
    }
  }
  const WordInfo& final_word = word(cycle_ - kAdcToFinal);
  if (!excused(final_word.index) && final_word.tag == count_tag_) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const long long index = final_word.first_sample + lane - 4 + alignment_;
      const int decision = int(field(top_->rootp->arx_top__DOT__final_dec, 2 * lane, 2));
      ++counters_.final_symbols;
      if (decision != symbol(index).line) {
        ++counters_.final_errors;
        if (cycle_ >= options_.loop_trace_first && cycle_ <= options_.loop_trace_last) {
          printf("final error: cycle %lld word %lld lane %d expected %d seen %d adc", cycle_,
                 final_word.index, lane, symbol(index).line, decision);
          for (int k = std::max(0, lane - 2); k <= std::min(kLanes - 1, lane + 2); ++k)
            printf(" %d", final_word.adc.empty() ? 0 : int(final_word.adc[size_t(k)]));
          printf(" phase %.4f\n", final_word.phase);
          const arx::Word& seen = final_word.model;
          if (!seen.y_corrected.empty()) {
            printf("final error: model timing %d y", seen.timing);
            for (int k = std::max(0, lane - 2); k <= std::min(kLanes - 1, lane + 2); ++k)
              printf(" %d/%d/%d/%d", seen.y[size_t(k)], seen.y_corrected[size_t(k)], seen.dec[size_t(k)],
                     seen.final_dec[size_t(k)]);
            printf(" table");
            for (int e = 0; e < 16; ++e) printf(" %d", seen.expected[e]);
            printf("\n");
          }
        }
      }
    }
  }

  // single-level run, sampling phase drift against the symbols
  if (idle_at_ >= 0 && cycle_ == idle_at_) idle_start_phase_ = word(cycle_).phase;
  if (idle_at_ >= 0 && cycle_ == idle_at_ + options_.idle_len) {
    const double drift = word(cycle_).phase - idle_start_phase_;
    char text[160];
    snprintf(text, sizeof text,
             "single-level run of %lld cycles: sampling phase moved %.4f UI against the symbols",
             options_.idle_len, drift);
    notes_.push_back(text);
    idle_measured_ = true;
    if (std::fabs(drift) > options_.idle_drift)
      fail(std::string(text) + ", bound " + std::to_string(options_.idle_drift));
  }
}

void Link::read_observed(Observed* seen) {
#if !ARX_NETLIST
  seen->commit = top_->rootp->arx_top__DOT__adapt_commit;
  seen->blind = top_->rootp->arx_top__DOT__adapt_blind;
  for (int i = 0; i < 16; ++i)
    seen->coef[i] =
        int16_t(signed_field(field(top_->rootp->arx_top__DOT__adapt_coef, 10 * i, 10), 10));
  for (int j = 0; j < 4; ++j)
    seen->level[j] =
        int16_t(signed_field(field(top_->rootp->arx_top__DOT__adapt_level, 10 * j, 10), 10));
  seen->rho = int16_t(signed_field(field(top_->rootp->arx_top__DOT__adapt_rho, 0, 8), 8));
  for (int s = 0; s < 36; ++s) {
    seen->offset[s] =
        int16_t(signed_field(field(top_->rootp->arx_top__DOT__ingress_offset, 10 * s, 10), 10));
    seen->gain[s] = uint16_t(field(top_->rootp->arx_top__DOT__ingress_gain, 10 * s, 10));
  }
  seen->version = top_->rootp->arx_top__DOT__table_version;
#else
  std::copy(replay_.offset, replay_.offset + 36, seen->offset);
  std::copy(replay_.gain, replay_.gain + 36, seen->gain);
#endif
  for (int s = 0; s < 36; ++s) seen->trim[s] = signed_field(field(top_->m_skew_trim, 6 * s, 6), 6);
}

bool Link::in_reset_window() const {
  const long long pulse_edge = reset_rx_at_ >= 0 ? cycle_ - reset_rx_at_ : -1;
  return cycle_ <= rx_reset_release_ + kResetSeenLast ||
         (pulse_edge > 0 && pulse_edge <= kResetCycles + kResetSeenLast);
}

// a commit seen after edge t is sampled at edge t + 1 and applies from the word that the equalizer
// samples at edge t + 2, which is the ADC word of edge t, and the ingress corrects that word with
// the offset and gain seen after edge t, so both go to the model before it takes word t
void Link::replay(const Observed& seen) {
  if (in_reset_window()) {
    replay_ = reset_settings();
    model_.reset(new arx::Model(kLanes));
    model_->set(replay_);
  }
  bool changed = false;
  for (int s = 0; s < 36; ++s) {
    changed |= replay_.offset[s] != seen.offset[s] || replay_.gain[s] != seen.gain[s];
    replay_.offset[s] = seen.offset[s];
    replay_.gain[s] = seen.gain[s];
  }
#if !ARX_NETLIST
  if (seen.commit && !in_reset_window()) {
    std::copy(seen.coef, seen.coef + 16, replay_.coef);
    std::copy(seen.level, seen.level + 4, replay_.level);
    replay_.rho = seen.rho;
    changed = true;
  }
#endif
  // the word of a gain step is the first that the slicer and the detector take with the scaled
  // targets, whether or not a commit shows them at the adaptation observation points
  if (gain_step_now_ && !seen.commit) {
    std::copy(gain_levels_, gain_levels_ + 4, replay_.level);
    changed = true;
  }
  // set() takes a commit exactly, because words of either version see the same table whenever a
  // commit repeats the settings in force
  if (changed) model_->set(replay_);

  WordInfo& info = word(cycle_);
  if (info.index != cycle_) {
    fail("the ADC word of this cycle is missing from the testbench ring");
    return;
  }
  // the word before a gain write or background step took C' in its last four lanes
  if (step_jump_now_ != 0 && word(cycle_ - 1).index == cycle_ - 1) {
    model_->gain_switch(step_jump_now_, word(cycle_ - 1).model);
    if (model_->has_finished()) word(cycle_ - 2).model = model_->finished();
#if ARX_DETECTOR
    if (model_->has_delivered()) word(cycle_ - 3).model = model_->delivered();
#endif
  }
  model_->step(info.adc.data(), info.model);
  if (model_->has_finished()) word(cycle_ - 1).model = model_->finished();
#if ARX_DETECTOR
  if (model_->has_delivered()) word(cycle_ - 2).model = model_->delivered();
#endif
}

void Link::watch_settings(const Observed& seen, bool wrapped) {
  const bool counting = !in_reset_window();
  const int stage = int(top_->rootp->arx_top__DOT__seq_state);
  if (stage == kStageDetector) detector_stage_seen_ = true;

  // commits, never in two cycles in a row
  if (!counting) {
    version_expected_ = 0;
  } else if (seen.commit) {
    if (last_commit_seen_ == cycle_ - 1) fail("adapt_commit high in two cycles in a row");
    last_commit_seen_ = cycle_;
    commit_edges_.push_back(cycle_ + 1);
    if (valid_) ++commits_;
    std::copy(seen.coef, seen.coef + 16, held_.coef);
    std::copy(seen.level, seen.level + 4, held_.level);
    held_.rho = seen.rho;
    commit_history_.push_back({cycle_ + 1, held_});
    if (release_armed_ >= 0 && release_slot_ < 0) {
      release_slot_ = cycle_ + 1;
      force_release();
    }
    if (gain_step_now_) {
      // an adaptation update may ride on the commit of the step, within one window's steps
      const int outer = std::max(16, (gain_levels_[3] - gain_levels_[0]) >> 1) + 8;
      const int bound = target_drift(0, outer, true) + 1;
      std::string carried;
      std::string scaled;
      for (int n = 0; n < 4; ++n) {
        carried += " " + std::to_string(seen.level[n]);
        scaled += " " + std::to_string(gain_levels_[n]);
      }
      notes_.push_back("adapt_commit at the gain step of cycle " + std::to_string(cycle_) +
                       " carries the targets" + carried + ", the scaled targets in force are" +
                       scaled);
      for (int n = 0; n < 4; ++n)
        if (std::abs(seen.level[n] - gain_levels_[n]) > bound) {
          fail("the commit at the gain step carries target " + std::to_string(n) + " = " +
               std::to_string(seen.level[n]) + ", the scaled target is " +
               std::to_string(gain_levels_[n]) + " within " + std::to_string(bound));
          break;
        }
    }
  } else if (counting && gain_step_now_) {
    // the scaled targets take the other bank at the step, as a commit does
    gain_commit_seen_ = cycle_;
    commit_edges_.push_back(cycle_ + 1);
    std::copy(gain_levels_, gain_levels_ + 4, held_.level);
    commit_history_.push_back({cycle_ + 1, held_});
  }
  const bool commit_edge =
      counting && (last_commit_seen_ == cycle_ - 1 || gain_commit_seen_ == cycle_ - 1);
  if (wrapped && commit_edge) {
    if (coincidences_++ < kReportLimit)
      notes_.push_back("phase wrap at the commit edge " + std::to_string(cycle_));
  }

  // rho where a decision-free phase ends, after the edge that ended its last window
  if (options_.blind_rho >= 0.0 && counting && blind_last_ && !seen.blind) {
    ++blind_ends_;
    char text[160];
    snprintf(text, sizeof text,
             "rho %.4f where the decision-free phase ends, expected %.4f within %.4f",
             seen.rho / 128.0, options_.blind_rho, options_.blind_tolerance);
    notes_.push_back(text);
    if (std::fabs(seen.rho / 128.0 - options_.blind_rho) > options_.blind_tolerance) fail(text);
  }
  blind_last_ = counting && seen.blind;

  // the table version inverts at every commit edge
  if (kObserveVersion && counting) {
    if (commit_edge) version_expected_ ^= 1;
    if (seen.version != version_expected_ && !version_reported_) {
      version_reported_ = true;
      fail("table_version is " + std::to_string(seen.version) + " after " +
           std::to_string(commit_edges_.size()) + " commits, expected " +
           std::to_string(version_expected_));
    }
  }

  // every adapted and calibrated value holds through a single-level run, once its last
  // window before the run has closed
  if (options_.freeze && idle_at_ >= 0) {
    const long long first = idle_at_ + options_.freeze_settle;
    const long long last = idle_at_ + options_.idle_len;
    if (cycle_ == first) {
      frozen_ = held_;
      std::copy(seen.offset, seen.offset + 36, frozen_.offset);
      std::copy(seen.gain, seen.gain + 36, frozen_.gain);
      std::copy(seen.trim, seen.trim + 36, frozen_.trim);
      freeze_checked_ = true;
    }
    if (cycle_ > first && cycle_ <= last && !freeze_reported_) {
      std::string what;
      if (!std::equal(held_.coef, held_.coef + 16, frozen_.coef)) what = "taps";
      else if (!std::equal(held_.level, held_.level + 4, frozen_.level)) what = "level targets";
      else if (held_.rho != frozen_.rho) what = "rho";
      else if (!std::equal(seen.offset, seen.offset + 36, frozen_.offset)) what = "ingress offsets";
      else if (!std::equal(seen.gain, seen.gain + 36, frozen_.gain)) what = "ingress gains";
      else if (!std::equal(seen.trim, seen.trim + 36, frozen_.trim)) what = "skew trims";
      if (!what.empty()) {
        freeze_reported_ = true;
        fail(what + " changed " + std::to_string(cycle_ - idle_at_) +
             " cycles into the single-level run");
      }
    }
  }

  // Trims stay off their limits while valid. A step of every trim by the same code is a
  // re-centring, which needs a sum of at least 36 codes before it and comes exactly two cycles
  // after the change that made that sum, so no sum of 36 or more outlasts those two cycles.
  if (options_.trim_centre && counting) {
    int sum = 0;
    int before = 0;
    bool changed = false;
    const int step = seen.trim[0] - trims_last_[0];
    bool common = step == 1 || step == -1;
    for (int s = 0; s < 36; ++s) {
      sum += seen.trim[s];
      before += trims_last_[s];
      changed |= seen.trim[s] != trims_last_[s];
      common &= seen.trim[s] - trims_last_[s] == step;
      if (valid_ && lock_cycle_ >= 0 && seen.trim[s] != trims_start_[s]) trims_moved_ = true;
      if (valid_ && (seen.trim[s] <= kTrimLow || seen.trim[s] >= kTrimHigh) && !trim_reported_) {
        trim_reported_ = true;
        fail("skew trim of slice " + std::to_string(s) + " at its limit (" +
             std::to_string(seen.trim[s]) + ")");
      }
    }
    ++trim_checks_;
    char text[200];
    if (common) {
      const long long delay = cycle_ - trims_changed_;
      const bool due = step < 0 ? before >= kRecentreBound : before <= -kRecentreBound;
      (step < 0 ? recentres_down_ : recentres_up_) += 1;
      if (valid_) (step < 0 ? recentres_valid_down_ : recentres_valid_up_) += 1;
      if (valid_ && recentres_valid_down_ >= options_.min_recentres &&
          recentres_valid_up_ >= options_.min_recentres && recentres_both_ < 0)
        recentres_both_ = cycle_;
      if ((!due || delay != kRecentreDelay) && !recentre_reported_) {
        recentre_reported_ = true;
        snprintf(text, sizeof text,
                 "every trim stepped by %+d with a trim sum of %d before it, %lld cycles after the "
                 "last change (a re-centring needs %s%d, %d cycles after the change)",
                 step, before, delay, step < 0 ? "at least " : "at most ",
                 step < 0 ? kRecentreBound : -kRecentreBound, kRecentreDelay);
        fail(text);
      }
    } else if (!changed && std::abs(sum) >= kRecentreBound &&
               cycle_ - trims_changed_ >= kRecentreDelay && !recentre_reported_) {
      recentre_reported_ = true;
      snprintf(text, sizeof text,
               "trim sum %d held %lld cycles after the last change without a re-centring", sum,
               cycle_ - trims_changed_);
      fail(text);
    }
    if (changed) trims_changed_ = cycle_;
    if (changed && (sum == kRecentreBound || sum == 1 - kRecentreBound) && !sums_on_bound_ &&
        !sums_inside_bound_)
      bound_first_ = cycle_;
    if (changed && sum == kRecentreBound) ++sums_on_bound_;
    if (changed && sum == 1 - kRecentreBound) ++sums_inside_bound_;
  }
  if (options_.skew_interval >= 0) check_skew_step(seen, stage, counting);
  std::copy(seen.trim, seen.trim + 36, trims_last_);
  if (lock_cycle_ < 0) std::copy(seen.trim, seen.trim + 36, trims_start_);

  const bool corrected = !std::equal(seen.offset, seen.offset + 36, offsets_last_) ||
                         !std::equal(seen.gain, seen.gain + 36, gains_last_);
  if (options_.cal_sat_words >= 0.0 && counting && lock_cycle_ >= 0 && corrected)
    correction_edges_.push_back(cycle_);
  if (options_.readback[0].set && counting && lock_cycle_ >= 0 && corrected) {
    long long first = 0;
    long long last = 0;
    std::string why;
    if (readback_event(&first, &last, &why) && cycle_ < first) {
      ++tracking_updates_;
      last_tracking_update_ = cycle_;
    }
  }
  std::copy(seen.offset, seen.offset + 36, offsets_last_);
  std::copy(seen.gain, seen.gain + 36, gains_last_);
}

long long Link::cal_window() const {
  return 1LL << (((shadow(ARX_CAL_CTRL_ADDR) & ARX_CAL_CTRL_WINDOW_MASK) >>
                  ARX_CAL_CTRL_WINDOW_LSB) + 4);
}

// Trims step only where an interval ends. Between two steps of one run of en_skew there is a whole
// number of windows, and the windows that were kept fill whole intervals.
void Link::check_skew_step(const Observed& seen, int stage, bool counting) {
  if (!counting || stage < kStagePhaseLock) {
    skew_entry_ = -1;
    return;
  }
  if (skew_entry_ < 0) {
    skew_entry_ = cycle_;
    ++skew_runs_;
  }
  bool changed = false;
  bool common = true;
  int largest = 0;
  const int first = seen.trim[0] - trims_last_[0];
  for (int s = 0; s < 36; ++s) {
    const int step = seen.trim[s] - trims_last_[s];
    changed |= step != 0;
    common &= step == first;
    largest = std::max(largest, std::abs(step));
  }
  // D_s sums to zero over the slices, so no interval step moves every trim alike
  if (!changed || (common && largest == 1)) return;

  char text[240];
  if (largest > 1 && !skew_reported_) {
    skew_reported_ = true;
    snprintf(text, sizeof text, "a skew trim moved by %d codes in one cycle", largest);
    fail(text);
  }
  if (bring_up_last_ < 0 || skew_entry_ <= bring_up_last_) {
    if (!skew_reported_) {
      skew_reported_ = true;
      fail("the trims stepped in a run of en_skew that began before CAL_SKEW was committed, so "
           "the interval in force is not known");
    }
    return;
  }
  const long long window = cal_window();
  const long long interval = std::max(1, options_.skew_interval);
  const bool opens_run = skew_steps_.empty() || skew_steps_.back().run != skew_runs_;
  if (opens_run && cycle_ - skew_entry_ < (interval - 1) * window && !skew_reported_) {
    skew_reported_ = true;
    snprintf(text, sizeof text,
             "the first skew step came %lld cycles after phase lock, before %lld windows of %lld "
             "cycles could have closed",
             cycle_ - skew_entry_, interval - 1, window);
    fail(text);
  }
  SkewStep step;
  step.cycle = cycle_;
  step.run = skew_runs_;
  skew_steps_.push_back(step);
  read_skew_discards(skew_steps_.size() - 1);
}

void Link::read_skew_discards(size_t step) {
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot after a skew step",
        [this, step](const Response& response) {
          skew_steps_[step].snapshot = response.last_cycle;
        });
  read(ARX_ST_DISCARDS_ADDR, "ST_DISCARDS after a skew step",
       [this, step](const Response& response) {
         if (response.error || response.abandoned) {
           fail("read of ST_DISCARDS after a skew step failed");
           return;
         }
         skew_steps_[step].discards =
             (response.data & ARX_ST_DISCARDS_CAL_MASK) >> ARX_ST_DISCARDS_CAL_LSB;
         check_skew_pair(step);
       });
}

// The snapshot must fall before the window after the step closes, so that it counts exactly the
// discards up to the window that ended the interval.
void Link::check_skew_pair(size_t index) {
  const SkewStep& now = skew_steps_[index];
  const long long window = cal_window();
  const long long interval = std::max(1, options_.skew_interval);
  char text[300];
  if (now.snapshot < 0 || now.snapshot > now.cycle - kSkewStepLag + window) {
    if (!skew_reported_) {
      skew_reported_ = true;
      snprintf(text, sizeof text,
               "the snapshot after the skew step of cycle %lld came at cycle %lld, after the next "
               "window could have closed",
               now.cycle, now.snapshot);
      fail(text);
    }
    return;
  }
  if (index == 0) return;
  const SkewStep& last = skew_steps_[index - 1];
  if (last.run != now.run || last.discards < 0) return;
  const long long gap = now.cycle - last.cycle;
  const long long discarded = now.discards - last.discards;
  const long long kept = gap / window - discarded;
  ++skew_pairs_;
  skew_longest_ = std::max(skew_longest_, kept);
  if ((gap % window != 0 || kept <= 0 || kept % interval != 0) && !skew_reported_) {
    skew_reported_ = true;
    snprintf(text, sizeof text,
             "skew steps at cycles %lld and %lld, %lld cycles apart with %lld windows discarded "
             "between them, which is not a whole number of intervals of %lld windows of %lld "
             "cycles",
             last.cycle, now.cycle, gap, discarded, interval, window);
    fail(text);
  }
}

void Link::lower_sat_max() {
  sat_limit_ = std::llround(options_.cal_sat_words * kLanes);
  write(ARX_CAL_LEVEL_ADDR,
        with_field(shadow(ARX_CAL_LEVEL_ADDR), ARX_CAL_LEVEL_SAT_MAX_MASK, uint32_t(sat_limit_)),
        "CAL_LEVEL with SAT_MAX lowered");
  write(ARX_COMMIT_ADDR, 1u << ARX_SET_CAL, "COMMIT of the calibration set",
        [this](const Response& response) {
          if (response.error) fail("the commit of the lowered SAT_MAX completed with pslverr");
        });
  read_cal_discards(false);
  const long long last =
      sat_at_ + (options_.sat_count - 1) * (options_.sat_len + options_.sat_gap) + options_.sat_len;
  schedule(last + 2 * cal_window(), [this]() { read_cal_discards(true); });
}

void Link::read_cal_discards(bool after) {
  const char* when = after ? " after the bursts" : " before the bursts";
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, std::string("COMMAND snapshot") + when,
        [this, after](const Response& response) {
          if (after) discard_last_ = response.first_cycle;
          else discard_first_ = response.last_cycle;
        });
  read(ARX_ST_DISCARDS_ADDR, std::string("ST_DISCARDS") + when,
       [this, after](const Response& response) {
         if (response.error || response.abandoned) return;
         (after ? discards_after_ : discards_before_) =
             (response.data & ARX_ST_DISCARDS_CAL_MASK) >> ARX_ST_DISCARDS_CAL_LSB;
       });
  read(ARX_CNT_SAT_ADDR, std::string("CNT_SAT") + when, [this, after](const Response& response) {
    if (response.error || response.abandoned) return;
    (after ? saturated_after_ : saturated_before_) = response.data;
  });
}

// Every burst passes SAT_MAX in exactly one window, the one that holds its middle word. That window
// must leave every ingress offset and gain as it was, while kept windows go on updating them.
void Link::check_cal_discards() {
  if (options_.cal_sat_words < 0.0 || options_.readback[0].set) return;
  if (discards_before_ < 0 || discards_after_ < 0 || saturated_before_ < 0 ||
      saturated_after_ < 0) {
    fail("ST_DISCARDS and CNT_SAT were not read on both sides of the bursts");
    return;
  }
  const long long window = cal_window();
  const long long period = options_.sat_len + options_.sat_gap;
  const long long last_middle = sat_at_ + (options_.sat_count - 1) * period + options_.sat_len / 2;
  char text[320];
  if (discard_first_ >= sat_at_) {
    snprintf(text, sizeof text, "the snapshot before the bursts fell at cycle %lld, after the "
             "first burst at %lld", discard_first_, sat_at_);
    fail(text);
    return;
  }
  if (discard_last_ <= last_middle + kIngressLag + kBoundaryMargin + window + kCorrectionLag) {
    snprintf(text, sizeof text, "the snapshot after the bursts fell at cycle %lld, before the "
             "window of the last burst had closed", discard_last_);
    fail(text);
    return;
  }

  const long long counted = discards_after_ - discards_before_;
  const long long windows = (discard_last_ - discard_first_) / window;
  const long long background =
      saturated_after_ - saturated_before_ - options_.sat_count * options_.sat_len * kLanes;
  snprintf(text, sizeof text,
           "ST_DISCARDS.CAL rose by %lld over %lld bursts of %lld rail words with SAT_MAX %lld, "
           "expected exactly one per burst (CNT_SAT outside the bursts %lld over about %lld "
           "windows)",
           counted, options_.sat_count, options_.sat_len, sat_limit_, background, windows);
  notes_.push_back(text);
  if (counted != options_.sat_count) fail(text);

  // window grid from the edges at which the corrections changed between the snapshots
  std::vector<long long> edges;
  for (long long edge : correction_edges_)
    if (edge > discard_first_ && edge < discard_last_) edges.push_back(edge);
  if (edges.empty()) {
    fail("no ingress offset or gain changed between the snapshots, so an unchanged correction "
         "proves nothing");
    return;
  }
  const long long phase = edges.front() % window;
  for (long long edge : edges) {
    if (edge % window != phase) {
      snprintf(text, sizeof text, "the ingress corrections changed at cycle %lld and at cycle "
               "%lld, which are not a whole number of windows apart", edges.front(), edge);
      fail(text);
      return;
    }
  }
  auto updated = [&edges](long long edge) {
    return std::find(edges.begin(), edges.end(), edge) != edges.end();
  };
  long long certain = 0;
  for (long long burst = 0; burst < options_.sat_count; ++burst) {
    const long long middle = sat_at_ + burst * period + options_.sat_len / 2 + kIngressLag;
    const long long end = middle + ((phase - kCorrectionLag - middle) % window + window) % window;
    std::vector<long long> ends{end};
    if (end - middle < kBoundaryMargin) ends.push_back(end + window);
    else if (middle - (end - window) <= kBoundaryMargin) ends.push_back(end - window);
    long long unchanged = 0;
    for (long long candidate : ends) unchanged += !updated(candidate + kCorrectionLag);
    if (ends.size() == 1) ++certain;
    if (unchanged == 0) {
      snprintf(text, sizeof text, "the ingress corrections changed at cycle %lld, at the end of "
               "the window discarded for burst %lld", ends.front() + kCorrectionLag, burst);
      fail(text);
    }
  }
  snprintf(text, sizeof text,
           "ingress corrections changed at %zu of about %lld window ends between the snapshots, "
           "with %lld of %lld bursts clear of a window boundary",
           edges.size(), windows, certain, options_.sat_count);
  notes_.push_back(text);
  if (certain == 0)
    fail("every burst fell near a window boundary, so no discarded window is known for certain");
}

long long Link::commit_edge_after(long long edge) const {
  for (long long commit : commit_edges_)
    if (commit >= edge) return commit;
  return -1;
}

long long Link::unwrapped_code_at(long long edge) const {
  if (edge < 1 || edge > (long long)code_history_.size()) return 0;
  return code_history_[size_t(edge - 1)];
}

// the word latency is the specification's and the symbol offset is the sampling phase rounded to
// the nearest symbol, so a word that does not match there is a latency or slip fault
void Link::find_alignment(long long index) {
  const WordInfo& info = word(index);
  const long long shift = llround(info.phase);
  int errors = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    const long long sample = info.first_sample + lane - 4 + shift;
    errors += int(field(top_->m_rx_data, 2 * lane, 2)) != expected_data(symbol(sample).data);
  }
  // a quarter wrong is far above any operating SNR and far below a misaligned word's three quarters
  if (errors > kLanes / 4) {
    if (!unaligned_reported_) {
      fail("m_rx_data does not match the transmitted stream " + std::to_string(kAdcToData) +
           " cycles after the ADC word at the sampled symbol (" + std::to_string(errors) +
           " of " + std::to_string(kLanes) + " symbols wrong)");
      probe(index);
    }
    unaligned_reported_ = true;
    aligned_ = false;
    return;
  }
  if (runs_ > 0 && shift != alignment_ && moves_++ < kReportLimit)
    notes_.push_back("sampled symbol moved by " + std::to_string(shift - alignment_) +
                     " symbols at cycle " + std::to_string(cycle_));
  alignment_ = shift;
  aligned_ = true;
  ++runs_;
}

// wide search of the delivered and slicer words, for the failure report only
void Link::probe(long long index) {
  const WordInfo& data_word = word(index);
  const WordInfo& slicer_word = word(cycle_ - kAdcToSlicer);
  const long long guess = llround(data_word.phase);
  for (int source = 0; source < 2; ++source) {
    const WordInfo& info = source ? slicer_word : data_word;
    long long best = 0;
    int best_errors = kLanes + 1;
    for (long long shift = guess - 3 * kLanes; shift <= guess + 3 * kLanes; ++shift) {
      int errors = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        const Symbol& sent = symbol(info.first_sample + lane - 4 + shift);
        errors += source
                      ? int(field(top_->rootp->arx_top__DOT__slicer_dec, 2 * lane, 2)) != sent.line
                      : int(field(top_->m_rx_data, 2 * lane, 2)) != expected_data(sent.data);
      }
      if (errors < best_errors) {
        best_errors = errors;
        best = shift;
      }
    }
    const int latency = source ? kAdcToSlicer : kAdcToData;
    char text[240];
    snprintf(text, sizeof text,
             "%s matches best %lld symbols from the sampled symbol, as if its latency were %.2f "
             "cycles against %d, %d of %d wrong",
             source ? "slicer_dec" : "m_rx_data", best - guess,
             latency - double(best - guess) / kLanes, latency, best_errors, kLanes);
    notes_.push_back(text);
  }
}

uint32_t Link::data_bits(int lane) const { return field(top_->m_rx_data, 2 * lane, 2); }

// the data symbol as m_rx_data carries it with the bit order in force
int Link::expected_data(int data) const {
  return in_force_.bit_swap ? ((data & 1) << 1) | (data >> 1) : data;
}

void Link::start_rx_reset() {
  reset_rx_at_ = cycle_;
  windows_.push_back({cycle_, cycle_ + kResetCycles + kResetValidBound, cycle_ + kResetCycles,
                      "rx_rst_n pulse"});
  top_->rx_rst_n = 0;
  zero_seen_ = false;
  note_rx_reset(true);
  status_causes_ |= ARX_INT_STATUS_RX_RESET_MASK;
  ++rx_resets_driven_;
}

// the settings of the bring-up are in force before the sequencer leaves signal detect
void Link::raise_sigdet() {
  top_->sig_det = 1;
  status_causes_ |= ARX_INT_STATUS_SIGNAL_LOSS_MASK;
  notes_.push_back("sig_det raised at cycle " + std::to_string(cycle_) +
                   ", after the bring-up COMMIT");
}

void Link::drive_events() {
  if (cycle_ == rx_reset_release_) {
    top_->rx_rst_n = 1;
    note_rx_reset(false);
  }
  run_stimuli();

  if (sigloss_at_ >= 0 && cycle_ == sigloss_at_) {
    top_->sig_det = 0;
    signal_on_ = false;
    add_event(ARX_INT_STATUS_SIGNAL_LOSS_MASK, "signal loss", 3.0);
  }
  if (sigloss_at_ >= 0 && cycle_ == sigloss_at_ + options_.sigloss_len) {
    top_->sig_det = 1;
    signal_on_ = true;
  }

  if (reset_rx_at_ >= 0 && cycle_ == reset_rx_at_ && top_->rx_rst_n) start_rx_reset();
  if (reset_rx_at_ >= 0 && cycle_ == reset_rx_at_ + kResetCycles) {
    top_->rx_rst_n = 1;
    note_rx_reset(false);
    take_in_force(in_force_reset());
    mon_commits_.push_back({cycle_, cycle_, int(ARX_MON_THR_PE_THR_RST)});
    prbs_clear();
    epoch_first_valid_ = -1;
    recommitted_ = false;
    after_rx_reset();
  }

  if (reset_p_at_ >= 0 && cycle_ == reset_p_at_) p_reset_low_ = 1;

  // saturation bursts reach the ingress with the word of the next edge
  for (long long burst = 0; sat_at_ >= 0 && burst < options_.sat_count; ++burst)
    if (cycle_ + 1 == sat_at_ + burst * (options_.sat_len + options_.sat_gap))
      add_event(ARX_INT_STATUS_SATURATION_MASK, "saturation burst", 8.0);

  if (skew_flip_at_ >= 0 && cycle_ == skew_flip_at_) {
    for (double& skew : skew_) skew = -skew;
    ++skew_flips_;
    notes_.push_back("skews of every slice inverted at cycle " + std::to_string(cycle_));
    skew_flip_at_ = options_.skew_flip_period > 0 ? cycle_ + options_.skew_flip_period : -1;
  }

  if (snr_step_at_ >= 0 && cycle_ + 1 == snr_step_at_) {
    set_snr(options_.step_snr, 0);
    normal_snr_ = options_.step_snr;
    notes_.push_back("SNR set to " + std::to_string(options_.step_snr) + " dB from the ADC word of "
                     "cycle " + std::to_string(cycle_ + 1));
  }
  if (gain_ramp_at_ >= 0 && cycle_ + 1 >= gain_ramp_at_ &&
      cycle_ + 1 <= gain_ramp_at_ + options_.gain_ramp_cycles) {
    if (cycle_ + 1 == gain_ramp_at_) {
      ramp_start_scale_ = scale_;
      notes_.push_back("analog gain ramp from the ADC word of cycle " + std::to_string(cycle_ + 1));
    }
    const double done = double(cycle_ + 1 - gain_ramp_at_) / double(options_.gain_ramp_cycles);
    scale_ = ramp_start_scale_ * (1.0 + (options_.gain_ramp_factor - 1.0) * done);
    signal_power_ = scale_ * scale_ * channel_.sampled_power();
    set_snr(options_.snr_db, tag_);
  }
  if (drop_at_ >= 0 && cycle_ + 1 == drop_at_) set_snr(options_.drop_snr, 1);
  if (drop_at_ >= 0 && cycle_ + 1 == drop_at_ + options_.drop_len) set_snr(normal_snr_, 0);
}

bool Link::done() const {
  if (hung_ || late_) return true;
  if (options_.cycles > 0 && cycle_ >= options_.cycles) return true;
  if (options_.symbols <= 0 || !valid_) return false;
  long long last = 0;
  for (const Window& window : windows_) last = std::max(last, window.last);
  if (idle_at_ >= 0) last = std::max(last, idle_at_ + options_.idle_len);
  if (reset_p_at_ >= 0) last = std::max(last, reset_p_at_ + 200);
  if (drop_at_ >= 0) last = std::max(last, drop_at_ + options_.drop_len + kDropTail);
  return cycle_ > last + 50 && counters_.symbols >= options_.symbols && !relock_pending_ &&
         apb_ == Apb::kIdle && queue_.empty() && actions_.empty() && !traffic_running_ &&
         !handler_busy_ && bring_up_done_ && recommitted_ && stimuli_done() &&
         (!options_.snr_check.set || snr_checked_) &&
         (!options_.readback[1].set || readback_[1].done || readback_[1].bad) &&
         gain_writes_done() && timeout_done() && main_force_done() &&
         (snr_step_at_ < 0 || cycle_ > snr_step_at_) &&
         (gain_ramp_at_ < 0 || cycle_ > gain_ramp_at_ + options_.gain_ramp_cycles) &&
         (!options_.rails_check || settled_from_ < 0 || cycle_ >= settled_from_ + kRailSpan) &&
         (!options_.force.set ||
          (release_last_ >= 0 &&
           cycle_ > release_last_ + (options_.adapt_freeze == 7 ? 8 * kTableDrain : kAdaptOnWait)));
}

void Link::finish() {
  check_range_end();
  check_stage_bounds();
  check_timeout();
  check_main_force();
  if (moves_ > kReportLimit)
    notes_.push_back("alignment moved " + std::to_string(moves_) + " times in all");
  if (lock_cycle_ < 0) {
    fail("m_rx_valid never rose");
    return;
  }
  if (options_.symbols > 0 && counters_.symbols < options_.symbols && !hung_)
    fail("run ended after " + std::to_string(counters_.symbols) + " of " +
         std::to_string(options_.symbols) + " symbols");
  if (wraps_ < options_.min_wraps)
    fail(std::to_string(wraps_) + " phase wraps while valid, at least " +
         std::to_string(options_.min_wraps) + " required");
  if (options_.expect_errors >= 0 && counters_.symbol_errors != options_.expect_errors)
    fail(std::to_string(counters_.symbol_errors) + " delivered symbol errors, expected " +
         std::to_string(options_.expect_errors));
  if (options_.inject.set && options_.expect_errors >= 1) {
    // precoding turns one wrong line symbol into two wrong data symbols, one bit each
    std::vector<long long> expected{inject_symbol_};
    if (options_.precode) expected.push_back(inject_symbol_ + 1);
    if (error_symbols_ != expected) {
      std::string seen;
      for (long long index : error_symbols_) seen += " " + std::to_string(index);
      fail("delivered errors at symbols" + (seen.empty() ? std::string(" none") : seen) +
           ", expected at " + std::to_string(inject_symbol_) +
           (options_.precode ? " and the symbol after it" : ""));
    }
    if (options_.precode ? counters_.bit_errors != 2 : counters_.bit_errors > 2)
      fail(std::to_string(counters_.bit_errors) + " bit errors from one injected symbol");
  }
  if (!bring_up_done_) fail("the bring-up through the registers did not finish");
  if (!recommitted_) fail("the sets were not committed again after rx_rst_n");
  if (apb_ != Apb::kIdle || !queue_.empty())
    fail(std::to_string(queue_.size() + (apb_ != Apb::kIdle)) + " apb transfers did not complete");
  if (options_.traffic.set && traffic_rounds_ < 4)
    fail(std::to_string(traffic_rounds_) + " rounds of register writes in traffic, at least 4 "
         "required");
  check_switches();
  if (options_.commit_fields.set) {
    for (int set = 0; set < int(ARX_SETS); ++set)
      if (set_commits_[set] < 2)
        fail("set " + std::to_string(set) + " committed alone " +
             std::to_string(set_commits_[set]) + " times in traffic, at least twice required");
  }
  for (const Event& event : events_)
    if ((event.bit & options_.irq_enable) && !event.raised && !event.optional)
      fail(std::string("no interrupt for ") + event.name);
  // a random scenario need not draw an event of an enabled interrupt
  bool irq_due = !scenario();
  for (const Event& event : events_) irq_due |= (event.bit & options_.irq_enable) && !event.optional;
  if (options_.irq_enable && irq_due && interrupts_ == 0) fail("no interrupt was taken");
  if (drop_at_ >= 0 && relock_reason_ != "SNR drop")
    fail("the SNR drop did not make the link leave data valid");
  if (model_ && model_words_ == 0) fail("no word was compared with the model");
  if (idle_at_ >= 0 && !idle_measured_) fail("the single-level run did not finish while valid");
  if (sigloss_at_ >= 0 && cycle_ <= sigloss_at_ + options_.sigloss_len)
    fail("the run ended before signal returned");
  if (reset_rx_at_ >= 0 && cycle_ <= reset_rx_at_ + kResetCycles)
    fail("the run ended before rx_rst_n rose");
  if ((reset_p_at_ >= 0 || options_.reset_p_commit.set) && p_resets_ == 0)
    fail("the presetn pulse was not driven");
  if (p_reset_reads_ + p_reset_reads_cut_ != p_resets_)
    fail(std::to_string(p_resets_) + " presetn pulses, but the first CTRL read after a release "
         "completed " + std::to_string(p_reset_reads_) + " times and was cut by the next pulse " +
         std::to_string(p_reset_reads_cut_) + " times");
  if (options_.reset_rx_commit.set && rx_resets_driven_ == 0)
    fail("the rx_rst_n pulse was not driven");
  if (relock_pending_) fail("no relock after " + relock_reason_);

  if (options_.min_snapshots > 0 && mon_snapshots_traffic_ < options_.min_snapshots)
    fail(std::to_string(mon_snapshots_traffic_) +
         " snapshots in traffic had their monitor counters compared, " +
         std::to_string(options_.min_snapshots) + " required");

  // adaptation and calibration
  if (options_.min_commits > 0 && commits_ < options_.min_commits)
    fail(std::to_string(commits_) + " commits while valid, at least " +
         std::to_string(options_.min_commits) + " required");
  if (options_.wrap_commit.set && coincidences_ == 0)
    fail("no phase wrap fell on a commit edge while valid");
  if (options_.freeze && !freeze_checked_)
    fail("the single-level run did not outlast the settling time of the freeze check");
  if (options_.trim_centre && trim_checks_ == 0) fail("the skew trims were never checked");
  if (options_.trim_centre) {
    char text[200];
    snprintf(text, sizeof text,
             "re-centrings of the skew trims: %lld down and %lld up, %lld and %lld of them while "
             "valid",
             recentres_down_, recentres_up_, recentres_valid_down_, recentres_valid_up_);
    notes_.push_back(text);
    char sums[200];
    snprintf(sums, sizeof sums, "trim sums reached exactly %d %lld times and exactly %d %lld times",
             kRecentreBound, sums_on_bound_, 1 - kRecentreBound, sums_inside_bound_);
    if (bound_first_ >= 0)
      notes_.push_back(std::string(sums) + ", the first at cycle " + std::to_string(bound_first_));
    else
      notes_.push_back(sums);
    if (recentres_both_ >= 0)
      notes_.push_back("re-centrings in both directions while valid by cycle " +
                       std::to_string(recentres_both_));
    // a bound one code off shows only where a sum lands on 36 or on -35
    if (options_.min_recentres > 0 && sums_on_bound_ + sums_inside_bound_ == 0)
      fail(std::string(sums) + ", so re-centring bounds one code off would pass");
    if (recentres_valid_down_ < options_.min_recentres ||
        recentres_valid_up_ < options_.min_recentres)
      fail(std::string(text) + ", at least " + std::to_string(options_.min_recentres) +
           " of each required while valid");
  }
  if (options_.skew_flip.set && skew_flips_ == 0) fail("the skews were never inverted");
  if (options_.skew_interval >= 0) {
    char text[240];
    snprintf(text, sizeof text,
             "%zu skew steps with CAL_SKEW.INTERVAL %d, %lld pairs checked against the windows "
             "kept between them, at most %lld kept windows apart",
             skew_steps_.size(), options_.skew_interval, skew_pairs_, skew_longest_);
    notes_.push_back(text);
    if (skew_pairs_ < kMinSkewPairs)
      fail(std::string(text) + ", at least " + std::to_string(kMinSkewPairs) + " pairs required");
  }
  check_cal_discards();
  if (options_.readback[0].set) check_readback();
  for (const GainWrite& entry : gain_writes_)
    if (!entry.checked) fail("the " + entry.name + " did not finish before the run ended");
  if (snr_step_at_ >= 0 && cycle_ <= snr_step_at_) fail("the run ended before the SNR step");
  if (gain_ramp_at_ >= 0 && cycle_ <= gain_ramp_at_ + options_.gain_ramp_cycles)
    fail("the run ended before the end of the gain ramp");
  if (options_.stage_trace && stage_polls_ == 0) fail("the stage trace read no ST_LINK snapshot");
  if (options_.rails_check) {
    const bool settled = settled_from_ >= 0;
    const long long samples = settled ? settled_samples_ : rail_samples_;
    const long long adc_count = settled ? settled_adc_rails_ : adc_rails_;
    const long long ingress_count = settled ? settled_ingress_rails_ : ingress_rails_;
    const double adc = samples ? double(adc_count) / double(samples) : 0.0;
    const double ingress = samples ? double(ingress_count) / double(samples) : 0.0;
    char text[240];
    snprintf(text, sizeof text,
             "samples at the rails from %s on: %.3e at the ingress output against %.3e at the ADC "
             "output, over %lld samples",
             settled ? ("cycle " + std::to_string(settled_from_)).c_str() : "data valid", ingress,
             adc, samples);
    if (samples == 0) fail("no sample was counted for the rail check");
    else if (ingress_count > adc_count) fail(text);
  }
  if (scenario()) {
    check_group_windows();
    if (stimulus_next_ < stimuli_.size())
      fail("the run ended before " + std::to_string(stimuli_.size() - stimulus_next_) +
           " scenario events");
    std::string fired;
    for (const auto& entry : stimuli_fired_)
      fired += " " + entry.first + " " + std::to_string(entry.second);
    std::string skipped;
    for (const auto& entry : stimuli_skipped_)
      skipped += " " + entry.first + " " + std::to_string(entry.second);
    notes_.push_back("scenario events applied:" + (fired.empty() ? std::string(" none") : fired) +
                     (skipped.empty() ? "" : ", not applied:" + skipped));
    notes_.push_back("scenario checks: " + std::to_string(snapshots_checked_) +
                     " snapshots checked (" + std::to_string(snapshots_skipped_) +
                     " met a reset or a valid gap, " + std::to_string(mon_snapshots_checked_) +
                     " with the monitor counters against the model and " +
                     std::to_string(mon_snapshots_partial_) + " without), " +
                     std::to_string(indirect_checked_) +
                     " trims read back, " + std::to_string(freezes_checked_) + " freezes and " +
                     std::to_string(forces_checked_) + " forces checked, " +
                     std::to_string(rx_resets_driven_) + " rx_rst_n and " +
                     std::to_string(p_resets_) + " presetn pulses");
  }
  if (options_.blind_rho >= 0.0 && blind_ends_ == 0) fail("no decision-free phase ended");
  if (options_.snr_check.set && !snr_checked_) fail("SNR_SUM was never checked");
  check_force();
  if (options_.trim_centre && !trims_moved_)
    fail("no skew trim moved after lock, so the trim check proves nothing");
  if (options_.trim_tolerance >= 0.0) {
    double mean = 0.0;
    double residual[36];
    for (int s = 0; s < 36; ++s) {
      residual[s] = skew_[s] * 512.0 + seen_.trim[s];
      mean += residual[s] / 36.0;
    }
    double worst = 0.0;
    int worst_slice = 0;
    for (int s = 0; s < 36; ++s) {
      if (std::fabs(residual[s] - mean) > worst) {
        worst = std::fabs(residual[s] - mean);
        worst_slice = s;
      }
    }
    char text[200];
    snprintf(text, sizeof text,
             "skew left after the trims, less its mean of %.2f codes: at most %.2f codes "
             "(slice %d, skew %.4f UI, trim %d)",
             mean, worst, worst_slice, skew_[worst_slice], seen_.trim[worst_slice]);
    notes_.push_back(text);
    if (worst > options_.trim_tolerance)
      fail(std::string(text) + ", bound " + std::to_string(options_.trim_tolerance));
  }
  if (options_.count_from >= 0 && counters_.symbols == 0)
    fail("no symbol was counted after the first " + std::to_string(options_.count_from) +
         " valid cycles");
  if (options_.max_ser >= 0.0) {
    const double ser =
        counters_.symbols ? double(counters_.symbol_errors) / double(counters_.symbols) : 1.0;
    if (!counters_.symbols || ser > options_.max_ser) {
      char text[160];
      snprintf(text, sizeof text, "detector SER %.3e in %lld symbols, bound %.3e", ser,
               counters_.symbols, options_.max_ser);
      fail(text);
    }
  }
}

// least and largest e^2 over the lanes of each final-slicer word, from the model's own slicer
void Link::record_squares() {
  const long long index = cycle_ - kAdcToRetime;
  if (index < 0) return;
  const WordInfo& info = word(index);
  if (size_t(index) >= square_low_.size()) {
    square_low_.resize(size_t(index) + 4096, -1);
    square_high_.resize(size_t(index) + 4096, -1);
  }
  if (info.index != index || info.model.final_err.empty()) return;
  int low = 1 << 30;
  int high = 0;
  for (int16_t error : info.model.final_err) {
    low = std::min(low, int(error) * int(error));
    high = std::max(high, int(error) * int(error));
  }
  square_low_[size_t(index)] = low;
  square_high_[size_t(index)] = high;

  // the errors are only worth using when the design decided as the model did
  const WordInfo& final_word = word(cycle_ - kAdcToFinal);
  if (!valid_ || final_word.model.final_dec.empty() || final_reported_) return;
  for (int lane = 0; lane < kLanes; ++lane) {
    const int decision = int(field(top_->rootp->arx_top__DOT__final_dec, 2 * lane, 2));
    if (decision != final_word.model.final_dec[size_t(lane)]) {
      final_reported_ = true;
      fail("final_dec lane " + std::to_string(lane) + " is " + std::to_string(decision) +
           ", the model decides " + std::to_string(final_word.model.final_dec[size_t(lane)]));
      return;
    }
  }
}

void Link::snr_check() {
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot for SNR_SUM",
        [this](const Response& response) {
          snapshot_first_ = response.first_cycle;
          snapshot_last_ = response.last_cycle;
        });
  read(ARX_SNR_SUM_ADDR, "SNR_SUM", [this](const Response& response) {
    snr_checked_ = true;
    if (response.error || snapshot_first_ < 0) {
      fail("SNR_SUM could not be read after its snapshot");
      return;
    }
    check_snr_sum(response.data);
  });
}

// The lane that the monitor takes from each word is not specified, and neither is the word that
// starts its window, so the sum is bounded by the least and largest square of every word over
// every window that can have closed last before the snapshot. With every lane and word alike the
// two bounds meet.
void Link::check_snr_sum(uint32_t sum) {
  const int shift =
      options_.snr_window >= 0 ? options_.snr_window : int(ARX_MON_CTRL_SNR_WINDOW_RST);
  const long long window = 1LL << shift;
  const long long last_end = snapshot_last_ - kAdcToFinal;
  const long long first_end = snapshot_first_ - kAdcToFinal - window - 32;

  // valid words from the start of the earliest window on
  std::vector<long long> words;
  long long index = last_end;
  long long count = 0;
  while (index >= 0 && count < window + (last_end - first_end) + 1) {
    const size_t valid_at = size_t(index + kAdcToFfe);
    if (valid_at < final_valid_.size() && final_valid_[valid_at]) {
      words.push_back(index);
      ++count;
    }
    --index;
  }
  std::reverse(words.begin(), words.end());
  const uint64_t top = 0xffffffffull;
  uint64_t low = top;
  uint64_t high = 0;
  bool bounded = false;
  for (size_t end = size_t(window) - 1; end < words.size(); ++end) {
    if (words[end] < first_end) continue;
    uint64_t window_low = 0;
    uint64_t window_high = 0;
    for (size_t at = end + 1 - size_t(window); at <= end; ++at) {
      const size_t word_index = size_t(words[at]);
      if (word_index >= square_low_.size() || square_low_[word_index] < 0) {
        fail("SNR_SUM cannot be bounded, the model has no errors for word " +
             std::to_string(words[at]));
        return;
      }
      window_low += uint64_t(square_low_[word_index]);
      window_high += uint64_t(square_high_[word_index]);
    }
    low = std::min(low, std::min(window_low, top));
    high = std::max(high, std::min(window_high, top));
    bounded = true;
  }
  if (!bounded) {
    fail("SNR_SUM cannot be bounded, fewer than " + std::to_string(window) +
         " valid words before the snapshot");
    return;
  }
  char text[300];
  snprintf(text, sizeof text,
           "SNR_SUM %u from the snapshot of cycles %lld to %lld, window of 2^%d samples, expected "
           "%llu to %llu from the model's final-slicer errors",
           sum, snapshot_first_, snapshot_last_, shift, (unsigned long long)low,
           (unsigned long long)high);
  notes_.push_back(text);
  if (sum < low || sum > high) fail(text);
  if (high == 0) fail(std::string(text) + ", so a window of any length would pass");
  if (low == high && square_low_[size_t(words.back())] > 0) {
    const int square = square_low_[size_t(words.back())];
    snprintf(text, sizeof text,
             "every lane of every word in the window has e^2 = %d, so SNR_SUM holds %.3f samples",
             square, double(sum) / square);
    notes_.push_back(text);
  }
}

// forced values are the values in force, read back from the snapshot, with a small change
void Link::force_step() {
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot before the force");
  for (unsigned n = 0; n < ARX_ST_TAP_COUNT; ++n)
    read(ARX_ST_TAP_ADDR(n), "ST_TAP before the force", [this, n](const Response& response) {
      force_base_.coef[n] = int16_t(signed_of(response.data, ARX_ST_TAP_VALUE_MASK));
    });
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    read(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL before the force", [this, n](const Response& response) {
      force_base_.level[n] = int16_t(signed_of(response.data, ARX_ST_LEVEL_VALUE_MASK));
    });
  read(ARX_ST_RHO_ADDR, "ST_RHO before the force", [this](const Response& response) {
    force_base_.rho =
        int16_t((response.data & ARX_ST_RHO_RHO_MASK) >> __builtin_ctz(ARX_ST_RHO_RHO_MASK));
    force_write();
  });
}

// forced values near those of base written to the force set, and what the adaptation commits from
// them: the main tap pinned, c(-1), c(+1) and rho in their windows
Observed Link::write_force_values(const Observed& base) {
  Observed value = base;
  value.coef[2] = int16_t(value.coef[2] - 2);
  value.coef[6] = int16_t(value.coef[6] + 2);
  value.level[0] = int16_t(value.level[0] - 2);
  value.level[1] = int16_t(value.level[1] - 1);
  value.level[2] = int16_t(value.level[2] + 1);
  value.level[3] = int16_t(value.level[3] + 2);
  value.rho = int16_t(value.rho + 2);

  for (unsigned n = 0; n < ARX_FORCE_TAP_COUNT; ++n)
    write(ARX_FORCE_TAP_ADDR(n), with_field(0, ARX_FORCE_TAP_VALUE_MASK, uint32_t(value.coef[n])),
          "FORCE_TAP" + std::to_string(n));
  for (unsigned n = 0; n < ARX_FORCE_LEVEL_COUNT; ++n)
    write(ARX_FORCE_LEVEL_ADDR(n),
          with_field(0, ARX_FORCE_LEVEL_VALUE_MASK, uint32_t(value.level[n])),
          "FORCE_LEVEL" + std::to_string(n));
  write(ARX_FORCE_RHO_ADDR, with_field(0, ARX_FORCE_RHO_VALUE_MASK, uint32_t(value.rho)),
        "FORCE_RHO");

  const uint32_t pre = shadow(ARX_ADAPT_PRE_ADDR);
  const uint32_t post = shadow(ARX_ADAPT_POST_ADDR);
  auto clamp = [](int v, int low, int high) { return std::min(std::max(v, low), high); };
  Observed forced = value;
  for (int i = 0; i < 16; ++i) forced.coef[i] = int16_t(clamp(value.coef[i], -512, 511));
  forced.coef[3] = int16_t(clamp(value.coef[3], signed_of(pre, ARX_ADAPT_PRE_MIN_MASK),
                                 signed_of(pre, ARX_ADAPT_PRE_MAX_MASK)));
  forced.coef[5] = int16_t(clamp(value.coef[5], signed_of(post, ARX_ADAPT_POST_MIN_MASK),
                                 signed_of(post, ARX_ADAPT_POST_MAX_MASK)));
  forced.coef[4] = int16_t(signed_of(shadow(ARX_ADAPT_MAIN_ADDR), ARX_ADAPT_MAIN_MAIN_MASK));
  for (int j = 0; j < 4; ++j) forced.level[j] = int16_t(clamp(value.level[j], -512, 511));
  const int cap = std::min(127, int(field_of(shadow(ARX_ADAPT_RHO_ADDR), ARX_ADAPT_RHO_MAX_MASK)));
  forced.rho = int16_t(clamp(value.rho, 0, cap));
  return forced;
}

void Link::force_write() {
  force_value_ = write_force_values(force_base_);

  const uint32_t control = with_field(shadow(ARX_ADAPT_CTRL_ADDR), ARX_ADAPT_CTRL_FORCE_MASK,
                                     uint32_t(options_.force_groups));
  write(ARX_ADAPT_CTRL_ADDR, control, "ADAPT_CTRL force");
  write(ARX_COMMIT_ADDR, (1u << ARX_SET_ADAPT) | (1u << ARX_SET_FORCE),
        "COMMIT of the adaptation and force sets", [this](const Response& response) {
          if (response.error) fail("the force commit completed with pslverr");
          force_first_ = response.first_cycle;
          force_last_ = response.last_cycle;
          notes_.push_back("force written from cycle " + std::to_string(force_first_) + " to " +
                           std::to_string(force_last_));
          schedule(force_last_ + 3 * (kTableDrain + 1), [this]() { force_readback(); });
          schedule(force_last_ + options_.force_hold, [this]() { release_armed_ = cycle_; });
        });
}

// ST_TAP, ST_LEVEL and ST_RHO give the values of the last commit, which carries the forced values
// of every forced group while the force is held
void Link::force_readback() {
  auto seen = std::make_shared<Observed>();
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot while forced");
  for (unsigned n = 0; n < ARX_ST_TAP_COUNT; ++n)
    read(ARX_ST_TAP_ADDR(n), "ST_TAP while forced", [seen, n](const Response& response) {
      seen->coef[n] = int16_t(signed_of(response.data, ARX_ST_TAP_VALUE_MASK));
    });
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    read(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL while forced", [seen, n](const Response& response) {
      seen->level[n] = int16_t(signed_of(response.data, ARX_ST_LEVEL_VALUE_MASK));
    });
  read(ARX_ST_RHO_ADDR, "ST_RHO while forced", [this, seen](const Response& response) {
    seen->rho = int16_t(field_of(response.data, ARX_ST_RHO_RHO_MASK));
    const int groups = options_.force_groups;
    std::string wrong;
    if ((groups & 1) && !std::equal(seen->coef, seen->coef + 16, force_value_.coef))
      wrong += " ST_TAP";
    if ((groups & 2) && !std::equal(seen->level, seen->level + 4, force_value_.level))
      wrong += " ST_LEVEL";
    if ((groups & 4) && seen->rho != force_value_.rho) wrong += " ST_RHO";
    ++force_readbacks_;
    if (!wrong.empty())
      fail("snapshot at cycle " + std::to_string(response.first_cycle) +
           " while the force is held:" + wrong + " differ from the forced values");
    else
      notes_.push_back("snapshot at cycle " + std::to_string(response.first_cycle) +
                       " while the force is held reads the forced values");
  });
}

// the release goes out right behind a commit, so that it falls between two commit slots
void Link::force_release() {
  const uint32_t control = with_field(shadow(ARX_ADAPT_CTRL_ADDR), ARX_ADAPT_CTRL_FORCE_MASK, 0);
  write(ARX_ADAPT_CTRL_ADDR, control, "ADAPT_CTRL force released");
  write(ARX_COMMIT_ADDR, 1u << ARX_SET_ADAPT, "COMMIT of the adaptation set, force released",
        [this](const Response& response) {
          if (response.error) fail("the release commit completed with pslverr");
          release_first_ = response.first_cycle;
          release_last_ = response.last_cycle;
          notes_.push_back("force released from cycle " + std::to_string(release_first_) +
                           " to " + std::to_string(release_last_) + ", after the commit edge " +
                           std::to_string(release_slot_));
        });
}

// A held force requests a commit at every edge, so commits come exactly one drain apart. The
// request of the last forced edge is still pending after the release, so exactly one commit
// follows it, and with every group frozen nothing requests a commit after that.
void Link::check_force() {
  if (!options_.force.set) return;
  if (force_first_ < 0 || release_last_ < 0) {
    fail("the force and its release were not both written");
    return;
  }
  const int groups = options_.force_groups;
  auto carries = [this](const Observed& seen, int group) {
    if (group == 1) return std::equal(seen.coef, seen.coef + 16, force_value_.coef);
    if (group == 2) return std::equal(seen.level, seen.level + 4, force_value_.level);
    return seen.rho == force_value_.rho;
  };
  auto unchanged = [this](const Observed& seen, int group) {
    if (group == 1) return std::equal(seen.coef, seen.coef + 16, force_base_.coef);
    if (group == 2) return std::equal(seen.level, seen.level + 4, force_base_.level);
    return seen.rho == force_base_.rho;
  };
  const char* names[3] = {"taps", "targets", "rho"};
  const bool frozen = options_.adapt_freeze == 7;
  const long long slot = kTableDrain + 1;

  // with every group frozen, no commit between the bring-up and the force
  if (frozen)
    for (long long edge : commit_edges_)
      if (edge > bring_up_last_ + slot && edge < force_first_) {
        fail("commit at edge " + std::to_string(edge) +
             " with every group frozen and no force written");
        break;
      }

  // the first commit with any forced value carries every forced value
  size_t first = commit_history_.size();
  for (size_t n = 0; n < commit_history_.size(); ++n) {
    const auto& entry = commit_history_[n];
    if (entry.first < force_first_) continue;
    bool any = false;
    for (int g = 0; g < 3; ++g) any |= ((groups >> g) & 1) && carries(entry.second, 1 << g);
    if (any) {
      first = n;
      break;
    }
  }
  if (first == commit_history_.size()) {
    fail("no commit after the force write carried the forced values");
    return;
  }
  const long long forced_edge = commit_history_[first].first;
  if (forced_edge > force_last_ + slot)
    fail("the forced values were committed at edge " + std::to_string(forced_edge) +
         ", later than one drain after the force write ended at " + std::to_string(force_last_));
  for (int g = 0; g < 3; ++g) {
    const Observed& seen = commit_history_[first].second;
    if (((groups >> g) & 1) && !carries(seen, 1 << g))
      fail(std::string("the commit at edge ") + std::to_string(forced_edge) +
           " carries forced values but not the forced " + names[g] +
           ", so they would reach different words");
    if (!((groups >> g) & 1) && frozen && !unchanged(seen, 1 << g))
      fail(std::string("the frozen ") + names[g] + " changed in the forced commit at edge " +
           std::to_string(forced_edge));
  }
  notes_.push_back("forced values committed at edge " + std::to_string(forced_edge));

  // commits while the force is held, one drain apart and each with the forced values
  long long previous = forced_edge;
  long long held = 0;
  for (size_t n = first + 1; n < commit_history_.size(); ++n) {
    const long long edge = commit_history_[n].first;
    if (edge > release_slot_) break;
    ++held;
    bool kept = true;
    for (int g = 0; g < 3; ++g)
      kept &= !((groups >> g) & 1) || carries(commit_history_[n].second, 1 << g);
    if (!kept || edge - previous != slot) {
      fail("commit at edge " + std::to_string(edge) + ", " + std::to_string(edge - previous) +
           " edges after the one before, while the force is held" +
           (kept ? "" : ", without the forced values"));
      break;
    }
    previous = edge;
  }
  if (held == 0) fail("no commit came while the force was held, so the repeat is not checked");

  // the release falls between two slots, then exactly the pending commit follows
  if (release_first_ <= release_slot_ || release_last_ >= release_slot_ + slot) {
    fail("the release transfer ran from cycle " + std::to_string(release_first_) + " to " +
         std::to_string(release_last_) + ", not between the commit slots at " +
         std::to_string(release_slot_) + " and " + std::to_string(release_slot_ + slot));
    return;
  }
  if (force_readbacks_ == 0) fail("the forced values were not read back while the force was held");

  // with adaptation running, window commits go on after the release
  if (!frozen) {
    long long later = 0;
    for (const auto& entry : commit_history_) later += entry.first > release_slot_ + slot;
    if (later == 0)
      fail("no commit after the release and its pending commit, so the groups did not adapt on");
    else
      notes_.push_back(std::to_string(later) + " commits after the release and its pending commit");
    return;
  }
  std::vector<long long> after;
  for (const auto& entry : commit_history_)
    if (entry.first > release_slot_) after.push_back(entry.first);
  std::string list;
  for (long long edge : after) list += " " + std::to_string(edge);
  if (after.size() != 1 || after[0] != release_slot_ + slot)
    fail("commits after the release at edges" + (list.empty() ? std::string(" none") : list) +
         ", expected the pending one alone at edge " + std::to_string(release_slot_ + slot) +
         " with every group frozen");
  else
    notes_.push_back("one commit after the release, at edge" + list + ", and none in the " +
                     std::to_string(cycle_ - after[0]) + " cycles after it");
}


// ADC words of the valid span, the ingress output from the model's ingress with the corrections that
// the replay takes from ingress_offset and ingress_gain
void Link::count_rails() {
  const WordInfo& info = word(cycle_);
  if (info.index != cycle_ || excused(cycle_)) return;
  std::vector<int16_t> out(size_t(kLanes), 0);
  std::vector<uint8_t> flags(size_t(kLanes), 0);
  arx::ingress_word(kLanes, info.adc.data(), seen_.offset, seen_.gain, out.data(), flags.data());
  for (int lane = 0; lane < kLanes; ++lane) {
    const int adc = info.adc[size_t(lane)];
    const int ingress = out[size_t(lane)];
    adc_rails_ += adc == 127 || adc == -128;
    ingress_rails_ += ingress == 127 || ingress == -128;
    adc_peak_ = std::max(adc_peak_, std::abs(adc));
    ingress_peak_ = std::max(ingress_peak_, std::abs(ingress));
    if (settled_from_ >= 0 && cycle_ >= settled_from_) {
      settled_adc_rails_ += adc == 127 || adc == -128;
      settled_ingress_rails_ += ingress == 127 || ingress == -128;
    }
  }
  rail_samples_ += kLanes;
  if (settled_from_ >= 0 && cycle_ >= settled_from_) settled_samples_ += kLanes;
}

void Link::watch_stage() {
  const int stage = int(top_->rootp->arx_top__DOT__seq_state);
  if (stage == stage_last_ || stage < 0 || stage >= kStages) return;
  if (stage_last_ >= 0) stage_cycles_[size_t(stage_last_)] += cycle_ - stage_since_;
  stage_since_ = cycle_;
  stage_last_ = stage;
  if (stage_entered_[size_t(stage)] < 0) stage_entered_[size_t(stage)] = cycle_;
  ++stage_entries_[size_t(stage)];
}

// A snapshot and an ST_LINK read go ahead of the bring-up writes, a few cycles apart, until data
// valid, so every stage of the cold start is bracketed by two snapshots.
void Link::stage_poll() {
  if (stage_trace_done_ || hung_ || late_ || valid_) {
    stage_trace_done_ = true;
    return;
  }
  auto edges = std::make_shared<std::pair<long long, long long>>(-1, -1);
  Transfer snapshot;
  snapshot.write = true;
  snapshot.address = ARX_COMMAND_ADDR;
  snapshot.data = ARX_COMMAND_SNAPSHOT_MASK;
  snapshot.label = "COMMAND snapshot of the stage trace";
  snapshot.done = [edges](const Response& response) {
    if (!response.error && !response.abandoned)
      *edges = {response.first_cycle, response.last_cycle};
  };
  Transfer link;
  link.address = ARX_ST_LINK_ADDR;
  link.label = "ST_LINK of the stage trace";
  link.done = [this, edges](const Response& response) {
    if (!response.error && !response.abandoned && edges->first >= 0) {
      ++stage_polls_;
      const int stage = int(field_of(response.data, ARX_ST_LINK_STATE_MASK));
      if (stage < kStages && stage_by_[size_t(stage)] < 0) {
        stage_by_[size_t(stage)] = edges->second;
        stage_after_[size_t(stage)] = stage_snapshot_last_;
      }
      stage_snapshot_last_ = edges->first;
      if (field_of(response.data, ARX_ST_LINK_LINK_UP_MASK)) stage_trace_done_ = true;
    }
    schedule(cycle_ + kStagePollGap, [this]() { stage_poll(); });
  };
  queue_.push_front(std::move(link));
  queue_.push_front(std::move(snapshot));
}

void Link::print_report() const {
  printf("samples at the 8-bit rails from data valid on: ADC output %lld of %lld (%.3e), ingress "
         "output %lld (%.3e), largest magnitude %d and %d; the ingress output is the model's "
         "ingress with the corrections seen at ingress_offset and ingress_gain\n",
         adc_rails_, rail_samples_,
         rail_samples_ ? double(adc_rails_) / double(rail_samples_) : 0.0, ingress_rails_,
         rail_samples_ ? double(ingress_rails_) / double(rail_samples_) : 0.0, adc_peak_,
         ingress_peak_);
#if ARX_NETLIST
  printf("background gain steps: not observed in the netlist build\n");
#else
  printf("background gain steps: %d\n", int(top_->rootp->arx_top__DOT__gain_steps));
#endif
  if (settled_from_ >= 0)
    printf("samples at the 8-bit rails from cycle %lld on, after the settling of the SNR step or "
           "the gain ramp: ADC output %lld of %lld (%.3e), ingress output %lld (%.3e)\n",
           settled_from_, settled_adc_rails_, settled_samples_,
           settled_samples_ ? double(settled_adc_rails_) / double(settled_samples_) : 0.0,
           settled_ingress_rails_,
           settled_samples_ ? double(settled_ingress_rails_) / double(settled_samples_) : 0.0);
  printf("samples at the 8-bit rails at the ADC output over the whole run: %lld of %lld (%.3e)\n",
         run_adc_rails_, run_samples_,
         run_samples_ ? double(run_adc_rails_) / double(run_samples_) : 0.0);
  if (!options_.stage_trace) return;
  static const char* const names[kStages] = {"signal detect", "ADC calibration",
                                             "frequency acquisition", "phase lock",
                                             "FFE adaptation", "detector enable", "data valid"};
  const long long origin = kResetCycles;
  printf("sequencer stages, cycles counted from rx_rst_n release (%lld ST_LINK snapshots)\n",
         stage_polls_);
  for (int stage = 0; stage < kStages; ++stage) {
    const size_t s = size_t(stage);
    char seen[120];
    if (stage_by_[s] < 0)
      snprintf(seen, sizeof seen, "not seen in a snapshot");
    else if (stage_after_[s] < 0)
      snprintf(seen, sizeof seen, "in ST_LINK by the snapshot of cycle %lld",
               stage_by_[s] - origin);
    else
      snprintf(seen, sizeof seen, "entered after cycle %lld and by cycle %lld in ST_LINK",
               stage_after_[s] - origin, stage_by_[s] - origin);
    if (stage_entered_[s] < 0)
      printf("  stage %d %-21s never entered, %s\n", stage, names[stage], seen);
    else
      printf("  stage %d %-21s %s, seq_state at cycle %lld (%d entries)\n", stage, names[stage],
             seen, stage_entered_[s] - origin, stage_entries_[s]);
  }
  if (stage_entries_[4] == 0)
    printf("FFE adaptation stage: never entered\n");
  else if (stage_last_ == 4)
    printf("FFE adaptation stage: not left by the end of the run, %d entries\n",
           stage_entries_[4]);
  else
    printf("FFE adaptation stage: %lld cycles of seq_state over %d entries\n", stage_cycles_[4],
           stage_entries_[4]);
}

// the event that a readback must lie inside, as ADC word cycles
bool Link::readback_event(long long* first, long long* last, std::string* why) const {
  if (idle_at_ >= 0) {
    *first = idle_at_;
    *last = idle_at_ + options_.idle_len - 1;
    return true;
  }
  if (sat_at_ >= 0) {
    const long long period = options_.sat_len + options_.sat_gap;
    *first = sat_at_;
    *last = sat_at_ + (options_.sat_count - 1) * period + options_.sat_len - 1;
    return true;
  }
  *why = "no single-level run or burst train has been placed";
  return false;
}

// every offset and gain through IND_ADDR and IND_DATA, after a snapshot of ST_DISCARDS
void Link::cal_readback(int which) {
  Readback& read_back = readback_[which];
  read_back.started = true;
  const std::string name = which ? "second" : "first";
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot of the " + name + " readback",
        [this, which](const Response& response) {
          if (response.error || response.abandoned) readback_[which].bad = true;
          else readback_[which].snapshot = response.first_cycle;
        });
  read(ARX_ST_DISCARDS_ADDR, "ST_DISCARDS of the " + name + " readback",
       [this, which](const Response& response) {
         if (response.error || response.abandoned) readback_[which].bad = true;
         else readback_[which].discards = field_of(response.data, ARX_ST_DISCARDS_CAL_MASK);
       });
  for (int space = 0; space < 2; ++space) {
    for (int slice = 0; slice < 36; ++slice) {
      const uint32_t address =
          with_field(with_field(0, ARX_IND_ADDR_SPACE_MASK, uint32_t(space)),
                     ARX_IND_ADDR_INDEX_MASK, uint32_t(slice));
      write(ARX_IND_ADDR_ADDR, address, "IND_ADDR of the " + name + " readback");
      read(ARX_IND_DATA_ADDR, std::string(space ? "IND_DATA gain" : "IND_DATA offset"),
           [this, which, space, slice](const Response& response) {
             Readback& entry = readback_[which];
             if (response.error || response.abandoned) {
               entry.bad = true;
               return;
             }
             const int value = space ? int(response.data) : int(int32_t(response.data));
             (space ? entry.gain : entry.offset)[slice] = value;
             if (entry.first < 0) entry.first = response.first_cycle;
             entry.last = response.last_cycle;

             // the value read must be one that the correction held while the read was served
             bool held = false;
             for (long long c = std::max(0LL, response.first_cycle - 2); c <= response.last_cycle;
                  ++c) {
               const size_t at = size_t(c) % offset_ring_.size();
               held |= space ? gain_ring_[at][size_t(slice)] == value
                             : offset_ring_[at][size_t(slice)] == value;
             }
             if (!held && !readback_reported_) {
               readback_reported_ = true;
               fail(std::string("IND_DATA ") + (space ? "gain" : "offset") + " of slice " +
                    std::to_string(slice) + " read " + std::to_string(value) + " in cycles " +
                    std::to_string(response.first_cycle) + " to " +
                    std::to_string(response.last_cycle) +
                    ", a value that ingress_offset and ingress_gain did not hold then");
             }
             if (++entry.reads == 2 * kSlices) entry.done = true;
           });
    }
  }
}

// Every calibration window between the two readbacks lies inside the event and must be discarded,
// so the offsets and gains read twice are equal exactly.
void Link::check_readback() {
  const Readback& before = readback_[0];
  const Readback& after = readback_[1];
  if (!before.done || !after.done || before.bad || after.bad || before.discards < 0 ||
      after.discards < 0 || before.snapshot < 0 || after.snapshot < 0) {
    fail("the calibration readbacks did not both complete");
    return;
  }
  long long first = 0;
  long long last = 0;
  std::string why;
  if (!readback_event(&first, &last, &why)) {
    fail("calibration readback: " + why);
    return;
  }
  const long long window = cal_window();
  char text[400];
  snprintf(text, sizeof text,
           "calibration readbacks in cycles %lld to %lld and %lld to %lld, event of ADC words %lld "
           "to %lld, windows of %lld cycles",
           before.snapshot, before.last, after.snapshot, after.last, first, last, window);
  notes_.push_back(text);

  // the first read follows the last window with words from before the event, and the second
  // ends before a window with words from after it can change anything
  if (before.snapshot < first + kIngressLag + window + kCorrectionLag + kBoundaryMargin ||
      after.last + kBoundaryMargin > last + kIngressLag || after.snapshot <= before.last) {
    fail(std::string(text) + ", so a window with words from outside the event can fall between "
         "them");
    return;
  }
  if (tracking_updates_ == 0) {
    fail("no ingress offset or gain changed between data valid and the event, so an unchanged "
         "readback proves nothing");
    return;
  }

  double gain_before = 0.0;
  double gain_after = 0.0;
  std::string changed;
  for (int s = 0; s < 36; ++s) {
    gain_before += before.gain[s] / 36.0;
    gain_after += after.gain[s] / 36.0;
    if (changed.empty() && (before.offset[s] != after.offset[s] || before.gain[s] != after.gain[s]))
      changed = "slice " + std::to_string(s) + " offset " + std::to_string(before.offset[s]) +
                " then " + std::to_string(after.offset[s]) + ", gain " +
                std::to_string(before.gain[s]) + " then " + std::to_string(after.gain[s]);
  }
  snprintf(text, sizeof text,
           "common gain (mean of the 36 slice gains) %.3f then %.3f codes of 1/512, %lld "
           "corrections changed in traffic before the event, the last at cycle %lld",
           gain_before, gain_after, tracking_updates_, last_tracking_update_);
  notes_.push_back(text);
  if (!changed.empty()) fail("the calibration readbacks differ: " + changed);

  // every window that ended between the two snapshots was discarded
  const long long span = after.snapshot - before.snapshot;
  const long long least = span / window;
  const long long most = (span + window - 1) / window;
  const long long discarded = after.discards - before.discards;
  snprintf(text, sizeof text,
           "ST_DISCARDS.CAL rose by %lld between the snapshots of cycles %lld and %lld, which "
           "%lld to %lld windows ended between",
           discarded, before.snapshot, after.snapshot, least, most);
  notes_.push_back(text);
  if (discarded < least || discarded > most) fail(text);
}

}  // namespace arx
