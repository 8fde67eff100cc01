#include <cstdio>
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <random>
#include <vector>

#include "arx_model.h"

namespace {

int failures = 0;
int checks = 0;

void expect(long seen, long expected, const char* what, int index = -1) {
  ++checks;
  if (seen == expected) return;
  ++failures;
  std::printf("FAIL %s", what);
  if (index >= 0) std::printf(" [%d]", index);
  std::printf(": expected %ld, seen %ld\n", expected, seen);
}

void test_helpers() {
  expect(arx::shift_right(-1, 1), -1, "shift -1");
  expect(arx::shift_right(-3, 1), -2, "shift -3");
  expect(arx::shift_right(3, 1), 1, "shift 3");
  expect(arx::saturate(200, 8), 127, "sat high");
  expect(arx::saturate(-200, 8), -128, "sat low");
  expect(arx::sign_extend(0x3ff, 10), -1, "sign extend");
  expect(arx::sign_extend(0x1ff, 10), 511, "sign extend positive");
}

void test_ingress() {
  bool sat = false;
  expect(arx::ingress_sample(1, 0, 512, &sat), 1, "ingress unity");
  expect(sat, 0, "ingress unity flag");
  expect(arx::ingress_sample(-1, 0, 512, &sat), -1, "ingress unity negative");

  // half an LSB rounds up on both sides of zero
  expect(arx::ingress_sample(0, -2, 512, &sat), 1, "ingress +0.5");
  expect(arx::ingress_sample(0, 2, 512, &sat), 0, "ingress -0.5");
  expect(arx::ingress_sample(0, 6, 512, &sat), -1, "ingress -1.5");
  expect(arx::ingress_sample(10, 1, 512, &sat), 10, "ingress -0.25");

  // gain 1.5 and offset
  expect(arx::ingress_sample(10, 8, 768, &sat), 12, "ingress gain 1.5");
  expect(arx::ingress_sample(7, 0, 768, &sat), 11, "ingress 10.5 rounds up");

  // clamp and rails
  expect(arx::ingress_sample(100, 0, 1023, &sat), 127, "ingress clamp");
  expect(sat, 1, "ingress clamp flag");
  expect(arx::ingress_sample(-100, 0, 1023, &sat), -128, "ingress clamp low");
  expect(sat, 1, "ingress clamp low flag");
  expect(arx::ingress_sample(127, 0, 512, &sat), 127, "ingress rail");
  expect(sat, 1, "ingress rail flag");
  expect(arx::ingress_sample(127, 400, 512, &sat), 27, "ingress rail corrected");
  expect(sat, 1, "ingress rail corrected flag");
  expect(arx::ingress_sample(-128, 0, 0, &sat), 0, "ingress rail gain 0");
  expect(sat, 1, "ingress rail gain 0 flag");
  expect(arx::ingress_sample(126, 0, 512, &sat), 126, "ingress below rail");
  expect(sat, 0, "ingress below rail flag");
  expect(arx::ingress_sample(-127, 0, 512, &sat), -127, "ingress above rail");
  expect(sat, 0, "ingress above rail flag");

  // extremes of the correction fields
  expect(arx::ingress_sample(-128, 511, 1023, &sat), -128, "ingress most negative v");
  expect(arx::ingress_sample(126, -512, 1023, &sat), 127, "ingress most positive v");

  // slice mapping
  const int lanes = 72;
  std::vector<int8_t> adc(lanes, 20);
  std::vector<int16_t> out(lanes);
  std::vector<uint8_t> flags(lanes);
  int16_t offset[arx::kSlices] = {};
  uint16_t gain[arx::kSlices];
  for (int s = 0; s < arx::kSlices; ++s) gain[s] = 512;
  offset[5] = 8;
  gain[7] = 1024 - 1;
  adc[10] = 127;
  const int count = arx::ingress_word(lanes, adc.data(), offset, gain, out.data(), flags.data());
  expect(out[5], 18, "slice 5 offset");
  expect(out[41], 18, "slice 5 offset second pass");
  expect(out[7], 40, "slice 7 gain");
  expect(out[43], 40, "slice 7 gain second pass");
  expect(out[6], 20, "slice 6 untouched");
  expect(count, 1, "word saturation count");
  expect(flags[10], 1, "word saturation lane");
}

void test_ffe() {
  const int lanes = 36;
  arx::Ffe ffe(lanes);
  int16_t coef[arx::kTaps];
  for (int k = -4; k < 12; ++k) coef[k + 4] = int16_t(4 * (k + 5));

  // impulse of 64 at sample p gives y = k + 5 on lane p + 4 + k
  const int p = 27;
  std::vector<int16_t> x(lanes, 0), y(lanes);
  x[p] = 64;
  ffe.step(x.data(), coef, y.data());
  for (int n = 0; n < lanes; ++n) {
    const int k = n - 4 - p;
    expect(y[n], (k >= -4 && k < 12) ? k + 5 : 0, "impulse", n);
  }
  std::vector<int16_t> zero(lanes, 0);
  ffe.step(zero.data(), coef, y.data());
  for (int n = 0; n < lanes; ++n) {
    const int k = n + lanes - 4 - p;
    expect(y[n], (k >= -4 && k < 12) ? k + 5 : 0, "impulse tail", n);
  }
  ffe.step(zero.data(), coef, y.data());
  for (int n = 0; n < lanes; ++n) expect(y[n], 0, "impulse gone", n);

  // rounding of the accumulator at one half
  int16_t window[arx::kTaps] = {};
  int16_t single[arx::kTaps] = {};
  window[11 - 0] = 1;
  single[4] = 128;
  expect(arx::Ffe::output(window, single), 1, "round +0.5");
  window[11] = -1;
  expect(arx::Ffe::output(window, single), 0, "round -0.5");
  single[4] = 129;
  expect(arx::Ffe::output(window, single), -1, "round -0.504");
  single[4] = 127;
  window[11] = 1;
  expect(arx::Ffe::output(window, single), 0, "round +0.496");
  single[4] = 384;
  expect(arx::Ffe::output(window, single), 2, "round +1.5");

  // the precursor tap -4 reads the newest sample
  int16_t pre[arx::kTaps] = {};
  pre[0] = 256;
  int16_t ramp[arx::kTaps];
  for (int j = 0; j < arx::kTaps; ++j) ramp[j] = int16_t(j + 1);
  expect(arx::Ffe::output(ramp, pre), 16, "tap -4 newest");
  int16_t post[arx::kTaps] = {};
  post[15] = 256;
  expect(arx::Ffe::output(ramp, post), 1, "tap 11 oldest");

  // saturation with every tap at an extreme
  int16_t rail[arx::kTaps];
  int16_t low[arx::kTaps], high[arx::kTaps];
  for (int j = 0; j < arx::kTaps; ++j) {
    low[j] = -512;
    high[j] = 511;
    rail[j] = -128;
  }
  expect(arx::Ffe::output(rail, low), 511, "sat from +1048576");
  expect(arx::Ffe::output(rail, high), -512, "sat from -1046528");
  for (int j = 0; j < arx::kTaps; ++j) rail[j] = 127;
  expect(arx::Ffe::output(rail, low), -512, "sat from -1040384");
  expect(arx::Ffe::output(rail, high), 511, "sat from +1038352");

  // just inside the output range
  int16_t edge[arx::kTaps] = {};
  edge[11] = 127;
  int16_t big[arx::kTaps] = {};
  big[4] = 511;
  expect(arx::Ffe::output(edge, big), 254, "no sat 127 x 511");
}

void test_slicer() {
  int16_t E[16], th[12];
  const arx::Settings d = arx::Settings::defaults();
  arx::Model::expected_table(d.level, 0, E, th);
  for (int i = 0; i < 4; ++i) {
    expect(th[3 * i + 0], -64, "default th0", i);
    expect(th[3 * i + 1], 0, "default th1", i);
    expect(th[3 * i + 2], 64, "default th2", i);
    for (int j = 0; j < 4; ++j) expect(E[4 * i + j], d.level[j], "default E", 4 * i + j);
  }
  expect(arx::Slicer::decide(-64, 0, th), 0, "tie goes low");
  expect(arx::Slicer::decide(-63, 0, th), 1, "above th0");
  expect(arx::Slicer::decide(0, 0, th), 1, "tie at zero");
  expect(arx::Slicer::decide(65, 0, th), 3, "above th2");

  // rho 0.5: shifts -48, -16, 16, 48 (rounded at one half toward plus infinity)
  arx::Model::expected_table(d.level, 64, E, th);
  expect(E[0], -144, "E00 rho 0.5");
  expect(E[15], 144, "E33 rho 0.5");
  expect(E[4 * 1 + 2], 16, "E12 rho 0.5");
  expect(E[4 * 2 + 1], -16, "E21 rho 0.5");
  expect(th[0], -112, "th00 rho 0.5");
  expect(th[3 * 3 + 2], 112, "th32 rho 0.5");
  expect(th[3 * 1 + 1], -16, "th11 rho 0.5");

  // rho -1 at the most negative target, and clamping of E but not of th
  int16_t level[4] = {-512, -200, 511, 511};
  arx::Model::expected_table(level, -128, E, th);
  expect(E[0], 0, "E00 rho -1");
  expect(E[4 * 0 + 3], 511, "E03 rho -1 clamps");
  expect(E[4 * 3 + 3], 0, "E33 rho -1");
  expect(th[0], -356 + 512, "th00 rho -1");
  expect(th[3 * 3 + 0], -356 - 511, "th30 rho -1");
  level[0] = -96;
  level[1] = -31;
  arx::Model::expected_table(level, 127, E, th);
  expect(th[0], -64 - 95, "theta floors -63.5");
  expect(E[4 * 3 + 3], 511, "E33 clamps");
  expect(th[3 * 3 + 2], 511 + 507, "th32 not clamped");

  // the prefix chain depends on the seed
  arx::Model::expected_table(d.level, 64, E, th);
  arx::Slicer slicer(4);
  const int16_t y[4] = {10, 10, 511, -512};
  uint8_t dec[4];
  int16_t err[4];
  int trans = 0, err_sum = 0;
  slicer.previous = 0;
  slicer.step(y, E, th, dec, err, &trans, &err_sum);
  expect(dec[0], 2, "seed 0 lane 0");
  expect(err[0], 10 - 32 + 48, "seed 0 lane 0 err");
  expect(dec[1], 1, "seed 0 lane 1");
  expect(err[1], 10 - (-32 + 16), "seed 0 lane 1 err");
  expect(dec[2], 3, "lane 2");
  expect(err[2], 127, "lane 2 err sat");
  expect(dec[3], 0, "lane 3");
  expect(err[3], -128, "lane 3 err sat");
  expect(trans, 4, "trans seed 0");
  expect(err_sum, 26 + 26 + 127 + 128, "err sum seed 0");
  expect(slicer.previous, 0, "carried decision");
  slicer.previous = 3;
  slicer.step(y, E, th, dec, err, &trans, &err_sum);
  expect(dec[0], 1, "seed 3 lane 0");
  expect(err[0], 10 - (-32 + 48), "seed 3 lane 0 err");
  expect(dec[1], 2, "seed 3 lane 1");
  expect(trans, 4, "trans seed 3");
  const int16_t flat[4] = {-200, -200, -200, -200};
  slicer.previous = 0;
  slicer.step(flat, E, th, dec, err, &trans, &err_sum);
  expect(trans, 0, "no transitions");
}

void test_decoder() {
  expect(arx::Decoder::gray(0), 0, "gray 0");
  expect(arx::Decoder::gray(1), 1, "gray 1");
  expect(arx::Decoder::gray(2), 3, "gray 2");
  expect(arx::Decoder::gray(3), 2, "gray 3");

  arx::Decoder plain(4);
  const uint8_t dec[4] = {0, 1, 2, 3};
  uint8_t bits[4];
  plain.step(dec, false, false, bits);
  expect(bits[2], 3, "level 2 bits");
  expect(bits[3], 2, "level 3 bits");
  plain.step(dec, false, true, bits);
  expect(bits[1], 2, "swap level 1");
  expect(bits[3], 1, "swap level 3");
  expect(bits[2], 3, "swap level 2");

  // a precoded stream decodes, and one wrong line symbol breaks exactly two data symbols
  const int lanes = 8;
  const int words = 6;
  std::mt19937 rng(3);
  std::vector<int> data(lanes * words), line(lanes * words);
  int last = 0;
  for (int i = 0; i < lanes * words; ++i) {
    data[i] = int(rng() & 3);
    line[i] = (data[i] - last + 4) & 3;
    last = line[i];
  }
  for (int wrong = -1; wrong < lanes * words; wrong += 5) {
    arx::Decoder decoder(lanes);
    decoder.previous = 0;
    int errors = 0;
    for (int w = 0; w < words; ++w) {
      uint8_t d[lanes], b[lanes];
      for (int n = 0; n < lanes; ++n) {
        const int i = w * lanes + n;
        d[n] = uint8_t(line[i] ^ (i == wrong ? 1 : 0));
      }
      decoder.step(d, true, false, b);
      for (int n = 0; n < lanes; ++n) {
        const int i = w * lanes + n;
        const bool bad = b[n] != arx::Decoder::gray(data[i]);
        errors += bad;
        if (bad && i != wrong && i != wrong + 1) expect(i, wrong, "error outside the pair");
      }
    }
    const int pair = wrong < 0 ? 0 : (wrong == lanes * words - 1 ? 1 : 2);
    expect(errors, pair, "precoder pair errors", wrong);
  }
}

void test_ted() {
  arx::Word previous, current;
  const int lanes = 36;
  previous.dec.assign(lanes, 0);
  previous.err.assign(lanes, 0);
  current.dec.assign(lanes, 0);
  current.err.assign(lanes, 0);
  previous.dec[34] = 3;
  previous.err[35] = 5;
  current.dec[0] = 1;
  current.err[1] = -2;
  current.dec[2] = 2;
  current.err[10] = 7;
  current.dec[9] = 3;
  int slice[arx::kSlices];
  const int total = arx::ted(previous, current, slice);
  expect(slice[31], 5 * (3 - 1), "tail lane slice 31");
  expect(slice[33], -2 * (1 - 2), "lane 1 slice 33");
  expect(slice[6], 7 * 3, "lane 10 slice 6");
  expect(total, 10 + 2 + 21, "ted total");
}

void test_retime() {
  expect(arx::retime_estimate(100, 200, 300, 266, 15), 4, "estimate 4.87");
  expect(arx::retime_estimate(-100, -200, -300, 266, 15), -5, "estimate -4.87");
  expect(arx::retime_estimate(55296, 55296, 55296, 1023, 0), 32767, "estimate clamps high");
  expect(arx::retime_estimate(-55296, -55296, -55296, 1023, 0), -32768, "estimate clamps low");
  expect(arx::retime_estimate(1, 0, 0, 1, 1), 0, "estimate 0.5 floors");
  expect(arx::Settings::defaults(144).retime_gain, 133, "gain large");
  expect(arx::Settings::defaults(72).retime_gain, 266, "gain small");

  const arx::Settings d = arx::Settings::defaults();
  int16_t c[16];
  arx::retime_table(256, d.level, c);
  expect(c[4 * 0 + 3], 127, "c03 clamps");
  expect(c[4 * 3 + 0], -128, "c30 clamps");
  expect(c[4 * 1 + 2], 64, "c12");
  expect(c[4 * 2 + 1], -64, "c21");
  expect(c[4 * 2 + 2], 0, "c22");
  arx::retime_table(-3, d.level, c);
  expect(c[4 * 0 + 1], -1, "c01 -0.75 floors");
  expect(c[4 * 1 + 0], 0, "c10 0.75 floors");

  arx::retime_table(256, d.level, c);
  const int16_t y[3] = {10, 20, 500};
  const uint8_t dec[3] = {1, 2, 3};
  int16_t out[3];
  arx::retime_word(3, y, dec, 0, 3, nullptr, nullptr, c, out);
  expect(out[0], 137, "lane 0 uses the word before");
  expect(out[1], 147, "lane 1");
  expect(out[2], 511, "last lane uses the word after and clamps");

  // every lane of this word has a correction of 127 or -128, and the lanes whose main-tap sample
  // (n - 4, from the word before for n < 4) is saturated keep y
  const int16_t zero[8] = {};
  const uint8_t steps[8] = {0, 0, 3, 3, 0, 0, 3, 3};
  const uint8_t sat[8] = {1, 0, 0, 1, 0, 0, 0, 1};
  const uint8_t sat_before[8] = {1, 1, 1, 1, 0, 1, 0, 0};
  const int corrected[8] = {-128, 127, 127, -128, -128, 127, 127, -128};
  int16_t lanes_out[8];
  arx::retime_word(8, zero, steps, 3, 0, sat, sat_before, c, lanes_out);
  for (int n = 0; n < 8; ++n) {
    const bool clipped = n == 1 || n == 4 || n == 7;
    expect(lanes_out[n], clipped ? 0 : corrected[n], "lane with a saturated main-tap sample", n);
  }
  arx::retime_word(8, zero, steps, 3, 0, sat, nullptr, c, lanes_out);
  for (int n = 0; n < 4; ++n) expect(lanes_out[n], corrected[n], "no word before", n);
}

void test_model_retime() {
  const int lanes = 72;
  const int16_t levels[4] = {-96, -32, 32, 96};
  std::mt19937 rng(9);
  std::vector<int8_t> adc(lanes);
  arx::Word word, previous;

  // clean levels give no error, no detector output and no correction, once the zero history of
  // the first word has left the three detector sums
  arx::Model clean(lanes);
  for (int w = 0; w < 6; ++w) {
    for (int n = 0; n < lanes; ++n) adc[n] = int8_t(levels[rng() & 3]);
    clean.step(adc.data(), word);
    expect(clean.has_finished(), w > 0, "finished after two words", w);
    if (w > 2) {
      const arx::Word& done = clean.finished();
      expect(done.timing, 0, "clean timing", w);
      for (int n = 0; n < lanes; ++n) {
        expect(done.y[n], previous.y[n], "finished word is the one before", n);
        expect(done.y_corrected[n], done.y[n], "clean y unchanged", n);
        expect(done.final_dec[n], done.dec[n], "clean final decisions", n);
        expect(done.bits[n], arx::Decoder::gray(done.final_dec[n]), "clean bits", n);
      }
    }
    previous = word;
  }

  // with noisy levels, word 2 is corrected from the sums and decisions of words 1 to 3
  arx::Model model(lanes);
  std::vector<arx::Word> words;
  for (int w = 0; w < 4; ++w) {
    for (int n = 0; n < lanes; ++n) adc[n] = int8_t(levels[rng() & 3] + int(rng() % 31) - 15);
    model.step(adc.data(), word);
    words.push_back(word);
  }
  const arx::Word& done = model.finished();
  const arx::Settings d = arx::Settings::defaults(lanes);
  // the gain applies times the reciprocal of the signal scale, 63 at the reset targets
  expect(arx::signal_recip(d.level), 63, "reciprocal at the reset targets");
  const int scaled_gain = (d.retime_gain * arx::signal_recip(d.level)) >> 6;
  const int timing = arx::retime_estimate(words[1].ted, words[2].ted, words[3].ted, scaled_gain, 15);
  expect(done.timing, timing, "timing of word 2");
  expect(timing != 0, 1, "a nonzero correction");
  int16_t c[16];
  arx::retime_table(timing, d.level, c);
  for (int n = 0; n < lanes; ++n) {
    const int before = n == 0 ? words[1].dec[lanes - 1] : words[2].dec[n - 1];
    const int after = n == lanes - 1 ? words[3].dec[0] : words[2].dec[n + 1];
    const int expected = std::max(-512, std::min(511, words[2].y[n] + c[4 * before + after]));
    expect(done.y_corrected[n], expected, "corrected lane", n);
  }
  int slice[arx::kSlices];
  expect(words[2].ted, arx::ted(words[1], words[2], slice), "word ted");
}

// the seven-weight formula lane by lane, in floating point, without the model's helpers
int direct_slope(int y, int timing, const int8_t weight[arx::kSlopeWeights],
                 const int16_t level[arx::kLevels], const int decision[arx::kSlopeWeights]) {
  auto clamp = [](double value) { return std::min(511.0, std::max(-512.0, value)); };
  double sum = 4.0 * y + 2.0;
  for (int k = 0; k < arx::kSlopeWeights; ++k) {
    const double product = double(timing) * weight[k];
    sum += clamp(std::floor((product * level[decision[k]] + 2048.0) / 4096.0));
  }
  return int(clamp(std::floor(sum / 4.0)));
}

// decisions n - 3 to n + 3 of lane n, taken from the neighbouring words at the edges
void slope_decisions(int lanes, int n, const uint8_t* dec, const uint8_t* before,
                     const uint8_t* after, int decision[arx::kSlopeWeights]) {
  for (int k = -arx::kSlopeReach; k <= arx::kSlopeReach; ++k) {
    const int m = n + k;
    decision[k + arx::kSlopeReach] =
        m < 0 ? before[lanes + m] : m >= lanes ? after[m - lanes] : dec[m];
  }
}

void test_slope() {
  const arx::Settings d = arx::Settings::defaults(288);
  const int reset[arx::kSlopeWeights] = {-8, 9, -70, 22, 60, -24, 9};
  for (int k = 0; k < arx::kSlopeWeights; ++k)
    expect(d.slope_weight[k], reset[k], "reset weight", k - arx::kSlopeReach);
  expect(arx::slope_wide(144), 0, "two neighbours at 144 lanes");
  expect(arx::slope_wide(288), 1, "seven weights at 288 lanes");

  // entries round half up to quarter LSB
  expect(arx::slope_entry(-1, 64, -32), 1, "entry +0.5 rounds up");
  expect(arx::slope_entry(-1, 64, 32), 0, "entry -0.5 rounds up");
  expect(arx::slope_entry(1, 64, -33), -1, "entry -0.52");
  expect(arx::slope_entry(-5, -21, 96), 2, "entry 2.46");
  expect(arx::slope_entry(-5, 21, 96), -2, "entry -2.46");
  expect(arx::slope_entry(100, 0, 511), 0, "zero weight");

  // with w = 1 and T = 64 the entry is t, so the clamp shows at +-512
  expect(arx::slope_entry(511, 64, 64), 511, "entry 511");
  expect(arx::slope_entry(512, 64, 64), 511, "entry 512 clamps");
  expect(arx::slope_entry(-512, 64, 64), -512, "entry -512");
  expect(arx::slope_entry(-513, 64, 64), -512, "entry -513 clamps");
  expect(arx::slope_entry(32767, 127, 511), 511, "largest entry clamps high");
  expect(arx::slope_entry(32767, -128, -512), 511, "largest product of negatives");
  expect(arx::slope_entry(-32768, -128, -512), -512, "p = 2^22 at T = -512");
  expect(arx::slope_entry(-32768, 127, 511), -512, "entry clamps low");

  int16_t entry[arx::kSlopeWeights * arx::kLevels];
  arx::slope_table(-5, d.slope_weight, d.level, entry);
  for (int k = 0; k < arx::kSlopeWeights; ++k)
    for (int j = 0; j < arx::kLevels; ++j)
      expect(entry[4 * k + j], arx::slope_entry(-5, d.slope_weight[k], d.level[j]), "table entry",
             4 * k + j);
  expect(entry[4 * 0 + 3], 1, "e[-3][3] of the reset weights");
  expect(entry[4 * 6 + 3], -1, "e[+3][3] of the reset weights");

  // the sum of quarter LSB floors after adding one half
  int16_t quarter[arx::kSlopeWeights * arx::kLevels] = {};
  quarter[4 * 3 + 1] = -2;
  quarter[4 * 3 + 2] = -3;
  quarter[4 * 3 + 3] = 5;
  const int pick[3][arx::kSlopeWeights] = {{0, 0, 0, 1, 0, 0, 0}, {0, 0, 0, 2, 0, 0, 0},
                                           {0, 0, 0, 3, 0, 0, 0}};
  expect(arx::slope_lane(0, quarter, pick[0]), 0, "-2 quarters round to 0");
  expect(arx::slope_lane(0, quarter, pick[1]), -1, "-3 quarters round to -1");
  expect(arx::slope_lane(7, quarter, pick[2]), 8, "5 quarters round to 1");
}

// one weight at a time, w = 1 and t = 256, so lane n is y + T[d[n + k]]
void test_slope_edges() {
  const int lanes = 8;
  const int16_t level[4] = {-96, -32, 32, 96};
  const int16_t y[lanes] = {10, 10, 10, 10, 10, 10, 10, 10};
  const uint8_t dec[lanes] = {1, 2, 3, 0, 1, 2, 3, 0};
  const uint8_t before[lanes] = {0, 0, 0, 0, 0, 3, 1, 2};
  const uint8_t after[lanes] = {2, 3, 1, 0, 0, 0, 0, 0};
  int16_t entry[arx::kSlopeWeights * arx::kLevels];
  int16_t out[lanes];

  int8_t first[arx::kSlopeWeights] = {64, 0, 0, 0, 0, 0, 0};
  arx::slope_table(256, first, level, entry);
  expect(entry[3], 384, "e[-3][3] is 4 T");
  arx::slope_word(lanes, y, dec, before, after, nullptr, nullptr, entry, out);
  const int reach_back[lanes] = {106, -22, 42, -22, 42, 106, -86, -22};
  for (int n = 0; n < lanes; ++n)
    expect(out[n], reach_back[n], "k = -3 reaches the word before", n);

  int8_t last[arx::kSlopeWeights] = {0, 0, 0, 0, 0, 0, 64};
  arx::slope_table(256, last, level, entry);
  arx::slope_word(lanes, y, dec, before, after, nullptr, nullptr, entry, out);
  const int reach_ahead[lanes] = {-86, -22, 42, 106, -86, 42, 106, -22};
  for (int n = 0; n < lanes; ++n)
    expect(out[n], reach_ahead[n], "k = +3 reaches the word after", n);

  // no neighbouring words, decisions of 0
  arx::slope_word(lanes, y, dec, nullptr, nullptr, nullptr, nullptr, entry, out);
  for (int n = lanes - 3; n < lanes; ++n) expect(out[n], -86, "no word after", n);

  // every weight alone on every lane of a random word against the formula
  std::mt19937 rng(21);
  uint8_t random_dec[3][lanes];
  for (auto& word : random_dec)
    for (auto& symbol : word) symbol = uint8_t(rng() & 3);
  for (int k = 0; k < arx::kSlopeWeights; ++k) {
    int8_t alone[arx::kSlopeWeights] = {};
    alone[k] = 64;
    arx::slope_table(256, alone, level, entry);
    arx::slope_word(lanes, y, random_dec[1], random_dec[0], random_dec[2], nullptr, nullptr, entry,
                    out);
    for (int n = 0; n < lanes; ++n) {
      const int m = n + k - arx::kSlopeReach;
      const int symbol = m < 0 ? random_dec[0][lanes + m]
                         : m >= lanes ? random_dec[2][m - lanes] : random_dec[1][m];
      expect(out[n], 10 + level[symbol], "single weight", 100 * k + n);
    }
  }

  // a saturated main-tap sample keeps y, for n < 4 from the word before
  const uint8_t sat[lanes] = {1, 0, 0, 1, 0, 0, 0, 1};
  const uint8_t sat_before[lanes] = {1, 1, 1, 1, 0, 1, 0, 0};
  arx::slope_table(256, last, level, entry);
  arx::slope_word(lanes, y, dec, before, after, sat, sat_before, entry, out);
  for (int n = 0; n < lanes; ++n) {
    const bool clipped = n == 1 || n == 4 || n == 7;
    expect(out[n], clipped ? 10 : reach_ahead[n], "saturated main-tap sample", n);
  }
}

// the largest estimate and slope clamp every entry and then the sum, at lane 0 with decisions of
// the word before and at the last lane with decisions of the word after
void test_slope_clamps() {
  const int lanes = 8;
  const int16_t rails[4] = {-512, -171, 171, 511};
  const int8_t steepest[arx::kSlopeWeights] = {-128, -128, -128, 127, 127, 127, 127};
  const uint8_t low[lanes] = {0, 0, 0, 0, 0, 0, 0, 0};
  const uint8_t high[lanes] = {3, 3, 3, 3, 3, 3, 3, 3};
  const uint8_t dec[lanes] = {3, 3, 3, 3, 0, 0, 0, 3};
  int16_t entry[arx::kSlopeWeights * arx::kLevels];
  int16_t out[lanes];
  struct Case {
    int timing;
    int16_t first;
    int16_t last;
    int first_out;
    int last_out;
    const char* what;
  };
  const Case cases[] = {
      {32767, 511, -512, 511, 382, "7 x 511 on y = 511 clamps, on y = -512 not"},
      {32767, 0, 0, 511, 511, "7 x 511 on y = 0 clamps"},
      {-32768, 511, -512, -385, -512, "7 x -512 on y = 511, on y = -512 clamps"},
      {-32768, 0, 0, -512, -512, "7 x -512 on y = 0 clamps"},
  };
  for (const Case& c : cases) {
    arx::slope_table(c.timing, steepest, rails, entry);
    const int rail = c.timing > 0 ? 511 : -512;
    for (int k = 0; k < 3; ++k) expect(entry[4 * k + 0], rail, "entry on the low target", k);
    for (int k = 3; k < 7; ++k) expect(entry[4 * k + 3], rail, "entry on the high target", k);
    int16_t y[lanes] = {c.first, 0, 0, 0, 0, 0, 0, c.last};
    arx::slope_word(lanes, y, dec, low, high, nullptr, nullptr, entry, out);
    expect(out[0], c.first_out, c.what, 0);
    expect(out[lanes - 1], c.last_out, c.what, lanes - 1);
  }
  const int full[arx::kSlopeWeights] = {0, 0, 0, 3, 3, 3, 3};
  expect(direct_slope(511, -32768, steepest, rails, full), -385, "formula at the largest slope");
}

// seven weights against the formula, and the two-neighbour weights against the two-neighbour form
void test_slope_formula() {
  const int lanes = 288;
  std::mt19937 rng(23);
  std::vector<int16_t> y(lanes), out(lanes), two(lanes);
  std::vector<uint8_t> dec[3], sat[2];
  for (auto& word : dec) word.resize(lanes);
  for (auto& word : sat) word.resize(lanes);
  int16_t entry[arx::kSlopeWeights * arx::kLevels];
  int16_t correction[16];
  long compared = 0, neighbour_lanes = 0, clamped = 0, raised = 0;
  for (int trial = 0; trial < 400; ++trial) {
    const int mode = trial % 4;
    int16_t level[4];
    for (auto& value : level) value = int16_t(int(rng() % 1024) - 512);
    if (mode == 0) std::sort(level, level + 4);
    int8_t weight[arx::kSlopeWeights] = {0, 0, -64, 0, 64, 0, 0};
    if (mode >= 2)
      for (auto& value : weight) value = int8_t(int(rng() % 256) - 128);
    const int timing = mode == 3 ? (rng() & 1 ? 32767 : -32768) : int(rng() % 65536) - 32768;
    const int small_timing = int(rng() % 129) - 64;
    const int used = mode == 1 ? small_timing : timing;
    for (int n = 0; n < lanes; ++n) {
      y[n] = int16_t(int(rng() % 1024) - 512);
      for (auto& word : dec) word[n] = uint8_t(rng() & 3);
      for (auto& word : sat) word[n] = uint8_t(rng() % 20 == 0);
    }
    arx::slope_table(used, weight, level, entry);
    arx::slope_word(lanes, y.data(), dec[1].data(), dec[0].data(), dec[2].data(), sat[1].data(),
                    sat[0].data(), entry, out.data());
    for (int n = 0; n < lanes; ++n) {
      const int sample = n - arx::kMainTap;
      const bool clipped = sample >= 0 ? sat[1][sample] : sat[0][lanes + sample];
      int decision[arx::kSlopeWeights];
      slope_decisions(lanes, n, dec[1].data(), dec[0].data(), dec[2].data(), decision);
      const int direct = clipped ? y[n] : direct_slope(y[n], used, weight, level, decision);
      expect(out[n], direct, "seven weights against the formula", n);
      clamped += !clipped && (out[n] == 511 || out[n] == -512);
      ++compared;
    }

    // w[-1] = -64 and w[+1] = 64 give the two-neighbour correction or one LSB more, unless an
    // entry or the correction clamps
    if (mode != 0 && mode != 1) continue;
    arx::retime_table(used, level, correction);
    arx::retime_word(lanes, y.data(), dec[1].data(), dec[0][lanes - 1], dec[2][0], sat[1].data(),
                     sat[0].data(), correction, two.data());
    for (int n = 0; n < lanes; ++n) {
      int decision[arx::kSlopeWeights];
      slope_decisions(lanes, n, dec[1].data(), dec[0].data(), dec[2].data(), decision);
      const int before = decision[2], after = decision[4];
      const long exact = long(used) * (level[after] - level[before]);
      const bool inside = std::abs(long(used) * level[before]) < 32704 &&
                          std::abs(long(used) * level[after]) < 32704 && exact >= -128 * 256 &&
                          exact < 128 * 256;
      if (!inside) continue;
      const int difference = out[n] - two[n];
      expect(difference >= 0 && difference <= 1, 1, "two-neighbour weights match the old scale", n);
      raised += difference;
      ++neighbour_lanes;
    }
  }
  expect(compared > 100000, 1, "lanes compared with the formula");
  expect(clamped > 1000, 1, "clamped lanes compared with the formula");
  expect(neighbour_lanes > 10000 && raised > 0, 1, "lanes compared with the two-neighbour form");
}

// word 2 of a noisy run is corrected with the weights of its own settings, from the decisions of
// words 1 to 3, at 288 lanes, and the weights leave 144 lanes alone
void test_model_slope() {
  const int16_t levels[4] = {-96, -32, 32, 96};
  for (const int lanes : {144, 288}) {
    std::mt19937 rng(11);
    std::vector<int8_t> adc(lanes);
    arx::Model model(lanes);
    arx::Settings s = arx::Settings::defaults(lanes);
    const int8_t weights[arx::kSlopeWeights] = {5, -40, -90, 17, 100, -7, 60};
    std::vector<arx::Word> words;
    arx::Word word;
    for (int w = 0; w < 4; ++w) {
      if (w == 2) {
        std::copy(weights, weights + arx::kSlopeWeights, s.slope_weight);
        model.set(s);
      }
      for (int n = 0; n < lanes; ++n) adc[n] = int8_t(levels[rng() & 3] + int(rng() % 41) - 20);
      model.step(adc.data(), word);
      words.push_back(word);
    }
    expect(words[2].version, words[1].version, "new weights keep the version", lanes);
    const arx::Word& done = model.finished();
    const int scaled_gain = (s.retime_gain * arx::signal_recip(s.level)) >> 6;
    const int timing =
        arx::retime_estimate(words[1].ted, words[2].ted, words[3].ted, scaled_gain, 15);
    expect(done.timing, timing, "timing of word 2", lanes);
    int16_t c[16];
    arx::retime_table(timing, s.level, c);
    int changed = 0;
    for (int n = 0; n < lanes; ++n) {
      int expected = 0;
      if (lanes >= 288) {
        int decision[arx::kSlopeWeights];
        slope_decisions(lanes, n, words[2].dec.data(), words[1].dec.data(), words[3].dec.data(),
                        decision);
        expected = direct_slope(words[2].y[n], timing, weights, s.level, decision);
      } else {
        const int before = n == 0 ? words[1].dec[lanes - 1] : words[2].dec[n - 1];
        const int after = n == lanes - 1 ? words[3].dec[0] : words[2].dec[n + 1];
        expected = std::max(-512, std::min(511, words[2].y[n] + c[4 * before + after]));
      }
      expect(done.y_corrected[n], expected, lanes >= 288 ? "seven weights" : "two neighbours", n);
      changed += done.y_corrected[n] != words[2].y[n];
    }
    expect(changed > lanes / 4, 1, "lanes moved by the correction", lanes);
  }
}

void test_model() {
  const int lanes = 72;
  arx::Model model(lanes);
  std::mt19937 rng(5);
  std::vector<int8_t> last(lanes, 0), adc(lanes);
  arx::Word word;
  for (int w = 0; w < 4; ++w) {
    for (int n = 0; n < lanes; ++n) adc[n] = int8_t(int(rng() % 256) - 128);
    model.step(adc.data(), word);
    for (int n = 0; n < lanes; ++n) {
      expect(word.ingress[n], adc[n], "identity ingress", n);
      const int source = n < 4 ? last[lanes + n - 4] : adc[n - 4];
      if (w > 0 || n >= 4) expect(word.y[n], source, "identity ffe", n);
    }
    last = adc;
  }

  // settings apply from the next step
  arx::Settings s = arx::Settings::defaults();
  s.coef[arx::kMainTap] = 128;
  model.set(s);
  for (int n = 0; n < lanes; ++n) adc[n] = 40;
  model.step(adc.data(), word);
  expect(word.y[lanes - 1], 20, "new main tap");
}

// every lane of the first word with the new targets has its main-tap sample corrected with C'
void test_model_gain_switch() {
  const int lanes = 72;
  arx::Model model(lanes);
  std::mt19937 rng(8);
  std::vector<std::vector<int8_t>> adc(5, std::vector<int8_t>(lanes));
  for (auto& word : adc)
    for (auto& sample : word) sample = int8_t(int(rng() % 121) - 60);
  arx::Word word;
  for (int w = 0; w < 3; ++w) model.step(adc[w].data(), word);

  arx::Settings half = arx::Settings::defaults(lanes);
  for (auto& gain : half.gain) gain = 256;
  model.set(half);
  model.gain_switch(-256, word);
  for (int n = 0; n < lanes; ++n) {
    const int gain = n >= lanes - 4 ? 256 : 512;
    expect(word.ingress[n], arx::ingress_sample(adc[2][n], 0, gain, nullptr), "tail ingress", n);
    if (n >= 4) expect(word.y[n], adc[2][n - 4], "word before the switch", n);
  }

  model.step(adc[3].data(), word);
  for (int n = 0; n < lanes; ++n) {
    const int source = n < 4 ? adc[2][lanes + n - 4] : adc[3][n - 4];
    expect(word.y[n], arx::ingress_sample(source, 0, 256, nullptr), "main tap with C'", n);
  }
  const arx::Word& before = model.finished();
  for (int n = lanes - 4; n < lanes; ++n)
    expect(before.ingress[n], arx::ingress_sample(adc[2][n], 0, 256, nullptr),
           "finished tail ingress", n);

  // no switch leaves the tail with C
  model.step(adc[4].data(), word);
  for (int n = 0; n < 4; ++n)
    expect(word.y[n], arx::ingress_sample(adc[3][lanes + n - 4], 0, 256, nullptr),
           "main tap after the switch", n);
}

// lowest-cost paths by enumeration
struct Enumeration {
  int steps;
  std::vector<int> y;
  std::vector<const int16_t*> table;
  std::vector<int> clip = {};

  int side(int t) const { return clip.empty() ? 0 : clip[t]; }

  // the state before the first step is free, because every path metric starts at 0
  long cost(const std::vector<int>& path, int last) const {
    long total = 0;
    for (int t = 1; t <= last; ++t)
      total += arx::branch_metric(y[t], table[t][4 * path[t - 1] + path[t]], side(t));
    long first = -1;
    for (int i = 0; i < 4; ++i) {
      const long c = arx::branch_metric(y[0], table[0][4 * i + path[0]], side(0));
      if (first < 0 || c < first) first = c;
    }
    return total + first;
  }

  // every path of one state per step, visited as a base-4 counter
  template <typename F>
  void each(F visit) const {
    std::vector<int> path(steps, 0);
    while (true) {
      visit(path);
      int k = 0;
      while (k < steps && ++path[k] == 4) path[k++] = 0;
      if (k == steps) return;
    }
  }

  // the path of least cost over every step, or none when another path ties with it
  std::vector<int> unique_best() const {
    long best = -1;
    int ties = 0;
    std::vector<int> best_path;
    each([&](const std::vector<int>& path) {
      const long c = cost(path, steps - 1);
      if (best < 0 || c < best) {
        best = c;
        best_path = path;
        ties = 0;
      } else if (c == best) {
        ++ties;
      }
    });
    if (ties) best_path.clear();
    return best_path;
  }
};

// two expected-value tables of the nominal levels, each with its own drawn rho
void nominal_tables(std::mt19937& rng, int16_t tables[2][16]) {
  for (int b = 0; b < 2; ++b) {
    int16_t level[4] = {-96, -32, 32, 96};
    int16_t th[12];
    arx::Model::expected_table(level, int16_t(int(rng() % 200) - 100), tables[b], th);
  }
}

void test_branch_metric() {
  expect(arx::branch_metric(0, 0), 0, "bm 0");
  expect(arx::branch_metric(2, 0), 0, "bm 2 rounds to 0");
  expect(arx::branch_metric(3, 0), 1, "bm 3");
  expect(arx::branch_metric(-3, 0), 1, "bm -3");
  expect(arx::branch_metric(10, 0), 6, "bm 10");
  expect(arx::branch_metric(63, 0), 248, "bm 63");
  expect(arx::branch_metric(64, 0), 248, "bm clamps at 63");
  expect(arx::branch_metric(511, -512), 248, "bm rails");
  expect(arx::branch_metric(-512, 511), 248, "bm rails negative");

  // clipped samples, one-sided on the rail side
  expect(arx::branch_metric(100, 120, 1), 0, "bm clipped high, expected above");
  expect(arx::branch_metric(100, 80, 1), 25, "bm clipped high, expected below");
  expect(arx::branch_metric(100, 120, 0), 25, "bm not clipped, expected above");
  expect(arx::branch_metric(-100, -120, -1), 0, "bm clipped low, expected below");
  expect(arx::branch_metric(-100, -80, -1), 25, "bm clipped low, expected above");
  expect(arx::branch_metric(100, 300, 1), 0, "bm clipped high beyond the clamp");
  expect(arx::branch_metric(100, -100, 1), 248, "bm clipped high, far below");

  int8_t clip[8];
  const uint8_t sat[8] = {1, 0, 0, 0, 0, 1, 0, 1};
  const int16_t ingress[8] = {127, 0, 0, 0, 0, -128, 0, 5};
  const uint8_t sat_before[8] = {0, 0, 0, 0, 1, 0, 1, 1};
  const int16_t ingress_before[8] = {0, 0, 0, 0, -90, 0, 120, 0};
  arx::retime_clip(8, sat, ingress, sat_before, ingress_before, clip);
  const int8_t sides[8] = {-1, 0, 1, 1, 1, 0, 0, 0};
  for (int n = 0; n < 8; ++n) expect(clip[n], sides[n], "clip side of lane", n);
  const int8_t sides_late[8] = {0, 0, 0, 0, 1, 0, 0, 0};
  arx::retime_clip(8, sat, ingress, nullptr, nullptr, clip);
  for (int n = 0; n < 8; ++n) expect(clip[n], sides_late[n], "clip side without a word before", n);

  const uint8_t rel[3] = {32, 80, 144};
  const int margins[7] = {0, 31, 32, 79, 80, 144, 255};
  const int grades[7] = {0, 0, 1, 1, 2, 3, 3};
  for (int k = 0; k < 7; ++k)
    expect(arx::margin_grade(margins[k], rel), grades[k], "margin grade", k);

  const uint8_t srel[3] = {14, 22, 28};
  const int errors[9] = {0, 13, 14, -14, 21, 22, 27, 28, -128};
  const int sgrades[9] = {3, 3, 2, 2, 2, 1, 1, 0, 0};
  for (int k = 0; k < 9; ++k)
    expect(arx::slicer_grade(errors[k], srel), sgrades[k], "slicer grade", k);

  // effective thresholds above the margin cap of 255 are never reached
  const int wide[3] = {255, 256, 8128};
  expect(arx::margin_grade(255, wide), 1, "margin grade at the cap");
  const int swide[3] = {128, 129, 1018};
  expect(arx::slicer_grade(-128, swide), 2, "slicer grade of -128");
}

// signal scale and relative settings, worked by hand
void test_relative() {
  const int16_t reset[4] = {-96, -32, 32, 96};
  const int16_t wider[4] = {-100, -32, 32, 96};
  const int16_t odd[4] = {-97, -32, 32, 96};
  const int16_t small[4] = {-10, -3, 3, 10};
  const int16_t unsorted[4] = {100, 30, -30, -100};
  const int16_t negative_odd[4] = {1, 0, 0, -2};
  const int16_t rails[4] = {-512, -100, 100, 511};
  expect(arx::signal_outer(reset), 96, "outer of the reset targets");
  expect(arx::signal_outer(wider), 98, "outer 98");
  expect(arx::signal_outer(odd), 96, "outer floors 96.5");
  expect(arx::signal_outer(small), 16, "outer clamps at 16");
  expect(arx::signal_outer(unsorted), 16, "outer of unsorted targets");
  expect(arx::signal_outer(negative_odd), 16, "outer of -1.5");
  expect(arx::signal_outer(rails), 511, "outer at the rails");

  // resets re-derived for outer 96
  expect(arx::relative_linear(256, 96), 192, "lock threshold");
  expect(arx::relative_linear(320, 96), 240, "unlock threshold");
  expect(arx::relative_linear(43, 96), 32, "timing threshold 32.25");
  expect(arx::relative_linear(32, 96), 24, "pseudo-error threshold");
  expect(arx::relative_linear(19, 96), 14, "slicer threshold 14.25");
  expect(arx::relative_linear(29, 96), 21, "slicer threshold 21.75");
  expect(arx::relative_linear(37, 96), 27, "slicer threshold 27.75");
  expect(arx::relative_square(28, 96), 31, "margin threshold 31.5");
  expect(arx::relative_square(71, 96), 79, "margin threshold 79.875");
  expect(arx::relative_square(128, 96), 144, "margin threshold 144");
  expect(arx::relative_linear(255, 511), 1018, "linear at the extremes");
  expect(arx::relative_square(255, 511), 8128, "square at the extremes");
  expect(arx::relative_square(0, 511), 0, "square of 0");
  expect(arx::relative_square(255, 16), 7, "square at the least outer");

  const uint8_t rel[3] = {28, 71, 128};
  const uint8_t srel[3] = {19, 29, 37};
  int margin[3];
  int slicer[3];
  arx::margin_thresholds(rel, 48, margin);
  arx::slicer_thresholds(srel, 48, slicer);
  const int margin48[3] = {7, 19, 36};
  const int slicer48[3] = {7, 10, 13};
  for (int k = 0; k < 3; ++k) {
    expect(margin[k], margin48[k], "margin thresholds at outer 48", k);
    expect(slicer[k], slicer48[k], "slicer thresholds at outer 48", k);
  }
}

// short windows against enumeration, wherever the best path is unique
void test_window_enumeration() {
  std::mt19937 rng(11);
  const int steps = 6, acquire = 2, block = 2;
  int unique = 0, capped = 0;
  for (int trial = 0; trial < 400; ++trial) {
    int16_t tables[2][16];
    for (int b = 0; b < 2; ++b) {
      int16_t level[4];
      for (int j = 0; j < 4; ++j) level[j] = int16_t(int(rng() % 400) - 200);
      int16_t th[12];
      arx::Model::expected_table(level, int16_t(int(rng() % 256) - 128), tables[b], th);
    }
    Enumeration e{steps, std::vector<int>(steps), std::vector<const int16_t*>(steps)};
    for (int t = 0; t < steps; ++t) {
      e.table[t] = tables[t >= 3];
      const int mode = int(rng() % 3);
      e.y[t] = mode == 0 ? int(rng() % 1024) - 512 : e.table[t][rng() % 16] + int(rng() % 41) - 20;
    }
    uint8_t thr[3] = {uint8_t(rng() % 100), uint8_t(100 + rng() % 80), uint8_t(180 + rng() % 76)};

    const std::vector<int> best_path = e.unique_best();
    if (best_path.empty()) continue;
    ++unique;

    std::vector<int16_t> y16(e.y.begin(), e.y.end());
    uint8_t dec[2], rel[2];
    arx::mlse_window(steps, acquire, block, y16.data(), e.table.data(), thr, dec, rel);

    for (int k = 0; k < block; ++k) {
      const int t = acquire + k;
      expect(dec[k], best_path[t], "window decision", t);

      // margin of step t + 1 into the survivor state, against every other symbol at step t
      long into = -1, other = -1;
      e.each([&](const std::vector<int>& path) {
        if (path[t + 1] != best_path[t + 1]) return;
        const long c = e.cost(path, t + 1);
        if (path[t] == best_path[t]) {
          if (into < 0 || c < into) into = c;
        } else if (other < 0 || c < other) {
          other = c;
        }
      });
      const long margin = std::min(other - into, 255L);
      capped += margin == 255;
      expect(rel[k], arx::margin_grade(int(margin), thr), "window reliability", t);
    }
  }
  expect(unique > 200, 1, "unique windows");
  expect(capped > 0, 1, "a capped margin");
}

// full-length Viterbi against enumeration
void test_viterbi_enumeration() {
  std::mt19937 rng(12);
  const int steps = 7;
  int unique = 0;
  for (int trial = 0; trial < 200; ++trial) {
    int16_t tables[2][16];
    nominal_tables(rng, tables);
    Enumeration e{steps, std::vector<int>(steps), std::vector<const int16_t*>(steps)};
    std::vector<uint8_t> bank(steps);
    std::vector<int16_t> y16(steps);
    for (int t = 0; t < steps; ++t) {
      bank[t] = uint8_t(t >= 4);
      e.table[t] = tables[bank[t]];
      e.y[t] = e.table[t][rng() % 16] + int(rng() % 61) - 30;
      y16[t] = int16_t(e.y[t]);
    }
    const std::vector<int> best_path = e.unique_best();
    if (best_path.empty()) continue;
    ++unique;
    const std::vector<uint8_t> dec = arx::viterbi_full(y16.data(), bank.data(), tables, steps);
    for (int t = 0; t < steps; ++t) expect(dec[t], best_path[t], "viterbi decision", t);
  }
  expect(unique > 100, 1, "unique sequences");
}

// full-length Viterbi with clipped samples against enumeration with the one-sided metric
void test_viterbi_clipped() {
  std::mt19937 rng(21);
  const int steps = 7;
  int unique = 0;
  int changed = 0;
  for (int trial = 0; trial < 300; ++trial) {
    int16_t tables[2][16];
    nominal_tables(rng, tables);
    Enumeration e{steps, std::vector<int>(steps), std::vector<const int16_t*>(steps),
                  std::vector<int>(steps)};
    std::vector<uint8_t> bank(steps);
    std::vector<int16_t> y16(steps);
    std::vector<int8_t> clip(steps);
    for (int t = 0; t < steps; ++t) {
      bank[t] = uint8_t(t >= 4);
      e.table[t] = tables[bank[t]];
      e.y[t] = e.table[t][rng() % 16] + int(rng() % 61) - 30;

      // a rail at 100 lies inside the outer expected values of most tables
      if (rng() % 3 == 0) {
        e.clip[t] = e.y[t] >= 0 ? 1 : -1;
        e.y[t] = 100 * e.clip[t];
      }
      y16[t] = int16_t(e.y[t]);
      clip[t] = int8_t(e.clip[t]);
    }
    const std::vector<int> best_path = e.unique_best();
    if (best_path.empty()) continue;
    ++unique;
    const std::vector<uint8_t> dec =
        arx::viterbi_full(y16.data(), bank.data(), tables, steps, clip.data());
    for (int t = 0; t < steps; ++t) expect(dec[t], best_path[t], "clipped viterbi decision", t);
    const std::vector<uint8_t> two_sided =
        arx::viterbi_full(y16.data(), bank.data(), tables, steps);
    changed += two_sided != dec;
  }
  expect(unique > 100, 1, "unique clipped sequences");
  expect(changed > 10, 1, "clip flags change the decisions");
}

// a clean stream with a new table in every word decodes exactly, across both word edges
void test_mlse_word(int lanes) {
  const arx::MlseShape shape = arx::MlseShape::shipped(lanes);
  std::mt19937 rng(13);
  const int16_t levels[3][4] = {{-96, -32, 32, 96}, {-120, -40, 30, 100}, {-80, -30, 35, 90}};
  const int16_t rhos[3] = {64, -40, 96};
  int16_t tables[3][16];
  for (int v = 0; v < 3; ++v) {
    int16_t th[12];
    arx::Model::expected_table(levels[v], rhos[v], tables[v], th);
  }
  std::vector<int> symbols(3 * lanes);
  for (int& s : symbols) s = int(rng() % 4);
  std::vector<int16_t> y(3 * lanes);
  for (int n = 0; n < 3 * lanes; ++n) {
    const int before = n == 0 ? 0 : symbols[n - 1];
    y[n] = tables[n / lanes][4 * before + symbols[n]];
  }
  const uint8_t thr[3] = {32, 80, 144};
  std::vector<uint8_t> dec(lanes), rel(lanes);
  arx::mlse_word(shape, &y[0], tables[0], &y[lanes], tables[1], &y[2 * lanes], tables[2], thr,
                 dec.data(), rel.data());
  for (int n = 0; n < lanes; ++n) expect(dec[n], symbols[lanes + n], "clean word", n);

  // rho 0 with the reset targets: every margin on a clean path is at least one wrong symbol
  int16_t flat[16], th[12];
  arx::Model::expected_table(levels[0], 0, flat, th);
  for (int n = 0; n < 3 * lanes; ++n) y[n] = flat[symbols[n]];
  arx::mlse_word(shape, &y[0], flat, &y[lanes], flat, &y[2 * lanes], flat, thr, dec.data(),
                 rel.data());
  for (int n = 0; n < lanes; ++n) {
    expect(dec[n], symbols[lanes + n], "clean flat word", n);
    expect(rel[n], 3, "clean flat reliability", n);
  }

  // full-length Viterbi on the same clean stream
  std::vector<uint8_t> bank(3 * lanes, 0);
  const std::vector<uint8_t> full = arx::viterbi_full(y.data(), bank.data(), &flat, y.size());
  for (int n = 0; n < 3 * lanes; ++n) expect(full[n], symbols[n], "clean viterbi", n);

  // source select and disagreement count
  const uint8_t mlse_dec[4] = {0, 1, 2, 3}, mlse_rel[4] = {3, 2, 1, 0};
  const uint8_t slicer_dec[4] = {0, 2, 2, 1};
  const int16_t slicer_err[4] = {0, -14, 28, -128};
  const uint8_t srel[3] = {14, 22, 28};
  uint8_t out_dec[4], out_rel[4];
  expect(arx::mlse_select(4, true, mlse_dec, mlse_rel, slicer_dec, slicer_err, srel, out_dec,
                          out_rel),
         2, "disagree on");
  for (int n = 0; n < 4; ++n) {
    expect(out_dec[n], mlse_dec[n], "select detector", n);
    expect(out_rel[n], mlse_rel[n], "select detector rel", n);
  }
  expect(arx::mlse_select(4, false, mlse_dec, mlse_rel, slicer_dec, slicer_err, srel, out_dec,
                          out_rel),
         2, "disagree off");
  const int slicer_rel[4] = {3, 2, 0, 0};
  for (int n = 0; n < 4; ++n) {
    expect(out_dec[n], slicer_dec[n], "select slicer", n);
    expect(out_rel[n], slicer_rel[n], "select slicer rel", n);
  }
}

// delivered() completes word n - 2 with the records finished() gave for its neighbours
void test_model_detector(int lanes) {
  arx::Model model(lanes);
  const arx::MlseShape shape = arx::MlseShape::shipped(lanes);
  std::mt19937 rng(14);
  std::vector<int8_t> adc(lanes);
  std::vector<arx::Word> finished;
  std::vector<arx::Decoder> decoder(1, arx::Decoder(lanes));
  arx::Word word;
  arx::Settings s = arx::Settings::defaults(lanes);
  s.rho = 48;
  s.level[0] = -100;
  int versions = 0, disabled = 0;
  for (int w = 0; w < 12; ++w) {
    if (w == 4) {
      model.set(s);
      ++versions;
    }
    if (w == 7) {
      arx::Settings t = s;
      t.det_enable = false;
      t.precode = true;
      model.set(t);
    }
    if (w == 9) model.commit(s);
    for (int n = 0; n < lanes; ++n) adc[n] = int8_t(int(rng() % 200) - 100);
    model.step(adc.data(), word);
    expect(word.version, w >= 9 ? 0 : w >= 4 ? 1 : 0, "version", w);
    if (model.has_finished()) finished.push_back(model.finished());
    expect(model.has_delivered(), w >= 2, "has delivered", w);
    if (!model.has_delivered()) continue;

    const arx::Word& d = model.delivered();
    const int index = w - 2;
    const arx::Word& f = finished[size_t(index)];
    expect(d.y_corrected == f.y_corrected, 1, "delivered word", index);
    std::vector<int16_t> zero(lanes, 0);
    int16_t reset_table[16], th[12];
    arx::Model::expected_table(arx::Settings::defaults(lanes).level, 0, reset_table, th);
    const int16_t* before = index ? finished[size_t(index - 1)].y_corrected.data() : zero.data();
    const int16_t* before_table = index ? finished[size_t(index - 1)].expected : reset_table;
    std::vector<uint8_t> dec(lanes), rel(lanes);

    // reset thresholds 28, 71, 128 and 19, 29, 37 at outer 96, and at outer 98 once T0 is -100
    const bool wider = index >= 4;
    const int thr96[3] = {31, 79, 144};
    const int thr98[3] = {32, 83, 150};
    const int srel96[3] = {14, 21, 27};
    const int srel98[3] = {14, 22, 28};
    const int* thr = wider ? thr98 : thr96;
    const int* srel = wider ? srel98 : srel96;
    expect(d.outer, wider ? 98 : 96, "word outer", index);
    const arx::Word& next = finished[size_t(index + 1)];
    arx::mlse_word(shape, before, before_table, f.y_corrected.data(), f.expected,
                   next.y_corrected.data(), next.expected, thr, dec.data(), rel.data());
    int disagree = 0;
    for (int n = 0; n < lanes; ++n) {
      expect(d.mlse_dec[n], dec[n], "model detector", n);
      expect(d.mlse_rel[n], rel[n], "model reliability", n);
      expect(d.slicer_rel[n], arx::slicer_grade(f.final_err[n], srel), "slicer reliability", n);
      const bool on = d.det_enable;
      expect(d.rx_dec[n], on ? dec[n] : f.final_dec[n], "delivered decision", n);
      disagree += dec[n] != f.final_dec[n];
    }
    expect(d.disagree, disagree, "disagree", index);
    expect(d.det_enable, !(index >= 7 && index < 9), "det_enable", index);
    disabled += !d.det_enable;

    // bits decode the delivered decisions in order
    std::vector<uint8_t> bits(lanes);
    decoder[0].step(d.rx_dec.data(), index >= 7 && index < 9, false, bits.data());
    expect(d.bits == bits, 1, "delivered bits", index);
  }
  expect(versions == 1 && disabled == 2, 1, "model detector stimulus");
}

// one-sided branch metric of a clipped lane, worked by hand from the detector rule
struct ClipMetricCase {
  int y;
  int expected;
  int clip;
  int metric;
};

// the rule as written, for the sweep below
int clipped_metric(int y, int expected, int clip) {
  int difference = y - expected;
  if (clip > 0 && y < expected) difference = 0;
  if (clip < 0 && y > expected) difference = 0;
  difference = std::min(63, std::max(-63, difference));
  return (difference * difference + 8) >> 4;
}

void test_clip_metric() {
  const ClipMetricCase cases[] = {
      // not clipped
      {100, 120, 0, 25},
      {100, 80, 0, 25},
      {-3, 0, 0, 1},
      {127, 300, 0, 248},
      {-128, -300, 0, 248},
      // clipped high
      {100, 120, 1, 0},
      {100, 80, 1, 25},
      {100, 100, 1, 0},
      {-3, 0, 1, 0},
      {3, 0, 1, 1},
      {40, 0, 1, 100},
      {-5, 10, 1, 0},
      {0, 64, 1, 0},
      {127, 300, 1, 0},
      {127, 0, 1, 248},
      // clipped low
      {-100, -120, -1, 0},
      {-100, -80, -1, 25},
      {-100, -100, -1, 0},
      {3, 0, -1, 0},
      {-3, 0, -1, 1},
      {40, 0, -1, 0},
      {-5, 10, -1, 14},
      {0, 64, -1, 248},
      {-128, -300, -1, 0},
      {-128, -100, -1, 49},
      // rails of the corrected sample and of the table
      {511, -512, 1, 248},
      {511, -512, -1, 0},
      {-512, 511, 1, 0},
      {-512, 511, -1, 248},
      {511, 511, 1, 0},
      {511, 511, -1, 0},
      {-512, -512, 1, 0},
      {-512, -512, -1, 0},
  };
  int index = 0;
  for (const ClipMetricCase& c : cases)
    expect(arx::branch_metric(c.y, c.expected, c.clip), c.metric, "clip metric case", index++);

  long wrong = 0;
  for (int clip = -1; clip <= 1; ++clip)
    for (int y = -512; y <= 511; ++y)
      for (int e = -512; e <= 511; ++e)
        wrong += arx::branch_metric(y, e, clip) != clipped_metric(y, e, clip);
  expect(wrong, 0, "clip metric sweep");
}

// clip side of each lane from the ingress flags and samples of its main tap
void test_clip_lanes() {
  const uint8_t sat_before[8] = {1, 1, 1, 1, 0, 1, 1, 1};
  const int16_t ingress_before[8] = {127, -128, 127, -128, -128, 0, -1, 127};
  const uint8_t sat[8] = {1, 1, 0, 1, 1, 1, 1, 1};
  const int16_t ingress[8] = {0, -1, -128, 127, -50, 60, 127, -128};
  const int8_t sides[8] = {0, 1, -1, 1, 1, -1, 0, 1};
  int8_t clip[8];
  arx::retime_clip(8, sat, ingress, sat_before, ingress_before, clip);
  for (int n = 0; n < 8; ++n) expect(clip[n], sides[n], "clip side, eight lanes", n);

  // one flag at a time over both words at 72 lanes
  const int lanes = 72;
  std::vector<uint8_t> flags(2 * lanes);
  std::vector<int16_t> samples(2 * lanes);
  std::vector<int8_t> sides_wide(lanes);
  long wrong = 0;
  for (int m = 0; m < 2 * lanes; ++m) {
    std::fill(flags.begin(), flags.end(), 0);
    flags[size_t(m)] = 1;
    for (int k = 0; k < 2 * lanes; ++k) samples[size_t(k)] = int16_t(k % 2 ? -7 : 7);
    // sample n - 4, counted back into the word before
    const int lane = m - lanes + 4;
    arx::retime_clip(lanes, &flags[lanes], &samples[lanes], &flags[0], &samples[0],
                     sides_wide.data());
    for (int n = 0; n < lanes; ++n) {
      const int want = n == lane ? (m % 2 ? -1 : 1) : 0;
      wrong += sides_wide[size_t(n)] != want;
    }
  }
  expect(wrong, 0, "clip side, one flag at a time");
}

// flags and sides that the model takes from its own ingress, for the word before and the word
void test_model_clip() {
  const int lanes = 72;
  arx::Model model(lanes);
  arx::Settings s = arx::Settings::defaults(lanes);
  s.gain[1] = 1023;
  s.gain[2] = 1023;
  s.offset[3] = 511;
  s.offset[35] = -512;
  s.gain[35] = 256;
  model.set(s);

  std::vector<int8_t> first(lanes, 0), second(lanes, 0), third(lanes, 0);
  first[67] = 127;
  first[68] = 127;
  first[69] = -128;
  first[70] = 126;
  // ingress output 0 from the low rail
  first[71] = -128;
  second[0] = -128;
  // clamped by the ingress
  second[1] = 100;
  second[2] = -100;
  // ingress output -1 from the high rail
  second[3] = 127;
  second[4] = -127;
  second[10] = 127;
  second[67] = -128;
  for (int n = 68; n < 72; ++n) second[n] = 127;

  std::vector<int8_t> want(lanes, 0);
  want[0] = 1;
  want[1] = -1;
  want[3] = 1;
  want[4] = -1;
  want[5] = 1;
  want[6] = -1;
  want[7] = -1;
  want[14] = 1;
  want[71] = -1;

  arx::Word word;
  model.step(first.data(), word);
  model.step(second.data(), word);
  model.step(third.data(), word);
  const arx::Word& finished = model.finished();
  expect(long(finished.clip.size()), lanes, "model clip lanes");
  for (int n = 0; n < lanes && n < int(finished.clip.size()); ++n)
    expect(finished.clip[size_t(n)], want[size_t(n)], "model clip side", n);
}

// decisions of clipped lanes through the whole model, with rho 0 and the correction off
void test_model_clip_decisions() {
  const int lanes = 72;
  arx::Model model(lanes);
  arx::Settings s = arx::Settings::defaults(lanes);
  for (int k = 0; k < arx::kSlices; ++k) s.gain[k] = 200;
  s.retime_enable = false;
  model.set(s);

  // at gain 200 the rails give 50 and -50, 126 gives 49 and -127 gives -50 without a flag
  std::vector<int8_t> adc(lanes, 0);
  std::vector<std::vector<int8_t>> words(5, adc);
  words[1][70] = 127;
  words[1][71] = 126;
  words[2][10] = 127;
  words[2][11] = 126;
  words[2][12] = -128;
  words[2][13] = -127;
  for (int n = 68; n < 72; ++n) words[2][n] = -128;

  // rho 0 makes every branch into a state cost the same from each state, so each lane decides
  // alone: 50 goes to 32 (metric 20 against 132) unless a high clip makes 96 free
  std::vector<int> want(lanes, 1);
  want[2] = 3;
  want[3] = 2;
  want[14] = 3;
  want[15] = 2;
  want[16] = 0;
  want[17] = 1;

  arx::Word word;
  for (const auto& w : words) model.step(w.data(), word);
  const arx::Word& delivered = model.delivered();
  expect(long(delivered.mlse_dec.size()), lanes, "clipped word delivered");
  for (int n = 0; n < lanes && n < int(delivered.mlse_dec.size()); ++n) {
    const int sample =
        n == 2 || n == 14 ? 50 : n == 3 || n == 15 ? 49 : n == 16 || n == 17 ? -50 : 0;
    expect(delivered.y_corrected[size_t(n)], sample, "clipped word sample", n);
    expect(delivered.mlse_dec[size_t(n)], want[size_t(n)], "clipped word decision", n);
  }
}

}  // namespace

// 288 lanes: 16 decoders, and 8 lanes of every word on each slice
void test_model_200g() {
  const int lanes = 288;
  const arx::MlseShape shape = arx::MlseShape::shipped(lanes);
  expect(shape.decoders, 16, "decoders at 288 lanes");
  expect(shape.lanes(), lanes, "detector lanes at 288 lanes");

  arx::Word previous, current;
  previous.dec.assign(lanes, 0);
  previous.err.assign(lanes, 0);
  current.dec.assign(lanes, 0);
  current.err.assign(lanes, 0);
  for (int n = 4; n < lanes; n += arx::kSlices) {
    current.err[n] = int16_t(n);
    current.dec[n - 1] = 3;
  }
  previous.err[lanes - 1] = 5;
  previous.dec[lanes - 2] = 2;
  int slice[arx::kSlices];
  const int total = arx::ted(previous, current, slice);
  int lanes_on_zero = 0;
  int sum_on_zero = 0;
  for (int n = 4; n < lanes; n += arx::kSlices) {
    ++lanes_on_zero;
    sum_on_zero += 3 * n;
  }
  expect(lanes_on_zero, 8, "lanes of slice 0 in a word of 288");
  expect(slice[0], sum_on_zero, "slice 0 sums its 8 lanes");
  expect(slice[(lanes - 1 - 4) % arx::kSlices], 5 * 2, "tail lane on its slice");
  expect(total, sum_on_zero + 10, "ted total at 288 lanes");

  // every lane at the largest detector term, for the widths of the sums
  const int most = 127 * 3;
  expect(arx::retime_estimate(most * lanes, most * lanes, most * lanes, 1023, 0), 32767,
         "estimate of three full words clamps");
}

int main() {
  test_helpers();
  test_ingress();
  test_ffe();
  test_slicer();
  test_decoder();
  test_ted();
  test_retime();
  test_model();
  test_model_gain_switch();
  test_model_retime();
  test_slope();
  test_slope_edges();
  test_slope_clamps();
  test_slope_formula();
  test_model_slope();
  test_branch_metric();
  test_relative();
  test_window_enumeration();
  test_viterbi_enumeration();
  test_viterbi_clipped();
  test_mlse_word(72);
  test_mlse_word(288);
  test_model_detector(72);
  test_model_detector(288);
  test_model_200g();
  test_clip_metric();
  test_clip_lanes();
  test_model_clip();
  test_model_clip_decisions();
  std::printf("%s model checks: %d, failures: %d\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
