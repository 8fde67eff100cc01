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

}  // namespace arx
