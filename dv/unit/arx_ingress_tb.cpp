#include <array>
#include <memory>
#include <vector>

#include "Varx_ingress.h"
#include "arx_model.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kSampleW = 8;
constexpr int kOffsetW = 10;
constexpr int kGainW = 10;
constexpr int kCountW = 9;
// the last lanes take their gains from gain_tail, lane kLanes - kTail + i from entry i
constexpr int kTail = 4;

struct Corrections {
  std::array<int16_t, arx::kSlices> offset{};
  std::array<uint16_t, arx::kSlices> gain{};
  std::array<uint16_t, kTail> tail{};
  int serial = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_ingress", kLanes, options.seed};
  auto dut = std::make_unique<Varx_ingress>(context.get());
  bench::Random random(options.seed);

  const int cycles = options.cycles;
  const std::vector<bool> rst_n = bench::reset_pattern(random, cycles, cycles + 2);

  // corrections change now and then, each change a new serial number
  std::vector<Corrections> presented(cycles + 2);
  Corrections current;
  current.gain.fill(512);
  current.tail.fill(512);
  int serial = 0;
  int tail_leads = 0;
  for (int t = 0; t < cycles + 2; ++t) {
    if (t > 0 && random.chance(t % 1000 < 100 ? 1.0 : 1.0 / 40)) {
      const int mode = random.range(0, 2);
      for (int s = 0; s < arx::kSlices; ++s) {
        current.offset[s] = int16_t(mode == 0 ? random.range(-8, 8) : random.range(-512, 511));
        const int pick = random.range(0, 5);
        current.gain[s] = uint16_t(pick == 0 ? 0 : pick == 1 ? 1023 : pick == 2 ? 512 : random.range(300, 900));
      }
      current.serial = ++serial;
    }
    // the tail gains are the gains of their slices, but now and then, as in the cycle before a gain
    // write reaches the slices, one cycle with gains of their own
    const bool lead = random.chance(1.0 / 20);
    for (int i = 0; i < kTail; ++i) {
      const uint16_t own = current.gain[(kLanes - kTail + i) % arx::kSlices];
      current.tail[i] = lead ? uint16_t(random.range(0, 1023)) : own;
    }
    tail_leads += lead;
    presented[t] = current;
  }

  std::vector<std::vector<int8_t>> words(cycles + 1, std::vector<int8_t>(kLanes));
  std::vector<bool> valids(cycles + 1, false);
  std::vector<int16_t> expected(kLanes);
  std::vector<uint8_t> flags(kLanes);
  std::vector<int> counts(cycles + 1, 0);
  int words_checked = 0, valid_words = 0, counts_checked = 0, changed_words = 0;
  int flagged = 0, clamped = 0, resets = 0;

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < cycles; ++t) {
    const bool rails = random.chance(0.3);
    for (auto& x : words[t]) {
      if (rails && random.chance(0.5))
        x = int8_t(random.chance(0.5) ? 127 : -128);
      else
        x = int8_t(random.range(-128, 127));
    }
    valids[t] = random.chance(0.8);
    if (t > 0 && !rst_n[t] && rst_n[t - 1]) ++resets;

    dut->rst_n = rst_n[t];
    dut->s_valid = valids[t];
    for (int n = 0; n < kLanes; ++n) bench::put(dut->s_data, n, kSampleW, words[t][n]);
    for (int s = 0; s < arx::kSlices; ++s) {
      bench::put(dut->offset, s, kOffsetW, presented[t].offset[s]);
      bench::put(dut->gain, s, kGainW, presented[t].gain[s]);
    }
    for (int i = 0; i < kTail; ++i) bench::put(dut->gain_tail, i, kGainW, presented[t].tail[i]);
    dut->clk = 1;
    dut->eval();

    // every word is corrected with the offset and gain presented at the edge after it is sampled
    if (t > 0) {
      const int w = t - 1;
      const bool out_valid = valids[w] && rst_n[w] && rst_n[t];
      if (dut->m_valid != out_valid) report.fail(t, "m_valid", -1, out_valid, dut->m_valid);
      const Corrections& c = presented[t];
      counts[w] = arx::ingress_word(kLanes, words[w].data(), c.offset.data(), c.gain.data(),
                                    expected.data(), flags.data());
      for (int n = kLanes - kTail; n < kLanes; ++n) {
        bool flagged = false;
        expected[n] = int16_t(arx::ingress_sample(words[w][n], c.offset[n % arx::kSlices],
                                                  c.tail[n - (kLanes - kTail)], &flagged));
        counts[w] += int(flagged) - int(flags[n]);
        flags[n] = flagged;
      }
      for (int n = 0; n < kLanes; ++n) {
        const int seen = bench::to_signed(bench::get(dut->m_data, n, kSampleW), kSampleW);
        if (seen != expected[n]) report.fail(t, "m_data", n, expected[n], seen);
        const int seen_flag = int(bench::get(dut->m_sat, n, 1));
        if (seen_flag != flags[n]) report.fail(t, "m_sat", n, flags[n], seen_flag);
        clamped += flags[n] && words[w][n] != 127 && words[w][n] != -128;
      }
      flagged += counts[w];
      ++words_checked;
      valid_words += out_valid;
      changed_words += presented[t].serial != presented[t - 1].serial;
    }

    // the count register is one stage behind and clears in reset
    if (t > 1) {
      const int expected_count = rst_n[t] ? counts[t - 2] : 0;
      const int seen_count = int(dut->m_sat_count);
      if (seen_count != expected_count) report.fail(t, "m_sat_count", -1, expected_count, seen_count);
      ++counts_checked;
    }

    dut->clk = 0;
    dut->eval();
  }

  report.require(valid_words > cycles / 3, "a third of the words valid");
  report.require(changed_words > 100, "a hundred words with new corrections");
  report.require(resets >= 2, "two resets in traffic");
  report.require(clamped > 0, "a clamp without a rail input");
  report.require(serial > 10, "ten correction changes");
  report.require(tail_leads > 10, "ten cycles with tail gains of their own");
  std::printf(
      "PASS arx_ingress lanes=%d seed=%u cycles=%d words=%d valid_words=%d counts=%d flagged=%d "
      "clamped=%d changes=%d changed_words=%d tail_leads=%d resets=%d\n",
      kLanes, options.seed, cycles, words_checked, valid_words, counts_checked, flagged, clamped, serial,
      changed_words, tail_leads, resets);
  dut->final();
  return 0;
}
