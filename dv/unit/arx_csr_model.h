#ifndef ARX_CSR_MODEL_H
#define ARX_CSR_MODEL_H

#include <algorithm>
#include <cstdint>
#include <limits>
#include <string>
#include <utility>
#include <vector>

#include "arx_rx_regs.h"

namespace csr {

constexpr int64_t kNever = std::numeric_limits<int64_t>::max();
constexpr int kSlices = 36;
constexpr int kTaps = ARX_FORCE_TAP_COUNT;
constexpr int kLevels = ARX_FORCE_LEVEL_COUNT;
constexpr int kInterrupts = 5;

enum class Access { kRO, kWO, kRW, kW1C, kSnapshot };

struct Field {
  std::string name;
  uint32_t lsb;
  uint32_t width;
  uint32_t reset;
  uint32_t mask() const { return (width >= 32 ? 0xffffffffu : ((1u << width) - 1u)) << lsb; }
};

struct Register {
  std::string name;
  uint32_t address;
  Access access;
  int set;
  std::vector<Field> fields;

  uint32_t mask() const {
    uint32_t m = 0;
    for (const Field& f : fields) m |= f.mask();
    return m;
  }
  uint32_t reset() const {
    uint32_t value = 0;
    for (const Field& f : fields) value |= (f.reset << f.lsb) & f.mask();
    return value;
  }
};

// every register of the map, in address order, gathered field by field
inline std::vector<Register> register_map(int lanes) {
  const bool build_200g = lanes == int(ARX_BUILD_LANES_RST_200G);
  const bool large = lanes == int(ARX_BUILD_LANES_RST_LARGE);
  std::vector<Register> map;
  auto add = [&map](const char* name, uint32_t address, int set, unsigned access, bool snapshot, const char* field,
                    uint32_t lsb, uint32_t width, uint32_t reset) {
    if (map.empty() || map.back().address != address) {
      const Access kind = access == ARX_ACCESS_WO    ? Access::kWO
                          : access == ARX_ACCESS_RW  ? Access::kRW
                          : access == ARX_ACCESS_W1C ? Access::kW1C
                          : snapshot                 ? Access::kSnapshot
                                                     : Access::kRO;
      map.push_back(Register{name, address, kind, set, {}});
    }
    map.back().fields.push_back(Field{field, lsb, width, reset});
  };
#define ARX_ADD(reg, address, set, access, snapshot, field, lsb, width, mask, reset_200g, reset_large, reset_small) \
  add(reg, address, set, access, snapshot, field, lsb, width,                                                 \
      build_200g ? reset_200g : large ? reset_large : reset_small);
  ARX_FIELD_LIST_BUILDS(ARX_ADD)
#ifdef ARX_FIELD_LIST_200G
  if (build_200g) {
    ARX_FIELD_LIST_200G(ARX_ADD)
  }
#endif
#undef ARX_ADD

  return map;
}

inline uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

inline uint32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  value &= (sign << 1) - 1u;
  return (value ^ sign) - sign;
}

// status inputs as seen at one rx_clk edge
struct Status {
  uint32_t state, link_up, freq_lock, cal_done, adapt_frozen, adapt_blind, prbs_lock, pi_code;
  uint32_t freq, rho, gain_common, gain_refused, gain_steps;
  uint32_t level[kLevels];
  uint32_t coef[kTaps];
  uint32_t timeout_count, relock_count, adapt_discard, cal_discard;
  uint32_t word_count, prbs_err_count, sat_count, disagree_count, pe_count, snr_sum;
  uint32_t offset[kSlices], gain[kSlices], trim[kSlices];
};

// Every input except the timeout count is drawn from the edge number alone, so the registers of one
// snapshot decode to one edge and a mix of two edges shows.
inline Status status_at(int64_t edge, uint32_t timeout_count) {
  Status s{};
  uint64_t key = uint64_t(edge) * 0x100000001b3ull;
  auto draw = [&](uint32_t width) {
    const uint64_t value = mix(key++);
    return width >= 32 ? uint32_t(value) : uint32_t(value) & ((1u << width) - 1u);
  };
  s.state = draw(3);
  s.link_up = draw(1);
  s.freq_lock = draw(1);
  s.cal_done = draw(1);
  s.adapt_frozen = draw(1);
  s.adapt_blind = draw(1);
  s.prbs_lock = draw(1);
  s.pi_code = draw(6);
  s.freq = draw(28);
  s.rho = draw(8);
  for (uint32_t& v : s.level) v = draw(10);
  for (uint32_t& v : s.coef) v = draw(10);
  s.timeout_count = timeout_count & 0xffffu;
  s.relock_count = draw(16);
  s.adapt_discard = draw(16);
  s.cal_discard = draw(16);
  s.word_count = draw(32);
  s.prbs_err_count = draw(32);
  s.sat_count = draw(32);
  s.disagree_count = draw(32);
  s.pe_count = draw(32);
  s.snr_sum = draw(32);
  for (uint32_t& v : s.offset) v = draw(10);
  for (uint32_t& v : s.gain) v = draw(10);
  for (uint32_t& v : s.trim) v = draw(6);
  s.gain_common = draw(10);
  s.gain_refused = draw(1);
  s.gain_steps = draw(16);
  return s;
}

inline bool in_range(uint32_t address, uint32_t first, uint32_t count) {
  return address >= first && address < first + 4u * count && (address - first) % 4u == 0;
}

// register value of one snapshot register, built from the inputs as the register map places them
inline uint32_t status_register(const Status& s, uint32_t address) {
  if (address == ARX_ST_LINK_ADDR)
    return s.state << ARX_ST_LINK_STATE_LSB | s.link_up << ARX_ST_LINK_LINK_UP_LSB |
           s.freq_lock << ARX_ST_LINK_FREQ_LOCK_LSB | s.cal_done << ARX_ST_LINK_CAL_DONE_LSB |
           s.adapt_frozen << ARX_ST_LINK_ADAPT_FROZEN_LSB | s.adapt_blind << ARX_ST_LINK_ADAPT_BLIND_LSB |
           s.prbs_lock << ARX_ST_LINK_PRBS_LOCK_LSB | s.gain_refused << ARX_ST_LINK_GAIN_REFUSED_LSB |
           s.pi_code << ARX_ST_LINK_PI_CODE_LSB;
  if (address == ARX_ST_FREQ_ADDR) return s.freq << ARX_ST_FREQ_FREQ_LSB;
  if (address == ARX_ST_RHO_ADDR) return s.rho << ARX_ST_RHO_RHO_LSB;
  if (address == ARX_ST_GAIN_ADDR)
    return s.gain_common << ARX_ST_GAIN_COMMON_LSB | s.gain_steps << ARX_ST_GAIN_STEPS_LSB;
  if (in_range(address, ARX_ST_LEVEL_ADDR(0), ARX_ST_LEVEL_COUNT))
    return s.level[(address - ARX_ST_LEVEL_ADDR(0)) / 4] << ARX_ST_LEVEL_VALUE_LSB;
  if (in_range(address, ARX_ST_TAP_ADDR(0), ARX_ST_TAP_COUNT))
    return s.coef[(address - ARX_ST_TAP_ADDR(0)) / 4] << ARX_ST_TAP_VALUE_LSB;
  if (address == ARX_ST_EVENTS_ADDR)
    return s.timeout_count << ARX_ST_EVENTS_TIMEOUTS_LSB | s.relock_count << ARX_ST_EVENTS_RELOCKS_LSB;
  if (address == ARX_ST_DISCARDS_ADDR)
    return s.adapt_discard << ARX_ST_DISCARDS_ADAPT_LSB | s.cal_discard << ARX_ST_DISCARDS_CAL_LSB;
  if (address == ARX_CNT_WORDS_ADDR) return s.word_count;
  if (address == ARX_CNT_PRBS_ERR_ADDR) return s.prbs_err_count;
  if (address == ARX_CNT_SAT_ADDR) return s.sat_count;
  if (address == ARX_CNT_DISAGREE_ADDR) return s.disagree_count;
  if (address == ARX_CNT_PSEUDO_ERR_ADDR) return s.pe_count;
  if (address == ARX_SNR_SUM_ADDR) return s.snr_sum;
  return 0;
}

enum Space { kSpaceOffset = 0, kSpaceGain = 1, kSpaceTrim = 2, kSpaceHistFirst = 4, kSpaceHistLast = 7 };

inline bool indirect_legal(uint32_t space, uint32_t index) {
  if (space <= kSpaceTrim) return index < uint32_t(kSlices);
  return space >= kSpaceHistFirst && space <= kSpaceHistLast;
}

inline uint32_t indirect_slice(const Status& s, uint32_t space, uint32_t index) {
  if (space == kSpaceOffset) return sign_extend(s.offset[index], 10);
  if (space == kSpaceGain) return s.gain[index];
  return sign_extend(s.trim[index], 6);
}

// One sticky bit of INT_STATUS. The pclk edge at which an event lands is known only to lie after the
// event edge and within the bound, so the bit is tracked as a set of landing windows.
class InterruptBit {
 public:
  struct Event {
    int64_t origin;
    int64_t after;
    int64_t by;
    bool uncertain;
  };

  void event(int64_t edge, int64_t bound) { events_.push_back(Event{edge, edge, edge + bound, false}); }

  bool definitely(int64_t x) const {
    if (set_since_ <= x) return true;
    for (const Event& e : events_)
      if (!e.uncertain && e.by <= x) return true;
    return false;
  }

  bool possibly(int64_t x) const {
    if (set_since_ <= x) return true;
    for (const Event& e : events_)
      if (e.after < x) return true;
    return false;
  }

  // a clear that takes effect at one pclk edge within [first, last], after which an event it may have
  // caught can still land until hold_until, while an event from kept_from on lands within its bound
  void clear(int64_t first, int64_t last, int64_t hold_until = 0, int64_t kept_from = kNever) {
    set_since_ = kNever;
    last_clear_ = std::max(last_clear_, last);
    std::vector<Event> kept;
    for (Event e : events_) {
      if (e.by < first) continue;
      if (e.after < last && e.origin < kept_from) {
        e.uncertain = true;
        e.by = std::max(e.by, hold_until);
      }
      kept.push_back(e);
    }
    events_.swap(kept);
  }

  // events still in flight when the sending end is reset may be lost
  void sender_reset(int64_t edge) {
    for (Event& e : events_)
      if (e.by > edge) e.uncertain = true;
  }

  // a read that saw the bit at one pclk edge within [first, last]
  void observe(int64_t first, int64_t last, bool value) {
    if (value) {
      set_since_ = std::min(set_since_, last);
      return;
    }
    set_since_ = kNever;
    std::vector<Event> kept;
    for (Event e : events_) {
      if (e.by <= first) continue;
      e.after = std::max(e.after, first);
      kept.push_back(e);
    }
    events_.swap(kept);
  }

  void compact(int64_t now) {
    std::vector<Event> kept;
    for (const Event& e : events_) {
      if (!e.uncertain && e.by <= now)
        set_since_ = std::min(set_since_, e.by);
      else
        kept.push_back(e);
    }
    events_.swap(kept);
  }

  // seen set at edge x, which says nothing once a later clear has been applied
  void confirm(int64_t x) {
    if (x >= last_clear_) set_since_ = std::min(set_since_, x);
  }
  bool quiet() const { return events_.empty() && set_since_ == kNever; }
  const std::vector<Event>& events() const { return events_; }

 private:
  std::vector<Event> events_;
  int64_t set_since_ = kNever;
  int64_t last_clear_ = std::numeric_limits<int64_t>::min();
};

}  // namespace csr

#endif
