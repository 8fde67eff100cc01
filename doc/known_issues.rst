Known issues
============

This list holds every feature not yet built, every target not yet met and every test that fails. A
line gives the item and its reason.

Some figures name revisions (for example 969c886, 27e55b3 and 3def977) of an earlier line of
development that is not in this repository's log. Its final state was committed again, file for
file, in the commits from e17c5b2 to a3dd0c9, and 969c886 and 27e55b3 have the RTL (but for
one comment) and the harness of a3dd0c9. A revision that ``git log`` does not show is one of these.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and effect
   * - ``make pnr`` passing
     - Seven units pass every check at both corners on their present RTL (README, layout table):
       ``arx_seq``, ``arx_decode``, ``arx_ingress`` (4 lanes), ``arx_slicer`` (8 lanes),
       ``arx_table``, ``arx_mon`` and ``arx_cdr``. ``arx_mlse`` was stopped in detailed routing to
       leave memory for CI. ``arx_retime`` (8 lanes) and the equalizer's lane group
       (``arx_ffe_group``, 3 lanes) are placed but not routed. ``arx_csr``, ``arx_adapt`` and
       ``arx_tical`` (36 lanes) have no layout of their present RTL, which the gain write changed.
       Routers of 5 to 9 GB each and the machine's 24 GB allow two layouts beside other work. The
       equalizer itself is not laid out: its smallest legal size (15 lanes,
       because it takes the previous word's last 15 samples from one input word, and its 16 taps are
       fixed) has 81,737 cells after synthesis, more than one router holds in this machine's memory,
       so its repeated lane group stands in for it and the word-level registers around the groups
       (coefficient sets, Booth digits, correction copies and the sample history) are timed by
       ``make synth`` only.
   * - release
     - No release is made. ``make pnr`` has not passed, and the known-failing cases below include
       links that never reach data valid.
   * - relative branch-metric scale
     - The detector's branch-metric clip (63) and shift (4) are absolute, for the reason given in the
       microarchitecture (Branch-metric scale). Above a signal scale of about 95 the clip cuts the
       metric of a branch one level spacing away, so margins grow less than the square of the scale
       and reliability grades there are lower than the square rule intends. Not measured.
   * - sets that apply over more than one edge
     - The calibration and sequencer sets apply at the commit edge. In the control, clock-loop,
       adaptation and monitor sets, the units still register some fields from the settings in force,
       so these fields apply one edge late (two for ``SREL_THR``), as the table of commit edges in
       the interface specification gives. The register file forms the next value of every setting, but
       brings out only those of the calibration copies and the sequencer thresholds, and
       ``arx_mlse``, ``arx_retime``, ``arx_cdr``, ``arx_adapt`` and ``arx_mon`` take no next values yet.

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - cold starts at twice the harness's analog gain
     - ``cold_gain_double_flat``, ``cold_gain_double_optical``, ``cold_gain_double_postcursor``,
       ``lock_loss_gain_double``, ``lock_loss_double_optical`` and ``lock_loss_double_postcursor``
       fail in both builds. The harness puts the outer level at the cursor
       at 96 LSB, so at twice the gain it is 192 LSB against the ADC's 127, and 44 to 48 percent of the
       ADC samples are at the rails. That is above the calibration's saturation limit of 22 percent
       (``CAL_LEVEL.SAT_MAX``), so every calibration window is discarded and ADC calibration times
       out again and again. No digital gain can undo the ADC's clipping. The cases at half the gain
       pass on all three channels.
   * - ingress clipping after a fall in SNR
     - ``rails_optical_half_low_snr`` fails in both builds. At half the harness's analog gain
       on the optical channel the common gain is set from the window peak at 32 dB and holds from
       the end of ADC calibration, as the interface specification requires. When the SNR then
       steps to 15 dB, 6.9e-4 (small build) and 6.0e-4 (large build) of the ingress output samples
       are at the rails while the ADC, whose largest magnitude is 96 and 93 LSB, clips none, so the
       ingress clips more than the ADC. The same start
       at a steady 32 dB (``rails_optical_half``) clips nothing at either point.
   * - ``trim_recentre`` in the small build
     - Re-centring steps happen and are checked, but with the peak-target calibration the trim sums
       of seed 85 never land exactly on 36 or -35, so the check that the bounds are not one code off
       is not exercised, and the case fails. It passes in the large build.
   * - strong-postcursor channel and the ADC range
     - The harness ADC clips this channel at its analog gain (its largest noiseless samples are
       about 144 LSB against the 8-bit limit of 127, about 12 percent of the samples), and the float
       model does not clip, so below 19 dB this channel's SER is about three times the float
       model's at the same SNR. No target names this channel's accuracy.
   * - ``arx_cdr`` timing at 144 lanes
     - ``make synth-unit UNIT=arx_cdr`` gives -0.8 ps at the slow corner (39,882 cells, revision
       03712ae) on the detector word-sum path from ``s_err`` into the registered sum, whose logic is
       unchanged by the normalization; the same target gave +8.7 ps on revision 3def977. In the
       whole block (``make synth``, revision 969c886) the same path has +449 ps.
   * - equivalent mutants outside CI
     - M38 and M44 survive their testbenches, and eqy proves both equivalent (``make formal-equiv``,
       about six minutes at one job each), which is outside CI.
   * - code that no test reaches
     - ``make coverage`` lists what no unit testbench or top-level case reaches (verification plan,
       Code coverage): the saturation of the 32-bit counters, the histogram bins and the SNR sum, and
       the sequencer's stage timer at its top value. No test checks these paths.
   * - detector area
     - Above the plan's 0.6 to 1.5 M cells. ``make synth`` on revision 0dc803e measured the detector
       at 1,584,087 cells at 144 lanes (build document, Detector area): eight decoders of 96,046 cells
       and 815,719 cells at the top of ``arx_mlse``, mostly the branch-metric sets and the metric
       lines. That is 84,087 cells above the plan after four rounds of cuts (the compare form, the
       branch metrics shared between decoders, the steps without a read margin built without the
       runner-up select, the final ranking without a step module), from 2,170,048 before the sharing.
       The decoder synthesized flat is 73,990 cells, so most of what remains is the cost of keeping
       its add-compare-select steps as modules in the hierarchical flow. A flow that keeps only the
       decoder would need its own timing run, which has not been made.
   * - equalizer area
     - 623,508 cells at 144 lanes in ``make synth`` (revision 0dc803e), after 791,547 before the
       column tree (revision a0c672d), about 173,000 above the plan's 0.25 to 0.45 M.
       A full adder maps to three cells, because the flow's adder map is off, and a partial-product
       bit to about 2.4 cells with its buffers (build document, Equalizer area).
   * - calibration area
     - ``arx_tical`` is 220,006 cells at 144 lanes in ``make synth`` (revision 0dc803e), with the
       peak-target common gain and the copies of its settings per group of slices, more than the
       plan's 0.2 M cells for all units other than the detector and the equalizer. The two slicers
       add 2 x 171,198 cells.
   * - 144-lane detector testbench
     - Not in CI, because it takes about half an hour to compile. The detector testbench runs at 72
       and 18 lanes, and the detector runs at 144 lanes in every large-build top-level test with its
       checkers on and ``model_match`` comparing its output exactly.
   * - detector invariant in CI
     - ``make model-checks`` runs one million symbols on two cases and allows at most 9
       disagreements, so it catches a true rate of 1.6e-5 or more with 95 percent probability. The
       bound of 1 in 100,000 itself is shown by ``make invariant`` (10 million symbols per case),
       which is outside CI.
   * - formal proof of the four-state ACS step
     - The proof covers the step at two states, as the requirements ask. The four-state step was
       undecided after ten minutes and is not in the target.
   * - slew and capacitance limits at block inputs
     - ``make synth`` on revision 0dc803e finds 36 model pins over the libraries' 320 ps slew limit
       (589.9 ps) and one driver over its capacitance limit, all on one net: synthesis merged the six
       copies of the calibration's window-start strobe (``first_group_reg``) into one flip-flop
       driving the 36 slices, although the register carries the ``keep`` attribute that kept every
       other copy. The cause in the flow was not examined. Layout would buffer the net, but the
       copies were meant to make that unnecessary. The reset nets (``rx_rst_sync_n`` at the slicers,
       the calibration slices' and the tap integrators' reset) are waived from both limits while the
       reset is unbuffered, and are counted apart in ``top.rpt`` (build document, Hierarchical
       timing).
   * - pessimism of hierarchical timing
     - A block timed alone sees neither the constants that the top ties to its inputs nor the slew of
       each instance, so ``make synth-compare`` at 36 lanes found four of 20 boundary pins up to
       33.7 ps pessimistic against flat timing, and none optimistic.
   * - gate-level runs
     - The runs use the 36-lane build, because the small build's netlist is beyond both simulators in
       the memory of this machine. ``make gate-synth GATE_LANES=36`` synthesized revision 1e04409
       (build document, Gate-level runs), but ``make gate-sim`` and ``make gate-reset`` have not run
       on that netlist: the reset check was stopped while compiling to leave memory for CI. The RTL
       has changed since (gain write, ingress flags into the timing correction, lock monitor rule),
       and no netlist of it has been made. Their
       passing runs are of the netlist of revision 3def977 with the table stage mended, before the
       loop, calibration and copy changes. ``make gate-reset`` with the PDK's cell models needs about
       12 GB and fits only while no other large job runs.
   * - sequencer testbench seeds outside CI
     - ``arx_seq_tb`` passes its CI seeds 1 to 3 at 72 and 144 lanes. With the lock monitor's rule
       that a window with a word without a timing update cannot lose the lock, seed 7 no longer
       reaches the cover goal of a timeout in every timed stage, and seed 6 misses the goal of a
       window mean on a threshold, as it did before the change. Neither is a failed check.
   * - ``arx_sim`` at 36 lanes
     - It runs through ``make gate-sim-rtl`` when the harness firmware programs
       ``CAL_GAIN.SETTLE_STEP`` 23, a setting found with the calibration of revision 3def977 and not
       checked with the present one. ``make test`` does not run at 36 lanes. ``CAL_LEVEL.LEVEL_MIN``
       now resets to 48 at 36 lanes and the firmware leaves it at its reset, but no run at 36 lanes
       has been made since.
   * - commit of ``PRECODE``, ``BIT_SWAP`` and ``ADAPT_CTRL.FORCE`` in traffic
     - ``commit_fields`` moves every other field of every set in traffic, but keeps these three,
       because a change of them changes the delivered data or replaces the adapted values, and the
       testbench cannot yet find the word at which the data changes.
   * - detector at its layout size
     - With ``LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1`` the word-version delay line is one stage
       deep and its shift selects ``version_reg[-1:0]``. slang rejects this unless run with
       ``--compat=vcs``, which the layout flow uses, so the layout elaborates with a warning.
   * - relative thresholds at the reference scale
     - The resets of the relative thresholds keep today's behaviour at a signal scale of 96 only to
       within one code: ``SREL_THR`` 29 and 37 apply as 21 and 27 (before 22 and 28), ``REL_THR`` 28
       and 71 as 31 and 79 (before 32 and 80).
   * - monitor counters in a snapshot
     - CNT_WORDS and CNT_PRBS_ERR take a word at the same edge, but CNT_SAT, CNT_DISAGREE and
       CNT_PSEUDO_ERR take it at their own pipeline stage, earlier, so in traffic a snapshot of these
       three covers a slightly different set of words. The monitor checker's rule on the PRBS pair
       (``a_flags_with_words``) only fires when flags fall at the end of a valid run.
   * - cold start on the strong-postcursor channel with the jitter tone and the detector off
     - ``random_long_04`` (small build, seed 3004, ``make test-random-long``) reaches no data valid
       within 60,000 cycles of the cold start at 30.27 dB, -97.5 ppm, with the jitter tone and the
       detector off, where the ADC clips 10 percent of the samples (revision 27e55b3). Frequency
       acquisition times out four times. F reaches the line rate within about 2,000 cycles, but its
       means over the 512-cycle windows of the frequency-lock detector differ by 1.9 million
       (0.12 code per cycle) rms from one window to the next, against the quiet threshold of 0.52
       million (``cfg_flock_thr`` of 128), so only 12 percent of the windows are quiet and two in a
       row almost never occur. F wanders at periods of 1,000 to 9,000 cycles, not at the tone, and the
       frequency detector adds about 0.4 million per word to it on this channel (``arx_sim
       --loop-trace``, revision f6515ae). The same scenario reaches data valid without the tone
       (18,293 cycles), with PRBS31 in place of PRBS7 (17,269) and at +97.5 ppm (24,949). The other
       47 seeds of the list pass, among them ``random_long_26`` (a relock after
       a cut adaptation stage with the taps frozen) and ``random_long_40`` (an rx_rst_n pulse under
       the jitter tone), which failed before the loops were normalized and a stage timeout reloaded
       the presets.
   * - word before a saturation burst
     - On the strong-postcursor channel the delivered word just before each rail burst can carry
       errors, which the directed cases do not excuse and the random scenario does. Seen by the
       testbench on revision 3def977, cause not examined.
   * - slicer layout at 8 lanes
     - At 8 lanes the slicer's prefix over the word has 3 of the 7 levels that it has at 72 lanes, so
       its layout timing will not show the critical path of the full word.
   * - fast-corner timing arcs
     - STA reports 28 XOR and XNOR timing arcs that it cannot match between the platform's fast-corner
       and slow-corner libraries (STA-1111). Their effect on the BC figures of the layout has not
       been examined.
