#include <cstdio>
#include <algorithm>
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
  arx::retime_word(3, y, dec, 0, 3, c, out);
  expect(out[0], 137, "lane 0 uses the word before");
  expect(out[1], 147, "lane 1");
  expect(out[2], 511, "last lane uses the word after and clamps");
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
  const int timing = arx::retime_estimate(words[1].ted, words[2].ted, words[3].ted, d.retime_gain, 15);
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

}  // namespace

int main() {
  test_helpers();
  test_ingress();
  test_ffe();
  test_slicer();
  test_decoder();
  test_ted();
  test_retime();
  test_model();
  test_model_retime();
  std::printf("%s model checks: %d, failures: %d\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
