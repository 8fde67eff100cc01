#ifndef ARX_LINK_H
#define ARX_LINK_H

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "arx_model.h"
#include "channel.h"
#include "prbs.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

class VerilatedContext;
class Varx_top;

namespace arx {

constexpr int kLanes = ARX_LANES;
constexpr int kSpecLockBound = 60000;
constexpr int kSigLossValidBound = 5;
constexpr int kResetValidBound = 5;
constexpr int kCodeSlew = 4;
constexpr int kResetCycles = 8;
// a reset input change is seen by the logic at the second or third edge after it
constexpr int kResetSeenFirst = 2;
constexpr int kResetSeenLast = 3;
constexpr int kAdcToFfe = 3;
constexpr int kAdcToSlicer = 5;
constexpr int kAdcToRetime = 11;
constexpr int kAdcToFinal = 13;
constexpr int kDecodeLatency = 1;
constexpr int kStageDetector = 5;
// calibration keeps every trim within -31 to 30 and re-centres them two cycles after a step
constexpr int kTrimLow = -31;
constexpr int kTrimHigh = 30;
constexpr int kRecentreWait = 4;
constexpr int kPiLatency = 2;

// delivered decisions, from the detector when the design has one and from the final slicer before
#ifndef ARX_DETECTOR
#error "ARX_DETECTOR must say whether the design file list holds the sequence detector"
#endif
constexpr bool kDetector = ARX_DETECTOR != 0;

// units in the design file list, and observation points in the public-signal list
#if !defined(ARX_ADAPT) || !defined(ARX_TICAL) || !defined(ARX_OBSERVE_ADAPT) || \
    !defined(ARX_OBSERVE_INGRESS) || !defined(ARX_OBSERVE_VERSION)
#error "the build must say which units and observation points the design has"
#endif
constexpr bool kAdapt = ARX_ADAPT != 0;
constexpr bool kTical = ARX_TICAL != 0;
constexpr bool kObserveAdapt = ARX_OBSERVE_ADAPT != 0;
constexpr bool kObserveIngress = ARX_OBSERVE_INGRESS != 0;
constexpr bool kObserveVersion = ARX_OBSERVE_VERSION != 0;
constexpr int kDetectorInput = 1;
constexpr int kDetectorLatency = 24;
constexpr int kAdcToDecisions =
    kDetector ? kAdcToRetime + kDetectorInput + kDetectorLatency : kAdcToFinal;
constexpr int kAdcToData = kAdcToDecisions + kDecodeLatency;

// an event cycle, absolute or counted from the first valid cycle
struct When {
  bool set = false;
  bool relative = false;
  long long value = 0;
};

struct Options {
  std::string channel = "flat";
  std::string case_dir;
  double snr_db = 30.0;
  bool noise = true;
  double ppm = 0.0;
  double sj_uipp = 0.0;
  double sj_divider = 0.0;
  double rj_ui = 0.0;
  int pattern = 31;
  bool precode = false;
  long long symbols = 0;
  long long cycles = 0;
  uint64_t seed = 1;
  double phase = -1.0;
  double adc_offset = 0.0;
  double adc_skew = 0.0;
  double adc_gain = 0.0;
  bool skew_alternate = false;

  When sigloss;
  long long sigloss_len = 1000;
  When sat_burst;
  long long sat_len = 4;
  long long sat_count = 1;
  long long sat_gap = 200;
  When inject;
  When idle;
  long long idle_len = 2000;
  int idle_level = 3;
  When reset_rx;
  When reset_p;

  bool check_model = false;
  long long watchdog = 0;
  long long expect_errors = -1;
  long long min_wraps = 0;
  double idle_drift = 0.25;
  bool expect_detector = false;
  long long min_commits = 0;
  When wrap_commit;
  bool freeze = false;
  long long freeze_settle = 1024;
  double trim_tolerance = -1.0;
  bool trim_centre = false;
  double max_ser = -1.0;
  long long count_from = -1;

  // extra transmitter phase, ramped in over phase_shift_len cycles from phase_shift_at
  double phase_shift = 0.0;
  long long phase_shift_at = -1;
  long long phase_shift_len = 256;
  bool verbose = false;
  bool open_loop = false;
  int argc = 0;
  char** argv = nullptr;
};

// adaptation and calibration state read through the observation points
struct Observed {
  bool commit = false;
  int16_t coef[16] = {};
  int16_t level[4] = {};
  int16_t rho = 0;
  int16_t offset[36] = {};
  uint16_t gain[36] = {};
  int version = 0;
  int trim[36] = {};
};

struct Counters {
  long long slicer_symbols = 0;
  long long slicer_errors = 0;
  long long final_symbols = 0;
  long long final_errors = 0;
  long long symbols = 0;
  long long symbol_errors = 0;
  long long bits = 0;
  long long bit_errors = 0;
};

class Link {
 public:
  explicit Link(const Options& options);
  ~Link();

  bool setup(std::string* error);

  // one rx_clk cycle, with every pclk edge that falls inside it
  void cycle();

  // noise and counting tag for words generated from the next cycle on
  void set_snr(double snr_db, int tag);
  void count_tag(int tag) { count_tag_ = tag; }

  bool done() const;
  void finish();

  long long now() const { return cycle_; }
  bool locked() const { return lock_cycle_ >= 0; }
  long long lock_cycle() const { return lock_cycle_; }
  bool valid() const { return valid_; }
  const Counters& counters() const { return counters_; }
  void clear_counters() { counters_ = Counters(); }
  long long valid_cycles() const { return valid_cycles_; }
  long long wraps() const { return wraps_; }
  double signal_power() const { return signal_power_; }
  const std::vector<std::string>& failures() const { return failures_; }
  const std::vector<std::string>& notes() const { return notes_; }
  void fail(const std::string& text);
  long long failures_dropped() const { return failures_dropped_; }

  // per-level histogram of ffe_y, 1 LSB bins from -512
  const std::array<std::vector<long long>, 4>& eye() const { return eye_; }

  // commits and phase wraps while valid, as rx_clk edges
  long long commits() const { return commits_; }
  long long commit_edge_after(long long edge) const;
  long long unwrapped_code_at(long long edge) const;
  long long coincidences() const { return coincidences_; }
  const Observed& held() const { return held_; }
  const Observed& seen() const { return seen_; }

  long long model_words() const { return model_words_; }
  long long model_bad_words() const { return model_bad_words_; }

 private:
  struct WordInfo {
    long long index = -1;
    long long first_sample = 0;
    double phase = 0.0;
    int tag = 0;
    bool excused = false;
    std::vector<int8_t> adc;
    arx::Word model;
  };

  struct Window {
    long long first;
    long long last;
    long long relock_from;
    std::string reason;
  };

  struct Symbol {
    uint8_t line = 0;
    uint8_t data = 0;
  };

  void resolve_events();
  void add_windows();
  long long excused_last(long long index) const;
  void start_apb(const std::string& label);
  void drive_events();
  void pclk_edge();
  void rx_edge();
  void observe();
  void make_word(long long index);
  double sample_time(long long sample, int slice, double phase);
  const Symbol& symbol(long long index);
  void generate_to(long long index);
  void find_alignment(long long word);
  void probe(long long word);
  WordInfo& word(long long index) { return words_[size_t(index) % words_.size()]; }
  bool excused(long long word_index);
  void eval();
  void read_observed(Observed* seen);
  void replay(const Observed& seen);
  void watch_settings(const Observed& seen, bool wrapped);
  bool in_reset_window() const;
  double extra_phase(double sample) const;

  Options options_;
  Channel channel_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Varx_top> top_;
  std::unique_ptr<arx::Model> model_;

  std::mt19937_64 random_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  Prbs prbs_;

  double scale_ = 1.0;
  double signal_power_ = 0.0;
  double noise_sigma_ = 0.0;
  double epsilon_ = 0.0;
  double phase0_ = 0.0;
  double sj_phase_ = 0.0;
  int tag_ = 0;
  int count_tag_ = 0;
  std::array<double, 36> offset_{};
  std::array<double, 36> gain_{};
  std::array<double, 36> skew_{};
  std::array<int, 36> trim_{};

  // clocks in ps
  double rx_half_ = 0.0;
  double p_half_ = 0.0;
  double rx_next_ = 0.0;
  double p_next_ = 0.0;
  bool rx_level_ = false;
  bool p_level_ = false;
  long long cycle_ = 0;
  long long pclk_cycle_ = 0;

  // transmitter
  std::vector<Symbol> symbols_;
  long long generated_ = -1024;
  int previous_line_ = 0;
  long long idle_first_ = -1;
  long long idle_last_ = -1;
  long long inject_symbol_ = -1;

  std::vector<WordInfo> words_;

  // interpolator
  std::vector<double> pi_phase_;
  std::vector<std::array<int, 36>> trims_;
  long long pi_integral_ = 0;
  int code_previous_ = 0;
  bool code_known_ = false;

  // resets and events
  long long rx_reset_release_ = kResetCycles;
  long long reset_rx_at_ = -1;
  long long reset_p_at_ = -1;
  long long p_reset_low_ = -1;
  long long p_reset_release_ = -1;
  bool presetn_ = false;
  long long sigloss_at_ = -1;
  long long sat_at_ = -1;
  long long idle_at_ = -1;
  bool events_resolved_ = false;
  bool signal_on_ = true;
  std::vector<Window> windows_;
  bool relock_pending_ = false;
  bool zero_seen_ = false;
  bool hung_ = false;
  bool late_ = false;
  long long relock_from_ = 0;
  std::string relock_reason_;

  // apb
  enum class Apb { kIdle, kSetup, kAccess };
  Apb apb_ = Apb::kIdle;
  bool apb_request_ = false;
  long long apb_wait_ = 0;
  std::string apb_label_;
  int apb_done_ = 0;
  int apb_expected_ = 0;

  // checks
  bool valid_ = false;
  long long lock_cycle_ = -1;
  long long lock_at_ = -1;
  long long run_start_ = -1;
  long long alignment_ = 0;
  bool aligned_ = false;
  long long valid_cycles_ = 0;
  long long low_since_ = 0;
  long long wraps_ = 0;
  long long runs_ = 0;
  long long reported_errors_ = 0;
  long long model_words_ = 0;
  long long model_reported_ = 0;
  long long model_bad_words_ = 0;
  bool injected_seen_ = false;
  bool unaligned_reported_ = false;
  long long moves_ = 0;
  long long failures_dropped_ = 0;

  // adaptation, calibration and their replay
  Observed seen_;
  Observed held_;
  arx::Settings replay_;
  long long commits_ = 0;
  long long last_commit_seen_ = -10;
  std::vector<long long> commit_edges_;
  long long coincidences_ = 0;
  int version_expected_ = 0;
  bool version_reported_ = false;
  int code_origin_ = 0;
  std::vector<long long> code_history_;
  bool detector_stage_seen_ = false;
  Observed frozen_;
  bool freeze_checked_ = false;
  bool freeze_reported_ = false;
  int trims_start_[36] = {};
  int trims_last_[36] = {};
  long long trims_changed_ = 0;
  bool trims_moved_ = false;
  bool trim_reported_ = false;
  bool trim_mean_reported_ = false;
  long long trim_checks_ = 0;
  double idle_start_phase_ = 0.0;
  bool idle_measured_ = false;
  Counters counters_;
  std::array<std::vector<long long>, 4> eye_;
  std::vector<std::string> failures_;
  std::vector<std::string> notes_;
};

std::string find_case_dir(const std::string& given, const char* argv0);

}  // namespace arx

#endif
