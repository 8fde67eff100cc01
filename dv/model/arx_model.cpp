#include "arx_model.h"

#include <algorithm>
#include <cstdlib>

namespace arx {

int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  const int64_t low = -(int64_t(1) << (bits - 1));
  return std::min(high, std::max(low, value));
}

// floor division by a power of two, whatever the compiler does with >> on negatives
int64_t shift_right(int64_t value, int bits) {
  const int64_t divisor = int64_t(1) << bits;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t mask = (bits >= 64) ? ~uint64_t(0) : ((uint64_t(1) << bits) - 1);
  value &= mask;
  if (bits < 64 && (value >> (bits - 1)) & 1) return int64_t(value | ~mask);
  return int64_t(value);
}

Settings Settings::defaults(int lanes) {
  Settings s;
  for (int i = 0; i < kSlices; ++i) {
    s.offset[i] = 0;
    s.gain[i] = 512;
  }
  for (int k = 0; k < kTaps; ++k) s.coef[k] = 0;
  s.coef[kMainTap] = 256;
  s.level[0] = -96;
  s.level[1] = -32;
  s.level[2] = 32;
  s.level[3] = 96;
  s.rho = 0;
  s.precode = false;
  s.bit_swap = false;
  s.retime_enable = true;
  s.retime_gain = uint16_t(std::min(1023, (2 * 133 * 144 / lanes + 1) / 2));
  s.retime_shift = 15;
  return s;
}

int ingress_sample(int adc, int offset, int gain, bool* saturated) {
  const int64_t v = 4 * int64_t(adc) - offset;
  const int64_t p = v * gain;
  const int64_t rounded = shift_right(p + 1024, 11);
  const int64_t out = saturate(rounded, 8);
  if (saturated) *saturated = (adc == -128 || adc == 127 || out != rounded);
  return int(out);
}

int ingress_word(int lanes, const int8_t* adc, const int16_t offset[kSlices],
                 const uint16_t gain[kSlices], int16_t* out, uint8_t* sat) {
  int count = 0;
  for (int n = 0; n < lanes; ++n) {
    bool flagged = false;
    out[n] = int16_t(ingress_sample(adc[n], offset[n % kSlices], gain[n % kSlices], &flagged));
    sat[n] = flagged;
    count += flagged;
  }
  return count;
}

Ffe::Ffe(int lanes) : lanes_(lanes), history_(kHistory, 0), line_(kHistory + lanes, 0) {}

void Ffe::clear() { std::fill(history_.begin(), history_.end(), 0); }

void Ffe::set_history(const int16_t* tail) { std::copy(tail, tail + kHistory, history_.begin()); }

// window[j] holds sample n - 15 + j of output lane n, so tap k meets window[11 - k]
int Ffe::output(const int16_t* window, const int16_t coef[kTaps]) {
  int64_t acc = 0;
  for (int k = -kPreTaps; k < kTaps - kPreTaps; ++k)
    acc += int64_t(coef[k + kPreTaps]) * window[kTaps - kPreTaps - 1 - k];
  return int(saturate(shift_right(acc + 128, 8), 10));
}

void Ffe::step(const int16_t* x, const int16_t coef[kTaps], int16_t* y) {
  std::copy(history_.begin(), history_.end(), line_.begin());
  std::copy(x, x + lanes_, line_.begin() + kHistory);
  for (int n = 0; n < lanes_; ++n) y[n] = int16_t(output(&line_[n], coef));
  std::copy(line_.end() - kHistory, line_.end(), history_.begin());
}

Slicer::Slicer(int lanes) : lanes_(lanes) {}

int Slicer::decide(int y, int previous, const int16_t threshold[12]) {
  const int16_t* th = threshold + 3 * previous;
  return (y > th[0]) + (y > th[1]) + (y > th[2]);
}

void Slicer::step(const int16_t* y, const int16_t expected[16], const int16_t threshold[12],
                  uint8_t* dec, int16_t* err, int* trans, int* err_sum) {
  int p = previous;
  int changes = 0;
  int magnitude = 0;
  for (int n = 0; n < lanes_; ++n) {
    const int d = decide(y[n], p, threshold);
    const int e = int(saturate(int64_t(y[n]) - expected[4 * p + d], 8));
    dec[n] = uint8_t(d);
    err[n] = int16_t(e);
    changes += (d != p);
    magnitude += std::abs(e);
    p = d;
  }
  previous = p;
  if (trans) *trans = changes;
  if (err_sum) *err_sum = magnitude;
}

int retime_estimate(int ted_before, int ted, int ted_after, int gain, int shift) {
  const int64_t sum = int64_t(ted_before) + ted + ted_after;
  return int(saturate(shift_right(sum * gain, shift), 16));
}

void retime_table(int timing, const int16_t level[kLevels], int16_t correction[16]) {
  for (int i = 0; i < kLevels; ++i)
    for (int j = 0; j < kLevels; ++j)
      correction[4 * i + j] =
          int16_t(saturate(shift_right(int64_t(timing) * (level[j] - level[i]), 8), 8));
}

void retime_word(int lanes, const int16_t* y, const uint8_t* dec, int dec_before, int dec_after,
                 const int16_t correction[16], int16_t* out) {
  for (int n = 0; n < lanes; ++n) {
    const int before = n == 0 ? dec_before : dec[n - 1];
    const int after = n == lanes - 1 ? dec_after : dec[n + 1];
    out[n] = int16_t(saturate(int64_t(y[n]) + correction[4 * before + after], 10));
  }
}

Decoder::Decoder(int lanes) : lanes_(lanes) {}

int Decoder::gray(int level) {
  static const int code[4] = {0, 1, 3, 2};
  return code[level & 3];
}

void Decoder::step(const uint8_t* dec, bool precode, bool bit_swap, uint8_t* bits) {
  int p = previous;
  for (int n = 0; n < lanes_; ++n) {
    const int g = precode ? (dec[n] + p) & 3 : dec[n];
    int b = gray(g);
    if (bit_swap) b = ((b & 1) << 1) | (b >> 1);
    bits[n] = uint8_t(b);
    p = dec[n];
  }
  previous = p;
}

Model::Model(int lanes)
    : lanes_(lanes),
      settings_(Settings::defaults(lanes)),
      pending_(Settings::defaults(lanes)),
      ffe_(lanes),
      slicer_(lanes),
      final_slicer_(lanes),
      decoder_(lanes),
      prior_settings_(Settings::defaults(lanes)) {
  prior_.dec.assign(lanes, 0);
  prior_.err.assign(lanes, 0);
}

void Model::set(const Settings& s) {
  pending_ = s;
  has_pending_ = true;
}

void Model::expected_table(const int16_t level[kLevels], int16_t rho, int16_t E[16],
                           int16_t th[12]) {
  int64_t shift[kLevels];
  for (int i = 0; i < kLevels; ++i) shift[i] = shift_right(int64_t(rho) * level[i] + 64, 7);
  for (int i = 0; i < kLevels; ++i)
    for (int j = 0; j < kLevels; ++j) E[4 * i + j] = int16_t(saturate(level[j] + shift[i], 10));
  for (int i = 0; i < kLevels; ++i)
    for (int k = 0; k < 3; ++k) {
      const int64_t theta = shift_right(int64_t(level[k]) + level[k + 1], 1);
      th[3 * i + k] = int16_t(theta + shift[i]);
    }
}

void Model::step(const int8_t* adc, Word& out) {
  if (has_pending_) {
    settings_ = pending_;
    has_pending_ = false;
  }
  const Settings& s = settings_;
  out.ingress.assign(lanes_, 0);
  out.sat.assign(lanes_, 0);
  out.y.assign(lanes_, 0);
  out.dec.assign(lanes_, 0);
  out.err.assign(lanes_, 0);
  out.timing = 0;
  out.y_corrected.clear();
  out.final_dec.clear();
  out.final_err.clear();
  out.bits.clear();

  out.sat_count = ingress_word(lanes_, adc, s.offset, s.gain, out.ingress.data(), out.sat.data());
  ffe_.step(out.ingress.data(), s.coef, out.y.data());

  int16_t E[16];
  int16_t th[12];
  expected_table(s.level, s.rho, E, th);
  slicer_.step(out.y.data(), E, th, out.dec.data(), out.err.data(), &out.trans, &out.err_sum);
  out.ted = ted(prior_, out, out.slice_ted);

  // the word before gets its correction now that its right neighbour is known
  if (words_ > 0) {
    Word& word = prior_;
    const Settings& ws = prior_settings_;
    word.timing = retime_estimate(ted_older_, word.ted, out.ted, ws.retime_gain, ws.retime_shift);
    word.y_corrected = word.y;
    if (ws.retime_enable) {
      int16_t correction[16];
      retime_table(word.timing, ws.level, correction);
      retime_word(lanes_, word.y.data(), word.dec.data(), dec_older_, out.dec[0], correction,
                  word.y_corrected.data());
    }
    expected_table(ws.level, ws.rho, E, th);
    word.final_dec.assign(lanes_, 0);
    word.final_err.assign(lanes_, 0);
    int final_trans = 0, final_err_sum = 0;
    final_slicer_.step(word.y_corrected.data(), E, th, word.final_dec.data(), word.final_err.data(),
                       &final_trans, &final_err_sum);
    word.bits.assign(lanes_, 0);
    decoder_.step(word.final_dec.data(), ws.precode, ws.bit_swap, word.bits.data());
    finished_ = word;
    ted_older_ = word.ted;
    dec_older_ = word.dec.back();
  }

  prior_ = out;
  prior_settings_ = settings_;
  ++words_;
}

int ted(const Word& previous, const Word& current, int slice_sum[kSlices]) {
  const int lanes = int(current.dec.size());
  std::fill(slice_sum, slice_sum + kSlices, 0);
  auto slice = [](int n) { return ((n - 4) % kSlices + kSlices) % kSlices; };
  int total = 0;

  // last lane of the previous word waits for lane 0 of this one
  const int tail = lanes - 1;
  const int u_tail = previous.err[tail] * (previous.dec[tail - 1] - current.dec[0]);
  total += u_tail;
  slice_sum[slice(tail)] += u_tail;

  for (int n = 0; n < lanes - 1; ++n) {
    const int before = n == 0 ? previous.dec[tail] : current.dec[n - 1];
    const int u = current.err[n] * (before - current.dec[n + 1]);
    total += u;
    slice_sum[slice(n)] += u;
  }
  return total;
}

}  // namespace arx
