#include <algorithm>
#include <array>
#include <memory>
#include <vector>

#include "Varx_retime.h"
#include "arx_model.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kYW = 10;
constexpr int kSymW = 2;
constexpr int kTedW = 18;
constexpr int kLevelW = 10;
constexpr int kRecipW = 8;
constexpr int kRecipFrac = 6;
constexpr int kWeights = arx::kSlopeWeights;
constexpr int kWeightW = 8;

// seven weights from 288 lanes on, as arx_top sets SLOPE_REACH, and one more stage for them
constexpr bool kWide = arx::slope_wide(kLanes);

// edges after the sample edge at which the decisions, the detector sum and the result appear
constexpr int kDecDelay = 2;
constexpr int kTedDelay = 3;
constexpr int kOutDelay = kWide ? 8 : 7;
// the weights of a word are those presented with the detector sum of the word after it
constexpr int kWeightDelay = kTedDelay + 1;
// edges before the sample edge at which the ingress flags of a word appear (SAT_LATENCY)
constexpr int kSatLead = 2;

// the targets of a word are read four edges after its sample edge, so a bank is reloaded no earlier
// than five edges after the commit that retired it
constexpr int kCommitGap = 5;

using Targets = std::array<int16_t, 4>;
using Weights = std::array<int8_t, kWeights>;

const Targets kRails{-512, -171, 171, 511};

struct Config {
  bool enable = true;
  int gain = 0;
  int shift = 15;
  int serial = 0;
};

// phases at the largest estimate and slope, where every entry and the sum clamp
struct Steep {
  int first = 0;
  int last = 0;
  int symbol = 0;
  int sign = 1;
  Weights weights{};
};

Weights draw_weights(bench::Random& random) {
  Weights weights{};
  const int pick = random.range(0, 4);
  const Weights derivative{-21, 32, -64, 0, 64, -32, 21};
  const Weights neighbours{0, 0, -64, 0, 64, 0, 0};
  if (pick == 0) return derivative;
  if (pick == 1) return neighbours;
  for (auto& w : weights)
    w = int8_t(pick == 2 ? (random.chance(0.5) ? 127 : -128) : random.range(-128, 127));
  return weights;
}

// the entry of a weight before its clamp, to tell a clamped entry from one at the limit
bool entry_clamped(int timing, int weight, int level) {
  const int64_t entry = arx::shift_right(int64_t(timing) * weight * level + 2048, 12);
  return entry > 511 || entry < -512;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_retime", kLanes, options.seed};
  auto dut = std::make_unique<Varx_retime>(context.get());
  bench::Random random(options.seed);
  bench::Random weight_random(options.seed ^ 0x5bd1e995u);

  const int cycles = options.cycles;
  const int span = cycles + kOutDelay + 2;
  const std::vector<bool> rst_n = bench::reset_pattern(random, cycles, span);

  // steep phases of 40 edges, every 400 to 900 edges
  std::vector<int> steep_phase(span, -1);
  std::vector<Steep> steeps;
  for (int first = 200; first + 40 < span; first += weight_random.range(400, 900)) {
    Steep steep;
    steep.first = first;
    steep.last = first + 39;
    steep.symbol = weight_random.chance(0.5) ? 3 : 0;
    steep.sign = weight_random.chance(0.5) ? 1 : -1;
    steep.weights.fill(int8_t(weight_random.chance(0.5) ? 127 : -128));
    for (int t = steep.first; t <= steep.last; ++t) steep_phase[t] = int(steeps.size());
    steeps.push_back(steep);
  }

  // configuration held for long phases, since the edge at which a change applies is not specified
  // the reset gain round(133 x 144 / LANES) does not fit cfg_gain below 19 lanes
  const int default_gain = std::min(1023, int(arx::Settings::defaults(kLanes).retime_gain));
  std::vector<Config> config(span);
  Config current;
  current.gain = default_gain;
  int changes = 0;
  for (int t = 0; t < span; ++t) {
    const bool steep = steep_phase[t] >= 0;
    const bool edge = t > 0 && steep != (steep_phase[t - 1] >= 0);
    if (t > 0 && (edge || (!steep && random.chance(1.0 / 150)))) {
      current.enable = random.chance(0.85);
      const int pick = random.range(0, 3);
      current.gain = pick == 0 ? 1023 : pick == 1 ? default_gain : random.range(0, 1023);
      current.shift = random.chance(0.2) ? random.range(0, 31) : random.range(10, 20);
      current.serial = ++changes;
    }
    config[t] = current;
    if (steep) config[t] = Config{true, 1023, 0, current.serial};
  }

  // weights redrawn with probability 0, 0.05, 0.3 or 1 per edge, in phases of 20 to 300 edges
  std::vector<Weights> weights(span);
  Weights weight = draw_weights(weight_random);
  double weight_rate = 0.0;
  for (int t = 0, phase_end = 0; t < span; ++t) {
    if (t >= phase_end) {
      const double rates[4] = {0.0, 0.05, 0.3, 1.0};
      weight_rate = rates[weight_random.range(0, 3)];
      phase_end = t + weight_random.range(20, 300);
    }
    if (weight_random.chance(weight_rate)) weight = draw_weights(weight_random);
    weights[t] = steep_phase[t] >= 0 ? steeps[size_t(steep_phase[t])].weights : weight;
  }

  // two banks of targets, a commit loads the spare bank and the words after it take the new version
  // a steep phase loads the rails into the spare bank once the commit gap allows
  std::vector<std::array<Targets, 2>> banks(span);
  std::vector<std::array<int, 2>> recips(span);
  std::vector<int> versions(span, 0);
  std::array<Targets, 2> bank;
  std::array<int, 2> recip{63, 63};
  bank[0] = bank[1] = Targets{-96, -32, 32, 96};
  int version = 0, last_commit = -kCommitGap, commits = 0, loaded_steep = -1;
  for (int t = 0; t < span; ++t) {
    versions[t] = version;
    const int steep = steep_phase[t];
    if (steep >= 0 && loaded_steep != steep && t - last_commit >= kCommitGap) {
      const int spare = version ^ 1;
      bank[spare] = kRails;
      recip[spare] = 255;
      version = spare;
      last_commit = t;
      loaded_steep = steep;
      ++commits;
    } else if (steep < 0 && t - last_commit >= kCommitGap && random.chance(0.15)) {
      const int spare = version ^ 1;
      const int mode = random.range(0, 3);
      for (auto& v : bank[spare]) v = int16_t(mode == 0 ? random.range(-150, 150) : random.range(-512, 511));
      if (mode == 3) bank[spare] = Targets{-96, -32, 32, 96};
      // the reciprocal of the bank's scale, anywhere in its range and often at the reference
      const int pick = random.range(0, 4);
      recip[spare] = pick == 0 ? 63 : pick == 1 ? 255 : pick == 2 ? random.range(0, 255) : random.range(24, 128);
      version = spare;
      last_commit = t;
      ++commits;
    }
    banks[t] = bank;
    recips[t] = recip;
  }

  // words indexed by their sample edge
  std::vector<std::vector<int16_t>> y(span, std::vector<int16_t>(kLanes));
  std::vector<std::vector<uint8_t>> dec(span, std::vector<uint8_t>(kLanes));
  std::vector<std::vector<uint8_t>> sat(span, std::vector<uint8_t>(kLanes));
  // ingress sample of each flag, only its sign reaches the unit
  std::vector<std::vector<int16_t>> ingress(span, std::vector<int16_t>(kLanes));
  bench::Random sign_random(options.seed ^ 0x9e3779b9u);
  std::vector<int> ted(span, 0);
  std::vector<bool> valid(span, false);
  for (int w = 0; w < span; ++w) {
    const bool rails = random.chance(0.2);
    const bool big = random.chance(0.3);
    // ingress flags none, sparse, dense or on every sample
    const int flags = random.range(0, 9);
    const double p_sat = flags < 4 ? 0.0 : flags < 7 ? 0.05 : flags < 9 ? 0.5 : 1.0;
    for (int n = 0; n < kLanes; ++n) {
      y[w][n] = int16_t(rails && random.chance(0.5) ? (random.chance(0.5) ? 511 : -512) : random.range(-512, 511));
      dec[w][n] = uint8_t(random.range(0, 3));
      sat[w][n] = uint8_t(random.chance(p_sat));
      ingress[w][n] = int16_t(sign_random.chance(0.5) ? -128 : 127);
    }
    ted[w] = big ? (random.chance(0.5) ? 131071 : -131072) : random.range(-20000, 20000);
    valid[w] = random.chance(0.8);
    if (steep_phase[w] >= 0) {
      const Steep& steep = steeps[size_t(steep_phase[w])];
      std::fill(dec[w].begin(), dec[w].end(), uint8_t(steep.symbol));
      std::fill(sat[w].begin(), sat[w].end(), uint8_t(0));
      ted[w] = steep.sign > 0 ? 131071 : -131072;
    }
  }

  // the form of the unit, with the flags of this word and the word before or with none
  std::vector<int16_t> expected(kLanes), unflagged(kLanes);
  auto correct = [&](int w, int timing, const Targets& level, bool flagged, int16_t* out) {
    const uint8_t* flags = flagged ? sat[w].data() : nullptr;
    const uint8_t* flags_before = flagged ? sat[w - 1].data() : nullptr;
    if (kWide) {
      int16_t entry[kWeights * 4];
      arx::slope_table(timing, weights[w + kWeightDelay].data(), level.data(), entry);
      arx::slope_word(kLanes, y[w].data(), dec[w].data(), dec[w - 1].data(), dec[w + 1].data(), flags,
                      flags_before, entry, out);
    } else {
      int16_t correction[16];
      arx::retime_table(timing, level.data(), correction);
      arx::retime_word(kLanes, y[w].data(), dec[w].data(), dec[w - 1][kLanes - 1], dec[w + 1][0], flags,
                       flags_before, correction, out);
    }
  };

  // lanes whose seven entries clamp on one side and whose sum clamps
  auto steepest = [&](int w, int n, int timing, const Targets& level) {
    const Weights& set = weights[w + kWeightDelay];
    int64_t sum = 4 * int64_t(y[w][n]) + 2;
    int high = 0, low = 0;
    for (int k = -arx::kSlopeReach; k <= arx::kSlopeReach; ++k) {
      const int m = n + k;
      const int symbol = m < 0 ? dec[w - 1][kLanes + m] : m >= kLanes ? dec[w + 1][m - kLanes] : dec[w][m];
      const int weight_k = set[size_t(k + arx::kSlopeReach)];
      if (!entry_clamped(timing, weight_k, level[symbol])) return false;
      const int entry = arx::slope_entry(timing, weight_k, level[symbol]);
      high += entry > 0;
      low += entry < 0;
      sum += entry;
    }
    const int64_t out = arx::shift_right(sum, 2);
    return (high == kWeights || low == kWeights) && (out > 511 || out < -512);
  };

  int words_checked = 0, corrected_lanes = 0, clamped_lanes = 0, disabled_words = 0, resets = 0;
  int scaled_words = 0;
  int held_lanes = 0, held_first_lanes = 0;
  int clipped_high = 0, clipped_low = 0;
  int weight_edges = 0, steep_lanes = 0;
  std::vector<int8_t> clip(kLanes);
  int version_changes = 0, last_version = 0;
  int version_words[2] = {0, 0};

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < cycles; ++t) {
    if (t > 0 && !rst_n[t] && rst_n[t - 1]) ++resets;
    dut->rst_n = rst_n[t];
    dut->s_valid = valid[t];
    dut->s_version = versions[t];
    for (int n = 0; n < kLanes; ++n) {
      bench::put(dut->s_data, n, kYW, y[t][n]);
      bench::put(dut->s_dec, n, kSymW, t >= kDecDelay ? dec[t - kDecDelay][n] : 0);
      bench::put(dut->s_sat, n, 1, t + kSatLead < span ? sat[t + kSatLead][n] : 0);
      bench::put(dut->s_sat_sign, n, 1, t + kSatLead < span ? ingress[t + kSatLead][n] < 0 : 0);
    }
    dut->s_ted = uint32_t(t >= kTedDelay ? ted[t - kTedDelay] : 0) & ((1u << kTedW) - 1);
    for (int b = 0; b < 2; ++b)
      for (int j = 0; j < 4; ++j) bench::put(dut->level, b * 4 + j, kLevelW, banks[t][b][j]);
    for (int b = 0; b < 2; ++b) bench::put(dut->recip, b, kRecipW, uint32_t(recips[t][b]));
    dut->enable = config[t].enable;
    dut->cfg_gain = uint16_t(config[t].gain);
    dut->cfg_shift = uint8_t(config[t].shift);
    for (int k = 0; k < kWeights; ++k) bench::put(dut->cfg_weight, k, kWeightW, weights[t][size_t(k)]);
    dut->clk = 1;
    dut->eval();

    const int w = t - kOutDelay;
    if (w >= 0) {
      bool clean = true;
      for (int k = w; k <= t; ++k) clean = clean && rst_n[k];
      const bool out_valid = valid[w] && clean;
      if (dut->m_valid != out_valid) report.fail(t, "m_valid", -1, out_valid, dut->m_valid);
      if (int(dut->m_version) != versions[w]) report.fail(t, "m_version", -1, versions[w], dut->m_version);

      // compare words whose neighbours, settings and pipeline all stayed out of reset
      bool steady = w >= 2 && config[w - 2].serial == config[t].serial;
      for (int k = w - 2; steady && k <= t; ++k) steady = rst_n[k];
      if (steady) {
        const Config& c = config[w];
        const Targets& level = banks[w][versions[w]];
        // the gain applies times the reciprocal of the word's own bank, LSB 1/64, floored
        const int scaled_gain = (c.gain * recips[w][versions[w]]) >> kRecipFrac;
        const int timing = arx::retime_estimate(ted[w - 1], ted[w], ted[w + 1], scaled_gain, c.shift);
        scaled_words += scaled_gain > 1023;
        if (c.enable) {
          correct(w, timing, level, true, expected.data());
          correct(w, timing, level, false, unflagged.data());
        } else {
          expected = y[w];
          unflagged = y[w];
        }
        arx::retime_clip(kLanes, sat[w].data(), ingress[w].data(), sat[w - 1].data(),
                         ingress[w - 1].data(), clip.data());
        for (int n = 0; n < kLanes; ++n) {
          const int high = int(bench::get(dut->m_sat_high, n, 1));
          const int low = int(bench::get(dut->m_sat_low, n, 1));
          if (high != (clip[n] > 0)) report.fail(t, "m_sat_high", n, clip[n] > 0, high);
          if (low != (clip[n] < 0)) report.fail(t, "m_sat_low", n, clip[n] < 0, low);
          clipped_high += high;
          clipped_low += low;
        }
        for (int n = 0; n < kLanes; ++n) {
          const int seen = bench::to_signed(bench::get(dut->m_data, n, kYW), kYW);
          if (seen != expected[n]) report.fail(t, "m_data", n, expected[n], seen);
          // lanes that a saturated main-tap sample kept from a correction, the first four by the word before
          held_lanes += unflagged[n] != expected[n];
          held_first_lanes += unflagged[n] != expected[n] && n < 4;
          corrected_lanes += expected[n] != y[w][n];
          clamped_lanes += expected[n] != y[w][n] && (expected[n] == 511 || expected[n] == -512);
          steep_lanes += kWide && c.enable && unflagged[n] == expected[n] && steepest(w, n, timing, level);
        }

        // a word whose weights differ from those of the edges either side of its own
        const int edge = w + kWeightDelay;
        weight_edges += weights[edge] != weights[edge - 1] && weights[edge] != weights[edge + 1];
        ++words_checked;
        disabled_words += !c.enable;
        ++version_words[versions[w]];
        version_changes += versions[w] != last_version && c.enable;
        last_version = versions[w];
      }
    }

    dut->clk = 0;
    dut->eval();
  }

  report.require(words_checked > cycles / 2, "half of the words checked");
  report.require(corrected_lanes > 0 && clamped_lanes > 0, "corrected and clamped lanes");
  report.require(disabled_words > 0, "a word with the correction disabled");
  report.require(resets >= 2, "two resets in traffic");
  report.require(version_words[0] > 0 && version_words[1] > 0, "checked words of both versions");
  report.require(version_changes > 20, "twenty version changes between corrected words");
  report.require(scaled_words > 20, "words whose scaled gain is above the range of cfg_gain");
  report.require(clipped_high > 0 && clipped_low > 0, "clip flags on both rail sides");
  report.require(held_lanes > 100 && held_first_lanes > 10,
                 "lanes left uncorrected by a saturated main-tap sample, of this word and of the word before");
  report.require(weight_edges > 20, "twenty words whose weights differ from those of the edges either side");
  report.require(!kWide || steep_lanes > 1000,
                 "1,000 lanes whose seven entries clamp on one side and whose sum clamps");
  std::printf(
      "PASS arx_retime lanes=%d seed=%u cycles=%d words=%d corrected_lanes=%d clamped_lanes=%d "
      "disabled_words=%d changes=%d resets=%d commits=%d version_words=%d/%d version_changes=%d scaled_words=%d "
      "held_lanes=%d/%d weight_edges=%d steep_lanes=%d\n",
      kLanes, options.seed, cycles, words_checked, corrected_lanes, clamped_lanes, disabled_words, changes,
      resets, commits, version_words[0], version_words[1], version_changes, scaled_words, held_lanes,
      held_first_lanes, weight_edges, steep_lanes);
  dut->final();
  return 0;
}
