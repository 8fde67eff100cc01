#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Varx_csr.h"
#include "arx_csr_model.h"
#include "arx_rx_regs.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

using csr::kNever;

constexpr int kLanes = ARX_LANES;
constexpr int kSegments = 4;
constexpr int kHistLatencyMax = 8;
constexpr int kBoundCycles = 12;
constexpr int kPulses = 3;
// lanes of one sliding-block decoder
constexpr int kBlock = 18;
const char* const kPulseName[kPulses] = {"cmd_clear_counters", "cmd_clear_hist", "cmd_gain_write"};

enum Interrupt { kLockLoss = 0, kSaturation, kSignalLoss, kTimeout, kRxReset };
const char* const kInterruptName[csr::kInterrupts] = {"LOCK_LOSS", "SATURATION", "SIGNAL_LOSS", "TIMEOUT",
                                                      "RX_RESET"};

struct CfgPort {
  uint32_t address;
  uint32_t lsb;
  uint32_t width;
  std::string port;
  std::function<uint32_t(const Varx_csr&)> read;
};

#define CFG(REG, FIELD, PORT)                                                         \
  CfgPort {                                                                           \
    ARX_##REG##_ADDR, ARX_##REG##_##FIELD##_LSB, ARX_##REG##_##FIELD##_WIDTH, #PORT, \
        [](const Varx_csr& d) { return uint32_t(d.PORT); }                            \
  }
#define CFG_PART(REG, FIELD, PORT)                                                                         \
  CfgPort {                                                                                                \
    ARX_##REG##_ADDR, ARX_##REG##_##FIELD##_LSB, ARX_##REG##_##FIELD##_WIDTH, #PORT "." #FIELD,           \
        [](const Varx_csr& d) { return uint32_t(uint64_t(d.PORT) >> ARX_##REG##_##FIELD##_LSB); }        \
  }

// weight k of the timing correction at bits [(k + 3) * 8 +: 8] of its port, in the 200G build
#define CFG_WEIGHT(REG, FIELD, INDEX, PORT)                                                      \
  CfgPort {                                                                                      \
    ARX_##REG##_ADDR, ARX_##REG##_##FIELD##_LSB, ARX_##REG##_##FIELD##_WIDTH, #PORT "." #FIELD, \
        [](const Varx_csr& d) { return uint32_t(uint64_t(d.PORT) >> (8 * (INDEX))) & 0xffu; }  \
  }
#if ARX_LANES >= 288 && defined(ARX_RETIME_SLOPE0_ADDR)
#define CFG_WEIGHTS(PORT)                                                                          \
  CFG_WEIGHT(RETIME_SLOPE0, W_M3, 0, PORT), CFG_WEIGHT(RETIME_SLOPE0, W_M2, 1, PORT),             \
      CFG_WEIGHT(RETIME_SLOPE0, W_M1, 2, PORT), CFG_WEIGHT(RETIME_SLOPE0, W_0, 3, PORT),          \
      CFG_WEIGHT(RETIME_SLOPE1, W_P1, 4, PORT), CFG_WEIGHT(RETIME_SLOPE1, W_P2, 5, PORT),         \
      CFG_WEIGHT(RETIME_SLOPE1, W_P3, 6, PORT),
#else
#define CFG_WEIGHTS(PORT)
#endif

std::vector<CfgPort> cfg_ports() {
  std::vector<CfgPort> ports = {
      CFG(CTRL, PRECODE, cfg_precode),
      CFG(CTRL, BIT_SWAP, cfg_bit_swap),
      CFG(CTRL, DET_ENABLE, cfg_det_enable),
      CFG(CTRL, RETIME_ENABLE, cfg_retime_enable),
      CFG(RETIME, GAIN, cfg_retime_gain),
      CFG(RETIME, SHIFT, cfg_retime_shift),
      CFG_WEIGHTS(cfg_retime_weight)
      CFG_PART(REL_THR, THR0, cfg_rel_thr),
      CFG_PART(REL_THR, THR1, cfg_rel_thr),
      CFG_PART(REL_THR, THR2, cfg_rel_thr),
      CFG_PART(SREL_THR, THR0, cfg_slicer_rel_thr),
      CFG_PART(SREL_THR, THR1, cfg_slicer_rel_thr),
      CFG_PART(SREL_THR, THR2, cfg_slicer_rel_thr),
      CFG(CDR_GAIN, KP_ACQ, cfg_kp_acq),
      CFG(CDR_GAIN, KI_ACQ, cfg_ki_acq),
      CFG(CDR_GAIN, KP_TRK, cfg_kp_trk),
      CFG(CDR_GAIN, KI_TRK, cfg_ki_trk),
      CFG(CDR_FREQ, KF_ACQ, cfg_kf_acq),
      CFG(CDR_FREQ, FLOCK_WIN, cfg_flock_win),
      CFG(CDR_FREQ, FLOCK_THR, cfg_flock_thr),
      CFG(CDR_TRANS, MIN_TRANS, cfg_min_trans),
      CFG(CDR_TRANS, HOLD_SHIFT, cfg_hold_shift),
      CFG(SEQ_MIN0, SIGDET_MIN, cfg_sigdet_min),
      CFG(SEQ_MIN0, CAL_MIN, cfg_cal_min),
      CFG(SEQ_MIN1, ADAPT_MIN, cfg_adapt_min),
      CFG(SEQ_MIN1, DET_MIN, cfg_det_min),
      CFG(SEQ_TIMEOUT0, CAL, cfg_timeout_cal),
      CFG(SEQ_TIMEOUT0, FACQ, cfg_timeout_facq),
      CFG(SEQ_TIMEOUT1, PLOCK, cfg_timeout_plock),
      CFG(SEQ_TIMEOUT1, ADAPT, cfg_timeout_adapt),
      CFG(SEQ_TIMEOUT2, DET, cfg_timeout_det),
      CFG(SEQ_LOCK, LOCK_WIN, cfg_lock_win),
      CFG(SEQ_LOCK, TED_THR, cfg_ted_thr),
      CFG(SEQ_THR, LOCK_THR, cfg_lock_thr),
      CFG(SEQ_THR, UNLOCK_THR, cfg_unlock_thr),
      CFG(ADAPT_CTRL, FREEZE, cfg_adapt_freeze),
      CFG(ADAPT_CTRL, FORCE, cfg_adapt_force),
      CFG(ADAPT_MAIN, MAIN, cfg_main),
      CFG(ADAPT_PRE, MIN, cfg_pre_min),
      CFG(ADAPT_PRE, MAX, cfg_pre_max),
      CFG(ADAPT_POST, MIN, cfg_post_min),
      CFG(ADAPT_POST, MAX, cfg_post_max),
      CFG(ADAPT_RHO, MAX, cfg_rho_max),
      CFG(ADAPT_SHIFT0, TAP_ACQ, cfg_tap_shift_acq),
      CFG(ADAPT_SHIFT0, TAP_TRK, cfg_tap_shift_trk),
      CFG(ADAPT_SHIFT0, LEVEL_ACQ, cfg_level_shift_acq),
      CFG(ADAPT_SHIFT0, LEVEL_TRK, cfg_level_shift_trk),
      CFG(ADAPT_SHIFT1, RHO_ACQ, cfg_rho_shift_acq),
      CFG(ADAPT_SHIFT1, RHO_TRK, cfg_rho_shift_trk),
      CFG(ADAPT_SHIFT1, BLIND_SHIFT, cfg_blind_shift),
      CFG(ADAPT_SHIFT1, BLIND_WINDOWS, cfg_blind_windows),
      CFG(ADAPT_WINDOW, WINDOW, cfg_adapt_window),
      CFG(ADAPT_WINDOW, LEVEL_MIN, cfg_adapt_level_min),
      CFG(ADAPT_SAT, SAT_MAX, cfg_adapt_sat_max),
      CFG(FORCE_RHO, VALUE, cfg_force_rho),
      CFG(CAL_CTRL, FREEZE, cfg_cal_freeze),
      CFG(CAL_CTRL, WINDOW, cfg_cal_window),
      CFG(CAL_LEVEL, LEVEL_MIN, cfg_cal_level_min),
      CFG(CAL_LEVEL, SAT_MAX, cfg_cal_sat_max),
      CFG(CAL_GAIN, PEAK_TARGET, cfg_peak_target),
      CFG(CAL_GAIN, OFFSET_SHIFT, cfg_offset_shift),
      CFG(CAL_GAIN, GAIN_SHIFT, cfg_gain_shift),
      CFG(CAL_GAIN, SETTLE_STEP, cfg_settle_step),
      CFG(CAL_SKEW, INTERVAL, cfg_skew_interval),
      CFG(CAL_SKEW, SHIFT, cfg_skew_shift),
      CFG(CAL_SCALE, FACTOR, cfg_gain_scale),
      CFG(CAL_SCALE, STEP_ENABLE, cfg_step_enable),
      CFG(CAL_SCALE, STEP_WINDOWS, cfg_step_windows),
      CFG(CAL_SCALE, STEP_LIMIT, cfg_step_limit),
      CFG(CAL_SCALE, STEP_HYSTERESIS, cfg_step_hysteresis),
      CFG(CAL_SCALE, STEP_INTERVAL, cfg_step_interval),
      CFG(MON_CTRL, PRBS_SEL, cfg_prbs_sel),
      CFG(MON_CTRL, HIST_FREEZE, cfg_hist_freeze),
      CFG(MON_CTRL, SNR_WINDOW, cfg_snr_window),
      CFG(MON_THR, PE_THR, cfg_pe_thr),
      CFG(MON_THR, SAT_THR, cfg_sat_thr),
  };
  for (uint32_t n = 0; n < ARX_FORCE_TAP_COUNT; ++n)
    ports.push_back(CfgPort{ARX_FORCE_TAP_ADDR(n), ARX_FORCE_TAP_VALUE_LSB, ARX_FORCE_TAP_VALUE_WIDTH,
                            "cfg_force_coef[" + std::to_string(n) + "]",
                            [n](const Varx_csr& d) { return bench::get(d.cfg_force_coef, int(n), 10); }});
  for (uint32_t n = 0; n < ARX_FORCE_LEVEL_COUNT; ++n)
    ports.push_back(CfgPort{ARX_FORCE_LEVEL_ADDR(n), ARX_FORCE_LEVEL_VALUE_LSB, ARX_FORCE_LEVEL_VALUE_WIDTH,
                            "cfg_force_level[" + std::to_string(n) + "]",
                            [n](const Varx_csr& d) { return bench::get(d.cfg_force_level, int(n), 10); }});
  return ports;
}

// fields whose value after the coming rx_clk edge leaves the register file for the copies and
// products of other units
std::vector<CfgPort> next_ports() {
  return {
      CFG(SEQ_LOCK, TED_THR, cfg_ted_thr_next),
      CFG(SEQ_THR, LOCK_THR, cfg_lock_thr_next),
      CFG(SEQ_THR, UNLOCK_THR, cfg_unlock_thr_next),
      CFG(CAL_CTRL, WINDOW, cfg_cal_window_next),
      CFG(CAL_LEVEL, LEVEL_MIN, cfg_cal_level_min_next),
      CFG(CAL_GAIN, OFFSET_SHIFT, cfg_offset_shift_next),
      CFG(CAL_GAIN, GAIN_SHIFT, cfg_gain_shift_next),
      CFG(CAL_GAIN, SETTLE_STEP, cfg_settle_step_next),
      CFG(CTRL, DET_ENABLE, cfg_det_enable_next),
      CFG(CTRL, RETIME_ENABLE, cfg_retime_enable_next),
      CFG(RETIME, GAIN, cfg_retime_gain_next),
      CFG(RETIME, SHIFT, cfg_retime_shift_next),
      CFG_WEIGHTS(cfg_retime_weight_next)
      CFG_PART(REL_THR, THR0, cfg_rel_thr_next),
      CFG_PART(REL_THR, THR1, cfg_rel_thr_next),
      CFG_PART(REL_THR, THR2, cfg_rel_thr_next),
      CFG_PART(SREL_THR, THR0, cfg_slicer_rel_thr_next),
      CFG_PART(SREL_THR, THR1, cfg_slicer_rel_thr_next),
      CFG_PART(SREL_THR, THR2, cfg_slicer_rel_thr_next),
      CFG(CDR_GAIN, KP_ACQ, cfg_kp_acq_next),
      CFG(CDR_GAIN, KI_ACQ, cfg_ki_acq_next),
      CFG(CDR_GAIN, KP_TRK, cfg_kp_trk_next),
      CFG(CDR_GAIN, KI_TRK, cfg_ki_trk_next),
      CFG(ADAPT_MAIN, MAIN, cfg_main_next),
      CFG(ADAPT_PRE, MIN, cfg_pre_min_next),
      CFG(ADAPT_PRE, MAX, cfg_pre_max_next),
      CFG(ADAPT_POST, MIN, cfg_post_min_next),
      CFG(ADAPT_POST, MAX, cfg_post_max_next),
      CFG(ADAPT_RHO, MAX, cfg_rho_max_next),
      CFG(ADAPT_SHIFT0, TAP_ACQ, cfg_tap_shift_acq_next),
      CFG(ADAPT_SHIFT0, TAP_TRK, cfg_tap_shift_trk_next),
      CFG(ADAPT_SHIFT0, LEVEL_ACQ, cfg_level_shift_acq_next),
      CFG(ADAPT_SHIFT0, LEVEL_TRK, cfg_level_shift_trk_next),
      CFG(ADAPT_SHIFT1, RHO_ACQ, cfg_rho_shift_acq_next),
      CFG(ADAPT_SHIFT1, RHO_TRK, cfg_rho_shift_trk_next),
  };
}

#undef CFG
#undef CFG_PART
#undef CFG_WEIGHT
#undef CFG_WEIGHTS

struct Clock {
  int64_t period;
  int64_t next;
  bool high;
};

struct ResetInterval {
  int64_t start;
  int64_t last_low;
  int64_t end;
  int64_t bound;
};

struct Request {
  enum Kind { kCommit, kCommand, kSlice, kHist };
  Kind kind = kCommit;
  int64_t setup = 0;
  bool orphan = false;
  bool done = false;
  bool failed = false;
  bool must_fail = false;
  uint32_t sets = 0;
  std::vector<uint32_t> values;
  bool taken = false;
  int64_t take_time = kNever;
  uint32_t command = 0;
  int pulses[kPulses] = {0, 0, 0};
  int64_t pulse_edge[kPulses] = {-1, -1, -1};
  int64_t pulse_time[kPulses] = {kNever, kNever, kNever};
  uint32_t space = 0;
  uint32_t index = 0;
  bool requested = false;
  bool answered = false;
  uint32_t hist_data = 0;
};

struct Transfer {
  uint32_t address = 0;
  bool write = false;
  uint32_t data = 0;
  uint32_t strobe = 0;
  uint32_t prot = 0;
  int gap = 0;
  std::function<void(int64_t)> on_plan;
  int trial = -1;
  int reg = -1;
  bool waits = false;
  bool first_after_p = false;
  bool first_after_rx = false;
  bool late_reported = false;
  int64_t setup = 0;
  int64_t first_access = 0;
  int64_t deadline = 0;
  uint32_t ind_addr = 0;
  std::shared_ptr<Request> request;
};

struct HistResponse {
  std::shared_ptr<Request> request;
  int64_t edge;
  int latency;
};

struct IrqExpectation {
  int64_t x = 0;
  bool valid = false;
  bool must = false;
  bool may = false;
  int pending = 0;
  int only = -1;
  bool lone = false;
  bool steady = false;
  bool trial = false;
  int64_t origin = 0;
  uint32_t enable = 0;
};

struct Scheduled {
  int64_t time;
  int bit;
};

// Directed reset cases. Every trial builds a model of its own from a fresh random initial state, so
// that a clock can be held stopped from power-up.
constexpr int64_t kNominalPclk = 10000;
constexpr int64_t kNominalRx = 2711;

template <std::size_t N>
void zero(VlWide<N>& bus) {
  for (std::size_t i = 0; i < N; ++i) bus[i] = 0;
}
template <typename T>
void zero(T& bus) {
  bus = 0;
}

class Rig {
 public:
  Rig(const VerilatedContext& parent, int seed, int64_t pclk_period, int64_t rx_period)
      : context_(std::make_unique<VerilatedContext>()), pclk_period_(pclk_period), rx_period_(rx_period) {
    context_->randReset(parent.randReset());
    context_->randSeed(seed);
    // a failed assertion is counted by the trial rather than ending the run
    context_->errorLimit(1 << 30);
    Verilated::threadContextp(context_.get());
    dut = std::make_unique<Varx_csr>(context_.get(), "directed");
    dut->pclk = 0;
    dut->rx_clk = 0;
    dut->p_rst_n = 0;
    dut->rx_rst_n = 0;
    idle();
    zero(dut->st_state), zero(dut->st_link_up), zero(dut->st_freq_lock), zero(dut->st_cal_done);
    zero(dut->st_adapt_frozen), zero(dut->st_adapt_blind), zero(dut->st_prbs_lock), zero(dut->st_gain_refused);
    zero(dut->st_pi_code), zero(dut->st_freq), zero(dut->st_rho), zero(dut->st_gain_common);
    zero(dut->st_gain_steps), zero(dut->st_level), zero(dut->st_coef), zero(dut->st_timeout_count);
    zero(dut->st_relock_count), zero(dut->st_adapt_discard), zero(dut->st_cal_discard);
    zero(dut->st_word_count), zero(dut->st_prbs_err_count), zero(dut->st_sat_count);
    zero(dut->st_disagree_count), zero(dut->st_pe_count), zero(dut->st_snr_sum);
    zero(dut->st_offset), zero(dut->st_gain), zero(dut->st_trim);
    dut->ev_lock_loss = 0;
    dut->ev_saturation = 0;
    dut->sig_det = 0;
    dut->hist_rd_valid = 0;
    dut->hist_rd_data = 0;
    p_next_ = now_ + pclk_period / 2;
    dut->eval();
  }
  ~Rig() {
    dut->final();
    dut.reset();
    if (on_close) on_close(int(context_->errorCount()));
  }

  void start_rx(int64_t first_rise) {
    rx_on_ = true;
    r_next_ = first_rise;
  }

  // one time step of either clock, true when it held a pclk rise
  bool step() {
    const int64_t t = rx_on_ ? std::min(p_next_, r_next_) : p_next_;
    now_ = t;
    context_->time(uint64_t(t));
    const bool p_edge = p_next_ == t, r_edge = rx_on_ && r_next_ == t;
    const bool p_rise = p_edge && !p_high_, r_rise = r_edge && !r_high_;
    if (p_rise) {
      ready = dut->s_apb_pready;
      error = dut->s_apb_pslverr;
      rdata = dut->s_apb_prdata;
      irq = dut->irq;
    }
    if (p_edge) {
      p_high_ = !p_high_;
      dut->pclk = p_high_;
      p_next_ = t + (p_high_ ? pclk_period_ / 2 : pclk_period_ - pclk_period_ / 2);
    }
    if (r_edge) {
      r_high_ = !r_high_;
      dut->rx_clk = r_high_;
      r_next_ = t + (r_high_ ? rx_period_ / 2 : rx_period_ - rx_period_ / 2);
    }
    dut->eval();
    if (r_rise) {
      rx_rises.push_back(t);
      if (after_rx) after_rx();
      dut->eval();
    }
    if (p_rise) p_rises.push_back(t);
    return p_rise;
  }

  void pclk(int cycles = 1) {
    for (int n = 0; n < cycles; ++n)
      while (!step()) {
      }
  }

  void idle() {
    dut->s_apb_psel = 0;
    dut->s_apb_penable = 0;
    dut->s_apb_pwrite = 0;
    dut->s_apb_paddr = 0;
    dut->s_apb_pwdata = 0;
    dut->s_apb_pstrb = 0;
    dut->s_apb_pprot = 0;
  }

  // an APB transfer started after a pclk rise, false when pready stays low for limit cycles
  bool transfer(bool write, uint32_t address, uint32_t data, uint32_t& read_data, bool& slave_error, int limit) {
    dut->s_apb_psel = 1;
    dut->s_apb_penable = 0;
    dut->s_apb_pwrite = write;
    dut->s_apb_paddr = address;
    dut->s_apb_pwdata = data;
    dut->s_apb_pstrb = write ? 0xf : 0;
    dut->eval();
    pclk();
    dut->s_apb_penable = 1;
    dut->eval();
    for (int n = 0; n < limit; ++n) {
      pclk();
      if (ready) {
        read_data = rdata;
        slave_error = error;
        idle();
        dut->eval();
        return true;
      }
    }
    idle();
    dut->eval();
    return false;
  }

  int64_t now() const { return now_; }
  int64_t bound() const { return kBoundCycles * (pclk_period_ + rx_period_); }
  int64_t pclk_period() const { return pclk_period_; }

  std::unique_ptr<VerilatedContext> context_;

 public:
  std::unique_ptr<Varx_csr> dut;
  std::function<void()> after_rx;
  std::function<void(int)> on_close;
  std::vector<int64_t> p_rises;
  std::vector<int64_t> rx_rises;
  bool ready = false, error = false, irq = false;
  uint32_t rdata = 0;

 private:
  int64_t pclk_period_, rx_period_;
  int64_t now_ = 0;
  int64_t p_next_ = 0, r_next_ = 0;
  bool p_high_ = false, r_high_ = false, rx_on_ = false;
};

class Directed {
 public:
  Directed(VerilatedContext* context, uint32_t seed) : context_(context), seed_(seed) {}

  void run() {
    event_after_presetn();
    requests_after_presetn();
    late_rx_clock();
    irq_after_presetn();
    Verilated::threadContextp(context_);
  }

  std::map<std::string, long> failures;
  std::map<std::string, long> coverage;
  std::string first_failure;

 private:
  // a context of its own for every trial, seeded apart, so that every trial starts from its own state
  std::unique_ptr<Rig> rig(int64_t pclk_period, int64_t rx_period) {
    ++trials_;
    auto made = std::make_unique<Rig>(*context_, int(seed_ * 7919u + uint32_t(trials_)), pclk_period, rx_period);
    made->on_close = [this](int errors) {
      if (errors) fail("the bound checkers hold", std::to_string(errors) + " assertion failures");
    };
    return made;
  }

  void fail(const std::string& rule, const std::string& detail) {
    if (failures[rule]++ < 3)
      std::printf("error: seed=%u directed trial=%d rule=\"%s\" %s\n", seed_, trials_, rule.c_str(), detail.c_str());
    if (first_failure.empty()) first_failure = rule + " in directed trial " + std::to_string(trials_);
  }

  bool read(Rig& r, uint32_t address, uint32_t& value, const char* what) {
    bool slave_error = false;
    if (!r.transfer(false, address, 0, value, slave_error, 400)) {
      fail("pready rises at most 12 pclk cycles plus 12 rx_clk cycles after presetn is released",
           std::string(what) + " read never completes");
      return false;
    }
    if (slave_error) {
      fail("INT_STATUS and LINK read without error", std::string(what) + " read with PSLVERR");
      return false;
    }
    return true;
  }

  void write(Rig& r, uint32_t address, uint32_t data) {
    uint32_t unused = 0;
    bool slave_error = false;
    if (!r.transfer(true, address, data, unused, slave_error, 400))
      fail("pready rises at most 12 pclk cycles plus 12 rx_clk cycles after presetn is released",
           "write never completes");
  }

  // rx_rst_n falls at power-up and rises after the rx_clk rise numbered release
  void hold_rx_reset(Rig& r, size_t release) {
    r.after_rx = [&r, release]() { r.dut->rx_rst_n = r.rx_rises.size() >= release; };
  }

  void event_after_presetn();
  void requests_after_presetn();
  void late_rx_clock();
  void irq_after_presetn();

  VerilatedContext* context_;
  uint32_t seed_;
  int trials_ = 0;
};

// Link up, RX_RESET and zero to three further events answered, so that both resting values of the
// event toggle are met, presetn low for four pclk cycles, and a saturation event 0 to
// 5 rx_clk cycles after the release, which must set its bit within the bound of the event.
void Directed::event_after_presetn() {
  constexpr int kPhases = 8;
  for (int phase = 0; phase < kPhases; ++phase)
    for (int answered = 0; answered <= 3; ++answered)
      for (int delay = 0; delay <= 5; ++delay) {
        auto owned = rig(kNominalPclk, kNominalRx);
        Rig& r = *owned;
        r.start_rx(r.now() + kNominalRx * (1 + phase) / kPhases + kNominalPclk / 4);
        hold_rx_reset(r, 20);
        r.pclk(8);
        r.dut->p_rst_n = 1;
        uint32_t value = 0;
        if (!read(r, ARX_LINK_ADDR, value, "LINK")) continue;
        r.pclk(40);
        write(r, ARX_INT_STATUS_ADDR, 0x1f);

        // events answered before the reset
        bool answered_ok = true;
        for (int n = 0; n < answered; ++n) {
          r.dut->ev_lock_loss = 1;
          r.after_rx = [&r]() { r.dut->ev_lock_loss = 0; };
          r.pclk(40);
          if (!read(r, ARX_INT_STATUS_ADDR, value, "INT_STATUS")) answered_ok = false;
          else if (!(value >> ARX_INT_STATUS_LOCK_LOSS_LSB & 1)) {
            fail("an event sets its INT_STATUS bit within 12 pclk cycles plus 12 rx_clk cycles",
                 "LOCK_LOSS read 0 before the presetn pulse");
            answered_ok = false;
          }
          write(r, ARX_INT_STATUS_ADDR, 0x1f);
          r.pclk(10);
        }
        if (!answered_ok) continue;
        r.pclk(20);

        // presetn pulse of the least length, then the event
        r.dut->p_rst_n = 0;
        r.pclk(4);
        r.dut->p_rst_n = 1;
        const size_t event_rise = r.rx_rises.size() + size_t(delay);
        r.dut->ev_saturation = delay == 0;
        r.after_rx = [&r, event_rise]() { r.dut->ev_saturation = r.rx_rises.size() == event_rise; };
        while (r.rx_rises.size() <= event_rise) r.step();
        const int64_t deadline = r.rx_rises[event_rise] + r.bound();
        while (r.now() < deadline) r.pclk();
        coverage["directed saturation event after presetn"]++;
        if (!read(r, ARX_INT_STATUS_ADDR, value, "INT_STATUS")) continue;
        if (!(value >> ARX_INT_STATUS_SATURATION_LSB & 1)) {
          r.pclk(300);
          uint32_t later = 0;
          const bool late = read(r, ARX_INT_STATUS_ADDR, later, "INT_STATUS") &&
                            (later >> ARX_INT_STATUS_SATURATION_LSB & 1);
          char text[200];
          std::snprintf(text, sizeof text,
                        "SATURATION read 0, event %d rx_clk cycles after the release, %d events answered after "
                        "RX_RESET, phase %d, %s",
                        delay, answered, phase, late ? "set later" : "still 0 after 300 pclk cycles");
          fail("an event that occurs during or after a pclk reset sets its INT_STATUS bit within 12 pclk cycles "
               "plus 12 rx_clk cycles",
               text);
        }
      }
}

// Link up, one or two rounds of a commit, a command and a histogram read answered, then presetn low
// for four pclk cycles. No request is made after the pulse, so the rx_clk end must give no command
// pulse, no histogram request and no change of the settings in force.
void Directed::requests_after_presetn() {
  constexpr int kPhases = 8;
  for (int phase = 0; phase < kPhases; ++phase)
    for (int rounds = 1; rounds <= 2; ++rounds) {
      auto owned = rig(kNominalPclk, kNominalRx);
      Rig& r = *owned;
      long pulses = 0, hist_requests = 0;
      size_t answer_at = 0;
      r.start_rx(r.now() + kNominalRx * (1 + phase) / kPhases + kNominalPclk / 4);
      r.after_rx = [&]() {
        const size_t rise = r.rx_rises.size();
        r.dut->rx_rst_n = rise >= 20;
        pulses += r.dut->cmd_clear_counters + r.dut->cmd_clear_hist + r.dut->cmd_gain_write;
        if (r.dut->hist_rd_req) ++hist_requests, answer_at = rise + 2;
        r.dut->hist_rd_valid = rise == answer_at;
        r.dut->hist_rd_data = uint32_t(rise);
      };
      r.pclk(8);
      r.dut->p_rst_n = 1;
      uint32_t value = 0;
      if (!read(r, ARX_LINK_ADDR, value, "LINK")) continue;

      for (int n = 0; n < rounds; ++n) {
        write(r, ARX_MON_THR_ADDR, uint32_t(0x55 + n) << ARX_MON_THR_PE_THR_LSB | 0x123u << ARX_MON_THR_SAT_THR_LSB);
        write(r, ARX_COMMIT_ADDR, 1u << ARX_SET_MON);
        write(r, ARX_COMMAND_ADDR,
              ARX_COMMAND_CLEAR_COUNTERS_MASK | ARX_COMMAND_CLEAR_HIST_MASK | ARX_COMMAND_GAIN_WRITE_MASK);
        write(r, ARX_IND_ADDR_ADDR, 4u << ARX_IND_ADDR_SPACE_LSB | uint32_t(n));
        read(r, ARX_IND_DATA_ADDR, value, "IND_DATA");
        r.pclk(10);
      }
      r.pclk(20);
      const uint32_t pe_thr = r.dut->cfg_pe_thr, sat_thr = r.dut->cfg_sat_thr;
      const long pulses_before = pulses, requests_before = hist_requests;
      if (pe_thr != uint32_t(0x55 + rounds - 1) || sat_thr != 0x123u || pulses < 3 * rounds || hist_requests != rounds)
        fail("a commit, a command and a histogram read are each taken once",
             "MON set or pulses or histogram requests missing before the presetn pulse");

      r.dut->p_rst_n = 0;
      r.pclk(4);
      r.dut->p_rst_n = 1;
      read(r, ARX_LINK_ADDR, value, "LINK");
      r.pclk(100);
      coverage["directed requests answered before presetn"]++;
      char text[200];
      std::snprintf(text, sizeof text, "%d rounds answered before the pulse, phase %d", rounds, phase);
      if (pulses != pulses_before)
        fail("a command pulse is given exactly once for each accepted command",
             std::string("command pulse after presetn with no command, ") + text);
      if (hist_requests != requests_before)
        fail("hist_rd_req is raised once for each histogram read of IND_DATA",
             std::string("hist_rd_req after presetn with no read, ") + text);
      if (r.dut->cfg_pe_thr != pe_thr || r.dut->cfg_sat_thr != sat_thr)
        fail("presetn leaves the settings in force unchanged", std::string("MON set changed, ") + text);
    }
}

// Power-up with rx_clk stopped, presetn released, rx_clk starting 2 to 40 pclk cycles later and
// rx_rst_n released 4 to 12 rx_clk cycles after that. RX_RESET must be set 30 pclk cycles later.
void Directed::late_rx_clock() {
  constexpr int kTrials = 48;
  constexpr int kPhases = 16;
  for (int trial = 0; trial < kTrials; ++trial) {
    const int start = 2 + trial * 13 % 39;
    const int phase = trial % kPhases;
    const size_t hold = size_t(4 + trial % 9);
    auto owned = rig(kNominalPclk, kNominalRx);
    Rig& r = *owned;
    hold_rx_reset(r, hold);
    r.pclk(8);
    r.dut->p_rst_n = 1;
    r.start_rx(r.now() + start * kNominalPclk + kNominalPclk * phase / kPhases + 1);
    while (r.rx_rises.size() < hold) r.step();
    r.pclk(30);
    coverage["directed rx_clk started after presetn"]++;
    uint32_t status = 0, link = 0;
    if (!read(r, ARX_INT_STATUS_ADDR, status, "INT_STATUS") || !read(r, ARX_LINK_ADDR, link, "LINK")) continue;
    char text[200];
    std::snprintf(text, sizeof text, "INT_STATUS=0x%02x LINK=0x%x, rx_clk %d pclk cycles and %d/%d after presetn, "
                  "rx_rst_n %zu rx_clk cycles", status, link, start, phase, kPhases, hold);
    if (!(status >> ARX_INT_STATUS_RX_RESET_LSB & 1))
      fail("RX_RESET is set by the rx_clk domain leaving its first reset after power-up", text);
    if (!(link & ARX_LINK_RX_READY_MASK))
      fail("LINK.RX_READY is set while the rx_clk domain takes requests", text);
  }
}

// Power-up with rx_clk stopped and presetn low for 16 pclk cycles: irq must be low 100 pclk cycles
// after the release, whatever the initial state.
void Directed::irq_after_presetn() {
  constexpr int kTrials = 64;
  for (int trial = 0; trial < kTrials; ++trial) {
    auto owned = rig(kNominalPclk, kNominalRx);
    Rig& r = *owned;
    r.dut->rx_rst_n = trial % 2;
    r.pclk(16);
    r.dut->p_rst_n = 1;
    r.pclk(100);
    coverage["directed presetn with rx_clk stopped"]++;
    if (r.irq)
      fail("irq is low after presetn, because INT_STATUS and INT_ENABLE reset to 0",
           "irq high 100 pclk cycles after presetn, rx_rst_n " + std::to_string(trial % 2));
  }
}

class Bench {
 public:
  Bench(VerilatedContext* context, const bench::Options& options, bool verbose)
      : context_(context),
        options_(options),
        verbose_(verbose),
        random_(options.seed),
        slope_random_(options.seed ^ 0x5a0e5eedu),
        dut_(std::make_unique<Varx_csr>(context)),
        map_(csr::register_map(kLanes)),
        ports_(cfg_ports()),
        next_ports_(next_ports()) {
    for (int i = 0; i < int(map_.size()); ++i) {
      index_of_[map_[i].address] = i;
      if (map_[i].set >= 0) set_regs_[map_[i].set].push_back(i);
      reset_.push_back(map_[i].reset());
    }
    shadow_ = reset_;
    unwritten_.assign(map_.size(), true);
    in_force_ = reset_;
    field_changed_.assign(ports_.size(), false);
    check_port_table();
    check_build_fields();
    plan_segments();
  }

  int run();

 private:
  // setup
  void check_port_table();
  void check_build_fields();
  void plan_segments();
  void start_segment(int segment);

  // clock edges
  void rx_before(int64_t t);
  void rx_after(int64_t t);
  void p_before(int64_t t);
  void p_after(int64_t t);

  // rx_clk side
  void observe_cfg(int64_t edge);
  void observe_next(bool after_edge);
  void count_pulses(int64_t edge);
  void observe_hist_request(int64_t edge);
  void take(Request& q, int64_t time, const char* what);
  void drive_rx(int64_t t);
  bool next_rx_reset(int64_t t);
  void fire_event(int bit);

  // pclk side
  void expect_irq(int64_t x, int64_t before);
  void check_irq(bool irq);
  void begin_transfer(int64_t t);
  void waiting(int64_t t);
  void complete(int64_t t, uint32_t prdata, bool pslverr);
  void complete_request(const Transfer& x, int64_t t, uint32_t prdata, bool pslverr);
  void link_up(int64_t t);
  void master_step(int64_t t, bool first_after_rx);
  void drive_setup(const Transfer& x);
  void drive_idle();
  void assert_p_reset(int64_t t);
  bool want_p_reset(int64_t t);
  bool want_rx_reset(int64_t t);
  Transfer first_transfer();
  void queue_reset_reads();

  // stimulus
  void generate();
  void op_commit();
  void op_whole_set();
  void op_snapshot();
  void op_indirect();
  void op_command();
  void op_interrupts();
  void op_trial();
  void op_during_rx_reset();
  void op_random();
  Transfer read(uint32_t address);
  Transfer write(uint32_t address, uint32_t data, uint32_t strobe = 0xf);
  uint32_t random_strobe() { return random_.chance(0.6) ? 0xf : uint32_t(random_.range(0, 15)); }
  uint32_t random_data();
  int random_gap();
  uint32_t unmapped_address();
  int register_of_set(int set) { return set_regs_[set][random_.range(0, int(set_regs_[set].size()) - 1)]; }

  // model queries
  int64_t bound() const { return kBoundCycles * (pclk_.period + rx_.period); }
  int64_t event_latency(int bit) const {
    return latency_known_[bit] ? latency_[bit] : 3 * pclk_.period + 2 * rx_.period;
  }
  bool reset_edge_between(int64_t first, int64_t last) const;
  bool started_in_rx_reset(int64_t setup) const;
  bool rx_reset_near(int64_t first, int64_t last) const;
  int rx_ready_expected(int64_t first, int64_t last) const;
  uint32_t enable_at(int64_t x) const;
  void record_enable(int64_t time, uint32_t value);
  std::vector<uint32_t> read_cfg() const;
  std::vector<uint32_t> apply(const std::vector<uint32_t>& base, const Request& q) const;
  bool p_quiet(int64_t x) const;

  // reporting
  void fail(const std::string& rule, const std::string& detail);
  void count(const std::string& name, long n = 1) { coverage_[name] += n; }
  std::string where() const;

  VerilatedContext* context_;
  bench::Options options_;
  bool verbose_;
  bench::Random random_;
  // draws of the 200G-only addresses in the other builds, apart so that the main stream is that of
  // the release
  bench::Random slope_random_;
  std::unique_ptr<Varx_csr> dut_;
  std::vector<csr::Register> map_;
  std::vector<CfgPort> ports_;
  std::vector<CfgPort> next_ports_;
  std::vector<uint32_t> next_seen_;
  std::map<uint32_t, int> index_of_;
  std::vector<int> set_regs_[ARX_SETS];
  std::vector<uint32_t> reset_;
  std::vector<uint32_t> shadow_;
  std::vector<bool> unwritten_;
  std::vector<uint32_t> in_force_;
  std::vector<bool> field_changed_;

  // clocks and segments
  Clock pclk_{10000, 0, false};
  Clock rx_{2711, 0, false};
  std::vector<std::pair<int64_t, int64_t>> segment_periods_;
  int segment_ = 0;
  long segment_end_ = 0;
  bool quiesce_ = false;
  int64_t quiesce_since_ = 0;
  int64_t now_ = 0;

  // edge history
  std::vector<int64_t> p_times_;
  std::vector<uint8_t> p_reset_;
  std::vector<uint8_t> irq_history_;
  std::vector<int64_t> rx_times_;
  std::vector<uint8_t> rx_reset_;
  std::vector<uint16_t> timeout_history_;
  int64_t rx_applied_ = -1;

  // rx_clk domain
  std::vector<ResetInterval> rx_resets_;
  bool rx_reset_driven_ = true;
  int rx_reset_left_ = 0;
  int rx_reset_mode_ = 0;
  bool rx_release_wanted_ = false;
  int rx_hold_edges_ = 0;
  bool rx_first_access_due_ = false;
  int64_t next_rx_reset_time_ = 0;
  int64_t last_rx_release_ = 0;
  int rx_edges_since_release_ = 0;
  bool power_up_rx_ = true;
  bool power_up_p_ = true;
  bool power_up_late_ = false;
  int64_t power_up_rx_release_ = kNever;
  uint32_t timeout_count_ = 0;
  bool sig_det_ = false;
  bool prev_sig_det_ = false;
  bool lock_loss_pulse_ = false;
  bool saturation_pulse_ = false;
  double event_rate_ = 0.0;
  int event_phase_left_ = 0;
  std::vector<Scheduled> scheduled_;
  std::vector<HistResponse> responses_;
  int64_t pulse_seen_after_[kPulses] = {-1, -1, -1};

  // interrupts
  csr::InterruptBit status_[csr::kInterrupts];
  std::vector<std::pair<int64_t, uint32_t>> enable_history_{{0, 0}};
  int64_t latency_[csr::kInterrupts] = {};
  bool latency_known_[csr::kInterrupts] = {};
  IrqExpectation irq_expected_;
  int trial_bit_ = -1;
  int64_t trial_clear_ = kNever;
  bool trial_active_ = false;
  int trials_ = 0;

  // pclk domain and the master
  enum Phase { kIdle, kSetup, kAccess };
  Phase phase_ = kIdle;
  Transfer current_;
  Transfer next_;
  bool have_next_ = false;
  int gap_left_ = 0;
  std::deque<Transfer> queue_;
  std::vector<std::shared_ptr<Request>> requests_;
  uint32_t ind_addr_ = 0;
  bool snapshot_zero_ = true;
  std::vector<int64_t> snapshot_edges_;
  bool p_reset_driven_ = true;
  int p_reset_left_ = 0;
  bool p_linked_ = false;
  int64_t p_reset_start_ = 0;
  int64_t p_release_ = 0;
  int64_t p_linked_at_ = 0;
  std::vector<std::pair<int64_t, int64_t>> p_windows_;
  int64_t next_p_reset_time_ = 0;
  int p_reset_mode_ = 0;
  long commits_since_p_reset_ = 0;
  int64_t last_complete_ = -1;
  int last_commit_sets_ = 0;
  long p_edges_ = 0;
  bool hung_ = false;

  // results
  double worst_wait_ = 0.0;
  double worst_event_ = 0.0;
  std::map<std::string, long> coverage_;
  std::map<std::string, long> failures_;
  long failure_lines_ = 0;
  std::string first_failure_;
};

// BUILD reads the bench's own lane count and one decoder per block of lanes, whatever the map gives
void Bench::check_build_fields() {
  const uint32_t lanes = uint32_t(kLanes);
  const uint32_t decoders = lanes / uint32_t(kBlock);
  const uint32_t expected = (lanes << ARX_BUILD_LANES_LSB) | (decoders << ARX_BUILD_DECODERS_LSB);
  const bool fits = lanes <= (ARX_BUILD_LANES_MASK >> ARX_BUILD_LANES_LSB) &&
                    decoders <= (ARX_BUILD_DECODERS_MASK >> ARX_BUILD_DECODERS_LSB);
  const uint32_t reset = reset_[index_of_.at(ARX_BUILD_ADDR)];
  if (!fits || reset != expected) {
    std::printf("FAIL arx_csr lanes=%d seed=%u BUILD reads 0x%08x in the map, %u lanes and %u decoders are 0x%08x%s\n",
                kLanes, options_.seed, reset, lanes, decoders, expected, fits ? "" : ", wider than the fields");
    std::exit(1);
  }
}

// every field of every set register has exactly one port
void Bench::check_port_table() {
  for (const csr::Register& r : map_) {
    if (r.set < 0) continue;
    for (const csr::Field& f : r.fields) {
      int found = 0;
      for (const CfgPort& p : ports_) found += p.address == r.address && p.lsb == f.lsb && p.width == f.width;
      if (found != 1) {
        std::printf("FAIL arx_csr lanes=%d seed=%u port table: %s.%s has %d ports\n", kLanes, options_.seed,
                    r.name.c_str(), f.name.c_str(), found);
        std::exit(1);
      }
    }
  }
}

// segment 0 runs at the nominal clocks, the others near 1:5, near 5:1 and anywhere between
void Bench::plan_segments() {
  segment_periods_.push_back({10000, 2711});
  std::vector<std::pair<double, double>> ratios = {{4.0, 5.0}, {0.2, 0.25}, {0.2, 5.0}};
  for (int i = int(ratios.size()) - 1; i > 0; --i) std::swap(ratios[i], ratios[random_.range(0, i)]);
  for (const auto& range : ratios) {
    const double u = random_.range(0, 1000000) / 1e6;
    const double ratio = std::exp(std::log(range.first) + u * (std::log(range.second) - std::log(range.first)));
    const int64_t rx_period = 2 * random_.range(1100, 1600);
    const int64_t pclk_period = std::max<int64_t>(8, 2 * int64_t(std::llround(ratio * rx_period / 2)));
    segment_periods_.push_back({pclk_period, rx_period});
  }
}

void Bench::start_segment(int segment) {
  segment_ = segment;
  pclk_.period = segment_periods_[segment].first;
  rx_.period = segment_periods_[segment].second;
  segment_end_ = long(options_.cycles) * (segment + 1) / kSegments;
  quiesce_ = false;
}

std::string Bench::where() const {
  char text[160];
  std::snprintf(text, sizeof text, "time=%" PRId64 "ps pclk_cycle=%zu rx_cycle=%zu segment=%d Tp=%" PRId64
                " Tr=%" PRId64, now_, p_times_.size(), rx_times_.size(), segment_, pclk_.period, rx_.period);
  return text;
}

void Bench::fail(const std::string& rule, const std::string& detail) {
  if (failures_[rule]++ == 0 && failure_lines_ < 40) {
    ++failure_lines_;
    std::printf("error: seed=%u %s rule=\"%s\" %s\n", options_.seed, where().c_str(), rule.c_str(), detail.c_str());
    if (first_failure_.empty()) first_failure_ = rule + " at " + where();
  }
}

std::vector<uint32_t> Bench::read_cfg() const {
  std::vector<uint32_t> seen(map_.size(), 0);
  for (const CfgPort& p : ports_) {
    const uint32_t mask = p.width >= 32 ? 0xffffffffu : (1u << p.width) - 1u;
    seen[index_of_.at(p.address)] |= (p.read(*dut_) & mask) << p.lsb;
  }
  for (size_t i = 0; i < map_.size(); ++i)
    if (map_[i].set < 0) seen[i] = in_force_[i];
  return seen;
}

std::vector<uint32_t> Bench::apply(const std::vector<uint32_t>& base, const Request& q) const {
  std::vector<uint32_t> result = base;
  for (int s = 0; s < int(ARX_SETS); ++s)
    if (q.sets >> s & 1)
      for (int i : set_regs_[s]) result[i] = q.values[i];
  return result;
}

bool Bench::reset_edge_between(int64_t first, int64_t last) const {
  for (const ResetInterval& r : rx_resets_)
    if (r.start <= last && r.last_low >= first) return true;
  return false;
}

// The pclk end learns of an rx_clk reset only through a synchronizer, so a request counts as made
// during the reset when the reset lasts at least the bound beyond it.
bool Bench::started_in_rx_reset(int64_t setup) const {
  for (const ResetInterval& r : rx_resets_)
    if (r.start <= setup && (r.end == kNever || r.end >= setup + r.bound)) return true;
  return false;
}

// an rx_clk reset that overlaps the transfer, or ended within the bound before it
bool Bench::rx_reset_near(int64_t first, int64_t last) const {
  for (const ResetInterval& r : rx_resets_)
    if (r.start <= last && (r.end == kNever || r.end + r.bound >= first)) return true;
  return false;
}

bool Bench::p_quiet(int64_t x) const {
  for (const auto& w : p_windows_)
    if (x >= w.first && x <= w.second) return true;
  return false;
}

int Bench::rx_ready_expected(int64_t first, int64_t last) const {
  int result = -2;
  for (int64_t x : {first, last}) {
    int value = -1;
    if (!p_quiet(x)) {
      const ResetInterval* last_reset = nullptr;
      for (const ResetInterval& r : rx_resets_)
        if (r.start <= x) last_reset = &r;
      if (last_reset) {
        if (x <= last_reset->end)
          value = last_reset->start + last_reset->bound <= x ? 0 : -1;
        else
          value = last_reset->end + last_reset->bound <= x ? 1 : -1;
      }
    }
    result = result == -2 ? value : (result == value ? value : -1);
  }
  return result;
}

uint32_t Bench::enable_at(int64_t x) const {
  for (auto it = enable_history_.rbegin(); it != enable_history_.rend(); ++it)
    if (it->first <= x) return it->second;
  return 0;
}

void Bench::record_enable(int64_t time, uint32_t value) {
  auto it = enable_history_.end();
  while (it != enable_history_.begin() && std::prev(it)->first > time) --it;
  enable_history_.insert(it, {time, value});
}

// outputs and inputs as sampled at the rx_clk edge
void Bench::rx_before(int64_t t) {
  const int64_t j = int64_t(rx_times_.size());
  const bool reset_now = !dut_->rx_rst_n;
  const bool reset_prev = j > 0 && rx_reset_[j - 1];
  rx_times_.push_back(t);
  rx_reset_.push_back(reset_now);
  timeout_history_.push_back(uint16_t(dut_->st_timeout_count));

  observe_next(j > 0);
  if (j > 0) {
    observe_cfg(j - 1);
    count_pulses(j - 1);
    observe_hist_request(j);
    if (reset_prev && (dut_->cmd_clear_counters || dut_->cmd_clear_hist || dut_->cmd_gain_write))
      fail("command pulses are reset", "command pulse high in reset");
    if (reset_prev && dut_->hist_rd_req) fail("histogram reads are reset", "hist_rd_req high in reset");
  }

  // events as the register file samples them
  if (!reset_now) {
    const bool fall = j > 0 && !reset_prev && prev_sig_det_ && !dut_->sig_det;
    const bool timeout = j > 0 && !reset_prev && timeout_history_[j] > timeout_history_[j - 1];
    const bool raised[kRxReset] = {dut_->ev_lock_loss != 0, dut_->ev_saturation != 0, fall, timeout};
    for (int b = 0; b < kRxReset; ++b) {
      if (!raised[b]) continue;
      status_[b].event(t, bound());
      count(std::string("event ") + kInterruptName[b]);
      if (verbose_) std::printf("%" PRId64 " event %s\n", t, kInterruptName[b]);
    }
    if (reset_prev) {
      status_[kRxReset].event(t, bound());
      count("event RX_RESET");
      if (verbose_) std::printf("%" PRId64 " rx reset released\n", t);
      rx_resets_.back().end = t;
      last_rx_release_ = t;
      rx_edges_since_release_ = 0;
      rx_first_access_due_ = true;
      if (power_up_rx_) power_up_rx_release_ = t;
      power_up_rx_ = false;
    }
    ++rx_edges_since_release_;
  } else {
    if (!reset_prev || j == 0) {
      rx_resets_.push_back(ResetInterval{t, t, kNever, bound()});
      if (verbose_) std::printf("%" PRId64 " rx reset\n", t);
      for (csr::InterruptBit& bit : status_) bit.sender_reset(t);

      // a request the reset catches before it is taken must fail
      for (auto& q : requests_) {
        if (q->done) continue;
        bool before_take = false;
        if (q->kind == Request::kCommit) before_take = !q->taken && apply(in_force_, *q) != in_force_;
        if (q->kind == Request::kCommand)
          for (int b = 0; b < kPulses; ++b) before_take |= (q->command >> (b + 1) & 1) && q->pulses[b] == 0;
        if (q->kind == Request::kHist) before_take = !q->answered;
        q->must_fail |= before_take;
      }
    }
    rx_resets_.back().last_low = t;
  }
  prev_sig_det_ = dut_->sig_det;
}

// the next value seen before an edge must be the value in force after it, with or without a
// commit or a reset at that edge
void Bench::observe_next(bool after_edge) {
  std::vector<uint32_t> now;
  for (const CfgPort& p : next_ports_) now.push_back(p.read(*dut_));
  if (after_edge && !next_seen_.empty()) {
    std::string detail;
    for (size_t n = 0; n < next_ports_.size(); ++n) {
      const CfgPort& p = next_ports_[n];
      uint32_t in_force = 0;
      for (const CfgPort& q : ports_)
        if (q.address == p.address && q.lsb == p.lsb) in_force = q.read(*dut_);
      const uint32_t mask = p.width >= 32 ? 0xffffffffu : (1u << p.width) - 1u;
      if ((in_force & mask) != (next_seen_[n] & mask) && detail.size() < 200)
        detail += p.port + " was " + std::to_string(next_seen_[n] & mask) + " in force " +
                  std::to_string(in_force & mask) + " ";
      else if ((next_seen_[n] & mask) != (now[n] & mask))
        count("next value moves");
    }
    if (!detail.empty()) fail("a next value is the setting in force after the edge", detail);
  }
  next_seen_ = now;
}

void Bench::observe_cfg(int64_t edge) {
  const std::vector<uint32_t> seen = read_cfg();
  if (seen == in_force_) return;
  for (auto& q : requests_) {
    if (q->kind != Request::kCommit || q->taken || q->done) continue;
    const std::vector<uint32_t> candidate = apply(in_force_, *q);
    if (seen != candidate) continue;
    for (int s = 0; s < int(ARX_SETS); ++s) {
      if (!(q->sets >> s & 1)) continue;
      bool changed = false;
      for (int i : set_regs_[s]) changed |= candidate[i] != in_force_[i];
      if (changed) count("commit visible set " + std::to_string(s));
    }
    for (size_t p = 0; p < ports_.size(); ++p) {
      const int i = index_of_.at(ports_[p].address);
      const uint32_t mask = (ports_[p].width >= 32 ? 0xffffffffu : (1u << ports_[p].width) - 1u) << ports_[p].lsb;
      if ((candidate[i] ^ in_force_[i]) & mask) field_changed_[p] = true;
    }
    in_force_ = candidate;
    take(*q, rx_times_[edge], "commit");
    return;
  }
  std::string detail;
  for (const CfgPort& p : ports_) {
    const int i = index_of_.at(p.address);
    const uint32_t mask = p.width >= 32 ? 0xffffffffu : (1u << p.width) - 1u;
    const uint32_t expected = in_force_[i] >> p.lsb & mask;
    const uint32_t value = seen[i] >> p.lsb & mask;
    if (expected != value && detail.size() < 200)
      detail += p.port + " expected=" + std::to_string(expected) + " seen=" + std::to_string(value) + " ";
  }
  fail("settings in force change only at a commit of their whole set, or to reset values on an rx_clk reset",
       detail);
  in_force_ = seen;
}

void Bench::take(Request& q, int64_t time, const char* what) {
  if (q.failed)
    fail("nothing of a request that completed with PSLVERR is in force", std::string(what) + " taken after PSLVERR");
  else if (reset_edge_between(q.setup, time))
    fail("a request waiting when an rx_clk reset begins, or made during it, is never taken",
         std::string(what) + " taken after an rx_clk reset edge");
  if (q.orphan) count("orphan taken during presetn");
  q.taken = true;
  q.take_time = std::min(q.take_time, time);
}

void Bench::count_pulses(int64_t edge) {
  const bool high[kPulses] = {dut_->cmd_clear_counters != 0, dut_->cmd_clear_hist != 0,
                              dut_->cmd_gain_write != 0};
  for (int b = 0; b < kPulses; ++b) {
    if (!high[b] || pulse_seen_after_[b] == edge) continue;
    pulse_seen_after_[b] = edge;
    bool matched = false;
    for (auto& q : requests_) {
      if (q->kind != Request::kCommand || q->done || !(q->command >> (b + 1) & 1) || q->pulses[b] > 0) continue;
      q->pulses[b] = 1;
      q->pulse_edge[b] = edge + 1;
      q->pulse_time[b] = rx_times_[edge];
      take(*q, rx_times_[edge], kPulseName[b]);
      matched = true;
      break;
    }
    if (!matched)
      fail("a command pulse is given exactly once for each accepted command",
           std::string(kPulseName[b]) + " high with no command waiting for it");
  }
}

void Bench::observe_hist_request(int64_t edge) {
  if (!dut_->hist_rd_req) return;
  for (auto& q : requests_) {
    if (q->kind != Request::kHist || q->done || q->requested) continue;
    q->requested = true;
    take(*q, rx_times_[edge - 1], "hist_rd_req");
    const uint32_t level = dut_->hist_rd_level, bin = dut_->hist_rd_bin;
    if (level != q->space - csr::kSpaceHistFirst || bin != q->index)
      fail("a histogram read fetches the bin that IND_ADDR selects",
           "expected level=" + std::to_string(q->space - csr::kSpaceHistFirst) + " bin=" + std::to_string(q->index) +
               " seen level=" + std::to_string(level) + " bin=" + std::to_string(bin));
    const int latency = random_.chance(0.25) ? (random_.chance(0.5) ? 1 : kHistLatencyMax)
                                             : random_.range(1, kHistLatencyMax);
    responses_.push_back(HistResponse{q, edge + latency, latency});
    return;
  }
  fail("hist_rd_req is raised once for each histogram read of IND_DATA", "hist_rd_req with no read waiting");
}

// after the rx_clk edge the model takes it and the inputs of the next edge are driven
void Bench::rx_after(int64_t t) {
  const int64_t j = int64_t(rx_times_.size()) - 1;
  if (rx_reset_[j]) {
    in_force_ = reset_;
    responses_.clear();
  }
  rx_applied_ = j;
  drive_rx(t);
}

bool Bench::next_rx_reset(int64_t t) {
  // the power-up reset ends after a few edges, or once presetn has been released for the bound
  if (power_up_rx_) {
    if (rx_reset_left_ > 0) {
      --rx_reset_left_;
      return true;
    }
    if (!power_up_late_) return false;
    return !(p_release_ > 0 && t >= p_release_ + bound());
  }
  if (rx_reset_driven_) {
    if (rx_reset_left_ > 0) {
      --rx_reset_left_;
      return true;
    }
    // hold the reset until the master rests, so that an access can start in the first pclk cycle after it
    rx_release_wanted_ = true;
    if ((phase_ == kIdle && !have_next_) || ++rx_hold_edges_ > 400) {
      rx_release_wanted_ = false;
      return false;
    }
    return true;
  }
  if (!want_rx_reset(t)) return false;
  const int mode = rx_reset_mode_;
  rx_reset_left_ = mode == 4 ? int((3 * bound() + 20 * pclk_.period) / rx_.period) : random_.range(3, 12);
  rx_hold_edges_ = 0;
  const Request* q = phase_ != kIdle && current_.request && !current_.request->done ? current_.request.get() : nullptr;
  if (q && q->kind == Request::kCommit)
    count("rx reset during a commit");
  else if (q && q->kind == Request::kCommand)
    count("rx reset during a command");
  else if (q)
    count("rx reset during an indirect read");
  else
    count(commits_since_p_reset_ % 2 ? "rx reset after an odd number of commits"
                                     : "rx reset after an even number of commits");
  if (mode == 4) count("rx reset long enough for requests");
  next_rx_reset_time_ = t + random_.range(300, 1000) * pclk_.period;
  rx_reset_mode_ = random_.range(0, 4);
  return true;
}

bool Bench::want_rx_reset(int64_t t) {
  if (!p_linked_ || quiesce_ || trial_active_ || p_reset_driven_) return false;
  if (t < p_linked_at_ + bound() || t < last_rx_release_ + bound() || t < next_rx_reset_time_) return false;
  const bool waiting = phase_ == kAccess && current_.request && !current_.request->done;
  switch (rx_reset_mode_) {
    case 1: return waiting && current_.request->kind == Request::kCommit;
    case 2: return waiting && current_.request->kind == Request::kCommand;
    case 3: return waiting && (current_.request->kind == Request::kSlice || current_.request->kind == Request::kHist);
    default: return true;
  }
}

void Bench::fire_event(int bit) {
  switch (bit) {
    case kLockLoss: lock_loss_pulse_ = true; break;
    case kSaturation: saturation_pulse_ = true; break;
    case kSignalLoss: sig_det_ = !sig_det_; break;
    case kTimeout: timeout_count_ = std::min<uint32_t>(timeout_count_ + 1, 65535); break;
    default: break;
  }
}

void Bench::drive_rx(int64_t t) {
  const int64_t j = int64_t(rx_times_.size()) - 1;
  const bool reset_next = next_rx_reset(t);
  const bool reset_now = rx_reset_[j];
  rx_reset_driven_ = reset_next;
  dut_->rx_rst_n = !reset_next;

  // events, none in reset and none across its edges, so every fall and increment is a plain one
  lock_loss_pulse_ = false;
  saturation_pulse_ = false;
  const bool calm = !reset_next && !reset_now && rx_edges_since_release_ > 3;
  if (reset_next) timeout_count_ = 0;
  if (calm) {
    const int64_t next_edge = t + rx_.period;
    std::vector<Scheduled> later;
    for (const Scheduled& s : scheduled_) {
      if (s.time <= next_edge) {
        if (s.bit == kSignalLoss && !sig_det_) sig_det_ = true;
        else fire_event(s.bit);
      } else {
        later.push_back(s);
      }
    }
    scheduled_.swap(later);
    if (--event_phase_left_ <= 0) {
      event_phase_left_ = random_.range(100, 1500);
      const int pick = random_.range(0, 9);
      event_rate_ = pick < 2 ? 0.0 : pick < 5 ? 0.003 : pick < 8 ? 0.02 : 0.1;
    }
    if (!trial_active_ && !quiesce_ && random_.chance(event_rate_)) fire_event(random_.range(0, 3));
    if (trial_active_ && scheduled_.empty() && !sig_det_) sig_det_ = true;
  } else if (reset_next || reset_now) {
    scheduled_.clear();
  }
  dut_->ev_lock_loss = lock_loss_pulse_;
  dut_->ev_saturation = saturation_pulse_;
  dut_->sig_det = sig_det_;

  // status inputs of the next edge
  const csr::Status s = csr::status_at(j + 1, timeout_count_);
  dut_->st_state = s.state;
  dut_->st_link_up = s.link_up;
  dut_->st_freq_lock = s.freq_lock;
  dut_->st_cal_done = s.cal_done;
  dut_->st_adapt_frozen = s.adapt_frozen;
  dut_->st_adapt_blind = s.adapt_blind;
  dut_->st_prbs_lock = s.prbs_lock;
  dut_->st_pi_code = s.pi_code;
  dut_->st_freq = s.freq;
  dut_->st_rho = s.rho;
  dut_->st_gain_common = s.gain_common;
  dut_->st_gain_steps = s.gain_steps;
  dut_->st_gain_refused = s.gain_refused;
  uint64_t level = 0;
  for (int n = 0; n < csr::kLevels; ++n) level |= uint64_t(s.level[n]) << (10 * n);
  dut_->st_level = level;
  for (int n = 0; n < csr::kTaps; ++n) bench::put(dut_->st_coef, n, 10, int(s.coef[n]));
  dut_->st_timeout_count = s.timeout_count;
  dut_->st_relock_count = s.relock_count;
  dut_->st_adapt_discard = s.adapt_discard;
  dut_->st_cal_discard = s.cal_discard;
  dut_->st_word_count = s.word_count;
  dut_->st_prbs_err_count = s.prbs_err_count;
  dut_->st_sat_count = s.sat_count;
  dut_->st_disagree_count = s.disagree_count;
  dut_->st_pe_count = s.pe_count;
  dut_->st_snr_sum = s.snr_sum;
  for (int n = 0; n < csr::kSlices; ++n) {
    bench::put(dut_->st_offset, n, 10, int(s.offset[n]));
    bench::put(dut_->st_gain, n, 10, int(s.gain[n]));
    bench::put(dut_->st_trim, n, 6, int(s.trim[n]));
  }

  // histogram answers, with junk on the data bus between them
  dut_->hist_rd_valid = 0;
  dut_->hist_rd_data = uint32_t(csr::mix(uint64_t(j) ^ 0x5a5a));
  if (reset_next) responses_.clear();
  for (auto it = responses_.begin(); it != responses_.end(); ++it) {
    if (it->edge != j + 1) continue;
    const uint32_t data = random_.chance(0.1) ? 0xffffffffu : uint32_t(csr::mix(uint64_t(j) * 7 + 1));
    it->request->answered = true;
    it->request->hist_data = data;
    count("histogram latency " + std::to_string(it->latency));
    dut_->hist_rd_valid = 1;
    dut_->hist_rd_data = data;
    responses_.erase(it);
    break;
  }
}

// irq seen before edge k follows the status after edge k - 2, so the expectation is taken one edge
// ahead, before the completions of later edges change the model
void Bench::expect_irq(int64_t x, int64_t before) {
  IrqExpectation e;
  e.x = x;
  e.steady = enable_at(before) == enable_at(x);
  e.valid = p_linked_ && !p_quiet(x) && x >= p_linked_at_;
  e.enable = enable_at(x);
  for (int b = 0; b < csr::kInterrupts; ++b) {
    if (!(e.enable >> b & 1)) continue;
    e.must |= status_[b].definitely(x);
    e.may |= status_[b].possibly(x);
    if (status_[b].possibly(x) || !status_[b].events().empty()) ++e.pending, e.only = b;
  }
  if (e.pending == 1) {
    const auto& events = status_[e.only].events();
    e.lone = events.size() == 1 && !events[0].uncertain && events[0].after < x;
    if (e.lone) e.origin = events[0].origin;
    e.trial = trial_bit_ == e.only && trial_clear_ == x;
  }
  irq_expected_ = e;
}

void Bench::check_irq(bool irq) {
  const IrqExpectation& e = irq_expected_;
  if (!e.valid) return;
  if (irq && !e.may)
    fail("irq is high only while an enabled INT_STATUS bit is set, one pclk cycle after it",
         "irq high with no enabled bit set, INT_ENABLE=" + std::to_string(e.enable));
  if (!irq && e.must)
    fail("irq is high while an enabled INT_STATUS bit is set, one pclk cycle after it",
         "irq low, INT_ENABLE=" + std::to_string(e.enable));

  // the landing edge of a lone event shows on irq, which gives the latency and the same-cycle collisions
  if (irq && e.pending == 1) {
    const size_t k = irq_history_.size() - 1;
    if (e.lone && e.steady && k >= 1 && !irq_history_[k - 1]) {
      latency_[e.only] = e.x - e.origin;
      worst_event_ = std::max(worst_event_, double(latency_[e.only]) / double(bound()));
      if (verbose_)
        std::printf("%" PRId64 " latency %s %" PRId64 " ps from %" PRId64 "\n", e.x, kInterruptName[e.only],
                    latency_[e.only], e.origin);
      latency_known_[e.only] = true;
      status_[e.only].confirm(e.x);
    }
    if (e.trial) {
      count("set wins over clear in the same pclk cycle");
      status_[e.only].confirm(e.x);
    }
  }
  if (trial_clear_ != kNever && e.x >= trial_clear_) trial_bit_ = -1, trial_clear_ = kNever;
}

// slave response as the master samples it at the pclk edge
void Bench::p_before(int64_t t) {
  const bool reset_now = !dut_->p_rst_n;
  const size_t k = p_times_.size();
  p_times_.push_back(t);
  p_reset_.push_back(reset_now);
  irq_history_.push_back(dut_->irq);
  if (verbose_ && k >= 1 && irq_history_[k] != irq_history_[k - 1])
    std::printf("%" PRId64 " irq %d (status after %" PRId64 ")\n", t, int(dut_->irq), k >= 2 ? p_times_[k - 2] : 0);
  ++p_edges_;

  if (k >= 1 && p_reset_[k - 1] && dut_->s_apb_pready) fail("s_apb_pready is low during the reset", "pready high");
  check_irq(dut_->irq);
  if (k >= 2) expect_irq(p_times_[k - 1], p_times_[k - 2]);
  if (phase_ == kAccess) {
    if (dut_->s_apb_pready)
      complete(t, dut_->s_apb_prdata, dut_->s_apb_pslverr);
    else
      waiting(t);
  }
  // the clear of a presetn reset reaches back to its start, so nothing is folded while one is open
  if (p_linked_)
    for (csr::InterruptBit& bit : status_) bit.compact(t - 2 * pclk_.period);
}

void Bench::p_after(int64_t t) {
  const bool first_after_rx = rx_first_access_due_;
  rx_first_access_due_ = false;
  if (p_reset_driven_) {
    if (p_reset_left_ > 0) {
      --p_reset_left_;
      return;
    }
    if (p_times_.size() < 4) return;
    p_reset_driven_ = false;
    dut_->p_rst_n = 1;
    p_release_ = t + pclk_.period;
    if (power_up_p_) {
      power_up_p_ = false;
      queue_reset_reads();
      current_ = queue_.front();
      queue_.pop_front();
      current_.gap = 0;
    } else {
      current_ = first_transfer();
      if (random_.chance(0.3)) queue_reset_reads();
    }
    current_.first_after_p = true;
    drive_setup(current_);
    phase_ = kSetup;
    return;
  }
  if (want_p_reset(t)) {
    assert_p_reset(t);
    return;
  }
  master_step(t, first_after_rx);

  // segment changes wait for a quiet bus
  if (!quiesce_ && p_edges_ >= segment_end_ && segment_ + 1 < kSegments) {
    quiesce_ = true;
    quiesce_since_ = t;
  }
  if (quiesce_ && phase_ == kIdle && !have_next_ && queue_.empty() && !rx_reset_driven_ && p_linked_ &&
      t > quiesce_since_ + 2 * bound() && responses_.empty()) {
    bool live = false;
    for (auto& q : requests_) live |= !q->done;
    if (!live) start_segment(segment_ + 1), count("clock segments");
  }
}

bool Bench::want_p_reset(int64_t t) {
  if (!p_linked_ || quiesce_ || trial_active_ || rx_reset_driven_ || rx_release_wanted_) return false;
  if (t < last_rx_release_ + bound() || t < next_p_reset_time_) return false;
  const bool waiting_commit = phase_ == kAccess && current_.request && current_.request->kind == Request::kCommit &&
                              !current_.request->done;
  switch (p_reset_mode_) {
    case 1: return waiting_commit;
    case 2: return phase_ == kIdle && last_complete_ >= 0 && last_commit_sets_ != 0;
    default: return true;
  }
}

void Bench::assert_p_reset(int64_t t) {
  if (phase_ == kSetup) begin_transfer(t);
  const bool in_commit = phase_ == kAccess && current_.request && current_.request->kind == Request::kCommit;
  if (in_commit) count("presetn during a commit");
  else if (phase_ == kAccess && current_.request) count("presetn during another waiting request");
  else count(commits_since_p_reset_ % 2 ? "presetn after an odd number of commits" : "presetn after an even number of commits");
  if (phase_ != kIdle && current_.request) current_.request->orphan = true;

  dut_->p_rst_n = 0;
  if (verbose_)
    std::printf("%" PRId64 " presetn phase=%d address=0x%03x waits=%d\n", t, int(phase_), current_.address,
                int(current_.waits));
  drive_idle();
  p_reset_driven_ = true;
  p_reset_left_ = random_.range(3, 16);
  p_linked_ = false;
  p_reset_start_ = t + pclk_.period;
  p_windows_.push_back({p_reset_start_, kNever});
  phase_ = kIdle;
  have_next_ = false;
  queue_.clear();
  trial_active_ = false;

  // pclk registers come back at reset values, which the first access after the reset reads
  for (size_t i = 0; i < map_.size(); ++i) shadow_[i] = reset_[i];
  unwritten_.assign(map_.size(), true);
  ind_addr_ = 0;
  snapshot_zero_ = true;
  snapshot_edges_.clear();
  commits_since_p_reset_ = 0;
  next_p_reset_time_ = t + random_.range(400, 1200) * pclk_.period;
  p_reset_mode_ = random_.range(0, 2);
}

void Bench::link_up(int64_t t) {
  p_linked_ = true;
  p_linked_at_ = t;
  p_windows_.back().second = t + 3 * pclk_.period;
  // An event that meets a presetn reset may be lost, or delivered once the link is up again. One
  // after the release is held until the link is up, which is within the bound of the release.
  for (csr::InterruptBit& bit : status_) bit.clear(p_reset_start_, t, t + bound(), p_release_);
  if (verbose_)
    for (int b = 0; b < csr::kInterrupts; ++b)
      for (const auto& e : status_[b].events())
        std::printf("  link up %s origin=%" PRId64 " after=%" PRId64 " by=%" PRId64 " uncertain=%d\n",
                    kInterruptName[b], e.origin, e.after, e.by, int(e.uncertain));
  record_enable(p_reset_start_, 0);
  for (auto& q : requests_)
    if (q->orphan) q->done = true;
  count("presetn link up");
}

Transfer Bench::first_transfer() {
  std::deque<Transfer> saved;
  saved.swap(queue_);
  generate();
  Transfer x = queue_.front();
  queue_.pop_front();
  queue_.insert(queue_.end(), saved.begin(), saved.end());
  x.gap = 0;
  return x;
}

// a read of every setting, in random order, behind whatever is queued
void Bench::queue_reset_reads() {
  std::vector<int> settings;
  for (int i = 0; i < int(map_.size()); ++i)
    if (map_[i].access == csr::Access::kRW) settings.push_back(i);
  for (int i = int(settings.size()) - 1; i > 0; --i) std::swap(settings[i], settings[random_.range(0, i)]);
  for (int i : settings) queue_.push_back(read(map_[i].address));
}

void Bench::drive_setup(const Transfer& x) {
  dut_->s_apb_psel = 1;
  dut_->s_apb_penable = 0;
  dut_->s_apb_pwrite = x.write;
  dut_->s_apb_paddr = x.address & 0xfff;
  dut_->s_apb_pwdata = x.write ? x.data : uint32_t(random_.range(0, 0x7fffffff));
  dut_->s_apb_pstrb = x.write ? x.strobe : 0;
  dut_->s_apb_pprot = x.prot;
}

void Bench::drive_idle() {
  dut_->s_apb_psel = 0;
  dut_->s_apb_penable = 0;
  dut_->s_apb_pwrite = random_.chance(0.5);
  dut_->s_apb_paddr = uint32_t(random_.range(0, 0xfff));
  dut_->s_apb_pwdata = uint32_t(random_.range(0, 0x7fffffff));
  dut_->s_apb_pstrb = uint32_t(random_.range(0, 15));
}

void Bench::master_step(int64_t t, bool first_after_rx) {
  if (phase_ == kSetup) {
    begin_transfer(t);
    dut_->s_apb_penable = 1;
    phase_ = kAccess;
    return;
  }
  if (phase_ == kAccess) return;
  drive_idle();

  // an access in the first pclk cycle after an rx_clk reset ends
  if (first_after_rx && p_linked_) {
    if (have_next_) queue_.push_front(next_), have_next_ = false;
    current_ = first_transfer();
    current_.first_after_rx = true;
    drive_setup(current_);
    phase_ = kSetup;
    return;
  }
  if (rx_release_wanted_) {
    if (have_next_) queue_.push_front(next_), have_next_ = false;
    return;
  }
  if (!have_next_) {
    if (queue_.empty()) {
      if (quiesce_) return;
      generate();
    }
    next_ = queue_.front();
    queue_.pop_front();
    have_next_ = true;
    gap_left_ = next_.gap;
    if (next_.on_plan) next_.on_plan(t + (next_.gap + 2) * pclk_.period);
  }
  if (gap_left_ > 0) {
    --gap_left_;
    return;
  }
  current_ = next_;
  have_next_ = false;
  drive_setup(current_);
  phase_ = kSetup;
}

// the setup phase was sampled at edge t
void Bench::begin_transfer(int64_t t) {
  Transfer& x = current_;
  x.setup = t;
  x.first_access = t + pclk_.period;
  const uint32_t address = x.address & 0xffc;
  const auto found = index_of_.find(address);
  x.reg = found == index_of_.end() ? -1 : found->second;
  x.waits = false;
  x.request.reset();
  x.ind_addr = ind_addr_;
  const uint32_t strobe_mask = (x.strobe & 1 ? 0xffu : 0) | (x.strobe & 2 ? 0xff00u : 0) |
                               (x.strobe & 4 ? 0xff0000u : 0) | (x.strobe & 8 ? 0xff000000u : 0);
  if (x.reg >= 0) {
    auto q = std::make_shared<Request>();
    q->setup = t;
    if (address == ARX_IND_DATA_ADDR && !x.write) {
      const uint32_t space = (ind_addr_ & ARX_IND_ADDR_SPACE_MASK) >> ARX_IND_ADDR_SPACE_LSB;
      const uint32_t index = (ind_addr_ & ARX_IND_ADDR_INDEX_MASK) >> ARX_IND_ADDR_INDEX_LSB;
      if (csr::indirect_legal(space, index)) {
        q->kind = space >= csr::kSpaceHistFirst ? Request::kHist : Request::kSlice;
        q->space = space;
        q->index = index;
        x.waits = true;
      }
    }
    if (address == ARX_COMMIT_ADDR && x.write && (x.data & strobe_mask & ARX_COMMIT_SETS_MASK)) {
      q->kind = Request::kCommit;
      q->sets = x.data & strobe_mask & ARX_COMMIT_SETS_MASK;
      q->values = shadow_;
      x.waits = true;
    }
    const uint32_t command_mask = ARX_COMMAND_SNAPSHOT_MASK | ARX_COMMAND_CLEAR_COUNTERS_MASK |
                                  ARX_COMMAND_CLEAR_HIST_MASK | ARX_COMMAND_GAIN_WRITE_MASK;
    if (address == ARX_COMMAND_ADDR && x.write && (x.data & strobe_mask & command_mask)) {
      q->kind = Request::kCommand;
      q->command = x.data & strobe_mask & command_mask;
      x.waits = true;
    }
    if (x.waits) {
      x.request = q;
      requests_.push_back(q);
    }
  }
  x.deadline = x.first_access + (x.waits ? bound() : 0);
  if (x.first_after_p) x.deadline = std::max(x.first_access, p_release_ + bound()) + (x.waits ? bound() : 0);

  // a write of a set right behind the commit of that set
  if (x.write && x.reg >= 0 && map_[x.reg].set >= 0 && last_complete_ >= 0 &&
      t == last_complete_ + pclk_.period && (last_commit_sets_ >> map_[x.reg].set & 1))
    count("write of a set right after its commit");

  std::vector<std::shared_ptr<Request>> live;
  for (auto& q : requests_)
    if (!q->done) live.push_back(q);
  requests_.swap(live);
}

void Bench::waiting(int64_t t) {
  Transfer& x = current_;
  int64_t deadline = x.deadline;
  for (const ResetInterval& r : rx_resets_)
    if (r.start > x.setup) deadline = std::max(deadline, r.start + r.bound);
  // presetn released while the power-up rx_clk reset still runs
  if (x.first_after_p && power_up_rx_) deadline = kNever;
  if (x.first_after_p && power_up_rx_release_ != kNever && power_up_rx_release_ > p_release_)
    deadline = std::max(deadline, power_up_rx_release_ + bound() + (x.waits ? bound() : 0));
  if (t == x.first_access && !x.waits && !x.first_after_p)
    fail("every register but COMMIT, COMMAND and IND_DATA completes in its first access cycle",
         "wait state on " + std::string(x.reg >= 0 ? map_[x.reg].name : "unmapped address"));
  if (t > deadline && !x.late_reported) {
    x.late_reported = true;
    fail(x.first_after_p ? "pready rises at most 12 pclk cycles plus 12 rx_clk cycles after presetn is released"
                         : "a transfer that waits on the rx_clk domain completes within 12 pclk cycles plus 12 "
                           "rx_clk cycles of its first access cycle",
         std::string(x.reg >= 0 ? map_[x.reg].name : "unmapped") + (x.write ? " write" : " read") +
             " first access at " + std::to_string(x.first_access) + "ps, bound " + std::to_string(deadline) + "ps");
  }
  if (t > x.first_access + 40 * bound() && t > p_release_ + 80 * bound()) {
    fail("transfer never completes", "pready stuck low on " +
                                          std::string(x.reg >= 0 ? map_[x.reg].name : "unmapped address"));
    hung_ = true;
  }
}

void Bench::complete(int64_t t, uint32_t prdata, bool pslverr) {
  Transfer x = current_;
  if (verbose_)
    std::printf("%" PRId64 " apb %s 0x%03x data=0x%08x strobe=%x prdata=0x%08x pslverr=%d first_access=%" PRId64 "\n", t,
                x.write ? "write" : "read", x.address, x.data, x.strobe, prdata, int(pslverr), x.first_access);
  phase_ = kIdle;
  last_complete_ = t;
  last_commit_sets_ = 0;
  if (x.first_after_p) link_up(t), count("access in the first pclk cycle after presetn");
  if (x.first_after_rx) count("access in the first pclk cycle after an rx_clk reset");
  const uint32_t address = x.address & 0xffc;
  const uint32_t strobe_mask = (x.strobe & 1 ? 0xffu : 0) | (x.strobe & 2 ? 0xff00u : 0) |
                               (x.strobe & 4 ? 0xff0000u : 0) | (x.strobe & 8 ? 0xff000000u : 0);
  auto expect = [&](bool error, uint32_t data, const std::string& rule) {
    if (pslverr != error)
      fail(rule, std::string("pslverr expected=") + (error ? "1" : "0") + " seen=" + (pslverr ? "1" : "0") +
                     " address=" + std::to_string(address) + (x.write ? " write" : " read"));
    else if (error && prdata != 0)
      fail("a refused access returns s_apb_prdata 0", "prdata=" + std::to_string(prdata));
    else if (!error && !x.write && prdata != data) {
      char text[200];
      std::snprintf(text, sizeof text, "%s read expected=0x%08x seen=0x%08x", map_[x.reg].name.c_str(), data, prdata);
      fail(rule, text);
    }
  };
  if (x.write && x.strobe != 0xf) count("partial strobe write");
  if (x.prot) count("nonzero pprot");

  if (x.reg < 0) {
    expect(true, 0, "an address with no register completes in its first access cycle with PSLVERR");
    count(x.write ? "unmapped write" : "unmapped read");
    return;
  }
  const csr::Register& r = map_[x.reg];

  // the rx_clk outputs of the last rx_clk edge, so a take just before this edge is seen
  if (rx_applied_ >= 0) {
    observe_cfg(rx_applied_);
    count_pulses(rx_applied_);
  }

  if (x.waits) {
    complete_request(x, t, prdata, pslverr);
    return;
  }
  switch (r.access) {
    case csr::Access::kRO: {
      if (x.write) {
        expect(false, 0, "writes to read-only registers are ignored and complete without error");
        count("read-only write");
        break;
      }
      if (address == ARX_IND_DATA_ADDR) {
        expect(true, 0, "an IND_DATA read of an illegal SPACE or slice INDEX completes with PSLVERR");
        const uint32_t space = (x.ind_addr & ARX_IND_ADDR_SPACE_MASK) >> ARX_IND_ADDR_SPACE_LSB;
        count(space == 3 ? "illegal IND_DATA space 3" : space > 7 ? "illegal IND_DATA space above 7"
                                                                  : "illegal IND_DATA slice index");
        break;
      }
      if (address == ARX_LINK_ADDR) {
        const int64_t k = int64_t(p_times_.size()) - 1;
        const int ready = rx_ready_expected(p_times_[k - 2], p_times_[k - 1]);
        if (ready < 0) {
          expect(false, prdata & ARX_LINK_RX_READY_MASK, "LINK reads without error");
          if (prdata & ~ARX_LINK_RX_READY_MASK) fail("unused register bits read 0", "LINK=" + std::to_string(prdata));
          count("LINK read in a changing window");
        } else {
          expect(false, uint32_t(ready) << ARX_LINK_RX_READY_LSB,
                 ready ? "LINK.RX_READY is set while the rx_clk domain takes requests"
                       : "LINK.RX_READY is low from an rx_clk reset until the domain takes requests again");
          count(ready ? "LINK read ready" : "LINK read in rx_clk reset");
        }
        break;
      }
      expect(false, reset_[x.reg], "ID and BUILD read their fixed values");
      count("constant read");
      break;
    }
    case csr::Access::kWO:
      if (!x.write) {
        expect(false, 0, "reads of write-only registers return 0 without error");
        count("write-only read");
      } else {
        expect(false, 0, "a COMMIT or COMMAND write with no bit set completes in its first access cycle");
        count(address == ARX_COMMIT_ADDR ? "empty COMMIT" : "empty COMMAND");
        if (x.data & ~strobe_mask & r.mask()) count("bits of an unstrobed byte taken as 0");
      }
      break;
    case csr::Access::kRW:
      if (x.write) {
        expect(false, 0, "a write changes only the bytes whose strobe is set");
        shadow_[x.reg] = ((shadow_[x.reg] & ~strobe_mask) | (x.data & strobe_mask)) & r.mask();
        unwritten_[x.reg] = false;
        if (address == ARX_INT_ENABLE_ADDR) record_enable(t, shadow_[x.reg]);
        if (address == ARX_IND_ADDR_ADDR) ind_addr_ = shadow_[x.reg];
        count("register write");
      } else if (unwritten_[x.reg]) {
        expect(false, reset_[x.reg], "a setting reads its reset value from presetn until it is written");
        count("reset value read of " + r.name);
      } else {
        expect(false, shadow_[x.reg], "a read of a setting returns its shadow register");
        count("register read");
      }
      break;
    case csr::Access::kW1C:
      if (x.write) {
        expect(false, 0, "INT_STATUS is write 1 to clear");
        const uint32_t bits = x.data & strobe_mask & r.mask();
        if (x.data & ~strobe_mask & r.mask()) count("bits of an unstrobed byte taken as 0");
        for (int b = 0; b < csr::kInterrupts; ++b) {
          if (!(bits >> b & 1)) continue;
          bool straddle = false;
          for (const auto& e : status_[b].events()) straddle |= e.after < t && e.by >= t;
          if (straddle) count("event in flight across a clear");
          status_[b].clear(t, t);
        }
        if (x.trial >= 0 && (bits >> x.trial & 1)) {
          trial_bit_ = x.trial;
          trial_clear_ = t;
        }
        count("INT_STATUS clear");
      } else {
        const int64_t k = int64_t(p_times_.size()) - 1;
        const int64_t first = p_times_[k - 2], last = p_times_[k - 1];
        if (pslverr) {
          expect(false, 0, "INT_STATUS reads without error");
          break;
        }
        if (prdata & ~r.mask()) fail("unused register bits read 0", "INT_STATUS=" + std::to_string(prdata));
        for (int b = 0; b < csr::kInterrupts; ++b) {
          const bool value = prdata >> b & 1;
          if (value && !status_[b].possibly(last) && verbose_)
            for (const auto& e : status_[b].events())
              std::printf("  pending %s origin=%" PRId64 " after=%" PRId64 " by=%" PRId64 " uncertain=%d\n",
                          kInterruptName[b], e.origin, e.after, e.by, int(e.uncertain));
          if (value && !status_[b].possibly(last))
            fail("an INT_STATUS bit is set only by its event, within 12 pclk cycles plus 12 rx_clk cycles",
                 std::string(kInterruptName[b]) + " read 1 with no event");
          if (!value && status_[b].definitely(first))
            fail("an event sets its INT_STATUS bit within 12 pclk cycles plus 12 rx_clk cycles, and the bit "
                 "stays set until a write of 1 clears it",
                 std::string(kInterruptName[b]) + " read 0");
          status_[b].observe(first, last, value);
          if (value) count(std::string("INT_STATUS read set ") + kInterruptName[b]);
        }
        count("INT_STATUS read");
      }
      break;
    case csr::Access::kSnapshot:
      if (x.write) {
        expect(false, 0, "writes to read-only registers are ignored and complete without error");
        count("read-only write");
        break;
      }
      if (snapshot_zero_) {
        expect(false, 0, "the snapshot registers are reset by presetn to 0");
        count("snapshot read at reset value");
        break;
      }
      {
        std::vector<int64_t> kept;
        for (int64_t e : snapshot_edges_)
          if (csr::status_register(csr::status_at(e, timeout_history_[e]), address) == prdata) kept.push_back(e);
        if (kept.empty()) {
          char text[200];
          std::snprintf(text, sizeof text, "%s=0x%08x matches no rx_clk edge of the snapshot window (%zu edges)",
                        r.name.c_str(), prdata, snapshot_edges_.size());
          fail("every register of one snapshot comes from one rx_clk edge within the COMMAND write", text);
        } else {
          snapshot_edges_.swap(kept);
          count("snapshot read");
        }
        if (pslverr) expect(false, 0, "snapshot registers read without error");
      }
      break;
  }
}

void Bench::complete_request(const Transfer& x, int64_t t, uint32_t prdata, bool pslverr) {
  Request& q = *x.request;
  q.done = true;
  if (!x.first_after_p) worst_wait_ = std::max(worst_wait_, double(t - x.first_access) / double(bound()));
  if (started_in_rx_reset(x.setup)) count("request made during an rx_clk reset");
  const char* name = q.kind == Request::kCommit ? "commit" : q.kind == Request::kCommand ? "command"
                     : q.kind == Request::kSlice ? "slice read" : "histogram read";
  if (pslverr) {
    q.failed = true;
    if (!rx_reset_near(x.setup, t))
      fail("PSLVERR ends a waiting request only when the rx_clk domain is in reset or an rx_clk reset begins",
           std::string(name) + " completed with PSLVERR");
    if (prdata != 0) fail("a refused access returns s_apb_prdata 0", "prdata=" + std::to_string(prdata));
    if (q.kind == Request::kCommit && q.taken && !reset_edge_between(q.take_time, t))
      fail("nothing of a request that completed with PSLVERR is in force", "commit in force");
    if (q.kind == Request::kCommand)
      for (int b = 0; b < kPulses; ++b)
        if (q.pulses[b] && !reset_edge_between(q.pulse_time[b], t))
          fail("nothing of a request that completed with PSLVERR is in force", "command pulse given");
    count(std::string(name) + " PSLVERR on rx_clk reset");
    return;
  }
  if (q.must_fail || started_in_rx_reset(x.setup))
    fail("a request waiting when an rx_clk reset begins, or made during it, completes with PSLVERR",
         std::string(name) + " completed without error");
  switch (q.kind) {
    case Request::kCommit: {
      if (!q.taken && apply(in_force_, q) != in_force_ && !reset_edge_between(x.setup, t))
        fail("after a COMMIT completes, every setting of the named sets is in force",
             "sets=" + std::to_string(q.sets) + " not in force at completion");
      for (int s = 0; s < int(ARX_SETS); ++s)
        if (q.sets >> s & 1) count("commit of set " + std::to_string(s));
      if (__builtin_popcount(q.sets) > 1) count("commit of several sets");
      last_commit_sets_ = int(q.sets);
      ++commits_since_p_reset_;
      count("commit");
      break;
    }
    case Request::kCommand: {
      for (int b = 0; b < kPulses; ++b)
        if ((q.command >> (b + 1) & 1) && q.pulses[b] != 1)
          fail("a command pulse is given exactly once for each accepted command",
               std::string(kPulseName[b]) + " not given before completion");
      if (q.command & ARX_COMMAND_SNAPSHOT_MASK) {
        snapshot_zero_ = false;
        snapshot_edges_.clear();
        const bool with_clear = (q.command & ARX_COMMAND_CLEAR_COUNTERS_MASK) && q.pulses[0];
        const int64_t from = std::upper_bound(rx_times_.begin(), rx_times_.end(), x.setup) - rx_times_.begin();
        for (int64_t e = from; e < int64_t(rx_times_.size()); ++e) {
          if (rx_times_[e] >= t || rx_reset_[e]) continue;
          if (reset_edge_between(x.setup, rx_times_[e])) continue;
          if (with_clear && e > q.pulse_edge[0]) continue;
          snapshot_edges_.push_back(e);
        }
        if (snapshot_edges_.empty())
          fail("SNAPSHOT copies the status at one rx_clk edge while the write waits",
               "no legal capture edge in the window");
        if (with_clear) count("SNAPSHOT and CLEAR_COUNTERS in one write");
        count("snapshot");
      }
      count("command");
      break;
    }
    case Request::kSlice: {
      bool found = false;
      const int64_t from = std::upper_bound(rx_times_.begin(), rx_times_.end(), x.setup) - rx_times_.begin();
      for (int64_t e = from; e < int64_t(rx_times_.size()) && !found; ++e) {
        if (rx_times_[e] >= t || rx_reset_[e]) continue;
        if (reset_edge_between(x.setup, rx_times_[e])) continue;
        found = csr::indirect_slice(csr::status_at(e, timeout_history_[e]), q.space, q.index) == prdata;
      }
      if (!found) {
        char text[160];
        std::snprintf(text, sizeof text, "space=%u index=%u value=0x%08x", q.space, q.index, prdata);
        fail("IND_DATA returns the slice value at one rx_clk edge, sign-extended for offsets and trims", text);
      }
      if (prdata >> 31) count("negative slice value sign-extended");
      count("slice read space " + std::to_string(q.space));
      break;
    }
    case Request::kHist: {
      if (!q.requested || !q.answered)
        fail("IND_DATA waits until the rx_clk domain has returned the value", "no histogram answer before completion");
      else if (prdata != q.hist_data) {
        char text[120];
        std::snprintf(text, sizeof text, "expected=0x%08x seen=0x%08x", q.hist_data, prdata);
        fail("a histogram read returns the bin value", text);
      }
      count("histogram read");
      break;
    }
  }
}

Transfer Bench::read(uint32_t address) {
  Transfer x;
  x.address = address | (random_.chance(0.2) ? uint32_t(random_.range(1, 3)) : 0u);
  x.write = false;
  x.prot = uint32_t(random_.range(0, 7));
  x.gap = random_gap();
  return x;
}

Transfer Bench::write(uint32_t address, uint32_t data, uint32_t strobe) {
  Transfer x = read(address);
  x.write = true;
  x.data = data;
  x.strobe = strobe;
  return x;
}

uint32_t Bench::random_data() {
  const int pick = random_.range(0, 9);
  if (pick == 0) return 0;
  if (pick == 1) return 0xffffffffu;
  return uint32_t(csr::mix(uint64_t(random_.range(0, 0x7fffffff))));
}

int Bench::random_gap() {
  const int pick = random_.range(0, 9);
  return pick < 6 ? 0 : pick < 9 ? random_.range(1, 3) : random_.range(4, 20);
}

uint32_t Bench::unmapped_address() {
  for (;;) {
    const uint32_t address = uint32_t(random_.range(0, 0x3ff)) * 4;
    if (index_of_.count(address)) continue;
#if ARX_LANES < 288 && defined(ARX_RETIME_SLOPE0_ADDR)
    if (slope_random_.chance(0.25))
      return slope_random_.chance(0.5) ? ARX_RETIME_SLOPE0_ADDR : ARX_RETIME_SLOPE1_ADDR;
#endif
    return address;
  }
}

void Bench::generate() {
  if (rx_reset_driven_ && !power_up_rx_ && random_.chance(0.6)) {
    op_during_rx_reset();
    return;
  }
  const bool need_trials = coverage_["set wins over clear in the same pclk cycle"] < 2;
  const int pick = random_.range(0, 99);
  if (pick < 20) op_commit();
  else if (pick < 30) op_whole_set();
  else if (pick < 42) op_snapshot();
  else if (pick < 55) op_indirect();
  else if (pick < 62) op_command();
  else if (pick < 70) op_interrupts();
  else if (pick < (need_trials ? 82 : 74) && p_linked_ && !quiesce_) op_trial();
  else op_random();
}

void Bench::op_commit() {
  uint32_t sets = 0;
  if (random_.chance(0.1)) sets = ARX_COMMIT_SETS_MASK;
  else
    for (int n = random_.range(1, 3); n > 0; --n) sets |= 1u << random_.range(0, int(ARX_SETS) - 1);
  for (int s = 0; s < int(ARX_SETS); ++s) {
    const bool named = sets >> s & 1;
    if (!named && !random_.chance(0.1)) continue;
    for (int n = random_.range(1, 4); n > 0; --n) queue_.push_back(write(map_[register_of_set(s)].address, random_data(), random_strobe()));
  }
  uint32_t data = sets;
  if (random_.chance(0.1)) data |= uint32_t(random_data()) & ~ARX_COMMIT_SETS_MASK;
  uint32_t strobe = random_.chance(0.85) ? 0xf : random_strobe();
  if (random_.chance(0.05)) data = 0;
  queue_.push_back(write(ARX_COMMIT_ADDR, data, strobe));
  if (random_.chance(0.3) && sets) {
    int s = 0;
    while (!(sets >> s & 1)) ++s;
    Transfer x = write(map_[register_of_set(s)].address, random_data());
    x.gap = 0;
    queue_.push_back(x);
  }
  for (int n = random_.chance(0.3) ? random_.range(1, 3) : 0; n > 0; --n)
    queue_.push_back(read(map_[register_of_set(random_.range(0, int(ARX_SETS) - 1))].address));
}

void Bench::op_whole_set() {
  const int s = random_.range(0, int(ARX_SETS) - 1);
  for (int i : set_regs_[s]) queue_.push_back(write(map_[i].address, random_data()));
  queue_.push_back(write(ARX_COMMIT_ADDR, 1u << s));
  if (random_.chance(0.5)) queue_.push_back(read(map_[register_of_set(s)].address));
}

void Bench::op_snapshot() {
  uint32_t command = ARX_COMMAND_SNAPSHOT_MASK;
  if (random_.chance(0.3)) command |= ARX_COMMAND_CLEAR_COUNTERS_MASK;
  if (random_.chance(0.2)) command |= ARX_COMMAND_CLEAR_HIST_MASK;
  queue_.push_back(write(ARX_COMMAND_ADDR, command, random_.chance(0.9) ? 0xf : 0x1 | uint32_t(random_.range(0, 15))));
  std::vector<int> status;
  for (int i = 0; i < int(map_.size()); ++i)
    if (map_[i].access == csr::Access::kSnapshot) status.push_back(i);
  for (int i = int(status.size()) - 1; i > 0; --i) std::swap(status[i], status[random_.range(0, i)]);
  const int reads = random_.chance(0.3) ? int(status.size()) : random_.range(2, 8);
  for (int n = 0; n < reads; ++n) queue_.push_back(read(map_[status[n]].address));
  if (random_.chance(0.2)) queue_.push_back(read(random_.chance(0.5) ? 0x20cu : 0x268u));
}

void Bench::op_indirect() {
  uint32_t space = 0, index = 0;
  const int pick = random_.range(0, 19);
  if (pick < 9) space = uint32_t(random_.range(0, 2)), index = uint32_t(random_.range(0, csr::kSlices - 1));
  else if (pick < 11) space = uint32_t(random_.range(0, 2)), index = uint32_t(random_.range(csr::kSlices, 255));
  else if (pick < 17) space = uint32_t(random_.range(4, 7)), index = uint32_t(random_.range(0, 255));
  else space = random_.chance(0.5) ? 3u : uint32_t(random_.range(8, 15)), index = uint32_t(random_.range(0, 255));
  uint32_t data = space << ARX_IND_ADDR_SPACE_LSB | index << ARX_IND_ADDR_INDEX_LSB;
  if (random_.chance(0.2)) data |= uint32_t(random_data()) & 0xfffff000u;
  queue_.push_back(write(ARX_IND_ADDR_ADDR, data, random_.chance(0.9) ? 0xf : random_strobe()));
  for (int n = random_.range(1, 3); n > 0; --n) queue_.push_back(read(ARX_IND_DATA_ADDR));
  if (random_.chance(0.2)) queue_.push_back(read(ARX_IND_ADDR_ADDR));
}

void Bench::op_command() {
  queue_.push_back(write(ARX_COMMAND_ADDR, random_.chance(0.8) ? uint32_t(random_.range(0, 15)) : random_data(),
                         random_strobe()));
}

void Bench::op_interrupts() {
  queue_.push_back(read(ARX_INT_STATUS_ADDR));
  queue_.push_back(write(ARX_INT_STATUS_ADDR, random_.chance(0.5) ? 0x1fu : random_data(), random_strobe()));
  if (random_.chance(0.6)) queue_.push_back(write(ARX_INT_ENABLE_ADDR, random_data(), random_strobe()));
  if (random_.chance(0.3)) queue_.push_back(read(ARX_INT_ENABLE_ADDR));
  queue_.push_back(read(ARX_INT_STATUS_ADDR));
  if (random_.chance(0.3)) queue_.push_back(read(ARX_LINK_ADDR));
}

// Each collision trial enables one bit, measures its latency with a lone event, and then aims events
// at the edge of a clear, so that some land in the same pclk cycle as the clear.
void Bench::op_trial() {
  const int bit = random_.range(0, 3);
  const int settle = int(bound() / pclk_.period) + 4;
  Transfer start = write(ARX_INT_ENABLE_ADDR, 1u << bit);
  start.gap = settle;
  start.on_plan = [this](int64_t) { trial_active_ = true; ++trials_; };
  queue_.push_back(start);
  Transfer clear = write(ARX_INT_STATUS_ADDR, 0x1f);
  clear.gap = settle;
  queue_.push_back(clear);
  Transfer measure = read(ARX_INT_STATUS_ADDR);
  measure.gap = 2;
  measure.on_plan = [this, bit](int64_t) { scheduled_.push_back(Scheduled{0, bit}); };
  queue_.push_back(measure);
  Transfer check = read(ARX_INT_STATUS_ADDR);
  check.gap = settle;
  queue_.push_back(check);
  for (int n = 0; n < 3; ++n) {
    Transfer aimed = write(ARX_INT_STATUS_ADDR, 1u << bit);
    aimed.gap = int(event_latency(bit) / pclk_.period) + 3;
    aimed.trial = bit;
    aimed.on_plan = [this, bit](int64_t clear_edge) {
      const int64_t spread = pclk_.period + rx_.period;
      const int64_t aim = clear_edge - event_latency(bit) + random_.range(-int(spread), int(spread));
      scheduled_.push_back(Scheduled{aim, bit});
    };
    queue_.push_back(aimed);
    Transfer after = read(ARX_INT_STATUS_ADDR);
    after.gap = settle;
    queue_.push_back(after);
    queue_.push_back(write(ARX_INT_STATUS_ADDR, 0x1f));
  }
  Transfer end = write(ARX_INT_ENABLE_ADDR, uint32_t(random_.range(0, 31)));
  end.gap = settle;
  end.on_plan = [this](int64_t) { trial_active_ = false; };
  queue_.push_back(end);
}

// requests made while the rx_clk domain is in reset
void Bench::op_during_rx_reset() {
  queue_.push_back(read(ARX_LINK_ADDR));
  const int pick = random_.range(0, 2);
  if (pick == 0) queue_.push_back(write(ARX_COMMIT_ADDR, uint32_t(random_.range(1, 127))));
  if (pick == 1) queue_.push_back(write(ARX_COMMAND_ADDR, uint32_t(random_.range(1, 15))));
  if (pick == 2) {
    const uint32_t space = random_.chance(0.5) ? uint32_t(random_.range(0, 2)) : uint32_t(random_.range(4, 7));
    queue_.push_back(write(ARX_IND_ADDR_ADDR, space << ARX_IND_ADDR_SPACE_LSB | uint32_t(random_.range(0, 35))));
    queue_.push_back(read(ARX_IND_DATA_ADDR));
  }
}

void Bench::op_random() {
  for (int n = random_.range(1, 4); n > 0; --n) {
    uint32_t address;
    const int pick = random_.range(0, 19);
    if (pick < 3) address = unmapped_address();
    else if (pick < 6) address = random_.chance(0.5) ? ARX_LINK_ADDR : random_.chance(0.5) ? ARX_ID_ADDR : ARX_BUILD_ADDR;
    else address = map_[random_.range(0, int(map_.size()) - 1)].address;
    queue_.push_back(random_.chance(0.5) ? read(address) : write(address, random_data(), random_strobe()));
  }
}

int Bench::run() {
  start_segment(0);
  pclk_.next = random_.range(1, int(pclk_.period));
  rx_.next = random_.range(1, int(rx_.period));
  dut_->pclk = 0;
  dut_->rx_clk = 0;
  dut_->p_rst_n = 0;
  dut_->rx_rst_n = 0;
  drive_idle();
  dut_->s_apb_pprot = 0;
  dut_->sig_det = 0;
  dut_->ev_lock_loss = 0;
  dut_->ev_saturation = 0;
  dut_->hist_rd_valid = 0;
  dut_->hist_rd_data = 0;
  dut_->st_timeout_count = 0;
  p_reset_left_ = random_.range(4, 12);
  rx_reset_left_ = random_.range(4, 12);
  power_up_late_ = random_.chance(0.5);
  rx_reset_mode_ = random_.range(0, 4);
  next_p_reset_time_ = random_.range(300, 1200) * int64_t(pclk_.period);
  next_rx_reset_time_ = random_.range(300, 1200) * int64_t(pclk_.period);
  p_windows_.push_back({0, kNever});
  event_phase_left_ = 0;
  dut_->eval();

  while (p_edges_ < options_.cycles && !hung_) {
    const int64_t t = std::min(pclk_.next, rx_.next);
    now_ = t;
    context_->time(uint64_t(t));
    const bool p_edge = pclk_.next == t, r_edge = rx_.next == t;
    const bool p_rise = p_edge && !pclk_.high, r_rise = r_edge && !rx_.high;
    if (p_edge && pclk_.high) dut_->pclk = 0, pclk_.high = false, pclk_.next = t + pclk_.period - pclk_.period / 2;
    if (r_edge && rx_.high) dut_->rx_clk = 0, rx_.high = false, rx_.next = t + rx_.period - rx_.period / 2;
    dut_->eval();
    if (p_rise || r_rise) {
      if (r_rise) rx_before(t);
      if (p_rise) p_before(t);
      if (p_rise) dut_->pclk = 1, pclk_.high = true, pclk_.next = t + pclk_.period / 2;
      if (r_rise) dut_->rx_clk = 1, rx_.high = true, rx_.next = t + rx_.period / 2;
      dut_->eval();
      if (r_rise) rx_after(t);
      if (p_rise) p_after(t);
      dut_->eval();
    }
  }

  // planned cases, every one of which must be reached
  const std::vector<std::pair<std::string, long>> required = {
      {"commit visible set 0", 2}, {"commit visible set 1", 2}, {"commit visible set 2", 2},
      {"commit visible set 3", 2}, {"commit visible set 4", 2}, {"commit visible set 5", 2},
      {"commit visible set 6", 2}, {"commit of several sets", 2}, {"empty COMMIT", 1}, {"empty COMMAND", 1},
      {"write of a set right after its commit", 1}, {"bits of an unstrobed byte taken as 0", 1},
      {"partial strobe write", 5}, {"nonzero pprot", 5}, {"register read", 5}, {"register write", 5},
      {"unmapped read", 1}, {"unmapped write", 1}, {"write-only read", 1}, {"read-only write", 1},
      {"constant read", 1}, {"illegal IND_DATA space 3", 1}, {"illegal IND_DATA space above 7", 1},
      {"illegal IND_DATA slice index", 1}, {"slice read space 0", 1}, {"slice read space 1", 1},
      {"slice read space 2", 1}, {"negative slice value sign-extended", 1}, {"histogram read", 2},
      {"histogram latency 1", 1}, {"histogram latency 8", 1}, {"snapshot", 2}, {"snapshot read", 10},
      {"SNAPSHOT and CLEAR_COUNTERS in one write", 1}, {"snapshot read at reset value", 1},
      {"command", 2}, {"LINK read ready", 1}, {"LINK read in rx_clk reset", 1},
      {"INT_STATUS read set LOCK_LOSS", 1}, {"INT_STATUS read set SATURATION", 1},
      {"INT_STATUS read set SIGNAL_LOSS", 1}, {"INT_STATUS read set TIMEOUT", 1},
      {"INT_STATUS read set RX_RESET", 1}, {"INT_STATUS clear", 3}, {"event in flight across a clear", 1},
      {"set wins over clear in the same pclk cycle", 1},
      {"presetn after an odd number of commits", 1}, {"presetn after an even number of commits", 1},
      {"presetn during a commit", 1}, {"access in the first pclk cycle after presetn", 2},
      {"rx reset during a commit", 1}, {"rx reset after an odd number of commits", 1},
      {"rx reset after an even number of commits", 1}, {"rx reset long enough for requests", 1},
      {"request made during an rx_clk reset", 1}, {"commit PSLVERR on rx_clk reset", 1},
      {"access in the first pclk cycle after an rx_clk reset", 2}, {"clock segments", kSegments - 1}};
  std::string missing;
  for (const auto& r : required)
    if (coverage_[r.first] < r.second) missing += (missing.empty() ? "" : ", ") + r.first;
  for (const csr::Register& r : map_)
    if (r.access == csr::Access::kRW && coverage_["reset value read of " + r.name] < 1)
      missing += (missing.empty() ? "" : ", ") + ("reset value read of " + r.name);
  long unchanged = 0;
  for (size_t p = 0; p < ports_.size(); ++p)
    if (!field_changed_[p]) ++unchanged;

  for (const auto& c : coverage_) std::printf("coverage %-55s %ld\n", c.first.c_str(), c.second);
  std::printf("coverage %-55s %ld of %zu\n", "settings ports never changed by a commit", unchanged, ports_.size());
  std::printf("worst wait of a request %.2f of the bound, worst measured event latency %.2f of the bound\n",
              worst_wait_, worst_event_);
  for (int s = 0; s < kSegments; ++s)
    std::printf("segment %d pclk period %" PRId64 " ps, rx_clk period %" PRId64 " ps\n", s,
                segment_periods_[s].first, segment_periods_[s].second);
  dut_->final();

  Directed directed(context_, options_.seed);
  directed.run();
  for (const auto& c : directed.coverage) {
    coverage_[c.first] += c.second;
    std::printf("coverage %-55s %ld\n", c.first.c_str(), c.second);
  }
  for (const auto& f : directed.failures) failures_[f.first] += f.second;
  if (first_failure_.empty()) first_failure_ = directed.first_failure;
  for (const auto& r : std::vector<std::pair<std::string, long>>{{"directed saturation event after presetn", 192},
                                                                  {"directed requests answered before presetn", 16},
                                                                  {"directed rx_clk started after presetn", 48},
                                                                  {"directed presetn with rx_clk stopped", 64}})
    if (coverage_[r.first] < r.second) missing += (missing.empty() ? "" : ", ") + r.first;

  long total = 0;
  for (const auto& f : failures_) total += f.second;
  for (const auto& f : failures_) std::printf("failures %-70s %ld\n", f.first.c_str(), f.second);
  if (total) {
    std::printf("FAIL arx_csr lanes=%d seed=%u failures=%ld first: %s\n", kLanes, options_.seed, total,
                first_failure_.c_str());
    return 1;
  }
  if (!missing.empty() || unchanged) {
    std::printf("FAIL arx_csr lanes=%d seed=%u stimulus never reached: %s%s\n", kLanes, options_.seed,
                missing.c_str(), unchanged ? " (and settings ports never changed)" : "");
    return 1;
  }
  std::printf("PASS arx_csr lanes=%d seed=%u pclk_cycles=%ld rx_cycles=%zu commits=%ld snapshots=%ld "
              "presetn=%ld rx_resets=%zu trials=%d\n",
              kLanes, options_.seed, p_edges_, rx_times_.size(), coverage_["commit"], coverage_["snapshot"],
              coverage_["presetn link up"], rx_resets_.size(), trials_);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  bool verbose = false;
  for (int i = 1; i < argc; ++i) verbose |= !std::strcmp(argv[i], "--verbose");
  Bench bench(context.get(), options, verbose);
  return bench.run();
}
