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

// microarchitecture, Timing correction: lane n is left as y[n] when its main-tap sample x[n-4] is
// saturated, which is ingress lane n - 4 of the word or, for n < 4, lane LANES + n - 4 of the word
// before
static bool main_tap_clipped(int lanes, int n, const uint8_t* sat, const uint8_t* sat_before) {
  const int sample = n - kMainTap;
  return sample >= 0 ? sat && sat[sample] : sat_before && sat_before[lanes + sample];
}

void retime_word(int lanes, const int16_t* y, const uint8_t* dec, int dec_before, int dec_after,
                 const uint8_t* sat, const uint8_t* sat_before, const int16_t correction[16],
                 int16_t* out) {
  for (int n = 0; n < lanes; ++n) {
    const int before = n == 0 ? dec_before : dec[n - 1];
    const int after = n == lanes - 1 ? dec_after : dec[n + 1];
    const bool clipped = main_tap_clipped(lanes, n, sat, sat_before);
    out[n] = clipped ? y[n] : int16_t(saturate(int64_t(y[n]) + correction[4 * before + after], 10));
  }
}

int slope_entry(int timing, int weight, int level) {
  const int64_t product = int64_t(timing) * weight;
  return int(saturate(shift_right(product * level + 2048, 12), kSlopeEntryBits));
}

void slope_table(int timing, const int8_t weight[kSlopeWeights], const int16_t level[kLevels],
                 int16_t entry[kSlopeWeights * kLevels]) {
  for (int k = 0; k < kSlopeWeights; ++k)
    for (int j = 0; j < kLevels; ++j)
      entry[kLevels * k + j] = int16_t(slope_entry(timing, weight[k], level[j]));
}

int slope_lane(int y, const int16_t entry[kSlopeWeights * kLevels],
               const int decision[kSlopeWeights]) {
  int64_t sum = (int64_t(y) << kSlopeEntryFrac) + (1 << (kSlopeEntryFrac - 1));
  for (int k = 0; k < kSlopeWeights; ++k) sum += entry[kLevels * k + decision[k]];
  return int(saturate(shift_right(sum, kSlopeEntryFrac), 10));
}

void slope_word(int lanes, const int16_t* y, const uint8_t* dec, const uint8_t* dec_before,
                const uint8_t* dec_after, const uint8_t* sat, const uint8_t* sat_before,
                const int16_t entry[kSlopeWeights * kLevels], int16_t* out) {
  for (int n = 0; n < lanes; ++n) {
    if (main_tap_clipped(lanes, n, sat, sat_before)) {
      out[n] = y[n];
      continue;
    }

    // lanes beyond the word are taken from its neighbours
    int decision[kSlopeWeights];
    for (int k = -kSlopeReach; k <= kSlopeReach; ++k) {
      const int m = n + k;
      const int d = m < 0         ? (dec_before ? dec_before[lanes + m] : 0)
                    : m >= lanes ? (dec_after ? dec_after[m - lanes] : 0)
                                 : dec[m];
      decision[k + kSlopeReach] = d;
    }
    out[n] = int16_t(slope_lane(y[n], entry, decision));
  }
}

void retime_clip(int lanes, const uint8_t* sat, const int16_t* ingress, const uint8_t* sat_before,
                 const int16_t* ingress_before, int8_t* clip) {
  for (int n = 0; n < lanes; ++n) {
    const int sample = n - kMainTap;
    const bool own = sample >= 0;
    const bool clipped = own ? sat && sat[sample] : sat_before && sat_before[lanes + sample];
    const int value = !clipped ? 0 : own ? ingress[sample] : ingress_before[lanes + sample];
    clip[n] = int8_t(!clipped ? 0 : value >= 0 ? 1 : -1);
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

int branch_metric(int y, int expected, int clip) {
  // a clipped sample is not charged for expected values beyond its rail
  int difference = std::min(kDiffLimit, std::max(-kDiffLimit, y - expected));
  if ((clip > 0 && difference < 0) || (clip < 0 && difference > 0)) difference = 0;
  return (difference * difference + 8) >> 4;
}

int margin_grade(int margin, const int threshold[3]) {
  return (margin >= threshold[0]) + (margin >= threshold[1]) + (margin >= threshold[2]);
}

int slicer_grade(int err, const int threshold[3]) {
  const int magnitude = std::abs(err);
  return 3 - ((magnitude >= threshold[0]) + (magnitude >= threshold[1]) +
              (magnitude >= threshold[2]));
}

int margin_grade(int margin, const uint8_t threshold[3]) {
  const int wide[3] = {threshold[0], threshold[1], threshold[2]};
  return margin_grade(margin, wide);
}

int slicer_grade(int err, const uint8_t threshold[3]) {
  const int wide[3] = {threshold[0], threshold[1], threshold[2]};
  return slicer_grade(err, wide);
}

int signal_outer(const int16_t level[kLevels]) {
  const int64_t half = shift_right(int64_t(level[kLevels - 1]) - level[0], 1);
  return int(std::max<int64_t>(kOuterMin, half));
}

// microarchitecture, Signal scale: a 16-entry table of 98,304 / (16.5 + m) on the four bits below
// the leading one of outer, shifted right by that position plus four with rounding
int signal_recip(const int16_t level[kLevels]) {
  static const int kSeed[16] = {5958, 5617, 5314, 5041, 4795, 4572, 4369, 4183,
                                4012, 3855, 3710, 3575, 3449, 3332, 3223, 3121};
  const int outer = signal_outer(level);
  int position = 0;
  while ((outer >> (position + 5)) != 0 && position < 4) ++position;
  const int mantissa = (outer >> position) & 15;
  const int recip = (kSeed[mantissa] + (8 << position)) >> (4 + position);
  return std::min(recip, 255);
}

int relative_linear(int setting, int outer) {
  return int(shift_right(int64_t(setting) * outer, kRelativeFrac));
}

int relative_square(int setting, int outer) {
  return int(shift_right(int64_t(setting) * outer * outer, kSquareFrac));
}

void margin_thresholds(const uint8_t setting[3], int outer, int threshold[3]) {
  for (int k = 0; k < 3; ++k) threshold[k] = relative_square(setting[k], outer);
}

void slicer_thresholds(const uint8_t setting[3], int outer, int threshold[3]) {
  for (int k = 0; k < 3; ++k) threshold[k] = relative_linear(setting[k], outer);
}

void mlse_window(int steps, int acquire, int block, const int16_t* y,
                 const int16_t* const* expected, const uint8_t rel_thr[3], uint8_t* dec,
                 uint8_t* rel, const int8_t* clip) {
  const int wide[3] = {rel_thr[0], rel_thr[1], rel_thr[2]};
  mlse_window(steps, acquire, block, y, expected, wide, dec, rel, clip);
}

void mlse_window(int steps, int acquire, int block, const int16_t* y,
                 const int16_t* const* expected, const int rel_thr[3], uint8_t* dec,
                 uint8_t* rel, const int8_t* clip) {
  std::vector<uint8_t> predecessor(size_t(steps) * kStates);
  std::vector<int> margin(size_t(steps) * kStates);
  int64_t metric[kStates] = {0, 0, 0, 0};

  // add-compare-select, ties to the lowest predecessor
  for (int t = 0; t < steps; ++t) {
    int64_t next[kStates];
    for (int j = 0; j < kStates; ++j) {
      int64_t candidate[kStates];
      int best = 0;
      for (int i = 0; i < kStates; ++i) {
        candidate[i] = metric[i] + branch_metric(y[t], expected[t][4 * i + j], clip ? clip[t] : 0);
        if (candidate[i] < candidate[best]) best = i;
      }
      int64_t runner_up = -1;
      for (int i = 0; i < kStates; ++i)
        if (i != best && (runner_up < 0 || candidate[i] - candidate[best] < runner_up))
          runner_up = candidate[i] - candidate[best];
      next[j] = candidate[best];
      predecessor[size_t(t) * kStates + j] = uint8_t(best);
      margin[size_t(t) * kStates + j] = int(std::min<int64_t>(runner_up, kMarginLimit));
    }
    std::copy(next, next + kStates, metric);
  }

  // traceback from the lowest state with the least metric, the margin of step t + 1 grades step t
  int state = 0;
  for (int j = 1; j < kStates; ++j)
    if (metric[j] < metric[state]) state = j;
  for (int t = steps - 1; t > acquire; --t) {
    if (t < acquire + block) dec[t - acquire] = uint8_t(state);
    if (t <= acquire + block)
      rel[t - 1 - acquire] = uint8_t(margin_grade(margin[size_t(t) * kStates + state], rel_thr));
    state = predecessor[size_t(t) * kStates + state];
  }
  dec[0] = uint8_t(state);
}

void mlse_word(const MlseShape& shape, const int16_t* y_before, const int16_t expected_before[16],
               const int16_t* y, const int16_t expected[16], const int16_t* y_after,
               const int16_t expected_after[16], const uint8_t rel_thr[3], uint8_t* dec,
               uint8_t* rel, const int8_t* clip_before, const int8_t* clip,
               const int8_t* clip_after) {
  const int wide[3] = {rel_thr[0], rel_thr[1], rel_thr[2]};
  mlse_word(shape, y_before, expected_before, y, expected, y_after, expected_after, wide, dec, rel,
            clip_before, clip, clip_after);
}

void mlse_word(const MlseShape& shape, const int16_t* y_before, const int16_t expected_before[16],
               const int16_t* y, const int16_t expected[16], const int16_t* y_after,
               const int16_t expected_after[16], const int rel_thr[3], uint8_t* dec,
               uint8_t* rel, const int8_t* clip_before, const int8_t* clip,
               const int8_t* clip_after) {
  const int lanes = shape.lanes();
  const int steps = shape.steps();
  std::vector<int16_t> window(static_cast<size_t>(steps));
  std::vector<int8_t> window_clip(static_cast<size_t>(steps));
  std::vector<const int16_t*> table(static_cast<size_t>(steps));
  for (int k = 0; k < shape.decoders; ++k) {
    for (int t = 0; t < steps; ++t) {
      const int n = shape.block * k - shape.acquire + t;
      if (n < 0) {
        window[t] = y_before[lanes + n];
        window_clip[t] = clip_before ? clip_before[lanes + n] : 0;
        table[t] = expected_before;
      } else if (n >= lanes) {
        window[t] = y_after[n - lanes];
        window_clip[t] = clip_after ? clip_after[n - lanes] : 0;
        table[t] = expected_after;
      } else {
        window[t] = y[n];
        window_clip[t] = clip ? clip[n] : 0;
        table[t] = expected;
      }
    }
    mlse_window(steps, shape.acquire, shape.block, window.data(), table.data(), rel_thr,
                dec + shape.block * k, rel + shape.block * k, window_clip.data());
  }
}

int mlse_select(int lanes, bool enable, const uint8_t* mlse_dec, const uint8_t* mlse_rel,
                const uint8_t* slicer_dec, const int16_t* slicer_err,
                const uint8_t slicer_rel_thr[3], uint8_t* dec, uint8_t* rel) {
  const int wide[3] = {slicer_rel_thr[0], slicer_rel_thr[1], slicer_rel_thr[2]};
  return mlse_select(lanes, enable, mlse_dec, mlse_rel, slicer_dec, slicer_err, wide, dec, rel);
}

int mlse_select(int lanes, bool enable, const uint8_t* mlse_dec, const uint8_t* mlse_rel,
                const uint8_t* slicer_dec, const int16_t* slicer_err,
                const int slicer_rel_thr[3], uint8_t* dec, uint8_t* rel) {
  int disagree = 0;
  for (int n = 0; n < lanes; ++n) {
    disagree += mlse_dec[n] != slicer_dec[n];
    dec[n] = enable ? mlse_dec[n] : slicer_dec[n];
    rel[n] = uint8_t(enable ? mlse_rel[n] : slicer_grade(slicer_err[n], slicer_rel_thr));
  }
  return disagree;
}

std::vector<uint8_t> viterbi_full(const int16_t* y, const uint8_t* bank,
                                  const int16_t (*tables)[16], size_t count, const int8_t* clip) {
  std::vector<uint8_t> survivor(count);
  std::vector<uint8_t> decision(count);
  int64_t metric[kStates] = {0, 0, 0, 0};
  for (size_t t = 0; t < count; ++t) {
    const int16_t* expected = tables[bank[t]];
    const int side = clip ? clip[t] : 0;
    int64_t next[kStates];
    uint8_t packed = 0;
    for (int j = 0; j < kStates; ++j) {
      int best = 0;
      int64_t best_metric = 0;
      for (int i = 0; i < kStates; ++i) {
        const int64_t candidate = metric[i] + branch_metric(y[t], expected[4 * i + j], side);
        if (i == 0 || candidate < best_metric) {
          best = i;
          best_metric = candidate;
        }
      }
      next[j] = best_metric;
      packed = uint8_t(packed | (best << (2 * j)));
    }
    survivor[t] = packed;

    // subtracting the least metric keeps the numbers small and changes no comparison
    const int64_t least = *std::min_element(next, next + kStates);
    for (int j = 0; j < kStates; ++j) metric[j] = next[j] - least;
  }
  if (count == 0) return decision;

  int state = 0;
  for (int j = 1; j < kStates; ++j)
    if (metric[j] < metric[state]) state = j;
  for (size_t t = count; t-- > 0;) {
    decision[t] = uint8_t(state);
    state = (survivor[t] >> (2 * state)) & 3;
  }
  return decision;
}

Model::Model(int lanes)
    : lanes_(lanes),
      settings_(Settings::defaults(lanes)),
      pending_(Settings::defaults(lanes)),
      ffe_(lanes),
      slicer_(lanes),
      final_slicer_(lanes),
      decoder_(lanes),
      prior_settings_(Settings::defaults(lanes)),
      detect_settings_(Settings::defaults(lanes)),
      delivery_decoder_(lanes),
      shape_(MlseShape::shipped(lanes)) {
  prior_.dec.assign(lanes, 0);
  prior_.err.assign(lanes, 0);
  dec_older_.assign(lanes, 0);
  int16_t th[12];
  detect_before_.y_corrected.assign(lanes, 0);
  expected_table(settings_.level, settings_.rho, detect_before_.expected, th);
}

void Model::set(const Settings& s) {
  pending_ = s;
  has_pending_ = true;
}

void Model::commit(const Settings& s) {
  set(s);
  force_version_ = true;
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

void Model::gain_switch(int jump, Word& out) {
  if (!before_last_ || jump == 0) return;
  const Settings next = pending_;
  const bool has_next = has_pending_;
  const bool force_next = force_version_;
  const bool enable = sequencer_enable_;
  const std::vector<int8_t> adc = adc_last_;
  Model redo = *before_last_;
  redo.tail_jump_ = jump;
  redo.step(adc.data(), out);
  *this = redo;
  pending_ = next;
  has_pending_ = has_next;
  force_version_ = force_next;
  sequencer_enable_ = enable;
}

void Model::step(const int8_t* adc, Word& out) {
  before_last_.reset();
  before_last_ = std::make_shared<Model>(*this);
  adc_last_.assign(adc, adc + lanes_);
  if (has_pending_) {
    const bool changed = !std::equal(pending_.coef, pending_.coef + kTaps, settings_.coef) ||
                         !std::equal(pending_.level, pending_.level + kLevels, settings_.level) ||
                         pending_.rho != settings_.rho;
    if (changed || force_version_) version_ ^= 1;
    settings_ = pending_;
    has_pending_ = false;
    force_version_ = false;
  }
  const Settings& s = settings_;
  out.ingress.assign(lanes_, 0);
  out.sat.assign(lanes_, 0);
  out.y.assign(lanes_, 0);
  out.dec.assign(lanes_, 0);
  out.err.assign(lanes_, 0);
  out.timing = 0;
  out.y_corrected.clear();
  out.clip.clear();
  out.final_dec.clear();
  out.final_err.clear();
  out.bits.clear();
  out.version = version_;
  out.det_enable = s.det_enable && sequencer_enable_;
  out.mlse_dec.clear();
  out.mlse_rel.clear();
  out.slicer_rel.clear();
  out.rx_dec.clear();
  out.rx_rel.clear();
  out.disagree = 0;

  out.sat_count = ingress_word(lanes_, adc, s.offset, s.gain, out.ingress.data(), out.sat.data());

  // the last four samples of word w - 1 of a gain switch take C' with the match in force
  for (int n = lanes_ - 4; tail_jump_ != 0 && n < lanes_; ++n) {
    const int slice = n % kSlices;
    const int gain = std::min(std::max(int(s.gain[slice]) + tail_jump_, 0), 1023);
    bool flagged = false;
    out.ingress[n] = int16_t(ingress_sample(adc[n], s.offset[slice], gain, &flagged));
    out.sat_count += int(flagged) - int(out.sat[n]);
    out.sat[n] = flagged;
  }
  tail_jump_ = 0;
  ffe_.step(out.ingress.data(), s.coef, out.y.data());

  int16_t E[16];
  int16_t th[12];
  expected_table(s.level, s.rho, E, th);
  std::copy(E, E + 16, out.expected);
  out.outer = signal_outer(s.level);
  slicer_.step(out.y.data(), E, th, out.dec.data(), out.err.data(), &out.trans, &out.err_sum);
  out.ted = ted(prior_, out, out.slice_ted);

  // the word before gets its correction now that its right neighbour is known
  if (words_ > 0) {
    Word& word = prior_;
    const Settings& ws = prior_settings_;
    const int scaled_gain = (ws.retime_gain * signal_recip(ws.level)) >> 6;
    word.timing = retime_estimate(ted_older_, word.ted, out.ted, scaled_gain, ws.retime_shift);
    word.y_corrected = word.y;
    const uint8_t* sat_before = sat_older_.empty() ? nullptr : sat_older_.data();
    if (ws.retime_enable && slope_wide(lanes_)) {
      int16_t entry[kSlopeWeights * kLevels];
      slope_table(word.timing, ws.slope_weight, ws.level, entry);
      slope_word(lanes_, word.y.data(), word.dec.data(), dec_older_.data(), out.dec.data(),
                 word.sat.data(), sat_before, entry, word.y_corrected.data());
    } else if (ws.retime_enable) {
      int16_t correction[16];
      retime_table(word.timing, ws.level, correction);
      retime_word(lanes_, word.y.data(), word.dec.data(), dec_older_.back(), out.dec[0],
                  word.sat.data(), sat_before, correction, word.y_corrected.data());
    }
    word.clip.assign(lanes_, 0);
    retime_clip(lanes_, word.sat.data(), word.ingress.data(),
                sat_older_.empty() ? nullptr : sat_older_.data(),
                ingress_older_.empty() ? nullptr : ingress_older_.data(), word.clip.data());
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
    dec_older_ = word.dec;
    sat_older_ = word.sat;
    ingress_older_ = word.ingress;
  }

  // the detector completes the word before the one just finished
  if (words_ > 1 && shape_.lanes() == lanes_) {
    Word& word = detect_word_;
    const Settings& ws = detect_settings_;
    int margin_thr[3];
    int slicer_thr[3];
    margin_thresholds(ws.rel_thr, word.outer, margin_thr);
    slicer_thresholds(ws.slicer_rel_thr, word.outer, slicer_thr);
    word.mlse_dec.assign(lanes_, 0);
    word.mlse_rel.assign(lanes_, 0);
    mlse_word(shape_, detect_before_.y_corrected.data(), detect_before_.expected,
              word.y_corrected.data(), word.expected, finished_.y_corrected.data(),
              finished_.expected, margin_thr, word.mlse_dec.data(), word.mlse_rel.data(),
              detect_before_.clip.empty() ? nullptr : detect_before_.clip.data(),
              word.clip.data(), finished_.clip.data());
    word.slicer_rel.assign(lanes_, 0);
    for (int n = 0; n < lanes_; ++n)
      word.slicer_rel[n] = uint8_t(slicer_grade(word.final_err[n], slicer_thr));
    word.rx_dec.assign(lanes_, 0);
    word.rx_rel.assign(lanes_, 0);
    word.disagree = mlse_select(lanes_, word.det_enable, word.mlse_dec.data(),
                                word.mlse_rel.data(), word.final_dec.data(), word.final_err.data(),
                                slicer_thr, word.rx_dec.data(), word.rx_rel.data());
    word.bits.assign(lanes_, 0);
    delivery_decoder_.step(word.rx_dec.data(), ws.precode, ws.bit_swap, word.bits.data());
    delivered_ = word;
    detect_before_ = word;
  }
  if (words_ > 0) {
    detect_word_ = finished_;
    detect_settings_ = prior_settings_;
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
