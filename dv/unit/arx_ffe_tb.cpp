#include <array>
#include <memory>
#include <vector>

#include "Varx_ffe.h"
#include "arx_model.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kSampleW = 8;
constexpr int kCoefW = 10;
constexpr int kYW = 10;

using Coefs = std::array<int16_t, arx::kTaps>;

Coefs reset_set() {
  Coefs c{};
  c[arx::kMainTap] = 256;
  return c;
}

enum class DataMode { uniform, rails, small, rail_burst };
enum class CoefMode { uniform, extremes, impulse, mixed };

struct Phase {
  DataMode data = DataMode::uniform;
  CoefMode coef = CoefMode::uniform;
  double commit = 0.05;
  double valid = 1.0;
  int length = 0;
};

// one word in flight between the input and output registers
struct InFlight {
  std::vector<int16_t> y;
  bool valid = false;
  int version = 0;
};

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : random_(seed) {}

  void next_phase(Phase& phase) {
    phase.data = DataMode(random_.range(0, 3));
    phase.coef = CoefMode(random_.range(0, 3));
    const double commits[] = {0.0, 0.05, 0.3, 1.0};
    phase.commit = commits[random_.range(0, 3)];
    const double valids[] = {1.0, 1.0, 0.5, 0.1};
    phase.valid = valids[random_.range(0, 3)];
    phase.length = random_.range(20, 300);
  }

  int sample(DataMode mode) {
    switch (mode) {
      case DataMode::rails:
        if (random_.chance(0.4)) return random_.chance(0.5) ? 127 : -128;
        return random_.range(-128, 127);
      case DataMode::small:
        return random_.range(-8, 8);
      case DataMode::rail_burst:
        return rail_;
      default:
        return random_.range(-128, 127);
    }
  }

  void word(DataMode mode, std::vector<int8_t>& x) {
    if (mode == DataMode::rail_burst && random_.chance(0.2)) rail_ = random_.chance(0.5) ? 127 : -128;
    for (auto& s : x) s = int8_t(sample(mode));
  }

  Coefs coefs(CoefMode mode) {
    Coefs c{};
    switch (mode) {
      case CoefMode::extremes:
        for (auto& t : c) t = random_.chance(0.5) ? 511 : -512;
        break;
      case CoefMode::impulse:
        c[random_.range(0, arx::kTaps - 1)] = int16_t(random_.chance(0.5) ? 511 : -512);
        break;
      case CoefMode::mixed:
        for (auto& t : c) t = int16_t(random_.chance(0.3) ? (random_.chance(0.5) ? 511 : -512) : random_.range(-40, 40));
        c[arx::kMainTap] = int16_t(random_.range(128, 511));
        break;
      default:
        for (auto& t : c) t = int16_t(random_.range(-512, 511));
    }
    return c;
  }

  bool chance(double p) { return random_.chance(p); }
  int range(int low, int high) { return random_.range(low, high); }

 private:
  bench::Random random_;
  int rail_ = 127;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_ffe", kLanes, options.seed};
  auto dut = std::make_unique<Varx_ffe>(context.get());
  Stimulus stimulus(options.seed);

  arx::Ffe model(kLanes);
  Coefs active = reset_set();
  Coefs shadow = reset_set();
  int version = 0;
  InFlight pending;
  bool previous_in_reset = true;

  Phase phase;
  stimulus.next_phase(phase);
  int reset_left = 4;
  int words_checked = 0, valid_words = 0, lanes_checked = 0, commits = 0, resets = 0, high_rail = 0, low_rail = 0;
  int longest_commit_run = 0, commit_run = 0, coef_extreme_words = 0, version_changes = 0;
  int version_words[2] = {0, 0};
  int last_version = 0;

  std::vector<int8_t> x(kLanes);
  std::vector<int16_t> samples(kLanes), y(kLanes);
  dut->clk = 0;
  dut->eval();

  for (int cycle = 0; cycle < options.cycles; ++cycle) {
    // inputs for this edge
    if (--phase.length <= 0) stimulus.next_phase(phase);
    if (reset_left == 0 && cycle > 20 && stimulus.chance(1.0 / 300)) reset_left = stimulus.range(1, 6);
    const bool rst_n = reset_left == 0;
    if (reset_left > 0) --reset_left;
    if (!rst_n && !previous_in_reset) ++resets;
    const bool valid = stimulus.chance(phase.valid);
    const bool commit = stimulus.chance(phase.commit);
    stimulus.word(phase.data, x);
    shadow = stimulus.coefs(phase.coef);

    dut->rst_n = rst_n;
    dut->s_valid = valid;
    dut->coef_commit = commit;
    for (int n = 0; n < kLanes; ++n) bench::put(dut->s_data, n, kSampleW, x[n]);
    for (int k = 0; k < arx::kTaps; ++k) bench::put(dut->coef_shadow, k, kCoefW, shadow[k]);
    dut->clk = 1;
    dut->eval();

    // expected state after this edge
    const Coefs used = active;
    const int used_version = version;
    if (!rst_n) {
      active = reset_set();
      version = 0;
    } else if (commit) {
      active = shadow;
      version ^= 1;
    }
    if (rst_n && commit) {
      ++commits;
      longest_commit_run = std::max(longest_commit_run, ++commit_run);
    } else {
      commit_run = 0;
    }

    // the word sampled last edge is now in the output register, valid or not
    const bool out_valid = pending.valid && rst_n;
    if (cycle > 0) {
      if (dut->m_valid != out_valid) report.fail(cycle, "m_valid", -1, out_valid, dut->m_valid);
    }

    // the version travels with the word, and the power-up version is defined from the first reset on
    const int out_version = pending.version;
    if (cycle > 1 && dut->m_version != out_version)
      report.fail(cycle, "m_version", -1, out_version, dut->m_version);
    if (out_valid) {
      ++version_words[out_version];
      version_changes += out_version != last_version;
      last_version = out_version;
    }
    // word 0 met the power-up coefficients, so data is compared from word 1 on
    if (cycle > 1) {
      for (int n = 0; n < kLanes; ++n) {
        const int seen = bench::to_signed(bench::get(dut->m_data, n, kYW), kYW);
        if (seen != pending.y[n]) report.fail(cycle, "m_data", n, pending.y[n], seen);
        high_rail += pending.y[n] == 511;
        low_rail += pending.y[n] == -512;
        ++lanes_checked;
      }
      ++words_checked;
      valid_words += out_valid;
    }
    for (int k = 0; k < arx::kTaps; ++k) {
      const int seen = bench::to_signed(bench::get(dut->coef_active, k, kCoefW), kCoefW);
      if (seen != active[k]) report.fail(cycle, "coef_active tap element", k, active[k], seen);
    }

    // model of the word sampled at this edge, with the set active before it
    for (int n = 0; n < kLanes; ++n) samples[n] = x[n];
    model.step(samples.data(), used.data(), y.data());
    bool extreme = true;
    for (int k = 0; k < arx::kTaps; ++k) extreme = extreme && (used[k] == 511 || used[k] == -512);
    coef_extreme_words += extreme;
    pending.y = y;
    pending.valid = valid && rst_n;
    pending.version = used_version;
    previous_in_reset = !rst_n;

    dut->clk = 0;
    dut->eval();
  }

  report.require(valid_words > options.cycles / 4, "a quarter of the words valid");
  report.require(commits > 20, "twenty commits");
  report.require(longest_commit_run >= 8, "a stretch of eight commits in a row");
  report.require(resets >= 2, "two resets in traffic");
  report.require(high_rail > 0 && low_rail > 0, "both output rails");
  report.require(coef_extreme_words > 0, "a word with every tap at an extreme");
  report.require(version_words[0] > 0 && version_words[1] > 0, "valid words of both versions");
  report.require(version_changes > 20, "twenty version changes between valid words");
  std::printf(
      "PASS arx_ffe lanes=%d seed=%u cycles=%d words=%d valid_words=%d lanes_checked=%d commits=%d "
      "longest_commit_run=%d resets=%d rails=%d/%d extreme_words=%d version_words=%d/%d "
      "version_changes=%d\n",
      kLanes, options.seed, options.cycles, words_checked, valid_words, lanes_checked, commits,
      longest_commit_run, resets, high_rail, low_rail, coef_extreme_words, version_words[0],
      version_words[1], version_changes);
  dut->final();
  return 0;
}
