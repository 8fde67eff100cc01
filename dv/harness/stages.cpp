#include <cstdio>
#include <string>

#include "link.h"

namespace arx {

namespace {

std::string stage_span(const StageBound& bound) {
  if (bound.first == bound.last) return "stage " + std::to_string(bound.first);
  return "stages " + std::to_string(bound.first) + " to " + std::to_string(bound.last);
}

}  // namespace

// A stay starts in the cycle where seq_state first shows a stage of the run and ends where it
// first shows a stage outside it, so a stage that times out in its t-th cycle counts t cycles.
void Link::watch_stage_bounds() {
  if (options_.stage_bounds.empty()) return;
  // seq_state carries no stage before the first reset is seen
  bound_stays_.resize(options_.stage_bounds.size());
  if (cycle_ <= kResetCycles) {
    bound_stays_.assign(options_.stage_bounds.size(), BoundStay());
    return;
  }
  for (size_t index = 0; index < options_.stage_bounds.size(); ++index) {
    const StageBound& bound = options_.stage_bounds[index];
    BoundStay& stay = bound_stays_[index];
    const bool inside = stage_last_ >= bound.first && stage_last_ <= bound.last;
    if (inside && stay.entered < 0) stay.entered = stage_since_;
    if (!inside && stay.entered >= 0) {
      const long long length = stage_since_ - stay.entered;
      if (length > stay.longest) stay.longest = length;
      ++stay.stays;
      stay.entered = -1;
      stay.over = false;
    }
    // still inside after CYCLES cycles means a stay of at least CYCLES + 1
    if (inside && cycle_ - stay.entered >= bound.cycles && !stay.over) {
      stay.over = true;
      fail(stage_span(bound) + " entered at cycle " + std::to_string(stay.entered - kResetCycles) +
           " held for more than " + std::to_string(bound.cycles) + " cycles");
    }
  }
}

void Link::check_stage_bounds() {
  if (options_.stage_bounds.empty()) return;
  if (stage_last_ < 0) {
    fail("the stage bounds saw no sequencer stage");
    return;
  }
  bound_stays_.resize(options_.stage_bounds.size());
  for (size_t index = 0; index < options_.stage_bounds.size(); ++index) {
    const StageBound& bound = options_.stage_bounds[index];
    const BoundStay& stay = bound_stays_[index];
    if (stay.stays == 0 && stay.entered < 0) {
      fail(stage_span(bound) + " never entered, so its bound of " + std::to_string(bound.cycles) +
           " cycles was not checked");
      continue;
    }
    char text[200];
    snprintf(text, sizeof text, "%s: %d stays ended, longest %lld cycles, bound %lld%s",
             stage_span(bound).c_str(), stay.stays, stay.longest, bound.cycles,
             stay.entered >= 0 ? ", one still open at the end of the run" : "");
    notes_.push_back(text);
    if (stay.entered >= 0 && stay.stays == 0 && bound.last < kStageValid)
      fail(stage_span(bound) + " entered at cycle " + std::to_string(stay.entered - kResetCycles) +
           " and not left by the end of the run");
  }
}

}  // namespace arx
