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

#define ARX_FIELD(REG, NAME) \
  Field { #NAME, ARX_##REG##_##NAME##_LSB, ARX_##REG##_##NAME##_WIDTH, ARX_##REG##_##NAME##_RST }
#define ARX_FIELD_BUILD(REG, NAME)                                   \
  Field {                                                            \
    #NAME, ARX_##REG##_##NAME##_LSB, ARX_##REG##_##NAME##_WIDTH,     \
        large ? ARX_##REG##_##NAME##_RST_LARGE : ARX_##REG##_##NAME##_RST_SMALL \
  }
#define ARX_REG(REG, ACCESS, SET, ...) map.push_back(Register{#REG, ARX_##REG##_ADDR, ACCESS, SET, {__VA_ARGS__}})
#define ARX_SET_REG(REG, ...) ARX_REG(REG, Access::kRW, int(ARX_##REG##_SET), __VA_ARGS__)

// every register of the map, in address order
inline std::vector<Register> register_map(int lanes) {
  const bool large = lanes == 144;
  std::vector<Register> map;
  ARX_REG(ID, Access::kRO, -1, ARX_FIELD(ID, VALUE));
  ARX_REG(BUILD, Access::kRO, -1, ARX_FIELD_BUILD(BUILD, LANES), ARX_FIELD_BUILD(BUILD, DECODERS));
  ARX_REG(COMMIT, Access::kWO, -1, ARX_FIELD(COMMIT, SETS));
  ARX_REG(COMMAND, Access::kWO, -1, ARX_FIELD(COMMAND, SNAPSHOT), ARX_FIELD(COMMAND, CLEAR_COUNTERS),
          ARX_FIELD(COMMAND, CLEAR_HIST));
  ARX_REG(INT_STATUS, Access::kW1C, -1, ARX_FIELD(INT_STATUS, LOCK_LOSS), ARX_FIELD(INT_STATUS, SATURATION),
          ARX_FIELD(INT_STATUS, SIGNAL_LOSS), ARX_FIELD(INT_STATUS, TIMEOUT), ARX_FIELD(INT_STATUS, RX_RESET));
  ARX_REG(INT_ENABLE, Access::kRW, -1, ARX_FIELD(INT_ENABLE, ENABLE));
  ARX_REG(LINK, Access::kRO, -1, ARX_FIELD(LINK, RX_READY));
  ARX_REG(IND_ADDR, Access::kRW, -1, ARX_FIELD(IND_ADDR, INDEX), ARX_FIELD(IND_ADDR, SPACE));
  ARX_REG(IND_DATA, Access::kRO, -1, ARX_FIELD(IND_DATA, VALUE));

  ARX_SET_REG(CTRL, ARX_FIELD(CTRL, PRECODE), ARX_FIELD(CTRL, BIT_SWAP), ARX_FIELD(CTRL, DET_ENABLE),
              ARX_FIELD(CTRL, RETIME_ENABLE));
  ARX_SET_REG(RETIME, ARX_FIELD_BUILD(RETIME, GAIN), ARX_FIELD(RETIME, SHIFT));
  ARX_SET_REG(REL_THR, ARX_FIELD(REL_THR, THR0), ARX_FIELD(REL_THR, THR1), ARX_FIELD(REL_THR, THR2));
  ARX_SET_REG(SREL_THR, ARX_FIELD(SREL_THR, THR0), ARX_FIELD(SREL_THR, THR1), ARX_FIELD(SREL_THR, THR2));

  ARX_SET_REG(CDR_GAIN, ARX_FIELD(CDR_GAIN, KP_ACQ), ARX_FIELD(CDR_GAIN, KI_ACQ), ARX_FIELD(CDR_GAIN, KP_TRK),
              ARX_FIELD(CDR_GAIN, KI_TRK));
  ARX_SET_REG(CDR_FREQ, ARX_FIELD(CDR_FREQ, KF_ACQ), ARX_FIELD(CDR_FREQ, FLOCK_WIN), ARX_FIELD(CDR_FREQ, FLOCK_THR));
  ARX_SET_REG(CDR_TRANS, ARX_FIELD(CDR_TRANS, MIN_TRANS), ARX_FIELD(CDR_TRANS, HOLD_SHIFT));

  ARX_SET_REG(SEQ_MIN0, ARX_FIELD(SEQ_MIN0, SIGDET_MIN), ARX_FIELD(SEQ_MIN0, CAL_MIN));
  ARX_SET_REG(SEQ_MIN1, ARX_FIELD(SEQ_MIN1, ADAPT_MIN), ARX_FIELD(SEQ_MIN1, DET_MIN));
  ARX_SET_REG(SEQ_TIMEOUT0, ARX_FIELD(SEQ_TIMEOUT0, CAL), ARX_FIELD(SEQ_TIMEOUT0, FACQ));
  ARX_SET_REG(SEQ_TIMEOUT1, ARX_FIELD(SEQ_TIMEOUT1, PLOCK), ARX_FIELD(SEQ_TIMEOUT1, ADAPT));
  ARX_SET_REG(SEQ_TIMEOUT2, ARX_FIELD(SEQ_TIMEOUT2, DET));
  ARX_SET_REG(SEQ_LOCK, ARX_FIELD(SEQ_LOCK, LOCK_WIN), ARX_FIELD(SEQ_LOCK, TED_THR));
  ARX_SET_REG(SEQ_THR, ARX_FIELD(SEQ_THR, LOCK_THR), ARX_FIELD(SEQ_THR, UNLOCK_THR));

  ARX_SET_REG(ADAPT_CTRL, ARX_FIELD(ADAPT_CTRL, FREEZE), ARX_FIELD(ADAPT_CTRL, FORCE));
  ARX_SET_REG(ADAPT_MAIN, ARX_FIELD(ADAPT_MAIN, MAIN));
  ARX_SET_REG(ADAPT_PRE, ARX_FIELD(ADAPT_PRE, MIN), ARX_FIELD(ADAPT_PRE, MAX));
  ARX_SET_REG(ADAPT_POST, ARX_FIELD(ADAPT_POST, MIN), ARX_FIELD(ADAPT_POST, MAX));
  ARX_SET_REG(ADAPT_RHO, ARX_FIELD(ADAPT_RHO, MAX));
  ARX_SET_REG(ADAPT_SHIFT0, ARX_FIELD(ADAPT_SHIFT0, TAP_ACQ), ARX_FIELD(ADAPT_SHIFT0, TAP_TRK),
              ARX_FIELD(ADAPT_SHIFT0, LEVEL_ACQ), ARX_FIELD(ADAPT_SHIFT0, LEVEL_TRK));
  ARX_SET_REG(ADAPT_SHIFT1, ARX_FIELD(ADAPT_SHIFT1, RHO_ACQ), ARX_FIELD(ADAPT_SHIFT1, RHO_TRK),
              ARX_FIELD(ADAPT_SHIFT1, BLIND_SHIFT), ARX_FIELD(ADAPT_SHIFT1, BLIND_WINDOWS));
  ARX_SET_REG(ADAPT_WINDOW, ARX_FIELD(ADAPT_WINDOW, WINDOW), ARX_FIELD(ADAPT_WINDOW, LEVEL_MIN));
  ARX_SET_REG(ADAPT_SAT, ARX_FIELD(ADAPT_SAT, SAT_MAX));

  for (uint32_t n = 0; n < ARX_FORCE_TAP_COUNT; ++n)
    map.push_back(Register{"FORCE_TAP" + std::to_string(n), ARX_FORCE_TAP_ADDR(n), Access::kRW, int(ARX_FORCE_TAP_SET),
                           {ARX_FIELD(FORCE_TAP, VALUE)}});
  const uint32_t level_reset[ARX_FORCE_LEVEL_COUNT] = {ARX_FORCE_LEVEL_VALUE_RST_0, ARX_FORCE_LEVEL_VALUE_RST_1,
                                                       ARX_FORCE_LEVEL_VALUE_RST_2, ARX_FORCE_LEVEL_VALUE_RST_3};
  for (uint32_t n = 0; n < ARX_FORCE_LEVEL_COUNT; ++n)
    map.push_back(Register{"FORCE_LEVEL" + std::to_string(n), ARX_FORCE_LEVEL_ADDR(n), Access::kRW,
                           int(ARX_FORCE_LEVEL_SET),
                           {Field{"VALUE", ARX_FORCE_LEVEL_VALUE_LSB, ARX_FORCE_LEVEL_VALUE_WIDTH, level_reset[n]}}});
  ARX_SET_REG(FORCE_RHO, ARX_FIELD(FORCE_RHO, VALUE));

  ARX_SET_REG(CAL_CTRL, ARX_FIELD(CAL_CTRL, FREEZE), ARX_FIELD(CAL_CTRL, WINDOW));
  ARX_SET_REG(CAL_LEVEL, ARX_FIELD(CAL_LEVEL, LEVEL_MIN), ARX_FIELD(CAL_LEVEL, SAT_MAX));
  ARX_SET_REG(CAL_GAIN, ARX_FIELD(CAL_GAIN, TARGET_MAG), ARX_FIELD(CAL_GAIN, OFFSET_SHIFT),
              ARX_FIELD(CAL_GAIN, GAIN_SHIFT), ARX_FIELD(CAL_GAIN, SETTLE_STEP));
  ARX_SET_REG(CAL_SKEW, ARX_FIELD(CAL_SKEW, INTERVAL), ARX_FIELD(CAL_SKEW, SHIFT));

  ARX_SET_REG(MON_CTRL, ARX_FIELD(MON_CTRL, PRBS_SEL), ARX_FIELD(MON_CTRL, HIST_FREEZE),
              ARX_FIELD(MON_CTRL, SNR_WINDOW));
  ARX_SET_REG(MON_THR, ARX_FIELD(MON_THR, PE_THR), ARX_FIELD(MON_THR, SAT_THR));

  ARX_REG(ST_LINK, Access::kSnapshot, -1, ARX_FIELD(ST_LINK, STATE), ARX_FIELD(ST_LINK, LINK_UP),
          ARX_FIELD(ST_LINK, FREQ_LOCK), ARX_FIELD(ST_LINK, CAL_DONE), ARX_FIELD(ST_LINK, ADAPT_FROZEN),
          ARX_FIELD(ST_LINK, ADAPT_BLIND), ARX_FIELD(ST_LINK, PRBS_LOCK), ARX_FIELD(ST_LINK, PI_CODE));
  ARX_REG(ST_FREQ, Access::kSnapshot, -1, ARX_FIELD(ST_FREQ, FREQ));
  ARX_REG(ST_RHO, Access::kSnapshot, -1, ARX_FIELD(ST_RHO, RHO));
  for (uint32_t n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    map.push_back(Register{"ST_LEVEL" + std::to_string(n), ARX_ST_LEVEL_ADDR(n), Access::kSnapshot, -1,
                           {ARX_FIELD(ST_LEVEL, VALUE)}});
  for (uint32_t n = 0; n < ARX_ST_TAP_COUNT; ++n)
    map.push_back(Register{"ST_TAP" + std::to_string(n), ARX_ST_TAP_ADDR(n), Access::kSnapshot, -1,
                           {ARX_FIELD(ST_TAP, VALUE)}});
  ARX_REG(ST_EVENTS, Access::kSnapshot, -1, ARX_FIELD(ST_EVENTS, TIMEOUTS), ARX_FIELD(ST_EVENTS, RELOCKS));
  ARX_REG(ST_DISCARDS, Access::kSnapshot, -1, ARX_FIELD(ST_DISCARDS, ADAPT), ARX_FIELD(ST_DISCARDS, CAL));
  ARX_REG(CNT_WORDS, Access::kSnapshot, -1, ARX_FIELD(CNT_WORDS, VALUE));
  ARX_REG(CNT_PRBS_ERR, Access::kSnapshot, -1, ARX_FIELD(CNT_PRBS_ERR, VALUE));
  ARX_REG(CNT_SAT, Access::kSnapshot, -1, ARX_FIELD(CNT_SAT, VALUE));
  ARX_REG(CNT_DISAGREE, Access::kSnapshot, -1, ARX_FIELD(CNT_DISAGREE, VALUE));
  ARX_REG(CNT_PSEUDO_ERR, Access::kSnapshot, -1, ARX_FIELD(CNT_PSEUDO_ERR, VALUE));
  ARX_REG(SNR_SUM, Access::kSnapshot, -1, ARX_FIELD(SNR_SUM, VALUE));
  return map;
}

#undef ARX_SET_REG
#undef ARX_REG
#undef ARX_FIELD_BUILD
#undef ARX_FIELD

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
  uint32_t freq, rho;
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
           s.prbs_lock << ARX_ST_LINK_PRBS_LOCK_LSB | s.pi_code << ARX_ST_LINK_PI_CODE_LSB;
  if (address == ARX_ST_FREQ_ADDR) return s.freq << ARX_ST_FREQ_FREQ_LSB;
  if (address == ARX_ST_RHO_ADDR) return s.rho << ARX_ST_RHO_RHO_LSB;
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
  // caught can still land until hold_until
  void clear(int64_t first, int64_t last, int64_t hold_until = 0) {
    set_since_ = kNever;
    last_clear_ = std::max(last_clear_, last);
    std::vector<Event> kept;
    for (Event e : events_) {
      if (e.by < first) continue;
      if (e.after < last) {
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
