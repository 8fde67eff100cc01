#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "arx_model.h"
#include "channel.h"

namespace {

constexpr double kBound = 1e-5;
constexpr int kTrainSymbols = 200000;
constexpr double kRhoCap = 0.75;

// the detector SER must lie within a factor of ten of 2e-4 for the run to count as operating SNR
constexpr double kSerLow = 2e-5;
constexpr double kSerHigh = 2e-3;

struct Case {
  std::string name;
  std::string channel;
  double snr_db;
  double phase;
  int rho_code;  // -1 when solved
  double gain;
  double clip_min;
};

// operating SNR and lock phase of each channel from the float model's sweeps
const Case kCases[] = {
    {"flat", "flat", 18.2, 0.0, -1, 1.0, 0.0},
    {"postcursor", "postcursor", 18.4, 0.0, -1, 1.0, 0.0},
    {"optical", "optical", 18.7, -0.205, -1, 1.0, 0.0},
    {"postcursor_rho_cap", "postcursor", 18.4, 0.0, 96, 1.0, 0.0},
    // gain 1.2 takes the outer expected values beyond the rail, where the one-sided metric of a
    // clipped lane changes decisions. At gains that clip only a few percent it changed almost none.
    {"optical_clip", "optical", 18.7, -0.205, -1, 1.2, 0.05},
    {"postcursor_rho_above_cap", "postcursor", 18.4, 0.0, 127, 1.0, 0.0},
};

// the case above the cap shows that the check can fail, and runs only when named
constexpr int kDefaultCases = 5;

struct Options {
  std::string case_dir = "dv/tests/cases";
  long long symbols = 10000000;
  int lanes = 144;
  uint64_t seed = 1;
  std::vector<std::string> cases;
};

// baud-spaced ADC samples at a fixed phase with white Gaussian noise, as the harness makes them.
// The gain scales signal and noise together against the outer main cursor at 96 LSB.
class Source {
 public:
  Source(const arx::Channel& channel, double phase, double snr_db, double gain, uint64_t seed)
      : random_(seed), levels_(channel.levels()) {
    const double scale = gain * 96.0 / (channel.outer_level() * channel.main_cursor());
    const double power = scale * scale * channel.sampled_power();
    sigma_ = std::sqrt(power / std::pow(10.0, snr_db / 10.0));
    const int first = int(std::ceil(channel.first() - phase));
    const int last = int(std::floor(channel.last() - phase));
    for (int k = first; k <= last; ++k) {
      taps_.push_back(scale * channel.pulse(phase + k));
      lags_.push_back(k);
    }
    pad_ = std::max(std::abs(first), std::abs(last)) + 1;
  }

  // symbol i and ADC sample i, the sample taken phase UI after the main cursor of symbol i
  void make(long long count, std::vector<uint8_t>& symbols, std::vector<int8_t>& adc) {
    std::uniform_int_distribution<int> draw(0, 3);
    std::normal_distribution<double> gauss(0.0, 1.0);
    std::vector<uint8_t> padded(size_t(count + 2 * pad_));
    for (auto& s : padded) s = uint8_t(draw(random_));
    symbols.assign(padded.begin() + pad_, padded.begin() + pad_ + count);
    adc.assign(size_t(count), 0);
    for (long long i = 0; i < count; ++i) {
      double signal = 0.0;
      for (size_t k = 0; k < taps_.size(); ++k) {
        const long long j = i - lags_[k] + pad_;
        signal += levels_[padded[size_t(j)]] * taps_[k];
      }
      const long value = std::lround(signal + sigma_ * gauss(random_));
      adc[size_t(i)] = int8_t(std::min(127L, std::max(-128L, value)));
    }
  }

 private:
  std::mt19937_64 random_;
  const double* levels_;
  double sigma_ = 0.0;
  std::vector<double> taps_;
  std::vector<int> lags_;
  int pad_ = 0;
};

// least squares by normal equations and Gaussian elimination with partial pivoting
bool solve(std::vector<std::vector<double>> a, std::vector<double> b, std::vector<double>& x) {
  const int n = int(b.size());
  for (int col = 0; col < n; ++col) {
    int pivot = col;
    for (int r = col + 1; r < n; ++r)
      if (std::fabs(a[r][col]) > std::fabs(a[pivot][col])) pivot = r;
    if (std::fabs(a[pivot][col]) < 1e-12) return false;
    std::swap(a[col], a[pivot]);
    std::swap(b[col], b[pivot]);
    for (int r = col + 1; r < n; ++r) {
      const double f = a[r][col] / a[col][col];
      for (int c = col; c < n; ++c) a[r][c] -= f * a[col][c];
      b[r] -= f * b[col];
    }
  }
  x.assign(n, 0.0);
  for (int r = n - 1; r >= 0; --r) {
    double sum = b[r];
    for (int c = r + 1; c < n; ++c) sum -= a[r][c] * x[c];
    x[r] = sum / a[r][r];
  }
  return true;
}

struct Equalizer {
  int16_t coef[arx::kTaps];
  int16_t level[arx::kLevels];
  int16_t rho;
  double rho_solved;
};

// MMSE equalizer to the target T[d[n]] + rho T[d[n-1]] with T the channel levels times a gain.
// The main tap is pinned at 1.0 and the first precursor at 0. The first postcursor is held at 0
// while rho is solved, as in the float model. With rho fixed above the channel's own postcursor it
// is left free, because only c(+1) can add the difference.
bool design(const arx::Channel& channel, const Case& c, uint64_t seed, Equalizer& eq,
            std::string* error) {
  Source source(channel, c.phase, c.snr_db, c.gain, seed);
  std::vector<uint8_t> symbols;
  std::vector<int8_t> adc;
  source.make(kTrainSymbols, symbols, adc);
  const double* levels = channel.levels();

  std::vector<int> free_taps;
  for (int k = -arx::kPreTaps; k < arx::kTaps - arx::kPreTaps; ++k)
    if (k < -1 || k > 1 || (k == 1 && c.rho_code >= 0)) free_taps.push_back(k);

  auto fit = [&](double fixed_rho, bool with_rho, std::vector<double>& u) {
    const int n = int(free_taps.size()) + (with_rho ? 2 : 1);
    std::vector<std::vector<double>> a(n, std::vector<double>(n, 0.0));
    std::vector<double> b(n, 0.0), row(n);
    for (int m = 16; m < kTrainSymbols - 16; ++m) {
      int col = 0;
      for (int k : free_taps) row[col++] = adc[size_t(m - k)];
      const double now = levels[symbols[size_t(m)]];
      const double before = levels[symbols[size_t(m - 1)]];
      if (with_rho) {
        row[col++] = -now;
        row[col++] = -before;
      } else {
        row[col++] = -(now + fixed_rho * before);
      }
      const double target = -double(adc[size_t(m)]);
      for (int r = 0; r < n; ++r) {
        b[r] += row[r] * target;
        for (int q = 0; q < n; ++q) a[r][q] += row[r] * row[q];
      }
    }
    return solve(a, b, u);
  };

  std::vector<double> u;
  double gain = 0.0, rho = 0.0;
  if (c.rho_code < 0) {
    if (!fit(0.0, true, u)) {
      *error = "singular equalizer solve";
      return false;
    }
    gain = u[free_taps.size()];
    rho = u[free_taps.size() + 1] / gain;
    eq.rho_solved = rho;
  }
  if (c.rho_code >= 0 || rho > kRhoCap) {
    rho = c.rho_code >= 0 ? c.rho_code / 128.0 : kRhoCap;
    if (!fit(rho, false, u)) {
      *error = "singular equalizer solve";
      return false;
    }
    gain = u[free_taps.size()];
    if (c.rho_code >= 0) eq.rho_solved = rho;
  }

  for (int k = 0; k < arx::kTaps; ++k) eq.coef[k] = 0;
  eq.coef[arx::kMainTap] = 256;
  for (size_t i = 0; i < free_taps.size(); ++i)
    eq.coef[free_taps[i] + arx::kPreTaps] = int16_t(arx::saturate(std::lround(256.0 * u[i]), 10));
  for (int j = 0; j < arx::kLevels; ++j)
    eq.level[j] = int16_t(arx::saturate(std::lround(gain * levels[j]), 10));
  eq.rho = int16_t(arx::saturate(std::lround(128.0 * rho), 8));
  return true;
}

struct Result {
  long long symbols = 0;
  long long disagreements = 0;
  long long detector_errors = 0;
  long long viterbi_errors = 0;
  long long slicer_errors = 0;
  long long first_disagreement = -1;
  long long clipped = 0;
  long long clip_mismatches = 0;
};

bool run(const Options& options, const Case& c, Result& result, std::string* error) {
  arx::Channel channel;
  if (!channel.load(options.case_dir + "/channel_" + c.channel + ".txt", error)) return false;

  Equalizer eq{};
  if (!design(channel, c, options.seed * 7919 + 17, eq, error)) return false;
  std::printf("case %s: channel %s, SNR %.1f dB, phase %+.3f UI, gain %.3f, fixed taps from a "
              "double-precision MMSE solve (no adaptation)\n",
              c.name.c_str(), c.channel.c_str(), c.snr_db, c.phase, c.gain);
  std::printf("  coef");
  for (int k = 0; k < arx::kTaps; ++k) std::printf(" %d", eq.coef[k]);
  std::printf(", targets %d %d %d %d, rho code %d (%s %.3f)\n", eq.level[0], eq.level[1],
              eq.level[2], eq.level[3], eq.rho, c.rho_code >= 0 ? "fixed" : "solved",
              eq.rho_solved);

  const int lanes = options.lanes;
  const long long words = (options.symbols + lanes - 1) / lanes + 3;
  const long long count = words * lanes;
  Source source(channel, c.phase, c.snr_db, c.gain, options.seed);
  std::vector<uint8_t> symbols;
  std::vector<int8_t> adc;
  source.make(count, symbols, adc);

  // clip side of lane n from its main-tap sample n - 4, which the ingress at unit gain and zero
  // offset passes unchanged, so it is flagged exactly when the ADC sample is at a rail
  std::vector<int8_t> clip(size_t(count), 0);
  for (long long n = arx::kMainTap; n < count; ++n) {
    const int sample = adc[size_t(n - arx::kMainTap)];
    clip[size_t(n)] = int8_t(sample >= 127 ? 1 : sample <= -128 ? -1 : 0);
  }

  arx::Model model(lanes);
  arx::Settings settings = arx::Settings::defaults(lanes);
  std::copy(eq.coef, eq.coef + arx::kTaps, settings.coef);
  std::copy(eq.level, eq.level + arx::kLevels, settings.level);
  settings.rho = eq.rho;
  model.set(settings);

  std::vector<int16_t> y(size_t(count), 0);
  std::vector<uint8_t> bank(size_t(count), 0);
  std::vector<uint8_t> detected(size_t(count), 0);
  std::vector<uint8_t> sliced(size_t(count), 0);
  std::vector<int8_t> model_clip(size_t(count), 0);
  int16_t tables[2][16] = {};
  arx::Word word;
  for (long long w = 0; w < words; ++w) {
    model.step(&adc[size_t(w * lanes)], word);
    if (model.has_finished()) {
      const arx::Word& f = model.finished();
      const size_t base = size_t((w - 1) * lanes);
      std::copy(f.y_corrected.begin(), f.y_corrected.end(), y.begin() + base);
      std::copy(f.final_dec.begin(), f.final_dec.end(), sliced.begin() + base);
      std::copy(f.clip.begin(), f.clip.end(), model_clip.begin() + base);
      std::fill(bank.begin() + base, bank.begin() + base + lanes, uint8_t(f.version));
      std::copy(f.expected, f.expected + 16, tables[f.version]);
    }
    if (model.has_delivered()) {
      const arx::Word& d = model.delivered();
      std::copy(d.mlse_dec.begin(), d.mlse_dec.end(), detected.begin() + size_t((w - 2) * lanes));
    }
  }

  // finished words 0 .. words - 2, delivered words 0 .. words - 3
  const long long finished = (words - 1) * lanes;
  const std::vector<uint8_t> full =
      arx::viterbi_full(y.data(), bank.data(), tables, size_t(finished), clip.data());

  // word 0 borrows a zero word, so the comparison starts at word 1
  for (long long n = lanes; n < (words - 2) * lanes; ++n) {
    ++result.symbols;
    result.clipped += clip[size_t(n)] != 0;
    result.clip_mismatches += clip[size_t(n)] != model_clip[size_t(n)];
    if (detected[size_t(n)] != full[size_t(n)]) {
      if (result.first_disagreement < 0) result.first_disagreement = n;
      ++result.disagreements;
    }

    // lane n of a word is the equalized sample n - 4
    const long long sample = n - arx::kPreTaps;
    const int sent = symbols[size_t(sample)];
    result.detector_errors += detected[size_t(n)] != sent;
    result.viterbi_errors += full[size_t(n)] != sent;
    result.slicer_errors += sliced[size_t(n)] != sent;
  }
  return true;
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string key = argv[i];
    const bool has_value = i + 1 < argc;
    if (key == "--case-dir" && has_value) {
      options.case_dir = argv[++i];
    } else if (key == "--symbols" && has_value) {
      options.symbols = std::atoll(argv[++i]);
    } else if (key == "--lanes" && has_value) {
      options.lanes = std::atoi(argv[++i]);
    } else if (key == "--seed" && has_value) {
      options.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (key == "--case" && has_value) {
      options.cases.push_back(argv[++i]);
    } else {
      std::fprintf(stderr, "arx_invariant: unknown or incomplete option '%s'\n", key.c_str());
      std::exit(2);
    }
  }
  if (options.lanes <= 0 || options.lanes % arx::kBlock != 0 || options.symbols <= 0) {
    std::fprintf(stderr, "arx_invariant: --lanes must be a positive multiple of %d and --symbols "
                 "positive\n", arx::kBlock);
    std::exit(2);
  }
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  Options options = parse(argc, argv);
  if (options.cases.empty())
    for (int k = 0; k < kDefaultCases; ++k) options.cases.push_back(kCases[k].name);

  int failures = 0;
  for (const std::string& name : options.cases) {
    const Case* c = nullptr;
    for (const Case& known : kCases)
      if (known.name == name) c = &known;
    if (!c) {
      std::printf("FAIL %s: no such case\n", name.c_str());
      ++failures;
      continue;
    }
    Result result;
    std::string error;
    if (!run(options, *c, result, &error)) {
      std::printf("FAIL %s: %s\n", name.c_str(), error.c_str());
      ++failures;
      continue;
    }

    const double symbols = double(result.symbols);
    const double rate = result.disagreements / symbols;
    const double ser = result.detector_errors / symbols;
    const bool enough = result.symbols >= options.symbols;
    const bool operating = ser >= kSerLow && ser <= kSerHigh;
    const double clipped = result.clipped / symbols;
    const bool clips = clipped >= c->clip_min;
    const bool pass = enough && operating && clips && result.clip_mismatches == 0 && rate < kBound;
    std::printf("  SER against the sent symbols: final slicer %.3e, detector %.3e, full-length "
                "Viterbi %.3e\n",
                result.slicer_errors / symbols, ser, result.viterbi_errors / symbols);
    std::printf("  clipped symbols %lld (%.2f %%), clip sides that differ from the model's %lld\n",
                result.clipped, 100.0 * clipped, result.clip_mismatches);
    if (result.first_disagreement >= 0)
      std::printf("  first disagreement at symbol %lld (word %lld, lane %lld)\n",
                  result.first_disagreement, result.first_disagreement / options.lanes,
                  result.first_disagreement % options.lanes);
    if (!operating)
      std::printf("  detector SER outside %.0e to %.0e, not at operating SNR\n", kSerLow, kSerHigh);
    if (!clips)
      std::printf("  clipped fraction under the case's %.2f %%\n", 100.0 * c->clip_min);
    std::printf("%s %s: symbols %lld, disagreements %lld, rate %.3e, bound %.0e\n",
                pass ? "PASS" : "FAIL", name.c_str(), result.symbols, result.disagreements, rate,
                kBound);
    std::fflush(stdout);
    failures += !pass;
  }
  return failures ? 1 : 0;
}
