#include <algorithm>
#include <array>
#include <memory>
#include <vector>

#include "Varx_slicer.h"
#include "arx_model.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kYW = 10;
constexpr int kLevelW = 10;
constexpr int kRhoW = 8;
constexpr int kErrW = 8;
constexpr int kSymW = 2;
constexpr int kThreshW = 11;

// a commit loads the spare bank, so the bank of the last word of the old version must not be reloaded
// before that word has taken its expected values one edge after its compares
constexpr int kCommitGap = 2;

struct Table {
  std::array<int16_t, 4> level{};
  int16_t rho = 0;
  int16_t expected[16];
  int16_t threshold[12];

  void update() { arx::Model::expected_table(level.data(), rho, expected, threshold); }
};

enum class LevelMode { defaults, sorted, unsorted, extremes };
enum class DataMode { targets, ties, uniform, rails, run };

struct Phase {
  LevelMode levels = LevelMode::defaults;
  DataMode data = DataMode::targets;
  double change = 0.0;
  double valid = 1.0;
  int noise = 4;
  int length = 0;
};

// result of one word for one possible previous decision
struct Candidate {
  int seed = 0;
  std::vector<uint8_t> dec;
  std::vector<int16_t> err;
  int trans = 0;
  int err_sum = 0;
};

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : random_(seed) {}

  void next_phase(Phase& phase) {
    phase.levels = LevelMode(random_.range(0, 3));
    phase.data = DataMode(random_.range(0, 4));
    const double changes[] = {0.0, 0.02, 0.2, 1.0};
    phase.change = changes[random_.range(0, 3)];
    const double valids[] = {1.0, 1.0, 0.5, 0.1};
    phase.valid = valids[random_.range(0, 3)];
    const int noises[] = {0, 4, 30};
    phase.noise = noises[random_.range(0, 2)];
    phase.length = random_.range(20, 250);
  }

  int level_value() { return random_.range(-512, 511); }

  void levels(LevelMode mode, Table& table) {
    auto& t = table.level;
    switch (mode) {
      case LevelMode::defaults:
        t = {-96, -32, 32, 96};
        break;
      case LevelMode::sorted:
        for (auto& v : t) v = int16_t(random_.range(-300, 300));
        std::sort(t.begin(), t.end());
        break;
      case LevelMode::unsorted:
        for (auto& v : t) v = int16_t(level_value());
        break;
      case LevelMode::extremes:
        for (auto& v : t) {
          const int pick = random_.range(0, 2);
          v = int16_t(pick == 0 ? -512 : pick == 1 ? 511 : level_value());
        }
        break;
    }
    static const int16_t special[] = {-128, -127, 127, 96, 95, 0, 64, -64, 1, -1};
    if (random_.chance(0.5))
      table.rho = special[random_.range(0, 9)];
    else
      table.rho = int16_t(random_.range(-128, 127));
  }

  // the generator runs its own decision chain so that ties land on the compares in use
  void word(const Phase& phase, const Table& table, std::vector<int16_t>& y) {
    for (int n = 0; n < kLanes; ++n) {
      int value = 0;
      switch (phase.data) {
        case DataMode::targets: {
          const int j = random_.chance(0.7) ? random_.range(0, 3) : symbol_;
          value = table.expected[4 * symbol_ + j] + random_.range(-phase.noise, phase.noise);
          break;
        }
        case DataMode::ties:
          value = table.threshold[3 * symbol_ + random_.range(0, 2)] + random_.range(-1, 1);
          break;
        case DataMode::uniform:
          value = random_.range(-512, 511);
          break;
        case DataMode::rails:
          value = random_.chance(0.6) ? (random_.chance(0.5) ? 511 : -512) : random_.range(-512, 511);
          break;
        case DataMode::run:
          value = table.expected[4 * run_ + run_] + random_.range(-phase.noise, phase.noise) / 8;
          break;
      }
      y[n] = int16_t(std::min(511, std::max(-512, value)));
      symbol_ = arx::Slicer::decide(y[n], symbol_, table.threshold);
    }
    if (phase.data != DataMode::run && random_.chance(0.1)) run_ = random_.range(0, 3);
  }

  bool chance(double p) { return random_.chance(p); }
  int range(int low, int high) { return random_.range(low, high); }

 private:
  bench::Random random_;
  int symbol_ = 0;
  int run_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_slicer", kLanes, options.seed};
  auto dut = std::make_unique<Varx_slicer>(context.get());
  Stimulus stimulus(options.seed);

  // reset schedule, drawn ahead so that every word knows its neighbours
  const int cycles = options.cycles;
  const std::vector<bool> rst_n = bench::reset_pattern(stimulus, cycles, cycles + 1);

  Phase phase;
  stimulus.next_phase(phase);
  std::array<Table, 2> bank;
  for (auto& b : bank) {
    b.level = {-96, -32, 32, 96};
    b.update();
  }
  int version = 0;
  int last_commit = -kCommitGap;

  // per edge history of the banks and of the version of every word
  std::vector<std::array<Table, 2>> banks(cycles + 1);
  std::vector<int> versions(cycles + 1, 0);
  std::vector<std::vector<int16_t>> words(cycles + 1, std::vector<int16_t>(kLanes));
  std::vector<bool> valids(cycles + 1, false);

  std::vector<int> seeds = {0, 1, 2, 3};
  std::vector<Candidate> survivors;
  bool survivors_checked = false;
  arx::Slicer slicer(kLanes);

  int words_checked = 0, valid_words = 0, table_changes = 0, resets = 0, quiet_words = 0, ties = 0;
  int err_high = 0, err_low = 0, rho_min_words = 0, rho_cap_words = 0, unsorted_words = 0;
  int stats_checked = 0, version_changes = 0, split_words = 0, last_version = 0;
  int version_words[2] = {0, 0};

  dut->clk = 0;
  dut->eval();

  for (int t = 0; t < cycles; ++t) {
    if (--phase.length <= 0) stimulus.next_phase(phase);
    versions[t] = version;
    if (t - last_commit >= kCommitGap && stimulus.chance(phase.change)) {
      const int spare = version ^ 1;
      stimulus.levels(phase.levels, bank[spare]);
      bank[spare].update();
      version = spare;
      last_commit = t;
      ++table_changes;
    }
    banks[t] = bank;
    stimulus.word(phase, bank[versions[t]], words[t]);
    valids[t] = stimulus.chance(phase.valid);
    if (t > 0 && !rst_n[t] && rst_n[t - 1]) ++resets;

    dut->rst_n = rst_n[t];
    dut->s_valid = valids[t];
    dut->s_version = versions[t];
    for (int n = 0; n < kLanes; ++n) bench::put(dut->s_data, n, kYW, words[t][n]);
    for (int b = 0; b < 2; ++b) {
      for (int e = 0; e < 16; ++e) bench::put(dut->expected, b * 16 + e, kLevelW, bank[b].expected[e]);
      for (int k = 0; k < 12; ++k) bench::put(dut->threshold, b * 12 + k, kThreshW, bank[b].threshold[k]);
    }
    dut->clk = 1;
    dut->eval();

    // statistics of the word that was on m_dec before this edge, kept through reset
    if (survivors_checked) {
      const int seen_trans = int(dut->m_trans);
      const int seen_sum = int(dut->m_err_sum);
      bool match = false;
      for (const auto& c : survivors) match = match || (c.trans == seen_trans && c.err_sum == seen_sum);
      if (!match) {
        const Candidate& c = survivors.front();
        if (c.trans != seen_trans) report.fail(t, "m_trans", -1, c.trans, seen_trans);
        report.fail(t, "m_err_sum", -1, c.err_sum, seen_sum);
      }
      ++stats_checked;
    }
    survivors_checked = false;

    if (t < 1) {
      dut->clk = 0;
      dut->eval();
      continue;
    }

    // word sampled at the last edge, with the bank named by its own version
    const int w = t - 1;
    const Table& table = banks[w][versions[w]];
    const bool out_valid = valids[w] && rst_n[w] && rst_n[t];
    if (dut->m_valid != out_valid) report.fail(t, "m_valid", -1, out_valid, dut->m_valid);
    if (int(dut->m_version) != versions[w]) report.fail(t, "m_version", -1, versions[w], dut->m_version);

    // only the first words after power-up have no defined previous decision
    if (w <= 1) seeds = {0, 1, 2, 3};
    std::vector<Candidate> candidates;
    for (int seed : seeds) {
      Candidate c;
      c.seed = seed;
      c.dec.resize(kLanes);
      c.err.resize(kLanes);
      slicer.previous = seed;
      slicer.step(words[w].data(), table.expected, table.threshold, c.dec.data(), c.err.data(), &c.trans,
                  &c.err_sum);
      candidates.push_back(c);
    }

    if (w >= 1) {
      std::vector<Candidate> matching;
      for (const auto& c : candidates) {
        bool same = true;
        for (int n = 0; n < kLanes && same; ++n) {
          same = bench::get(dut->m_dec, n, kSymW) == c.dec[n] &&
                 bench::to_signed(bench::get(dut->m_err, n, kErrW), kErrW) == c.err[n];
        }
        if (same) matching.push_back(c);
      }
      if (matching.empty()) {
        const Candidate& c = candidates.front();
        for (int n = 0; n < kLanes; ++n) {
          const int seen_dec = int(bench::get(dut->m_dec, n, kSymW));
          if (seen_dec != c.dec[n]) report.fail(t, "m_dec", n, c.dec[n], seen_dec);
          const int seen_err = bench::to_signed(bench::get(dut->m_err, n, kErrW), kErrW);
          if (seen_err != c.err[n]) report.fail(t, "m_err", n, c.err[n], seen_err);
        }
      }
      candidates = matching;
      survivors = matching;
      survivors_checked = true;

      // what the checked word exercised
      const Candidate& c = candidates.front();
      ++words_checked;
      valid_words += out_valid;
      quiet_words += c.trans == 0;
      for (int n = 0; n < kLanes; ++n) {
        err_high += c.err[n] == 127;
        err_low += c.err[n] == -128;
        const int p = n == 0 ? c.seed : c.dec[n - 1];
        for (int k = 0; k < 3; ++k) ties += words[w][n] == table.threshold[3 * p + k];
      }
      ++version_words[versions[w]];
      version_changes += versions[w] != last_version;
      last_version = versions[w];
      split_words += banks[w][0].level != banks[w][1].level || banks[w][0].rho != banks[w][1].rho;
      rho_min_words += table.rho == -128;
      rho_cap_words += table.rho == 96;
      unsorted_words += !std::is_sorted(table.level.begin(), table.level.end());
    }

    seeds.clear();
    for (const auto& c : candidates)
      if (std::find(seeds.begin(), seeds.end(), c.dec.back()) == seeds.end()) seeds.push_back(c.dec.back());

    dut->clk = 0;
    dut->eval();
  }

  report.require(valid_words > cycles / 4, "a quarter of the words valid");
  report.require(stats_checked > cycles / 4, "a quarter of the statistics checked");
  report.require(table_changes > 20, "twenty target changes");
  report.require(resets >= 2, "two resets in traffic");
  report.require(quiet_words > 0, "a word without transitions");
  report.require(err_high > 0 && err_low > 0, "both error rails");
  report.require(ties > 0, "a sample on a threshold");
  report.require(rho_min_words > 0 && rho_cap_words > 0, "rho at -128 and at 96");
  report.require(unsorted_words > 0, "unsorted targets");
  report.require(version_words[0] > 0 && version_words[1] > 0, "words of both versions");
  report.require(version_changes > 20, "twenty version changes between words");
  report.require(split_words > cycles / 4, "a quarter of the words with different banks");
  std::printf(
      "PASS arx_slicer lanes=%d seed=%u cycles=%d words=%d valid_words=%d stats=%d table_changes=%d resets=%d "
      "quiet_words=%d err_rails=%d/%d ties=%d rho_min_words=%d rho_cap_words=%d unsorted_words=%d "
      "version_words=%d/%d version_changes=%d split_words=%d\n",
      kLanes, options.seed, cycles, words_checked, valid_words, stats_checked, table_changes, resets, quiet_words,
      err_high, err_low, ties, rho_min_words, rho_cap_words, unsorted_words, version_words[0], version_words[1],
      version_changes, split_words);
  dut->final();
  return 0;
}
