#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "arx_rx_regs.h"
#include "link.h"
#include "scenario.h"
#include "verilated.h"

namespace {

using arx::kLanes;

// the wrap search ramps the transmitter phase in over the cycles before the commit it aims at
constexpr long long kWrapLead = 1024;
constexpr long long kWrapRamp = 512;
constexpr long long kWrapCommitWait = 8192;
constexpr int kWrapPasses = 8;

// fewer errors than this leave a grade out of the order check
constexpr long long kGradeMinErrors = 100;

void usage() {
  fprintf(stderr,
          "usage: arx_sim [options]\n"
          "  --channel flat|postcursor|optical   --snr DB|off        --ppm PPM\n"
          "  --sj UIPP,DIVIDER                   --rj UI_RMS         --pattern prbs7|prbs15|prbs31\n"
          "  --precode on|off                    --symbols N         --cycles N\n"
          "  --seed N                            --phase UI          --cases DIR\n"
          "  --adc-offset LSB                    --adc-skew UI       --adc-gain FRACTION\n"
          "  --sigloss AT,LEN                    --sat-burst AT,LEN[,COUNT,GAP]\n"
          "  --sat-rail both|high|low (burst samples at the rail of their sign, all at +127 or\n"
          "      all at -128)\n"
          "  --inject-error SYMBOL               --idle-pattern AT,LEN[,LEVEL]\n"
          "  --reset-rx AT                       --reset-p AT        --check-model\n"
          "  --watchdog N                        --expect-errors N   --min-wraps N\n"
          "  --adc-skew-pattern random|alternate --expect-detector   --min-commits N\n"
          "  --min-snapshots N (snapshots in traffic with the monitor counters compared)\n"
          "  --wrap-at-commit AT                 --freeze-check SETTLE\n"
          "  --trim-converge CODES               --trim-centre       --max-ser SER\n"
          "  --count-from +CYCLES (errors and SER counted from then on)\n"
          "  --grade-ser (symbols, errors and SER per m_rx_rel grade, higher grades no worse)\n"
          "  --sweep snr=FIRST:LAST:STEP         --out FILE\n"
          "  --open-loop (the interpolator ignores m_pi_code)   --trace\n"
          "  --bit-swap on|off                   --det-enable on|off --eye on|off|check\n"
          "  --prbs-check                        --irq lock_loss,saturation,signal_loss\n"
          "  --sat-threshold N                   --reg-traffic AT    --extra-commits N\n"
          "  --commit-fields AT (each set alone, every field changed, in traffic)\n"
          "  --commit-data AT (PRECODE and BIT_SWAP toggled in traffic, switch word checked)\n"
          "  --reset-rx-commit AT                --reset-p-commit AT --snr-drop AT,LEN,SNR\n"
          "  --force-rho CODE[,hold]             --expect-rho VALUE,TOLERANCE\n"
          "  --adapt-freeze MASK                 --cal-freeze MASK   --post-window MIN,MAX\n"
          "  --snr-window LOG2                   --snr-check AT      --recentres N\n"
          "  --stage-min ADAPT,DET (SEQ_MIN1)    --lock-window LOG2 (SEQ_LOCK.LOCK_WIN)\n"
          "  --blind-windows N (ADAPT_SHIFT1.BLIND_WINDOWS, 0 for no blind phase)\n"
          "  --slope-weights W-3,...,W+3 (RETIME_SLOPE0 and RETIME_SLOPE1, 200G build only)\n"
          "  --blind-rho VALUE,TOLERANCE          --loop-trace FIRST,LAST (clock loop per cycle)\n"
          "  --force AT,taps|levels|rho[+...][,HOLD]\n"
          "  --adc-skew-pattern split            --adc-skew-flip AT[,PERIOD]\n"
          "  --skew-interval WINDOWS             --cal-sat-max WORDS (after data valid)\n"
          "  --analog-gain GAIN (signal at the ADC input, noise follows it)\n"
          "  --gain-return CYCLE (analog gain back to 1.0, out of range before it)\n"
          "  --clip-range LOW,HIGH[,PEAK] (percent of the ADC samples at the rails over the run,\n"
          "      largest noiseless magnitude at the main-cursor phase in LSB)\n"
          "  --snr-step +CYCLE,SNR               --stage-trace       --rails-check\n"
          "  --max-stage-cycles FIRST[-LAST],CYCLES (every stay in the stages, entry to exit)\n"
          "  --gain-ramp +CYCLE,CYCLES,FACTOR (analog gain raised linearly, noise follows it)\n"
          "  --expect-step-after-event (ST_GAIN.STEPS higher 10,240 cycles after the SNR step or\n"
          "      the end of the gain ramp than just before the step or the ramp)\n"
          "  --cal-readback +CYCLE,+CYCLE (offsets and gains read twice inside an event)\n"
          "  --gain-write +CYCLE,GAIN[,SER] (common gain through the registers, targets scaled with\n"
          "      it; delivered SER around the step at most SER, 0 by default)\n"
          "  --gain-series +CYCLE,COUNT,GAP (accepted gain writes of 2.0 or 0.5, GAP cycles apart)\n"
          "  --gain-refused +CYCLE (refused gain writes in ADC calibration and from CYCLE on)\n"
          "  --gain-step on|off (CAL_SCALE.STEP_ENABLE, the background gain step)\n"
          "  --cal-min CYCLES (SEQ_MIN0.CAL_MIN)  --sigdet-min CYCLES (SEQ_MIN0.SIGDET_MIN)\n"
          "  --cal-window N[,scaled] (CAL_CTRL.WINDOW, with CAL_LEVEL.LEVEL_MIN and SAT_MAX\n"
          "      scaled from their resets to that window)\n"
          "  --cal-shifts OFFSET,GAIN (CAL_GAIN.OFFSET_SHIFT and GAIN_SHIFT)\n"
          "  --adapt-timeout CYCLES (SEQ_TIMEOUT1.ADAPT)  --flock-window LOG2 (CDR_FREQ.FLOCK_WIN)\n"
          "  --sigdet-after-commit (sig_det low from power-up until the bring-up COMMIT completes)\n"
          "  --idle-drift UI (largest phase move over a single-level run, 0.25 by default)\n"
          "  --max-relocks N (ST_EVENTS.RELOCKS at the end of the run)\n"
          "  --cal-samples N|min (CAL_CTRL.WINDOW for N samples of each slice in a window, or 0;\n"
          "      CAL_LEVEL.LEVEL_MIN and SAT_MAX scaled from their resets to that window)\n"
          "  --plock-timeout +CYCLE (a phase-lock timeout forced through the SEQ set, then undone;\n"
          "      a full ADC calibration, ST_GAIN.COMMON as before and data valid again expected)\n"
          "  --main-force +CYCLE[,STEP[,TRIALS]] (taps, targets and rho forced, then TRIALS times\n"
          "      ADAPT_MAIN moved by STEP and back with new forced values in one COMMIT, at every\n"
          "      phase of the table drain; every commit carries the old or the new set)\n"
          "  --random (scenario drawn from --seed, printed as its option line)\n"
          "  --at +CYCLE,sigloss|sat,LEN  --at +CYCLE,commit,SETS  --at +CYCLE,freeze,GROUPS\n"
          "  --at +CYCLE,force,GROUPS,HOLD  --at +CYCLE,snapshot,SPACE  --at +CYCLE,reset-rx|reset-p\n"
          "A cycle or symbol written +N counts from the first cycle with m_rx_valid high.\n");
}

bool on_off(const std::string& text, bool* flag) {
  *flag = text == "on";
  return text == "on" || text == "off";
}

bool parse_when(const char* text, arx::When* when) {
  when->set = true;
  when->relative = text[0] == '+';
  char* end = nullptr;
  when->value = std::strtoll(text + (when->relative ? 1 : 0), &end, 10);
  return end && *end == '\0' && when->value >= 0;
}

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  size_t start = 0;
  while (true) {
    const size_t at = text.find(separator, start);
    parts.push_back(text.substr(start, at - start));
    if (at == std::string::npos) break;
    start = at + 1;
  }
  return parts;
}

double theory_ser(double snr_db) {
  return 0.75 * std::erfc(std::sqrt(std::pow(10.0, snr_db / 10.0) / 10.0));
}

double theory_snr(double ser) {
  double low = 0.0;
  double high = 40.0;
  for (int step = 0; step < 100; ++step) {
    const double middle = 0.5 * (low + high);
    if (theory_ser(middle) > ser) low = middle;
    else high = middle;
  }
  return 0.5 * (low + high);
}

const char* decision_source() {
  return arx::kDetector ? "decided by the sequence detector"
                        : "decided by the final slicer, the sequence detector is not in the design";
}

double grade_ser(const arx::Counters& count, int grade) {
  return count.grade_symbols[grade]
             ? double(count.grade_errors[grade]) / double(count.grade_symbols[grade])
             : 0.0;
}

void check_grades(arx::Link* link) {
  const arx::Counters& count = link->counters();
  printf("SER by reliability grade (m_rx_rel of every counted symbol, at least %lld errors to "
         "compare):\n",
         kGradeMinErrors);
  for (int grade = 0; grade < 4; ++grade) {
    const bool enough = count.grade_errors[grade] >= kGradeMinErrors;
    printf("  grade %d: %lld symbols, %lld errors, SER %.4e%s\n", grade, count.grade_symbols[grade],
           count.grade_errors[grade], grade_ser(count, grade),
           enough ? "" : " (too few errors to compare)");
  }

  int compared = 0;
  int broken = 0;
  for (int low = 0; low < 4; ++low) {
    if (count.grade_errors[low] < kGradeMinErrors) continue;
    ++compared;
    for (int high = low + 1; high < 4; ++high) {
      if (count.grade_errors[high] < kGradeMinErrors) continue;
      if (grade_ser(count, high) <= grade_ser(count, low)) continue;
      char text[200];
      snprintf(text, sizeof text, "grade %d has a higher SER than grade %d: %.4e against %.4e",
               high, low, grade_ser(count, high), grade_ser(count, low));
      link->fail(text);
      ++broken;
    }
  }
  if (compared < 2) {
    printf("grade order: not checked, fewer than two grades have enough errors\n");
    link->fail("the grade order was not checked, because fewer than two grades have " +
               std::to_string(kGradeMinErrors) + " errors");
  } else if (broken) {
    printf("grade order: broken, %d grades compared, %d out of order\n", compared, broken);
  } else {
    printf("grade order: met, %d grades compared\n", compared);
  }
}

void print_notes(const arx::Link& link) {
  for (const std::string& note : link.notes()) printf("note: %s\n", note.c_str());
}

int print_result(const arx::Link& link) {
  // checks of every RTL run that read signals the netlist lacks
  if (arx::kNetlist)
    for (const char* name : {"commit_spacing", "table_version", "status_commit"})
      printf("CHECK %s not run: netlist build\n", name);

  if (link.failures().empty()) {
    printf("RESULT PASS\n");
    return 0;
  }
  for (const std::string& failure : link.failures()) printf("FAIL: %s\n", failure.c_str());
  if (link.failures_dropped())
    printf("FAIL: %lld further failures not listed\n", link.failures_dropped());
  printf("RESULT FAIL\n");
  return 1;
}

uint32_t field(uint32_t value, uint32_t mask) {
  return (value & mask) >> __builtin_ctz(mask);
}

int signed_field(uint32_t value, uint32_t mask) {
  const uint32_t raw = field(value, mask);
  const uint32_t top = (mask >> __builtin_ctz(mask) >> 1) + 1;
  return raw >= top ? int(raw) - int(2 * top) : int(raw);
}

// bin b of a histogram holds samples 4b - 512 to 4b - 509
void print_eye(const arx::Status& status) {
  printf("eye histogram of the corrected word by final-slicer level, read through IND_DATA\n");
  printf("  level      count      mean     sigma    min    max\n");
  for (int level = 0; level < 4; ++level) {
    const auto& bins = status.eye[size_t(level)];
    long long count = 0;
    double sum = 0.0;
    double square = 0.0;
    int low = 1000;
    int high = -1000;
    for (size_t bin = 0; bin < bins.size(); ++bin) {
      if (!bins[bin]) continue;
      const double y = 4.0 * double(bin) - 512.0 + 1.5;
      count += bins[bin];
      sum += double(bins[bin]) * y;
      square += double(bins[bin]) * y * y;
      low = std::min(low, int(4 * bin) - 512);
      high = std::max(high, int(4 * bin) - 509);
    }
    if (!count) {
      printf("  %5d  %9d\n", level, 0);
      continue;
    }
    const double mean = sum / double(count);
    printf("  %5d  %9lld  %8.2f  %8.2f  %5d  %5d\n", level, count, mean,
           std::sqrt(std::max(0.0, square / double(count) - mean * mean)), low, high);
  }
  printf("  bins of 8 LSB, counts per decided level\n");
  printf("      from      to     level0     level1     level2     level3\n");
  for (size_t bin = 0; bin + 1 < status.eye[0].size(); bin += 2) {
    unsigned long long hits[4];
    unsigned long long total = 0;
    for (int level = 0; level < 4; ++level) {
      hits[level] = status.eye[size_t(level)][bin] + status.eye[size_t(level)][bin + 1];
      total += hits[level];
    }
    if (!total) continue;
    printf("  %7d %7d %10llu %10llu %10llu %10llu\n", int(4 * bin) - 512, int(4 * bin) - 505,
           hits[0], hits[1], hits[2], hits[3]);
  }
}

// the runs of the search agree with each other up to the ramp, because they share the seed, so
// the commit stays on the edge that the first run found and only the code moves
void place_wrap(arx::Options* options) {
  arx::Options trial = *options;
  trial.symbols = 0;
  trial.cycles = 0;
  trial.verbose = false;
  trial.phase_shift_len = kWrapRamp;
  long long edge = -1;
  double shift = 0.0;
  double target = 0.0;
  double slope = -64.0;
  double last_shift = 0.0;
  double last_middle = 0.0;
  for (int pass = 0; pass < kWrapPasses; ++pass) {
    trial.phase_shift = shift;
    trial.phase_shift_at = edge < 0 ? -1 : edge - kWrapLead;
    arx::Link link(trial);
    std::string error;
    if (!link.setup(&error)) {
      printf("wrap search: %s\n", error.c_str());
      return;
    }
    while (!link.locked() && link.now() < 3 * arx::kSpecLockBound) link.cycle();
    if (!link.locked()) {
      printf("wrap search: no lock in pass %d\n", pass);
      return;
    }
    if (edge < 0) {
      const long long from = link.now() + options->wrap_commit.value;
      while (link.now() < from + kWrapCommitWait && link.commit_edge_after(from) < 0)
        link.cycle();
      edge = link.commit_edge_after(from);
      if (edge < 0) {
        printf("wrap search: no commit within %lld cycles of cycle %lld\n", kWrapCommitWait,
               from);
        return;
      }
    }
    while (link.now() < edge + 1) link.cycle();
    if (link.commit_edge_after(edge - 1) != edge) {
      printf("wrap search: the commit moved away from edge %lld in pass %d\n", edge, pass);
      return;
    }

    const double before = double(link.unwrapped_code_at(edge - 1));
    const double after = double(link.unwrapped_code_at(edge));
    const double middle = 0.5 * (before + after);
    const bool hit = std::floor(before / 64.0) != std::floor(after / 64.0);
    printf("wrap search: pass %d, transmitter phase %+.4f UI, code %.0f to %.0f (unwrapped) at "
           "the commit edge %lld%s\n",
           pass, shift, before, after, edge, hit ? ", a wrap" : "");
    options->phase_shift = shift;
    options->phase_shift_at = trial.phase_shift_at;
    options->phase_shift_len = kWrapRamp;
    if (hit) return;

    // secant on the code midpoint, aimed between codes 64k - 1 and 64k, from a slope of one code
    // per 1/64 UI against the phase
    if (pass == 0) target = 64.0 * std::round((middle + 0.5) / 64.0) - 0.5;
    if (pass > 0 && shift != last_shift && middle != last_middle)
      slope = std::min(-16.0, std::max(-256.0, (middle - last_middle) / (shift - last_shift)));
    last_shift = shift;
    last_middle = middle;
    shift = std::min(1.0, std::max(-1.0, shift + (target - middle) / slope));
  }
  printf("wrap search: no pass put a wrap on the commit edge\n");
}

int run_link(arx::Options options) {
  if (options.wrap_commit.set) place_wrap(&options);
  arx::Link link(options);
  std::string error;
  if (!link.setup(&error)) {
    fprintf(stderr, "arx_sim: %s\n", error.c_str());
    return 2;
  }
  while (!link.done()) link.cycle();
  arx::Status status;
  if (link.locked()) link.read_status(&status);

  // rho of the last commit against the float model's figure or a preset's return
  if (options.expect_rho >= 0.0) {
    const double rho = field(status.rho, ARX_ST_RHO_RHO_MASK) / 128.0;
    char text[160];
    snprintf(text, sizeof text, "rho %.4f at the end, expected %.4f within %.4f", rho,
             options.expect_rho, options.rho_tolerance);
    if (!status.read || std::fabs(rho - options.expect_rho) > options.rho_tolerance)
      link.fail(text);
  }
  if (options.max_relocks >= 0) {
    const long long relocks = field(status.events, ARX_ST_EVENTS_RELOCKS_MASK);
    if (!status.read)
      link.fail("ST_EVENTS was not read at the end of the run, so the relock bound of " +
                std::to_string(options.max_relocks) + " was not checked");
    else if (relocks > options.max_relocks)
      link.fail("ST_EVENTS.RELOCKS reads " + std::to_string(relocks) + ", more than " +
                std::to_string(options.max_relocks));
  }
  link.finish();

  printf("build LANES=%d, channel %s, snr %s dB, ppm %g, seed %llu, %lld cycles run\n", kLanes,
         options.channel.c_str(),
         options.noise ? std::to_string(options.snr_db).c_str() : "off", options.ppm,
         (unsigned long long)options.seed, link.now());
  if (!link.locked()) {
    printf("lock cycle: none, m_rx_valid never rose\n");
    link.print_report();
    print_notes(link);
    return print_result(link);
  }
  printf("lock cycle: %lld (first cycle with m_rx_valid high, counted from %s)\n",
         link.lock_cycle(), link.gain_returns() ? "the gain return" : "rx_rst_n release");
  if (status.read)
    printf("ST_LINK at the end: stage %u, LINK_UP %u, FREQ_LOCK %u, CAL_DONE %u, PRBS_LOCK %u, "
           "PI_CODE %u, relocks %u, timeouts %u\n",
           field(status.link, ARX_ST_LINK_STATE_MASK), field(status.link, ARX_ST_LINK_LINK_UP_MASK),
           field(status.link, ARX_ST_LINK_FREQ_LOCK_MASK),
           field(status.link, ARX_ST_LINK_CAL_DONE_MASK),
           field(status.link, ARX_ST_LINK_PRBS_LOCK_MASK),
           field(status.link, ARX_ST_LINK_PI_CODE_MASK),
           field(status.events, ARX_ST_EVENTS_RELOCKS_MASK),
           field(status.events, ARX_ST_EVENTS_TIMEOUTS_MASK));
  const arx::Counters& count = link.counters();
  printf("slicer SER: %.4e (%lld errors in %lld symbols, final_dec against the line levels)\n",
         count.final_symbols ? double(count.final_errors) / double(count.final_symbols) : 0.0,
         count.final_errors, count.final_symbols);
  printf("tentative SER: %.4e (%lld errors in %lld symbols, slicer_dec against the line levels)\n",
         count.slicer_symbols ? double(count.slicer_errors) / double(count.slicer_symbols) : 0.0,
         count.slicer_errors, count.slicer_symbols);
  printf("detector SER: %.4e (%lld symbol errors in %lld symbols, m_rx_data against the "
         "transmitted prbs%d, %s)\n",
         count.symbols ? double(count.symbol_errors) / double(count.symbols) : 0.0,
         count.symbol_errors, count.symbols, options.pattern,
         decision_source());
  if (options.grade_ser) check_grades(&link);
  printf("delivered BER: %.4e (%lld bit errors in %lld bits)\n",
         count.bits ? double(count.bit_errors) / double(count.bits) : 0.0, count.bit_errors,
         count.bits);
  if (status.read && status.words_cycle >= 0 && link.valid_first() >= 0) {
    const long long span = status.words_cycle - link.valid_first() + 1;
    printf("bits delivered per cycle: %.3f (CNT_WORDS %u over the %lld cycles from data valid to "
           "the snapshot, %d bits each)\n",
           span > 0 ? 2.0 * kLanes * double(status.words) / double(span) : 0.0, status.words, span,
           2 * kLanes);
  } else {
    printf("bits delivered per cycle: not measured, CNT_WORDS %u matches no cycle of the run\n",
           status.words);
  }
  printf("phase wraps while valid: %lld\n", link.wraps());
  printf("excused words: %lld\n", link.excused_words());
  link.print_report();
  if (options.check_model)
    printf("model comparison: %lld words of ffe_y, retime_y, m_rx_data and m_rx_rel compared, "
           "%lld differ\n",
           link.model_words(), link.model_bad_words());
  if (arx::kObserveAdapt)
    printf("commits while valid: %lld, phase wraps on a commit edge: %lld\n", link.commits(),
           link.coincidences());
  printf("register writes: %lld COMMIT writes, %lld rounds in traffic, %lld sets committed alone, "
         "%lld data switches, %lld interrupts taken\n",
         link.commit_writes(), link.traffic_rounds(), link.field_rounds(), link.data_switches(),
         link.interrupts());
  if (status.read) {
    printf("final taps from ST_TAP n\n  c[-4..11] =");
    for (int tap = 0; tap < 16; ++tap)
      printf(" %d", signed_field(status.tap[tap], ARX_ST_TAP_VALUE_MASK));
    printf(" (LSB 1/256)\n  T[0..3] =");
    double power = 0.0;
    for (int level = 0; level < 4; ++level) {
      const int target = signed_field(status.level[level], ARX_ST_LEVEL_VALUE_MASK);
      power += target * target / 4.0;
      printf(" %d", target);
    }
    printf(", rho %u (LSB 1/128)\n", field(status.rho, ARX_ST_RHO_RHO_MASK));
    printf("counters: CNT_WORDS %u, CNT_PRBS_ERR %u, CNT_SAT %u, CNT_DISAGREE %u, "
           "CNT_PSEUDO_ERR %u, discarded windows %u adaptation and %u calibration\n",
           status.words, status.prbs_errors, status.saturated, status.disagree,
           status.pseudo_errors, field(status.discards, ARX_ST_DISCARDS_ADAPT_MASK),
           field(status.discards, ARX_ST_DISCARDS_CAL_MASK));
    const int shift =
        options.snr_window >= 0 ? options.snr_window : int(ARX_MON_CTRL_SNR_WINDOW_RST);
    if (status.snr_sum)
      printf("SNR at the decision point from SNR_SUM: %.2f dB (window of 2^%d samples)\n",
             10.0 * std::log10(power / (double(status.snr_sum) / std::ldexp(1.0, shift))), shift);
  } else {
    printf("final taps: not read, the run ended without the register readout\n");
  }
  printf("skew trims at the end (m_skew_trim, 1/512 UI):");
  for (int slice = 0; slice < 36; ++slice) printf(" %d", link.seen().trim[slice]);
  printf("\n");
  if (status.eye_read) print_eye(status);
  else if (options.eye != arx::EyeMode::kOff) printf("eye histogram: not read\n");
  print_notes(link);
  return print_result(link);
}

int run_sweep(arx::Options options, const std::string& spec, const std::string& out) {
  const std::vector<std::string> parts = split(spec.substr(4), ':');
  if (spec.compare(0, 4, "snr=") != 0 || parts.size() != 3) {
    fprintf(stderr, "arx_sim: --sweep takes snr=FIRST:LAST:STEP\n");
    return 2;
  }
  const double first = std::atof(parts[0].c_str());
  const double last = std::atof(parts[1].c_str());
  const double step = std::atof(parts[2].c_str());
  if (step <= 0.0 || last < first) {
    fprintf(stderr, "arx_sim: bad sweep range %s\n", spec.c_str());
    return 2;
  }
  const long long cap = options.symbols > 0 ? options.symbols : 4000000;
  const long long wanted = 400;
  options.symbols = 0;
  options.cycles = 0;
  options.snr_db = 32.0;
  options.eye = arx::EyeMode::kOff;

  arx::Link link(options);
  std::string error;
  if (!link.setup(&error)) {
    fprintf(stderr, "arx_sim: %s\n", error.c_str());
    return 2;
  }
  link.count_tag(-1);
  while (!link.locked() && link.failures().empty()) link.cycle();
  for (int settle = 0; settle < 500 && link.failures().empty(); ++settle) link.cycle();
  if (!link.failures().empty()) {
    print_notes(link);
    return print_result(link);
  }
  printf("sweep: one cold start at 32 dB, lock cycle %lld, then every point in turn on the "
         "same link; each point counts only words generated at its own SNR; ser is m_rx_data "
         "against the transmitted symbols, %s\n",
         link.lock_cycle(),
         decision_source());

  struct Point {
    double snr;
    arx::Counters count;
    bool used;
    bool run;
  };
  std::vector<Point> points;
  bool reachable = true;
  for (int index = 0; first + index * step <= last + 1e-9; ++index) {
    Point point{first + index * step, arx::Counters(), false, reachable};
    if (reachable) {
      link.set_snr(point.snr, index + 1);
      link.count_tag(index + 1);
      link.clear_counters();
      while (link.counters().symbol_errors < wanted && link.counters().symbols < cap &&
             link.failures().empty())
        link.cycle();
      point.count = link.counters();
      point.used = point.count.symbol_errors >= wanted;
      reachable = point.used;
    }
    points.push_back(point);
    if (!link.failures().empty()) break;
  }

  std::ofstream csv(out);
  if (!csv) {
    fprintf(stderr, "arx_sim: cannot write %s\n", out.c_str());
    return 2;
  }
  csv << "snr_db,symbols,errors,ser,slicer_symbols,slicer_errors,ser_slicer,tentative_errors,"
         "ser_tentative,ser_theory,status\n";
  printf("   snr_db     symbols  errors         ser     ser_slicer  ser_tentative  ser_theory"
         "  status\n");
  for (const Point& point : points) {
    const arx::Counters& count = point.count;
    const double ser = count.symbols ? double(count.symbol_errors) / double(count.symbols) : 0.0;
    const double slicer =
        count.final_symbols ? double(count.final_errors) / double(count.final_symbols) : 0.0;
    const double tentative =
        count.slicer_symbols ? double(count.slicer_errors) / double(count.slicer_symbols) : 0.0;
    const char* status = !point.run ? "not_run_below_reach"
                         : point.used ? "used"
                                      : "capped_not_used";
    char line[300];
    snprintf(line, sizeof line, "%.2f,%lld,%lld,%.6e,%lld,%lld,%.6e,%lld,%.6e,%.6e,%s",
             point.snr, count.symbols, count.symbol_errors, ser, count.final_symbols,
             count.final_errors, slicer, count.slicer_errors, tentative, theory_ser(point.snr),
             status);
    csv << line << "\n";
    printf("  %7.2f  %10lld  %6lld  %10.3e  %13.3e  %13.3e  %10.3e  %s\n", point.snr,
           count.symbols, count.symbol_errors, ser, slicer, tentative, theory_ser(point.snr),
           status);
  }
  printf("wrote %s (at least %lld errors per used point, cap %lld symbols per point)\n",
         out.c_str(), wanted, cap);

  // required snr at ser 2e-4, log-linear between the bracketing used points
  const double target = 2e-4;
  double required = NAN;
  for (size_t index = 0; index + 1 < points.size(); ++index) {
    const Point& low = points[index];
    const Point& high = points[index + 1];
    if (!low.used || !high.used) continue;
    const double ser_low = double(low.count.symbol_errors) / double(low.count.symbols);
    const double ser_high = double(high.count.symbol_errors) / double(high.count.symbols);
    if (ser_low >= target && ser_high <= target && ser_low > ser_high) {
      const double fraction =
          (std::log10(ser_low) - std::log10(target)) / (std::log10(ser_low) - std::log10(ser_high));
      required = low.snr + fraction * (high.snr - low.snr);
      break;
    }
  }
  const double theory = theory_snr(target);
  printf("theory: SER = 0.75 erfc(sqrt(SNR/10)), SNR at 2e-4 = %.3f dB\n", theory);
  int status = print_result(link);
  if (std::isnan(required)) {
    printf("required SNR at 2e-4: not bracketed by two used points\n");
    return 1;
  }
  const double distance = required - theory;
  const bool met = std::fabs(distance) <= 0.2;
  printf("required SNR at 2e-4: %.3f dB, %+.3f dB from theory, target within 0.2 dB: %s\n",
         required, distance, met ? "met" : "missed");
  return status ? status : met ? 0 : 1;
}

// --random draws the scenario from --seed, and its option line stands in for both
std::vector<std::string> expand_random(int argc, char** argv) {
  std::vector<std::string> args(argv + 1, argv + argc);
  bool random = false;
  uint64_t seed = 1;
  long long symbols = 0;
  std::vector<std::string> rest;
  for (size_t index = 0; index < args.size(); ++index) {
    const bool more = index + 1 < args.size();
    if (args[index] == "--random") {
      random = true;
    } else if (args[index] == "--seed" && more) {
      seed = std::strtoull(args[++index].c_str(), nullptr, 10);
      rest.push_back("--seed");
      rest.push_back(args[index]);
    } else if (args[index] == "--symbols" && more) {
      symbols = std::atoll(args[++index].c_str());
      rest.push_back("--symbols");
      rest.push_back(args[index]);
    } else {
      rest.push_back(args[index]);
    }
  }
  if (!random) return args;
  const std::string line = arx::draw_scenario(seed, symbols);
  printf("scenario: arx_sim %s\n", line.c_str());
  fflush(stdout);
  std::vector<std::string> drawn = split(line, ' ');
  for (size_t index = 0; index < rest.size(); ++index) {
    if ((rest[index] == "--seed" || rest[index] == "--symbols") && index + 1 < rest.size()) {
      ++index;
      continue;
    }
    drawn.push_back(rest[index]);
  }
  return drawn;
}

}  // namespace

int main(int argc, char** argv) {
  arx::Options options;
  std::string sweep;
  std::string out = "ser.csv";
  std::string cases;
  const std::vector<std::string> args = expand_random(argc, argv);
  const int count = int(args.size());
  for (int index = 0; index < count; ++index) {
    const std::string key = args[size_t(index)];
    if (key.compare(0, 11, "+verilator+") == 0) continue;
    auto value = [&]() -> const char* {
      if (index + 1 >= count) {
        fprintf(stderr, "arx_sim: %s needs a value\n", key.c_str());
        std::exit(2);
      }
      return args[size_t(++index)].c_str();
    };
    bool good = true;
    if (key == "--channel") {
      options.channel = value();
    } else if (key == "--cases") {
      cases = value();
    } else if (key == "--snr") {
      const std::string text = value();
      if (text == "off") options.noise = false;
      else options.snr_db = std::atof(text.c_str());
    } else if (key == "--ppm") {
      options.ppm = std::atof(value());
    } else if (key == "--sj") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.sj_uipp = std::atof(parts[0].c_str());
        options.sj_divider = std::atof(parts[1].c_str());
        good = options.sj_divider > 0.0;
      }
    } else if (key == "--rj") {
      options.rj_ui = std::atof(value());
    } else if (key == "--pattern") {
      const std::string text = value();
      options.pattern = text == "prbs7" ? 7 : text == "prbs15" ? 15 : text == "prbs31" ? 31 : 0;
      good = options.pattern != 0;
    } else if (key == "--precode") {
      good = on_off(value(), &options.precode);
    } else if (key == "--bit-swap") {
      good = on_off(value(), &options.bit_swap);
    } else if (key == "--det-enable") {
      good = on_off(value(), &options.det_enable);
    } else if (key == "--gain-step") {
      good = on_off(value(), &options.gain_step);
    } else if (key == "--eye") {
      const std::string text = value();
      good = text == "on" || text == "off" || text == "check";
      options.eye = text == "off" ? arx::EyeMode::kOff
                    : text == "check" ? arx::EyeMode::kCheck
                                      : arx::EyeMode::kPrint;
    } else if (key == "--prbs-check") {
      options.prbs_check = true;
    } else if (key == "--irq") {
      for (const std::string& name : split(value(), ',')) {
        if (name == "lock_loss") options.irq_enable |= ARX_INT_STATUS_LOCK_LOSS_MASK;
        else if (name == "saturation") options.irq_enable |= ARX_INT_STATUS_SATURATION_MASK;
        else if (name == "signal_loss") options.irq_enable |= ARX_INT_STATUS_SIGNAL_LOSS_MASK;
        else good = false;
      }
    } else if (key == "--sat-threshold") {
      options.sat_threshold = std::atoi(value());
      good = options.sat_threshold >= 0;
    } else if (key == "--reg-traffic") {
      good = parse_when(value(), &options.traffic);
    } else if (key == "--commit-fields") {
      good = parse_when(value(), &options.commit_fields);
    } else if (key == "--commit-data") {
      good = parse_when(value(), &options.commit_data);
    } else if (key == "--extra-commits") {
      options.extra_commits = std::atoll(value());
      good = options.extra_commits >= 0;
    } else if (key == "--reset-rx-commit") {
      good = parse_when(value(), &options.reset_rx_commit);
    } else if (key == "--reset-p-commit") {
      good = parse_when(value(), &options.reset_p_commit);
    } else if (key == "--snr-drop") {
      const auto parts = split(value(), ',');
      good = parts.size() == 3 && parse_when(parts[0].c_str(), &options.drop);
      if (good) {
        options.drop_len = std::atoll(parts[1].c_str());
        options.drop_snr = std::atof(parts[2].c_str());
        good = options.drop_len > 0;
      }
    } else if (key == "--force-rho") {
      const auto parts = split(value(), ',');
      good = parts.size() == 1 || (parts.size() == 2 && parts[1] == "hold");
      options.force_rho = std::atoi(parts[0].c_str());
      options.force_rho_hold = parts.size() == 2;
      good = good && options.force_rho >= 0 && options.force_rho < 128;
    } else if (key == "--adapt-freeze") {
      options.adapt_freeze = std::atoi(value());
      good = options.adapt_freeze >= 0 && options.adapt_freeze < 8;
    } else if (key == "--cal-freeze") {
      options.cal_freeze = std::atoi(value());
      good = options.cal_freeze >= 0 && options.cal_freeze < 4;
    } else if (key == "--post-window") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.post_window = true;
        options.post_min = std::atoi(parts[0].c_str());
        options.post_max = std::atoi(parts[1].c_str());
        good = options.post_min >= -512 && options.post_min <= 511 && options.post_max >= -512 &&
               options.post_max <= 511;
      }
    } else if (key == "--snr-window") {
      options.snr_window = std::atoi(value());
      good = options.snr_window >= 8 && options.snr_window <= 24;
    } else if (key == "--stage-min") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.adapt_min = std::atoll(parts[0].c_str());
        options.det_min = std::atoll(parts[1].c_str());
        good = options.adapt_min >= 0 && options.adapt_min <= 0xffff && options.det_min >= 0 &&
               options.det_min <= 0xffff;
      }
    } else if (key == "--lock-window") {
      options.lock_window = std::atoi(value());
      good = options.lock_window >= 0 && options.lock_window <= 15;
    } else if (key == "--blind-windows") {
      options.blind_windows = std::atoi(value());
      good = options.blind_windows >= 0 && options.blind_windows <= 255;
    } else if (key == "--slope-weights") {
      const auto parts = split(value(), ',');
      if (!arx::slope_wide(kLanes)) {
        fprintf(stderr, "arx_sim: --slope-weights sets registers that only the 200G build has\n");
        return 2;
      }
      good = parts.size() == arx::kSlopeWeights;
      for (size_t k = 0; good && k < parts.size(); ++k) {
        options.slope_weights[k] = std::atoi(parts[k].c_str());
        good = options.slope_weights[k] >= -128 && options.slope_weights[k] <= 127;
      }
      options.slope_weights_set = good;
    } else if (key == "--snr-check") {
      good = parse_when(value(), &options.snr_check) && options.snr_check.relative;
    } else if (key == "--force") {
      const auto parts = split(value(), ',');
      good = (parts.size() == 2 || parts.size() == 3) &&
             parse_when(parts[0].c_str(), &options.force) && options.force.relative;
      for (const std::string& group : split(good ? parts[1] : "", '+')) {
        if (group == "taps") options.force_groups |= 1;
        else if (group == "levels") options.force_groups |= 2;
        else if (group == "rho") options.force_groups |= 4;
        else good = false;
      }
      if (good && parts.size() == 3) options.force_hold = std::atoll(parts[2].c_str());
      good = good && options.force_hold > 0;
    } else if (key == "--cal-min") {
      options.cal_min = std::atoi(value());
      good = options.cal_min >= 0 && options.cal_min <= 0xffff;
    } else if (key == "--sigdet-min") {
      options.sigdet_min = std::atoi(value());
      good = options.sigdet_min >= 0 && options.sigdet_min <= 0xffff;
    } else if (key == "--cal-samples") {
      // samples of one slice in a window are 2^(WINDOW + 4) times the lanes per slice
      const std::string text = value();
      int window = 0;
      if (text != "min") {
        const long long samples = std::atoll(text.c_str());
        const long long base = 16LL * (kLanes / 36);
        good = samples >= base && samples % base == 0 && ((samples / base) & (samples / base - 1)) == 0;
        while (good && (base << window) < samples) ++window;
      }
      good = good && window <= 15;
      options.cal_window = window;
      options.cal_scaled = true;
    } else if (key == "--cal-window") {
      const auto parts = split(value(), ',');
      good = parts.size() == 1 || (parts.size() == 2 && parts[1] == "scaled");
      options.cal_window = std::atoi(parts[0].c_str());
      options.cal_scaled = parts.size() == 2;
      good = good && options.cal_window >= 0 && options.cal_window <= 15;
    } else if (key == "--cal-shifts") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.offset_shift = std::atoi(parts[0].c_str());
        options.gain_shift = std::atoi(parts[1].c_str());
        good = options.offset_shift >= 0 && options.offset_shift <= 31 &&
               options.gain_shift >= 0 && options.gain_shift <= 31;
      }
    } else if (key == "--adapt-timeout") {
      options.adapt_timeout = std::atoll(value());
      good = options.adapt_timeout >= 0 && options.adapt_timeout <= 0xffff;
    } else if (key == "--flock-window") {
      options.flock_window = std::atoi(value());
      good = options.flock_window >= 0 && options.flock_window <= 15;
    } else if (key == "--sigdet-after-commit") {
      options.sigdet_after_commit = true;
    } else if (key == "--idle-drift") {
      options.idle_drift = std::atof(value());
      good = options.idle_drift > 0.0;
    } else if (key == "--max-relocks") {
      options.max_relocks = std::atoll(value());
      good = options.max_relocks >= 0;
    } else if (key == "--plock-timeout") {
      good = parse_when(value(), &options.plock_timeout) && options.plock_timeout.relative;
    } else if (key == "--main-force") {
      const auto parts = split(value(), ',');
      good = parts.size() >= 1 && parts.size() <= 3 &&
             parse_when(parts[0].c_str(), &options.main_force) && options.main_force.relative;
      if (good && parts.size() >= 2) options.main_step = std::atoi(parts[1].c_str());
      if (good && parts.size() == 3) options.main_trials = std::atoi(parts[2].c_str());
      good = good && options.main_step != 0 && std::abs(options.main_step) <= 64 &&
             options.main_trials > 0;
    } else if (key == "--adc-skew-flip") {
      const auto parts = split(value(), ',');
      good = (parts.size() == 1 || parts.size() == 2) &&
             parse_when(parts[0].c_str(), &options.skew_flip) && options.skew_flip.relative;
      if (good && parts.size() == 2) options.skew_flip_period = std::atoll(parts[1].c_str());
      good = good && options.skew_flip_period >= 0;
    } else if (key == "--skew-interval") {
      options.skew_interval = std::atoi(value());
      good = options.skew_interval >= 0 && options.skew_interval <= 0xffff;
    } else if (key == "--cal-sat-max") {
      options.cal_sat_words = std::atof(value());
      good = options.cal_sat_words >= 0.0 && options.cal_sat_words * kLanes <= 0xffff;
    } else if (key == "--analog-gain") {
      options.analog_gain = std::atof(value());
      good = options.analog_gain > 0.0 && options.analog_gain <= 8.0;
    } else if (key == "--gain-return") {
      good = parse_when(value(), &options.gain_return) && !options.gain_return.relative &&
             options.gain_return.value > 0;
    } else if (key == "--clip-range") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2 || parts.size() == 3;
      if (good) {
        options.clip_low = std::atof(parts[0].c_str());
        options.clip_high = std::atof(parts[1].c_str());
        if (parts.size() == 3) options.peak_max = std::atof(parts[2].c_str());
        good = options.clip_low >= 0.0 && options.clip_high >= options.clip_low;
      }
    } else if (key == "--snr-step") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2 && parse_when(parts[0].c_str(), &options.snr_step) &&
             options.snr_step.relative;
      if (good) options.step_snr = std::atof(parts[1].c_str());
    } else if (key == "--gain-ramp") {
      const auto parts = split(value(), ',');
      good = parts.size() == 3 && parse_when(parts[0].c_str(), &options.gain_ramp) &&
             options.gain_ramp.relative;
      if (good) {
        options.gain_ramp_cycles = std::atoll(parts[1].c_str());
        options.gain_ramp_factor = std::atof(parts[2].c_str());
        good = options.gain_ramp_cycles > 0 && options.gain_ramp_factor > 0.0 &&
               options.analog_gain * options.gain_ramp_factor <= 8.0;
      }
    } else if (key == "--stage-trace") {
      options.stage_trace = true;
    } else if (key == "--max-stage-cycles") {
      const auto parts = split(value(), ',');
      const auto stages = split(parts[0], '-');
      arx::StageBound bound;
      good = parts.size() == 2 && stages.size() <= 2;
      if (good) {
        bound.first = std::atoi(stages.front().c_str());
        bound.last = std::atoi(stages.back().c_str());
        bound.cycles = std::atoll(parts[1].c_str());
        good = bound.first >= 0 && bound.first <= bound.last && bound.last <= arx::kStageValid &&
               bound.cycles > 0;
      }
      if (good) options.stage_bounds.push_back(bound);
    } else if (key == "--rails-check") {
      options.rails_check = true;
    } else if (key == "--expect-step-after-event") {
      options.step_after_event = true;
    } else if (key == "--cal-readback") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2 && parse_when(parts[0].c_str(), &options.readback[0]) &&
             parse_when(parts[1].c_str(), &options.readback[1]) && options.readback[0].relative &&
             options.readback[1].relative &&
             options.readback[1].value > options.readback[0].value;
    } else if (key == "--gain-write") {
      const auto parts = split(value(), ',');
      good = (parts.size() == 2 || parts.size() == 3) &&
             parse_when(parts[0].c_str(), &options.gain_write) && options.gain_write.relative;
      if (good) options.gain_write_value = std::atof(parts[1].c_str());
      if (good && parts.size() == 3) options.gain_write_ser = std::atof(parts[2].c_str());
      good = good && options.gain_write_value > 0.0 && options.gain_write_ser >= 0.0 &&
             options.gain_write_ser < 1.0;
    } else if (key == "--gain-series") {
      const auto parts = split(value(), ',');
      good = parts.size() == 3 && parse_when(parts[0].c_str(), &options.gain_series) &&
             options.gain_series.relative;
      if (good) {
        options.gain_series_count = std::atoi(parts[1].c_str());
        options.gain_series_gap = std::atoll(parts[2].c_str());
      }
      good = good && options.gain_series_count > 0 && options.gain_series_gap > 0;
    } else if (key == "--gain-refused") {
      good = parse_when(value(), &options.gain_refused) && options.gain_refused.relative;
    } else if (key == "--recentres") {
      options.min_recentres = std::atoll(value());
      good = options.min_recentres >= 0;
    } else if (key == "--blind-rho") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.blind_rho = std::atof(parts[0].c_str());
        options.blind_tolerance = std::atof(parts[1].c_str());
        good = options.blind_rho >= 0.0 && options.blind_tolerance >= 0.0;
      }
    } else if (key == "--expect-rho") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.expect_rho = std::atof(parts[0].c_str());
        options.rho_tolerance = std::atof(parts[1].c_str());
        good = options.expect_rho >= 0.0 && options.rho_tolerance >= 0.0;
      }
    } else if (key == "--symbols") {
      options.symbols = std::atoll(value());
    } else if (key == "--cycles") {
      options.cycles = std::atoll(value());
    } else if (key == "--seed") {
      options.seed = std::strtoull(value(), nullptr, 10);
    } else if (key == "--phase") {
      options.phase = std::atof(value());
    } else if (key == "--adc-offset") {
      options.adc_offset = std::atof(value());
    } else if (key == "--adc-skew") {
      options.adc_skew = std::atof(value());
    } else if (key == "--adc-gain") {
      options.adc_gain = std::atof(value());
    } else if (key == "--sigloss") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2 && parse_when(parts[0].c_str(), &options.sigloss);
      if (good) options.sigloss_len = std::atoll(parts[1].c_str());
    } else if (key == "--sat-burst") {
      const auto parts = split(value(), ',');
      good = (parts.size() == 2 || parts.size() == 4) &&
             parse_when(parts[0].c_str(), &options.sat_burst);
      if (good) options.sat_len = std::atoll(parts[1].c_str());
      if (good && parts.size() == 4) {
        options.sat_count = std::atoll(parts[2].c_str());
        options.sat_gap = std::atoll(parts[3].c_str());
      }
    } else if (key == "--sat-rail") {
      const std::string rail = value();
      options.sat_high = rail == "high";
      options.sat_low = rail == "low";
      good = rail == "high" || rail == "low" || rail == "both";
    } else if (key == "--inject-error") {
      good = parse_when(value(), &options.inject);
    } else if (key == "--idle-pattern") {
      const auto parts = split(value(), ',');
      good = (parts.size() == 2 || parts.size() == 3) &&
             parse_when(parts[0].c_str(), &options.idle);
      if (good) options.idle_len = std::atoll(parts[1].c_str());
      if (good && parts.size() == 3) options.idle_level = std::atoi(parts[2].c_str()) & 3;
    } else if (key == "--reset-rx") {
      good = parse_when(value(), &options.reset_rx);
    } else if (key == "--reset-p") {
      good = parse_when(value(), &options.reset_p);
    } else if (key == "--at") {
      arx::Stimulus stimulus;
      good = arx::parse_stimulus(value(), &stimulus);
      if (good) options.stimuli.push_back(stimulus);
    } else if (key == "--open-loop") {
      options.open_loop = true;
    } else if (key == "--trace") {
      options.verbose = true;
    } else if (key == "--loop-trace") {
      const auto parts = split(value(), ',');
      good = parts.size() == 2;
      if (good) {
        options.loop_trace_first = std::atoll(parts[0].c_str());
        options.loop_trace_last = std::atoll(parts[1].c_str());
        good = options.loop_trace_first >= 0 && options.loop_trace_last >= options.loop_trace_first;
      }
    } else if (key == "--check-model") {
      options.check_model = true;
    } else if (key == "--watchdog") {
      options.watchdog = std::atoll(value());
    } else if (key == "--expect-errors") {
      options.expect_errors = std::atoll(value());
    } else if (key == "--min-wraps") {
      options.min_wraps = std::atoll(value());
    } else if (key == "--adc-skew-pattern") {
      const std::string text = value();
      good = text == "random" || text == "alternate" || text == "split";
      options.skew_alternate = text == "alternate";
      options.skew_split = text == "split";
    } else if (key == "--expect-detector") {
      options.expect_detector = true;
    } else if (key == "--min-snapshots") {
      options.min_snapshots = std::atoll(value());
    } else if (key == "--min-commits") {
      options.min_commits = std::atoll(value());
    } else if (key == "--wrap-at-commit") {
      good = parse_when(value(), &options.wrap_commit) && options.wrap_commit.relative &&
             options.wrap_commit.value >= kWrapLead;
    } else if (key == "--freeze-check") {
      options.freeze = true;
      options.freeze_settle = std::atoll(value());
      good = options.freeze_settle >= 0;
    } else if (key == "--trim-converge") {
      options.trim_tolerance = std::atof(value());
      good = options.trim_tolerance >= 0.0;
    } else if (key == "--trim-centre") {
      options.trim_centre = true;
    } else if (key == "--count-from") {
      arx::When when;
      good = parse_when(value(), &when) && when.relative;
      options.count_from = when.value;
    } else if (key == "--grade-ser") {
      options.grade_ser = true;
    } else if (key == "--max-ser") {
      options.max_ser = std::atof(value());
      good = options.max_ser >= 0.0;
    } else if (key == "--sweep") {
      sweep = value();
    } else if (key == "--out") {
      out = value();
    } else if (key == "--help" || key == "-h") {
      usage();
      return 0;
    } else {
      good = false;
    }
    if (!good) {
      fprintf(stderr, "arx_sim: bad option %s\n", key.c_str());
      usage();
      return 2;
    }
  }
  options.case_dir = arx::find_case_dir(cases, argv[0]);
  if (options.watchdog <= 0) options.watchdog = 100000;
  if (options.symbols <= 0 && options.cycles <= 0 && sweep.empty())
    options.symbols = 1000LL * kLanes;
  if (options.cycles <= 0 && sweep.empty())
    options.cycles = 3LL * arx::kSpecLockBound + 2 * options.symbols / kLanes + options.watchdog;

  options.argc = argc;
  options.argv = argv;
  if (!sweep.empty()) return run_sweep(options, sweep, out);
  return run_link(options);
}
