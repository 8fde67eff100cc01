#ifndef ARX_MODEL_H
#define ARX_MODEL_H

#include <cstdint>
#include <vector>

namespace arx {

constexpr int kSlices = 36;
constexpr int kTaps = 16;
constexpr int kPreTaps = 4;
constexpr int kMainTap = 4;
constexpr int kLevels = 4;
constexpr int kHistory = kTaps - 1;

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
  std::vector<uint8_t> final_dec;
  std::vector<int16_t> final_err;
  std::vector<uint8_t> bits;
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

// timing correction from the detector sums of a word and its two neighbours
int retime_estimate(int ted_before, int ted, int ted_after, int gain, int shift);
void retime_table(int timing, const int16_t level[kLevels], int16_t correction[16]);
void retime_word(int lanes, const int16_t* y, const uint8_t* dec, int dec_before, int dec_after,
                 const int16_t correction[16], int16_t* out);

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

// step() fills the tentative results of the word it is given. The corrected samples, the final
// decisions and the bits need the next word, so they complete the word before, which finished()
// returns once two words have been stepped.
class Model {
 public:
  explicit Model(int lanes);
  void set(const Settings& s);
  void step(const int8_t* adc, Word& out);
  bool has_finished() const { return words_ > 1; }
  const Word& finished() const { return finished_; }
  static void expected_table(const int16_t level[kLevels], int16_t rho, int16_t E[16],
                             int16_t th[12]);
  int lanes() const { return lanes_; }
  const Settings& settings() const { return settings_; }

 private:
  int lanes_;
  Settings settings_;
  Settings pending_;
  bool has_pending_ = false;
  Ffe ffe_;
  Slicer slicer_;
  Slicer final_slicer_;
  Decoder decoder_;
  Word prior_;
  Settings prior_settings_;
  Word finished_;
  int ted_older_ = 0;
  int dec_older_ = 0;
  long words_ = 0;
};

// timing detector over the current word, lane LANES-1 taken from the previous word
int ted(const Word& previous, const Word& current, int slice_sum[kSlices]);

}  // namespace arx

#endif
