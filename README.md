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
| per-slice offset and gain correction, saturation flags and count (arx_ingress) | built |
| background offset, gain and skew calibration: slice gains matched to their common mean, a common gain set by the window peak against a target below full scale and held after ADC calibration, a gain write through the registers that scales the common gain and the level targets at one word, a background gain step through the same path when the window peak stays at the rails, windows discarded on single-level runs and saturation, re-centred trims (arx_tical) | built |
| 16-tap FFE, shared Booth recoding, carry-save trees, double-buffered coefficients, settings version per word (arx_ffe) | built |
| one table stage of targets, rho, expected values and the signal scale with its reciprocal in two banks, so settings reach a word together (arx_table) | built |
| slicer with adaptive targets and speculative one-tap feedback resolved by a parallel prefix (arx_slicer) | built |
| sliding-block Viterbi detector, 4 states, 12/18/12 windows, modulo path metrics, reliability from the ACS margin (arx_mlse) | built |
| Mueller-Muller clock recovery with per-slice sums, PI loop filter with gains normalized by the signal scale, slew limit, frequency detector, and frequency lock on the change of the code advance between 2,048-cycle windows, which holds under the jitter tone (arx_cdr) | built |
| feed-forward timing correction of each word by its own measured timing error, gain normalized by the signal scale of the word's bank, lanes whose main-tap sample was saturated at the ingress left uncorrected (arx_retime) | built |
| sign-sign LMS of taps, targets and rho, pinned main tap, c(-1) and c(+1) windows, rho cap, decision-free start of rho, target step following the signal scale, starting targets from the calibrated magnitude, presets reloaded after a stage timeout, freeze windows (arx_adapt) | built |
| precoder inverse, Gray decode, bit order (arx_decode) | built |
| bring-up sequencer with timeouts, lock monitor with thresholds relative to the signal scale that holds through windows without a timing update, relock and signal-loss handling (arx_seq) | built |
| PRBS7/15/31 checkers on the full word, four 256-bin histograms in one-port RAMs, SNR window, pseudo-error, disagreement and saturation counts, every counter taking the delivered word at the edge of the word count (arx_mon) | built |
| APB4 register file with shadow sets committed through toggle handshakes, every field of a set applying at one rx_clk edge, snapshots, indirect reads, interrupts, and resets of either domain alone (arx_csr) | built |
| C register header `sw/arx_rx_regs.h`, generated with the RTL constants and the register tables of `doc/interface.rst` from `sw/regmap.tsv` by `sw/gen_regs.py` | built |

The known-issues list (`doc/known_issues.rst`) has every missing feature, failing test and missed
target.

## Measured results

Each figure names the make target that measured it and the revision it was measured on. The
required column gives the target. The figures of `make test` were taken by `bash .ci/run` in a clean clone
with an empty HOME, the cold-start cycles and the rail, gain-write and snapshot figures on revision
94be129 and the suite counts and coverage on revision f8df556. The RTL of both revisions is that of
the present revision. SER is that of
the delivered data (`m_rx_data`, decided by the sequence detector) against the transmitted symbols.

| target | required | measured | make target |
|---|---|---|---|
| SNR at SER 2e-4, flat channel, against theory 0.75 erfc(sqrt(SNR/10)) = 18.225 dB | within 0.2 dB | small build 18.370 dB, +0.145 dB; large build 18.317 dB, +0.091 dB (revision 3fd2891, and the same points on revision 94be129, from 17.5 to 19.5 dB, 400 errors each where used) | `build/<build>/arx_sim --sweep snr=17.5:19.5:0.5 --channel flat --seed 1`, the points of `make sweep` around 2e-4 |
| SNR at SER 2e-4, optical channel, against the float model (18.710 dB with one lane in 72 sampled for the small build, 18.692 dB with one in 144 for the large, revision f07f5d7) | within 0.3 dB | small build 18.934 dB, +0.224 dB; large build 18.876 dB, +0.184 dB (revision 3fd2891, and the same points on revision 94be129, each between the points at 18.5 and 19.0 dB, 400 errors each) | `build/<build>/arx_sim --sweep snr=17.5:19.5:0.5 --channel optical --seed 1`, the points of `make sweep CHANNEL=optical` around 2e-4 |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm, against no jitter, 3 million symbols, at least 536 errors per point | at most 2 | small build: flat (18.3 dB) 1.09, optical (19.0 dB) 1.15, strong postcursor (19.0 dB) 0.80; large build: flat 1.15, optical 1.11, strong postcursor 0.99 (revision 3fd2891, and the same error counts on revision 94be129) | `make jitter BUILD=small` and `BUILD=large` for flat, the same runs with `--channel` and `--snr 19.0` for the others |
| cold start to data valid with the detector on (random phase, ±150 ppm, offsets up to 6 LSB, gain spread, skews up to 0.05 UI) | 60,000 cycles | flat, optical and strong-postcursor channels at +150 and -150 ppm: small build 21,365 to 24,437 cycles, large build 21,365 to 24,437; under the jitter tone on every channel at +150 and -150 ppm, detector on and off: small 20,341 to 34,022, large 21,365 to 27,509; at half the harness's analog gain: small 22,901 to 26,485, large 22,901 to 29,559; at the top of the input range: small 19,829 to 24,437, large 21,365 to 24,437; at twice the gain, above the input range, no data valid and the calibration timeouts counted, then data valid 20,910 to 23,982 cycles after the gain returns to 1.0 in both builds (revision 94be129) | `make test` (`cold_*`, `flock_tone_*`, `jitter_*` cases) |
| bits per cycle from data valid on, no gap, loss or duplicate across phase wraps, commits and calibration updates | 288 large, 144 small | met in every top-level case that reaches data valid, including a phase wrap forced onto a commit edge | `make test` (`prbs_wraps`, `commit_*`) |
| directed and random top-level suites on fixed seeds, every delivered word PRBS-checked, events in traffic drawn from the seed (signal loss, saturation bursts, resets of either domain, register writes and commits, freeze, force, snapshots) | every case passes | small build 115 of 115 (99 directed, 16 random), large build 107 of 107 (99 directed, 8 random), none known-failing (revision f8df556) | `make test` |
| equalizer, corrected word, detector output, reliability and decoded bits against the bit-exact model, with every commit and calibration update replayed | exact | exact | `make test` (`model_match`, `commit_traffic` and unit testbenches) |
| sliding-block decisions against a full-length Viterbi on the model, 10 million symbols per case | under 1e-5 | 0 on flat, postcursor, optical and postcursor with rho at its cap (revision f07f5d7) | `make invariant` |
| float model, SNR at SER 2e-4 with adaptation and the detector | reference | flat 18.228 dB, optical 18.692 dB, postcursor 18.410 dB (revision f07f5d7; the sweeps were stopped once the points on both sides of 2e-4 had 400 errors, at 18.5 dB for flat and postcursor and 19.0 dB for optical) | `make float-sweep CHANNEL=<channel>` |
| 60,000-cycle single-level run on the flat channel at +150 ppm: phase drift and errors | clock loop holds, no error | small build 0.0156 UI, large build 0.0156 UI, no error or slip (revision 0e2a630, the case's own seed) | `make test-top-long` (`single_level_long`) |
| register writes and commits of every set in traffic, each set alone with every field moved, `PRECODE` and `BIT_SWAP` changed at one word, each adaptation group forced and released, resets of each domain alone after odd and even commits and during a commit | no gap, loss or duplicate | met in both builds; the switch word of `PRECODE` and `BIT_SWAP` inside the bound from the bus, 4 edges after the first access edge in every switch (revision e7cac7a) | `make test` (`reg_traffic`, `commit_fields`, `commit_data_fields`, `force_*_traffic`, `reset_*`) |
| the block's PRBS error count against the harness count by the same rule | equal | equal | `make test` (`prbs_noise`) |
| fraction of samples at the 8-bit rails at the ingress output against the ADC, optical channel | no higher | none at the ingress against 3.4 percent at the ADC (small build) and 3.5 percent (large build), from data valid on; largest ingress magnitude 116 (revision 94be129) | `make test` (`rails_optical`) |
| fraction of samples at the 8-bit rails at the ingress output against the ADC at half the analog gain on the optical channel, after the SNR falls from 32 to 15 dB and after a 1.3x rise of the analog gain over 16,000 cycles, with the background gain step | no higher, from 10,240 cycles after the fall or the end of the rise | none at either point in both builds (revision 94be129); from data valid on, the ingress has 2.7e-5 at the rails after the fall (large build, none in the small build, whose step came in frequency acquisition) and 8 and 4 samples in the rise (small, large); one step in every run; no error in the rise, model replay exact | `make test` (`rails_optical_half_low_snr`, `rails_optical_ramp`) |
| a gain of 1.25 written in traffic (`CAL_SCALE.FACTOR` 320, `COMMAND.GAIN_WRITE`): common gain (C x F + 128) >> 8, targets scaled, the ingress and the slicer change at one word | exact, no error, gap or slip | small build mean slice gain 484.4 to 605.5 against C' - C = 121, targets -114 -37 39 114 after the write; large build 492.1 to 615.2 against 123, targets -115 -39 39 115; no error, every word PRBS-checked; refused writes change nothing (revision 94be129) | `make test` (`cal_gain_write`, `cal_gain_refused`) |
| line and branch coverage of the RTL, small build, unit testbenches and the top-level cases, and the test plan's cover points | 90 percent, every cover point | 100.0 percent of lines, 99.3 percent of branches, 40 of 40 cover points (revision f8df556) | `make coverage` |
| monitor counters in a snapshot against the testbench's own counts over the words that `CNT_WORDS` counts, with saturation bursts, disagreements and pseudo-errors in flight | exact | exact at every snapshot and at the end of the run in both builds, five snapshots in traffic compared in each (revision 94be129), and in every case run with the model | `make test` (`snapshot_counts` and the cases with `--check-model`) |
| SER per reliability grade (`m_rx_rel`), flat channel at 16.0 dB and optical at 16.5 dB, each at the nominal gain and after a gain write of 1.25, 20 million symbols per run | a higher grade never has a higher SER | met in both builds, every grade at least 185 errors, with the background gain step off; small build flat grades 0 to 3: 2.80e-1, 3.84e-2, 1.54e-3, 1.10e-5 at a signal scale of 91, and 2.86e-1, 3.81e-2, 1.53e-3, 1.19e-5 at 113 after the write; the optical channel reaches a scale of 93 with the write (revision 658b24e, build document, Reliability grades) | `make grades BUILD=small` and `BUILD=large` |

| unit of arx_top, large build, slow corner (ASAP7 WC, 2,711 ps) | cells | worst setup slack, ps | make target |
|---|---|---|---|
| arx_top, whole block, hierarchical timing | 3,134,446 | +446 | `make synth` |
| u_adapt (arx_adapt) | 38,915 | +996 | `make synth` |
| u_cdr (arx_cdr) | 45,819 | +446 | `make synth` |
| u_csr.u_apb (arx_csr_apb) | 12,757 | +7,476 | `make synth` |
| u_csr.u_rx (arx_csr_rx) | 11,864 | +2,123 | `make synth` |
| u_decode (arx_decode) | 3,171 | +2,229 | `make synth` |
| u_ffe (arx_ffe) | 622,893 | +1,367 | `make synth` |
| u_ingress (arx_ingress) | 138,578 | +1,084 | `make synth` |
| u_mlse (arx_mlse) | 1,602,769 | +956 | `make synth` |
| u_mon (arx_mon) | 20,850 | +1,452 | `make synth` |
| u_retime (arx_retime) | 66,240 | +1,221 | `make synth` |
| u_seq (arx_seq) | 5,110 | +1,106 | `make synth` |
| u_slicer (arx_slicer) | 170,966 | +827 | `make synth` |
| u_slicer_final (arx_slicer) | 170,966 | +827 | `make synth` |
| u_table (arx_table) | 9,252 | +1,322 | `make synth` |
| u_tical (arx_tical) | 214,029 | +1,235 | `make synth` |

Every row comes from one run of `make synth` on revision 15ddeaa, whose RTL is that of the present
revision. It took 42 minutes to the netlist and 15 minutes of hierarchical timing, at a peak of
4.0 GB, beside the clock loop's layout and the 36-lane
synthesis of the gate-level runs. Its slew check finds 15 model pins over the libraries' 320 ps
limit (437.7 ps), all on one net that fans out to the 15 free tap integrators of `arx_adapt`
(known issues). `make synth` checks setup
only, at the slow corner, and times every repeated block alone against its timing model at the top
(build document, Hierarchical timing). The slack of a unit is the worse of its paths at the top and
inside its repeated blocks.

The per-unit table of the whole-block run and the detector figures are in `doc/build.rst`.

Layout of the small build, unit by unit (`make pnr-<unit>`, checked by `make pnr-check`). A unit is
laid out whole (72 lanes) unless the size column says otherwise. The revision column gives the RTL
and flow settings of each row, and the RTL of every unit in the table is that of the present
revision (build document, Layout results). Slack is in ps at the slow (WC) and fast (BC) corners,
with 2,711 ps on `clk`. The BC figures include the extracted wire parasitics, except those of
`arx_ingress` and `arx_slicer`, which were taken without them (known issues).

| unit | size | cells | area, um2 | setup WC | hold WC | setup BC | hold BC | routed, DRC | revision | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| arx_seq | whole | 5,193 | 631.9 | +1,022.1 | +29.7 | +1,625.0 | +52.2 | every net, 0 | 94be129 | `make pnr-arx_seq` |
| arx_decode | whole | 2,104 | 282.3 | +1,762.6 | +9.6 | +1,939.4 | +68.4 | every net, 0 | fb03068, corner step of 60fa3a2 | `make pnr-arx_decode` |
| arx_ingress | `LANES 4` | 4,772 | 541.1 | +762.4 | +42.9 | +1,543.5 | +49.6 | every net, 0 | 1e04409 | `make pnr-arx_ingress` |
| arx_slicer | `LANES 8` | 8,588 | 995.7 | +1,073.5 | +38.1 | +1,711.9 | +43.8 | every net, 0 | 1e04409 | `make pnr-arx_slicer` |
| arx_table | whole | 9,854 | 1,306.8 | +1,056.7 | +60.4 | +1,908.3 | +55.7 | every net, 0 | 94be129 | `make pnr-arx_table` |
| arx_mon | whole | 14,496 | 3,180.9 | +1,203.3 | +46.8 | +1,813.8 | +17.3 | every net, 0 | 3fd2891 | `make pnr-arx_mon` |
| arx_adapt | whole | 24,623 | 3,028.1 | +586.1 | +42.7 | +1,225.0 | +26.8 | every net, 0 | 94be129 | `make pnr-arx_adapt` |
| arx_csr | whole | 18,381 | 2,508.8 | +785.3 | +32.4 | +1,172.3 | +34.1 | every net, 0 | 38714b8 | `make pnr-arx_csr` |
| arx_cdr | whole | 28,895 | 3,429.4 | +185.6 | +44.3 | +1,239.1 | +44.3 | every net, 0 | 15ddeaa | `make pnr-arx_cdr` |
| arx_retime | `LANES 8` | 21,853 | 2,788.7 | +794.2 | +30.6 | +1,530.5 | +24.1 | every net, 0 | 45d2275 | `make pnr-arx_retime` |
| arx_tical_slice | `PER_SLICE 2 PER_LOG 1` | 3,510 | 449.5 | +968.3 | +17.2 | +1,293.6 | +51.4 | every net, 0 | 8b4a86e | `make pnr-arx_tical_slice` |
| arx_ffe_group | `GROUP_LANES 3` | 12,976 | 1,841.7 | +1,260.0 | +19.9 | +1,740.7 | +69.2 | every net, 0 | d45b5f9, corner step of 60fa3a2 | `make pnr-arx_ffe_group` |
| arx_mlse | `LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1` | 34,254 | 4,438.6 | +713.0 | +54.4 | +1,516.6 | +23.2 | every net, 0 | 45d2275 | `make pnr-arx_mlse` |

Every unit of `make pnr` has passed its own target and the layout check on its present RTL. The
units were run one or two at a time, not in one `make pnr` call (known issues).

The calibration is laid out through its repeated slice and the equalizer through its lane group,
because neither unit has a size that one router holds in this machine's memory. The rest of
`arx_tical` (its skew estimator and its own logic, 75,660 cells at 36 lanes) and the equalizer's
word-level registers are timed by `make synth` only, so `make pnr` does not cover them (known
issues).

## Running

CI runs `bash .ci/run`, which installs what it needs, compiles the simulators and testbenches of both
builds beside lint (`make test-build-all`) and then runs the test command:

```
jobs=$(nproc)
make -j"$jobs" lint && make -j"$jobs" test BUILD=small && make -j"$jobs" test BUILD=large \
  && start_coverage_build && make -j"$jobs" elab && make formal && make model-checks \
  && make -j"$jobs" coverage && make mutants MUTANT_JOBS="$jobs"
```

`start_coverage_build` compiles the coverage simulators (`make coverage-build`) in the background
beside elab, formal and model-checks, and the coverage step waits for them. A run of revision
3fd2891 in a clean clone with an empty HOME passed every step in 30 minutes (1,822 s) on eight cores
shared with a layout run and SER measurements, and a run of revision f8df556, with the code of the
present revision, in 78 minutes (4,667 s) on six cores shared with a layout, the whole-block
synthesis and a gate-level run. On two cores (`taskset -c 0,1`, so `nproc` gives 2) revision
3fd2891 passed every step in 79 minutes (4,722 s), under the limit of 90 minutes, and revision
94be129 in 164 minutes (9,828 s) beside a host loaded at about twice its cores, over the limit
(known issues; build document, Continuous integration).

The simulator built by `make test` runs one link from cold start:

```
./build/large/arx_sim --channel optical --snr 18.5 --ppm 150 --sj 0.2,20000 --pattern prbs31 --precode off --symbols 4000000 --seed 7
./build/small/arx_sim --sweep snr=15:22:0.5 --channel flat --out ser.csv
python3 model/arx_float.py --sweep snr=15:22:0.5 --channel optical
```

`arx_sim` sets the block up through APB with the register header as firmware would, and reads the
lock state, counters, taps and eye histogram back from the block. `--precode on` sets
`CTRL.PRECODE`. `arx_sim --random --seed N` draws a whole link and a list of events in traffic from
its seed and prints the option line that repeats it; `make test` runs the directed cases and the
random seeds of `dv/tests/cases/random_<build>.txt` together. Other targets are
`make sweep`, `make jitter`, `make test-top-long`, `make test-random-long`, `make invariant`,
`make jitter-study`, `make float-sweep CHANNEL=<channel>`, `make formal-equiv`, `make coverage`,
`make synth-unit UNIT=<unit> UNIT_LANES=<n>`, `make synth-arcs` (on the same unit), `make synth`,
`make synth-compare`, `make grades` and the gate-level runs `make gate-synth`, `make gate-sim`,
`make gate-sim-rtl`, `make gate-reset`, `make gate-reset-logic` and `make gate-reset-yosys` (build
document, Gate-level runs). The gate-level runs use a 36-lane build. On the present RTL `make gate-reset` and
`make gate-reset-yosys` have passed, with every control output known after reset (known issues). `make pnr` lays out the small build unit by unit and is not part of CI (the
layout table above). Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices,
Python 3 with NumPy and SciPy, and OpenROAD-flow-scripts with the ASAP7 platform for synthesis and
layout.

## Layout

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
