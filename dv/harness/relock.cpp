#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "Varx_top.h"
#include "Varx_top___024root.h"
#include "arx_rx_regs.h"
#include "link.h"

namespace arx {

namespace {

constexpr long long kSlot = kTableDrain + 1;
constexpr int kStageCalibration = 1;
// phase lock held off by a TED threshold of 0, a short timeout and an unlock threshold of 1
constexpr uint32_t kHeldPlock = 400;
// ST_GAIN is read this long after data valid returns
constexpr long long kCommonReadDelay = 200;
constexpr int kShortStayReports = 5;

bool same_values(const Observed& a, const Observed& b) {
  for (int i = 0; i < 16; ++i)
    if (a.coef[i] != b.coef[i]) return false;
  for (int j = 0; j < 4; ++j)
    if (a.level[j] != b.level[j]) return false;
  return a.rho == b.rho;
}

std::string values_of(const Observed& seen) {
  std::string text = "taps";
  for (int i = 0; i < 16; ++i) text += " " + std::to_string(seen.coef[i]);
  text += ", targets";
  for (int j = 0; j < 4; ++j) text += " " + std::to_string(seen.level[j]);
  return text + ", rho " + std::to_string(seen.rho);
}

}  // namespace

void Link::timeout_step() {
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot before the timeout");
  read(ARX_ST_GAIN_ADDR, "ST_GAIN before the timeout", [this](const Response& response) {
    if (response.error || response.abandoned) {
      fail("ST_GAIN before the timeout was not read");
      return;
    }
    common_before_ = int(field_of(response.data, ARX_ST_GAIN_COMMON_MASK));

    const uint32_t addresses[3] = {ARX_SEQ_LOCK_ADDR, ARX_SEQ_TIMEOUT1_ADDR, ARX_SEQ_THR_ADDR};
    for (int n = 0; n < 3; ++n) timeout_saved_[n] = shadow(addresses[n]);
    write(ARX_SEQ_LOCK_ADDR, with_field(timeout_saved_[0], ARX_SEQ_LOCK_TED_THR_MASK, 0),
          "SEQ_LOCK with no TED threshold");
    write(ARX_SEQ_TIMEOUT1_ADDR,
          with_field(timeout_saved_[1], ARX_SEQ_TIMEOUT1_PLOCK_MASK, kHeldPlock),
          "SEQ_TIMEOUT1 with a short phase-lock timeout");
    write(ARX_SEQ_THR_ADDR, with_field(timeout_saved_[2], ARX_SEQ_THR_UNLOCK_THR_MASK, 1),
          "SEQ_THR with an unlock threshold of 1");
    write(ARX_COMMIT_ADDR, 1u << ARX_SET_SEQ, "COMMIT of the sequencer set, phase lock held off",
          [this](const Response& commit) {
            if (commit.error || commit.abandoned) {
              fail("the commit that holds off phase lock was not taken");
              return;
            }
            timeout_write_ = commit.first_cycle;
            windows_.push_back({commit.first_cycle, commit.first_cycle + kSpecLockBound,
                                commit.first_cycle, "a phase-lock timeout"});
          });
  });
}

void Link::timeout_restore() {
  write(ARX_SEQ_LOCK_ADDR, timeout_saved_[0], "SEQ_LOCK restored");
  write(ARX_SEQ_TIMEOUT1_ADDR, timeout_saved_[1], "SEQ_TIMEOUT1 restored");
  write(ARX_SEQ_THR_ADDR, timeout_saved_[2], "SEQ_THR restored");
  write(ARX_COMMIT_ADDR, 1u << ARX_SET_SEQ, "COMMIT of the sequencer set restored",
        [this](const Response& response) {
          if (response.error || response.abandoned) fail("the restore commit was not taken");
          timeout_restored_ = response.last_cycle;
        });
}

// ADC calibration from the timeout on, the return to it from phase lock, and the relock
void Link::watch_timeout() {
  if (timeout_write_ < 0) return;
  const int stage = int(top_->rootp->arx_top__DOT__seq_state);
  if (stage != timeout_stage_) {
    if (timeout_stage_ == kStageCalibration && timeout_at_ >= 0 && timeout_stage_since_ >= 0 &&
        cycle_ - timeout_stage_since_ == 1 && timeout_short_stays_++ < kShortStayReports)
      fail("ADC calibration entered at cycle " + std::to_string(timeout_stage_since_) +
           " after the forced timeout lasted one cycle");
    if (timeout_stage_ == kStagePhaseLock && stage == kStageCalibration && timeout_at_ < 0) {
      timeout_at_ = cycle_;
      notes_.push_back("phase lock timed out to ADC calibration at cycle " +
                       std::to_string(cycle_));
      timeout_restore();
    }
    timeout_stage_since_ = timeout_stage_ < 0 ? -1 : cycle_;
    timeout_stage_ = stage;
  }
  if (timeout_restored_ >= 0 && timeout_relock_ < 0 && valid_) {
    timeout_relock_ = cycle_;
    schedule(cycle_ + kCommonReadDelay, [this]() {
      write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot after the relock");
      read(ARX_ST_GAIN_ADDR, "ST_GAIN after the relock", [this](const Response& response) {
        if (response.error || response.abandoned) {
          fail("ST_GAIN after the relock was not read");
          common_after_ = 0;
          return;
        }
        common_after_ = int(field_of(response.data, ARX_ST_GAIN_COMMON_MASK));
      });
    });
  }
}

bool Link::timeout_done() const {
  return !options_.plock_timeout.set || common_after_ >= 0;
}

// The second calibration sees the same channel as the first, so C is set from the same peak
// target within the spread of the peak estimate.
void Link::check_timeout() {
  if (!options_.plock_timeout.set) return;
  if (timeout_write_ < 0) {
    fail("the settings that hold off phase lock were not committed");
    return;
  }
  if (timeout_at_ < 0) {
    fail("phase lock never timed out to ADC calibration");
    return;
  }
  if (timeout_relock_ < 0) {
    fail("no data valid after the phase-lock timeout at cycle " + std::to_string(timeout_at_));
    return;
  }
  const long long took = timeout_relock_ - timeout_at_;
  notes_.push_back("data valid " + std::to_string(took) + " cycles after the phase-lock timeout");
  if (took > kSpecLockBound)
    fail("data valid " + std::to_string(took) + " cycles after the phase-lock timeout, bound " +
         std::to_string(kSpecLockBound));
  if (common_after_ < 0) return;
  char text[160];
  snprintf(text, sizeof text, "ST_GAIN.COMMON %d before the timeout, %d after the relock",
           common_before_, common_after_);
  notes_.push_back(text);
  if (std::abs(common_after_ - common_before_) > common_before_ / 16)
    fail(std::string(text) + ", more than 1/16 apart");
}

void Link::main_force_step() {
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot before the force");
  for (unsigned n = 0; n < ARX_ST_TAP_COUNT; ++n)
    read(ARX_ST_TAP_ADDR(n), "ST_TAP before the force", [this, n](const Response& response) {
      main_base_.coef[n] = int16_t(signed_of(response.data, ARX_ST_TAP_VALUE_MASK));
    });
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    read(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL before the force", [this, n](const Response& response) {
      main_base_.level[n] = int16_t(signed_of(response.data, ARX_ST_LEVEL_VALUE_MASK));
    });
  read(ARX_ST_RHO_ADDR, "ST_RHO before the force", [this](const Response& response) {
    main_base_.rho = int16_t(field_of(response.data, ARX_ST_RHO_RHO_MASK));
    main_values_ = write_force_values(main_base_);
    main_value_ = main_values_.coef[4];
    write(ARX_ADAPT_CTRL_ADDR, with_field(shadow(ARX_ADAPT_CTRL_ADDR), ARX_ADAPT_CTRL_FORCE_MASK, 7),
          "ADAPT_CTRL force of taps, targets and rho");
    write(ARX_COMMIT_ADDR, (1u << ARX_SET_ADAPT) | (1u << ARX_SET_FORCE),
          "COMMIT of the force", [this](const Response& commit) {
            if (commit.error) fail("the force commit completed with pslverr");
            schedule(commit.last_cycle + 4 * kSlot, [this]() { main_force_write(0); });
          });
  });
}

// The main tap moves by the step and back in turn. The forced values of the moved tap are those
// near the adapted ones scaled to it, so the words after each switch decide alike.
void Link::main_force_write(int trial) {
  const int base_main = main_value_;
  const int new_main = trial % 2 == 0 ? base_main + options_.main_step : base_main;
  MainTrial entry;
  entry.old_values = main_values_;
  write(ARX_ADAPT_MAIN_ADDR,
        with_field(shadow(ARX_ADAPT_MAIN_ADDR), ARX_ADAPT_MAIN_MAIN_MASK, uint32_t(new_main)),
        "ADAPT_MAIN with the forced values");
  Observed base = main_base_;
  const double ratio = double(new_main) / base_main;
  for (int i = 0; i < 16; ++i) base.coef[i] = int16_t(std::lround(main_base_.coef[i] * ratio));
  for (int j = 0; j < 4; ++j) base.level[j] = int16_t(std::lround(main_base_.level[j] * ratio));
  entry.new_values = write_force_values(base);
  // the ADAPT_MAIN write is still queued, so the shadow holds the main tap before it
  entry.new_values.coef[4] = int16_t(new_main);
  main_values_ = entry.new_values;
  main_trials_.push_back(entry);
  read(ARX_ID_ADDR, "ID after the forced values",
       [this, trial](const Response&) { main_force_commit(trial); });
}

// the COMMIT of trial k is started k edges further into the drain than that of trial 0
void Link::main_force_commit(int trial) {
  const long long last = commit_edges_.empty() ? cycle_ : commit_edges_.back();
  long long at = last + (trial % kSlot);
  while (at <= cycle_ + 1) at += kSlot;
  schedule(at, [this, trial]() {
    write(ARX_COMMIT_ADDR, (1u << ARX_SET_ADAPT) | (1u << ARX_SET_FORCE),
          "COMMIT of ADAPT_MAIN and the forced values", [this, trial](const Response& response) {
            if (response.error) fail("the commit of ADAPT_MAIN and the forced values gave pslverr");
            main_trials_[size_t(trial)].first = response.first_cycle;
            main_trials_[size_t(trial)].last = response.last_cycle;
            schedule(response.last_cycle + 2 * kSlot, [this, trial]() {
              if (trial + 1 < options_.main_trials) main_force_write(trial + 1);
              else main_finished_ = true;
            });
          });
  });
}

bool Link::main_force_done() const {
  return !options_.main_force.set || (main_finished_ && cycle_ > main_trials_.back().last + 2 * kSlot);
}

// every commit from a COMMIT on carries the whole old set or the whole new one, and the new set
// arrives within one drain of the COMMIT
void Link::check_main_force() {
  if (!options_.main_force.set) return;
  if (!main_finished_) {
    fail("the ADAPT_MAIN trials did not all run");
    return;
  }
  long long together = 0;
  for (size_t k = 0; k < main_trials_.size(); ++k) {
    const MainTrial& trial = main_trials_[k];
    const long long end = k + 1 < main_trials_.size() ? main_trials_[k + 1].first : cycle_;
    long long first_new = -1;
    bool good = true;
    for (const auto& entry : commit_history_) {
      if (entry.first < trial.first || entry.first >= end) continue;
      const bool is_old = same_values(entry.second, trial.old_values);
      const bool is_new = same_values(entry.second, trial.new_values);
      if (!is_old && !is_new) {
        fail("trial " + std::to_string(k) + ": the commit at edge " + std::to_string(entry.first) +
             " after the COMMIT of cycles " + std::to_string(trial.first) + " to " +
             std::to_string(trial.last) + " carries neither the old nor the new set (" +
             values_of(entry.second) + "; old " + values_of(trial.old_values) + "; new " +
             values_of(trial.new_values) + ")");
        good = false;
        break;
      }
      if (is_new && first_new < 0) first_new = entry.first;
      if (is_old && first_new >= 0) {
        fail("trial " + std::to_string(k) + ": the commit at edge " + std::to_string(entry.first) +
             " went back to the old set");
        good = false;
        break;
      }
    }
    if (!good) return;
    if (first_new < 0) {
      fail("trial " + std::to_string(k) + ": no commit carried the new main tap and forced values");
      return;
    }
    if (first_new > trial.last + kSlot) {
      fail("trial " + std::to_string(k) + ": the new set was first committed at edge " +
           std::to_string(first_new) + ", later than one drain after the COMMIT ending at cycle " +
           std::to_string(trial.last));
      return;
    }
    ++together;
  }
  notes_.push_back(std::to_string(together) +
                   " commits of ADAPT_MAIN with the forced values took every group at one edge");
}

}  // namespace arx
