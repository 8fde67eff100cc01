#include <algorithm>
#include <cmath>
#include <cstdio>

#include "Varx_top.h"
#include "Varx_top___024root.h"
#include "arx_rx_regs.h"
#include "link.h"

namespace arx {

namespace {

// the specification's bound from the command to the first word sliced with the new targets
constexpr long long kGainEffect = 72;
// the readout after a write starts this long after the command, when the step must have been made
constexpr long long kGainSettle = 96;
// a late snapshot follows the step by three windows of either kind, so that the window that holds
// words of both gains has been discarded and the next has been committed
constexpr long long kGainLate = 1600;
constexpr long long kGainGap = 1000;
// A calibration window moves a slice's match by the clamped step of 16 codes and the re-centring
// code, so no kept window moves a slice gain, or the mean of the 36, by more than 17 codes.
constexpr int kMatchStep = 17;
constexpr int kStageCalibration = 1;
constexpr long long kMagnitudeWords = 64;
// words of the delivered data and of the tentative slicer compared around each step
constexpr long long kAroundBefore = 64;
constexpr long long kAroundAfter = 256;
constexpr long long kSlicerAfter = 64;

int scaled(int value, int factor) {
  return int(arx::shift_right(int64_t(value) * factor + 128, 8));
}

int outer_of(const int level[4]) { return std::max(16, (level[3] - level[0]) >> 1); }

std::string text_of(const int values[4]) {
  std::string text;
  for (int n = 0; n < 4; ++n) text += (n ? " " : "") + std::to_string(values[n]);
  return text;
}

}  // namespace

void Link::plan_gain_writes() {
  auto add = [this](const char* name, int factor, bool accept) {
    GainWrite entry;
    entry.name = name;
    entry.factor = std::min(std::max(factor, 0), int(ARX_CAL_SCALE_FACTOR_MASK));
    entry.accept = accept;
    gain_writes_.push_back(entry);
    return &gain_writes_.back();
  };
  if (options_.gain_write.set)
    add("gain write", int(std::lround(options_.gain_write_value * 256.0)), true);
  if (options_.gain_refused.set) {
    // a halving that the peak servo can never make, so a write taken in ADC calibration shows
    GainWrite* calibration = add("write in ADC calibration", 128, false);
    calibration->calibration = true;
    calibration->slices = false;
    add("accepted write after the write in ADC calibration", 205, true);
    add("write with C' above 1023", 1023, false);
    add("accepted write after the write above range", 320, true);
    add("write with the targets frozen", 320, false)->freeze = true;
    add("accepted write after the write with the targets frozen", 307, true);
  }
  for (int n = 0; options_.gain_series.set && n < options_.gain_series_count; ++n) {
    const std::string name = "gain write " + std::to_string(n + 1) + " of " +
                             std::to_string(options_.gain_series_count);
    GainWrite* entry = add(name.c_str(), 512, true);
    entry->series = true;
    entry->slices = false;
  }
  if (!gain_writes_.empty()) magnitude_ring_.assign(4 * kMagnitudeWords, 0.0);
}

bool Link::gain_writes_done() const {
  for (const GainWrite& entry : gain_writes_)
    if (!entry.checked) return false;
  return true;
}

// the next write after data valid, once the one before it is checked
void Link::next_gain_write() {
  if (options_.gain_series.set) {
    if (gain_queued_ || gain_started_ > 0 || lock_at_ < 0) return;
    gain_queued_ = true;
    for (size_t index = 0; index < gain_writes_.size(); ++index)
      schedule(lock_at_ + options_.gain_series.value +
                   (long long)index * options_.gain_series_gap,
               [this, index]() { start_series_write(index); });
    return;
  }
  if (gain_queued_ || gain_started_ >= gain_writes_.size() || lock_at_ < 0) return;
  if (gain_started_ > 0 && !gain_writes_[gain_started_ - 1].checked) return;
  GainWrite& entry = gain_writes_[gain_started_];
  if (entry.calibration) {
    fail("the " + entry.name + " could not be made: the sequencer left ADC calibration before the "
         "bring-up writes had finished");
    entry.checked = true;
    ++gain_started_;
    next_gain_write();
    return;
  }
  const long long first =
      options_.gain_write.set ? options_.gain_write.value : options_.gain_refused.value;
  const long long at = std::max(cycle_ + (gain_started_ ? kGainGap : 0), lock_at_ + first);
  const size_t index = gain_started_;
  gain_queued_ = true;
  schedule(at, [this, index]() { start_gain_write(index); });
}

void Link::start_gain_write(size_t index) {
  gain_started_ = index + 1;
  gain_queued_ = false;
  const GainWrite& entry = gain_writes_[index];
  const uint32_t control = shadow(ARX_ADAPT_CTRL_ADDR);
  if (entry.freeze) {
    const uint32_t frozen = field_of(control, ARX_ADAPT_CTRL_FREEZE_MASK) | 2u;
    write(ARX_ADAPT_CTRL_ADDR, with_field(control, ARX_ADAPT_CTRL_FREEZE_MASK, frozen),
          "ADAPT_CTRL with the targets frozen");
    write(ARX_COMMIT_ADDR, 1u << ARX_SET_ADAPT, "COMMIT of the adaptation set, targets frozen");
  }
  read_gain_state(index, 0, [this, index, control]() {
    const GainWrite& write_entry = gain_writes_[index];
    write(ARX_CAL_SCALE_ADDR,
          with_field(shadow(ARX_CAL_SCALE_ADDR), ARX_CAL_SCALE_FACTOR_MASK,
                     uint32_t(write_entry.factor)),
          "CAL_SCALE of the " + write_entry.name);
    write(ARX_COMMIT_ADDR, 1u << ARX_SET_CAL, "COMMIT of the calibration set with CAL_SCALE",
          [this](const Response& response) {
            if (response.error) fail("the commit of CAL_SCALE completed with pslverr");
          });
    Transfer command;
    command.write = true;
    command.address = ARX_COMMAND_ADDR;
    command.data = ARX_COMMAND_GAIN_WRITE_MASK;
    command.label = "COMMAND gain write, " + write_entry.name;
    command.access = [this, index]() {
      gain_writes_[index].command_first = cycle_;
      gain_watch_ = (long long)index;
    };
    command.done = [this, index, control](const Response& response) {
      GainWrite& entry = gain_writes_[index];
      entry.command_last = response.last_cycle;
      entry.command_error = response.error || response.abandoned;
      schedule(response.last_cycle + kGainSettle, [this, index, control]() {
        read_gain_state(index, 1, [this, index, control]() {
          GainWrite& done_entry = gain_writes_[index];
          if (done_entry.freeze) {
            write(ARX_ADAPT_CTRL_ADDR, control, "ADAPT_CTRL with the targets released");
            write(ARX_COMMIT_ADDR, 1u << ARX_SET_ADAPT,
                  "COMMIT of the adaptation set, targets released");
          }
          auto close = [this, index]() {
            check_gain_write(index);
            next_gain_write();
          };
          if (!done_entry.accept || done_entry.step < 0) {
            close();
            return;
          }
          schedule(std::max(cycle_, done_entry.step + kGainLate),
                   [this, index, close]() { read_gain_state(index, 2, close); });
        });
      });
    };
    enqueue(std::move(command));
  });
}

// A write of a series takes 2.0 when C' and the scaled targets stay in range, and 0.5 otherwise.
// Only the status and the delivered data are read, so that the writes keep their spacing.
void Link::start_series_write(size_t index) {
  gain_started_ = index + 1;
  const std::string when = " before the " + gain_writes_[index].name;
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot" + when);
  read(ARX_ST_LINK_ADDR, "ST_LINK" + when, [this, index](const Response& response) {
    GainReadout& state = gain_writes_[index].before;
    state.bad |= response.error || response.abandoned;
    state.link = response.data;
    state.first = response.first_cycle;
  });
  read(ARX_ST_GAIN_ADDR, "ST_GAIN" + when, [this, index](const Response& response) {
    GainReadout& state = gain_writes_[index].before;
    state.bad |= response.error || response.abandoned;
    state.common = int(field_of(response.data, ARX_ST_GAIN_COMMON_MASK));
  });
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    read(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL" + when, [this, index, n](const Response& response) {
      GainReadout& state = gain_writes_[index].before;
      state.bad |= response.error || response.abandoned;
      state.level[n] = signed_of(response.data, ARX_ST_LEVEL_VALUE_MASK);
    });
  read(ARX_ID_ADDR, "ID" + when, [this, index](const Response&) {
    GainWrite& entry = gain_writes_[index];
    entry.before.done = true;
    bool fits = entry.before.common > 0 && scaled(entry.before.common, 512) <= 1023;
    for (int n = 0; n < 4; ++n) {
      const int target = scaled(entry.before.level[n], 512);
      fits = fits && target >= -512 && target <= 511;
    }
    entry.factor = fits ? 512 : 128;
    write(ARX_CAL_SCALE_ADDR,
          with_field(shadow(ARX_CAL_SCALE_ADDR), ARX_CAL_SCALE_FACTOR_MASK, uint32_t(entry.factor)),
          "CAL_SCALE of the " + entry.name);
    write(ARX_COMMIT_ADDR, 1u << ARX_SET_CAL, "COMMIT of the calibration set with CAL_SCALE",
          [this](const Response& response) {
            if (response.error) fail("the commit of CAL_SCALE completed with pslverr");
          });
    Transfer command;
    command.write = true;
    command.address = ARX_COMMAND_ADDR;
    command.data = ARX_COMMAND_GAIN_WRITE_MASK;
    command.label = "COMMAND gain write, " + entry.name;
    command.access = [this, index]() {
      gain_writes_[index].command_first = cycle_;
      gain_watch_ = (long long)index;
    };
    command.done = [this, index](const Response& response) {
      GainWrite& written = gain_writes_[index];
      written.command_last = response.last_cycle;
      written.command_error = response.error || response.abandoned;
      schedule(response.last_cycle + kGainSettle, [this, index]() {
        const std::string after = " after the " + gain_writes_[index].name;
        write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot" + after);
        read(ARX_ST_LINK_ADDR, "ST_LINK" + after, [this, index](const Response& response) {
          GainReadout& state = gain_writes_[index].after;
          state.bad |= response.error || response.abandoned;
          state.link = response.data;
        });
        read(ARX_ST_GAIN_ADDR, "ST_GAIN" + after, [this, index](const Response& response) {
          GainReadout& state = gain_writes_[index].after;
          state.bad |= response.error || response.abandoned;
          state.common = int(field_of(response.data, ARX_ST_GAIN_COMMON_MASK));
        });
        read(ARX_ID_ADDR, "ID" + after, [this, index](const Response&) {
          GainWrite& done_entry = gain_writes_[index];
          done_entry.after.done = true;
          // the delivered words around the step must have left the detector
          const long long at = done_entry.step >= 0
                                   ? done_entry.step + kAroundAfter + kAdcToData + 8
                                   : cycle_;
          schedule(std::max(cycle_, at), [this, index]() { check_series_write(index); });
        });
      });
    };
    enqueue(std::move(command));
  });
}

void Link::check_series_write(size_t index) {
  GainWrite& entry = gain_writes_[index];
  entry.checked = true;
  const std::string& name = entry.name;
  if (!entry.before.done || !entry.after.done || entry.before.bad || entry.after.bad ||
      entry.command_last < 0 || entry.command_error) {
    fail(name + ": the readouts or the command did not complete without error, so the write "
         "cannot be judged");
    return;
  }
  const int c = entry.before.common;
  const int c_next = scaled(c, entry.factor);
  const bool refused = field_of(entry.after.link, ARX_ST_LINK_GAIN_REFUSED_MASK);
  char text[400];
  snprintf(text, sizeof text,
           "%s: FACTOR %d, command in cycles %lld to %lld, ST_GAIN.COMMON %d before and %d after "
           "(C' = %d), GAIN_REFUSED %d, ingress gains stepped at edge %lld",
           name.c_str(), entry.factor, entry.command_first, entry.command_last, c,
           entry.after.common, c_next, int(refused), entry.step);
  notes_.push_back(text);
  if (refused) fail(std::string(text) + ", the write must be accepted");
  if (entry.after.common != c_next) fail(std::string(text) + ", ST_GAIN.COMMON is not C'");
  if (entry.step < 0) {
    fail(std::string(text) + ", the ingress gains made no step toward C'");
    return;
  }
  if (entry.step + kAdcToSlicer > entry.command_last + kGainEffect)
    fail(std::string(text) + ", the step reached the slicer later than " +
         std::to_string(kGainEffect) + " cycles after the command");

  // wrong delivered symbols around the step, by word after the step's word and lane
  long long wrong = 0;
  std::string where;
  for (const auto& error : error_lanes_) {
    if (error.first < entry.step - kAroundBefore || error.first > entry.step + kAroundAfter)
      continue;
    if (wrong++ < 16)
      where += " " + std::to_string(error.first - entry.step) + ":" + std::to_string(error.second);
  }
  if (wrong) {
    snprintf(text, sizeof text,
             "%s: %lld wrong symbols with m_rx_valid high from %lld words before the step to "
             "%lld after, at word after the step:lane",
             name.c_str(), wrong, kAroundBefore, kAroundAfter);
    fail(text + where);
  }
}

// The 36 slice gains through IND_DATA and the snapshot registers, the snapshot nearest the command.
// The late readout takes the targets and ST_DISCARDS alone.
void Link::read_gain_state(size_t index, int which, std::function<void()> then) {
  const char* names[3] = {" before the ", " after the ", " three windows after the "};
  const std::string when = names[which] + gain_writes_[index].name;
  auto readout = [this, index, which]() -> GainReadout& {
    GainWrite& entry = gain_writes_[index];
    return which == 0 ? entry.before : which == 1 ? entry.after : entry.late;
  };
  const bool slices = which < 2 && gain_writes_[index].slices;
  auto read_slices = [this, index, which, when, readout, slices]() {
    if (!slices) return;
    for (int slice = 0; slice < 36; ++slice) {
      const uint32_t address = with_field(with_field(0, ARX_IND_ADDR_SPACE_MASK, 1),
                                          ARX_IND_ADDR_INDEX_MASK, uint32_t(slice));
      write(ARX_IND_ADDR_ADDR, address, "IND_ADDR gain" + when);
      read(ARX_IND_DATA_ADDR, "IND_DATA gain" + when,
           [this, readout, slice](const Response& response) {
             GainReadout& state = readout();
             if (response.error || response.abandoned) {
               state.bad = true;
               return;
             }
             state.gain[slice] = int(response.data);
             state.slice_first[slice] = response.first_cycle;
             state.slice_last[slice] = response.last_cycle;
             // the value read must be one that ingress_gain held while the read was served
             bool held = false;
             for (long long c = std::max(0LL, response.first_cycle - 2); c <= response.last_cycle;
                  ++c)
               held |= gain_ring_[size_t(c) % gain_ring_.size()][size_t(slice)] == response.data;
             if (!held)
               fail("IND_DATA gain of slice " + std::to_string(slice) + " read " +
                    std::to_string(response.data) + " in cycles " +
                    std::to_string(response.first_cycle) + " to " +
                    std::to_string(response.last_cycle) +
                    ", a value that ingress_gain did not hold then");
           });
    }
  };
  if (which == 0) read_slices();
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot" + when,
        [readout](const Response& response) {
          GainReadout& state = readout();
          if (response.error || response.abandoned) state.bad = true;
          state.first = response.first_cycle;
          state.last = response.last_cycle;
        });
  auto get = [this, readout](uint32_t address, const std::string& label,
                             std::function<void(GainReadout&, uint32_t)> take) {
    read(address, label, [readout, take](const Response& response) {
      GainReadout& state = readout();
      if (response.error || response.abandoned) state.bad = true;
      else take(state, response.data);
    });
  };
  if (which < 2) {
    get(ARX_ST_LINK_ADDR, "ST_LINK" + when,
        [](GainReadout& state, uint32_t data) { state.link = data; });
    get(ARX_ST_GAIN_ADDR, "ST_GAIN" + when, [](GainReadout& state, uint32_t data) {
      state.common = int(field_of(data, ARX_ST_GAIN_COMMON_MASK));
    });
  }
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    get(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL" + when, [n](GainReadout& state, uint32_t data) {
      state.level[n] = signed_of(data, ARX_ST_LEVEL_VALUE_MASK);
    });
  get(ARX_ST_DISCARDS_ADDR, "ST_DISCARDS" + when,
      [](GainReadout& state, uint32_t data) { state.discards = data; });
  if (which == 1) read_slices();
  // transfers complete in order, so a marker read behind the others closes the readout
  read(ARX_ID_ADDR, "ID" + when, [readout, then](const Response&) {
    readout().done = true;
    then();
  });
}

// The gain step of an accepted write is the first edge after the command at which the mean of the
// 36 ingress gains moves more than half way to C' - C. Every other move in the watch is kept.
void Link::watch_gain(const Observed& seen, int stage) {
  gain_step_now_ = false;
  step_jump_now_ = 0;

  // A background step moves every slice by C' - C at one edge, and a calibration update at the
  // same edge moves a few slices further.
  if (gain_watch_ < 0 && stage > kStageCalibration) {
    int jump = 0;
    int same = 0;
    for (int s = 0; s < 36 && same < 18; ++s) {
      jump = int(seen.gain[s]) - int(gain_seen_last_[s]);
      same = 0;
      for (int t = 0; t < 36; ++t) same += int(seen.gain[t]) - int(gain_seen_last_[t]) == jump;
    }
    if (same >= 18 && std::abs(jump) > kMatchStep) step_jump_now_ = jump;
  }
  std::copy(seen.gain, seen.gain + 36, gain_seen_last_);
  if (gain_writes_.empty()) return;
  if (gain_started_ == 0 && !gain_queued_ && gain_writes_[0].calibration && bring_up_done_ &&
      stage == kStageCalibration && queue_.empty() && apb_ == Apb::kIdle && !in_reset_window())
    start_gain_write(0);

  double moved = 0.0;
  for (int s = 0; s < 36; ++s) moved += double(seen.gain[s]) - double(gain_last_[s]);
  moved /= 36.0;

  // ingress output magnitude of this cycle's ADC word, with the corrections seen after this edge
  const WordInfo& info = word(cycle_);
  double magnitude = 0.0;
  if (info.index == cycle_ && !info.adc.empty()) {
    std::vector<int16_t> out(size_t(kLanes), 0);
    std::vector<uint8_t> flags(size_t(kLanes), 0);
    arx::ingress_word(kLanes, info.adc.data(), seen.offset, seen.gain, out.data(), flags.data());
    for (int16_t value : out) magnitude += std::abs(int(value));
  }
  magnitude_ring_[size_t(cycle_) % magnitude_ring_.size()] = magnitude;

  if (gain_watch_ >= 0) {
    GainWrite& entry = gain_writes_[size_t(gain_watch_)];
    const int common = entry.before.common;
    const int target = common >= 0 ? scaled(common, entry.factor) : -1;
    const int jump = target - common;
    if (entry.calibration && stage != kStageCalibration && entry.outside_stage < 0)
      entry.outside_stage = cycle_;
    if (entry.accept && entry.step < 0 && common >= 0 && jump != 0 &&
        2.0 * moved * (jump > 0 ? 1 : -1) > std::abs(jump)) {
      entry.step = cycle_;
      for (int s = 0; s < 36; ++s) {
        const int expected = std::min(std::max(int(gain_last_[s]) + jump, 0), 1023);
        const int off = int(seen.gain[s]) - expected;
        entry.step_off += off != 0;
        entry.step_worst = std::max(entry.step_worst, std::abs(off));
      }
      gain_step_now_ = true;
      step_jump_now_ = jump;
      for (int n = 0; n < 4; ++n) gain_levels_[n] = int16_t(scaled(held_.level[n], entry.factor));
    } else if (moved != 0.0) {
      if (moved > entry.largest_rise) entry.largest_rise = moved;
      if (-moved > entry.largest_fall) entry.largest_fall = -moved;
      if (std::fabs(moved) >= std::max(entry.largest_rise, entry.largest_fall))
        entry.largest_at = cycle_;
    }
    if (entry.command_last >= 0 && cycle_ >= entry.command_last + kGainSettle) gain_watch_ = -1;
  }
  std::copy(seen.gain, seen.gain + 36, gain_last_);

  for (GainWrite& entry : gain_writes_) {
    if (entry.step < 0 || entry.magnitude_ratio >= 0.0 ||
        cycle_ != entry.step + kMagnitudeWords - 1)
      continue;
    double before = 0.0;
    double after = 0.0;
    for (long long c = 0; c < kMagnitudeWords; ++c) {
      after += magnitude_ring_[size_t(entry.step + c) % magnitude_ring_.size()];
      before += magnitude_ring_[size_t(entry.step - 1 - c) % magnitude_ring_.size()];
    }
    entry.magnitude_ratio = before > 0.0 ? after / before : 0.0;
  }
}

// Tentative decisions and errors of the words from the command on against the model, which takes
// the scaled targets from the step's word on. The first word is the one at the slicer in the cycle
// after the command's access phase began, and the words run to 64 after the step, or to the end of
// the watch of a write without a step.
void Link::check_gain_slicer() {
#if ARX_NETLIST
  fail("the tentative slicer check of a gain write reads slicer_err, which the netlist lacks");
#else
  const long long index = cycle_ - kAdcToSlicer;
  const WordInfo& info = word(index);
  if (info.index != index || info.model.dec.empty() || info.model.err.empty()) return;
  for (GainWrite& entry : gain_writes_) {
    const long long last = entry.step >= 0         ? entry.step + kSlicerAfter
                           : entry.command_last >= 0 ? entry.command_last + kGainSettle
                                                     : index;
    if (entry.command_first < 0 || index <= entry.command_first - kAdcToSlicer || index > last)
      continue;
    ++entry.slicer_words;
    for (int lane = 0; lane < kLanes; ++lane) {
      const int decision = int((top_->rootp->arx_top__DOT__slicer_dec[size_t(lane / 16)] >>
                                (2 * (lane % 16))) & 3);
      const int error = int(int8_t((top_->rootp->arx_top__DOT__slicer_err[size_t(lane / 4)] >>
                                    (8 * (lane % 4))) & 0xff));
      if (decision == info.model.dec[size_t(lane)] && error == info.model.err[size_t(lane)])
        continue;
      if (entry.slicer_bad++ == 0) {
        char text[300];
        snprintf(text, sizeof text,
                 "%s: tentative slicer of ADC word %lld (step at word %lld) lane %d decides %d "
                 "with error %d, the model with the scaled targets from the step on decides %d "
                 "with error %d",
                 entry.name.c_str(), index, entry.step, lane, decision, error,
                 int(info.model.dec[size_t(lane)]), int(info.model.err[size_t(lane)]));
        fail(text);
      }
      break;
    }
  }
#endif
}

// Largest move of a published target over span cycles, in tracking from the detector stage on and
// in acquisition before it. A window holds WINDOW taken
// samples, at most one a cycle, so at most span / WINDOW + 1 windows end in the span. A taken
// sample moves one target integrator by step_t = 4096 >> shift_t, with
// shift_t = LEVEL_TRK + 6 - q and q the leading one of the outer target, so a window moves a
// published target by at most WINDOW x step_t / 4096, rounded up.
int Link::target_drift(long long span, int outer, bool tracking) const {
  const long long window = std::max<long long>(
      1, field_of(shadow(ARX_ADAPT_WINDOW_ADDR), ARX_ADAPT_WINDOW_WINDOW_MASK));
  const uint32_t shifts = shadow(ARX_ADAPT_SHIFT0_ADDR);
  const int level_shift = int(tracking ? field_of(shifts, ARX_ADAPT_SHIFT0_LEVEL_TRK_MASK)
                                       : field_of(shifts, ARX_ADAPT_SHIFT0_LEVEL_ACQ_MASK));
  int q = 0;
  while ((outer >> (q + 1)) > 0) ++q;
  const int shift = std::min(std::max(level_shift + 6 - q, 0), 31);
  const long long step = shift > 12 ? 0 : 4096 >> shift;
  const long long per_window = (window * step + 4095) / 4096;
  return int((std::max(0LL, span) / window + 1) * per_window);
}

void Link::check_gain_write(size_t index) {
  GainWrite& entry = gain_writes_[index];
  entry.checked = true;
  if (gain_watch_ == (long long)index) gain_watch_ = -1;
  const GainReadout& before = entry.before;
  const GainReadout& after = entry.after;
  const std::string name = entry.name;
  char text[600];
  if (!before.done || !after.done || before.bad || after.bad || entry.command_last < 0 ||
      entry.command_error) {
    fail(name + ": the readouts or the command did not complete without error, so the write "
         "cannot be judged");
    return;
  }
  const int c = before.common;
  const int c_next = scaled(c, entry.factor);
  const bool refused = field_of(after.link, ARX_ST_LINK_GAIN_REFUSED_MASK);
  const bool refused_before = field_of(before.link, ARX_ST_LINK_GAIN_REFUSED_MASK);
  const long long window = cal_window();
  snprintf(text, sizeof text,
           "%s: FACTOR %d, command in cycles %lld to %lld, ST_GAIN.COMMON %d before and %d after "
           "(C' = %d), GAIN_REFUSED %d before and %d after, stage %u and %u",
           name.c_str(), entry.factor, entry.command_first, entry.command_last, c, after.common,
           c_next, int(refused_before), int(refused),
           unsigned(field_of(before.link, ARX_ST_LINK_STATE_MASK)),
           unsigned(field_of(after.link, ARX_ST_LINK_STATE_MASK)));
  notes_.push_back(text);

  // targets against the adaptation steps between the snapshots
  int expected[4];
  int bound[4];
  const int outer = std::max(outer_of(before.level), outer_of(after.level)) + 8;
  const long long span_before =
      (entry.step >= 0 ? entry.step : entry.command_last) - before.first;
  const long long span_after = after.last - (entry.step >= 0 ? entry.step : entry.command_last);
  for (int n = 0; n < 4; ++n) {
    if (entry.accept) {
      expected[n] = scaled(before.level[n], entry.factor);
      bound[n] = (target_drift(span_before, outer, true) * entry.factor + 255) / 256 +
                 target_drift(span_after, outer, true) + 1;
    } else {
      expected[n] = before.level[n];
      bound[n] =
          entry.freeze ? 0 : target_drift(after.last - before.first, outer, !entry.calibration);
    }
  }
  std::string level_fault;
  for (int n = 0; n < 4; ++n)
    if (std::abs(after.level[n] - expected[n]) > bound[n] && level_fault.empty())
      level_fault = "ST_LEVEL" + std::to_string(n);
  snprintf(text, sizeof text,
           "%s: ST_LEVEL %s before, %s after, expected %s within %s (adaptation steps over %lld "
           "cycles before the step and %lld after it)",
           name.c_str(), text_of(before.level).c_str(), text_of(after.level).c_str(),
           text_of(expected).c_str(), text_of(bound).c_str(), span_before, span_after);
  notes_.push_back(text);
  if (!level_fault.empty()) fail(std::string(text) + ", " + level_fault + " outside");

  // slice gains through IND_DATA, each slice's match against the windows between its two reads
  if (entry.slices) {
    double mean_before = 0.0;
    double mean_after = 0.0;
    double allowed = 0.0;
    std::string slice_fault;
    int largest = 0;
    const int jump = entry.accept ? c_next - c : 0;
    for (int s = 0; s < 36; ++s) {
      mean_before += before.gain[s] / 36.0;
      mean_after += after.gain[s] / 36.0;
      const long long windows = (after.slice_last[s] - before.slice_first[s]) / window + 1;
      const int limit = int(windows) * kMatchStep;
      allowed += limit / 36.0;
      const int drift = after.gain[s] - std::min(std::max(before.gain[s] + jump, 0), 1023);
      largest = std::max(largest, std::abs(drift));
      if (std::abs(drift) > limit && slice_fault.empty())
        slice_fault = "slice " + std::to_string(s) + " gain " + std::to_string(before.gain[s]) +
                      " then " + std::to_string(after.gain[s]) + ", its match moved by " +
                      std::to_string(drift) + " against at most " + std::to_string(limit);
    }
    snprintf(text, sizeof text,
             "%s: mean of the 36 slice gains through IND_DATA %.2f before and %.2f after, a move "
             "of %.2f against C' - C = %d; largest move of a slice's match %d codes, each within "
             "%d codes a calibration window between its two reads (mean allowance %.1f)",
             name.c_str(), mean_before, mean_after, mean_after - mean_before, jump, largest,
             kMatchStep, allowed);
    notes_.push_back(text);
    if (!slice_fault.empty()) fail(std::string(text) + ", " + slice_fault);
  }

  if (entry.accept) {
    if (refused) fail(name + ": GAIN_REFUSED is 1 after a write that must be accepted");
    if (after.common != c_next) {
      snprintf(text, sizeof text, "%s: ST_GAIN.COMMON %d after the write, expected (%d x %d + "
               "128) >> 8 = %d", name.c_str(), after.common, c, entry.factor, c_next);
      fail(text);
    }
    if (entry.step < 0) {
      fail(name + ": the ingress gains made no step toward C' between the command and " +
           std::to_string(kGainSettle) + " cycles after it");
      return;
    }
    const long long effect = entry.step + kAdcToSlicer;
    snprintf(text, sizeof text,
             "%s: ingress gains stepped at edge %lld, word %lld reaches the slicer at cycle %lld, "
             "%lld cycles after the command ended; %d of 36 slices off C' + match by at most %d; "
             "ingress output magnitude over %lld words after the step %.4f times that before "
             "(C'/C = %.4f); largest other move of the mean gain %+.2f, %+.2f codes",
             name.c_str(), entry.step, entry.step, effect, effect - entry.command_last,
             entry.step_off, entry.step_worst, kMagnitudeWords, entry.magnitude_ratio,
             double(c_next) / c, entry.largest_rise, -entry.largest_fall);
    notes_.push_back(text);
    if (entry.step < entry.command_first)
      fail(std::string(text) + ", the step came before the command");
    if (effect > entry.command_last + kGainEffect)
      fail(std::string(text) + ", later than " + std::to_string(kGainEffect) + " cycles");
    // a calibration update at the step edge moves a slice by one window's step at most
    if (entry.step_worst > kMatchStep || entry.step_off == 36)
      fail(std::string(text) + ", the matches did not carry over the step");
    if (std::max(entry.largest_rise, entry.largest_fall) > kMatchStep)
      fail(std::string(text) + ", a move of the gains beyond a calibration step");
    const double ratio = double(c_next) / c;
    if (entry.magnitude_ratio < 0.0 || std::fabs(entry.magnitude_ratio / ratio - 1.0) > 0.03)
      fail(std::string(text) + ", the ingress output does not scale by C'/C within 3 percent");

    // windows that hold words of both gains are discarded, and the next commit carries targets that
    // adaptation took on from the scaled ones
    const GainReadout& late = entry.late;
    if (!late.done || late.bad || late.first < entry.step + kGainLate - 8) {
      fail(name + ": the late snapshot was not read three windows after the step");
    } else {
      long long commits = 0;
      for (const auto& commit : commit_history_)
        commits += commit.first > entry.step + 1 && commit.first < late.first;
      int late_bound[4];
      std::string late_fault;
      for (int n = 0; n < 4; ++n) {
        late_bound[n] = (target_drift(span_before, outer, true) * entry.factor + 255) / 256 +
                        target_drift(late.last - entry.step, outer, true) + 1;
        if (std::abs(late.level[n] - expected[n]) > late_bound[n] && late_fault.empty())
          late_fault = "ST_LEVEL" + std::to_string(n);
      }
      snprintf(text, sizeof text,
               "%s: ST_LEVEL %s at the late snapshot of cycle %lld, after %lld commits that "
               "followed the step, expected %s within %s",
               name.c_str(), text_of(late.level).c_str(), late.first, commits,
               text_of(expected).c_str(), text_of(late_bound).c_str());
      notes_.push_back(text);
      if (!late_fault.empty()) fail(std::string(text) + ", " + late_fault + " outside");
      if (commits == 0)
        fail(std::string(text) + ", so the targets that adaptation goes on from are not checked");

      auto count = [](uint32_t value, uint32_t mask) {
        return static_cast<long long>(field_of(value, mask));
      };
      const long long adapt = count(late.discards, ARX_ST_DISCARDS_ADAPT_MASK) -
                              count(before.discards, ARX_ST_DISCARDS_ADAPT_MASK);
      const long long cal = count(late.discards, ARX_ST_DISCARDS_CAL_MASK) -
                            count(before.discards, ARX_ST_DISCARDS_CAL_MASK);
      snprintf(text, sizeof text,
               "%s: ST_DISCARDS.ADAPT rose by %lld and ST_DISCARDS.CAL by %lld between the "
               "snapshots of cycles %lld and %lld",
               name.c_str(), adapt, cal, before.first, late.first);
      notes_.push_back(text);
      if (adapt < 1 || cal < 1)
        fail(std::string(text) + ", expected at least one of each for the windows that hold "
             "words of both gains");
    }

    // words around the step
    auto around = [&entry](long long word_index) {
      return word_index >= entry.step - kAroundBefore && word_index <= entry.step + kAroundAfter;
    };
    long long wrong = 0;
    long long symbols = 0;
    for (long long word_index : error_words_) wrong += around(word_index);
    for (const auto& lane : error_lanes_) symbols += around(lane.first);
    const long long allowed = (long long)std::floor(
        options_.gain_write_ser * double((kAroundBefore + kAroundAfter + 1) * kLanes));
    snprintf(text, sizeof text,
             "%s: %lld delivered words with %lld symbol errors from %lld words before the step to "
             "%lld after (at most %lld allowed); tentative slicer of %lld words from the command "
             "to %lld after the step compared with the model, %lld differ",
             name.c_str(), wrong, symbols, kAroundBefore, kAroundAfter, allowed,
             entry.slicer_words, kSlicerAfter, entry.slicer_bad);
    notes_.push_back(text);
    if (error_lanes_.size() >= kErrorLanes)
      fail(name + ": the list of wrong symbols filled before the step, so the words around it "
           "cannot be judged");
    else if (symbols > allowed)
      fail(text);
    if (options_.check_model &&
        entry.slicer_words != entry.step + kSlicerAfter - entry.command_first + kAdcToSlicer)
      fail(std::string(text) + ", not every word from the command on was compared");
    return;
  }

  // refused: nothing moves but the calibration's own steps
  if (!refused) fail(name + ": GAIN_REFUSED is 0 after a write that must be refused");
  if (entry.step >= 0) fail(name + ": the ingress gains stepped toward C'");
  if (entry.calibration) {
    // the peak servo takes C down by at most C (128 - PEAK_TARGET) / 128, rounded, a window
    const int peak_target =
        int(field_of(shadow(ARX_CAL_GAIN_ADDR), ARX_CAL_GAIN_PEAK_TARGET_MASK));
    const int fall = (c * std::max(0, 128 - peak_target) + 127) / 128 + 1;
    const long long windows = (after.last - before.first) / window + 1;
    snprintf(text, sizeof text,
             "%s: seq_state left ADC calibration %s, largest fall of the mean ingress gain %.2f "
             "codes (servo at most %d, and %d more for the matches), ST_GAIN.COMMON %d then %d "
             "over %lld windows",
             name.c_str(),
             entry.outside_stage < 0 ? "after the watch"
                                     : ("at cycle " + std::to_string(entry.outside_stage)).c_str(),
             entry.largest_fall, fall, kMatchStep, c, after.common, windows);
    notes_.push_back(text);
    if (entry.outside_stage >= 0 && entry.outside_stage <= entry.command_last)
      fail(std::string(text) + ", the command was not made in ADC calibration");
    if (field_of(before.link, ARX_ST_LINK_STATE_MASK) != kStageCalibration ||
        field_of(after.link, ARX_ST_LINK_STATE_MASK) != kStageCalibration)
      fail(std::string(text) + ", a snapshot is outside ADC calibration");
    if (entry.largest_fall > fall + kMatchStep || after.common < c - windows * fall)
      fail(std::string(text) + ", the gain fell more than the peak servo can take it");
    return;
  }
  snprintf(text, sizeof text,
           "%s: largest move of the mean ingress gain from the command to %lld cycles after it "
           "%+.2f, %+.2f codes; tentative slicer of %lld words compared with the model, %lld "
           "differ",
           name.c_str(), kGainSettle, entry.largest_rise, -entry.largest_fall,
           entry.slicer_words, entry.slicer_bad);
  notes_.push_back(text);
  if (options_.check_model && entry.slicer_words == 0)
    fail(std::string(text) + ", so the data after the write is not checked");
  if (after.common != c) fail(name + ": ST_GAIN.COMMON changed from " + std::to_string(c) +
                              " to " + std::to_string(after.common));
  if (std::max(entry.largest_rise, entry.largest_fall) > kMatchStep)
    fail(std::string(text) + ", beyond a calibration step");
}

}  // namespace arx
