# argali-rx

argali-rx is the line-side receiver DSP of an 800G optical module: a 106.25 Gb/s PAM4 receiver at
53.125 GBd that takes 144 ADC samples per rx_clk cycle (368.9 MHz) and delivers 288 bits per cycle,
with a 53.125 Gb/s small build at 72 samples per cycle. It is written in Verilog-2005 and verified
with a C++ Verilator testbench, a bit-exact C++ model and a NumPy/SciPy floating-point model.

```
 s_adc_data --> ingress --> ffe --+--------------------> retime --> slicer --> decode --> m_rx_data
                                  |                        ^  ^    (final)               m_rx_rel
                                  +--> slicer ---+---------+  |                          m_rx_valid
                                     (tentative) |            | TED
                                                 +--> cdr ----+--> m_pi_code
 sig_det --> sync --> seq (stage enables, link_up) --> every loop
 APB4 (pclk) --> registers, not built yet                          m_skew_trim, irq (fixed)
```

## Features

| feature | state |
|---|---|
| per-slice offset and gain correction, saturation flags and count (arx_ingress) | built |
| 16-tap FFE, shared Booth recoding, carry-save trees, double-buffered coefficients (arx_ffe) | built |
| slicer with adaptive-target tables and speculative one-tap feedback resolved by a parallel prefix (arx_slicer) | built |
| Mueller-Muller clock recovery with per-slice sums, PI loop filter, slew limit, frequency lock (arx_cdr) | built |
| feed-forward timing correction of each word by its own measured timing error (arx_retime) | built |
| precoder inverse, Gray decode, bit order (arx_decode) | built |
| bring-up sequencer with timeouts, lock monitor, relock and signal-loss handling (arx_seq) | built |
| sequence detector (arx_mlse) | not built |
| adaptation (arx_adapt), interleave calibration (arx_tical) | not built |
| monitors (arx_mon), APB4 registers and interrupts (arx_csr) | not built |

Until adaptation, calibration and the registers exist, every setting is at its reset value. The
block therefore works on the flat channel only, and the APB port refuses every access with PSLVERR.
The known-issues list (`doc/known_issues.rst`) has every missing feature, failing test and missed
target.

## Measured results

Figures were measured on the RTL of this revision with the make target named beside them. The
requirements give the targets.

| target | required | measured | make target |
|---|---|---|---|
| SNR at SER 2e-4, flat channel, small build, against theory 0.75 erfc(sqrt(SNR/10)) | within 0.2 dB | 18.279 dB, +0.054 dB | `make sweep BUILD=small` |
| SNR at SER 2e-4, optical channel, against the float model | within 0.3 dB | not measured, adaptation is not built | |
| SER with 0.2 UIpp jitter at 1/20,000 of the symbol rate and 150 ppm, against no jitter (flat, 18.3 dB) | at most 2 | 1.75 large, 1.53 small | `make jitter BUILD=large`, `make jitter BUILD=small` |
| cold start to data valid (flat, random phase, ±150 ppm, offsets up to 6 LSB, skews up to 0.05 UI) | 60,000 cycles | 3,671 to 4,695 cycles | `make test` (cold-start cases) |
| bits per cycle from data valid on, no gap, loss or duplicate across phase wraps | 288 large, 144 small | 288 and 144, no error in 720,000 symbols with more than three wraps | `make test` (`prbs_wraps`) |
| equalizer, corrected word and decoded bits against the bit-exact model | exact | exact | `make test` (`model_match` and unit testbenches) |
| float model, SNR at SER 2e-4 with the detector | reference | flat 18.199 dB, optical 18.724 dB, postcursor 18.411 dB | `make float-sweep CHANNEL=<channel>` |

The cold-start figure includes calibration and adaptation stages that end after programmed minimum
times, because those units are not built.

| unit, slow corner (ASAP7 WC, 2.711 ns) | cells | worst setup slack | make target |
|---|---|---|---|
| arx_ffe at 18 lanes | 101,781 | +1,179 ps | `make synth-unit UNIT=arx_ffe UNIT_LANES=18 SYNTH_HIERARCHICAL=1` |
| arx_slicer at 144 lanes | 221,128 | +790 ps | `make synth-unit UNIT=arx_slicer UNIT_LANES=144` |
| arx_cdr at 144 lanes | 30,608 | +224 ps | `make synth-unit UNIT=arx_cdr UNIT_LANES=144` |
| arx_decode at 144 lanes | 3,046 | +1,899 ps | `make synth-unit UNIT=arx_decode UNIT_LANES=144` |

The slicer and clock-loop figures were taken on revisions before their last changes, the equalizer
at 144 lanes did not finish synthesis within 50 minutes, and `make synth` of the whole block has not
been run. `doc/build.rst` gives the details.


## Running

CI runs `bash .ci/run`, which installs what it needs and then runs the test command:

```
jobs=$(nproc)
make -j"$jobs" lint && make -j"$jobs" test BUILD=small && make -j"$jobs" test BUILD=large \
  && make -j"$jobs" elab && make mutants MUTANT_JOBS="$jobs"
```

The simulator built by `make test` runs one link from cold start:

```
./build/large/arx_sim --channel flat --snr 18.5 --ppm 150 --sj 0.2,20000 --pattern prbs31 --precode off --symbols 4000000 --seed 7
./build/small/arx_sim --sweep snr=15:22:0.5 --channel flat --out ser.csv
python3 model/arx_float.py --sweep snr=15:22:0.5 --channel optical
```

`--precode on` is refused, because precoding is enabled through the registers. Other targets are
`make sweep`, `make jitter`, `make jitter-study`, `make float-sweep CHANNEL=<channel>`,
`make synth-unit UNIT=<unit> UNIT_LANES=<n>` and `make synth`.
`make pnr` is not implemented yet and fails. Tools: Verilator 5.052, slang, Yosys with read_slang,
Python 3 with NumPy and SciPy, and OpenROAD-flow-scripts with the ASAP7 platform for synthesis.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/arx_rx.f` and `rtl/arx_sva.f` file lists, bound checkers in `rtl/sva/` |
| `dv/` | testbench harness, bit-exact model, unit testbenches, mutant table, test cases in `dv/tests/cases/` |
| `model/` | floating-point model |
| `doc/` | specification (`interface.rst`), microarchitecture, float model, verification plan, design review, build, known issues |
| `syn/` | elaboration script, synthesis configuration and constraints |
| `scripts/` | mutant draw and run scripts |
