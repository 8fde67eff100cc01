# argali-rx

argali-rx is the line-side receiver DSP of an 800G optical module: a 106.25 Gb/s PAM4 receiver at
53.125 GBd that takes 144 ADC samples per rx_clk cycle (368.9 MHz) and delivers 288 bits per cycle,
with a 53.125 Gb/s small build at 72 samples per cycle. It is written in Verilog-2005 and verified
with a C++ Verilator testbench, a bit-exact C++ model and a NumPy/SciPy floating-point model.

```
 s_adc_data --> ingress --> ffe --+--------------------> retime --+--> slicer --+--> mlse --> decode --> m_rx_data
                  ^          ^    |                        ^      |   (final)   |                       m_rx_rel
                  |          |    +--> slicer ---+---------+      +-------------+                       m_rx_valid
                tical      adapt     (tentative) |         | TED
                  |          |                   +--> cdr -+--> m_pi_code
                  |          +--> table stage (targets, rho, two banks) --> slicers, retime, mlse
                  +--> m_skew_trim
 sig_det --> sync --> seq (stage enables, link_up) --> every loop
 m_rx_data, retime, slicer --> mon (PRBS, histograms, counters)
 APB4 (pclk) <--> csr (shadow sets, snapshots, indirect reads) --> settings of every unit     irq
```

## Features

| feature | state |
|---|---|
| per-slice offset and gain correction with saturation flags and count (arx_ingress) | built |
| background offset, gain and skew calibration with a peak-based common gain, gain writes and a background gain step (arx_tical) | built |
| 16-tap FFE with shared Booth recoding and double-buffered coefficients (arx_ffe) | built |
| targets, rho, expected values and signal scale in two banks that switch at one word (arx_table) | built |
| slicer with adaptive targets and speculative one-tap feedback (arx_slicer) | built |
| 4-state sliding-block Viterbi detector with reliability from the ACS margin and a one-sided branch metric at clipped samples (arx_mlse) | built |
| Mueller-Muller clock recovery with PI loop filter, slew limit, frequency detector and frequency lock (arx_cdr) | built |
| feed-forward timing correction of each word (arx_retime) | built |
| sign-sign LMS of taps, targets and rho with presets and freeze windows (arx_adapt) | built |
| precoder inverse, Gray decode and bit order (arx_decode) | built |
| bring-up sequencer with timeouts, lock monitor, relock and signal-loss handling (arx_seq) | built |
| PRBS7/15/31 checkers, histograms, SNR, pseudo-error, disagreement and saturation counts (arx_mon) | built |
| APB4 register file with shadow sets, snapshots, indirect reads, interrupts and per-domain resets (arx_csr) | built |
| C register header `sw/arx_rx_regs.h`, generated from `sw/regmap.tsv` by `sw/gen_regs.py` | built |
| 200G build of 288 lanes (`BUILD=200g`): slew limit, resets and lane draws for 288 lanes, timing correction with a programmed seven-weight slope (`RETIME_SLOPE0`, `RETIME_SLOPE1`) | built, jitter target missed on the strong-postcursor channel |

The known-issues list (`doc/known_issues.rst`) has every missing feature, failing test and missed
target.

## Measured results

SER is that of the delivered data (`m_rx_data`, decided by the sequence detector) against the
transmitted symbols. Each row names the revision it was measured on. Revision 61e3a77 is the
release. Revision b9495cd differs from it by the fixes of the register-file reset handshake, the
restart and blind gates of the sequencer, the gain of the last four ingress lanes at a gain write,
the main-tap feed of adaptation and the clock loop's hold. The present RTL (revision b370b74) adds
the window and shift factors of the calibration's settling limit, lock-monitor thresholds at the
signal scale of each word's own bank, and restarts of the clock loop's held rate in tracking with a
wait for the hold before data valid. On it 13 of the 134 small-build cases of revision 9e3126f log a
different figure (an error, a rail count, a target or a trim), and one reaches data valid 516 cycles
later. The reliability grades (b9495cd) and the SNR sweeps (61e3a77) were not repeated on it (known
issues). The build document gives the figures behind each row (Top-level measurements, SER,
Reliability grades and Continuous integration).

| target | required | measured | make target | revision |
|---|---|---|---|---|
| SNR at SER 2e-4, flat channel, small build | within 0.2 dB of theory, 18.225 dB | 18.345 dB | `make sweep BUILD=small` | 61e3a77 |
| SNR at SER 2e-4, flat channel, large build | within 0.2 dB of theory, 18.225 dB | 18.297 dB | `make sweep BUILD=large` | 61e3a77 |
| SNR at SER 2e-4, optical channel, small build | within 0.3 dB of the float model, 18.710 dB | 18.915 dB | `make sweep BUILD=small CHANNEL=optical` | 61e3a77 |
| SNR at SER 2e-4, optical channel, large build | within 0.3 dB of the float model, 18.692 dB | 18.818 dB | `make sweep BUILD=large CHANNEL=optical` | 61e3a77 |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm against no jitter, worst of the flat, optical and strong-postcursor channels, small build | at most 2 | 1.15 | `make jitter BUILD=small` and its `--channel` runs | b370b74 |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm against no jitter, worst of the flat, optical and strong-postcursor channels, large build | at most 2 | 1.15 | `make jitter BUILD=large` and its `--channel` runs | b370b74 |
| cold start to data valid, worst case, small build | within 60,000 cycles | 34,022 cycles | `make test BUILD=small` (`cold_*`, `flock_tone_*`, `jitter_*`) | b370b74 |
| cold start to data valid, worst case, large build | within 60,000 cycles | 31,095 cycles | `make test BUILD=large` (`cold_*`, `flock_tone_*`, `jitter_*`) | b370b74 |
| cold start to data valid with calibration windows of 512 samples of a slice down to the shortest window, every build | within 60,000 cycles, no calibration timeout | 20,853 cycles at the latest, no timeout | `make test` (`cal_window_*`) in each build | b370b74 |
| cold start to data valid with `CAL_GAIN.OFFSET_SHIFT` or `GAIN_SHIFT` 0, every build | within 60,000 cycles, no calibration timeout | 22,318 cycles at the latest, no timeout | `make test` (`cal_offset_shift_zero_*`, `cal_gain_shift_zero_*`) in each build | b370b74 |
| a gain of 0.25 written 1,050 cycles after data valid, short stages, every build | data valid kept, no gap, loss, duplicate or relock | met in every start | `make test` (`lock_gain_write_*`) in each build | b370b74 |
| phase drift over a 400-word single-level run 320 cycles after data valid, after a late frequency pull-in, strong-postcursor channel, worst build | within 0.1 UI | 0.024 UI | `make test` (`cdr_hold_pullin_plus_*`) in each build | b370b74 |
| delivered words in error around a 50-word saturation burst after a late frequency pull-in, every build | none outside words b - 2 to e + 3 | none | `make test` (`cdr_hold_pullin_burst_*`) in each build | b370b74 |
| bits per cycle from data valid on, no gap, loss or duplicate, small build | 144 | met | `make test BUILD=small` (`prbs_wraps`, `commit_*`) | b370b74 |
| bits per cycle from data valid on, no gap, loss or duplicate, large build | 288 | met | `make test BUILD=large` (`prbs_wraps`, `commit_*`) | b370b74 |
| directed and random top-level cases, small build | every case passes | 153 of 153 | `make test BUILD=small` | 5965a50 |
| directed and random top-level cases, large build | every case passes | 145 of 145 | `make test BUILD=large` | 5965a50 |
| equalizer, corrected word, detector output, reliability and decoded bits against the bit-exact model | exact | exact | `make test` (`model_match`, `commit_traffic`, unit testbenches) | b370b74 |
| sliding-block decisions against a full-length Viterbi, 10 million symbols per case | under 1e-5 | 0 | `make invariant` | 61e3a77 |
| phase drift over a 60,000-cycle single-level run, flat channel, +150 ppm, worst build | clock loop holds, no error | 0.0313 UI | `make test-top-long` (`single_level_long`) | b370b74 |
| register writes, commits, forces and resets of either domain in traffic | no gap, loss or duplicate | met in both builds | `make test` (`reg_traffic`, `commit_fields`, `commit_data_fields`, `force_*_traffic`, `reset_*`) | b370b74 |
| the block's PRBS error count against the harness count | equal | equal | `make test` (`prbs_noise`) | b370b74 |
| samples at the 8-bit rails, ingress output against the ADC, optical channel | no higher | none at the ingress in both builds | `make test` (`rails_optical`) | b370b74 |
| samples at the rails at half the analog gain, from 10,240 cycles after a fall of the SNR or a rise of the gain | no higher | none in both builds, with a gain step after the fall | `make test` (`rails_optical_half_low_snr`, `rails_optical_ramp`) | b370b74 |
| a gain of 1.25 written in traffic (`CAL_SCALE.FACTOR` 320, `COMMAND.GAIN_WRITE`) | exact, no error, gap or slip | met in both builds | `make test` (`cal_gain_write`, `cal_gain_refused`) | b370b74 |
| monitor counters in a snapshot against the testbench's counts | exact | exact in both builds | `make test` (`snapshot_counts`) | b370b74 |
| line coverage of the RTL, small build | 90 percent | 99.7 percent | `make coverage` | 5965a50 |
| branch coverage of the RTL, small build | 90 percent | 99.3 percent | `make coverage` | 5965a50 |
| cover points of the verification plan | every cover point | 40 of 40 | `make coverage` | 5965a50 |
| SER per reliability grade (`m_rx_rel`), flat channel at 16.0 dB and optical at 16.5 dB, nominal gain and after a gain write of 1.25 | a higher grade never has a higher SER | met in both builds | `make grades` | b9495cd |

## Synthesis

| unit of arx_top, large build, slow corner (ASAP7 WC, 2,711 ps) | cells | worst setup slack, ps | make target |
|---|---|---|---|
| arx_top, whole block, hierarchical timing | 3,193,595 | +322 | `make synth` |
| u_adapt (arx_adapt) | 38,344 | +933 | `make synth` |
| u_cdr (arx_cdr) | 53,443 | +322 | `make synth` |
| u_csr.u_apb (arx_csr_apb) | 12,760 | +7,445 | `make synth` |
| u_csr.u_rx (arx_csr_rx) | 11,690 | +2,047 | `make synth` |
| u_decode (arx_decode) | 3,171 | +2,211 | `make synth` |
| u_ffe (arx_ffe) | 625,778 | +1,321 | `make synth` |
| u_ingress (arx_ingress) | 137,961 | +1,064 | `make synth` |
| u_mlse (arx_mlse) | 1,687,673 | +961 | `make synth` |
| u_mon (arx_mon) | 20,927 | +1,465 | `make synth` |
| u_retime (arx_retime) | 67,912 | +1,156 | `make synth` |
| u_seq (arx_seq) | 6,111 | +1,062 | `make synth` |
| u_slicer (arx_slicer) | 170,696 | +852 | `make synth` |
| u_slicer_final (arx_slicer) | 170,696 | +852 | `make synth` |
| u_table (arx_table) | 9,600 | +1,398 | `make synth` |
| u_tical (arx_tical) | 176,566 | +610 | `make synth` |

Every row comes from one run of `make synth` on revision b370b74, the present RTL. The worst path,
+322 ps, runs from the sequencer's stage register into the rate estimate of the clock loop. The
crossings between pclk and rx_clk are bounded (build document, Synthesis), and the worst of them,
from the command payload of the register file to the calibration's match limit, has +710 ps against
its bound of 2,711 ps.
`make synth` checks setup only, and times every
repeated block alone against its timing model at the top. The slack of a unit is the worse of its
paths at the top and inside its repeated blocks. `u_ffe` counts its 16 lane groups and its word
module, and `u_tical` its 36 slices, its common logic and its skew estimator. No model pin is over
the slew limit and no driver over its capacitance limit, except on the reset nets, which are left to
layout (known issues). The build document (Synthesis) gives the method, the run's conditions and
the figures of earlier runs. The 36-lane netlist of revision b370b74 (`make gate-synth`) passed
`make gate-reset` with every control output known after reset and `make gate-sim` with data valid
at cycle 21,365 and no error (build document, Gate-level runs).

## Layout

The table gives the layout of the small build, unit by unit. A unit is laid out whole (72 lanes)
unless the size column says otherwise. Slack is in ps at the slow (WC) and fast (BC) corners, with
2,711 ps on `clk`. The revision column gives the RTL and flow settings of each row. The RTL of every
unit in the table is that of the release, except `arx_seq`, `arx_csr`, `arx_cdr`, `arx_adapt`,
`arx_ingress`, `arx_tical_slice` and `arx_tical_common`, whose rows are of the present RTL (`arx_adapt`
differs from it by a comment), and `arx_mlse`, whose row is of the RTL before the clip flags (known
issues). No ECO or metal patch was used, so the tree holds no ECO scripts.

| unit | size | cells | area, um2 | setup WC | hold WC | setup BC | hold BC | routed, DRC | revision | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| arx_seq | whole | 6,359 | 824.9 | +730.8 | +37.4 | +1,205.0 | +52.0 | every net, 0 | fcb5759 | `make pnr-arx_seq` |
| arx_decode | whole | 2,104 | 282.3 | +1,762.6 | +9.6 | +1,939.4 | +68.4 | every net, 0 | fb03068, corner step of 60fa3a2 | `make pnr-arx_decode` |
| arx_ingress | `LANES 4` | 4,775 | 541.7 | +775.2 | +46.7 | +1,505.2 | +49.5 | every net, 0 | 3161d89 | `make pnr-arx_ingress` |
| arx_slicer | `LANES 8` | 8,588 | 995.7 | +1,073.5 | +38.1 | +1,617.1 | +43.9 | every net, 0 | dd572d0 | `make pnr-arx_slicer` |
| arx_table | whole | 9,854 | 1,306.8 | +1,056.7 | +60.4 | +1,908.3 | +55.7 | every net, 0 | 94be129 | `make pnr-arx_table` |
| arx_mon | whole | 14,496 | 3,180.9 | +1,203.3 | +46.8 | +1,813.8 | +17.3 | every net, 0 | 3fd2891 | `make pnr-arx_mon` |
| arx_adapt | whole | 23,907 | 2,956.8 | +657.6 | +32.1 | +1,250.3 | +33.7 | every net, 0 | 48bde0e | `make pnr-arx_adapt` |
| arx_csr | whole | 18,530 | 2,517.9 | +845.8 | +31.8 | +1,197.3 | +34.9 | every net, 0 | e509dd0 | `make pnr-arx_csr` |
| arx_cdr | whole | 33,548 | 4,016.0 | +164.9 | +58.3 | +1,210.3 | +45.4 | every net, 0 | b370b74 | `make pnr-arx_cdr` |
| arx_retime | `LANES 8` | 22,459 | 2,882.3 | +880.2 | +28.7 | +1,586.1 | +22.4 | every net, 0 | 5e249d8 | `make pnr-arx_retime` |
| arx_tical_slice | `PER_SLICE 2 PER_LOG 1 TAIL 1` | 3,459 | 441.5 | +909.7 | +28.1 | +1,264.2 | +51.4 | every net, 0 | 390603d | `make pnr-arx_tical_slice` |
| arx_tical_common | `LANES 72 PER_LOG 1` | 11,870 | 1,606.0 | +461.1 | +29.0 | +1,356.2 | +25.4 | every net, 0 | 390603d | `make pnr-arx_tical_common` |
| arx_tical_skew | whole | 24,934 | 3,719.1 | +1,115.0 | +50.7 | +1,698.4 | +38.9 | every net, 0 | 5e249d8 | `make pnr-arx_tical_skew` |
| arx_ffe_group | `GROUP_LANES 3` | 12,976 | 1,841.7 | +1,260.0 | +19.9 | +1,740.7 | +69.2 | every net, 0 | d45b5f9, corner step of 60fa3a2 | `make pnr-arx_ffe_group` |
| arx_ffe_word | `LANES 72 GROUP_LANES 9` | 3,749 | 513.4 | +1,375.2 | +19.4 | +1,799.1 | +37.4 | every net, 0 | c3b962a | `make pnr-arx_ffe_word` |
| arx_mlse | `LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1` | 34,254 | 4,438.6 | +713.0 | +54.4 | +1,516.6 | +23.2 | every net, 0 | 45d2275, RTL before the clip flags | `make pnr-arx_mlse` |

Every unit has passed its own target and `make pnr-check`, up to three units at a time and not in
one `make pnr` call (known issues). The equalizer is laid out through its lane group and its word
module, and the calibration through its repeated slice, its common logic and its skew estimator,
which together hold all of their logic.

## Release 1.0

Release 1.0 is the RTL, testbench and scripts of revision 61e3a77. Revision 5e249d8 holds the same
RTL, harness and models, and 61e3a77 adds the coverage data of the adaptation and monitor
testbenches. Later revisions add the 200G build, which leaves the logic of the small and large builds
unchanged (200G build, below). The table lists what was run for the release.

| run | revision | result |
|---|---|---|
| `bash .ci/run` in a clean clone with an empty `HOME`: lint, `make test` of both builds, elab, formal and model checks | 5e249d8 | passed; its coverage step stopped because the two new testbenches wrote no coverage data |
| `make coverage` and `make mutants` in the same clone | 61e3a77 | 100.0 percent of lines, 99.3 percent of branches, 40 of 40 cover points; 34 of 35 mutants killed, M22 waived as equivalent |
| `make synth`, large build, hierarchical timing at the slow corner | 5e249d8 | worst setup slack +476 ps, no slew or capacitance miss outside the reset nets |
| `make pnr-<unit>` and `make pnr-check` for every unit of `make pnr` | table above | every net routed, no DRC violation and positive slack at both corners in every row; the row of `arx_mlse` is of the RTL before the clip flags |
| `make gate-synth`, `make gate-reset` and `make gate-sim` at 36 lanes | 5e249d8 | every control output known after reset, data valid at cycle 25,461 with no error |
| `make sweep`, `make jitter`, `make grades` and `make test-top-long` in both builds | 61e3a77 | targets met |
| `make test-random-long` in both builds | 61e3a77 | 48 of 48 seeds in each build |
| `make invariant` and `make formal-equiv` | 61e3a77 | no disagreement in 10 million symbols per case; M38 and M44 proved equivalent |

Not run for the release: one `make pnr` call over every unit (each unit was routed on its own, and
in sequence they take about ten hours on this host), `bash .ci/run` pinned to two cores (86 minutes
on revision 685ce77), gate-level runs at 72 or 144 lanes (beyond the host's memory) and the
144-lane detector testbench (outside CI). The CI run of revision 5e249d8 shared the host with the
layouts and the synthesis and gives no CI time. The layout of `arx_mlse` on the release RTL did not finish (known issues). The known-issues list names every miss, and none
of its items is a corruption of delivered data or a hang.

## 200G build

`BUILD=200g` selects a third build of the same RTL: 288 lanes at 106.25 GBd, 576 bits per cycle and
16 decoders, with rx_clk unchanged. What only the 200G build needs takes its present value at 72 and
144 lanes: the phase-code slew limit (8 codes per cycle at 288 lanes, 4 below), the monitor's 16-bit
lane draw, the 200G resets of the register map and the timing correction's slope, which takes seven
programmed weights over the decisions at offsets -3 to +3 and one more cycle of latency at 288 lanes.
Every unit changed for the build was proved equivalent to the earlier RTL at 72 and 144 lanes with
Yosys's equivalence flow or eqy (build document, 200G build). The top-level rows are of a simulator
of the present RTL (revision b370b74). The sweeps, jitter runs and synthesis are of earlier RTL, before the
fixes of the register file, the sequencer, the gain write, adaptation's main-tap feed, the clock
loop's hold and the settling limit, and before the per-word thresholds of the lock monitor and the
restarts of the held rate in tracking (known issues).

| target | required | measured | make target | revision |
|---|---|---|---|---|
| SNR at SER 2e-4, flat channel | within 0.2 dB of theory, 18.225 dB | 18.317 dB | `make sweep BUILD=200g`, 17.5 to 19.5 dB | 25453a6 |
| SNR at SER 2e-4, optical channel | within 0.3 dB of the float model, 18.737 dB | 18.907 dB | `make sweep BUILD=200g CHANNEL=optical`, 17.5 to 19.5 dB | 25453a6 |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm against no jitter, flat, optical and strong postcursor | at most 2 | 1.49, 1.57 and 2.42 (missed) | `make jitter BUILD=200g` and its `--channel` runs | 25453a6 |
| cold start to data valid, worst case | within 60,000 cycles | 58,083 cycles | `make test BUILD=200g` (`cold_*`, `flock_tone_*`, `jitter_*`) | b370b74 |
| bits per cycle from data valid on, no gap, loss or duplicate | 576 | met | `make test BUILD=200g` (`prbs_wraps`, `commit_*`) | b370b74 |
| directed and random top-level cases | every case passes | 94 of 94 | `make test BUILD=200g` | b370b74 |
| unit testbenches at 288 lanes, the retime testbench included | every run passes | 18 of 18 | `make test-unit BUILD=200g` | 9e3126f |
| whole-block synthesis at the slow corner | no negative slack | +527 ps, 6,104,974 cells | `make synth BUILD=200g` | cf0d3e4 |
| `.ci/run` on two cores | under 100 minutes | 85 minutes | `bash .ci/run` under `taskset -c 0,1` | cf0d3e4 |

The synthesis ran before the seven-weight slope. The new `arx_retime` alone at 288 lanes has 318,369
cells and +846.9 ps of setup slack, against 115,507 cells in the whole-block run (build document,
200G timing).

| unit of arx_top, 200G build, slow corner (ASAP7 WC, 2,711 ps) | cells | worst setup slack, ps |
|---|---|---|
| arx_top, whole block, hierarchical timing | 6,104,974 | +527 |
| u_adapt (arx_adapt) | 48,594 | +1,075 |
| u_cdr (arx_cdr) | 66,828 | +527 |
| u_csr.u_apb (arx_csr_apb) | 12,636 | +7,474 |
| u_csr.u_rx (arx_csr_rx) | 11,924 | +2,101 |
| u_decode (arx_decode) | 5,927 | +2,285 |
| u_ffe (arx_ffe) | 1,247,328 | +1,339 |
| u_ingress (arx_ingress) | 267,198 | +972 |
| u_mlse (arx_mlse) | 3,343,773 | +971 |
| u_mon (arx_mon) | 38,972 | +1,369 |
| u_retime (arx_retime), two-neighbour form | 115,507 | +1,230 |
| u_seq (arx_seq) | 5,163 | +1,295 |
| u_slicer (arx_slicer) | 360,336 | +673 |
| u_slicer_final (arx_slicer) | 360,336 | +673 |
| u_table (arx_table) | 9,494 | +1,379 |
| u_tical (arx_tical) | 210,691 | +577 |

## Running

CI runs `bash .ci/run`, which installs what it needs, compiles the simulators and testbenches of both
builds beside lint (`make test-build-all`) and then runs the test command:

```
jobs=$(nproc)
make -j"$jobs" lint && make -j"$jobs" test BUILD=small && make -j"$jobs" test BUILD=large \
  && make -j"$jobs" test-unit BUILD=200g \
  && start_coverage_build && make -j"$jobs" elab && make formal && make model-checks \
  && make -j"$jobs" coverage && make mutants MUTANT_JOBS="$jobs"
```

`bash .ci/run` of revision 5965a50 passed every step in 50 minutes on the eight cores of the host,
beside the 200G suite, `make synth` and gate-level runs (32 minutes on an idle host for revision
9e3126f). Pinned to two cores that no other job
used, the run of revision cf0d3e4 took 85 minutes (build document, Continuous integration).

`make test BUILD=200g` builds the 288-lane simulator and runs the 200G suite outside CI.
`build/200g/arx_sim --slope-weights w-3,...,w+3` sets the slope weights of the 200G build.

The simulator built by `make test` runs one link from cold start:

```
./build/large/arx_sim --channel optical --snr 18.5 --ppm 150 --sj 0.2,20000 --pattern prbs31 --precode off --symbols 4000000 --seed 7
./build/small/arx_sim --sweep snr=15:22:0.5 --channel flat --out ser.csv
python3 model/arx_float.py --sweep snr=15:22:0.5 --channel optical
```

`arx_sim` sets the block up through APB with the register header, as firmware would, and reads the
lock state, counters, taps and eye histogram back. `--precode on` sets `CTRL.PRECODE`.
`arx_sim --random --seed N` draws a link and its events in traffic from the seed and prints the
option line that repeats it.

| target | action |
|---|---|
| `make sweep`, `make jitter`, `make grades` | SER curve, jitter ratio and SER per reliability grade |
| `make test-top-long`, `make test-random-long` | top-level cases too long for CI |
| `make invariant`, `make formal-equiv` | detector invariant at 10 million symbols, equivalence of mutants M38 and M44 |
| `make float-sweep CHANNEL=<channel>`, `make jitter-study` | floating-point model |
| `make coverage` | line, branch and cover-point coverage |
| `make synth` (`BUILD=200g` for the 200G build), `make synth-unit UNIT=<unit> UNIT_LANES=<n>`, `make synth-arcs`, `make synth-compare` | synthesis and timing, of the large build unless `BUILD` is given |
| `make pnr-<unit>`, `make pnr-check` | layout of one unit of the small build and the check of its reports |
| `make gate-synth`, `make gate-sim`, `make gate-sim-rtl`, `make gate-reset`, `make gate-reset-logic`, `make gate-reset-yosys` | gate-level runs at 36 lanes |

Layout and the gate-level runs are not part of CI. On revision 5e249d8, whose RTL is that of the
release, `make gate-sim` (a cold start of the 36-lane netlist to data valid with the PRBS checked)
and `make gate-reset` (the netlist from unknown state in Icarus, every control output known after
reset) passed (build document, Gate-level runs). Tools: Verilator
5.052, slang, Yosys with read_slang, SymbiYosys with Yices, Python 3 with NumPy and SciPy, and
OpenROAD-flow-scripts with the ASAP7 platform for synthesis and layout.

## Folders

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/arx_rx.f` and `rtl/arx_sva.f` file lists, bound checkers in `rtl/sva/` |
| `dv/` | testbench harness with the random scenario drawer, bit-exact model, unit testbenches, gate-level runs in `dv/gate/`, mutant table, test cases in `dv/tests/cases/` |
| `formal/` | proofs of the detector's add-compare-select step, the sequencer's stage order and progress, and the register file's commit |
| `model/` | floating-point model |
| `doc/` | specification (`interface.rst`), microarchitecture, float model, verification plan, design review, build, known issues |
| `syn/` | elaboration script, synthesis configuration, constraints, hierarchical timing and report scripts, layout configuration and check in `syn/pnr/` |
| `sw/` | register table, its generator and the generated C header |
| `scripts/` | mutant draw and run scripts |
