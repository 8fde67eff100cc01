#ifndef ARX_SCENARIO_H
#define ARX_SCENARIO_H

#include <cstdint>
#include <string>

#include "link.h"

namespace arx {

// a whole run drawn from its seed, returned as the option line that repeats it
std::string draw_scenario(uint64_t seed, long long symbols);

// one --at value: +CYCLE,KIND[,ARGUMENT[,ARGUMENT]]
bool parse_stimulus(const std::string& text, Stimulus* stimulus);

}  // namespace arx

#endif
