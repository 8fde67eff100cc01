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
| background offset, gain and skew calibration with windows discarded on single-level runs, re-centred trims (arx_tical) | built |
| 16-tap FFE, shared Booth recoding, carry-save trees, double-buffered coefficients, settings version per word (arx_ffe) | built |
| one table stage of targets, rho and expected values in two banks, so settings reach a word together (arx_table) | built |
| slicer with adaptive targets and speculative one-tap feedback resolved by a parallel prefix (arx_slicer) | built |
| sliding-block Viterbi detector, 4 states, 12/18/12 windows, modulo path metrics, reliability from the ACS margin (arx_mlse) | built |
| Mueller-Muller clock recovery with per-slice sums, PI loop filter, slew limit, frequency detector and lock (arx_cdr) | built |
| feed-forward timing correction of each word by its own measured timing error (arx_retime) | built |
| sign-sign LMS of taps, targets and rho, pinned main tap, c(-1) and c(+1) windows, rho cap, decision-free start of rho, freeze windows (arx_adapt) | built |
| precoder inverse, Gray decode, bit order (arx_decode) | built |
| bring-up sequencer with timeouts, lock monitor, relock and signal-loss handling (arx_seq) | built |
| PRBS7/15/31 checkers on the full word, four 256-bin histograms in one-port RAMs, SNR window, pseudo-error, disagreement and saturation counts (arx_mon) | built |
| APB4 register file with shadow sets committed atomically through toggle handshakes, snapshots, indirect reads, interrupts, and resets of either domain alone (arx_csr) | built |
| C register header `sw/arx_rx_regs.h`, generated with the RTL constants and the register tables of `doc/interface.rst` from `sw/regmap.tsv` by `sw/gen_regs.py` | built |

The known-issues list (`doc/known_issues.rst`) has every missing feature, failing test and missed
target.

## Measured results

Each figure names the make target that measured it. The rows of `make test` and `make coverage` come
from a CI run of revision 1a1c615, whose RTL is that of this revision. The other rows were measured on
earlier revisions and have not been repeated: the two accuracy rows before the register file and the
clock loop's frequency hold, and the rest on revision 5310a1e or earlier, before the detector,
clock-loop, register-file and monitor changes of this revision. The requirements give the targets.
SER is that of the delivered data (`m_rx_data`, decided by the sequence detector) against the
transmitted symbols.

| target | required | measured | make target |
|---|---|---|---|
| SNR at SER 2e-4, flat channel, small build, against theory 0.75 erfc(sqrt(SNR/10)) | within 0.2 dB | 18.357 dB, +0.132 dB | `make sweep BUILD=small` |
| SNR at SER 2e-4, optical channel, small build, against the float model (18.710 dB with one lane in 72 sampled) | within 0.3 dB | about 19.08 dB, +0.37 dB, missed (interpolated between 19.0 dB and a 19.5 dB point that reached 395 errors in its 4 million symbols) | `make sweep BUILD=small CHANNEL=optical` |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm, against no jitter, 3 million symbols | at most 2 | small build: flat (18.3 dB) 1.50, optical (19.0 dB) 2.53 missed, postcursor (19.0 dB) 2.97 missed; large build: flat 1.53, optical 2.83 missed, postcursor 2.30 missed | `make jitter BUILD=small` and `BUILD=large` for flat, the same runs with `--channel` for the others |
| cold start to data valid with the detector on (random phase, ±150 ppm, offsets up to 6 LSB, gain spread, skews up to 0.05 UI) | 60,000 cycles | small build: 17,267 to 20,339 cycles on the flat, optical and strong-postcursor channels; large build: 17,779 to 22,389 cycles on the same three channels | `make test` (`cold_*` cases) |
| bits per cycle from data valid on, no gap, loss or duplicate across phase wraps, commits and calibration updates | 288 large, 144 small | met in every top-level case, including a phase wrap forced onto a commit edge | `make test` (`prbs_wraps`, `commit_*`) |
| directed and random top-level suites on fixed seeds, every delivered word PRBS-checked, events in traffic drawn from the seed (signal loss, saturation bursts, resets of either domain, register writes and commits, freeze, force, snapshots) | every case passes | small build 62 of 62 (46 directed, 16 random), large build 54 of 54 (46 directed, 8 random); of 48 longer random seeds of the small build 46 pass and two are listed | `make test`, `make test-random-long` |
| equalizer, corrected word, detector output and decoded bits against the bit-exact model, with every commit and calibration update replayed | exact | exact | `make test` (`model_match`, `commit_traffic` and unit testbenches) |
| sliding-block decisions against a full-length Viterbi on the model, 10 million symbols per case | under 1e-5 | 0 on flat, postcursor, optical and postcursor with rho at its cap | `make invariant` |
| float model, SNR at SER 2e-4 with adaptation and the detector | reference | flat 18.228 dB, optical 18.692 dB, postcursor 18.410 dB | `make float-sweep CHANNEL=<channel>` |
| 60,000-cycle single-level run on the flat channel at +150 ppm: phase drift and errors | clock loop holds, no error | small build: 0.035 UI rms over 16 seeds (largest 0.0625 UI), no error or slip; large build: 0.0625 UI on seed 51, no error | `make test-top-long` (`single_level_long`) |
| register writes and commits of every set in traffic, resets of each domain alone after odd and even commits and during a commit | no gap, loss or duplicate | met in both builds | `make test` (`reg_traffic`, `reset_*`) |
| the block's PRBS error count against the harness count by the same rule | equal | equal, 619 flags at 17.5 dB in the small build | `make test` (`prbs_noise`) |
| line and branch coverage of the RTL, small build, unit testbenches and 62 top-level cases, and the test plan's cover points | 90 percent, every cover point | 99.9 percent of lines, 99.3 percent of branches, 35 of 35 cover points | `make coverage` |

| unit, slow corner (ASAP7 WC, 2.711 ns) | cells | worst setup slack | make target |
|---|---|---|---|
| arx_top at 144 lanes, whole block, hierarchical timing, RTL of revision 5310a1e | 3,826,297 | +290 ps | `make synth` |
| arx_ingress | 145,096 | +656 ps | `make synth-unit UNIT=arx_ingress` |
| arx_ffe (hierarchical) | 791,324 | +1,224 ps | `make synth-unit UNIT=arx_ffe SYNTH_HIERARCHICAL=1` |
| arx_table | 9,078 | +1,400 ps | `make synth-unit UNIT=arx_table` |
| arx_slicer | 170,050 | +833 ps | `make synth-unit UNIT=arx_slicer` |
| arx_retime | 62,923 | +876 ps | `make synth-unit UNIT=arx_retime` |
| arx_cdr | 35,673 | +136 ps | `make synth-unit UNIT=arx_cdr` |
| arx_decode | 3,046 | +1,899 ps | `make synth-unit UNIT=arx_decode` |
| arx_seq | 3,040 | +1,382 ps | `make synth-unit UNIT=arx_seq` |
| arx_tical | 161,411 | +577 ps | `make synth-unit UNIT=arx_tical` |
| arx_adapt | 23,236 | +996 ps | `make synth-unit UNIT=arx_adapt` |
| arx_csr | 14,596 | +1,769 ps | `make synth-unit UNIT=arx_csr` |
| arx_mon, four `fakeram7_256x32` macros | 20,564 | +1,373 ps | `make synth-unit UNIT=arx_mon` |
| one detector decoder in a register wrapper, branch metrics shared (revision cb05bc4) | 74,741 | +961 ps | `make synth-unit` on a wrapper |

Units are synthesized at 144 lanes (`UNIT_LANES` defaults to 144). `make synth` checks setup only,
at the slow corner, and times every repeated block alone against its timing model at the top (build
document, Hierarchical timing). Its figure and the unit rows were measured on revision 5310a1e or
earlier (arx_ffe, arx_tical and arx_adapt), before the detector's branch metrics were shared, the
clock loop learned to ignore saturated words and the register file and monitors were changed, and
they have not been repeated since. With the shared branch metrics the detector projects to 1,435,387
cells at 144 lanes, a projection that the known-issues list qualifies.

The per-unit table of the whole-block run and the detector figures are in `doc/build.rst`.

Layout of the small build, unit by unit (`make pnr-<unit>`, checked by `make pnr-check`), RTL and flow
settings of revision ab2ab49. A unit is laid out whole (72 lanes) unless the size column says
otherwise. Slack is in ps at the slow (WC) and fast (BC) corners, with 2,711 ps on `clk`.

| unit | size | cells | area, um2 | setup WC | hold WC | setup BC | hold BC | routed, DRC | make target |
|---|---|---|---|---|---|---|---|---|---|
| arx_seq | whole | 3,127 | 377.9 | +1,345.6 | +33.9 | +1,797.9 | +51.6 | every net, 0 | `make pnr-arx_seq` |
| arx_decode | whole | 2,104 | 282.3 | +1,762.6 | +9.6 | +1,958.9 | +74.3 | every net, 0 | `make pnr-arx_decode` |
| arx_table | whole | 9,439 | 1,250.0 | +1,074.5 | +64.3 | +1,939.6 | +56.1 | every net, 0 | `make pnr-arx_table` |

The other ten units have no layout result yet, so `make pnr` has not passed (known issues). Their
sizes and state are in the build document (Layout).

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
acf2aa6 took 26 minutes on six free cores, and a run of the same steps on two cores took about 73
minutes (build document, Continuous integration).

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
`make synth-unit UNIT=<unit> UNIT_LANES=<n>`, `make synth`, `make synth-compare` and the gate-level
runs `make gate-synth`, `make gate-sim`, `make gate-reset` and `make gate-reset-yosys` (build
document, Gate-level runs; the netlist simulations do not yet fit in memory, see known issues).
`make pnr` lays out the small build unit by unit and is not part of CI (the layout table above). Tools: Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys with Yices, Python 3 with NumPy and SciPy, and OpenROAD-flow-scripts with the ASAP7
platform for synthesis and layout.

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
