#ifndef ARX_CHANNEL_H
#define ARX_CHANNEL_H

#include <string>
#include <vector>

namespace arx {

class Channel {
 public:
  bool load(const std::string& path, std::string* error);

  // pulse value at t UI from the main cursor, linear between table points
  double pulse(double t) const;

  // first and last t with a table point
  double first() const { return -double(cursor_) / oversample_; }
  double last() const { return double(int(taps_.size()) - 1 - cursor_) / oversample_; }

  const double* levels() const { return levels_; }
  double outer_level() const;
  double main_cursor() const { return taps_[cursor_]; }

  // mean square of noiseless baud-spaced samples at the main-cursor phase
  double sampled_power() const;

  // largest noiseless sample magnitude at the main-cursor phase
  double cursor_peak() const;

  const std::string& name() const { return name_; }

 private:
  std::string name_;
  double levels_[4] = {-3.0, -1.0, 1.0, 3.0};
  int oversample_ = 1;
  int cursor_ = 0;
  std::vector<double> taps_;
};

}  // namespace arx

#endif
