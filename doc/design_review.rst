Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and
a second reading of the plan against the requirements followed. Each row gives the failing case, its
severity, the fix or the reason for none, and the test or run that covers it. The last column says
whether that test or run has been done on the design as it stands.

.. list-table:: Findings
   :header-rows: 1
   :widths: 5 30 7 28 18 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - R1
     - At 15 cycles of loop delay the jitter tone (0.2 UIpp at 1/20,000 of the symbol rate, 0.045 rad
       per cycle in the large build) passes the clock loop with error transfer near 1.0, leaving
       about 0.1 UI of sampling error.
     - high
     - The timing path is pipelined to nine cycles including the interpolator model. The float model
       measures the jitter SER ratio against loop delay before the loop is tuned.
     - ``make jitter-study``; ``arx_sim --sj 0.2,20000 --ppm 150`` against the jitter-free run
     - run: ``make jitter-study`` gives a ratio of 4.0 at nine cycles in the large build. At the
       detector output the RTL with timing correction and the loop gains normalized by the signal
       scale measures 1.09, 1.15 and 0.80 on the flat, optical and strong-postcursor channels in the
       small build and 1.15, 1.11 and 0.99 in the large build (``make jitter`` and the same runs with
       ``--channel``, revision 3fd2891). Frequency lock under the tone is T8
   * - R2
     - A four-way ACS step with its branch metric computed in the same stage does not fit two steps in
       2.71 ns.
     - high
     - Branch metrics registered one stage ahead, 8-bit branch metrics, six parallel compares per
       state, or the two-step look-ahead form.
     - synthesis of one decoder stage at the slow corner, then ``make synth``
     - run: one decoder stage of two steps synthesized at the slow corner inside a register wrapper
       (the ``synth-unit`` recipe in a separate folder), 11,593 cells and +1,142 ps, so two sequential
       steps close without the look-ahead form. ``make synth`` of the whole large build with the
       branch metrics shared between decoders gives +922 ps inside the decoders and +909 ps on the
       detector's paths at the top (revision 0dc803e)
   * - R3
     - The path-metric width rule was one bit short: two candidates can differ by twice the largest
       branch metric, so a difference of 25,345 wraps and the worse path survives while the spread
       assertion passes.
     - high
     - Width chosen so that twice the largest branch metric is below half the modulo range, and every
       compare is asserted.
     - directed saturation burst with rho at its cap, assertions on in every test
     - run: the stage checkers assert the spread and every candidate difference on every step of
       every decoder in the detector testbench (rails, saturation bursts and rho at its cap among its
       phases) and in every top-level test; ``make formal`` proves the step at two states.
       ``rho_cap_burst`` forces rho to its cap and c(+1) to a 0.75 postcursor through the registers
       and runs three saturation bursts at the top with the checkers on, in both builds
   * - R4
     - Sliding-block decisions stop matching full-length Viterbi above rho of about 0.78.
     - high
     - rho is clamped to a programmed maximum (reset 0.75) in the RTL and the float model.
     - invariant run on the strong-postcursor channel with rho at its cap
     - run: ``make invariant`` gives 0 disagreements in 10 million symbols with rho at its cap on the
       strong-postcursor channel, and 0 on the three channels at their adapted rho
   * - R5
     - rho and the FFE tap c(+1) follow almost the same sign statistic, so their split follows the
       presets.
     - high
     - c(+1) is held in a programmed window like c(-1), so rho owns the first postcursor.
     - postcursor channel from rho preset 0, flat channel from preset 0.25
     - run: in the float model (``--rho-study``) rho reaches 0.50 from 0 on the postcursor channel
       and returns within 0.01 of 0 from 0.25 on the flat channel. In the RTL, ``rho_preset_flat``
       forces rho to 0.25 through the registers, releases it and ends within 0.024 of 0 in both
       builds, ``rho_flat`` does the same at 18 dB and bounds rho when the decision-free phase ends,
       and ``rho_postcursor`` (``make test-top-long``) ends at 0.539 in the small build and
       0.531 in the large build from a forced 0, within 0.05 of the float model's 0.50
   * - R6
     - The classic Mueller-Muller product mixes slices s and s-1, so a skew alternating between even
       and odd slices is never trimmed.
     - high
     - The product e[n](d[n-1] - d[n+1]) is credited to the slice of its error.
     - flat channel with alternating skew of up to 0.05 UI, trims converging
     - run: ``skew_alternate`` in both builds and ``skew_alternate_long`` (``make test-top-long``,
       small build) converge the trims and meet the SER bound from 10,000 cycles after data valid
   * - R7
     - With independent one-code steps the mean skew trim random-walks to the rails, and offsets and
       gains measured against the all-slice mean drift the same way.
     - medium
     - Trims are re-centred when their mean reaches one code, offset is referenced to zero and gain to
       a programmed mean magnitude.
     - long background-calibration run with trim mean and extremes checked
     - run: ``trim_centre`` in both builds and ``trim_centre_long`` (40 million symbols, small build)
       keep the mean trim within one code and every trim off the rails, and ``trim_recentre``
       checks every re-centring in both directions against the exact rule, in both builds
   * - R8
     - Toggle handshakes break on a reset of one end alone (a pclk reset after an odd number of commits
       commits reset values, an rx_clk reset takes a resting toggle for a request).
     - high
     - Each end reloads its last-seen register from the synchronized toggle of the other end,
       synchronizer flops are not reset, requests in flight complete with PSLVERR, and a sticky bit
       reports an rx_clk-domain reset. See also S4.
     - reset of each domain alone after odd and even commits, during a commit, and an access in the
       first cycle after each reset
     - run: the register-file testbench draws resets of each domain at random against a model
       written from the specification, over four clock ratios, including during commits, commands
       and indirect reads, with an access in the first pclk cycle after every reset, and ``make
       formal`` proves at the rx_clk end that a commit lands whole or not at all. At the top,
       ``reset_rx_odd``, ``reset_rx_even``, ``reset_p_odd``, ``reset_p_even``, ``reset_rx_commit``
       and ``reset_p_commit`` pass in both builds
   * - R9
     - The detector and equalizer are far larger than first estimated, and a reduced size with 36
       lanes still cannot be routed in an hour.
     - high
     - Area table corrected, repeated modules synthesized once, arx_ffe and arx_mlse take reduced-size
       parameters for layout.
     - ``make synth`` on the large build, ``make pnr`` on the small build unit by unit
     - partly run: ``make synth`` synthesizes every unique module once and times the large build
       hierarchically. On revision 0dc803e it gives 3,112,789 cells and +518 ps, with the detector
       at 1,584,087 cells after its branch metrics were shared and its runner-up selects cut
       (2,170,048 before), still above the plan (known issues). ``make pnr`` lays out the small
       build unit by unit at the sizes of the build document, and seven units pass it on their
       present RTL (``arx_seq``, ``arx_decode``, ``arx_ingress``, ``arx_slicer``, ``arx_mon``,
       ``arx_csr`` and the equalizer's lane group). The equalizer's smallest legal size is 15 lanes,
       81,737 cells, which has not been laid out
   * - R10
     - An rx_clk reset alone returns the phase code to its reset value, a step of up to 32 codes.
     - medium
     - Accepted and specified in the interface specification (Resets). A soft relock keeps the code.
     - rx_clk reset in mid-traffic with relock, code known after reset
     - run: ``reset_rx`` top-level test in both builds checks the code known and at 0 after reset and the relock
   * - S1
     - The plan's theoretical PAM4 SER, 1.5 erfc(sqrt(SNR/10)), is twice the true value. A receiver
       needing 18.80 dB at SER 2e-4 is 0.57 dB from the true curve but only 0.17 dB from the plan's.
     - high
     - Theory is 0.75 erfc(sqrt(SNR/10)) in the float model and the testbench, checked against a
       Monte Carlo count of ideal PAM4 decisions.
     - ``python3 model/arx_float.py --check-theory``
     - run: passes, and the old formula is rejected at both test points
   * - S2
     - Offset and gain calibration running through a long single-level run drives every slice mean
       toward the repeated level, moving the offsets by more than half a level spacing.
     - high
     - Calibration estimates are accumulated per window and a window is discarded when a level is
       under-represented or saturation is excessive. The same rule applies to skew.
     - single-level run of 1,000 cycles followed by data, with calibration on
     - run: ``single_level_top`` and ``single_level_inner`` (8,000-cycle runs) leave every offset,
       gain, trim, tap, target and rho unchanged in both builds, and ``cal_sat_discard`` checks
       that windows over the saturation limit are discarded, counted and leave the corrections
       unchanged
   * - S3
     - Neither the equalized timing path nor the short ingress-output detector reaches the five cycles
       of delay that the jitter target needs.
     - high
     - Feed-forward timing correction: each word is corrected by its own measured residual timing error before the final decisions, outside the loop, so it costs latency but no loop delay. Large-build frequency acquisition got a rotational frequency detector, because the nine-cycle loop alone pulls in only about 110 ppm.
     - ``make jitter-study``
     - run: with the loop and correction gains normalized by the signal scale, ratios of 0.97 to 1.24 on the three channels in both builds (``make jitter`` and the same runs with ``--channel``, revision 4f7033a), against 4.0 for the loop alone in the float model (R1)
   * - S4
     - A pclk reset alone resets the outgoing request toggle, so after an odd number of commits the
       rx_clk end sees a change and loads the shadow set at its defaults.
     - high
     - A reset is sent across as an acknowledged link-down request, and shadow data and outgoing
       toggles clear only after the other end has realigned.
     - pclk reset alone after odd and even commits
     - run: ``reset_p_odd`` and ``reset_p_even`` commit ``BIT_SWAP`` before the pclk reset and the
       data stays correct through it, and ``reset_p_det_off`` keeps the detector disabled through
       it, checked against the model. See R8 for the register-file testbench
   * - S5
     - A force that changes taps and level targets together reaches decoder windows already in flight,
       so old samples are detected against the new table.
     - high
     - The target and rho change is aligned with the first word equalized by the new taps, and the
       detector carries a table version with each word and keeps both tables until the old words drain.
     - forced change of taps and targets together with adaptation frozen, compared with the model
     - run: adapted commits of taps, targets and rho in traffic are replayed to the model and match
       it exactly at the equalizer, the timing correction and the detector (``commit_traffic``,
       ``commit_wrap_*``). ``force_together`` forces taps, targets and rho in one commit in traffic
       and checks that they reach the same word, against the model and the PRBS count, and
       ``force_release`` forces the targets with adaptation frozen and checks every commit, in
       both builds
   * - T1
     - Normalizing the adaptation steps by the signal scale brings the amplitude dependence back:
       at twice the amplitude the targets converge four times slower and the adaptation stage times
       out.
     - high
     - Only the timing detector and correction gains are normalized by the outer target, and the
       level-target step scales with it.
     - cold starts on all three channels at half the analog gain of the harness and at the top of
       the input range, and starts at twice the gain, which is above it
     - run (revision 4f7033a, and 0e8f2c8 for the cases at and above the top of the input range):
       the timing detector and correction gains are normalized by the
       reciprocal of the signal scale and the target step by its leading one. ``cold_gain_half_*``
       reach data valid on all three channels in both builds. At twice the harness's gain the ADC
       itself puts 43 to 48 percent of its samples at the rails, which no digital receiver can
       undo, so that gain is outside the input range that the interface specification now states
       (Input range). ``cold_gain_double_*``, ``lock_loss_gain_double``,
       ``lock_loss_double_optical`` and ``lock_loss_double_postcursor`` therefore keep their
       conditions but no longer expect data valid at that gain. They check the specified behaviour
       above the range and then data valid within 60,000 cycles of the gain's return to 1.0, and
       ``cold_top_*`` start at the top of the range. Just above the top the data are no longer
       clean: an analog gain of 1.15 on the optical channel (noiseless peak 162 LSB, 10.6 percent
       at the rails) gave an SER of 6.1e-5 at 32 dB, and 1.10 on the strong-postcursor channel (peak
       158 LSB, 15.5 percent) gave 1.7e-2 (``arx_sim`` with the options of cold_top_*, small build,
       seeds 123 and 124, about 407,000 symbols each, harness of revision d8838d5)
   * - T2
     - Amplitude-bound thresholds kept in LSB let a low-SNR sweep point drop valid or hide a real
       lock loss once the calibration no longer sets the amplitude.
     - high
     - Lock-monitor and reliability thresholds and the branch-metric scale are defined relative to
       the outer target.
     - a sweep to 15 dB on every channel with no lock loss, and a forced SNR drop at each analog gain
     - run (revision 4f7033a): lock, unlock, phase-lock, reliability and pseudo-error thresholds
       apply relative to the signal scale. ``low_snr_*`` hold valid at 15 dB on every channel and
       ``lock_loss_gain_half`` and ``lock_loss_gain_unit`` raise lock loss, and
       ``lock_loss_gain_double`` does so once its gain has returned to 1.0 (T1). The branch-metric
       scale stays absolute (known issues), and ``make grades`` finds the reliability grades in order
       on the flat channel at a signal scale of 113 and 115 in the small and large builds, with the
       background gain step off (revision 658b24e)
   * - T3
     - Calibration that keeps adjusting through frozen adaptation moves the gains during a long
       outer-level run or a saturation burst.
     - high
     - Offset and gain windows are discarded by adaptation's rules, and the common gain holds once
       ADC calibration ends.
     - single-level runs at the outer and inner levels and saturation bursts on the strong-postcursor
       channel, corrections unchanged across the event
     - run (revision 4f7033a): the common gain holds from the end of ADC calibration, and
       ``cal_hold_outer``, ``cal_hold_inner`` and ``cal_hold_burst`` read every offset and gain before
       and after the event on the strong-postcursor channel and find them unchanged. The burst case
       passes. The two single-level cases failed on the clock loop's phase drift in the 9,000-cycle
       run and a slip after it. The hold is now the rate measured on the loop's own phase
       (microarchitecture, Frequency hold), and a lock-monitor window with a word that gave the
       clock loop no update cannot lose the lock. Both cases pass in the small build, where the runs
       move the sampling phase by 0.003 UI (``make test-top``, revision f73b476). A
       gain written through the registers is built (microarchitecture, Gain write), and its
       top-level cases ``cal_gain_write`` and ``cal_gain_refused`` pass in both builds. A held gain
       clips at the ingress when the noise or the amplitude rises later, which T9 takes up. The
       saturation bursts of ``cal_hold_burst`` take no background step.
   * - T4
     - A clip-rate servo cannot keep calibration from clipping, because at a negligible clip rate it
       sees too few clips to converge.
     - medium
     - The common gain follows a peak target below full scale.
     - optical channel, clipped fraction at the ingress output no higher than at the ADC
     - run (revision 4f7033a): the common gain follows the window peak against a target of 124, and
       ``rails_optical`` finds no ingress sample at the rails against 3.4 percent at the ADC (small
       build) and 3.6 percent (large build)
   * - T5
     - Extracted timing models are optimistic on heavily loaded broadcast nets, and hold between
       blocks is not checked.
     - medium
     - Models are taken at the worst slew seen at the top, slew and capacitance limits are checked at
       the model pins, and broadcasts are registered and replicated where they fail. ``make synth``
       checks setup only, and ``make pnr`` checks hold.
     - ``make synth`` report with the slew and capacitance sections on the model pins
     - run: ``make synth`` takes each model at the slowest slew that any instance sees and fails on a
       slower one. On revision 0dc803e the decoders' inputs see at most 134.9 ps, within the 320 ps
       limit. With the equalizer's correction word copied per lane group, the tap steps per
       integrator and the calibration settings per group of six slices, and their flip-flops kept,
       36 pins and one driver remain over the limits, all on the calibration's window-start strobe,
       whose copies synthesis merged. The merge came from Yosys folding a register whose bits are
       one signal, and since revision 85b92c1 the synthesis script splits kept registers into single
       flip-flops, which keeps the six copies (``make synth-unit UNIT=arx_tical UNIT_LANES=36``).
       ``make synth`` has not been run since (known issues). ``make synth-compare`` at 36 lanes found the models never optimistic against
       flat timing
   * - T6
     - The calibration's copies of its settings per group of six slices, ``LOCK_THR``,
       ``UNLOCK_THR``, ``TED_THR`` and ``PE_THR`` took effect one rx_clk cycle after the other
       fields of their set, so a commit was not atomic.
     - high
     - The rx_clk end of the register file brings out the value that every setting takes at the
       coming edge, and the copies and products register it. Every field of a set applies at one
       edge, the commit edge for every set but ``MON``, which applies one edge later (interface
       specification, Commit edges).
     - ``commit_fields``, the commit-edge assertions of the bound checkers and ``copy_whole`` of
       ``make formal`` (verification plan, Commit edges)
     - run: in the CI run of revision 38714b8 ``commit_fields`` passes in both builds with every
       checker on, and ``make formal`` passes. On revision e7cac7a ``commit_data_fields`` changes
       ``PRECODE`` and ``BIT_SWAP`` in traffic and the force cases force and release each group, and
       all four pass in both builds. The switch word is checked only within the bound from the bus
       (known issues)
   * - T7
     - ``CNT_SAT``, ``CNT_DISAGREE`` and ``CNT_PSEUDO_ERR`` took a word at their own pipeline
       stages, so a snapshot in traffic covered other words for them than for ``CNT_WORDS`` and
       ``CNT_PRBS_ERR``.
     - high
     - Every counter takes the delivered word at the edge at which ``CNT_WORDS`` counts it, the
       three counters through delay lines (microarchitecture, Monitors).
     - ``snapshot_counts`` and every case with the model, and the counter assertions of
       ``arx_mon_sva``
     - run: the counters equal the testbench's counts over the words of ``CNT_WORDS`` at every
       checked snapshot and at the end of the run, in both builds, and ``snapshot_counts`` passes
       in the CI run of revision 38714b8
   * - T8
     - Under the jitter tone the 512-cycle window means of F differed from one window to the next by
       far more than the quiet threshold, so ``random_long_04`` (strong-postcursor channel,
       -97.5 ppm, detector off) never declared frequency lock and never reached data valid.
     - high
     - Frequency lock compares the code advance of successive windows, 2,048 cycles at reset,
       against a limit on the drift of the code rate. A loop whose rate still drifts is refused,
       and the wander of the loop under the tone stays inside the limit (microarchitecture,
       Frequency lock).
     - ``flock_tone_*`` (cold starts under the tone on every channel at +150 and -150 ppm, detector
       on and off, and the link of ``random_long_04``), ``random_long_04`` in ``make
       test-random-long`` and the drift phases of the clock-loop testbench
     - run (revision 3fd2891): the twelve cold starts reach data valid in 20,341 to 34,022 cycles in
       the small build and 21,365 to 27,509 in the large build, and ``make test-random-long
       BUILD=small`` passes all 48 seeds, ``random_long_04`` among them. On revision 61e3a77 the
       long list passes all 48 seeds in both builds. A lock at a steady wrong rate is still
       accepted (known issues)
   * - T9
     - ``rails_optical_half_low_snr`` failed. The common gain holds from the end of ADC calibration
       (T3), so noise added later clipped at the ingress where the ADC clipped nothing.
     - high
     - A background step lowers the common gain and the level targets by 0.8125 at one word through
       the gain-write path while the window peak stays at a limit near full scale, with hysteresis
       and a rate limit, and not while the targets are frozen or forced. The gain is never stepped
       up (microarchitecture, Background gain step).
     - ``rails_optical_half_low_snr``, ``rails_optical_ramp`` (a rise of 1.3 in the analog gain in
       traffic) and the step assertions of ``arx_gain_sva``
     - run: from 10,240 cycles after the fall or the end of the rise the ingress has no sample at
       the rails in both cases and both builds (revision 73107d9). Both cases pass in both builds on
       revision 3fd2891, each with one step, and ``rails_optical_ramp`` delivers no error in the
       rise. In the small build
       the only step of ``rails_optical_half_low_snr`` comes in frequency acquisition, before the
       fall, so only ``rails_optical_ramp`` shows the reaction in traffic (known issues)
   * - T10
     - The delivered word before a saturation burst can carry errors. The random scenario excused it
       and the directed cases did not, so the checks followed two rules.
     - high
     - The interface specification (Input range) gives the delivered words that a burst may corrupt,
       those formed from its samples. For a burst of ADC words b to e they are words b - 2 to e + 3
       while the detector delivers and b - 1 to e + 2 while the final slicer does. Every check,
       directed and random, leaves out exactly these, and an error in any other word fails.
     - ``saturation_burst``, ``irq_saturation``, ``rho_cap_burst``, ``cal_sat_discard``,
       ``cal_hold_burst``, ``snapshot_counts`` and the random bursts
     - run: every case passes in both builds in the CI run of revision 38714b8, and the 48 long
       random seeds pass in the small build on revision 3fd2891

The 200G build (288 lanes, 106.25 GBd) was reviewed against the requirements, the plan and the
specification in the same way. Its findings are below.

.. list-table:: Findings of the 200G build
   :header-rows: 1
   :widths: 5 30 7 28 18 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - U1
     - The code step of ``arx_cdr`` is 4 bits. With the slew limit raised to 8 codes for 288 lanes, a
       demand of 8 gives 4'b1000, which is -8, so the code runs backwards at the limit while the
       harness's slew check still passes.
     - high
     - The slew limit is the parameter ``SLEW_LIMIT`` of ``arx_cdr`` (8 above 144 lanes, 4 at 72 and
       144), and the step, the frequency-lock window advance and the harness's slew checks are sized
       from it.
     - the clock-loop testbench at 288 lanes, whose case holds the demand at the limit and beyond in
       both directions, and the checker ``slew_at_limit``; 200G cold starts at +150 and -150 ppm
     - run: the testbench passes at 72, 144 and 288 lanes (seeds 1 to 3). On the RTL before the
       change its case fails at cycle 6 (step 4 where 8 is expected), and with only the clamp raised
       to 8 it sees -8. The 200G cold starts at +150 and -150 ppm on the three channels reach data
       valid (200G suite, revision 25453a6)
   * - U2
     - The adaptation's saturation limit resets to 16,384 in every build, so on the strong-postcursor
       channel nearly every 512-cycle window at 288 lanes (16,800 to 19,600 clipped samples) is
       discarded and the adaptation stage times out.
     - high
     - ``ADAPT_SAT.SAT_MAX`` resets to 32,768 at 288 lanes and stays 16,384 at 72 and 144. Every
       reset of the register map can hold a 200G value beside the large and small ones.
     - the adaptation testbench compares the map's reset with the specification's value for the
       lane count; 200G cold starts on the strong-postcursor channel at both signs of ppm
     - run: the testbench passes at 72, 144 and 288 lanes, and ``cold_postcursor_plus`` and
       ``cold_postcursor_minus`` of the 200G suite reach data valid (revision 25453a6)
   * - U3
     - ``BUILD.DECODERS`` is 4 bits, so 16 decoders read as 0.
     - low
     - The field is 5 bits (16:12).
     - register-file testbench at 288 lanes; ``build_read`` of the 200G suite
     - run: the register-file testbench passes at 72, 144 and 288 lanes, and ``build_read`` passes
       in the 200G suite (revision 25453a6)
   * - U4
     - The monitor draws its lane as (r x ``LANES``) >> 8 from 8 bits of its generator, so at 288
       lanes it never reaches the lanes of slices 4, 13, 22 and 31.
     - low
     - Above 256 lanes the draw takes 16 bits. The 8-bit draw stays at 72 and 144 lanes, so those
       builds sample the same lanes as before.
     - monitor testbench at 288 lanes: every lane drawn for the histograms and for the SNR
     - run: passes at 72, 144 and 288 lanes. With the 8-bit draw at 288 lanes it fails (lane 8 never
       drawn)
   * - U5
     - CI would run no check at 288 lanes, so faults like U1, U3 and U4 would land with CI green.
     - medium
     - CI lints and elaborates the 200G build and runs the clock-loop, register-file, slicer,
       adaptation and monitor testbenches at 288 lanes (``make test-unit BUILD=200g``).
     - CI log
     - run: see the build document (Continuous integration)

The slope of the 200G timing correction was reviewed in the same way before its RTL was written.

.. list-table:: Findings of the 200G timing correction
   :header-rows: 1
   :widths: 5 30 7 28 18 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - V1
     - A slope of odd weights on differences, the sum of w[k] (T[d[n+k]] - T[d[n-k]]), has no term
       at offset 0, while the derivative of a pulse with a postcursor is not odd about the cursor.
       With rho 0.49 and every neighbour at 96 around a symbol at -96 every difference is 0, so 4 to
       8 LSB stay uncorrected at 0.085 UI. The start set 1, 1/2, 1/3 also has the wrong sign at
       offset 2.
     - high
     - At 288 lanes the slope is the sum over k = -3 to 3 of w[k] T[d[n+k]], with seven signed
       programmed weights (``RETIME_SLOPE0`` and ``RETIME_SLOPE1``) and a term at offset 0. The
       product t w[k] has a stage of its own. The resets come from a study of fixed sets in exactly
       this arithmetic (float model, Slope of the timing correction).
     - retime testbench at 288 lanes, with weights changed between words in traffic and a case at
       the largest estimate and slope; ``model_match_slope`` of the 200G suite; ``make jitter
       BUILD=200g`` on the three channels
     - run: the testbench passes at 288 lanes and fails on the two-neighbour RTL there. The jitter
       ratio is 1.49 on the flat and 1.57 on the optical channel, and 2.42 on the strong-postcursor
       channel, which misses the target (known issues)
   * - V2
     - Weights adapted from the tentative slicer's error have no fixed point, because that error is
       formed before the correction and does not depend on them.
     - medium
     - The study found one fixed set that holds every channel at a ratio of 1.54 or less in the
       float model, so the weights are programmed and not adapted. An adapted form would have to use
       the final slicer's error of the corrected word.
     - none, because nothing is adapted
     - not applicable
