Known issues
============

This list holds every feature not yet built, every target not yet met and every test that fails. A
line gives the item and its reason.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and effect
   * - ``make pnr`` passing
     - Three units are laid out and pass every check at both corners: ``arx_seq``, ``arx_decode``
       and ``arx_table`` (README, layout table). ``arx_csr``, ``arx_mon``, ``arx_adapt``, ``arx_cdr``,
       ``arx_retime`` (8 lanes), ``arx_ingress`` (4 lanes) and ``arx_slicer`` (8 lanes) reached global
       routing with positive estimated slack but have no routed result, ``arx_tical`` (36 lanes) and
       ``arx_mlse`` (``LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1``) have not started, and ``arx_ffe``
       has not been run, because its smallest legal size (15 lanes, about 80,000 cells) needs more
       memory for one router than a layout may take beside other jobs. One router took 5 to 6 GB
       even for the small units, so the units are routed one at a time.
   * - release
     - No release is made, because ``make pnr`` has not passed and no synthesized netlist has passed
       a top-level test (gate-level runs, below).

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - accuracy on the optical channel (within 0.3 dB of the float model)
     - Missed in the small build: about 19.08 dB at SER 2e-4 against 18.710 dB for the float model
       with the same lane sampling, +0.37 dB (``make sweep BUILD=small CHANNEL=optical``). The point
       above 2e-4 reached 395 errors in its symbol cap, so the figure is interpolated. A breakdown
       with the bit-exact model puts most of the loss at the ingress: the optical channel's mean
       magnitude is low for its peaks, so the gain that brings it to the calibration target of 64
       drives about 8 percent of samples into the 8-bit limit, and the clipped samples bias rho low
       (52 against 55 codes, about 0.2 dB). Adaptation noise, the timing correction and the
       branch-metric limit each cost under 0.05 dB. A target of 58 with a timing-correction gain of
       162 measured 18.890 dB, +0.180 dB, but raised the strong-postcursor jitter ratio from 2.94 to
       4.14 (on an earlier revision) and the lock cycle under jitter to 56,030, because the
       clock-loop settings are tuned to the present amplitude, so it was not adopted. The large
       build was not measured.
   * - jitter target on the optical and strong-postcursor channels
     - Missed in both builds. The detector SER ratio with the tone, 3 million symbols each with the
       options of ``make jitter`` and ``--channel``, is:

       .. list-table::
          :header-rows: 1

          * - build
            - flat, 18.3 dB
            - optical, 19.0 dB
            - strong postcursor, 19.0 dB
          * - small
            - 1.50
            - 2.53
            - 2.97
          * - large
            - 1.53
            - 2.83
            - 2.30

       A second attempt replaced the clock loop by a sinusoidal phase error in the bit-exact
       model: there the ratio is 1.6 to 1.9 on all three channels for any timing-correction gain from
       266 to 360, so the remaining loss on the two ISI channels lies in the clock loop and its
       acquisition under jitter, not in the correction. Under the tone the large build's optical
       link reaches data valid at 33,881 cycles.
   * - strong-postcursor channel below 19 dB
     - The harness ADC clips this channel (its largest noiseless samples are about 144 LSB against
       the 8-bit limit of 127), and the float model does not clip, so its SER is about three times
       the float model's at the same SNR. No target names this channel's accuracy.
   * - equivalent mutants outside CI
     - M38 and M44 survive their testbenches, and eqy proves both equivalent (``make formal-equiv``,
       about six minutes at one job each), which is outside CI.
   * - code that no test reaches
     - ``make coverage`` gives 99.9 percent of lines and 99.3 percent of branches, and lists what no
       unit testbench or top-level case reaches (verification plan, Code coverage): the saturation
       of the 32-bit counters, the histogram bins and the SNR sum, and the sequencer's stage timer
       at its top value. No test checks these paths.
   * - detector area
     - Not shown to meet the plan's 0.6 to 1.5 M cells. With the branch metrics shared between
       decoders, the detector at 144 lanes projects to 1,435,387 cells, eight decoders of 74,741 and
       a top of 837,459 (build document, Detector area). The projection adds a decoder synthesized
       flat to a top synthesized with stub decoders, because the whole of arx_mlse at 144 lanes does
       not fit in memory alone. The same method gives 1,696,782 cells for the design before the
       change, where ``make synth`` of the whole block measured the detector at 2,170,048 cells, so
       the projection may be low by a similar share. ``make synth`` has not been repeated on the
       changed detector, and its top has no slack figure of its own.
   * - equalizer area
     - The 18-lane synthesis gives 101,781 cells, which projects to about 0.8 M cells at 144 lanes,
       above the plan's 0.25 to 0.45 M.
   * - calibration area
     - arx_tical is 161,411 cells at 144 lanes, most of the plan's 0.2 M cells for all units other
       than the detector and the equalizer. The two slicers add 2 x 170,932 cells.
   * - 144-lane detector testbench
     - Not in CI, because it takes about half an hour to compile. The detector testbench runs at 72
       and 18 lanes, and the detector runs at 144 lanes in every large-build top-level test with
       its checkers on and ``model_match`` comparing its output exactly.
   * - detector invariant in CI
     - ``make model-checks`` runs one million symbols on two cases and allows at most 9
       disagreements, so it catches a true rate of 1.6e-5 or more with 95 percent probability. The
       bound of 1 in 100,000 itself is shown by ``make invariant`` (10 million symbols per case),
       which is outside CI.
   * - formal proof of the four-state ACS step
     - The proof covers the step at two states, as the requirements ask. The four-state step was
       undecided after ten minutes and is not in the target.
   * - ``make synth`` figures and the present RTL
     - ``make synth`` signs off the large build by hierarchical timing with +290 ps (3,826,297
       cells), on the RTL of revision 5310a1e. The detector, the register file, the monitors and the
       clock loop have changed since, and the whole block has not been synthesized again. The time
       of one end-to-end run is about 104 minutes.
   * - slew and capacitance limits at block inputs
     - At the top of ``make synth``, 1,191 model pins of the calibration slices and the free tap
       integrators exceed the libraries' 320 ps slew limit (worst 2,296 ps on ``gain_shift``,
       ``window_log`` and ``offset_shift``), and 26 drivers exceed their capacitance limit (16
       calibration settings in the register file's rx_clk end, 8 in ``u_tical``, 2 in ``u_adapt``).
       These settings fan out unbuffered to every slice or integrator. The fix is a register and
       replicas per group of blocks in the driving unit, which is not yet made. The two broadcasts
       named in the plan (the expected-value table into the decoders and the coefficients into the
       lane groups) meet both limits.
   * - pessimism of hierarchical timing
     - A block timed alone sees neither the constants that the top ties to its inputs nor the slew of
       each instance, so ``make synth-compare`` at 36 lanes found four of 20 boundary pins up to
       33.7 ps pessimistic against flat timing, and none optimistic.
   * - gate-level runs
     - No synthesized netlist of ``arx_top`` has passed a top-level test, and the Icarus reset check
       has not run. ``make gate-sim`` (Verilator) and ``make gate-reset`` (Icarus with the PDK's
       cell models) were stopped by a 6 GB memory limit at 72 lanes, and ``make gate-reset`` also at
       36 lanes. The harness does not run ``arx_top`` at 36 lanes (next row). The one gate-level
       result is ``make gate-reset-yosys GATE_LANES=36``, a reset from unknown state in Yosys's own
       simulator with cells written as their Liberty functions and both clocks on one pin, which
       leaves every control output known (build document, Gate-level runs).
   * - ``arx_sim`` at 36 lanes
     - The harness register table holds the 72 and 144-lane builds only, so the BUILD register check
       fails at 36 lanes, and the sequencer stays in ADC calibration for 30,000 cycles.
   * - monitor counters in a snapshot
     - CNT_WORDS and CNT_PRBS_ERR take a word at the same edge, but CNT_SAT, CNT_DISAGREE and
       CNT_PSEUDO_ERR take it at their own pipeline stage, earlier, so in traffic a snapshot of these
       three covers a slightly different set of words. The monitor checker's rule on the PRBS pair
       (``a_flags_with_words``) only fires when flags fall at the end of a valid run.
   * - relock on the strong-postcursor channel after a cut adaptation stage
     - ``random_long_26`` (small build, seed 3026, 19.81 dB, ``make test-random-long``) does not relock
       within its 70,000-cycle watchdog. A second signal loss cuts the adaptation stage short, and
       after every later timeout frequency acquisition settles its frequency register near zero
       instead of the value of the cold start, so the phase-lock stage times out again. A timeout
       restart keeps the adapted taps and rho, which is the likely cause.
   * - delivered errors after an rx_rst_n pulse under jitter
     - ``random_long_40`` (small build, seed 3040) relocks after the pulse in 24,947 cycles but
       delivers 10 symbol errors at 25.51 dB on the strong-postcursor channel with the jitter tone,
       where none are expected. ``random_long_04`` passes, but its relock took 49,902 cycles with one
       stage timeout.
   * - slicer layout at 8 lanes
     - At 8 lanes the slicer's prefix over the word has 3 of the 7 levels that it has at 72 lanes, so
       its layout timing will not show the critical path of the full word.
   * - fast-corner timing arcs
     - STA reports 28 XOR and XNOR timing arcs that it cannot match between the platform's fast-corner
       and slow-corner libraries (STA-1111). Their effect on the BC figures of the layout has not
       been examined.
