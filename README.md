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
| 4-state sliding-block Viterbi detector with reliability from the ACS margin (arx_mlse) | built |
| Mueller-Muller clock recovery with PI loop filter, slew limit, frequency detector and frequency lock (arx_cdr) | built |
| feed-forward timing correction of each word (arx_retime) | built |
| sign-sign LMS of taps, targets and rho with presets and freeze windows (arx_adapt) | built |
| precoder inverse, Gray decode and bit order (arx_decode) | built |
| bring-up sequencer with timeouts, lock monitor, relock and signal-loss handling (arx_seq) | built |
| PRBS7/15/31 checkers, histograms, SNR, pseudo-error, disagreement and saturation counts (arx_mon) | built |
| APB4 register file with shadow sets, snapshots, indirect reads, interrupts and per-domain resets (arx_csr) | built |
| C register header `sw/arx_rx_regs.h`, generated from `sw/regmap.tsv` by `sw/gen_regs.py` | built |

The known-issues list (`doc/known_issues.rst`) has every missing feature, failing test and missed
target.

## Measured results

SER is that of the delivered data (`m_rx_data`, decided by the sequence detector) against the
transmitted symbols. Since revisions 94be129 and f8df556 the RTL has changed in the tap load of the
adaptation, now in registered copies that equal the old load in every cycle (asserted in every run),
in three restructures that move the equalizer's word logic, the register file's shadow table and the
calibration's own logic into files of their own with every output unchanged, and in the reset of
`CDR_FREQ.FLOCK_THR`, which is 256 in the large build (was 128) and unchanged in the small build. That
reset acts in frequency acquisition only. `make test` passed every case of both builds on revision
4131317, except one large-build case known to fail, and that revision is the one given for the rows
checked by its cases that have no figure of their own. The build document gives the figures behind
each row (Top-level measurements, Reliability grades and Continuous integration).

| target | required | measured | make target | revision |
|---|---|---|---|---|
| SNR at SER 2e-4, flat channel, small build | within 0.2 dB of theory, 18.225 dB | 18.370 dB | `make sweep BUILD=small` | 3fd2891 |
| SNR at SER 2e-4, flat channel, large build | within 0.2 dB of theory, 18.225 dB | 18.317 dB | `make sweep BUILD=large` | 3fd2891 |
| SNR at SER 2e-4, optical channel, small build | within 0.3 dB of the float model, 18.710 dB | 18.934 dB | `make sweep BUILD=small CHANNEL=optical` | 3fd2891 |
| SNR at SER 2e-4, optical channel, large build | within 0.3 dB of the float model, 18.692 dB | 18.876 dB | `make sweep BUILD=large CHANNEL=optical` | 3fd2891 |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm against no jitter, worst of the flat, optical and strong-postcursor channels, small build | at most 2 | 1.15 | `make jitter BUILD=small` and its `--channel` runs | 3fd2891 |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm against no jitter, worst of the flat, optical and strong-postcursor channels, large build | at most 2 | 1.15 | `make jitter BUILD=large` and its `--channel` runs | 3fd2891 |
| cold start to data valid, worst case, small build | within 60,000 cycles | 34,022 cycles | `make test BUILD=small` (`cold_*`, `flock_tone_*`, `jitter_*`) | 4131317 |
| cold start to data valid, worst case, large build | within 60,000 cycles | 29,559 cycles | `make test BUILD=large` (`cold_*`, `flock_tone_*`, `jitter_*`) | 4131317 |
| bits per cycle from data valid on, no gap, loss or duplicate, small build | 144 | met | `make test BUILD=small` (`prbs_wraps`, `commit_*`) | 4131317 |
| bits per cycle from data valid on, no gap, loss or duplicate, large build | 288 | met | `make test BUILD=large` (`prbs_wraps`, `commit_*`) | 4131317 |
| directed and random top-level cases, small build | every case passes | 119 of 119 | `make test BUILD=small` | 4131317 |
| directed and random top-level cases, large build | every case passes | 110 of 111, one known to fail | `make test BUILD=large` | 4131317 |
| equalizer, corrected word, detector output, reliability and decoded bits against the bit-exact model | exact | exact | `make test` (`model_match`, `commit_traffic`, unit testbenches) | 4131317 |
| sliding-block decisions against a full-length Viterbi, 10 million symbols per case | under 1e-5 | 0 | `make invariant` | f07f5d7 |
| phase drift over a 60,000-cycle single-level run, flat channel, +150 ppm | clock loop holds, no error | 0.0156 UI in both builds | `make test-top-long` (`single_level_long`) | 0e2a630 |
| register writes, commits, forces and resets of either domain in traffic | no gap, loss or duplicate | met in both builds | `make test` (`reg_traffic`, `commit_fields`, `commit_data_fields`, `force_*_traffic`, `reset_*`) | e7cac7a |
| the block's PRBS error count against the harness count | equal | equal | `make test` (`prbs_noise`) | 4131317 |
| samples at the 8-bit rails, ingress output against the ADC, optical channel | no higher | none at the ingress in both builds | `make test` (`rails_optical`) | 94be129 |
| samples at the rails at half the analog gain, from 10,240 cycles after a fall of the SNR or a rise of the gain | no higher | none in both builds, with a gain step after the fall | `make test` (`rails_optical_half_low_snr`, `rails_optical_ramp`) | 4131317 |
| a gain of 1.25 written in traffic (`CAL_SCALE.FACTOR` 320, `COMMAND.GAIN_WRITE`) | exact, no error, gap or slip | met in both builds | `make test` (`cal_gain_write`, `cal_gain_refused`) | 94be129 |
| monitor counters in a snapshot against the testbench's counts | exact | exact in both builds | `make test` (`snapshot_counts`) | 94be129 |
| line coverage of the RTL, small build | 90 percent | 100.0 percent | `make coverage` | 4131317 |
| branch coverage of the RTL, small build | 90 percent | 99.3 percent | `make coverage` | 4131317 |
| cover points of the verification plan | every cover point | 40 of 40 | `make coverage` | 4131317 |
| SER per reliability grade (`m_rx_rel`), flat channel at 16.0 dB and optical at 16.5 dB, nominal gain and after a gain write of 1.25 | a higher grade never has a higher SER | met in both builds | `make grades` | 658b24e |

## Synthesis

| unit of arx_top, large build, slow corner (ASAP7 WC, 2,711 ps) | cells | worst setup slack, ps | make target |
|---|---|---|---|
| arx_top, whole block, hierarchical timing | 3,222,622 | +471 | `make synth` |
| u_adapt (arx_adapt) | 38,255 | +988 | `make synth` |
| u_cdr (arx_cdr) | 45,664 | +471 | `make synth` |
| u_csr.u_apb (arx_csr_apb) | 12,611 | +7,458 | `make synth` |
| u_csr.u_rx (arx_csr_rx) | 11,877 | +2,095 | `make synth` |
| u_decode (arx_decode) | 3,171 | +2,338 | `make synth` |
| u_ffe (arx_ffe) | 622,818 | +1,321 | `make synth` |
| u_ingress (arx_ingress) | 139,949 | +1,132 | `make synth` |
| u_mlse (arx_mlse) | 1,681,910 | +879 | `make synth` |
| u_mon (arx_mon) | 20,904 | +1,465 | `make synth` |
| u_retime (arx_retime) | 65,886 | +1,178 | `make synth` |
| u_seq (arx_seq) | 4,970 | +1,110 | `make synth` |
| u_slicer (arx_slicer) | 170,696 | +852 | `make synth` |
| u_slicer_final (arx_slicer) | 170,696 | +852 | `make synth` |
| u_table (arx_table) | 9,655 | +1,362 | `make synth` |
| u_tical (arx_tical) | 223,293 | +1,111 | `make synth` |

Every row comes from one run of `make synth` on revision 368b7d2, whose RTL is that of the present
revision. `make synth` checks setup only, and times every repeated block alone against its timing
model at the top. The slack of a unit is the worse of its paths at the top and inside its repeated
blocks, `u_ffe` counts its 16 lane groups and its word module, and `u_tical` its 36 slices, its common logic and its skew estimator. No model pin is over the slew
limit and no driver over its capacitance limit, except on the reset nets, which are left to layout
(known issues). The build document (Synthesis) gives the method, the run's conditions and the
figures of earlier runs.

## Layout

The table gives the layout of the small build, unit by unit. A unit is laid out whole (72 lanes)
unless the size column says otherwise. Slack is in ps at the slow (WC) and fast (BC) corners, with
2,711 ps on `clk`. The revision column gives the RTL and flow settings of each row, and the RTL of
every unit in the table is that of the present revision.

| unit | size | cells | area, um2 | setup WC | hold WC | setup BC | hold BC | routed, DRC | revision | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| arx_seq | whole | 5,193 | 631.9 | +1,022.1 | +29.7 | +1,625.0 | +52.2 | every net, 0 | 94be129 | `make pnr-arx_seq` |
| arx_decode | whole | 2,104 | 282.3 | +1,762.6 | +9.6 | +1,939.4 | +68.4 | every net, 0 | fb03068, corner step of 60fa3a2 | `make pnr-arx_decode` |
| arx_ingress | `LANES 4` | 4,772 | 541.1 | +762.4 | +42.9 | +1,503.7 | +49.9 | every net, 0 | dd572d0 | `make pnr-arx_ingress` |
| arx_slicer | `LANES 8` | 8,588 | 995.7 | +1,073.5 | +38.1 | +1,617.1 | +43.9 | every net, 0 | dd572d0 | `make pnr-arx_slicer` |
| arx_table | whole | 9,854 | 1,306.8 | +1,056.7 | +60.4 | +1,908.3 | +55.7 | every net, 0 | 94be129 | `make pnr-arx_table` |
| arx_mon | whole | 14,496 | 3,180.9 | +1,203.3 | +46.8 | +1,813.8 | +17.3 | every net, 0 | 3fd2891 | `make pnr-arx_mon` |
| arx_adapt | whole | 24,623 | 3,028.1 | +586.1 | +42.7 | +1,225.0 | +26.8 | every net, 0 | 94be129 | `make pnr-arx_adapt` |
| arx_csr | whole | 18,381 | 2,508.8 | +785.3 | +32.4 | +1,172.3 | +34.1 | every net, 0 | 38714b8 | `make pnr-arx_csr` |
| arx_cdr | whole | 28,895 | 3,429.4 | +185.6 | +44.3 | +1,239.1 | +44.3 | every net, 0 | 15ddeaa | `make pnr-arx_cdr` |
| arx_retime | `LANES 8` | 21,853 | 2,788.7 | +794.2 | +30.6 | +1,530.5 | +24.1 | every net, 0 | 45d2275 | `make pnr-arx_retime` |
| arx_tical_slice | `PER_SLICE 2 PER_LOG 1` | 3,510 | 449.5 | +968.3 | +17.2 | +1,293.6 | +51.4 | every net, 0 | 8b4a86e | `make pnr-arx_tical_slice` |
| arx_tical_common | `LANES 72 PER_LOG 1` | 11,555 | 1,549.4 | +750.1 | +29.1 | +1,440.4 | +29.3 | every net, 0 | 85a52d4 | `make pnr-arx_tical_common` |
| arx_ffe_group | `GROUP_LANES 3` | 12,976 | 1,841.7 | +1,260.0 | +19.9 | +1,740.7 | +69.2 | every net, 0 | d45b5f9, corner step of 60fa3a2 | `make pnr-arx_ffe_group` |
| arx_ffe_word | `LANES 72 GROUP_LANES 9` | 3,749 | 513.4 | +1,375.2 | +19.4 | +1,799.1 | +37.4 | every net, 0 | c3b962a | `make pnr-arx_ffe_word` |
| arx_mlse | `LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1` | 34,254 | 4,438.6 | +713.0 | +54.4 | +1,516.6 | +23.2 | every net, 0 | 45d2275 | `make pnr-arx_mlse` |

Every unit has passed its own target and `make pnr-check`, one or two units at a time and not in one
`make pnr` call (known issues). The equalizer is
laid out through its lane group and its word module, which together hold all of its logic. The
calibration is laid out through its repeated slice and its common logic, and its skew estimator is
timed by `make synth` only (known issues).

## Running

CI runs `bash .ci/run`, which installs what it needs, compiles the simulators and testbenches of both
builds beside lint (`make test-build-all`) and then runs the test command:

```
jobs=$(nproc)
make -j"$jobs" lint && make -j"$jobs" test BUILD=small && make -j"$jobs" test BUILD=large \
  && start_coverage_build && make -j"$jobs" elab && make formal && make model-checks \
  && make -j"$jobs" coverage && make mutants MUTANT_JOBS="$jobs"
```

`bash .ci/run` of revision 4131317 passed every step in 30 minutes on six cores. Pinned to two cores,
the run of revision 685ce77, three large-build cases shorter, took 86 minutes (build document,
Continuous integration).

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
| `make synth`, `make synth-unit UNIT=<unit> UNIT_LANES=<n>`, `make synth-arcs`, `make synth-compare` | synthesis and timing |
| `make pnr-<unit>`, `make pnr-check` | layout of one unit of the small build and the check of its reports |
| `make gate-synth`, `make gate-sim`, `make gate-sim-rtl`, `make gate-reset`, `make gate-reset-logic`, `make gate-reset-yosys` | gate-level runs at 36 lanes |

Layout and the gate-level runs are not part of CI. On revision 368b7d2, whose RTL is that of the present
revision, `make gate-sim` (a cold start of the 36-lane netlist to data valid with the PRBS checked)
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
