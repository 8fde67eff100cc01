#include <algorithm>
#include <cstdio>
#include <memory>

#include "Varx_top.h"
#include "arx_rx_regs.h"
#include "link.h"

namespace arx {

namespace {

constexpr long long kRangeCheckLead = 1500;
constexpr long long kCalWindow = 1LL << (ARX_CAL_CTRL_WINDOW_RST + 4);
constexpr long long kCalTimeout = ARX_SEQ_TIMEOUT0_CAL_RST;
constexpr int kStageCalibration = 1;
// seq_state is seen one edge after the stage changes
constexpr long long kStageSlack = 2;
// the snapshot of the first step count must complete before the SNR step or the gain ramp
constexpr long long kStepReadLead = 400;

struct RangeSnapshot {
  long long first = -1;
  bool timeout = false;
};

}  // namespace

void Link::plan_range() {
  if (!options_.gain_return.set) return;
  gain_return_at_ = options_.gain_return.value;
  schedule(gain_return_at_ - kRangeCheckLead, [this]() { range_check(); });
  schedule(gain_return_at_, [this]() { return_gain(); });
}

long long Link::lock_origin() const {
  return gain_return_at_ >= 0 ? std::max(gain_return_at_, rx_reset_release_) : rx_reset_release_;
}

// With every calibration window over the saturation limit, ADC calibration can only time out. A
// stage-trace snapshot may come between the snapshot here and the reads, so a count read is bounded
// by the snapshot write below and by the read itself above. The interrupt handler is held off
// while TIMEOUT is enabled, because the run's own --irq list does not name it.
void Link::range_check() {
  if (stage_entered_[kStageCalibration] < 0) {
    fail("ADC calibration was never entered before the analog gain returned");
    range_checked_ = true;
    return;
  }
  handler_busy_ = true;
  auto snapshot = std::make_shared<RangeSnapshot>();
  const long long entry = stage_entered_[kStageCalibration];

  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot out of range",
        [snapshot](const Response& response) {
          snapshot->first = response.first_cycle;
        });
  read(ARX_ST_LINK_ADDR, "ST_LINK out of range", [this](const Response& response) {
    const uint32_t link = response.data;
    char text[200];
    snprintf(text, sizeof text,
             "ST_LINK 0x%08x out of range: stage %u, LINK_UP %u, FREQ_LOCK %u, CAL_DONE %u", link,
             field_of(link, ARX_ST_LINK_STATE_MASK), field_of(link, ARX_ST_LINK_LINK_UP_MASK),
             field_of(link, ARX_ST_LINK_FREQ_LOCK_MASK), field_of(link, ARX_ST_LINK_CAL_DONE_MASK));
    notes_.push_back(text);
    if (field_of(link, ARX_ST_LINK_STATE_MASK) != kStageCalibration ||
        field_of(link, ARX_ST_LINK_LINK_UP_MASK) || field_of(link, ARX_ST_LINK_FREQ_LOCK_MASK) ||
        field_of(link, ARX_ST_LINK_CAL_DONE_MASK))
      fail(std::string(text) + ", expected ADC calibration with CAL_DONE, FREQ_LOCK and LINK_UP low");
  });
  read(ARX_ST_EVENTS_ADDR, "ST_EVENTS out of range", [this, snapshot, entry](const Response& response) {
    const long long timeouts = field_of(response.data, ARX_ST_EVENTS_TIMEOUTS_MASK);
    const long long low = (snapshot->first - entry - kStageSlack) / kCalTimeout;
    const long long high = (response.first_cycle - entry + kStageSlack) / kCalTimeout;
    char text[220];
    snprintf(text, sizeof text,
             "ST_EVENTS.TIMEOUTS %lld out of range, ADC calibration entered at cycle %lld and "
             "snapshot from cycle %lld to the read at %lld, %lld to %lld expected",
             timeouts, entry, snapshot->first, response.first_cycle, low, high);
    notes_.push_back(text);
    if (timeouts < std::max(1LL, low) || timeouts > high) fail(text);
  });
  read(ARX_ST_DISCARDS_ADDR, "ST_DISCARDS out of range", [this, snapshot, entry](const Response& response) {
    const long long discards = field_of(response.data, ARX_ST_DISCARDS_CAL_MASK);
    const long long stages = (snapshot->first - entry) / kCalTimeout + 1;
    const long long low = std::max(1LL, (snapshot->first - entry) / kCalWindow - stages - 1);
    const long long high = (response.first_cycle - entry) / kCalWindow + 1;
    char text[200];
    snprintf(text, sizeof text,
             "ST_DISCARDS.CAL %lld out of range, %lld to %lld expected with every window discarded",
             discards, low, high);
    notes_.push_back(text);
    if (discards < low || discards > high) fail(text);
  });
  read(ARX_INT_STATUS_ADDR, "INT_STATUS out of range", [this, snapshot](const Response& response) {
    snapshot->timeout = response.data & ARX_INT_STATUS_TIMEOUT_MASK;
    if (!(response.data & ARX_INT_STATUS_TIMEOUT_MASK)) {
      char text[120];
      snprintf(text, sizeof text, "INT_STATUS 0x%08x out of range, TIMEOUT not set", response.data);
      fail(text);
    }
  });

  // irq must follow the enable of TIMEOUT, and fall again with the mask
  write(ARX_INT_ENABLE_ADDR, ARX_INT_STATUS_TIMEOUT_MASK, "INT_ENABLE of TIMEOUT out of range");
  read(ARX_INT_STATUS_ADDR, "INT_STATUS with TIMEOUT enabled", [this, snapshot](const Response&) {
    if (snapshot->timeout && !top_->irq) fail("irq low with INT_STATUS.TIMEOUT set and enabled");
  });
  write(ARX_INT_ENABLE_ADDR, 0, "INT_ENABLE masked out of range");
  write(ARX_INT_STATUS_ADDR, find_register(ARX_INT_STATUS_ADDR)->mask,
        "INT_STATUS clear out of range", [this](const Response&) {
          handler_busy_ = false;
          irq_rose_ = false;
          range_checked_ = true;
        });
}

// the noise follows the signal, so the SNR keeps its meaning across the return
void Link::return_gain() {
  scale_ = 96.0 / (channel_.outer_level() * channel_.main_cursor());
  signal_power_ = scale_ * scale_ * channel_.sampled_power();
  set_snr(options_.snr_db, tag_);
  low_since_ = std::max(low_since_, cycle_);
  notes_.push_back("analog gain back to 1.0 at cycle " + std::to_string(cycle_) +
                   ", data valid due within " + std::to_string(kSpecLockBound) + " cycles");
  if (!range_checked_) fail("the out-of-range checks had not finished when the gain returned");
}

void Link::watch_range() {
  if (gain_return_at_ < 0 || cycle_ >= gain_return_at_ || range_reported_) return;
  if (valid_) {
    range_reported_ = true;
    fail("m_rx_valid high at cycle " + std::to_string(cycle_) + " with the input out of range");
  } else if (stage_last_ > kStageCalibration) {
    range_reported_ = true;
    fail("the sequencer reached stage " + std::to_string(stage_last_) + " at cycle " +
         std::to_string(cycle_) + " with the input out of range");
  }
}

void Link::check_range_end() {
  if (gain_return_at_ >= 0 && !range_checked_)
    fail("the out-of-range checks never ran, the analog gain returns at cycle " +
         std::to_string(gain_return_at_));
  check_step_count();
  if (options_.clip_low < 0.0) return;
  const double percent =
      run_samples_ ? 100.0 * double(run_adc_rails_) / double(run_samples_) : 0.0;
  char text[160];
  snprintf(text, sizeof text,
           "%.2f percent of the ADC samples at the rails over the run, %.2f to %.2f required",
           percent, options_.clip_low, options_.clip_high);
  notes_.push_back(text);
  if (percent < options_.clip_low || percent > options_.clip_high) fail(text);
  const double peak = scale_ * channel_.cursor_peak();
  snprintf(text, sizeof text,
           "noiseless peak at the main-cursor phase %.1f LSB, at most %.1f allowed", peak,
           options_.peak_max);
  notes_.push_back(text);
  if (options_.peak_max >= 0.0 && peak > options_.peak_max) fail(text);
}

// ST_GAIN.STEPS is read through the registers, as firmware would, so the check needs no internal
// signal and runs on a netlist build too.
void Link::plan_step_count() {
  if (!options_.step_after_event) return;
  const bool both = snr_step_at_ >= 0 && gain_ramp_at_ >= 0;
  step_event_at_ =
      both ? std::min(snr_step_at_, gain_ramp_at_) : std::max(snr_step_at_, gain_ramp_at_);
  if (step_event_at_ < 0 || settled_from_ < 0) {
    fail("--expect-step-after-event needs an SNR step or a gain ramp after data valid");
    return;
  }
  if (step_event_at_ - kStepReadLead <= cycle_) {
    fail("ST_GAIN.STEPS cannot be read before the event at cycle " +
         std::to_string(step_event_at_) + ", which is less than " +
         std::to_string(kStepReadLead) + " cycles after data valid");
    return;
  }
  schedule(step_event_at_ - kStepReadLead, [this]() { read_step_count(0); });
  schedule(settled_from_, [this]() { read_step_count(1); });
}

void Link::read_step_count(int which) {
  StepCount& count = step_count_[which];
  count.rx_resets = rx_resets_driven_;
  const char* when = which == 0 ? " before the event" : " at the rail check";
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, std::string("COMMAND snapshot") + when,
        [&count](const Response& response) {
          if (response.error || response.abandoned) count.bad = true;
          count.first = response.first_cycle;
          count.last = response.last_cycle;
        });
  read(ARX_ST_GAIN_ADDR, std::string("ST_GAIN") + when, [&count](const Response& response) {
    if (response.error || response.abandoned) count.bad = true;
    count.steps = field_of(response.data, ARX_ST_GAIN_STEPS_MASK);
    count.done = true;
  });
}

void Link::check_step_count() {
  if (!options_.step_after_event) return;
  const StepCount& before = step_count_[0];
  const StepCount& after = step_count_[1];
  if (!before.done || !after.done || before.bad || after.bad) {
    fail("ST_GAIN.STEPS was not read both before the event and at the rail check");
    return;
  }
  if (before.last >= step_event_at_) {
    fail("the snapshot of ST_GAIN.STEPS before the event ended at cycle " +
         std::to_string(before.last) + ", not before the event at cycle " +
         std::to_string(step_event_at_));
    return;
  }
  if (after.rx_resets != before.rx_resets) {
    fail("rx_rst_n was pulsed between the reads of ST_GAIN.STEPS, which clears the count");
    return;
  }
  char text[260];
  snprintf(text, sizeof text,
           "ST_GAIN.STEPS %lld from the snapshot in cycles %lld to %lld, before the event at cycle "
           "%lld, and %lld from the snapshot in cycles %lld to %lld, at least one step after the "
           "event required",
           before.steps, before.first, before.last, step_event_at_, after.steps, after.first,
           after.last);
  notes_.push_back(text);
  if (after.steps <= before.steps) fail(text);
}

}  // namespace arx
