#include <algorithm>
#include <cstdio>
#include <memory>

#include "Varx_top.h"
#include "arx_rx_regs.h"
#include "link.h"
#include "verilated.h"

namespace arx {

namespace {

// a commit edge is sampled one drain after the write that caused it at the latest
constexpr long long kCommitSlot = kTableDrain + 1;
// a freeze is checked from two slots after its commit, so that an update already in flight lands
constexpr long long kFreezeSettle = 2 * kCommitSlot;
constexpr const char* kGroupNames[3] = {"taps", "targets", "rho"};

std::string groups_text(int groups) {
  std::string text;
  for (int g = 0; g < 3; ++g)
    if ((groups >> g) & 1) text += (text.empty() ? "" : "+") + std::string(kGroupNames[g]);
  return text.empty() ? "none" : text;
}

std::string values_text(const Observed& seen) {
  std::string text = "taps";
  for (int i = 0; i < 16; ++i) text += " " + std::to_string(seen.coef[i]);
  text += ", targets";
  for (int j = 0; j < 4; ++j) text += " " + std::to_string(seen.level[j]);
  return text + ", rho " + std::to_string(seen.rho);
}

bool group_equal(const Observed& a, const Observed& b, int group) {
  if (group == 1) return std::equal(a.coef, a.coef + 16, b.coef);
  if (group == 2) return std::equal(a.level, a.level + 4, b.level);
  return a.rho == b.rho;
}

bool groups_equal(const Observed& a, const Observed& b, int groups) {
  for (int g = 0; g < 3; ++g)
    if (((groups >> g) & 1) && !group_equal(a, b, 1 << g)) return false;
  return true;
}

}  // namespace

void Link::resolve_stimuli(long long lock) {
  stimulus_random_.seed(options_.seed * 0x2545f4914f6cdd1dull + 7);
  stimuli_ = options_.stimuli;
  for (Stimulus& event : stimuli_) event.at += lock;
  std::stable_sort(stimuli_.begin(), stimuli_.end(),
                   [](const Stimulus& a, const Stimulus& b) { return a.at < b.at; });
  stimulus_next_ = 0;
}

bool Link::stimuli_done() const {
  if (stimulus_next_ < stimuli_.size()) return false;
  for (const Burst& burst : bursts_)
    if (cycle_ <= burst.first + burst.length + kAdcToData) return false;
  return true;
}

void Link::run_stimuli() {
  if (!events_resolved_) return;
  while (stimulus_next_ < stimuli_.size() && stimuli_[stimulus_next_].at <= cycle_)
    stimulus(stimuli_[stimulus_next_++]);
}

// events not yet in INT_STATUS when a domain is reset may be lost, so they stop being required
void Link::excuse_events() {
  for (Event& event : events_)
    if (!event.raised && !event.handled) event.optional = true;
}

void Link::stimulus(const Stimulus& event) {
  const std::string& kind = event.kind;
  auto skip = [this, &kind](const std::string& why) {
    ++stimuli_skipped_[kind];
    notes_.push_back(kind + " at cycle " + std::to_string(cycle_) + " not applied: " + why);
  };

  if (kind == "sigloss") {
    if (sigloss_at_ >= 0 && cycle_ <= sigloss_at_ + options_.sigloss_len) {
      skip("sig_det is already low");
      return;
    }
    sigloss_at_ = cycle_;
    options_.sigloss_len = event.length;
    windows_.push_back({cycle_, cycle_ + event.length + kSigLossValidBound, cycle_ + event.length,
                        "signal loss"});
  } else if (kind == "sat") {
    // the ADC word of the next edge is the first at the rails
    const long long first = cycle_ + 1;
    bursts_.push_back({first, event.length});
    windows_.push_back({first, first + event.length + kSatRelockWindow, first, "saturation burst"});
    add_event(ARX_INT_STATUS_SATURATION_MASK, "saturation burst", 8.0);
  } else if (kind == "reset-rx") {
    if (!top_->rx_rst_n) {
      skip("rx_rst_n is already low");
      return;
    }
    excuse_events();
    close_group_windows(cycle_, "rx_rst_n");
    start_rx_reset();
  } else if (kind == "reset-p") {
    if (!presetn_ || p_reset_low_ == 1 || p_reset_release_ >= 0) {
      skip("presetn is already low");
      return;
    }
    excuse_events();
    close_group_windows(cycle_, "presetn");
    p_reset_low_ = 1;
    // the commit after the reset sends FREEZE and FORCE back to 0
    freeze_mask_ = 0;
    force_mask_ = 0;
    ++adapt_epoch_;
  } else if (kind == "commit") {
    random_commit(event.mask);
  } else if (kind == "freeze") {
    adapt_groups_step(event.mask & ~force_mask_, force_mask_);
  } else if (kind == "force") {
    const int groups = event.mask & ~freeze_mask_;
    if (force_mask_) {
      skip("a force is already held");
      return;
    }
    if (!groups) {
      skip("every group it names is frozen");
      return;
    }
    force_groups(groups, event.length);
  } else if (kind == "snapshot") {
    random_snapshot(event.mask);
  } else {
    fail("unknown scenario event " + kind);
    return;
  }
  ++stimuli_fired_[kind];
}

// legal values that leave the delivered data as it is, so every check stays meaningful
uint32_t Link::random_value(const Register& entry, uint32_t value) {
  auto draw = [this](uint32_t low, uint32_t high) {
    return low + uint32_t(stimulus_random_() % (uint64_t(high) - low + 1));
  };
  auto widen = [&draw](uint32_t value, uint32_t mask, uint32_t reset) {
    return with_field(value, mask, draw(reset, std::min(0xffffu, 2 * reset)));
  };
  auto sorted_bytes = [&draw](uint32_t value, const uint32_t* masks) {
    uint32_t bytes[3] = {draw(0, 255), draw(0, 255), draw(0, 255)};
    std::sort(bytes, bytes + 3);
    for (int i = 0; i < 3; ++i) value = with_field(value, masks[i], bytes[i]);
    return value;
  };
  const uint32_t address = entry.address;

  // reliability thresholds reach m_rx_rel, which the model compares from the commit on
  if (address == ARX_REL_THR_ADDR && !options_.check_model) {
    const uint32_t masks[3] = {ARX_REL_THR_THR0_MASK, ARX_REL_THR_THR1_MASK,
                               ARX_REL_THR_THR2_MASK};
    return sorted_bytes(value, masks);
  }
  if (address == ARX_SREL_THR_ADDR && !options_.check_model) {
    const uint32_t masks[3] = {ARX_SREL_THR_THR0_MASK, ARX_SREL_THR_THR1_MASK,
                               ARX_SREL_THR_THR2_MASK};
    return sorted_bytes(value, masks);
  }
  if (address == ARX_SEQ_TIMEOUT0_ADDR) {
    value = widen(value, ARX_SEQ_TIMEOUT0_CAL_MASK, ARX_SEQ_TIMEOUT0_CAL_RST);
    return widen(value, ARX_SEQ_TIMEOUT0_FACQ_MASK, ARX_SEQ_TIMEOUT0_FACQ_RST);
  }
  if (address == ARX_SEQ_TIMEOUT1_ADDR) {
    value = widen(value, ARX_SEQ_TIMEOUT1_PLOCK_MASK, ARX_SEQ_TIMEOUT1_PLOCK_RST);
    return widen(value, ARX_SEQ_TIMEOUT1_ADAPT_MASK, ARX_SEQ_TIMEOUT1_ADAPT_RST);
  }
  if (address == ARX_SEQ_TIMEOUT2_ADDR)
    return widen(value, ARX_SEQ_TIMEOUT2_DET_MASK, ARX_SEQ_TIMEOUT2_DET_RST);
  if (address == ARX_ADAPT_SHIFT0_ADDR) {
    value = with_field(value, ARX_ADAPT_SHIFT0_TAP_TRK_MASK,
                       draw(ARX_ADAPT_SHIFT0_TAP_TRK_RST, ARX_ADAPT_SHIFT0_TAP_TRK_RST + 2));
    return with_field(value, ARX_ADAPT_SHIFT0_LEVEL_TRK_MASK,
                      draw(ARX_ADAPT_SHIFT0_LEVEL_TRK_RST, ARX_ADAPT_SHIFT0_LEVEL_TRK_RST + 2));
  }
  if (address == ARX_ADAPT_SHIFT1_ADDR)
    return with_field(value, ARX_ADAPT_SHIFT1_RHO_TRK_MASK,
                      draw(ARX_ADAPT_SHIFT1_RHO_TRK_RST, ARX_ADAPT_SHIFT1_RHO_TRK_RST + 2));
  if (address == ARX_ADAPT_CTRL_ADDR) {
    value = with_field(value, ARX_ADAPT_CTRL_FREEZE_MASK, uint32_t(freeze_mask_));
    return with_field(value, ARX_ADAPT_CTRL_FORCE_MASK, uint32_t(force_mask_));
  }
  // the force set is not in force while no FORCE bit is set
  if (entry.set == int(ARX_SET_FORCE) && !force_mask_) {
    if (address == ARX_FORCE_RHO_ADDR) return with_field(0, ARX_FORCE_RHO_VALUE_MASK, draw(0, 127));
    return draw(0, 0xffffffffu) & entry.mask;
  }
  if (address == ARX_CAL_SKEW_ADDR) return with_field(value, ARX_CAL_SKEW_INTERVAL_MASK, draw(1, 3));
  if (address == ARX_MON_THR_ADDR) {
    value = with_field(value, ARX_MON_THR_PE_THR_MASK, draw(0, 255));
    const bool saturation = options_.irq_enable & ARX_INT_STATUS_SATURATION_MASK;
    return with_field(value, ARX_MON_THR_SAT_THR_MASK,
                      saturation ? draw(8, uint32_t(kLanes - 1)) : draw(0, 511));
  }
  if (address == ARX_MON_CTRL_ADDR) return with_field(value, ARX_MON_CTRL_SNR_WINDOW_MASK, draw(8, 24));
  return value;
}

// writes of every register of the named sets, then one COMMIT of them all
void Link::random_commit(int sets) {
  // the writes after a presetn may still be queued, so the options are applied again here
  std::map<uint32_t, uint32_t> values = shadow_;
  apply_options(&values);
  for (const Register& entry : registers()) {
    if (entry.set < 0 || !((sets >> entry.set) & 1)) continue;
    // a held force keeps its values, which may still be on their way to the shadow registers
    if (entry.set == int(ARX_SET_FORCE) && force_mask_) continue;
    write(entry.address, random_value(entry, values[entry.address]), entry.name + " in traffic");
  }
  ++random_commits_;
  write(ARX_COMMIT_ADDR, uint32_t(sets) & ARX_COMMIT_SETS_MASK,
        "COMMIT of sets " + std::to_string(sets) + " in traffic");
}

void Link::write_adapt_control(const std::string& label,
                               std::function<void(const Response&)> done) {
  uint32_t value = with_field(shadow(ARX_ADAPT_CTRL_ADDR), ARX_ADAPT_CTRL_FREEZE_MASK,
                              uint32_t(freeze_mask_));
  value = with_field(value, ARX_ADAPT_CTRL_FORCE_MASK, uint32_t(force_mask_));
  write(ARX_ADAPT_CTRL_ADDR, value, "ADAPT_CTRL " + label);
  write(ARX_COMMIT_ADDR, (1u << ARX_SET_ADAPT) | (force_mask_ ? 1u << ARX_SET_FORCE : 0u),
        "COMMIT " + label, std::move(done));
}

// a change of FREEZE, with its window opened once the commit has been taken
void Link::adapt_groups_step(int freeze, int force) {
  freeze_mask_ = freeze;
  force_mask_ = force;
  const long long epoch = adapt_epoch_;
  write_adapt_control("freeze " + groups_text(freeze),
                      [this, freeze, epoch](const Response& response) {
                        if (response.abandoned || epoch != adapt_epoch_) return;
                        close_group_windows(response.first_cycle, "a change of FREEZE");
                        if (response.error || !freeze) return;
                        GroupWindow window;
                        window.groups = freeze;
                        window.write_first = response.first_cycle;
                        window.from = response.last_cycle;
                        group_windows_.push_back(window);
                      });
}

// forced values near those in force, held for a while and then released
void Link::force_groups(int groups, long long hold) {
  const Observed forced = write_force_values(held_);

  force_mask_ = groups;
  const long long epoch = adapt_epoch_;
  write_adapt_control("force " + groups_text(groups), [this, groups, forced, epoch,
                                                       hold](const Response& response) {
    if (epoch != adapt_epoch_) return;
    // A presetn pulse that drops these writes leaves no force in the block and no release to
    // come, so the force is dropped here too. Later commits would otherwise set it again for good.
    if (response.abandoned) {
      force_mask_ = 0;
      return;
    }
    if (!response.error) {
      GroupWindow window;
      window.force = true;
      window.groups = groups;
      window.write_first = response.first_cycle;
      window.from = response.last_cycle;
      window.value = forced;
      group_windows_.push_back(window);
    }
    schedule(response.last_cycle + hold, [this, epoch]() {
      if (epoch != adapt_epoch_) return;
      force_mask_ = 0;
      write_adapt_control("force released", [this, epoch](const Response& released) {
        if (released.abandoned || epoch != adapt_epoch_) return;
        for (GroupWindow& window : group_windows_)
          if (window.force && window.to < 0) {
            window.to = released.first_cycle;
            window.closed_by = "the release";
          }
      });
    });
  });
}

void Link::close_group_windows(long long cycle, const std::string& reason) {
  for (GroupWindow& window : group_windows_)
    if (window.to < 0) {
      window.to = cycle;
      window.closed_by = reason;
    }
}

// a snapshot checked against the testbench, then one indirect read
void Link::random_snapshot(int space) {
  auto status = std::make_shared<Status>();
  auto good = std::make_shared<bool>(true);
  const long long rx_resets = rx_resets_driven_;
  const long long p_resets = p_resets_;
  auto take = [good](const Response& response) {
    if (response.error || response.abandoned) *good = false;
    return response.data;
  };
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot in traffic",
        [status, take](const Response& response) {
          take(response);
          status->first_cycle = response.first_cycle;
          status->last_cycle = response.last_cycle;
        });
  read(ARX_ST_LINK_ADDR, "ST_LINK",
       [status, take](const Response& response) { status->link = take(response); });
  read(ARX_ST_RHO_ADDR, "ST_RHO",
       [status, take](const Response& response) { status->rho = take(response); });
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    read(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL",
         [status, take, n](const Response& response) { status->level[n] = take(response); });
  for (unsigned n = 0; n < ARX_ST_TAP_COUNT; ++n)
    read(ARX_ST_TAP_ADDR(n), "ST_TAP",
         [status, take, n](const Response& response) { status->tap[n] = take(response); });
  read(ARX_CNT_WORDS_ADDR, "CNT_WORDS",
       [status, take](const Response& response) { status->words = take(response); });
  read(ARX_CNT_SAT_ADDR, "CNT_SAT",
       [status, take](const Response& response) { status->saturated = take(response); });
  read(ARX_CNT_DISAGREE_ADDR, "CNT_DISAGREE",
       [status, take](const Response& response) { status->disagree = take(response); });
  read(ARX_CNT_PSEUDO_ERR_ADDR, "CNT_PSEUDO_ERR",
       [status, take](const Response& response) { status->pseudo_errors = take(response); });
  read(ARX_CNT_PRBS_ERR_ADDR, "CNT_PRBS_ERR", [=](const Response& response) {
    status->prbs_errors = take(response);
    // valid from before the snapshot to now, and no reset in between
    const bool steady = *good && valid_ && last_valid_rise_ < status->first_cycle - 2 &&
                        rx_resets == rx_resets_driven_ && p_resets == p_resets_;
    if (!steady) {
      ++snapshots_skipped_;
      return;
    }
    ++snapshots_checked_;
    const long long compared = mon_snapshots_checked_;
    check_status(status.get(), false);
    if (mon_snapshots_checked_ > compared) ++mon_snapshots_traffic_;
  });

  // spaces 0 to 2 hold one word per slice, 4 to 7 the histogram bins, and 3 is refused
  const uint32_t index = uint32_t(stimulus_random_() % (space <= 2 ? 40 : 256));
  const uint32_t address = with_field(with_field(0, ARX_IND_ADDR_SPACE_MASK, uint32_t(space)),
                                      ARX_IND_ADDR_INDEX_MASK, index);
  write(ARX_IND_ADDR_ADDR, address, "IND_ADDR in traffic");
  read(ARX_IND_DATA_ADDR, "IND_DATA in traffic", [this, space, index](const Response& response) {
    if (response.error || response.abandoned || space != 2) return;
    const int trim = int(int32_t(response.data));
    bool seen = false;
    for (long long c = response.first_cycle - 2; c <= response.last_cycle; ++c)
      seen |= trims_[size_t(c + kPiLatency) % trims_.size()][index] == trim;
    ++indirect_checked_;
    if (!seen)
      fail("IND_DATA trim of slice " + std::to_string(index) + " is " + std::to_string(trim) +
           ", m_skew_trim held " + std::to_string(seen_.trim[index]));
  });
}

// freezes keep their groups, forces put their values into every commit while held
void Link::check_group_windows() {
  for (const GroupWindow& window : group_windows_) {
    const long long to = window.to < 0 ? cycle_ : window.to;
    const std::string what = std::string(window.force ? "force of " : "freeze of ") +
                             groups_text(window.groups) + " written from cycle " +
                             std::to_string(window.write_first) + " to " +
                             std::to_string(window.from) + ", held to cycle " +
                             std::to_string(to) +
                             (window.closed_by.empty() ? "" : " (" + window.closed_by + ")");
    if (!window.force) {
      const long long start = window.from + kFreezeSettle;
      if (to <= start) {
        notes_.push_back(what + ": too short to check");
        continue;
      }
      // an rx_rst_n returns the groups to their reset values without a commit, so the first
      // commit of the window is the reference
      const std::pair<long long, Observed>* reference = nullptr;
      long long compared = 0;
      for (const auto& entry : commit_history_) {
        if (entry.first <= start) continue;
        if (entry.first > to) break;
        if (!reference) {
          reference = &entry;
          continue;
        }
        ++compared;
        if (!groups_equal(entry.second, reference->second, window.groups)) {
          fail(what + ": the commit at edge " + std::to_string(entry.first) +
               " changed a frozen group from the commit at edge " +
               std::to_string(reference->first) + " (" + values_text(reference->second) +
               " to " + values_text(entry.second) + ")");
          break;
        }
      }
      ++freezes_checked_;
      notes_.push_back(what + ": " + std::to_string(compared) + " commits kept the frozen groups");
      continue;
    }

    size_t first = commit_history_.size();
    for (size_t n = 0; n < commit_history_.size(); ++n) {
      const auto& entry = commit_history_[n];
      if (entry.first < window.write_first || entry.first > to) continue;
      if (groups_equal(entry.second, window.value, window.groups)) {
        first = n;
        break;
      }
    }
    if (first == commit_history_.size()) {
      if (to > window.from + kCommitSlot + 2) fail(what + ": no commit carried the forced values");
      else notes_.push_back(what + ": ended before its commit slot");
      continue;
    }
    const long long edge = commit_history_[first].first;
    if (edge > window.from + kCommitSlot)
      fail(what + ": the forced values were first committed at edge " + std::to_string(edge) +
           ", later than one drain after the write");
    long long held = 0;
    for (size_t n = first + 1; n < commit_history_.size(); ++n) {
      const auto& entry = commit_history_[n];
      if (entry.first > to) break;
      ++held;
      if (!groups_equal(entry.second, window.value, window.groups)) {
        fail(what + ": the commit at edge " + std::to_string(entry.first) +
             " lost the forced values while the force was held (" + values_text(entry.second) +
             ", forced " + values_text(window.value) + ")");
        break;
      }
    }
    ++forces_checked_;
    notes_.push_back(what + ": forced values committed at edge " + std::to_string(edge) +
                     " and kept by " + std::to_string(held) + " commits after it");
  }
}

}  // namespace arx
