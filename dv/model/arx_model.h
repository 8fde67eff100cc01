#ifndef ARX_MODEL_H
#define ARX_MODEL_H

#include <cstddef>
#include <cstdint>
#include <memory>
#include <vector>

namespace arx {

constexpr int kSlices = 36;
constexpr int kTaps = 16;
constexpr int kPreTaps = 4;
constexpr int kMainTap = 4;
constexpr int kLevels = 4;
constexpr int kHistory = kTaps - 1;

// sequence detector
constexpr int kStates = 4;
constexpr int kBlock = 18;
constexpr int kAcquire = 12;
constexpr int kTruncate = 12;
constexpr int kDiffLimit = 63;
constexpr int kMarginLimit = 255;

// signal scale of a table bank and the settings that follow it
constexpr int kOuterMin = 16;
constexpr int kOuterRef = 96;
constexpr int kRelativeFrac = 7;
constexpr int kSquareFrac = 13;

// slope of the timing correction over the decisions n - 3 to n + 3, from 288 lanes on
constexpr int kSlopeReach = 3;
constexpr int kSlopeWeights = 2 * kSlopeReach + 1;
constexpr int kSlopeWideLanes = 288;
constexpr int kSlopeEntryBits = 10;
constexpr int kSlopeEntryFrac = 2;

// fixed-point helpers
int64_t saturate(int64_t value, int bits);
int64_t shift_right(int64_t value, int bits);
int64_t sign_extend(uint64_t value, int bits);

struct Settings {
  int16_t offset[kSlices];
  uint16_t gain[kSlices];
  int16_t coef[kTaps];
  int16_t level[kLevels];
  int16_t rho;
  bool precode = false;
  bool bit_swap = false;
  bool retime_enable = true;
  uint16_t retime_gain = 133;
  uint8_t retime_shift = 15;
  // weight k at index k + 3, LSB 1/64, used from 288 lanes on
  int8_t slope_weight[kSlopeWeights] = {-8, 9, -70, 22, 60, -24, 9};
  bool det_enable = true;
  // relative settings, applied with the signal scale of each word's own bank
  uint8_t rel_thr[3] = {28, 71, 128};
  uint8_t slicer_rel_thr[3] = {19, 29, 37};
  static Settings defaults(int lanes = 144);
};

struct Word {
  std::vector<int16_t> ingress;
  std::vector<uint8_t> sat;
  int sat_count = 0;
  std::vector<int16_t> y;
  std::vector<uint8_t> dec;
  std::vector<int16_t> err;
  int trans = 0;
  int err_sum = 0;
  int ted = 0;
  int slice_ted[kSlices] = {};

  // filled once the next word is known
  int timing = 0;
  std::vector<int16_t> y_corrected;
  // clip side of each lane's main-tap sample, +1 high, -1 low, 0 none
  std::vector<int8_t> clip;
  std::vector<uint8_t> final_dec;
  std::vector<int16_t> final_err;
  std::vector<uint8_t> bits;

  // table of the word's own settings, and the version bit that names its bank
  int version = 0;
  int16_t expected[16] = {};
  int outer = kOuterRef;
  bool det_enable = true;

  // filled once the word after next is known, see Model::delivered()
  std::vector<uint8_t> mlse_dec;
  std::vector<uint8_t> mlse_rel;
  std::vector<uint8_t> slicer_rel;
  std::vector<uint8_t> rx_dec;
  std::vector<uint8_t> rx_rel;
  int disagree = 0;
};

// ingress
int ingress_sample(int adc, int offset, int gain, bool* saturated);
int ingress_word(int lanes, const int8_t* adc, const int16_t offset[kSlices],
                 const uint16_t gain[kSlices], int16_t* out, uint8_t* sat);

// equalizer with the tail of the previous word as history
class Ffe {
 public:
  explicit Ffe(int lanes);
  void clear();
  void set_history(const int16_t* tail);
  const int16_t* history() const { return history_.data(); }
  void step(const int16_t* x, const int16_t coef[kTaps], int16_t* y);
  static int output(const int16_t* window, const int16_t coef[kTaps]);

 private:
  int lanes_;
  std::vector<int16_t> history_;
  std::vector<int16_t> line_;
};

// tentative decisions seeded with the last decision of the previous word
class Slicer {
 public:
  explicit Slicer(int lanes);
  int previous = 0;
  void step(const int16_t* y, const int16_t expected[16], const int16_t threshold[12],
            uint8_t* dec, int16_t* err, int* trans, int* err_sum);
  static int decide(int y, int previous, const int16_t threshold[12]);

 private:
  int lanes_;
};

// timing correction from the detector sums of a word and its two neighbours, sat and sat_before
// the ingress flags of the word and of the word before it (null for none saturated)
int retime_estimate(int ted_before, int ted, int ted_after, int gain, int shift);
void retime_table(int timing, const int16_t level[kLevels], int16_t correction[16]);
void retime_word(int lanes, const int16_t* y, const uint8_t* dec, int dec_before, int dec_after,
                 const uint8_t* sat, const uint8_t* sat_before, const int16_t correction[16],
                 int16_t* out);

// Seven-weight correction, used instead of the table and the two neighbours from 288 lanes on.
// entry[4 * (k + 3) + j] is e[k][j] in quarter LSB. The decisions of the neighbouring words may be
// null for all 0.
constexpr bool slope_wide(int lanes) { return lanes >= kSlopeWideLanes; }
int slope_entry(int timing, int weight, int level);
void slope_table(int timing, const int8_t weight[kSlopeWeights], const int16_t level[kLevels],
                 int16_t entry[kSlopeWeights * kLevels]);
int slope_lane(int y, const int16_t entry[kSlopeWeights * kLevels],
               const int decision[kSlopeWeights]);
void slope_word(int lanes, const int16_t* y, const uint8_t* dec, const uint8_t* dec_before,
                const uint8_t* dec_after, const uint8_t* sat, const uint8_t* sat_before,
                const int16_t entry[kSlopeWeights * kLevels], int16_t* out);

// clip side of the main-tap sample of every lane, from the ingress flags and samples of the word
// and of the word before (null for none clipped)
void retime_clip(int lanes, const uint8_t* sat, const int16_t* ingress, const uint8_t* sat_before,
                 const int16_t* ingress_before, int8_t* clip);

// precoder inverse, gray code and bit order
class Decoder {
 public:
  explicit Decoder(int lanes);
  int previous = 0;
  void step(const uint8_t* dec, bool precode, bool bit_swap, uint8_t* bits);
  static int gray(int level);

 private:
  int lanes_;
};

// sliding-block detector geometry, shipped builds use LANES/18 decoders of 12, 18 and 12 steps
struct MlseShape {
  int decoders = 8;
  int block = kBlock;
  int acquire = kAcquire;
  int truncate = kTruncate;
  static MlseShape shipped(int lanes) {
    return MlseShape{lanes / kBlock, kBlock, kAcquire, kTruncate};
  }
  int lanes() const { return decoders * block; }
  int steps() const { return acquire + block + truncate; }
};

int branch_metric(int y, int expected, int clip = 0);
int margin_grade(int margin, const uint8_t threshold[3]);
int slicer_grade(int err, const uint8_t threshold[3]);
int margin_grade(int margin, const int threshold[3]);
int slicer_grade(int err, const int threshold[3]);

// outer = max(16, floor((T3 - T0) / 2)) of a bank's targets. A relative setting R applies as
// (R * outer) >> 7, and a metric-margin threshold, which scales with the square of the amplitude,
// as (R * outer * outer) >> 13.
int signal_outer(const int16_t level[kLevels]);
// reciprocal of the signal scale against the reference 96, LSB 1/64
int signal_recip(const int16_t level[kLevels]);
int relative_linear(int setting, int outer);
int relative_square(int setting, int outer);
void margin_thresholds(const uint8_t setting[3], int outer, int threshold[3]);
void slicer_thresholds(const uint8_t setting[3], int outer, int threshold[3]);

// One window from equal path metrics. expected[t] is the 16-entry table of step t and clip[t] the
// clip side of its sample (null for none). Writes the decisions and reliabilities of steps acquire
// to acquire + block - 1.
void mlse_window(int steps, int acquire, int block, const int16_t* y,
                 const int16_t* const* expected, const uint8_t rel_thr[3], uint8_t* dec,
                 uint8_t* rel, const int8_t* clip = nullptr);
void mlse_window(int steps, int acquire, int block, const int16_t* y,
                 const int16_t* const* expected, const int rel_thr[3], uint8_t* dec,
                 uint8_t* rel, const int8_t* clip = nullptr);

// Decoder output of word w from the corrected words w - 1, w and w + 1, each with its own table.
// The clip sides of the three words may each be null for none clipped.
void mlse_word(const MlseShape& shape, const int16_t* y_before, const int16_t expected_before[16],
               const int16_t* y, const int16_t expected[16], const int16_t* y_after,
               const int16_t expected_after[16], const uint8_t rel_thr[3], uint8_t* dec,
               uint8_t* rel, const int8_t* clip_before = nullptr, const int8_t* clip = nullptr,
               const int8_t* clip_after = nullptr);
void mlse_word(const MlseShape& shape, const int16_t* y_before, const int16_t expected_before[16],
               const int16_t* y, const int16_t expected[16], const int16_t* y_after,
               const int16_t expected_after[16], const int rel_thr[3], uint8_t* dec,
               uint8_t* rel, const int8_t* clip_before = nullptr, const int8_t* clip = nullptr,
               const int8_t* clip_after = nullptr);

// Source select of the delivered word and the disagreement count, which is taken in both modes.
// Returns the disagreement count.
int mlse_select(int lanes, bool enable, const uint8_t* mlse_dec, const uint8_t* mlse_rel,
                const uint8_t* slicer_dec, const int16_t* slicer_err,
                const uint8_t slicer_rel_thr[3], uint8_t* dec, uint8_t* rel);
int mlse_select(int lanes, bool enable, const uint8_t* mlse_dec, const uint8_t* mlse_rel,
                const uint8_t* slicer_dec, const int16_t* slicer_err,
                const int slicer_rel_thr[3], uint8_t* dec, uint8_t* rel);

// Full-length Viterbi: one trellis over the whole run from equal path metrics, the survivor
// predecessor of every state and step kept (2 bits each), and one traceback from the lowest state
// with the least metric. Symbol t uses y[t], the table tables[bank[t]] and the clip side clip[t]
// (null for none clipped). Branch metrics and ties follow the detector.
std::vector<uint8_t> viterbi_full(const int16_t* y, const uint8_t* bank,
                                  const int16_t (*tables)[16], size_t count,
                                  const int8_t* clip = nullptr);

// step() fills the tentative results of the word it is given. The corrected samples, the final
// decisions and the bits need the next word, so they complete the word before, which finished()
// returns once two words have been stepped. In finished() the bits are the decoded final-slicer
// decisions.
//
// The detector needs one more word of look-ahead. After step(n), delivered() returns word n - 2
// with everything of finished() plus the detector fields: mlse_dec and mlse_rel from the decoders,
// slicer_rel graded from final_err, disagree, and rx_dec, rx_rel and bits as the block delivers
// them (m_rx_data and m_rx_rel), taken from the decoders when det_enable of that word is set and
// from the final slicer otherwise. Both reliabilities take the word's relative thresholds with the
// outer of the word's own targets, which are those of its expected-value table. The bits of
// delivered() come from their own decoder over rx_dec.
// Word 0 borrows lanes of a zero word with the reset table. has_delivered() stays false unless
// LANES is a multiple of 18.
//
// det_enable of a word is Settings::det_enable and the sequencer enable given to
// set_sequencer_enable() before the word is stepped. A caller that learns the enable later can
// recompute rx_dec, rx_rel and bits of a delivered word with mlse_select() and a Decoder of its
// own.
//
// Every set() whose taps, targets or rho differ from the settings in force inverts the version bit
// from the word it applies to, and commit() always inverts it, as a commit does in the block.
class Model {
 public:
  explicit Model(int lanes);
  void set(const Settings& s);
  void commit(const Settings& s);
  void set_sequencer_enable(bool enable) { sequencer_enable_ = enable; }
  void step(const int8_t* adc, Word& out);
  // The word stepped last is word w - 1 of a gain write or step whose common gain moves by jump
  // (C' - C). It is stepped again with its lanes LANES - 4 to LANES - 1 corrected with C', and out
  // takes its tentative results. finished() and delivered() then hold the two words before it
  // again, as the new tail changes them. Call before the step of word w, after its set().
  void gain_switch(int jump, Word& out);
  bool has_finished() const { return words_ > 1; }
  const Word& finished() const { return finished_; }
  bool has_delivered() const { return words_ > 2 && shape_.lanes() == lanes_; }
  const Word& delivered() const { return delivered_; }
  int version() const { return version_; }
  static void expected_table(const int16_t level[kLevels], int16_t rho, int16_t E[16],
                             int16_t th[12]);
  int lanes() const { return lanes_; }
  const Settings& settings() const { return settings_; }

 private:
  int lanes_;
  Settings settings_;
  Settings pending_;
  bool has_pending_ = false;
  bool force_version_ = false;
  bool sequencer_enable_ = true;
  int version_ = 0;
  Ffe ffe_;
  Slicer slicer_;
  Slicer final_slicer_;
  Decoder decoder_;
  Word prior_;
  Settings prior_settings_;
  Word finished_;
  Word detect_before_;
  Word detect_word_;
  Word delivered_;
  Settings detect_settings_;
  Decoder delivery_decoder_;
  MlseShape shape_;
  int ted_older_ = 0;
  std::vector<uint8_t> dec_older_;
  std::vector<uint8_t> sat_older_;
  std::vector<int16_t> ingress_older_;
  long words_ = 0;
  int tail_jump_ = 0;
  std::vector<int8_t> adc_last_;
  std::shared_ptr<Model> before_last_;
};

// timing detector over the current word, lane LANES-1 taken from the previous word
int ted(const Word& previous, const Word& current, int slice_sum[kSlices]);

}  // namespace arx

#endif
