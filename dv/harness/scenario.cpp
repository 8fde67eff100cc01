#include "scenario.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

namespace arx {

namespace {

// SNR bands: every symbol right from the high band, and the PRBS count checked in the low band,
// where the link runs close to its SER target and errors are certain
constexpr double kHighLow = 25.0;
constexpr double kHighTop = 32.0;
constexpr double kLowSpan = 1.5;
constexpr double kLowFlat = 17.5;
constexpr double kLowDispersive = 18.5;
constexpr double kPpmLimit = 150.0;
constexpr double kOffsetLimit = 6.0;
constexpr double kGainLimit = 0.05;
constexpr double kSkewLimit = 0.05;
constexpr int kEventsLeast = 4;
constexpr int kEventsMost = 10;
// events that take the link down cost a relock of about 20,000 cycles each
constexpr int kRelocksMost = 2;
constexpr long long kFirstEvent = 200;

struct Kind {
  const char* name;
  double weight;
  bool relock;
};

constexpr Kind kKinds[] = {
    {"sigloss", 1.0, true},  {"sat", 1.5, false},     {"reset-rx", 1.0, true},
    {"reset-p", 1.0, false}, {"commit", 3.0, false},  {"freeze", 1.5, false},
    {"force", 1.5, false},   {"snapshot", 2.0, false},
};

std::string number(double value, int digits) {
  char text[32];
  snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

}  // namespace

bool parse_stimulus(const std::string& text, Stimulus* stimulus) {
  std::vector<std::string> parts;
  size_t start = 0;
  while (true) {
    const size_t at = text.find(',', start);
    parts.push_back(text.substr(start, at - start));
    if (at == std::string::npos) break;
    start = at + 1;
  }
  if (parts.size() < 2 || parts[0].size() < 2 || parts[0][0] != '+') return false;
  char* end = nullptr;
  stimulus->at = std::strtoll(parts[0].c_str() + 1, &end, 10);
  if (!end || *end || stimulus->at < 0) return false;
  stimulus->kind = parts[1];
  std::vector<long long> values;
  for (size_t n = 2; n < parts.size(); ++n) {
    values.push_back(std::strtoll(parts[n].c_str(), &end, 10));
    if (!end || *end || values.back() < 0) return false;
  }
  const std::string& kind = stimulus->kind;
  if (kind == "sigloss" || kind == "sat") {
    if (values.size() != 1 || values[0] < 1) return false;
    stimulus->length = values[0];
  } else if (kind == "commit") {
    if (values.size() != 1 || values[0] < 1 || values[0] > 127) return false;
    stimulus->mask = int(values[0]);
  } else if (kind == "freeze") {
    if (values.size() != 1 || values[0] > 7) return false;
    stimulus->mask = int(values[0]);
  } else if (kind == "snapshot") {
    if (values.size() != 1 || values[0] > 15) return false;
    stimulus->mask = int(values[0]);
  } else if (kind == "force") {
    if (values.size() != 2 || values[0] < 1 || values[0] > 7 || values[1] < 1) return false;
    stimulus->mask = int(values[0]);
    stimulus->length = values[1];
  } else if (kind == "reset-rx" || kind == "reset-p") {
    if (!values.empty()) return false;
  } else {
    return false;
  }
  return true;
}

std::string draw_scenario(uint64_t seed, long long symbols) {
  std::mt19937_64 random(seed * 0x9e3779b97f4a7c15ull + 0x5ce7a210ull);
  auto uniform = [&random](double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(random);
  };
  auto pick = [&random](int count) { return int(random() % uint64_t(count)); };
  auto chance = [&uniform](double p) { return uniform(0.0, 1.0) < p; };

  // link
  const char* channels[3] = {"flat", "optical", "postcursor"};
  const std::string channel = channels[pick(3)];
  const bool high = chance(0.65);
  const double low = channel == "flat" ? kLowFlat : kLowDispersive;
  const double snr = high ? uniform(kHighLow, kHighTop) : uniform(low, low + kLowSpan);
  const double ppm = uniform(-kPpmLimit, kPpmLimit);
  const int patterns[3] = {7, 15, 31};
  const int pattern = patterns[pick(3)];
  const bool detector = chance(0.75);
  if (symbols <= 0) symbols = 1000 * (200 + pick(201));

  std::string line = "--channel " + channel + " --snr " + number(snr, 2) + " --ppm " +
                     number(ppm, 1) + " --adc-offset " + number(uniform(0.0, kOffsetLimit), 2) +
                     " --adc-gain " + number(uniform(0.0, kGainLimit), 3) + " --adc-skew " +
                     number(uniform(0.0, kSkewLimit), 3);
  if (chance(0.3)) line += " --sj 0.2,20000";
  line += " --pattern prbs" + std::to_string(pattern);
  line += std::string(" --precode ") + (chance(0.5) ? "on" : "off");
  line += std::string(" --bit-swap ") + (chance(0.5) ? "on" : "off");
  line += std::string(" --det-enable ") + (detector ? "on" : "off");

  // interrupts: signal loss, and saturation where the signal never reaches the rails by itself,
  // which takes the flat channel and the high band
  std::string irq;
  if (chance(0.5)) irq = "signal_loss";
  if (high && chance(0.5)) {
    const int threshold = 8 + pick(kLanes - 8);
    if (channel == "flat") {
      irq += std::string(irq.empty() ? "" : ",") + "saturation";
      line += " --sat-threshold " + std::to_string(threshold);
    }
  }
  if (!irq.empty()) line += " --irq " + irq;
  if (chance(0.5)) line += " --check-model";
  line += " --prbs-check";
  if (high) line += " --expect-errors 0";
  line += " --symbols " + std::to_string(symbols) + " --watchdog 70000 --seed " +
          std::to_string(seed) + " --eye off";

  // events over the valid span, some of them in the same cycle as the one before
  double total = 0.0;
  for (const Kind& kind : kKinds) total += kind.weight;
  const long long span = std::max(kFirstEvent + 1, symbols / kLanes * 4 / 5);
  const int count = kEventsLeast + pick(kEventsMost - kEventsLeast + 1);
  int relocks = 0;
  long long previous = -1;
  bool reset_rx = false;
  std::vector<std::string> events;
  for (int n = 0; n < count; ++n) {
    const Kind* kind = nullptr;
    while (!kind) {
      double draw = uniform(0.0, total);
      for (const Kind& entry : kKinds) {
        draw -= entry.weight;
        if (draw <= 0.0) {
          kind = &entry;
          break;
        }
      }
      if (!kind) kind = &kKinds[0];
      if (kind->relock && relocks >= kRelocksMost) kind = nullptr;
    }
    relocks += kind->relock;
    const long long at = previous >= 0 && chance(0.25)
                             ? previous
                             : kFirstEvent + (long long)(random() % uint64_t(span - kFirstEvent));
    previous = at;
    std::string event = " --at +" + std::to_string(at) + "," + kind->name;
    const std::string name = kind->name;
    reset_rx |= name == "reset-rx";
    if (name == "sigloss") event += "," + std::to_string(100 + pick(2901));
    else if (name == "sat") event += "," + std::to_string(1 + pick(8));
    else if (name == "commit") event += "," + std::to_string(1 + pick(127));
    else if (name == "freeze") event += ",";
    else if (name == "force")
      event += "," + std::to_string(1 + pick(7)) + "," + std::to_string(200 + pick(2801));
    else if (name == "snapshot") {
      const int spaces[9] = {0, 1, 2, 2, 3, 4, 5, 6, 7};
      event += "," + std::to_string(spaces[pick(9)]);
    }
    if (name == "freeze") event += std::to_string(pick(8));
    events.push_back(event);
  }

  // An rx_rst_n returns the groups to their reset values and the commit after it brings a freeze
  // back, so the link would have to come up with reset taps or targets, which the specification
  // does not promise. A test with the pulse therefore releases every freeze it draws.
  for (std::string& event : events) {
    const size_t at = event.find(",freeze,");
    if (reset_rx && at != std::string::npos) event = event.substr(0, at) + ",freeze,0";
    line += event;
  }
  return line;
}

}  // namespace arx
