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
     - Every unit of ``make pnr`` has passed its own target and the layout check on its present RTL
       (README, layout table), ``arx_cdr`` last, on revision 15ddeaa. The units were run one or two
       at a time and not in one ``make pnr`` call. The BC figures of ``arx_ingress`` and ``arx_slicer`` were taken without wire
       parasitics (BC figures of the layouts). ``make pnr`` does not lay out the whole calibration or
       the whole equalizer. The calibration's skew estimator ``arx_tical_skew`` (65,168 cells in the
       36-lane netlist of revision 94be129) has no size parameter, and the unit's own logic (10,492
       cells) sits around its 36 slices, so only the repeated slice is laid out. The equalizer's
       smallest legal size (15 lanes, because it takes the previous word's last 15 samples from one
       input word, and its 16 taps are fixed) has 81,737 cells after synthesis, more than one router
       holds in this machine's memory, so its repeated lane group stands in for it. The parts that
       are not laid out (the calibration's skew estimator and own logic, and the equalizer's
       coefficient sets, Booth digits, correction copies and sample history) are timed by
       ``make synth`` only. Routers of 5 to 10 GB each and the machine's 24 GB allow two layouts
       beside other work.
   * - release
     - No release is made. The layouts are not one ``make pnr`` run, the calibration's skew estimator
       and the equalizer's word-level logic are not laid out, the gate-level cold start
       (``make gate-sim``) has no result on the present RTL (gate-level runs), ``make synth`` finds
       one net over the slew limit (slew and capacitance limits at block inputs), and ``.ci/run``
       has not been timed on two cores of an otherwise idle host.
   * - relative branch-metric scale
     - The detector's branch-metric clip (63) and shift (4) are absolute, for the reason given in the
       microarchitecture (Branch-metric scale). Above a signal scale of about 95 the clip cuts the
       metric of a branch one level spacing away, so margins grow less than the square of the scale
       and reliability grades there are lower than the square rule intends. ``make grades``
       (build document, Reliability grades) finds the grades in order on the flat channel at a
       scale of 113 (small build) and 115 (large build) after a gain write of 1.25 with the
       background gain step off, with each grade's SER within 8.5 percent of its figure at the
       nominal scale (revision 658b24e). The optical channel reaches only 93 and 94 after the same
       write, so the clip is not
       measured on it.

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - inputs above the input range
     - At twice the harness's analog gain the outer level at the cursor is 192 LSB against the ADC's
       127, and 43 to 48 percent of the ADC samples are at the rails (harness of revision 0e8f2c8,
       the cases below). No digital receiver can undo
       that clipping, so the interface specification now states an input range (Input range) and
       what the block does above it. ``cold_gain_double_flat``, ``cold_gain_double_optical``,
       ``cold_gain_double_postcursor``, ``lock_loss_gain_double``, ``lock_loss_double_optical`` and
       ``lock_loss_double_postcursor`` keep their conditions but no longer expect data valid at that
       gain. They check the specified behaviour (timeouts counted, ``TIMEOUT`` raised, no data valid,
       no lock) and then data valid within 60,000 cycles of the gain's return to 1.0, with every word
       PRBS-checked. The block has no status bit or interrupt of its own for an input out of range,
       so firmware must infer it from ``TIMEOUT``, ``ST_DISCARDS.CAL`` and ``CNT_SAT``.
   * - ingress clipping after a fall in SNR
     - The common gain is set from the window peak during ADC calibration and held afterwards, so
       a later rise of the noise or of the amplitude clips at the ingress although the ADC clips
       nothing. The background gain step (microarchitecture specification, Background gain step)
       lowers the gain in steps of 0.8125 while the window peak stays at the rails, but it can only
       react to windows that have already clipped, and it waits up to five windows between steps.
       A sudden fall in SNR therefore still clips at the ingress for a few windows. In the large
       build ``rails_optical_half_low_snr`` takes its step 939 cycles after the SNR falls to 15 dB,
       and 2.7e-5 of the ingress samples from data valid on are at the rails against none at the
       ADC (revision 94be129). The rail checks of ``rails_optical_half_low_snr`` and
       ``rails_optical_ramp`` count from 10,240 cycles after the SNR step or the end of the ramp,
       and both cases pass in both builds. The gain is not raised again before the next bring-up.
   * - ``rails_optical_half_low_snr`` shows no reaction to the fall in SNR
     - A step can be taken in every stage after ADC calibration, as a gain write can. In the small
       build at seed 120 the window peak is still at the rails while the sampling phase drifts in
       frequency acquisition, and the only step is taken there (cycle 5,904), long before the SNR
       falls to 15 dB. The ingress then clips nothing over the whole run (largest ingress magnitude
       120 against 97 at the ADC, revision 94be129), so the case does not show the reaction to the fall. The reaction
       in traffic is shown by ``rails_optical_ramp``, whose step is taken 10,667 cycles (small
       build) and 9,131 cycles (large build) into the ramp. Holding the step until data valid would keep the calibrated gain through the bring-up.
   * - strong-postcursor channel and the ADC range
     - At the harness's analog gain this channel sits at the top of the input range: its largest
       noiseless samples at the cursor phase are 144 LSB against the 8-bit limit of 127, and about
       12 percent of the samples are at the rails (harness of revision 90c1810). The float model does not clip, so below 19 dB
       this channel's SER is about three times the float model's at the same SNR. No target names
       this channel's accuracy.
   * - frequency lock at a steady wrong rate
     - The frequency-lock rule only sees whether the code rate has stopped moving, so it also accepts
       a loop that slips at a steady rate. On the strong-postcursor channel under the jitter tone the
       bias of the TED can hold F away from the line rate. In the first frequency acquisition of
       ``flock_tone_postcursor_minus_det_on`` (small build, ``arx_sim --loop-trace``, revision
       eb1a416) F settled near 1.05 code per cycle against 0.69 for the line rate while the phase
       slipped by about 0.004 UI per cycle. On revision 69f6fb7 (the same run, before the registered
       code step and the leading-one cell of the clock loop) the flag rises in that state after
       12,306 cycles of frequency acquisition, the tracking gains of phase lock pull the loop to the
       line rate, and the run reaches data valid at 28,036 cycles. A rule on the rotation of the
       phase error would refuse such a lock, and none is built.
   * - equivalent mutants outside CI
     - M38 and M44 survive their testbenches, and eqy proves both equivalent (``make formal-equiv``,
       about six minutes at one job each), which is outside CI.
   * - code that no test reaches
     - ``make coverage`` lists what no unit testbench or top-level case reaches (verification plan,
       Code coverage): the saturation of the 32-bit counters, the histogram bins and the SNR sum, the
       background gain step's window count at its top value and the calibration's mean magnitude at
       255. No test checks these paths.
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
     - 623,508 cells at 144 lanes in ``make synth`` (revision 0dc803e), about 173,500 above the
       plan's 0.25 to 0.45 M.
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
     - ``make synth`` on revision 15ddeaa, whose RTL is that of the present revision, finds 15 model
       pins over the libraries' 320 ps slew limit (437.7 ps), all on one net, ``u_adapt/load_group[0]``,
       which drives the 15 free tap integrators of ``arx_adapt``, and no driver over its capacitance
       limit. That net is not yet replicated. The calibration's window-start strobe, whose six copies
       synthesis merged in the run of revision 0dc803e (36 pins at 589.9 ps), is no longer over the
       limit, because the flow now splits kept registers into single bits before synthesis (build
       document, Synthesis).
       The reset nets (``rx_rst_sync_n`` at the slicers,
       the calibration slices' and the tap integrators' reset) are waived from both limits while the
       reset is unbuffered, and are counted apart in ``top.rpt`` (build document, Hierarchical
       timing).
   * - ``.ci/run`` on two cores
     - The limit is 90 minutes. Pinned to two cores, revision 94be129 passed every step in 164
       minutes (9,828 s) while the other six cores ran layouts, synthesis and measurements at about
       twice their number of jobs, and revision 3fd2891 passed in 79 minutes beside a lighter load
       (build document, Continuous integration). Every step of the later run took 1.4 to 2.5 times
       as long with the same cases, so the figure is taken as a result of the load, but no run on
       two cores of an otherwise idle host has been made to show it.
   * - pessimism of hierarchical timing
     - A block timed alone sees neither the constants that the top ties to its inputs nor the slew of
       each instance, so ``make synth-compare`` at 36 lanes (revision 1f5fd85) found four of 20 boundary pins up to
       33.7 ps pessimistic against flat timing, and none optimistic.
   * - gate-level runs
     - The runs use the 36-lane build, because the small build's netlist is beyond both simulators in
       the memory of this machine. ``make gate-synth GATE_LANES=36`` synthesized revision 94be129
       (326,773 gates and 90,162 flip-flops in 82 min and 1.6 GB), and ``make gate-reset-yosys``
       passed on that netlist in 4 min 20 s and 5.7 GB, with every control output known. On revision
       15ddeaa, whose RTL is the same, ``make gate-reset`` passed beside only the verilation of ``make gate-sim``: Icarus
       compiled the netlist with the PDK's cell models in about 2 minutes and the run took about
       2 minutes, with every bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``,
       ``s_apb_pready`` and ``s_apb_pslverr`` known after reset. ``make gate-sim`` fails on the same
       netlist while it compiles the harness: ``link.cpp`` and ``gain.cpp`` read internal signals of
       the RTL (``gain_steps``, ``slicer_err``, the clock loop's trace signals) that neither the
       netlist nor its observation points (``dv/gate/observe.py``) provide, and no switch leaves
       them out, so the gate-level cold start has no result.
       ``make gate-sim-rtl`` passed at 36 lanes on revision 7f02eea, whose RTL is that of the
       present revision (``arx_sim`` at 36 lanes).
   * - sequencer testbench seeds outside CI
     - ``arx_seq_tb`` passes its CI seeds 1 to 3 at 72 and 144 lanes. With the lock monitor's rule
       that a window with a word without a timing update cannot lose the lock, seed 7 no longer
       reaches the cover goal of a timeout in every timed stage, and seed 6 misses the goal of a
       window mean on a threshold, as it did before the change. Neither is a failed check.
   * - ``arx_sim`` at 36 lanes
     - ``make test`` does not run at 36 lanes, and the only run there is the cold start of
       ``make gate-sim-rtl`` (flat channel, +150 ppm). With ``CAL_LEVEL.LEVEL_MIN`` at its reset of
       48 and ``CAL_GAIN.SETTLE_STEP`` 23 from the harness firmware, it passed on revision 7f02eea
       with the model checked, and so did four more seeds. Data valid came at 21,877 to 23,413
       cycles, with no calibration timeout and no error (build document, Harness at 36 lanes).
   * - switch word of a ``PRECODE`` or ``BIT_SWAP`` commit
     - The interface specification puts the first word of the new setting at edge N + 1, but N
       cannot be seen at the ports, so ``commit_data_fields`` checks the switch word only against
       the bound from the bus, which spans 14 or 15 words at 100 MHz and 368.9 MHz. In every
       switch of its runs on revision e7cac7a (its line of the directed list through
       ``run_top.sh``, both builds) the word came 4 edges after the first access edge of the
       ``COMMIT`` write. The case runs without the model, which would take the control set
       before the switch word is known.
   * - relative thresholds at the reference scale
     - The resets of the relative thresholds keep today's behaviour at a signal scale of 96 only to
       within one code: ``SREL_THR`` 29 and 37 apply as 21 and 27 (before 22 and 28), ``REL_THR`` 28
       and 71 as 31 and 79 (before 32 and 80).
   * - BC figures of the layouts
     - Before revision 60fa3a2 the corner report read the extracted parasitics for WC only, so the BC
       setup and hold of ``arx_ingress`` and ``arx_slicer`` (revision 1e04409) were taken without
       wire parasitics at BC. On ``arx_decode`` the parasitics lowered the BC hold slack from +74.3
       to +68.4 ps and the BC setup slack from +1,958.9 to +1,939.4 ps. The two units need their
       layout run again, which was started for ``arx_slicer`` on revision 94be129 and stopped before
       detailed routing to leave memory for the clock loop's layout.
   * - slicer layout at 8 lanes
     - At 8 lanes the slicer's prefix over the word has 3 of the 7 levels that it has at 72 lanes, so
       its layout timing will not show the critical path of the full word.
