#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "Varx_top.h"
#include "arx_rx_regs.h"
#include "link.h"
#include "verilated.h"

// harness.mk gathers the 200G resets of the register header, and the gate-level builds of other
// lane counts go without them
#if __has_include("arx_resets_200g.h")
#include "arx_resets_200g.h"
#elif ARX_LANES == 288
#error "the 200G build takes its resets from arx_resets_200g.h, which harness.mk makes"
#else
#define ARX_RESETS_200G(X)
#define ARX_RESETS_BY_BUILD(X)
#endif

#if ARX_LANES >= 288 && !defined(ARX_RETIME_SLOPE0_ADDR)
#error "the 200G build takes its slope weights from RETIME_SLOPE0 and RETIME_SLOPE1 of the header"
#endif

namespace arx {

namespace {

constexpr double kRxPeriod = 1e6 / 368.9;
constexpr double kPclkPeriod = 1e6 / 100.0;
constexpr int kHistogramBins = 256;
constexpr long long kApbHang = 400;
constexpr long long kBlockingLimit = 200000;
constexpr int kPollLimit = 64;
constexpr int kIrqDelay = 2;
// rx_clk cycles that cover the event bound of 12 pclk plus 12 rx_clk cycles
constexpr long long kEventWait = 60;
// wait for a forced rho to pass the table stage before the snapshot reads it back
constexpr long long kForceSettle = 200;
constexpr long long kFinalLag = kAdcToFinal - kAdcToFfe;

// handshake bound of the register file, and the slack that a reset adds on either side of it
constexpr double kHandshake = 12.0 * kPclkPeriod + 12.0 * kRxPeriod;
constexpr double kResetSeen = 3.0 * kRxPeriod;
constexpr double kResetSlack = 3.0 * kRxPeriod + 4.0 * kPclkPeriod;

constexpr uint32_t kLargeLanes = ARX_BUILD_LANES_RST_LARGE;
constexpr uint32_t kSmallLanes = ARX_BUILD_LANES_RST_SMALL;
constexpr int k200gLanes = 288;
#ifdef ARX_BUILD_LANES_RST_200G
static_assert(ARX_BUILD_LANES_RST_200G == k200gLanes, "the 200G build has 288 lanes");
#endif

struct Reset200g {
  const char* stem;
  uint32_t value;
};

#define ARX_TAKE_200G(stem, value) {stem, value},
#define ARX_TAKE_STEM(stem) stem,
const Reset200g k200gResets[] = {ARX_RESETS_200G(ARX_TAKE_200G){nullptr, 0}};
const char* const kBuildStems[] = {ARX_RESETS_BY_BUILD(ARX_TAKE_STEM) nullptr};
#undef ARX_TAKE_200G
#undef ARX_TAKE_STEM

// fields that the 200G build has no reset for, and 200G resets that name no field
std::vector<std::string>& reset_gaps_found() {
  static std::vector<std::string> gaps;
  return gaps;
}

// The 200G build takes the header's 200G reset of a field where there is one, and a reset that
// the header gives for every build, but never derives one from the other builds' resets. A
// field whose large and small resets differ and that has no 200G reset stops the run.
// Any other lane count derives such a reset from the two shipped builds as the register file
// does, in proportion to the lanes or inversely.
uint32_t build_reset(const std::string& reg, const std::string& field, uint32_t large,
                     uint32_t small) {
  if (kLanes == k200gLanes) {
    const std::string stem = "ARX_" + reg + "_" + field;
    for (const Reset200g* entry = k200gResets; entry->stem; ++entry)
      if (stem == entry->stem) return entry->value;
    bool by_build = large != small;
    for (const char* const* name = kBuildStems; *name; ++name) by_build |= stem == *name;
    if (!by_build) return small;
    reset_gaps_found().push_back("no 200G reset of " + reg + "." + field + " (large " +
                                 std::to_string(large) + ", small " + std::to_string(small) +
                                 ")");
    return 0;
  }
  if (kLanes == int(kLargeLanes)) return large;
  if (kLanes == int(kSmallLanes) || large == small) return small;
  const uint32_t lanes = uint32_t(kLanes);
  if (uint64_t(large) * kSmallLanes == uint64_t(small) * kLargeLanes)
    return (large * lanes + kLargeLanes / 2) / kLargeLanes;
  if (uint64_t(large) * kLargeLanes == uint64_t(small) * kSmallLanes)
    return (large * kLargeLanes + lanes / 2) / lanes;
  fprintf(stderr, "firmware: no reset rule for %d lanes between %u (large) and %u (small)\n", kLanes,
          large, small);
  std::exit(2);
}

uint32_t byte_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if ((strobe >> byte) & 1u) mask |= 0xffu << (8 * byte);
  return mask;
}

std::string hex(uint32_t value) {
  char text[16];
  snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

#if ARX_LANES >= 288
// weights -3 to +3 of the timing correction
struct SlopeField {
  uint32_t address;
  uint32_t mask;
};
const SlopeField kSlopeFields[kSlopeWeights] = {
    {ARX_RETIME_SLOPE0_ADDR, ARX_RETIME_SLOPE0_W_M3_MASK},
    {ARX_RETIME_SLOPE0_ADDR, ARX_RETIME_SLOPE0_W_M2_MASK},
    {ARX_RETIME_SLOPE0_ADDR, ARX_RETIME_SLOPE0_W_M1_MASK},
    {ARX_RETIME_SLOPE0_ADDR, ARX_RETIME_SLOPE0_W_0_MASK},
    {ARX_RETIME_SLOPE1_ADDR, ARX_RETIME_SLOPE1_W_P1_MASK},
    {ARX_RETIME_SLOPE1_ADDR, ARX_RETIME_SLOPE1_W_P2_MASK},
    {ARX_RETIME_SLOPE1_ADDR, ARX_RETIME_SLOPE1_W_P3_MASK},
};
#endif

}  // namespace

// settings registers, their reset values, field masks and sets, gathered field by field
const std::vector<Link::Register>& Link::registers() {
  static const std::vector<Register> table = [] {
    std::vector<Register> list;
    auto add = [&list](const char* name, uint32_t address, int set, unsigned access, bool snapshot,
                       uint32_t mask, uint32_t reset) {
      if (list.empty() || list.back().address != address) {
        const Access kind = access == ARX_ACCESS_WO    ? Access::kWrite
                            : access == ARX_ACCESS_RW  ? Access::kReadWrite
                            : access == ARX_ACCESS_W1C ? Access::kClear
                            : snapshot                 ? Access::kSnapshot
                                                       : Access::kRead;
        list.push_back({address, 0, 0, set, kind, name});
      }
      list.back().mask |= mask;
      list.back().reset |= reset & mask;
    };
#define ARX_ADD(reg, address, set, access, snapshot, field, lsb, width, mask, large, small) \
  add(reg, address, set, access, snapshot, mask,                                            \
      build_reset(reg, field, large, small) << lsb);
    ARX_FIELD_LIST(ARX_ADD)
#undef ARX_ADD
#if ARX_LANES >= 288
#define ARX_ADD_200G(reg, address, set, access, snapshot, field, lsb, width, mask, reset_200g, large, \
                     small)                                                                           \
  add(reg, address, set, access, snapshot, mask, uint32_t(reset_200g) << lsb);
    ARX_FIELD_LIST_200G(ARX_ADD_200G)
#undef ARX_ADD_200G
#endif

    // a 200G reset of an array field or of a field that has left the map would go unused
    if (kLanes == k200gLanes) {
      for (const Reset200g* entry = k200gResets; entry->stem; ++entry) {
        bool used = false;
#define ARX_USED(reg, address, set, access, snapshot, field, lsb, width, mask, large, small) \
  used |= std::string("ARX_") + reg + "_" + field == entry->stem;
        ARX_FIELD_LIST(ARX_USED)
#undef ARX_USED
        if (!used)
          reset_gaps_found().push_back(std::string(entry->stem) +
                                       "_RST_200G, which names no field of the field list");
      }
    }
    return list;
  }();
  return table;
}

std::string Link::reset_gaps() {
  registers();
#if ARX_LANES >= 288
  if (!find_register(ARX_RETIME_SLOPE0_ADDR) || !find_register(ARX_RETIME_SLOPE1_ADDR))
    return "the field list of the register header lacks RETIME_SLOPE0 or RETIME_SLOPE1";
#endif
  const std::vector<std::string>& gaps = reset_gaps_found();
  if (gaps.empty()) return "";
  std::string text = "the register header does not give every reset of the 200G build:";
  for (size_t n = 0; n < gaps.size(); ++n) text += (n ? ", " : " ") + gaps[n];
  return text;
}

const Link::Register* Link::find_register(uint32_t address) {
  for (const Register& entry : registers())
    if (entry.address == (address & ~3u)) return &entry;
  return nullptr;
}

// the lowest word address without a register, taken from the map rather than written down
uint32_t Link::unmapped_address() {
  for (uint32_t address = 0; address < 0x1000; address += 4)
    if (!find_register(address)) return address;
  return 0xffc;
}

void Link::reset_shadow() {
  shadow_.clear();
  for (const Register& entry : registers())
    if (entry.access == Access::kReadWrite) shadow_[entry.address] = entry.reset;
}

uint32_t Link::shadow(uint32_t address) const {
  const auto found = shadow_.find(address);
  return found == shadow_.end() ? 0 : found->second;
}

// setting values that the options imply, written by every bring-up
void Link::apply_options(std::map<uint32_t, uint32_t>* values) const {
  auto set_field = [values](uint32_t address, uint32_t mask, uint32_t value) {
    (*values)[address] = with_field((*values)[address], mask, value);
  };
  set_field(ARX_CTRL_ADDR, ARX_CTRL_PRECODE_MASK, options_.precode ? 1 : 0);
  set_field(ARX_CTRL_ADDR, ARX_CTRL_BIT_SWAP_MASK, options_.bit_swap ? 1 : 0);
  set_field(ARX_CTRL_ADDR, ARX_CTRL_DET_ENABLE_MASK, options_.det_enable ? 1 : 0);
  const uint32_t pattern = options_.pattern == 7 ? 0 : options_.pattern == 15 ? 1 : 2;
  set_field(ARX_MON_CTRL_ADDR, ARX_MON_CTRL_PRBS_SEL_MASK, pattern);
  if (options_.sat_threshold >= 0)
    set_field(ARX_MON_THR_ADDR, ARX_MON_THR_SAT_THR_MASK, uint32_t(options_.sat_threshold));
  if (options_.adapt_freeze >= 0)
    set_field(ARX_ADAPT_CTRL_ADDR, ARX_ADAPT_CTRL_FREEZE_MASK, uint32_t(options_.adapt_freeze));
  if (options_.cal_freeze >= 0)
    set_field(ARX_CAL_CTRL_ADDR, ARX_CAL_CTRL_FREEZE_MASK, uint32_t(options_.cal_freeze));
  if (options_.cal_window >= 0)
    set_field(ARX_CAL_CTRL_ADDR, ARX_CAL_CTRL_WINDOW_MASK, uint32_t(options_.cal_window));
  if (options_.cal_min >= 0)
    set_field(ARX_SEQ_MIN0_ADDR, ARX_SEQ_MIN0_CAL_MIN_MASK, uint32_t(options_.cal_min));
  if (options_.sigdet_min >= 0)
    set_field(ARX_SEQ_MIN0_ADDR, ARX_SEQ_MIN0_SIGDET_MIN_MASK, uint32_t(options_.sigdet_min));
  if (options_.cal_scaled) {
    // the level minimum and the saturation limit count samples of a window, so they follow its
    // length from their reset values at the reset window
    const uint32_t level = (*values)[ARX_CAL_LEVEL_ADDR];
    const auto scaled = [this](uint32_t reset) {
      const int shift = options_.cal_window - int(ARX_CAL_CTRL_WINDOW_RST);
      const uint64_t value = shift >= 0 ? uint64_t(reset) << shift : uint64_t(reset) >> -shift;
      return uint32_t(std::min<uint64_t>(value, 0xffff));
    };
    set_field(ARX_CAL_LEVEL_ADDR, ARX_CAL_LEVEL_LEVEL_MIN_MASK,
              scaled(field_of(level, ARX_CAL_LEVEL_LEVEL_MIN_MASK)));
    set_field(ARX_CAL_LEVEL_ADDR, ARX_CAL_LEVEL_SAT_MAX_MASK,
              scaled(field_of(level, ARX_CAL_LEVEL_SAT_MAX_MASK)));
  }
  if (options_.offset_shift >= 0)
    set_field(ARX_CAL_GAIN_ADDR, ARX_CAL_GAIN_OFFSET_SHIFT_MASK, uint32_t(options_.offset_shift));
  if (options_.gain_shift >= 0)
    set_field(ARX_CAL_GAIN_ADDR, ARX_CAL_GAIN_GAIN_SHIFT_MASK, uint32_t(options_.gain_shift));
  if (!options_.gain_step) set_field(ARX_CAL_SCALE_ADDR, ARX_CAL_SCALE_STEP_ENABLE_MASK, 0);
  if (options_.skew_interval >= 0)
    set_field(ARX_CAL_SKEW_ADDR, ARX_CAL_SKEW_INTERVAL_MASK, uint32_t(options_.skew_interval));
  if (options_.post_window) {
    set_field(ARX_ADAPT_POST_ADDR, ARX_ADAPT_POST_MIN_MASK, uint32_t(options_.post_min));
    set_field(ARX_ADAPT_POST_ADDR, ARX_ADAPT_POST_MAX_MASK, uint32_t(options_.post_max));
  }
  if (options_.snr_window >= 0)
    set_field(ARX_MON_CTRL_ADDR, ARX_MON_CTRL_SNR_WINDOW_MASK, uint32_t(options_.snr_window));
  if (options_.adapt_min >= 0) {
    set_field(ARX_SEQ_MIN1_ADDR, ARX_SEQ_MIN1_ADAPT_MIN_MASK, uint32_t(options_.adapt_min));
    set_field(ARX_SEQ_MIN1_ADDR, ARX_SEQ_MIN1_DET_MIN_MASK, uint32_t(options_.det_min));
  }
  if (options_.lock_window >= 0)
    set_field(ARX_SEQ_LOCK_ADDR, ARX_SEQ_LOCK_LOCK_WIN_MASK, uint32_t(options_.lock_window));
  if (options_.adapt_timeout >= 0)
    set_field(ARX_SEQ_TIMEOUT1_ADDR, ARX_SEQ_TIMEOUT1_ADAPT_MASK,
              uint32_t(options_.adapt_timeout));
  if (options_.flock_window >= 0)
    set_field(ARX_CDR_FREQ_ADDR, ARX_CDR_FREQ_FLOCK_WIN_MASK, uint32_t(options_.flock_window));
  if (options_.blind_windows >= 0)
    set_field(ARX_ADAPT_SHIFT1_ADDR, ARX_ADAPT_SHIFT1_BLIND_WINDOWS_MASK,
              uint32_t(options_.blind_windows));
#if ARX_LANES >= 288
  if (options_.slope_weights_set)
    for (int k = 0; k < kSlopeWeights; ++k)
      set_field(kSlopeFields[k].address, kSlopeFields[k].mask,
                uint32_t(options_.slope_weights[k]) & 0xffu);
#endif
  if (options_.force_rho >= 0 && !force_released_) {
    set_field(ARX_FORCE_RHO_ADDR, ARX_FORCE_RHO_VALUE_MASK, uint32_t(options_.force_rho));
    set_field(ARX_ADAPT_CTRL_ADDR, ARX_ADAPT_CTRL_FORCE_MASK,
              field_of((*values)[ARX_ADAPT_CTRL_ADDR], ARX_ADAPT_CTRL_FORCE_MASK) | kForceRho);
  }
}

Link::InForce Link::in_force_from_shadow() const {
  InForce force;
  const uint32_t ctrl = shadow(ARX_CTRL_ADDR);
  force.precode = field_of(ctrl, ARX_CTRL_PRECODE_MASK);
  force.bit_swap = field_of(ctrl, ARX_CTRL_BIT_SWAP_MASK);
  force.det_enable = field_of(ctrl, ARX_CTRL_DET_ENABLE_MASK);
  force.retime_enable = field_of(ctrl, ARX_CTRL_RETIME_ENABLE_MASK);
  const uint32_t retime = shadow(ARX_RETIME_ADDR);
  force.retime_gain = uint16_t(field_of(retime, ARX_RETIME_GAIN_MASK));
  force.retime_shift = uint8_t(field_of(retime, ARX_RETIME_SHIFT_MASK));
#if ARX_LANES >= 288
  for (int k = 0; k < kSlopeWeights; ++k)
    force.slope_weight[k] =
        int8_t(signed_of(shadow(kSlopeFields[k].address), kSlopeFields[k].mask));
#endif
  const uint32_t rel = shadow(ARX_REL_THR_ADDR);
  const uint32_t srel = shadow(ARX_SREL_THR_ADDR);
  const uint32_t rel_masks[3] = {ARX_REL_THR_THR0_MASK, ARX_REL_THR_THR1_MASK,
                                 ARX_REL_THR_THR2_MASK};
  const uint32_t srel_masks[3] = {ARX_SREL_THR_THR0_MASK, ARX_SREL_THR_THR1_MASK,
                                  ARX_SREL_THR_THR2_MASK};
  for (int i = 0; i < 3; ++i) {
    force.rel_thr[i] = uint8_t(field_of(rel, rel_masks[i]));
    force.slicer_rel_thr[i] = uint8_t(field_of(srel, srel_masks[i]));
  }
  return force;
}

Link::InForce Link::in_force_reset() {
  InForce force;
  force.precode = ARX_CTRL_PRECODE_RST;
  force.bit_swap = ARX_CTRL_BIT_SWAP_RST;
  force.det_enable = ARX_CTRL_DET_ENABLE_RST;
  force.retime_enable = ARX_CTRL_RETIME_ENABLE_RST;
  force.retime_gain =
      uint16_t(field_of(find_register(ARX_RETIME_ADDR)->reset, ARX_RETIME_GAIN_MASK));
  force.retime_shift = uint8_t(ARX_RETIME_SHIFT_RST);
#if ARX_LANES >= 288
  for (int k = 0; k < kSlopeWeights; ++k) {
    const Register* entry = find_register(kSlopeFields[k].address);
    force.slope_weight[k] = int8_t(entry ? signed_of(entry->reset, kSlopeFields[k].mask) : 0);
  }
#endif
  force.rel_thr[0] = ARX_REL_THR_THR0_RST;
  force.rel_thr[1] = ARX_REL_THR_THR1_RST;
  force.rel_thr[2] = ARX_REL_THR_THR2_RST;
  force.slicer_rel_thr[0] = ARX_SREL_THR_THR0_RST;
  force.slicer_rel_thr[1] = ARX_SREL_THR_THR1_RST;
  force.slicer_rel_thr[2] = ARX_SREL_THR_THR2_RST;
  return force;
}

// the control set reaches the decoder, the detector and the timing correction, so the expected
// data and the model follow it. Only the data rounds change the bit order or the precoder while
// the link is valid.
void Link::take_in_force(const InForce& force) {
  const bool near_reset = !top_->rx_rst_n || (reset_rx_at_ >= 0 && cycle_ - reset_rx_at_ < 64);
  if (valid_ && !near_reset && !open_switch() &&
      (force.precode != in_force_.precode || force.bit_swap != in_force_.bit_swap))
    fail("the bit order or the precoder changed while valid, which no test intends");
  in_force_ = force;
  put_in_force(force, &replay_);
  if (model_) model_->set(replay_);
}

void Link::put_in_force(const InForce& force, arx::Settings* settings) {
  settings->precode = force.precode;
  settings->bit_swap = force.bit_swap;
  settings->det_enable = force.det_enable;
  settings->retime_enable = force.retime_enable;
  settings->retime_gain = force.retime_gain;
  settings->retime_shift = force.retime_shift;
  if (slope_wide(kLanes))
    std::copy(force.slope_weight, force.slope_weight + kSlopeWeights, settings->slope_weight);
  std::copy(force.rel_thr, force.rel_thr + 3, settings->rel_thr);
  std::copy(force.slicer_rel_thr, force.slicer_rel_thr + 3, settings->slicer_rel_thr);
}

// the model's reset settings with the control set at the resets of the register header, which
// gives the 200G build resets of its own
arx::Settings Link::reset_settings() {
  arx::Settings settings = arx::Settings::defaults(kLanes);
  put_in_force(in_force_reset(), &settings);
  return settings;
}

// bus

void Link::enqueue(Transfer transfer) { queue_.push_back(std::move(transfer)); }

void Link::read(uint32_t address, const std::string& label,
                std::function<void(const Response&)> done) {
  Transfer transfer;
  transfer.address = address;
  transfer.label = label;
  transfer.done = std::move(done);
  enqueue(std::move(transfer));
}

void Link::write(uint32_t address, uint32_t data, const std::string& label,
                 std::function<void(const Response&)> done) {
  Transfer transfer;
  transfer.write = true;
  transfer.address = address;
  transfer.data = data;
  transfer.label = label;
  transfer.done = std::move(done);
  enqueue(std::move(transfer));
}

void Link::expect_read(uint32_t address, uint32_t mask, uint32_t value, const std::string& label) {
  read(address, label, [this, mask, value, label](const Response& response) {
    if (response.error || (response.data & mask) != (value & mask))
      fail("read of " + label + " gave " + hex(response.data) +
           (response.error ? " with pslverr" : "") +
           ", expected " + hex(value & mask) + " under mask " + hex(mask));
  });
}

Link::Response Link::access(bool is_write, uint32_t address, uint32_t data,
                            const std::string& label) {
  bool finished = false;
  Response result;
  Transfer transfer;
  transfer.write = is_write;
  transfer.address = address;
  transfer.data = data;
  transfer.label = label;
  transfer.done = [&finished, &result](const Response& response) {
    result = response;
    finished = true;
  };
  enqueue(std::move(transfer));
  const long long limit = cycle_ + kBlockingLimit;
  while (!finished && cycle_ < limit) cycle();
  if (!finished) {
    fail("apb " + label + " did not complete within " + std::to_string(kBlockingLimit) +
         " cycles");
    abandon_bus();
    result.abandoned = true;
  }
  return result;
}

void Link::abandon_bus() {
  queue_.clear();
  if (apb_ != Apb::kIdle && current_.done) {
    Response response;
    response.abandoned = true;
    auto done = current_.done;
    current_ = Transfer();
    apb_ = Apb::kIdle;
    done(response);
  }
  apb_ = Apb::kIdle;
  top_->s_apb_psel = 0;
  top_->s_apb_penable = 0;
}

void Link::start_transfer(Transfer transfer) {
  if (options_.verbose)
    printf("trace: cycle %lld pclk %lld apb %s %s at 0x%03x\n", cycle_, pclk_cycle_,
           transfer.write ? "write" : "read", transfer.label.c_str(), transfer.address);
  current_ = std::move(transfer);
  apb_ = Apb::kSetup;
  apb_wait_ = 0;
  apb_waited_ = false;
  top_->s_apb_psel = 1;
  top_->s_apb_penable = 0;
  top_->s_apb_pwrite = current_.write;
  top_->s_apb_paddr = uint16_t(current_.address & 0xfff);
  top_->s_apb_pwdata = current_.write ? current_.data : 0;
  top_->s_apb_pstrb = current_.write ? uint8_t(current_.strobe) : 0;
  top_->s_apb_pprot = 0;
}

// a reset window of rx_rst_n, in ps, with the rise open while the input is low
void Link::note_rx_reset(bool low) {
  if (low) rx_resets_.push_back({p_time_now(), 1e30});
  else if (!rx_resets_.empty()) rx_resets_.back().second = p_time_now();
}

double Link::p_time_now() const { return double(context_->time()); }

Link::Kind Link::classify(const Transfer& transfer) const {
  const Register* entry = find_register(transfer.address);
  if (!entry) return Kind::kNone;
  const uint32_t address = entry->address;
  if (transfer.write && (address == ARX_COMMIT_ADDR || address == ARX_COMMAND_ADDR)) {
    const uint32_t taken = transfer.data & byte_mask(transfer.strobe) & entry->mask;
    return taken ? Kind::kWait : Kind::kPlain;
  }
  if (!transfer.write && address == ARX_IND_DATA_ADDR) {
    const uint32_t space = field_of(ind_addr_, ARX_IND_ADDR_SPACE_MASK);
    const uint32_t index = field_of(ind_addr_, ARX_IND_ADDR_INDEX_MASK);
    if (space == 3 || space > 7 || (space <= 2 && index >= uint32_t(kSlices)))
      return Kind::kBadIndirect;
    return Kind::kWait;
  }
  return Kind::kPlain;
}

void Link::apb_step(bool ready, bool error, uint32_t data) {
  if (apb_ == Apb::kSetup) {
    top_->s_apb_penable = 1;
    apb_ = Apb::kAccess;
    access_ps_ = p_time_now();
    access_cycle_ = cycle_;
    if (current_.access) current_.access();
    return;
  }
  if (apb_ != Apb::kAccess) return;
  if (!ready) {
    ++apb_wait_;
    if (!apb_waited_) {
      apb_waited_ = true;
      if (current_.waiting) current_.waiting();
    }
    if (apb_wait_ > kApbHang) {
      fail("apb " + current_.label + " waited " + std::to_string(kApbHang) +
           " pclk cycles without completing");
      abandon_bus();
    }
    return;
  }

  Response response;
  response.data = data;
  response.error = error;
  response.waits = apb_wait_;
  response.first_cycle = access_cycle_;
  response.last_cycle = cycle_;
  Transfer transfer = std::move(current_);
  current_ = Transfer();
  apb_ = Apb::kIdle;
  top_->s_apb_psel = 0;
  top_->s_apb_penable = 0;
  check_completion(transfer, response);
  ++transfers_;
  if (transfer.done) transfer.done(response);
}

// completion of a transfer against the rules of the register file
void Link::check_completion(const Transfer& transfer, const Response& response) {
  const Kind kind = classify(transfer);
  const double access = access_ps_;
  const double end = p_time_now();
  char text[320];
  snprintf(text, sizeof text, "apb %s %s at 0x%03x (%s): %lld wait cycles, pslverr %d, prdata %s",
           transfer.write ? "write" : "read", transfer.label.c_str(), transfer.address,
           kind == Kind::kNone ? "no register" : kind == Kind::kWait ? "waits on rx_clk"
           : kind == Kind::kBadIndirect ? "indirect address out of range" : "register",
           response.waits, int(response.error), hex(response.data).c_str());
  const std::string what(text);

  // a presetn release holds the bus until the link between the domains is up again
  double start = access;
  if (p_release_ps_ >= 0.0 && access < p_release_ps_ + kHandshake)
    start = std::max(access, p_release_ps_ + kHandshake);
  double bound = start + kPclkPeriod + 0.5 * kPclkPeriod;
  if (kind == Kind::kWait) bound += kHandshake;
  if (end > bound)
    fail(what + ", later than the completion bound of the register file");

  bool may_error = false;
  bool must_error = false;
  if (kind == Kind::kNone || kind == Kind::kBadIndirect) {
    must_error = true;
  } else if (kind == Kind::kWait) {
    for (const auto& window : rx_resets_) {
      const double fall = window.first;
      const double rise = window.second;
      if (access >= rise + kResetSeen + kResetSlack || end <= fall) continue;
      may_error = true;
      if (fall + kResetSlack < end && access + 3.0 * kPclkPeriod < rise) must_error = true;
      // the request leaves the pclk end one edge after the access starts
      if (fall <= access && rise >= access + kPclkPeriod) must_error = true;
    }
  }
  if (must_error && !response.error)
    fail(what + ", expected pslverr");
  else if (!must_error && !may_error && response.error)
    fail(what + ", expected no error");
  else if (may_error && !must_error)
    notes_.push_back(what + " (rx_rst_n changed during the transfer, either outcome allowed)");
  else if (transfer.note)
    notes_.push_back(what);
  if (response.error && response.data != 0 && !transfer.write)
    fail(what + ", prdata must be 0 with pslverr");

  // register model of the pclk side
  const Register* entry = find_register(transfer.address);
  if (!entry || response.error) return;
  const uint32_t strobe = byte_mask(transfer.strobe);
  if (transfer.write) {
    if (entry->access == Access::kReadWrite) {
      const uint32_t old = shadow(entry->address);
      shadow_[entry->address] = ((old & ~strobe) | (transfer.data & strobe)) & entry->mask;
      if (entry->address == ARX_IND_ADDR_ADDR) ind_addr_ = shadow_[entry->address];
      if (entry->address == ARX_INT_ENABLE_ADDR) {
        int_enable_ = shadow_[entry->address];
        irq_expect(int_status_model_ & int_enable_);
      }
    }
    if (entry->address == ARX_INT_STATUS_ADDR) {
      int_status_model_ &= ~(transfer.data & strobe);
      irq_expect(int_status_model_ & int_enable_);
    }
    if (entry->address == ARX_COMMIT_ADDR) {
      const uint32_t sets = transfer.data & strobe & entry->mask;
      if (sets) ++commit_writes_;
      if (sets & (1u << ARX_SET_CTRL)) take_in_force(in_force_from_shadow());
      if (sets & (1u << ARX_SET_MON))
        mon_commits_.push_back({response.first_cycle, response.last_cycle,
                                int(field_of(shadow(ARX_MON_THR_ADDR), ARX_MON_THR_PE_THR_MASK))});
    }
    return;
  }
  if (entry->access == Access::kWrite && response.data != 0)
    fail(what + ", a write-only register must read 0");
  if (entry->access == Access::kReadWrite && response.data != shadow(entry->address))
    fail(what + ", expected " + hex(shadow(entry->address)) + " from the writes before it");
  if (entry->access == Access::kRead && (entry->address == ARX_ID_ADDR ||
                                         entry->address == ARX_BUILD_ADDR) &&
      (response.data & entry->mask) != entry->reset)
    fail(what + ", expected " + hex(entry->reset) + " for this build");
  if (entry->address == ARX_BUILD_ADDR) check_build(what, response.data);
  if (entry->address == ARX_INT_STATUS_ADDR) int_status_model_ = response.data;
}

// the size fields of BUILD against the build itself, whatever the header says
void Link::check_build(const std::string& what, uint32_t data) {
  const uint32_t lanes = field_of(data, ARX_BUILD_LANES_MASK);
  const uint32_t decoders = field_of(data, ARX_BUILD_DECODERS_MASK);
  const uint32_t expected = uint32_t(MlseShape::shipped(kLanes).decoders);
  char text[200];
  snprintf(text, sizeof text, "BUILD reads LANES %u and DECODERS %u, the build has %d lanes and %u "
           "decoders", lanes, decoders, kLanes, expected);
  if (!build_noted_) notes_.push_back(text);
  build_noted_ = true;
  if (lanes == uint32_t(kLanes) && decoders == expected) return;
  std::string reason = what + ", " + text;
  const int width = __builtin_popcount(ARX_BUILD_DECODERS_MASK);
  if (expected >> width) reason += " (DECODERS has " + std::to_string(width) + " bits)";
  fail(reason);
}

// irq follows INT_STATUS and INT_ENABLE one pclk cycle after them
void Link::irq_expect(uint32_t active) {
  irq_level_ = active != 0;
  irq_due_ = pclk_cycle_ + kIrqDelay;
}

void Link::watch_irq(bool irq) {
  if (irq && !irq_seen_high_) irq_seen_high_ = true;
  if (irq_due_ >= 0 && pclk_cycle_ >= irq_due_) {
    // an event that INT_STATUS has taken since it was last read may hold irq high
    bool pending = false;
    for (const Event& event : events_) pending |= !event.handled && (event.bit & int_enable_);
    if (irq != irq_level_ && !(irq && pending) && !irq_reported_) {
      irq_reported_ = true;
      fail(std::string("irq is ") + (irq ? "high" : "low") + " " + std::to_string(kIrqDelay) +
           " pclk cycles after INT_STATUS " + hex(int_status_model_) + " and INT_ENABLE " +
           hex(int_enable_) + " were written or read");
    }
    irq_due_ = -1;
  }
  if (irq && !irq_previous_) {
    irq_rose_ = true;
    for (Event& event : events_)
      if (!event.handled && (event.bit & int_enable_)) event.raised = true;
  }
  irq_previous_ = irq;
  if (!presetn_ || handler_busy_) return;

  // an expected event whose bit is enabled must raise irq within the handshake bound
  for (Event& event : events_) {
    if (event.handled || event.optional || !(event.bit & options_.irq_enable)) continue;
    // the bound runs from the write of INT_ENABLE that enables the bit, as after a presetn
    if (!(event.bit & int_enable_)) {
      event.time_ps = p_time_now();
      continue;
    }
    if (!event.raised && p_time_now() > event.time_ps + kHandshake + event.slack_ps +
                                            2.0 * kPclkPeriod) {
      event.raised = true;
      event.handled = true;
      fail(std::string("irq did not rise for ") + event.name + " within " +
           std::to_string(int(kHandshake + event.slack_ps)) + " ps");
    }
  }
  if (irq && irq_rose_ && apb_ == Apb::kIdle && queue_.empty()) {
    irq_rose_ = false;
    handle_irq();
  }
}

void Link::add_event(uint32_t bit, const char* name, double slack_rx_cycles) {
  Event event;
  event.bit = bit;
  event.name = name;
  event.time_ps = p_time_now();
  event.slack_ps = slack_rx_cycles * kRxPeriod;
  // an event while either domain is in reset may be lost or come late
  if (scenario() && (!presetn_ || p_reset_low_ == 1 || p_reset_release_ >= 0 || !top_->rx_rst_n ||
                     in_reset_window()))
    event.optional = true;
  events_.push_back(event);
  if (bit == ARX_INT_STATUS_SIGNAL_LOSS_MASK) status_causes_ |= bit;
  if (bit == ARX_INT_STATUS_RX_RESET_MASK) status_causes_ |= bit;
}

// firmware interrupt handler: status read, mask, unmask, clear
void Link::handle_irq() {
  handler_busy_ = true;
  ++interrupts_;
  read(ARX_INT_STATUS_ADDR, "INT_STATUS in the interrupt handler", [this](const Response& first) {
    if (first.abandoned) {
      handler_busy_ = false;
      return;
    }
    const uint32_t status = first.data;
    const uint32_t active = status & options_.irq_enable;
    if (!active) fail("irq high with INT_STATUS " + hex(status) + " and no enabled bit set");
    for (Event& event : events_)
      if (!event.handled && (event.bit & active)) {
        event.raised = true;
        notes_.push_back(std::string("interrupt for ") + event.name + " at cycle " +
                         std::to_string(cycle_));
      }
    bool explained = true;
    for (uint32_t bit = 1; bit & ARX_INT_ENABLE_ENABLE_MASK; bit <<= 1) {
      if (!(active & bit)) continue;
      bool found = false;
      for (const Event& event : events_) found |= !event.handled && (event.bit & bit);
      explained &= found;
    }
    if (!explained) fail("interrupt with INT_STATUS " + hex(status) + " and no event behind it");
    check_status_causes(status);

    // masked: status stays set while irq falls
    write(ARX_INT_ENABLE_ADDR, 0, "INT_ENABLE mask");
    read(ARX_INT_STATUS_ADDR, "INT_STATUS while masked", [this, active](const Response& masked) {
      if (masked.abandoned) return;
      if ((masked.data & active) != active)
        fail("INT_STATUS " + hex(masked.data) + " lost bits " + hex(active) +
             " when INT_ENABLE was cleared");
    });

    // raised again by the enable, then cleared by a write of one
    write(ARX_INT_ENABLE_ADDR, options_.irq_enable, "INT_ENABLE unmask");
    write(ARX_INT_STATUS_ADDR, active, "INT_STATUS clear");
    read(ARX_INT_STATUS_ADDR, "INT_STATUS after the clear", [this, active](const Response& after) {
      if (after.abandoned) {
        handler_busy_ = false;
        return;
      }
      if (after.data & active & ~sticky_sources())
        fail("INT_STATUS " + hex(after.data) + " after a write of " + hex(active) +
             " to clear it");
      for (Event& event : events_)
        if (event.raised) event.handled = true;
      handler_busy_ = false;
      irq_rose_ = false;
    });
  });
}

// sources still active at the clear set their bit again at once
uint32_t Link::sticky_sources() {
  uint32_t bits = ARX_INT_STATUS_TIMEOUT_MASK;
  if (excused(cycle_) || excused(cycle_ - 16)) bits |= ARX_INT_STATUS_SATURATION_MASK;
  if (!valid_) bits |= ARX_INT_STATUS_LOCK_LOSS_MASK;
  return bits;
}

void Link::check_status_causes(uint32_t status) {
  const uint32_t unexplained =
      status & (ARX_INT_STATUS_SIGNAL_LOSS_MASK | ARX_INT_STATUS_RX_RESET_MASK) & ~status_causes_;
  if (unexplained) fail("INT_STATUS " + hex(status) + " has bits " + hex(unexplained) +
                        " without a sig_det fall or an rx_rst_n pulse");
}

// firmware

void Link::bring_up() {
  bring_up_started_ = true;
  read(ARX_ID_ADDR, "ID");
  read(ARX_BUILD_ADDR, "BUILD");
  poll_rx_ready([this]() {
    if (options_.stage_trace) stage_poll();
    schedule(cycle_ + kEventWait, [this]() { bring_up_settings(); });
  });
}

void Link::bring_up_settings() {
  read(ARX_INT_STATUS_ADDR, "INT_STATUS after power-up", [this](const Response& response) {
    if (!(response.data & ARX_INT_STATUS_RX_RESET_MASK))
      fail("INT_STATUS " + hex(response.data) + " without RX_RESET after the first rx_rst_n");
    check_status_causes(response.data);
  });
  write(ARX_INT_STATUS_ADDR, find_register(ARX_INT_STATUS_ADDR)->mask, "INT_STATUS clear");
  read(ARX_INT_STATUS_ADDR, "INT_STATUS after the clear", [this](const Response& response) {
    if (response.data & ARX_INT_STATUS_RX_RESET_MASK)
      fail("INT_STATUS.RX_RESET still set after its clear (" + hex(response.data) + ")");
    status_causes_ &= ~uint32_t(ARX_INT_STATUS_RX_RESET_MASK | ARX_INT_STATUS_SIGNAL_LOSS_MASK);
  });
  write_settings(false);
  commit_all("COMMIT of every set", [this](const Response& response) {
    if (response.error) fail("the bring-up commit completed with pslverr");
    bring_up_last_ = response.last_cycle;
    if (options_.sigdet_after_commit && !top_->sig_det) raise_sigdet();
  });
  write(ARX_COMMAND_ADDR, ARX_COMMAND_CLEAR_COUNTERS_MASK | ARX_COMMAND_CLEAR_HIST_MASK,
        "COMMAND clear counters and histograms", [this](const Response& response) {
          hist_clear_first_ = response.first_cycle;
          hist_clear_last_ = response.last_cycle;
        });
  write(ARX_INT_ENABLE_ADDR, 0, "INT_ENABLE", [this](const Response&) {
    if (options_.force_rho >= 0) schedule(cycle_ + kForceSettle, [this]() { check_forced_rho(); });
    else bring_up_done_ = true;
  });
}

void Link::poll_rx_ready(std::function<void()> then, int tries) {
  read(ARX_LINK_ADDR, "LINK", [this, then, tries](const Response& response) {
    if (response.data & ARX_LINK_RX_READY_MASK) {
      then();
    } else if (tries >= kPollLimit) {
      fail("LINK.RX_READY still low after " + std::to_string(kPollLimit) + " reads");
    } else {
      poll_rx_ready(then, tries + 1);
    }
  });
}

// every setting register of every set, each read back at bring-up, with the shadow model
// changed only as each write completes
void Link::write_settings(bool traffic) {
  std::map<uint32_t, uint32_t> values = shadow_;
  apply_options(&values);
  if (traffic) {
    ++traffic_rounds_;
    const bool odd = traffic_rounds_ & 1;
    values[ARX_MON_THR_ADDR] =
        with_field(values[ARX_MON_THR_ADDR], ARX_MON_THR_PE_THR_MASK,
                   odd ? ARX_MON_THR_PE_THR_RST - 4 : ARX_MON_THR_PE_THR_RST);
    values[ARX_MON_CTRL_ADDR] =
        with_field(values[ARX_MON_CTRL_ADDR], ARX_MON_CTRL_SNR_WINDOW_MASK,
                   odd ? ARX_MON_CTRL_SNR_WINDOW_RST - 4 : ARX_MON_CTRL_SNR_WINDOW_RST);
  }
  for (const Register& entry : registers()) {
    if (entry.set < 0) continue;
    write(entry.address, values[entry.address], entry.name);
    if (!traffic) read(entry.address, entry.name + " read back");
  }
}

void Link::commit_all(const std::string& label, std::function<void(const Response&)> done) {
  write(ARX_COMMIT_ADDR, ARX_COMMIT_SETS_MASK, label, std::move(done));
}

// the forced rho must be the rho of the last commit before the force is released
void Link::check_forced_rho() {
  write(ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot");
  read(ARX_ST_RHO_ADDR, "ST_RHO after the forced commit", [this](const Response& response) {
    const uint32_t rho = field_of(response.data, ARX_ST_RHO_RHO_MASK);
    char text[160];
    snprintf(text, sizeof text, "ST_RHO %u after forcing rho to %d", rho, options_.force_rho);
    notes_.push_back(text);
    if (int(rho) != options_.force_rho) fail(std::string(text) + ", the force did not commit");
    if (options_.force_rho_hold) bring_up_done_ = true;
  });
  if (options_.force_rho_hold) return;
  force_released_ = true;
  write(ARX_ADAPT_CTRL_ADDR,
        with_field(shadow(ARX_ADAPT_CTRL_ADDR), ARX_ADAPT_CTRL_FORCE_MASK,
                   field_of(shadow(ARX_ADAPT_CTRL_ADDR), ARX_ADAPT_CTRL_FORCE_MASK) & ~kForceRho),
        "ADAPT_CTRL force released");
  write(ARX_COMMIT_ADDR, 1u << ARX_SET_ADAPT, "COMMIT of the adaptation set",
        [this](const Response&) { bring_up_done_ = true; });
}

void Link::schedule(long long cycle, std::function<void()> action) {
  actions_.push_back({cycle, std::move(action)});
}

void Link::run_actions() {
  for (size_t i = 0; i < actions_.size();) {
    if (actions_[i].first <= cycle_) {
      auto action = std::move(actions_[i].second);
      actions_.erase(actions_.begin() + long(i));
      action();
    } else {
      ++i;
    }
  }
}

// register writes of every set and a commit, round after round, while traffic runs
void Link::traffic_round() {
  if (counters_.symbols >= options_.symbols || hung_ || late_) {
    traffic_running_ = false;
    return;
  }
  traffic_running_ = true;
  write_settings(true);
  commit_all("COMMIT of every set in traffic", [this](const Response& response) {
    if (response.error) fail("a commit in traffic completed with pslverr");
    traffic_round();
  });
}

// The value of a settings register with every field moved by one code, wrapping in its width.
// PRECODE and BIT_SWAP change the delivered bits and FORCE replaces the adapted values, so these
// three keep their values. PRBS_SEL moves between 2 and 3, which both select PRBS31, and the SNR
// window shrinks, because a longer one would not finish in the run.
uint32_t Link::changed_fields(uint32_t address, uint32_t value) {
  const uint32_t kept = address == ARX_CTRL_ADDR ? ARX_CTRL_PRECODE_MASK | ARX_CTRL_BIT_SWAP_MASK
                        : address == ARX_ADAPT_CTRL_ADDR ? ARX_ADAPT_CTRL_FORCE_MASK
                                                         : 0u;
  uint32_t result = value;
  auto move = [&](uint32_t field_address, uint32_t lsb, uint32_t width, uint32_t mask) {
    if (field_address != address || (mask & kept)) return;
    const uint32_t ones = width >= 32 ? 0xffffffffu : (1u << width) - 1u;
    uint32_t code = (value >> lsb) & ones;
    if (mask == ARX_MON_CTRL_PRBS_SEL_MASK && address == ARX_MON_CTRL_ADDR)
      code = code == 2 ? 3 : 2;
    else if (mask == ARX_MON_CTRL_SNR_WINDOW_MASK && address == ARX_MON_CTRL_ADDR)
      code = code > 12 ? code - 4 : code + 1;
    else
      code = (code + 1) & ones;
    result = (result & ~mask) | ((code << lsb) & mask);
  };
#define ARX_MOVE(reg, field_address, set, access, snapshot, field, lsb, width, mask, large, small) \
  if (int(set) >= 0 && (access) == ARX_ACCESS_RW) move(field_address, lsb, width, mask);
  ARX_FIELD_LIST(ARX_MOVE)
#undef ARX_MOVE
  return result;
}

// one set at a time, every field changed and committed alone, then the next set, while traffic
// runs; the second pass through the sets restores the bring-up values, which again changes every
// field
void Link::commit_fields_round() {
  if (counters_.symbols >= options_.symbols || hung_ || late_) {
    traffic_running_ = false;
    return;
  }
  if (options_.pattern != 31) {
    fail("--commit-fields moves PRBS_SEL between its two PRBS31 codes and needs --pattern prbs31");
    return;
  }
  traffic_running_ = true;
  if (field_base_.empty()) {
    field_base_ = shadow_;
    apply_options(&field_base_);
  }
  const int set = int(field_rounds_ % ARX_SETS);
  const bool moved = (field_rounds_ / ARX_SETS) % 2 == 0;
  ++field_rounds_;
  for (const Register& entry : registers()) {
    if (entry.set != set) continue;
    const uint32_t base = field_base_[entry.address];
    const uint32_t value = moved ? changed_fields(entry.address, base) : base;
    write(entry.address, value, entry.name + (moved ? " with every field moved" : " restored"));
  }
  write(ARX_COMMIT_ADDR, 1u << set, "COMMIT of set " + std::to_string(set) + " alone in traffic",
        [this, set](const Response& response) {
          if (response.error) fail("a commit of one set in traffic completed with pslverr");
          ++set_commits_[set];
          commit_fields_round();
        });
}

// interrupts are enabled once the link is up, because calibration saturates the ingress at times
void Link::enable_interrupts() {
  write(ARX_INT_STATUS_ADDR, find_register(ARX_INT_STATUS_ADDR)->mask,
        "INT_STATUS clear at data valid");
  read(ARX_INT_STATUS_ADDR, "INT_STATUS at data valid");
  write(ARX_INT_ENABLE_ADDR, options_.irq_enable, "INT_ENABLE");
}

// firmware after a presetn pulse: the shadow registers are back at reset, the link keeps running
void Link::after_p_reset() {
  reset_shadow();
  ind_addr_ = 0;
  int_enable_ = 0;
  int_status_model_ = 0;
  irq_due_ = -1;
  handler_busy_ = false;
  const Register* ctrl = find_register(ARX_CTRL_ADDR);
  Transfer first;
  first.address = ARX_CTRL_ADDR;
  first.label = "CTRL in the first pclk cycle after presetn rises";
  first.note = true;
  // A second pulse can fall while this read still waits for the link, and the read is then
  // abandoned with no response. The next release starts its own first read, which is checked.
  first.done = [this, ctrl](const Response& response) {
    if (response.abandoned) {
      if (presetn_) return;
      ++p_reset_reads_cut_;
      notes_.push_back("the first CTRL read after presetn was cut by the next pulse at cycle " +
                       std::to_string(cycle_));
      return;
    }
    ++p_reset_reads_;
    if (!response.error && response.data != ctrl->reset)
      fail("CTRL read " + hex(response.data) + " after presetn, expected its reset value " +
           hex(ctrl->reset));
  };
  // The snapshot check goes straight behind the first access, ahead of any readout the run had
  // already queued, because a snapshot taken after the reset would rightly replace the reset value.
  Transfer link;
  link.address = ARX_ST_LINK_ADDR;
  link.label = "ST_LINK after presetn";
  link.done = [this](const Response& response) {
    if (response.abandoned) return;
    if (response.error || response.data != 0)
      fail("read of ST_LINK after presetn gave " + hex(response.data) +
           (response.error ? " with pslverr" : "") + ", expected 0x00000000");
  };
  queue_.push_front(std::move(link));
  queue_.push_front(std::move(first));
  write_settings(false);
  commit_all("COMMIT of every set after presetn", [this](const Response& response) {
    if (!response.error && !response.abandoned) recommitted_ = true;
  });
  write(ARX_INT_ENABLE_ADDR, options_.irq_enable, "INT_ENABLE");
}

// firmware after an rx_clk reset: the access at once, then RX_RESET and every set again
void Link::after_rx_reset() {
  Transfer first;
  first.write = true;
  first.address = ARX_COMMIT_ADDR;
  first.data = ARX_COMMIT_SETS_MASK;
  first.label = "COMMIT in the first free pclk cycle after rx_rst_n rises";
  first.note = true;
  queue_.push_front(std::move(first));
  // a later reset of either domain takes over: presetn clears INT_STATUS, and a later rx_rst_n
  // runs this again and must find its own RX_RESET
  const long long rx_resets = rx_resets_driven_;
  const long long p_resets = p_resets_;
  auto superseded = [this, rx_resets, p_resets]() {
    return rx_resets_driven_ != rx_resets || p_resets_ != p_resets;
  };
  poll_rx_ready([this, superseded]() {
    schedule(cycle_ + kEventWait, [this, superseded]() {
      read(ARX_INT_STATUS_ADDR, "INT_STATUS after rx_rst_n",
           [this, superseded](const Response& response) {
             if (response.abandoned || superseded()) return;
             if (!(response.data & ARX_INT_STATUS_RX_RESET_MASK))
               fail("INT_STATUS " + hex(response.data) +
                    " without RX_RESET after an rx_rst_n pulse");
             write(ARX_INT_STATUS_ADDR, ARX_INT_STATUS_RX_RESET_MASK,
                   "INT_STATUS clear of RX_RESET");
           });
      commit_all("COMMIT of every set after rx_rst_n", [this, superseded](const Response& response) {
        if (response.abandoned || (response.error && superseded())) return;
        if (response.error) fail("the commit after rx_rst_n completed with pslverr");
        recommitted_ = true;
      });
    });
  });
}

// a commit whose wait is cut by a reset of one domain
void Link::commit_into_reset(bool rx) {
  Transfer transfer;
  transfer.write = true;
  transfer.address = ARX_COMMIT_ADDR;
  transfer.data = ARX_COMMIT_SETS_MASK;
  transfer.label = rx ? "COMMIT cut by rx_rst_n" : "COMMIT cut by presetn";
  transfer.note = true;

  // rx_rst_n falls with the access phase, before the request can cross, and presetn at the
  // first edge that sees the transfer wait
  if (rx) {
    transfer.access = [this]() {
      notes_.push_back("rx_rst_n falls as a COMMIT enters its access phase, at cycle " +
                       std::to_string(cycle_));
      start_rx_reset();
    };
  } else {
    transfer.waiting = [this]() {
      notes_.push_back("presetn falls while a COMMIT waits, at cycle " + std::to_string(cycle_));
      p_reset_low_ = 1;
    };
  }
  enqueue(std::move(transfer));
}

// end of run: snapshot, status, counters and the eye
void Link::read_status(Status* status) {
  if (hung_ || late_ || !top_) return;

  const bool eye = options_.eye != EyeMode::kOff;
  if (eye) {
    const uint32_t frozen = with_field(shadow(ARX_MON_CTRL_ADDR), ARX_MON_CTRL_HIST_FREEZE_MASK, 1);
    access(true, ARX_MON_CTRL_ADDR, frozen, "MON_CTRL histogram freeze");
    const Response commit =
        access(true, ARX_COMMIT_ADDR, 1u << ARX_SET_MON, "COMMIT of the monitor set");
    status->freeze_first = commit.first_cycle;
    status->freeze_last = commit.last_cycle;
  }

  const Response snapshot =
      access(true, ARX_COMMAND_ADDR, ARX_COMMAND_SNAPSHOT_MASK, "COMMAND snapshot");
  status->first_cycle = snapshot.first_cycle;
  status->last_cycle = snapshot.last_cycle;
  auto get = [this](uint32_t address, const char* name) {
    const Response response = access(false, address, 0, name);
    if (response.error) fail(std::string("read of ") + name + " completed with pslverr");
    return response.data;
  };
  status->link = get(ARX_ST_LINK_ADDR, "ST_LINK");
  status->freq = get(ARX_ST_FREQ_ADDR, "ST_FREQ");
  status->rho = get(ARX_ST_RHO_ADDR, "ST_RHO");
  for (unsigned n = 0; n < ARX_ST_LEVEL_COUNT; ++n)
    status->level[n] = get(ARX_ST_LEVEL_ADDR(n), "ST_LEVEL");
  for (unsigned n = 0; n < ARX_ST_TAP_COUNT; ++n)
    status->tap[n] = get(ARX_ST_TAP_ADDR(n), "ST_TAP");
  status->events = get(ARX_ST_EVENTS_ADDR, "ST_EVENTS");
  status->discards = get(ARX_ST_DISCARDS_ADDR, "ST_DISCARDS");
  status->words = get(ARX_CNT_WORDS_ADDR, "CNT_WORDS");
  status->prbs_errors = get(ARX_CNT_PRBS_ERR_ADDR, "CNT_PRBS_ERR");
  status->saturated = get(ARX_CNT_SAT_ADDR, "CNT_SAT");
  status->disagree = get(ARX_CNT_DISAGREE_ADDR, "CNT_DISAGREE");
  status->pseudo_errors = get(ARX_CNT_PSEUDO_ERR_ADDR, "CNT_PSEUDO_ERR");
  status->snr_sum = get(ARX_SNR_SUM_ADDR, "SNR_SUM");
  status->read = true;
  check_status(status);

  if (eye) {
    for (int level = 0; level < 4; ++level) {
      status->eye[size_t(level)].assign(kHistogramBins, 0);
      for (int bin = 0; bin < kHistogramBins; ++bin) {
        const uint32_t address = with_field(
            with_field(0, ARX_IND_ADDR_SPACE_MASK, uint32_t(4 + level)), ARX_IND_ADDR_INDEX_MASK,
            uint32_t(bin));
        access(true, ARX_IND_ADDR_ADDR, address, "IND_ADDR");
        const Response response = access(false, ARX_IND_DATA_ADDR, 0, "IND_DATA histogram bin");
        status->eye[size_t(level)][size_t(bin)] = response.data;
        if (response.error || response.abandoned) {
          fail("histogram read of level " + std::to_string(level) + " bin " +
               std::to_string(bin) + " failed");
          return;
        }
      }
    }
    status->eye_read = true;
    if (options_.eye == EyeMode::kCheck) check_eye(*status);
  }
  probe_registers();
}

// accesses that must be refused or answered at once, made at the end so they cannot disturb a test
void Link::probe_registers() {
  const uint32_t unmapped = unmapped_address();
  access(false, unmapped, 0, "unmapped read");
  access(true, unmapped, 0xffffffffu, "unmapped write");
  access(true, ARX_COMMIT_ADDR, 0, "COMMIT of no set");
  access(true, ARX_ID_ADDR, 0, "ID write");
  expect_read(ARX_ID_ADDR, ARX_ID_VALUE_MASK, ARX_ID_VALUE_RST, "ID after its write");
#if ARX_LANES < 288 && defined(ARX_RETIME_SLOPE0_ADDR)
  for (const uint32_t address : {ARX_RETIME_SLOPE0_ADDR, ARX_RETIME_SLOPE1_ADDR}) {
    access(true, address, 0xffffffffu, "slope weights write outside the 200G build");
    access(false, address, 0, "slope weights read outside the 200G build");
  }
#endif
  const uint32_t bad_space = with_field(0, ARX_IND_ADDR_SPACE_MASK, 3);
  const uint32_t bad_slice = with_field(0, ARX_IND_ADDR_INDEX_MASK, uint32_t(kSlices));
  access(true, ARX_IND_ADDR_ADDR, bad_space, "IND_ADDR space 3");
  access(false, ARX_IND_DATA_ADDR, 0, "IND_DATA of space 3");
  access(true, ARX_IND_ADDR_ADDR, bad_slice, "IND_ADDR slice 36");
  access(false, ARX_IND_DATA_ADDR, 0, "IND_DATA of slice 36");

  // trims through the indirect port against m_skew_trim
  bool trims_match = true;
  for (int slice = 0; slice < kSlices && trims_match; ++slice) {
    const uint32_t address = with_field(with_field(0, ARX_IND_ADDR_SPACE_MASK, 2),
                                        ARX_IND_ADDR_INDEX_MASK, uint32_t(slice));
    access(true, ARX_IND_ADDR_ADDR, address, "IND_ADDR trim");
    const Response response = access(false, ARX_IND_DATA_ADDR, 0, "IND_DATA trim");
    if (response.error || response.abandoned) continue;
    const int trim = int(int32_t(response.data));
    bool seen = false;
    for (long long c = response.first_cycle - 2; c <= response.last_cycle; ++c)
      seen |= trims_[size_t(c + kPiLatency) % trims_.size()][size_t(slice)] == trim;
    if (!seen) {
      trims_match = false;
      fail("IND_DATA trim of slice " + std::to_string(slice) + " is " + std::to_string(trim) +
           ", m_skew_trim holds " + std::to_string(seen_.trim[slice]));
    }
  }
  while (!queue_.empty() || apb_ != Apb::kIdle) cycle();
}

// snapshot against the testbench's own count of words and PRBS flags
void Link::check_status(Status* status, bool at_end) {
  const uint32_t link = status->link;
  const bool link_up = field_of(link, ARX_ST_LINK_LINK_UP_MASK);
  if (valid_ && (!link_up || int(field_of(link, ARX_ST_LINK_STATE_MASK)) != kStageValid))
    fail("ST_LINK " + hex(link) + " while m_rx_valid is high, expected LINK_UP and stage " +
         std::to_string(kStageValid));

  // the phase code of the snapshot edge
  const int code = int(field_of(link, ARX_ST_LINK_PI_CODE_MASK));
  bool code_seen = false;
  for (long long edge = status->first_cycle - 4; edge <= status->last_cycle + 1; ++edge)
    code_seen |= (unwrapped_code_at(edge) & 63) == code;
  if (!code_seen)
    fail("ST_LINK.PI_CODE " + std::to_string(code) + " is no code of m_pi_code between cycles " +
         std::to_string(status->first_cycle) + " and " + std::to_string(status->last_cycle));

  // taps, targets and rho of the last commit, when no commit fell in the snapshot window
  const long long next_commit = commit_edge_after(status->first_cycle - 2);
  const Observed* before = nullptr;
  for (const auto& entry : commit_history_)
    if (entry.first < status->first_cycle - 2) before = &entry.second;
  if (kObserveAdapt && before && (next_commit < 0 || next_commit > status->last_cycle + 2)) {
    std::string what;
    for (int n = 0; n < 16; ++n)
      if (signed_of(status->tap[n], ARX_ST_TAP_VALUE_MASK) != before->coef[n])
        what = "ST_TAP" + std::to_string(n);
    for (int n = 0; n < 4; ++n)
      if (signed_of(status->level[n], ARX_ST_LEVEL_VALUE_MASK) != before->level[n])
        what = "ST_LEVEL" + std::to_string(n);
    if (int(field_of(status->rho, ARX_ST_RHO_RHO_MASK)) != before->rho) what = "ST_RHO";
    if (!what.empty()) fail(what + " differs from the last commit seen at the observation points");
  }

  // words and PRBS flags since the counters last cleared
  status->words_cycle = -1;
  for (size_t index = 0; index < prbs_words_.size(); ++index)
    if (prbs_words_[index].words == status->words) status->words_cycle = prbs_words_[index].cycle;
  if (status->words == 0 && prbs_words_.empty()) status->words_cycle = status->first_cycle;
  check_monitor_counts(*status);
  if (!options_.prbs_check) return;
  const PrbsWord* match = nullptr;
  for (const PrbsWord& entry : prbs_words_)
    if (entry.words == status->words) match = &entry;
  if (!match) {
    fail("CNT_WORDS " + std::to_string(status->words) +
         " matches no valid-word count of the testbench in the snapshot window (last " +
         std::to_string(prbs_words_.empty() ? 0 : prbs_words_.back().words) + ")");
    return;
  }
  char text[240];
  snprintf(text, sizeof text,
           "PRBS check: CNT_PRBS_ERR %u, testbench %lld flags over %u words, PRBS_LOCK %d, "
           "testbench %d",
           status->prbs_errors, match->flags, status->words,
           int(field_of(link, ARX_ST_LINK_PRBS_LOCK_MASK)), int(match->locked));
  notes_.push_back(text);
  if (status->prbs_errors != uint32_t(match->flags)) {
    std::string near;
    for (const PrbsWord& entry : prbs_words_)
      if (entry.words + 3 >= match->words && entry.words <= match->words + 3)
        near += " " + std::to_string(entry.flags) + (entry.locked_before ? "" : " (unlocked)");
    fail(std::string(text) + ", the counts differ (testbench flags from three words before to "
         "three after:" + near + ")");
  }
  if (bool(field_of(link, ARX_ST_LINK_PRBS_LOCK_MASK)) != match->locked &&
      bool(field_of(link, ARX_ST_LINK_PRBS_LOCK_MASK)) != match->locked_before)
    fail(std::string(text) + ", the lock states differ");
  if (at_end && prbs_flags_total_ == 0 && options_.expect_errors != 0)
    fail("no PRBS flag was raised in a test that expects errors, so the count check proves "
         "nothing");
}

// histogram totals and peaks
void Link::check_eye(const Status& status) {
  long long total = 0;
  for (int level = 0; level < 4; ++level)
    for (uint32_t count : status.eye[size_t(level)]) total += count;

  // one update every other cycle of final-slicer valid words, between the clear and the freeze,
  // with the final slicer's valid flag kFinalLag cycles behind ffe_valid
  const long long clear_end_low = hist_clear_last_ + 256;
  const long long clear_end_high = hist_clear_first_ + 256;
  auto valid_between = [this](long long first, long long last) {
    long long count = 0;
    for (long long c = std::max(0LL, first - kFinalLag);
         c <= last - kFinalLag && c < (long long)final_valid_.size(); ++c)
      count += final_valid_[size_t(c)];
    return count;
  };
  const long long low = valid_between(clear_end_low, status.freeze_first) / 2 - 4;
  const long long high = valid_between(clear_end_high - 8, status.freeze_last + 8) / 2 + 4;
  char text[240];
  snprintf(text, sizeof text,
           "eye check: %lld histogram counts, expected %lld to %lld from the valid words between "
           "the clear and the freeze",
           total, low, high);
  notes_.push_back(text);
  if (hist_clear_first_ < 0 || total < low || total > high) fail(text);

  for (int level = 0; level < 4; ++level) {
    const auto& bins = status.eye[size_t(level)];
    size_t peak = 0;
    for (size_t bin = 0; bin < bins.size(); ++bin)
      if (bins[bin] > bins[peak]) peak = bin;
    const double centre = 4.0 * double(peak) - 512.0 + 1.5;
    const int target = signed_of(status.level[level], ARX_ST_LEVEL_VALUE_MASK);
    snprintf(text, sizeof text, "eye check: level %d peaks at %.1f LSB, target %d", level, centre,
             target);
    notes_.push_back(text);
    if (!bins[peak] || std::fabs(centre - target) > options_.eye_tolerance) fail(text);
  }
}

// the block's PRBS checker, as the specification defines it, run over m_rx_data
void Link::prbs_word() {
  std::vector<uint8_t> lanes(static_cast<size_t>(kLanes));
  for (int lane = 0; lane < kLanes; ++lane) lanes[size_t(lane)] = uint8_t(data_bits(lane));
  DataSwitch* change = open_switch();
  if (change && change->from_cycle >= 0 && cycle_ >= change->from_cycle) {
    if (change->prbs_entry < 0) {
      change->prbs_entry = (long long)prbs_words_.size();
      change->prbs_history = prbs_history_;
      change->prbs_locked = prbs_locked_;
      change->prbs_clean = prbs_clean_;
      change->prbs_dirty = prbs_dirty_;
      change->prbs_count = prbs_count_;
      change->prbs_flags = prbs_flags_;
      change->prbs_flags_total = prbs_flags_total_;
    }
    change->prbs_lanes.push_back(lanes);
    change->prbs_cycles.push_back(cycle_);
  }
  const bool locked_before = prbs_locked_;
  // words of a switch are checked again once the switch word is known
  prbs_step(lanes, in_force_.bit_swap);
  ++prbs_count_;
  PrbsWord entry{prbs_count_, prbs_flags_, prbs_locked_, locked_before, cycle_};
  monitor_word(&entry);
  prbs_words_.push_back(entry);
}

int Link::prbs_step(const std::vector<uint8_t>& lanes, bool bit_swap) {
  const int order = options_.pattern;
  const int tap = order == 7 ? 6 : order == 15 ? 14 : 28;
  int flags = 0;
  for (const uint8_t bits : lanes) {
    const int first = bit_swap ? int(bits & 1) : int(bits >> 1);
    const int second = bit_swap ? int(bits >> 1) : int(bits & 1);
    for (int bit : {first, second}) {
      const int flag = bit ^ int((prbs_history_ >> (order - 1)) & 1) ^
                       int((prbs_history_ >> (tap - 1)) & 1);
      prbs_history_ = (prbs_history_ << 1) | uint64_t(bit);
      flags += flag;
    }
  }
  if (prbs_locked_) prbs_flags_ += flags;
  prbs_flags_total_ += flags;
  if (flags) {
    prbs_dirty_ = std::min(prbs_dirty_ + 1, 16);
    prbs_clean_ = 0;
  } else {
    prbs_clean_ = std::min(prbs_clean_ + 1, 16);
    prbs_dirty_ = 0;
  }
  if (!prbs_locked_ && prbs_clean_ >= 16) prbs_locked_ = true;
  if (prbs_locked_ && prbs_dirty_ >= 16) prbs_locked_ = false;
  return flags;
}

// PE_THR in force at the edge before the final slicer's flags of the word of cycle final_cycle
int Link::pe_thr_at(long long final_cycle, bool* known) const {
  int value = int(ARX_MON_THR_PE_THR_RST);
  *known = true;
  for (const MonCommit& commit : mon_commits_) {
    // the capture edge lies inside the transfer, so only words around it are in doubt
    if (final_cycle > commit.last_cycle) value = commit.pe_thr;
    else if (final_cycle > commit.first_cycle && commit.pe_thr != value) *known = false;
  }
  return value;
}

// saturated samples, disagreements and pseudo-errors of the delivered word, from the model's
// replay of its ADC word
void Link::monitor_word(PrbsWord* entry) {
  const long long final_cycle = cycle_ - (kAdcToData - kAdcToFinal);
  const arx::Word& data = word(cycle_ - kAdcToData).model;
  // the limit register takes the newest bank's scale one edge before the flags, and that scale
  // follows the version of the word two edges older than it
  const arx::Word& scale = word(final_cycle - 3).model;
  if (mon_counts_known_) {
    if (!model_) mon_unknown_reason_ = "the run has no model (--check-model)";
    else if (!kDetector) mon_unknown_reason_ = "the build has no detector to count disagreements";
    else if (data.final_err.empty() || data.bits.empty())
      mon_unknown_reason_ =
          "the model had no output for the word of cycle " + std::to_string(cycle_);
    mon_counts_known_ = mon_unknown_reason_.empty();
  }
  if (mon_counts_known_) {
    mon_saturated_ += data.sat_count;
    mon_disagree_ += data.disagree;
    bool known = true;
    const int thr = pe_thr_at(final_cycle, &known);
    if (!known && mon_pseudo_known_)
      notes_.push_back("pseudo-errors not compared from cycle " + std::to_string(cycle_) +
                       " until the counters clear, because a MON commit changed PE_THR while the "
                       "word was at the final slicer");
    mon_pseudo_known_ &= known;
    const int limit = std::min(255, (thr * scale.outer) >> arx::kRelativeFrac);
    for (int lane = 0; lane < kLanes; ++lane)
      mon_pseudo_errors_ += std::abs(int(data.final_err[size_t(lane)])) >= limit;
  }
  entry->saturated = mon_saturated_;
  entry->disagree = mon_disagree_;
  entry->pseudo_errors = mon_pseudo_errors_;
  entry->counts_known = mon_counts_known_;
  entry->pseudo_known = mon_counts_known_ && mon_pseudo_known_;
}

// CNT_SAT, CNT_DISAGREE and CNT_PSEUDO_ERR over exactly the words that CNT_WORDS counts
void Link::check_monitor_counts(const Status& status) {
  PrbsWord none{0, 0, false, false, -1};
  none.counts_known = true;
  none.pseudo_known = true;
  const PrbsWord* match = status.words == 0 && prbs_words_.empty() ? &none : nullptr;
  for (const PrbsWord& entry : prbs_words_)
    if (entry.words == status.words) match = &entry;
  if (!match) {
    if (model_ && !options_.prbs_check)
      fail("CNT_WORDS " + std::to_string(status.words) +
           " matches no valid-word count of the testbench, so the monitor counters cannot be "
           "compared");
    return;
  }
  if (!match->counts_known) {
    ++mon_snapshots_partial_;
    if (mon_snapshots_partial_ == 1)
      notes_.push_back("monitor counters not compared: " + mon_unknown_reason_);
    return;
  }
  ++mon_snapshots_checked_;
  char text[320];
  snprintf(text, sizeof text,
           "monitor counts over %u words: CNT_SAT %u model %lld, CNT_DISAGREE %u model %lld, "
           "CNT_PSEUDO_ERR %u model %lld%s",
           status.words, status.saturated, match->saturated, status.disagree, match->disagree,
           status.pseudo_errors, match->pseudo_errors,
           match->pseudo_known ? "" : " (pseudo-errors not compared)");
  notes_.push_back(text);
  if (status.saturated != uint32_t(match->saturated) ||
      status.disagree != uint32_t(match->disagree) ||
      (match->pseudo_known && status.pseudo_errors != uint32_t(match->pseudo_errors)))
    fail(std::string(text) + ", the counts differ");
}

void Link::prbs_invalid() {
  prbs_locked_ = false;
  prbs_clean_ = 0;
  prbs_dirty_ = 0;
}

void Link::prbs_clear() {
  prbs_count_ = 0;
  prbs_flags_ = 0;
  prbs_words_.clear();
  mon_saturated_ = 0;
  mon_disagree_ = 0;
  mon_pseudo_errors_ = 0;
  mon_counts_known_ = true;
  mon_pseudo_known_ = true;
  mon_unknown_reason_.clear();
  prbs_invalid();
}

}  // namespace arx
