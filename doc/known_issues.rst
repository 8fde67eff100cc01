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
   * - ``make pnr``
     - Fails with a message.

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
   * - mutant rows judged by top-level cases, outside CI
     - A mutant copy of ``arx_sim`` takes 3 to 8 minutes to compile, so the rows of the table stage,
       adaptation, calibration and monitors (M23, M34, M35, M39, M40, M41, M42, M45, M46, all killed
       by their cases) are outside ``make mutants``. M38 and M44 survive their testbenches, and eqy
       proves both equivalent (``make formal-equiv``, about six minutes at one job each), which is
       also outside CI.
   * - code that no test reaches
     - ``make coverage`` gives 99.9 percent of lines and 99.3 percent of branches, and lists what no
       unit testbench or top-level case reaches (verification plan, Code coverage): the saturation
       of the 32-bit counters, the histogram bins and the SNR sum, and the sequencer's stage timer
       at its top value. No test checks these paths.
   * - detector area
     - The detector at 144 lanes projects to 1,435,387 cells, eight decoders of 74,741 and a top of
       837,459 (build document, Detector area), inside the specification's 0.6 to 1.5 M. It is a
       projection from a decoder synthesized flat and a top synthesized with stub decoders, because
       the whole of arx_mlse at 144 lanes does not fit in memory on the shared host. The top has no
       slack figure of its own.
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
   * - ``make synth`` of the whole block, timing
     - A run on a copy with the detector, adaptation and calibration but before the register file
       and monitors synthesized the large build hierarchically in 2 hours 14 minutes (3,834,100
       cells), but the flow's timing report was killed when it reached 19.2 GB, on the 24 GB host
       shared with other jobs, so that run gives no slack and no per-unit table. The earlier run
       without those units closed with +568 ps. This is the second attempt at a whole-block figure
       with the detector, and the units are timed one by one instead (README and build document).
       The register file and monitors were synthesized alone.
