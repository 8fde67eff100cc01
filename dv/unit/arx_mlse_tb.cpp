#include <algorithm>
#include <array>
#include <memory>
#include <vector>

#include "Varx_mlse.h"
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
constexpr int kErrW = 8;
constexpr int kRelW = 2;
constexpr int kThrW = 8;
constexpr int kBankW = 16 * 10;
constexpr int kOuterW = 9;

// edges after the sample edge of a word
constexpr int kSlicerDelay = 2;
constexpr int kOutDelay = 24;
constexpr int kDisagreeDelay = 25;

// A bank is rewritten only after no word has named it for kBankIdle cycles, and is named again no
// sooner than kBankSettle cycles after. The table stage keeps a bank for 64 cycles after a commit,
// so both margins lie inside what the block can see.
constexpr int kBankIdle = 40;
constexpr int kBankSettle = 8;

enum class DataMode { path, uniform, rails, burst };
enum class TableMode { targets, cap, random, rails };

struct Phase {
  DataMode data = DataMode::path;
  int noise = 4;
  double valid = 1.0;
  double enable_flip = 0.0;
  int version_every = 0;
  double error_rails = 0.0;
  double flips = 0.0;
  double threshold_change = 0.0;
  int length = 0;
};

struct Word {
  std::vector<int16_t> y;
  std::vector<uint8_t> dec;
  std::vector<int16_t> err;
  std::vector<int8_t> clip;
  int version = 0;
  bool valid = false;
  bool enable = true;
};

struct Thresholds {
  uint8_t rel[3] = {28, 71, 128};
  uint8_t slicer[3] = {19, 29, 37};
};

// Relative thresholds as the detector applies them, the margin limit at (R * outer^2) >> 13 and the
// slicer limit at (R * outer) >> 7.
int margin_limit(int setting, int outer) { return int((int64_t(setting) * outer * outer) >> 13); }

uint8_t slicer_limit(int setting, int outer) { return uint8_t(std::min(255, (setting * outer) >> 7)); }

// signal scale of a bank, half the span of its outer targets, at least 16
int bank_outer(int low, int high) { return std::min(511, std::max(16, (high - low) >> 1)); }

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : random_(seed) {}

  void next_phase(Phase& phase) {
    phase.data = DataMode(random_.range(0, 3));
    const int noises[] = {0, 4, 12, 30};
    phase.noise = noises[random_.range(0, 3)];
    const double valids[] = {1.0, 1.0, 0.8, 0.3};
    phase.valid = valids[random_.range(0, 3)];
    const double toggles[] = {0.0, 0.0, 0.3, 1.0};
    phase.enable_flip = toggles[random_.range(0, 3)];
    const int everies[] = {0, 1, 3, 5};
    phase.version_every = everies[random_.range(0, 3)];
    phase.error_rails = random_.chance(0.3) ? 0.5 : 0.0;
    const double flips[] = {0.0, 0.02, 0.1};
    phase.flips = flips[random_.range(0, 2)];
    const double threshold_changes[] = {0.0, 0.01, 0.3};
    phase.threshold_change = threshold_changes[random_.range(0, 2)];
    phase.length = random_.range(20, 300);
  }

  void table(TableMode mode, int16_t expected[16], int* rho_out, int* outer_out) {
    std::array<int16_t, 4> level{};
    int rho = 0;
    switch (mode) {
      case TableMode::targets:
        for (auto& v : level) v = int16_t(random_.range(-200, 200));
        if (random_.chance(0.7)) std::sort(level.begin(), level.end());
        rho = random_.range(-128, 127);
        break;
      case TableMode::cap:
        level = {-96, -32, 32, 96};
        if (random_.chance(0.5))
          for (auto& v : level) v = int16_t(v + random_.range(-20, 20));
        rho = 96;
        break;
      case TableMode::random:
        for (int k = 0; k < 16; ++k) expected[k] = int16_t(random_.range(-512, 511));
        *rho_out = -1;
        *outer_out = random_.range(16, 511);
        return;
      case TableMode::rails:
        for (auto& v : level) v = int16_t(random_.chance(0.5) ? 511 : -512);
        rho = random_.chance(0.5) ? 127 : -128;
        break;
    }
    int16_t threshold[12];
    arx::Model::expected_table(level.data(), int16_t(rho), expected, threshold);
    *rho_out = rho;
    *outer_out = bank_outer(level[0], level[3]);
  }

  void word(const Phase& phase, const int16_t expected[16], int& state, Word& w) {
    w.y.assign(kLanes, 0);
    w.dec.assign(kLanes, 0);
    w.err.assign(kLanes, 0);
    const int rail = random_.chance(0.5) ? 511 : -512;
    for (int n = 0; n < kLanes; ++n) {
      const int symbol = random_.range(0, 3);
      int y = 0;
      switch (phase.data) {
        case DataMode::path:
          y = expected[4 * state + symbol] + random_.range(-phase.noise, phase.noise);
          break;
        case DataMode::uniform:
          y = random_.range(-512, 511);
          break;
        case DataMode::rails:
          y = random_.chance(0.5) ? (random_.chance(0.5) ? 511 : -512) : random_.range(-512, 511);
          break;
        case DataMode::burst:
          y = random_.chance(0.2) ? random_.range(-512, 511) : rail;
          break;
      }
      w.y[n] = int16_t(std::min(511, std::max(-512, y)));
      w.dec[n] = uint8_t(random_.chance(phase.flips) ? random_.range(0, 3) : symbol);
      int err = random_.chance(0.5) ? random_.range(-40, 40) : random_.range(-128, 127);
      if (random_.chance(phase.error_rails)) err = random_.chance(0.5) ? 127 : -128;
      w.err[n] = int16_t(err);
      state = symbol;
    }
  }

  void thresholds(Thresholds& t) {
    for (uint8_t* set : {t.rel, t.slicer}) {
      for (int k = 0; k < 3; ++k) set[k] = uint8_t(random_.range(0, 255));
      if (random_.chance(0.7)) std::sort(set, set + 3);
      if (random_.chance(0.2)) set[random_.range(0, 2)] = random_.chance(0.5) ? 0 : 255;
    }
  }

  bench::Random& random() { return random_; }

 private:
  bench::Random random_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_mlse", kLanes, options.seed};
  auto dut = std::make_unique<Varx_mlse>(context.get());
  Stimulus stimulus(options.seed);
  bench::Random& random = stimulus.random();
  // clip flags come from a generator of their own, so the rest of the stimulus is unchanged
  bench::Random clip_random(options.seed ^ 0x9e3779b9u);

  const int cycles = options.cycles;
  const int span = cycles + kDisagreeDelay + 2;
  const std::vector<bool> rst_n = bench::reset_pattern(random, cycles, span);
  const arx::MlseShape shape = arx::MlseShape::shipped(kLanes);

  // banks and words indexed by their sample edge
  std::vector<std::array<std::array<int16_t, 16>, 2>> banks(span);
  std::vector<std::array<int, 2>> outers(span);
  std::vector<Word> words(span);
  std::vector<Thresholds> thresholds(span);
  int threshold_changes = 0;
  std::array<std::array<int16_t, 16>, 2> bank{};
  std::array<int, 2> bank_rho{{0, 0}};
  std::array<int, 2> bank_scale{{96, 96}};
  std::array<int, 2> last_named{{-kBankIdle, -kBankIdle}};
  std::array<int, 2> ready_at{{0, 0}};
  Thresholds current_thresholds;
  Phase phase;
  int version = 0;
  int state = 0;
  bool enable = true;
  int rewrites = 0, version_changes = 0, enable_changes = 0, cap_words = 0;
  stimulus.table(TableMode::cap, bank[0].data(), &bank_rho[0], &bank_scale[0]);
  stimulus.table(TableMode::targets, bank[1].data(), &bank_rho[1], &bank_scale[1]);

  // a clean opening phase on the capped table, where the detector and the slicer agree
  phase.noise = 0;
  phase.length = 100;
  phase.enable_flip = 0.3;

  int phase_left = phase.length;
  for (int t = 0; t < span; ++t) {
    if (phase_left-- <= 0) {
      stimulus.next_phase(phase);
      phase_left = phase.length;
    }

    // rewrite the bank that no word in flight names
    const int idle = 1 - version;
    if (t - last_named[idle] >= kBankIdle && random.chance(0.05)) {
      const TableMode modes[] = {TableMode::targets, TableMode::cap, TableMode::cap,
                                 TableMode::random, TableMode::rails};
      stimulus.table(modes[random.range(0, 4)], bank[idle].data(), &bank_rho[idle],
                     &bank_scale[idle]);
      ready_at[idle] = t + kBankSettle;
      ++rewrites;
    }
    const bool switch_due = phase.version_every > 0 && t % phase.version_every == 0;
    if (switch_due && t >= ready_at[idle]) {
      version = idle;
      ++version_changes;
    }
    last_named[version] = t;

    if (phase.enable_flip > 0.0 && random.chance(phase.enable_flip)) {
      enable = !enable;
      ++enable_changes;
    }
    if (t > 0 && random.chance(phase.threshold_change)) {
      stimulus.thresholds(current_thresholds);
      ++threshold_changes;
    }

    banks[t] = bank;
    outers[t] = bank_scale;
    thresholds[t] = current_thresholds;
    Word& w = words[t];
    stimulus.word(phase, bank[version].data(), state, w);
    w.clip.assign(kLanes, 0);
    for (int n = 0; n < kLanes; ++n)
      if (clip_random.chance(0.05)) w.clip[n] = int8_t(clip_random.chance(0.5) ? 1 : -1);
    w.version = version;
    w.valid = random.chance(phase.valid);
    w.enable = enable;
    cap_words += bank_rho[version] == 96;
  }

  std::vector<uint8_t> mlse_dec(kLanes), mlse_rel(kLanes), want_dec(kLanes), want_rel(kLanes);
  std::vector<uint8_t> top_dec(kLanes), top_rel(kLanes);
  int beyond_words = 0, scaled_words = 0;
  std::vector<int> disagree(span, -1);
  int words_checked = 0, resets = 0, valid_out = 0;
  int enabled_words = 0, disabled_words = 0, rail_lanes = 0;
  long clamped_high = 0, clamped_low = 0;
  long beyond_high = 0, beyond_low = 0;
  int disagree_words = 0, agree_words = 0;
  std::array<int, 4> grades{};

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < cycles; ++t) {
    if (t > 0 && !rst_n[t] && rst_n[t - 1]) ++resets;
    const Word& in = words[t];
    dut->rst_n = rst_n[t];
    dut->s_valid = in.valid;
    dut->s_version = in.version;
    dut->enable = in.enable;
    for (int n = 0; n < kLanes; ++n) bench::put(dut->s_data, n, kYW, in.y[n]);
    for (int n = 0; n < kLanes; ++n) {
      bench::put(dut->s_sat_high, n, 1, in.clip[n] > 0);
      bench::put(dut->s_sat_low, n, 1, in.clip[n] < 0);
    }
    for (int n = 0; n < kLanes; ++n) {
      const Word& late = words[std::max(0, t - kSlicerDelay)];
      bench::put(dut->s_dec, n, kSymW, late.dec[n]);
      bench::put(dut->s_err, n, kErrW, late.err[n]);
    }
    for (int b = 0; b < 2; ++b)
      for (int k = 0; k < 16; ++k) bench::put(dut->expected, b * 16 + k, kYW, banks[t][b][k]);
    uint32_t outer_bus = 0;
    for (int b = 0; b < 2; ++b) outer_bus |= uint32_t(outers[t][b]) << (kOuterW * b);
    dut->outer = outer_bus;
    uint32_t rel_thr = 0, slicer_thr = 0;
    for (int k = 0; k < 3; ++k) {
      rel_thr |= uint32_t(thresholds[t].rel[k]) << (kThrW * k);
      slicer_thr |= uint32_t(thresholds[t].slicer[k]) << (kThrW * k);
    }
    dut->cfg_rel_thr = rel_thr;
    dut->cfg_slicer_rel_thr = slicer_thr;

    // simulation time is the cycle, so an assertion message names the edge
    context->time(uint64_t(t));
    dut->clk = 1;
    dut->eval();

    // valid flag, through reset-free edges only
    const int w = t - kOutDelay;
    bool out_valid = w >= 0 && words[w].valid;
    for (int k = std::max(w, 0); out_valid && k <= t; ++k) out_valid = rst_n[k];
    if (dut->m_valid != out_valid) report.fail(t, "m_valid", -1, out_valid, dut->m_valid);
    valid_out += out_valid;

    // every word from the second on, valid or not, in reset too
    if (w >= 1) {
      const Word& before = words[w - 1];
      const Word& word = words[w];
      const Word& after = words[w + 1];
      const Thresholds& thr = thresholds[w];
      const int outer = outers[w][word.version];
      uint8_t rel_limit[3], slicer_thr[3];
      int beyond = 0;
      for (int k = 0; k < 3; ++k) {
        const int limit = margin_limit(thr.rel[k], outer);
        rel_limit[k] = uint8_t(std::min(255, limit));
        beyond += limit > 255;
        slicer_thr[k] = slicer_limit(thr.slicer[k], outer);
      }
      const int16_t* before_table = banks[w - 1][before.version].data();
      const int16_t* word_table = banks[w][word.version].data();
      const int16_t* after_table = banks[w + 1][after.version].data();
      arx::mlse_word(shape, before.y.data(), before_table, word.y.data(), word_table, after.y.data(),
                     after_table, rel_limit, mlse_dec.data(), mlse_rel.data(), before.clip.data(),
                     word.clip.data(), after.clip.data());
      // A limit above 255 is never reached by the saturated margin. The model takes 8-bit limits,
      // so such a limit is entered as 255 and the grade taken back where the margin is 255.
      if (beyond > 0) {
        const uint8_t top[3] = {255, 255, 255};
        arx::mlse_word(shape, before.y.data(), before_table, word.y.data(), word_table,
                       after.y.data(), after_table, top, top_dec.data(), top_rel.data(),
                       before.clip.data(), word.clip.data(), after.clip.data());
        for (int n = 0; n < kLanes; ++n) mlse_rel[n] = uint8_t(mlse_rel[n] - beyond * (top_rel[n] / 3));
        ++beyond_words;
      }
      scaled_words += outer != 128;
      disagree[w] = arx::mlse_select(kLanes, word.enable, mlse_dec.data(), mlse_rel.data(),
                                     word.dec.data(), word.err.data(), slicer_thr, want_dec.data(),
                                     want_rel.data());
      for (int n = 0; n < kLanes; ++n) {
        const int seen_dec = int(bench::get(dut->m_dec, n, kSymW));
        if (seen_dec != want_dec[n]) report.fail(t, "m_dec", n, want_dec[n], seen_dec);
        const int seen_rel = int(bench::get(dut->m_rel, n, kRelW));
        if (seen_rel != want_rel[n]) report.fail(t, "m_rel", n, want_rel[n], seen_rel);
        ++grades[want_rel[n]];
        rail_lanes += word.y[n] == 511 || word.y[n] == -512;
      }
      for (int n = 0; n < kLanes; ++n)
        for (int k = 0; k < 16; ++k) {
          const int difference = word.y[n] - banks[w][word.version][k];
          clamped_high += difference > arx::kDiffLimit;
          clamped_low += difference < -arx::kDiffLimit;
          beyond_high += word.clip[n] > 0 && difference < 0;
          beyond_low += word.clip[n] < 0 && difference > 0;
        }
      ++words_checked;
      enabled_words += word.enable;
      disabled_words += !word.enable;
      disagree_words += disagree[w] > 0;
      agree_words += disagree[w] == 0;
    }

    const int d = t - kDisagreeDelay;
    if (d >= 1 && disagree[d] >= 0 && int(dut->m_disagree) != disagree[d])
      report.fail(t, "m_disagree", -1, disagree[d], dut->m_disagree);

    dut->clk = 0;
    dut->eval();
  }

  report.require(words_checked > cycles - kDisagreeDelay - 2, "every word compared");
  report.require(valid_out > cycles / 4, "a quarter of the words valid");
  report.require(version_changes >= 20, "20 version changes");
  report.require(rewrites >= 4, "4 bank rewrites");
  report.require(cap_words > 0, "a word with rho at its cap");
  report.require(enable_changes >= 10 && enabled_words > 0 && disabled_words > 0,
                 "10 enable changes with words in both modes");
  report.require(resets >= 2, "two resets in traffic");
  report.require(threshold_changes >= 20, "20 threshold changes");
  report.require(rail_lanes > 0 && clamped_high > 0 && clamped_low > 0,
                 "rail samples and differences clamped at both ends");
  report.require(beyond_high > 0 && beyond_low > 0,
                 "clipped lanes with expected values beyond either rail");
  report.require(disagree_words > 0 && agree_words > 0, "words with and without disagreements");
  report.require(grades[0] > 0 && grades[1] > 0 && grades[2] > 0 && grades[3] > 0,
                 "every reliability grade");
  report.require(beyond_words > 0 && scaled_words > 0,
                 "margin limits beyond the margin range, and scales other than 128");
  std::printf(
      "PASS arx_mlse lanes=%d seed=%u cycles=%d words=%d valid=%d version_changes=%d rewrites=%d "
      "cap_words=%d enable_changes=%d disabled_words=%d threshold_changes=%d beyond_words=%d "
      "resets=%d\n",
      kLanes, options.seed, cycles, words_checked, valid_out, version_changes, rewrites, cap_words,
      enable_changes, disabled_words, threshold_changes, beyond_words, resets);
  dut->final();
  return 0;
}
