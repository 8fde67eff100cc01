#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "Varx_top.h"
#include "arx_rx_regs.h"
#include "link.h"

namespace arx {

namespace {

// a switch is complete two words after its commit or the transmitter's switch, whichever is later,
// and the next round starts after a pause of this many cycles
constexpr long long kSwitchTail = 2;
constexpr long long kSwitchPause = 400;
// the transmitter switches at a word not yet generated, this many cycles ahead of the commit
constexpr long long kTransmitLead = 8;
constexpr long long kPrbsOrderLead = 1;
constexpr int kSwitchKinds = 3;
constexpr int kSwitchesPerKind = 2;
const char* const kSwitchNames[kSwitchKinds] = {"BIT_SWAP", "PRECODE", "PRECODE and BIT_SWAP"};

template <std::size_t N>
uint32_t lane_bits(const VlWide<N>& value, int lane) {
  const int lsb = 2 * lane;
  return (value[lsb / 32] >> (lsb % 32)) & 3u;
}

}  // namespace

Link::DataSwitch* Link::open_switch() {
  if (switches_.empty() || switches_.back().resolved) return nullptr;
  return &switches_.back();
}

bool Link::precode_at(long long symbol) const {
  bool precode = options_.precode;
  for (const auto& change : transmit_precode_)
    if (symbol >= change.first) precode = change.second;
  return precode;
}

// m_rx_data of symbol index under a mapping, from the line symbols as sent
int Link::decoded(long long index, const Mapping& mapping) {
  const int line = symbol(index).planned;
  const int level = mapping.precode ? (line + symbol(index - 1).planned) & 3 : line;
  const int code = Decoder::gray(level);
  return mapping.bit_swap ? ((code & 1) << 1) | (code >> 1) : code;
}

// wrong lanes of the delivered word under the old and the new mapping, and the lanes whose
// value under the better one differs from the transmitted data
Link::WordFit Link::fit_word(const DataSwitch& change) {
  WordFit fit;
  fit.cycle = cycle_;
  const WordInfo& data_word = word(cycle_ - kAdcToData);
  for (int lane = 0; lane < kLanes; ++lane) {
    const long long index = data_word.first_sample + lane - 4 + alignment_;
    const int seen = int(lane_bits(top_->m_rx_data, lane));
    fit.wrong_old += seen != decoded(index, change.from);
    fit.wrong_new += seen != decoded(index, change.to);
  }
  const Mapping& better = fit.wrong_new < fit.wrong_old ? change.to : change.from;
  for (int lane = 0; lane < kLanes; ++lane) {
    const long long index = data_word.first_sample + lane - 4 + alignment_;
    const int data = symbol(index).data;
    const int sent = better.bit_swap ? ((data & 1) << 1) | (data >> 1) : data;
    fit.off_stream += decoded(index, better) != sent;
  }
  return fit;
}

// a delivered word inside an open switch is kept for the switch check, and counted when the
// switch is resolved
bool Link::switch_word(bool counted) {
  DataSwitch* change = open_switch();
  if (!change || change->from_cycle < 0 || cycle_ < change->from_cycle) return false;
  WordFit fit = fit_word(*change);
  fit.counted = counted;
  change->words.push_back(fit);
  if (change->last >= 0 &&
      cycle_ >= std::max(change->last + 1, change->transmit_cycle) + kSwitchTail)
    resolve_switch(change);
  return true;
}

// every word before the switch word fits the old mapping and every word from it on the new one,
// and the switch word is delivered at N + 1 for a commit edge N inside the COMMIT transfer
void Link::resolve_switch(DataSwitch* change) {
  change->resolved = true;
  const auto& words = change->words;
  const size_t count = words.size();
  std::vector<size_t> splits;
  for (size_t split = 0; split <= count; ++split) {
    bool fits = true;
    for (size_t n = 0; n < count && fits; ++n)
      fits = n < split ? words[n].wrong_old == 0 : words[n].wrong_new == 0;
    if (fits) splits.push_back(split);
  }

  const long long low = change->first + 2;
  const long long high = change->last + 1;
  char text[400];
  std::string trace;
  for (const WordFit& fit : words)
    trace += " " + std::to_string(fit.cycle) + ":" + std::to_string(fit.wrong_old) + "/" +
             std::to_string(fit.wrong_new);
  const std::string name = kSwitchNames[change->kind];
  if (splits.empty()) {
    fail("COMMIT of " + name + " from cycle " + std::to_string(change->first) + " to " +
         std::to_string(change->last) +
         ": the delivered words do not switch once from the old mapping to the new "
         "(cycle:wrong lanes old/new" + trace + ")");
  } else {
    const long long earliest = splits.front() < count ? words[splits.front()].cycle : -1;
    const long long latest = splits.back() < count ? words[splits.back()].cycle : -1;
    change->word = earliest;
    snprintf(text, sizeof text,
             "COMMIT of %s from cycle %lld to %lld: first word of the new mapping delivered at "
             "cycle %lld%s, bound %lld to %lld",
             name.c_str(), change->first, change->last, earliest,
             splits.size() > 1 ? (" (words fitting both up to " + std::to_string(latest) + ")").c_str()
                               : "",
             low, high);
    notes_.push_back(text);
    if (earliest < 0 || latest < 0 || earliest < low || latest > high)
      fail(std::string(text) + ", outside the bound (cycle:wrong lanes old/new" + trace + ")");
    if (earliest >= 0) switch_lead_ = earliest - change->first;
  }

  // the words between the transmitter's switch and the receiver's differ from the data sent
  long long off_words = 0;
  long long off_symbols = 0;
  for (const WordFit& fit : words) {
    off_words += fit.off_stream > 0;
    off_symbols += fit.off_stream;
  }
  if (change->transmit_symbol >= 0) {
    snprintf(text, sizeof text,
             "transmitter precoder switched at symbol %lld, delivered at cycle %lld: %lld words "
             "(%lld symbols) between the two switches decoded from the line symbols",
             change->transmit_symbol, change->transmit_cycle, off_words, off_symbols);
    notes_.push_back(text);
    const long long span = change->word >= 0 ? std::abs(change->word - change->transmit_cycle) + 1
                                             : 0;
    if (off_words > span) fail(std::string(text) + ", more than the " + std::to_string(span) +
                               " words between them");
  } else if (off_symbols) {
    fail("COMMIT of " + name + ": " + std::to_string(off_symbols) +
         " delivered symbols differ from the data sent without a precoder change");
  }

  if (change->word >= 0) replay_prbs(change);

  // symbols of the switch, each against the mapping of its word
  const size_t split = splits.empty() ? count : splits.front();
  for (size_t n = 0; n < count; ++n) {
    if (!words[n].counted) continue;
    const int wrong = n < split ? words[n].wrong_old : words[n].wrong_new;
    counters_.symbols += kLanes;
    counters_.bits += 2 * kLanes;
    counters_.symbol_errors += wrong;
    counters_.bit_errors += wrong;
  }
  schedule(cycle_ + kSwitchPause, [this]() { commit_data_round(); });
}

// The checker runs again over the words of a switch. It takes a word in the bit order in force
// after the edge that delivers it, so the last word of the old order is read in the new one.
void Link::replay_prbs(DataSwitch* change) {
  const size_t count = change->prbs_lanes.size();
  if (change->prbs_entry < 0 || size_t(change->prbs_entry) + count != prbs_words_.size()) {
    fail("the PRBS words of a switch do not follow on from the checker's state before it");
    return;
  }
  prbs_history_ = change->prbs_history;
  prbs_locked_ = change->prbs_locked;
  prbs_clean_ = change->prbs_clean;
  prbs_dirty_ = change->prbs_dirty;
  prbs_count_ = change->prbs_count;
  prbs_flags_ = change->prbs_flags;
  prbs_flags_total_ = change->prbs_flags_total;
  for (size_t n = 0; n < count; ++n) {
    const bool locked_before = prbs_locked_;
    const bool late = change->prbs_cycles[n] >= change->word - kPrbsOrderLead;
    prbs_step(change->prbs_lanes[n], late ? change->to.bit_swap : change->from.bit_swap);
    ++prbs_count_;
    PrbsWord& entry = prbs_words_[size_t(change->prbs_entry) + n];
    entry.flags = prbs_flags_;
    entry.locked = prbs_locked_;
    entry.locked_before = locked_before;
  }
}

// the cycle at which a transfer queued at cycle queued on an idle bus enters its access phase, the
// second pclk rise after it
long long Link::access_cycle_for(long long queued) const {
  const double period = 2.0 * rx_half_;
  const double rise = rx_level_ ? rx_next_ - rx_half_ : rx_next_ - 2.0 * rx_half_;
  const double at = rise + double(queued - cycle_) * period;
  double pclk_rise = p_level_ ? p_next_ + p_half_ : p_next_;
  while (pclk_rise <= at) pclk_rise += 2.0 * p_half_;
  return cycle_ + (long long)std::floor((pclk_rise + 2.0 * p_half_ - rise) / period);
}

// rounds of BIT_SWAP alone, PRECODE alone and both, each committed alone in traffic. A PRECODE
// change switches the transmitter's precoder at lane 0 of a word not yet generated, the word that
// the last switch predicts from the access phase of the COMMIT, so that both switch together.
void Link::commit_data_round() {
  if (counters_.symbols >= options_.symbols || hung_ || late_) {
    traffic_running_ = false;
    return;
  }
  if (model_) {
    fail("--commit-data changes the mapping at a word that only the data shows, which the model "
         "cannot take, so it runs without --check-model");
    return;
  }
  traffic_running_ = true;
  const int kind = int(data_rounds_ % kSwitchKinds);
  ++data_rounds_;
  uint32_t ctrl = shadow(ARX_CTRL_ADDR);
  if (kind != 1) ctrl ^= ARX_CTRL_BIT_SWAP_MASK;
  if (kind != 0) ctrl ^= ARX_CTRL_PRECODE_MASK;
  write(ARX_CTRL_ADDR, ctrl, std::string("CTRL with ") + kSwitchNames[kind] + " toggled",
        [this, kind](const Response& response) {
          if (response.error) {
            fail("the CTRL write of a data round completed with pslverr");
            return;
          }
          DataSwitch change;
          change.kind = kind;
          change.from = {in_force_.precode, in_force_.bit_swap};
          const InForce next = in_force_from_shadow();
          change.to = {next.precode, next.bit_swap};
          if (kind == 0) {
            switches_.push_back(change);
            commit_data_set();
            return;
          }
          const long long queued = cycle_ + kAdcToData + kTransmitLead;
          long long delivered = access_cycle_for(queued) + switch_lead_;
          long long first = (delivered - kAdcToData) * kLanes - 4 + alignment_;
          while (first <= generated_ + kLanes) {
            ++delivered;
            first += kLanes;
          }
          change.transmit_symbol = first;
          change.transmit_cycle = delivered;
          change.from_cycle = delivered - 1;
          transmit_precode_.push_back({first, change.to.precode});
          switches_.push_back(change);
          schedule(queued, [this]() { commit_data_set(); });
        });
}

void Link::commit_data_set() {
  Transfer transfer;
  transfer.write = true;
  transfer.address = ARX_COMMIT_ADDR;
  transfer.data = 1u << ARX_SET_CTRL;
  transfer.label = std::string("COMMIT of ") + kSwitchNames[switches_.back().kind] + " alone in traffic";
  transfer.access = [this]() {
    DataSwitch& change = switches_.back();
    change.first = cycle_;
    if (change.from_cycle < 0 || change.from_cycle > cycle_ + 1) change.from_cycle = cycle_ + 1;
  };
  transfer.done = [this](const Response& response) {
    if (response.error) fail("a COMMIT of the control set in traffic completed with pslverr");
    switches_.back().last = response.last_cycle;
  };
  enqueue(std::move(transfer));
}

void Link::check_switches() {
  if (!options_.commit_data.set) return;
  int resolved[kSwitchKinds] = {};
  for (const DataSwitch& change : switches_) {
    if (!change.resolved) fail(std::string("a COMMIT of ") + kSwitchNames[change.kind] +
                               " was not resolved before the end of the run");
    else ++resolved[change.kind];
  }
  for (int kind = 0; kind < kSwitchKinds; ++kind)
    if (resolved[kind] < kSwitchesPerKind)
      fail(std::to_string(resolved[kind]) + " commits of " + kSwitchNames[kind] +
           " in traffic, at least " + std::to_string(kSwitchesPerKind) + " required");
}

}  // namespace arx
