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
   * - monitors (arx_mon)
     - Not built. The PRBS checkers, histograms, SNR estimate and counters are missing, and the
       detector's disagreement count and the ingress saturation count have no consumer yet.
       ``arx_sim`` computes the eye histogram in the testbench and says so.
   * - registers and interrupts (arx_csr)
     - Not built. Every APB access completes with PSLVERR, ``irq`` is low, and every setting is at
       its reset value. Precoding and bit swap cannot be enabled, the detector cannot be disabled,
       and freeze and force of the adaptation groups are tied off, so no preset of rho can be made
       at the top.
   * - register header for software
     - Not written, because the register map does not exist yet.
   * - ``make pnr``
     - Fails with a message.
   * - coverage target
     - Not part of CI yet, because the monitors and the register file are not at the top. The
       ``formal`` target holds only the proof of the add-compare-select step.

Top-level corners not yet testable
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - corner
     - reason
   * - single injected error with precoding on
     - Needs the register file to enable precoding. The decoder formula is checked by its bound
       checker, its unit testbench and the model.
   * - reset of either domain during a register commit, and an access in the first cycle after each
       reset to a register
     - Needs the register file. The access after each reset is tested against the present response
       (PSLVERR, or PREADY low during a pclk reset).
   * - R5 from a preset (flat channel from rho 0.25)
     - Needs a force of rho through the register file. The postcursor case from rho 0 needs no preset.
   * - S5 with a force of taps and targets together
     - Needs the register file. Commits of adapted taps, targets and rho in traffic are replayed to
       the model and match it exactly (``commit_traffic``, ``commit_wrap_plus``, ``commit_wrap_minus``).

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - cold start on the strong-postcursor channel, large build (``cold_postcursor_*``)
     - Fails: no data valid within 60,000 cycles at +150 and -150 ppm. The acquisition settings of
       this revision were tuned on the small build, where all six cold starts pass, and the optical
       channel passes in the large build too. The cause in the large build has not been traced. The
       two cases stay in the suite as known failures.
   * - accuracy on the optical channel (within 0.3 dB of the float model)
     - Missed in the small build: about 19.08 dB at SER 2e-4 against 18.710 dB for the float model
       with the same lane sampling, +0.37 dB (``make sweep BUILD=small CHANNEL=optical``). The point
       above 2e-4 reached 395 errors in its symbol cap, so the figure is interpolated. The loss
       against the float model has not been broken down. The large build was not measured.
   * - jitter target on the optical and strong-postcursor channels
     - Missed in the small build: the detector SER ratio with the tone is 2.57 on the optical
       channel and 2.94 on the strong-postcursor channel at 19.0 dB, 3 million symbols each (flat
       1.50). The timing correction was tuned on the flat channel. The large build was not measured.
   * - strong-postcursor channel below 19 dB
     - The harness ADC clips this channel (its largest noiseless samples are about 144 LSB against
       the 8-bit limit of 127), and the float model does not clip, so its SER is about three times
       the float model's at the same SNR. No target names this channel's accuracy.
   * - long single-level run (``single_level_long``, 60,000 cycles, outside CI)
     - Fails. The clock loop holds its frequency, but its residual frequency error of about 0.1 ppm
       moves the sampling phase by 0.34 to 0.95 UI over the run (0.77 UI in the last small-build
       run, ``make test-top-long``), against the test's bound of 0.25 UI. Symbol errors and a word
       slip follow, which is data corruption. The 8,000-cycle runs in CI pass.
   * - mutants M38, M39, M40 and M42
     - Survive their tests and stay out of ``make mutants``. M38 (detector traceback default) is
       equivalent by reasoning, but both waivers are taken (M22, M36) and no equivalence proof has
       been run. M39 (adaptation force request) cannot be seen at the top while the force inputs are
       tied off. M40 (decision-free rho step) moves rho to about 0.39 on the flat channel and raises
       the detector SER to about 3e-2 at 18 dB, which no case bounds at present. M42 (calibration trim
       re-centring sum) passes every top-level case that was tried. Each needs a sharper test.
   * - mutants of the table stage, adaptation and calibration in CI
     - Their rows are judged by top-level cases, and a mutant copy of ``arx_sim`` takes 3 to 8
       minutes to compile, so M23, M34, M35 and M41 (all killed) are outside ``make mutants``.
   * - detector area
     - One decoder synthesized flat is 294,024 cells (an earlier compare form), so eight decoders come
       to about 2.3 M cells, above the plan's 0.6 to 1.5 M. The 144-lane synthesis of arx_mlse ran
       out of memory and has no figure.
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
   * - ``make synth`` of the whole block
     - Run on a copy taken before the table stage, the detector, adaptation and calibration reached
       the top (build document). A run on a later copy with those units ended in technology mapping
       without a result, so the detector has no synthesized figure at 144 lanes and the figures of
       this revision are unit figures.
   * - CI time
     - ``.ci/run`` took 35 minutes on the 8-core host, above the aim of about 30 minutes, mostly in
       compiling the simulator builds that hold the detector. It was not timed on a 2-core machine.
