#include "channel.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace arx {

bool Channel::load(const std::string& path, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open channel table " + path;
    return false;
  }
  name_ = path;
  taps_.clear();
  bool in_pulse = false;
  bool have_levels = false;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key)) continue;

    if (key == "levels") {
      for (double& level : levels_) fields >> level;
      have_levels = bool(fields);
    } else if (key == "oversample") {
      fields >> oversample_;
    } else if (key == "cursor") {
      fields >> cursor_;
    } else if (key == "pulse") {
      in_pulse = true;
    } else if (in_pulse) {
      char* end = nullptr;
      const double value = std::strtod(key.c_str(), &end);
      if (*end != '\0') {
        *error = path + ":" + std::to_string(number) + ": bad pulse value '" + key + "'";
        return false;
      }
      taps_.push_back(value);
    } else {
      *error = path + ":" + std::to_string(number) + ": unknown key '" + key + "'";
      return false;
    }
  }

  if (!have_levels || oversample_ < 1 || taps_.empty() || cursor_ < 0 ||
      cursor_ >= int(taps_.size())) {
    *error = path + ": table needs levels, oversample >= 1, a pulse and a cursor inside it";
    return false;
  }
  if (main_cursor() <= 0.0) {
    *error = path + ": main cursor must be positive";
    return false;
  }
  return true;
}

double Channel::pulse(double t) const {
  const double x = t * oversample_ + cursor_;
  if (x < 0.0) return 0.0;
  const int index = int(std::floor(x));
  const int count = int(taps_.size());
  if (index >= count - 1) return index == count - 1 && x == index ? taps_[index] : 0.0;
  const double fraction = x - index;
  return taps_[index] * (1.0 - fraction) + taps_[index + 1] * fraction;
}

double Channel::outer_level() const {
  return std::max(std::fabs(levels_[0]), std::fabs(levels_[3]));
}

double Channel::sampled_power() const {
  double mean = 0.0;
  double square = 0.0;
  for (double level : levels_) {
    mean += level / 4.0;
    square += level * level / 4.0;
  }
  const double variance = square - mean * mean;

  double energy = 0.0;
  double sum = 0.0;
  for (int index = cursor_ % oversample_; index < int(taps_.size()); index += oversample_) {
    energy += taps_[index] * taps_[index];
    sum += taps_[index];
  }
  return variance * energy + mean * mean * sum * sum;
}

double Channel::cursor_peak() const {
  double sum = 0.0;
  for (int index = cursor_ % oversample_; index < int(taps_.size()); index += oversample_)
    sum += std::fabs(taps_[index]);
  return outer_level() * sum;
}

}  // namespace arx
