#include <memory>
#include <vector>

#include "Varx_decode.h"
#include "arx_model.h"
#include "arx_unit_bench.h"
#include "verilated.h"

#ifndef ARX_LANES
#error "ARX_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = ARX_LANES;
constexpr int kSymW = 2;
constexpr int kRelW = 2;

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const bench::Options options = bench::parse(argc, argv);
  const bench::Report report{"arx_decode", kLanes, options.seed};
  auto dut = std::make_unique<Varx_decode>(context.get());
  bench::Random random(options.seed);

  const int cycles = options.cycles;
  const std::vector<bool> rst_n = bench::reset_pattern(random, cycles, cycles + 8);

  std::vector<uint8_t> dec(kLanes), rel(kLanes), bits(kLanes);
  int last_symbol = -1;
  int words_checked = 0, valid_words = 0, precoded_words = 0, swapped_words = 0, dropped_words = 0;
  int wrapped_sums = 0, resets = 0;
  double p_valid = 0.8, p_link = 0.9, p_precode = 0.5, p_swap = 0.5;

  dut->clk = 0;
  dut->eval();
  for (int t = 0; t < cycles; ++t) {
    if (t % 100 == 0) {
      p_valid = random.chance(0.3) ? 1.0 : random.range(0, 10) / 10.0;
      p_link = random.chance(0.3) ? 1.0 : random.range(0, 10) / 10.0;
      p_precode = random.range(0, 2) / 2.0;
      p_swap = random.range(0, 2) / 2.0;
    }
    if (t > 0 && !rst_n[t] && rst_n[t - 1]) ++resets;

    // one level for whole words now and then
    const bool flat = random.chance(0.05);
    const int flat_level = random.range(0, 3);
    for (int n = 0; n < kLanes; ++n) {
      dec[n] = uint8_t(flat ? flat_level : random.range(0, 3));
      rel[n] = uint8_t(random.range(0, 3));
      bench::put(dut->s_dec, n, kSymW, dec[n]);
      bench::put(dut->s_rel, n, kRelW, rel[n]);
    }
    const bool valid = random.chance(p_valid);
    const bool link = random.chance(p_link);
    const bool precode = random.chance(p_precode);
    const bool swap = random.chance(p_swap);
    dut->rst_n = rst_n[t];
    dut->s_valid = valid;
    dut->link_up = link;
    dut->cfg_precode = precode;
    dut->cfg_bit_swap = swap;
    dut->clk = 1;
    dut->eval();

    const bool out_valid = valid && link && rst_n[t];
    if (dut->m_valid != out_valid) report.fail(t, "m_valid", -1, out_valid, dut->m_valid);

    // lane 0 of the first word has no previous symbol when precoded
    arx::Decoder decoder(kLanes);
    decoder.previous = last_symbol < 0 ? 0 : last_symbol;
    decoder.step(dec.data(), precode, swap, bits.data());
    for (int n = 0; n < kLanes; ++n) {
      if (n == 0 && precode && last_symbol < 0) continue;
      const uint32_t seen = bench::get(dut->m_data, n, kSymW);
      if (seen != bits[n]) report.fail(t, "m_data", n, bits[n], seen);
      const uint32_t seen_rel = bench::get(dut->m_rel, n, kRelW);
      if (seen_rel != rel[n]) report.fail(t, "m_rel", n, rel[n], seen_rel);
      if (precode && (n == 0 ? last_symbol : dec[n - 1]) + dec[n] > 3) ++wrapped_sums;
    }

    // independent check of the gray code and bit order on lane 1
    {
      const int g = precode ? (dec[0] + dec[1]) & 3 : dec[1];
      static const int gray[4] = {0, 1, 3, 2};
      const int b = swap ? ((gray[g] & 1) << 1) | (gray[g] >> 1) : gray[g];
      if (bits[1] != b) report.fail(t, "model gray code", 1, b, bits[1]);
    }

    last_symbol = dec[kLanes - 1];
    ++words_checked;
    valid_words += out_valid;
    precoded_words += precode;
    swapped_words += swap;
    dropped_words += valid && !link && rst_n[t];

    dut->clk = 0;
    dut->eval();
  }

  report.require(valid_words > cycles / 4, "a quarter of the words valid");
  report.require(precoded_words > 100 && swapped_words > 100, "precoded and swapped words");
  report.require(dropped_words > 10, "valid words dropped by link_up");
  report.require(wrapped_sums > 0, "a precoder sum that wraps");
  report.require(resets >= 2, "two resets in traffic");
  std::printf(
      "PASS arx_decode lanes=%d seed=%u cycles=%d words=%d valid=%d precoded=%d swapped=%d dropped=%d "
      "resets=%d\n",
      kLanes, options.seed, cycles, words_checked, valid_words, precoded_words, swapped_words, dropped_words,
      resets);
  dut->final();
  return 0;
}
