#ifndef ARX_LINK_H
#define ARX_LINK_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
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
// slew limit of the phase code, 4 codes per cycle up to 144 lanes and 8 at 288 lanes, so the code
// follows 434 ppm in both the large and the 200G build
constexpr int code_slew(int lanes) { return lanes <= 144 ? 4 : lanes == 288 ? 8 : 0; }
constexpr int kCodeSlew = code_slew(kLanes);
static_assert(kCodeSlew > 0, "the specification gives no slew limit for this lane count");
constexpr int kResetCycles = 8;
// a reset input change is seen by the logic at the second or third edge after it
constexpr int kResetSeenFirst = 2;
constexpr int kResetSeenLast = 3;
constexpr int kAdcToFfe = 3;
constexpr int kAdcToSlicer = 5;
// the seven-weight correction from 288 lanes on takes one more stage
constexpr int kAdcToRetime = arx::slope_wide(kLanes) ? 12 : 11;
constexpr int kAdcToFinal = kAdcToRetime + 2;
constexpr int kDecodeLatency = 1;
constexpr int kStageDetector = 5;
constexpr int kStageValid = 6;
constexpr int kStagePhaseLock = 3;
// calibration keeps every trim within -31 to 30 and re-centres them two cycles after a step
constexpr int kTrimLow = -31;
constexpr int kTrimHigh = 30;
constexpr int kRecentreBound = 36;
constexpr int kRecentreDelay = 2;
constexpr int kPiLatency = 2;
// a saturation burst may take the link out of data valid until this long after it
constexpr int kSatRelockWindow = 2000;
// a commit edge is followed by at least this many edges without one while the table stage drains
constexpr int kTableDrain = 64;
// wrong words and wrong symbols kept for the checks around gain writes
constexpr size_t kErrorLanes = 4096;

// register fields by mask
inline uint32_t field_of(uint32_t value, uint32_t mask) {
  return mask ? (value & mask) >> __builtin_ctz(mask) : 0;
}

inline uint32_t with_field(uint32_t value, uint32_t mask, uint32_t field) {
  return mask ? (value & ~mask) | ((field << __builtin_ctz(mask)) & mask) : value;
}

inline int signed_of(uint32_t value, uint32_t mask) {
  const uint32_t raw = field_of(value, mask);
  const uint32_t top = (mask >> __builtin_ctz(mask) >> 1) + 1;
  return raw >= top ? int(raw) - int(2 * top) : int(raw);
}

// delivered decisions, from the detector when the design has one and from the final slicer before
#ifndef ARX_DETECTOR
#error "ARX_DETECTOR must say whether the design file list holds the sequence detector"
#endif
constexpr bool kDetector = ARX_DETECTOR != 0;

// units in the design file list
#if !defined(ARX_ADAPT) || !defined(ARX_TICAL)
#error "the build must say which units the design has"
#endif
constexpr bool kAdapt = ARX_ADAPT != 0;
constexpr bool kTical = ARX_TICAL != 0;

// The netlist keeps only the observation points that observe.py gathers (ffe_y, ffe_valid,
// slicer_dec, retime_y, final_dec, seq_state and cdr_freq), so every other read inside arx_top is
// compiled out of a netlist build and the checks that need one report that they were not run.
#ifndef ARX_NETLIST
#error "ARX_NETLIST must say whether the build is of the RTL (0) or of the netlist (1)"
#endif
constexpr bool kNetlist = ARX_NETLIST != 0;
constexpr bool kObserveAdapt = !kNetlist;
constexpr bool kObserveIngress = !kNetlist;
constexpr bool kObserveVersion = !kNetlist;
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

enum class EyeMode { kOff, kPrint, kCheck };

// longest stay of the sequencer in a run of stages, from its entry until it leaves them
struct StageBound {
  int first = 0;
  int last = 0;
  long long cycles = 0;
};

// an event of a random scenario, at a cycle counted from the first valid cycle
struct Stimulus {
  std::string kind;
  long long at = 0;
  long long length = 0;
  int mask = 0;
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
  bool skew_split = false;
  When skew_flip;
  long long skew_flip_period = 0;

  When sigloss;
  long long sigloss_len = 1000;
  When sat_burst;
  long long sat_len = 4;
  long long sat_count = 1;
  long long sat_gap = 200;
  bool sat_high = false;
  bool sat_low = false;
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
  long long min_snapshots = 0;
  When wrap_commit;
  bool freeze = false;
  long long freeze_settle = 1024;
  double trim_tolerance = -1.0;
  bool trim_centre = false;
  double max_ser = -1.0;
  long long count_from = -1;
  bool grade_ser = false;

  // extra transmitter phase, ramped in over phase_shift_len cycles from phase_shift_at
  double phase_shift = 0.0;
  long long phase_shift_at = -1;
  long long phase_shift_len = 256;
  // register file
  bool bit_swap = false;
  bool det_enable = true;
  EyeMode eye = EyeMode::kPrint;
  double eye_tolerance = 8.0;
  bool prbs_check = false;
  uint32_t irq_enable = 0;
  int sat_threshold = -1;
  // SEQ_MIN1, SEQ_LOCK.LOCK_WIN and ADAPT_SHIFT1.BLIND_WINDOWS at bring-up, -1 for the reset value
  long long adapt_min = -1;
  long long det_min = -1;
  int lock_window = -1;
  int blind_windows = -1;
  When traffic;
  When commit_fields;
  // PRECODE and BIT_SWAP toggled in traffic, the switch word found in the delivered data
  When commit_data;
  long long extra_commits = 0;
  When reset_rx_commit;
  When reset_p_commit;
  int force_rho = -1;
  bool force_rho_hold = false;
  double expect_rho = -1.0;
  double rho_tolerance = 0.0;
  double blind_rho = -1.0;
  double blind_tolerance = 0.0;
  When drop;
  long long drop_len = 3000;
  double drop_snr = 4.0;
  int adapt_freeze = -1;
  int cal_freeze = -1;
  bool gain_step = true;
  int post_min = 0;
  int post_max = 0;
  bool post_window = false;
  int snr_window = -1;
  // RETIME_SLOPE0 and RETIME_SLOPE1 at bring-up, weights -3 to +3, 200G build only
  bool slope_weights_set = false;
  int slope_weights[arx::kSlopeWeights] = {};
  When snr_check;
  When force;
  int force_groups = 0;
  long long force_hold = 1000;
  // SEQ_MIN0.CAL_MIN, SEQ_MIN0.SIGDET_MIN and CAL_CTRL.WINDOW at bring-up, and CAL_LEVEL scaled
  // from its resets to the window
  int cal_min = -1;
  int sigdet_min = -1;
  int cal_window = -1;
  bool cal_scaled = false;
  // CAL_GAIN.OFFSET_SHIFT and GAIN_SHIFT, SEQ_TIMEOUT1.ADAPT and CDR_FREQ.FLOCK_WIN at bring-up
  int offset_shift = -1;
  int gain_shift = -1;
  long long adapt_timeout = -1;
  int flock_window = -1;
  // sig_det held low from power-up until the bring-up COMMIT completes
  bool sigdet_after_commit = false;
  // most ST_EVENTS.RELOCKS at the end of the run
  long long max_relocks = -1;
  // a phase-lock timeout forced in data valid, and ADAPT_MAIN moved with the forced values
  When plock_timeout;
  When main_force;
  int main_step = 16;
  int main_trials = 65;
  long long min_recentres = 0;
  // CAL_SKEW.INTERVAL at bring-up, and CAL_LEVEL.SAT_MAX in words of rail samples after data valid
  int skew_interval = -1;
  double cal_sat_words = -1.0;

  // channel signal scaled at the ADC input, ahead of noise, slice gain, offset and quantization
  double analog_gain = 1.0;
  // analog gain back to 1.0 at this cycle, the input being out of range before it
  When gain_return;
  // bounds of the fraction of ADC samples at the rails over the whole run, in percent
  double clip_low = -1.0;
  double clip_high = -1.0;
  double peak_max = -1.0;
  // SNR changed for good at a cycle counted from data valid
  When snr_step;
  double step_snr = 15.0;
  // analog gain raised linearly in traffic, from a cycle counted from data valid, over a number of
  // cycles, to a factor of its starting value
  When gain_ramp;
  long long gain_ramp_cycles = 0;
  double gain_ramp_factor = 1.0;
  // sequencer stages polled through ST_LINK snapshots until data valid
  bool stage_trace = false;
  // rail fraction at the ingress output no higher than at the ADC output
  bool rails_check = false;
  // ST_GAIN.STEPS higher at the start of the rail check than before the SNR step or the gain ramp
  bool step_after_event = false;
  // offsets and gains read through IND_DATA twice inside a single-level run or a burst train
  When readback[2];
  // a common gain written through the registers after data valid
  When gain_write;
  double gain_write_value = 1.0;
  // delivered SER allowed in the words around the step of each accepted write
  double gain_write_ser = 0.0;
  // gain writes that must be refused, in ADC calibration and from this cycle after data valid on,
  // each followed by one that is accepted
  When gain_refused;
  // accepted gain writes at a fixed spacing, each doubling or halving C
  When gain_series;
  int gain_series_count = 0;
  long long gain_series_gap = 0;

  // events of a random scenario, any number of each and in any order
  std::vector<Stimulus> stimuli;
  std::vector<StageBound> stage_bounds;

  bool verbose = false;
  // clock loop state printed in every cycle from the first to the last cycle given
  long long loop_trace_first = -1;
  long long loop_trace_last = -1;
  bool open_loop = false;
  int argc = 0;
  char** argv = nullptr;
};

// adaptation and calibration state read through the observation points
struct Observed {
  bool commit = false;
  bool blind = false;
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
  // delivered symbols and symbol errors by their m_rx_rel grade
  long long grade_symbols[4] = {};
  long long grade_errors[4] = {};
};

// registers and counters read back at the end of a run
struct Status {
  bool read = false;
  long long first_cycle = 0;
  long long last_cycle = 0;
  long long words_cycle = -1;
  long long freeze_first = 0;
  long long freeze_last = 0;
  uint32_t link = 0;
  uint32_t freq = 0;
  uint32_t rho = 0;
  uint32_t level[4] = {};
  uint32_t tap[16] = {};
  uint32_t events = 0;
  uint32_t discards = 0;
  uint32_t words = 0;
  uint32_t prbs_errors = 0;
  uint32_t saturated = 0;
  uint32_t disagree = 0;
  uint32_t pseudo_errors = 0;
  uint32_t snr_sum = 0;
  bool eye_read = false;
  std::array<std::vector<uint32_t>, 4> eye;
};

class Link {
 public:
  enum class Access { kRead, kWrite, kReadWrite, kClear, kSnapshot };
  struct Register {
    uint32_t address;
    uint32_t reset;
    uint32_t mask;
    int set;
    Access access;
    std::string name;
  };
  struct Response {
    uint32_t data = 0;
    bool error = false;
    bool abandoned = false;
    long long waits = 0;
    long long first_cycle = 0;
    long long last_cycle = 0;
  };
  struct Transfer {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t strobe = 0xf;
    bool note = false;
    std::string label;
    std::function<void(const Response&)> done;
    std::function<void()> waiting;
    std::function<void()> access;
  };

  static const std::vector<Register>& registers();
  // what keeps the 200G build from its resets, empty when nothing does
  static std::string reset_gaps();
  static const Register* find_register(uint32_t address);
  static uint32_t unmapped_address();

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
  long long excused_words() const { return excused_words_; }
  double signal_power() const { return signal_power_; }
  const std::vector<std::string>& failures() const { return failures_; }
  const std::vector<std::string>& notes() const { return notes_; }
  void fail(const std::string& text);
  long long failures_dropped() const { return failures_dropped_; }
  void print_report() const;

  // commits and phase wraps while valid, as rx_clk edges
  long long commits() const { return commits_; }
  long long commit_edge_after(long long edge) const;
  long long unwrapped_code_at(long long edge) const;
  long long coincidences() const { return coincidences_; }
  const Observed& held() const { return held_; }
  const Observed& seen() const { return seen_; }

  long long model_words() const { return model_words_; }
  long long model_bad_words() const { return model_bad_words_; }

  // firmware access through the register header
  void read_status(Status* status);
  Response access(bool is_write, uint32_t address, uint32_t data, const std::string& label);
  long long valid_first() const { return epoch_first_valid_; }
  bool gain_returns() const { return gain_return_at_ >= 0; }
  long long commit_writes() const { return commit_writes_; }
  long long traffic_rounds() const { return traffic_rounds_; }
  long long field_rounds() const { return field_rounds_; }
  long long data_switches() const { return long(switches_.size()); }
  long long interrupts() const { return interrupts_; }

 private:
  enum class Kind { kNone, kPlain, kWait, kBadIndirect };
  struct InForce {
    bool precode = false;
    bool bit_swap = false;
    bool det_enable = true;
    bool retime_enable = true;
    uint16_t retime_gain = 0;
    uint8_t retime_shift = 0;
    int8_t slope_weight[kSlopeWeights] = {};
    uint8_t rel_thr[3] = {};
    uint8_t slicer_rel_thr[3] = {};
  };
  struct Event {
    uint32_t bit = 0;
    const char* name = "";
    double time_ps = 0.0;
    double slack_ps = 0.0;
    bool raised = false;
    bool handled = false;
    // an event that meets a reset of either domain may be lost
    bool optional = false;
  };
  struct PrbsWord {
    long long words;
    long long flags;
    bool locked;
    bool locked_before;
    long long cycle;
    // monitor counts of the same words from the model, unknown once a word had no exact count
    long long saturated = 0;
    long long disagree = 0;
    long long pseudo_errors = 0;
    bool counts_known = false;
    bool pseudo_known = false;
  };
  struct MonCommit {
    long long first_cycle;
    long long last_cycle;
    int pe_thr;
  };

  // a commit of PRECODE or BIT_SWAP in traffic, with the delivered words checked around it
  struct Mapping {
    bool precode = false;
    bool bit_swap = false;
  };
  struct WordFit {
    long long cycle = 0;
    int wrong_old = 0;
    int wrong_new = 0;
    int off_stream = 0;
    bool counted = false;
  };
  struct DataSwitch {
    int kind = 0;
    Mapping from;
    Mapping to;
    long long from_cycle = -1;
    long long first = -1;
    long long last = -1;
    long long transmit_symbol = -1;
    long long transmit_cycle = -1;
    std::vector<WordFit> words;
    long long word = -1;
    bool resolved = false;
    // the checker's state ahead of the first word of the switch, and every word from it on
    long long prbs_entry = -1;
    uint64_t prbs_history = 0;
    bool prbs_locked = false;
    int prbs_clean = 0;
    int prbs_dirty = 0;
    long long prbs_count = 0;
    long long prbs_flags = 0;
    long long prbs_flags_total = 0;
    std::vector<std::vector<uint8_t>> prbs_lanes;
    std::vector<long long> prbs_cycles;
  };
  static constexpr uint32_t kForceRho = 4;

  void reset_shadow();
  uint32_t shadow(uint32_t address) const;
  void apply_options(std::map<uint32_t, uint32_t>* values) const;
  void enable_interrupts();
  InForce in_force_from_shadow() const;
  static InForce in_force_reset();
  static void put_in_force(const InForce& force, arx::Settings* settings);
  static arx::Settings reset_settings();
  void take_in_force(const InForce& force);
  void enqueue(Transfer transfer);
  void read(uint32_t address, const std::string& label,
            std::function<void(const Response&)> done = nullptr);
  void write(uint32_t address, uint32_t data, const std::string& label,
             std::function<void(const Response&)> done = nullptr);
  void expect_read(uint32_t address, uint32_t mask, uint32_t value, const std::string& label);
  void abandon_bus();
  void start_transfer(Transfer transfer);
  void note_rx_reset(bool low);
  double p_time_now() const;
  Kind classify(const Transfer& transfer) const;
  void apb_step(bool ready, bool error, uint32_t data);
  void check_completion(const Transfer& transfer, const Response& response);
  void check_build(const std::string& what, uint32_t data);
  void irq_expect(uint32_t active);
  void watch_irq(bool irq);
  void add_event(uint32_t bit, const char* name, double slack_rx_cycles);
  void handle_irq();
  uint32_t sticky_sources();
  void check_status_causes(uint32_t status);
  void bring_up();
  void bring_up_settings();
  void poll_rx_ready(std::function<void()> then, int tries = 0);
  void write_settings(bool traffic);
  void commit_all(const std::string& label, std::function<void(const Response&)> done = nullptr);
  void check_forced_rho();
  void force_step();
  Observed write_force_values(const Observed& base);
  void force_write();
  void force_release();
  void force_readback();
  void check_force();
  void timeout_step();
  void timeout_restore();
  void watch_timeout();
  void check_timeout();
  bool timeout_done() const;
  void main_force_step();
  void main_force_write(int trial);
  void main_force_commit(int trial);
  void check_main_force();
  bool main_force_done() const;
  void check_skew_step(const Observed& seen, int stage, bool counting);
  void read_skew_discards(size_t step);
  void check_skew_pair(size_t step);
  long long cal_window() const;
  void lower_sat_max();
  void read_cal_discards(bool after);
  void check_cal_discards();
  void snr_check();
  void check_snr_sum(uint32_t sum);
  void record_squares();
  void count_rails();
  void watch_stage();
  void stage_poll();
  void print_stages() const;
  void cal_readback(int which);
  bool readback_event(long long* first, long long* last, std::string* why) const;
  void check_readback();
  void schedule(long long cycle, std::function<void()> action);
  void run_actions();
  void traffic_round();
  void commit_fields_round();
  void commit_data_round();
  void commit_data_set();
  static uint32_t changed_fields(uint32_t address, uint32_t value);
  void after_p_reset();
  void after_rx_reset();
  void commit_into_reset(bool rx);
  void start_rx_reset();
  void probe_registers();
  void check_status(Status* status, bool at_end = true);
  void check_monitor_counts(const Status& status);
  void monitor_word(PrbsWord* entry);
  int pe_thr_at(long long cycle, bool* known) const;
  void check_eye(const Status& status);
  void prbs_word();
  int prbs_step(const std::vector<uint8_t>& lanes, bool bit_swap);
  void replay_prbs(DataSwitch* change);
  void prbs_invalid();
  void prbs_clear();
  uint32_t data_bits(int lane) const;
  int expected_data(int data) const;

  DataSwitch* open_switch();
  long long access_cycle_for(long long queued) const;
  bool precode_at(long long symbol) const;
  int decoded(long long index, const Mapping& mapping);
  WordFit fit_word(const DataSwitch& change);
  bool switch_word(bool counted);
  void resolve_switch(DataSwitch* change);
  void check_switches();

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
    // the line symbol before an injected error
    uint8_t planned = 0;
  };


  void resolve_events();
  void add_windows();
  long long excused_last(long long index) const;
  void raise_sigdet();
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

  // random scenario
  void resolve_stimuli(long long lock);
  void run_stimuli();
  void stimulus(const Stimulus& event);
  void random_commit(int sets);
  uint32_t random_value(const Register& entry, uint32_t value);
  void write_adapt_control(const std::string& label,
                           std::function<void(const Response&)> done = nullptr);
  void adapt_groups_step(int freeze, int force);
  void force_groups(int groups, long long hold);
  void random_snapshot(int space);
  void close_group_windows(long long cycle, const std::string& reason);
  void check_group_windows();
  void excuse_events();
  bool scenario() const { return !options_.stimuli.empty(); }
  bool stimuli_done() const;

  // input out of range until the analog gain returns, and the clipping of a whole run
  void plan_range();
  void range_check();
  void return_gain();
  void watch_range();
  void check_range_end();
  void watch_stage_bounds();
  void check_stage_bounds();
  long long lock_origin() const;
  void plan_step_count();
  void read_step_count(int which);
  void check_step_count();
  bool burst_reaches(long long index) const;

  // gain writes through CAL_SCALE and COMMAND.GAIN_WRITE
  struct GainReadout;
  struct GainWrite;
  void plan_gain_writes();
  void next_gain_write();
  void start_gain_write(size_t index);
  void read_gain_state(size_t index, int which, std::function<void()> then);
  void watch_gain(const Observed& seen, int stage);
  void check_gain_write(size_t index);
  void start_series_write(size_t index);
  void check_series_write(size_t index);
  void check_gain_slicer();
  void check_gain_words();
  int target_drift(long long span, int outer, bool tracking) const;
  bool gain_writes_done() const;

  Options options_;
  Channel channel_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Varx_top> top_;
  std::unique_ptr<arx::Model> model_;

  std::mt19937_64 random_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  Prbs prbs_;

  double scale_ = 1.0;
  double ramp_start_scale_ = 1.0;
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
  long long apb_wait_ = 0;
  bool apb_waited_ = false;
  Transfer current_;
  std::deque<Transfer> queue_;
  double access_ps_ = 0.0;
  long long access_cycle_ = 0;
  double p_release_ps_ = -1.0;
  std::vector<std::pair<double, double>> rx_resets_;
  long long transfers_ = 0;
  std::vector<std::pair<long long, std::function<void()>>> actions_;

  // registers as firmware sees them, and the settings in force
  std::map<uint32_t, uint32_t> shadow_;
  uint32_t ind_addr_ = 0;
  uint32_t int_enable_ = 0;
  uint32_t int_status_model_ = 0;
  uint32_t status_causes_ = 0;
  InForce in_force_;
  bool bring_up_started_ = false;
  bool bring_up_done_ = false;
  bool build_noted_ = false;
  bool force_released_ = false;
  bool recommitted_ = true;
  bool traffic_running_ = false;
  long long traffic_rounds_ = 0;
  long long field_rounds_ = 0;
  std::map<int, long long> set_commits_;
  std::map<uint32_t, uint32_t> field_base_;
  long long data_rounds_ = 0;
  long long switch_lead_ = 4;
  std::vector<DataSwitch> switches_;
  std::vector<std::pair<long long, bool>> transmit_precode_;
  long long commit_writes_ = 0;
  long long hist_clear_first_ = -1;
  long long hist_clear_last_ = -1;
  std::vector<uint8_t> final_valid_;
  long long p_resets_ = 0;
  long long p_reset_reads_ = 0;
  long long p_reset_reads_cut_ = 0;
  long long rx_resets_driven_ = 0;
  double normal_snr_ = 0.0;

  // interrupts
  bool irq_level_ = false;
  long long irq_due_ = -1;
  bool irq_reported_ = false;
  bool irq_seen_high_ = false;
  bool irq_previous_ = false;
  bool irq_rose_ = false;
  bool handler_busy_ = false;
  long long interrupts_ = 0;
  std::vector<Event> events_;

  // block PRBS checker, as the testbench computes it
  uint64_t prbs_history_ = 0;
  bool prbs_locked_ = false;
  int prbs_clean_ = 0;
  int prbs_dirty_ = 0;
  long long prbs_count_ = 0;
  long long prbs_flags_ = 0;
  long long prbs_flags_total_ = 0;
  std::vector<PrbsWord> prbs_words_;

  // monitor counters as the model gives them, and MON commits that set PE_THR
  long long mon_saturated_ = 0;
  long long mon_disagree_ = 0;
  long long mon_pseudo_errors_ = 0;
  bool mon_counts_known_ = true;
  bool mon_pseudo_known_ = true;
  std::string mon_unknown_reason_;
  std::vector<MonCommit> mon_commits_;
  long long mon_snapshots_checked_ = 0;
  long long mon_snapshots_traffic_ = 0;
  long long mon_snapshots_partial_ = 0;
  long long epoch_first_valid_ = -1;
  long long drop_at_ = -1;
  long long snr_step_at_ = -1;
  long long gain_ramp_at_ = -1;
  std::vector<long long> error_symbols_;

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
  long long excused_words_ = 0;
  long long runs_ = 0;
  long long reported_errors_ = 0;
  long long model_words_ = 0;
  long long model_reported_ = 0;
  long long model_bad_words_ = 0;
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
  std::vector<std::pair<long long, Observed>> commit_history_;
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
  long long trim_checks_ = 0;
  long long recentres_up_ = 0;
  long long recentres_down_ = 0;
  long long recentres_valid_up_ = 0;
  long long recentres_valid_down_ = 0;
  bool recentre_reported_ = false;
  long long sums_on_bound_ = 0;
  long long sums_inside_bound_ = 0;
  long long bound_first_ = -1;
  long long recentres_both_ = -1;
  long long skew_flip_at_ = -1;
  long long skew_flips_ = 0;
  // skew steps against the programmed interval, each with ST_DISCARDS.CAL read just after it
  struct SkewStep {
    long long cycle = 0;
    long long run = 0;
    long long snapshot = -1;
    long long discards = -1;
  };
  std::vector<SkewStep> skew_steps_;
  long long skew_entry_ = -1;
  long long skew_runs_ = 0;
  long long skew_pairs_ = 0;
  long long skew_longest_ = 0;
  bool skew_reported_ = false;

  // windows discarded for saturation, between two snapshots of ST_DISCARDS
  int16_t offsets_last_[36] = {};
  uint16_t gains_last_[36] = {};
  std::vector<long long> correction_edges_;
  long long sat_limit_ = -1;
  long long discard_first_ = -1;
  long long discard_last_ = -1;
  long long discards_before_ = -1;
  long long discards_after_ = -1;
  long long saturated_before_ = -1;
  long long saturated_after_ = -1;
  bool blind_last_ = false;
  long long blind_ends_ = 0;

  // samples at the 8-bit rails from data valid on, at the ADC output and at the ingress output
  // computed from the corrections seen at ingress_offset and ingress_gain
  long long rail_samples_ = 0;
  long long adc_rails_ = 0;
  long long ingress_rails_ = 0;
  int adc_peak_ = 0;
  int ingress_peak_ = 0;
  long long run_samples_ = 0;
  long long run_adc_rails_ = 0;
  // the same counts from the end of an SNR step's or a gain ramp's settling on, where the check is
  long long settled_from_ = -1;
  int gain_steps_seen_ = 0;
  long long settled_samples_ = 0;
  long long settled_adc_rails_ = 0;
  long long settled_ingress_rails_ = 0;

  // stages from seq_state and from ST_LINK snapshots
  static constexpr int kStages = 7;
  std::array<long long, kStages> stage_entered_{};
  std::array<int, kStages> stage_entries_{};
  std::array<long long, kStages> stage_after_{};
  std::array<long long, kStages> stage_by_{};
  int stage_last_ = -1;
  std::array<long long, kStages> stage_cycles_{};
  long long stage_since_ = 0;
  long long stage_snapshot_last_ = -1;
  bool stage_trace_done_ = false;
  long long stage_polls_ = 0;

  // calibration readback, each slice's offset and gain with the cycles of its read
  struct Readback {
    bool started = false;
    bool done = false;
    bool bad = false;
    long long snapshot = -1;
    long long discards = -1;
    long long first = -1;
    long long last = -1;
    int reads = 0;
    int offset[36] = {};
    int gain[36] = {};
  };
  Readback readback_[2];
  std::vector<std::array<int16_t, 36>> offset_ring_;
  std::vector<std::array<uint16_t, 36>> gain_ring_;
  long long tracking_updates_ = 0;
  long long last_tracking_update_ = -1;
  bool readback_reported_ = false;

  // final-slicer error squares per ADC word, least and largest over the lanes
  std::vector<int> square_low_;
  std::vector<int> square_high_;
  long long snapshot_first_ = -1;
  long long snapshot_last_ = -1;
  bool snr_checked_ = false;
  bool final_reported_ = false;

  // the forced phase-lock timeout and the relock after it
  uint32_t timeout_saved_[3] = {};
  long long timeout_write_ = -1;
  long long timeout_at_ = -1;
  long long timeout_restored_ = -1;
  long long timeout_relock_ = -1;
  int timeout_stage_ = -1;
  long long timeout_stage_since_ = -1;
  long long timeout_short_stays_ = 0;
  int common_before_ = -1;
  int common_after_ = -1;
  // ADAPT_MAIN committed together with new forced values
  Observed main_base_;
  struct MainTrial {
    Observed old_values;
    Observed new_values;
    long long first = -1;
    long long last = -1;
  };
  std::vector<MainTrial> main_trials_;
  Observed main_values_;
  int main_value_ = 0;
  bool main_finished_ = false;

  // a force of taps, targets or rho through the force set, and its release
  Observed force_base_;
  Observed force_value_;
  long long bring_up_last_ = -1;
  long long force_first_ = -1;
  long long force_last_ = -1;
  long long force_readbacks_ = 0;
  long long release_armed_ = -1;
  long long release_slot_ = -1;
  long long release_first_ = -1;
  long long release_last_ = -1;
  double idle_start_phase_ = 0.0;
  bool idle_measured_ = false;
  // random scenario: events, saturation bursts, freeze and force windows
  struct GroupWindow {
    bool force = false;
    int groups = 0;
    long long write_first = 0;
    long long from = 0;
    long long to = -1;
    std::string closed_by;
    Observed value;
    bool captured = false;
  };
  struct Burst {
    long long first;
    long long length;
  };
  std::vector<Stimulus> stimuli_;
  size_t stimulus_next_ = 0;
  std::map<std::string, long long> stimuli_fired_;
  std::map<std::string, long long> stimuli_skipped_;
  std::mt19937_64 stimulus_random_;
  std::vector<Burst> bursts_;
  std::vector<GroupWindow> group_windows_;
  int freeze_mask_ = 0;
  int force_mask_ = 0;
  long long adapt_epoch_ = 0;
  long long snapshots_checked_ = 0;
  long long snapshots_skipped_ = 0;
  long long indirect_checked_ = 0;
  long long random_commits_ = 0;
  long long forces_checked_ = 0;
  long long freezes_checked_ = 0;
  long long last_valid_rise_ = -1;
  // gain writes, the edge of each accepted one's ingress step and the words around it
  struct GainReadout {
    bool done = false;
    bool bad = false;
    long long first = -1;
    long long last = -1;
    uint32_t link = 0;
    int common = -1;
    int level[4] = {};
    uint32_t discards = 0;
    int reads = 0;
    int gain[36] = {};
    long long slice_first[36] = {};
    long long slice_last[36] = {};
  };
  struct GainWrite {
    std::string name;
    int factor = 256;
    bool accept = true;
    bool calibration = false;
    bool freeze = false;
    bool slices = true;
    bool series = false;
    GainReadout before;
    GainReadout after;
    GainReadout late;
    long long command_first = -1;
    long long command_last = -1;
    bool command_error = false;
    long long step = -1;
    int step_off = 0;
    int step_worst = 0;
    long long outside_stage = -1;
    double largest_rise = 0.0;
    double largest_fall = 0.0;
    long long largest_at = -1;
    double magnitude_ratio = -1.0;
    long long slicer_words = 0;
    long long slicer_bad = 0;
    bool checked = false;
  };
  std::vector<GainWrite> gain_writes_;
  size_t gain_started_ = 0;
  bool gain_queued_ = false;
  long long gain_watch_ = -1;
  bool gain_step_now_ = false;
  int step_jump_now_ = 0;
  uint16_t gain_seen_last_[36] = {};
  long long gain_commit_seen_ = -10;
  int16_t gain_levels_[4] = {};
  uint16_t gain_last_[36] = {};
  std::vector<double> magnitude_ring_;
  std::vector<long long> error_words_;
  std::vector<std::pair<long long, int>> error_lanes_;

  // out-of-range start
  long long gain_return_at_ = -1;
  bool range_checked_ = false;
  bool range_reported_ = false;

  // background gain steps read before the SNR step or the gain ramp and at the rail check
  struct StepCount {
    bool done = false;
    bool bad = false;
    long long steps = 0;
    long long first = -1;
    long long last = -1;
    long long rx_resets = 0;
  };
  long long step_event_at_ = -1;
  StepCount step_count_[2];

  // stays in the bounded runs of stages
  struct BoundStay {
    long long entered = -1;
    long long longest = -1;
    int stays = 0;
    bool over = false;
  };
  std::vector<BoundStay> bound_stays_;

  Counters counters_;
  std::vector<std::string> failures_;
  std::vector<std::string> notes_;
};

std::string find_case_dir(const std::string& given, const char* argv0);

}  // namespace arx

#endif
