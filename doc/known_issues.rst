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
     - Every unit but ``arx_mlse`` has passed its own ``make pnr-<unit>`` and the layout check on the
       release RTL, but never in one ``make pnr`` call, because the host's memory holds two large routers beside
       other work and the units take about ten hours one after another (build document, Layout
       results).
   * - layout of ``arx_mlse`` on the release RTL
     - Both runs of ``make pnr-arx_mlse`` on the release RTL were stopped in detailed routing by the
       host's out-of-memory killer while CI builds ran beside them. The table's row is of revision
       45d2275, before the clip flags in the sample lines and the one-sided branch metric, which
       added about 6 percent to each decoder in ``make synth`` (build document, Layout results).
   * - relative branch-metric scale
     - The detector's branch-metric clip (63) and shift (4) are absolute (microarchitecture,
       Branch-metric scale), so above a signal scale of about 95 the reliability grades are lower
       than the square rule intends. The optical channel stays below that scale, so the clip is
       measured on the flat channel only (build document, Reliability grades).

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - SNR sweeps and reliability grades of the present RTL
     - ``make sweep`` of the small and large builds ran on the release RTL (revision 61e3a77) and
       ``make grades`` on revision b9495cd, and neither on the present one, whose clock-loop hold and
       lock monitor change some figures of the directed cases. The jitter runs, which use the same
       link near the same SNR, were repeated on the present RTL (build document, SER).
   * - model of the tail gains at a gain write
     - The bit-exact model forms the gain of the last four ingress lanes of the word before a gain
       switch from the slice gain and the change of the common gain, while the RTL adds C' and the
       slice's match, as the interface specification states. The two differ only when that slice gain
       is limited at 0 or 1023, which no test reaches.
   * - two pclk resets close together
     - A second ``presetn`` pulse while the pclk end still waits for the link-down acknowledge of
       the first to fall can act on that acknowledge, so the link is up while the rx_clk end still
       aligns, and the first requests after it can complete with PSLVERR. This was found by reading
       the register file, and no test covers it.
   * - extra alignment edge of the rx_clk end at a link release
     - The rx_clk end of the register file keeps aligning its handshakes for one edge after the
       link-down level falls, so a cleared toggle that arrives at the same edge as the fall is never
       taken as a request. No test fails without that edge: the hazard needs the toggle and the level
       to reach rx_clk one edge apart, which the zero-delay simulation of the register-file testbench
       has not produced. The pclk end's exit from cleared toggles, the other half of the same rule,
       is tested.
   * - ingress lanes of the gain tail
     - ``arx_ingress`` maps the last four lanes of a word to their slices on the assumption that
       ``LANES`` is a multiple of 36, which every build meets. No elaboration check enforces it.
   * - frequency-lock limit at a commit
     - ``arx_cdr`` forms its frequency-lock limit from ``FLOCK_THR`` and ``FLOCK_WIN`` in force, so
       it changes at N + 1, while the interface specification gives N for every field of the
       ``CDR`` set (Commit edges). This was found by reading the clock loop, and no test covers it.
   * - ``make gate-sim-rtl`` at 36 lanes
     - Verilator's ``-Wall`` stops the 36-lane build, because ``arx_ingress`` leaves the slice gains
       of the last four lanes unread at that lane count (those lanes take the tail gains). The
       shipped builds read every bit. The 36-lane runs of the build document add
       ``-Wno-UNUSEDSIGNAL`` to ``VFLAGS_COMMON``.
   * - 200G jitter on the strong-postcursor channel
     - ``make jitter BUILD=200g`` with ``--channel postcursor --snr 19.0`` gives an SER ratio of 2.42
       against the required 2 with the reset weights (revision 25453a6). The other weight sets tried
       there did worse (2.55 with the channel's own slope, 2.58 with the derivative through a
       postcursor of 0.5, 2.98 with the two-neighbour weights), and the flat and optical channels
       meet the target (1.49 and 1.57). The float model gives 1.50 on this channel, but it does not
       clip, while the harness's ADC clips about 12 percent of this channel's samples, whose lanes
       the correction leaves as they are. The run with the tone also timed out once in FFE
       adaptation (next item). The cause has not been separated further.
   * - 200G acquisition on the strong-postcursor channel under the tone
     - In ``flock_tone_postcursor_minus_det_on`` and in the jitter run of this channel the first FFE
       adaptation stage times out and the second reaches data valid at cycle 58,082 or 58,083, within
       the required 60,000 with 3 percent to spare. The large build reaches data valid at cycle
       23,413 in the same case. No discarded window was counted, and why the first stage does not
       converge has not been examined.
   * - 200G figures against the present RTL
     - ``make synth BUILD=200g`` ran on revision cf0d3e4, before the seven-weight timing correction.
       Its ``u_retime`` row was replaced by a unit run of the new ``arx_retime`` at 288 lanes
       (build document, 200G build), and the whole block has not been synthesized again. The 200G
       sweeps and jitter runs were made with a simulator of revision 25453a6, before the fixes of
       the register-file reset handshake, the restart and blind gates of the sequencer, the gain of
       the last four ingress lanes at a gain write, the main-tap feed of adaptation, the clock
       loop's hold, the settling limit's window factor and shift factor, the per-word thresholds
       of the lock monitor and the restarts of the held rate in tracking, and have not been
       repeated. The suite of ``make test BUILD=200g`` passed on the present RTL (revision
       b370b74).
   * - relock around a burst in the hold cases
     - The harness excuses a fall of data valid and a relock within about 2,400 cycles of a
       saturation burst, so a ``cdr_hold`` case would not fail if the link relocked there instead
       of holding. In every run of these cases in the three builds data valid stayed high (the
       delivered words equal the cycles since data valid), which the cases do not check.
   * - inputs above the input range
     - No digital receiver can undo the ADC's clipping at twice the harness's analog gain (interface
       specification, Input range). The block has no status bit or interrupt for such an input, so
       firmware must infer it from ``TIMEOUT``, ``ST_DISCARDS.CAL`` and ``CNT_SAT``.
   * - ingress clipping after a fall in SNR
     - The background gain step reacts only to windows that have already clipped and waits up to
       five windows between steps, so a sudden fall in SNR clips at the ingress for a few windows
       (build document, Input range and gain). The gain is not raised again before the next
       bring-up.
   * - background gain step in frequency acquisition
     - ``PEAK_TARGET`` (124) is within 2.4 percent of ``STEP_LIMIT`` (127), so a step in frequency
       acquisition is legal and happens by chance (one of nine small-build seeds tried, none of eight
       large-build seeds). ``rails_optical_half_low_snr`` therefore runs at a seed without such a
       step and requires a step after the fall (``--expect-step-after-event``). Holding steps until
       data valid would remove the chance but is not built.
   * - landing check of ``trim_recentre``
     - The case requires the trim sum to land exactly on the re-centring bound at least once, which
       happens by chance because the sum moves by several codes in an interval. It passes at its
       seed in both builds. With the same options large-build seed 87 misses the landing, with every
       re-centring correct and no error.
   * - branch metric at mild clipping
     - A lane whose main-tap sample clipped is charged nothing for expected values beyond the sample,
       which also drops information where the sample is short by only a few codes. On the model this
       raises the detector's SER by 0.5 to 7.7 percent on channels that clip, and at the top level the
       change was within the spread between runs (build document, Detector at clipped samples).
   * - strong-postcursor channel and the ADC range
     - At the harness's analog gain this channel sits at the top of the input range and clips at the
       ADC, which the float model does not, so below 19 dB its SER is about three times the float
       model's. No target names its accuracy.
   * - frequency lock at a steady wrong rate
     - The frequency-lock rule only sees whether the code rate has stopped moving, so it also
       accepts a loop that slips at a steady rate. On the strong-postcursor channel under the tone
       the small build locks so in 38 of 40 starts at +150 ppm and 8 of 100 at -150 ppm (seeds 300
       and up), and FFE adaptation pulls every one in within 5,686 cycles of the flag. No
       large-build start locked so in 80. The sequencer cannot hang there, but the 60,000-cycle
       bound then rests on adaptation (build document, Cold start to data valid), and a pull-in
       late in adaptation holds data valid until the clock loop has measured its rate again
       (microarchitecture document, Restarts in tracking). With the short stages of the
       ``cdr_hold_pullin_*`` cases that wait is 800 to 1,700 cycles. A refusal on the rotation of
       the phase error is not built.
   * - short adaptation stage on the strong-postcursor channel
     - With the options of the ``cdr_hold_pullin_*`` cases without their run (28 dB, -150 ppm,
       ``SEQ_MIN1.ADAPT_MIN`` 8192, ``SEQ_TIMEOUT1.ADAPT`` 14192, ``CAL_CTRL.WINDOW`` 3,
       ``SEQ_LOCK.LOCK_WIN`` 7, ``CDR_FREQ.FLOCK_WIN`` 5), 11 of 24 small-build starts (seeds 601
       to 624) time out in FFE adaptation: 7 reach data valid after one timeout, 2 after two (at
       cycles 49,112 and 52,698) and 2 not within 60,000 cycles. The RTL before the lock-monitor
       and hold changes gave the same cycle in every start. In the 200G build 3 of 12 starts at
       +150 ppm (seeds 607, 611 and 638) have no data valid within 60,000 cycles on both RTLs. The cause has not been
       examined, and no case of ``make test`` runs these starts to data valid. In the 200G build
       ``cdr_hold_pullin_plus_632`` (+150 ppm) now reaches data valid at cycle 45,945 after two
       timeouts of FFE adaptation, where the RTL before the wait for the clock loop's hold had none.
       Whether the wait or the error level held the stage has not been examined.
   * - equivalent mutants outside CI
     - M38 and M44 survive their testbenches and are proved equivalent by ``make formal-equiv``
       (about six minutes at one job each), which is outside CI.
   * - code that no test reaches
     - No test checks the saturation of the 32-bit counters, the histogram bins and the SNR sum, the
       background gain step's window count at its top value and the calibration's mean magnitude at
       255, and the coverage of the small build does not hold the full-adder row of the 200G
       build's seven-weight slope (verification plan, Code coverage).
   * - detector area
     - 1,687,673 cells at 144 lanes (``make synth``, revision b370b74), above the plan's 0.6 to
       1.5 M, mostly because the hierarchical flow keeps the add-compare-select steps as modules
       (build document, Detector area). The run of revision 5e249d8 counted 1,780,376 cells for the
       same detector RTL; the spread between runs has not been looked into. A flow that keeps only
       the decoder would need its own timing run, which has not been made.
   * - equalizer area
     - 625,778 cells at 144 lanes (``make synth``, revision b370b74), about 175,800 above the plan's
       0.25 to 0.45 M, because a full adder maps to three cells with the flow's adder map off (build
       document, Equalizer area).
   * - calibration area
     - ``arx_tical`` is 176,566 cells at 144 lanes (``make synth``, revision b370b74), with the
       peak-target common gain and the copies of its settings per group of slices. The units other
       than the detector and the equalizer come to 880,144 cells against the plan's 0.2 M, the two
       slicers (2 x 170,696) and the ingress (137,961) being the largest.
   * - 144-lane detector testbench
     - Not in CI, because it takes about half an hour to compile. The detector testbench runs at 72
       and 18 lanes, and the detector runs at 144 lanes in every large-build top-level case with its
       checkers on and ``model_match`` comparing its output exactly.
   * - detector invariant in CI
     - ``make model-checks`` runs one million symbols on three cases and allows at most 9
       disagreements, so it catches a true rate of 1.6e-5 or more with 95 percent probability. The
       bound of 1 in 100,000 itself is shown by ``make invariant``, which is outside CI.
   * - formal proof of the four-state ACS step
     - The proof covers the step at two states, as the requirements ask. The four-state step was
       undecided after ten minutes and is not in the target.
   * - slew and capacitance limits at block inputs
     - ``make synth`` (revision b370b74) finds no pin over the 320 ps slew limit and no driver over
       its capacitance limit except on the reset nets, which are waived from both limits because
       synthesis leaves them unbuffered and layout buffers them (build document, Results).
   * - pessimism of hierarchical timing
     - A block timed alone sees neither the constants that the top ties to its inputs nor the slew
       of each instance, so ``make synth-compare`` found boundary pins up to 33.7 ps pessimistic
       against flat timing, and none optimistic (build document, Results).
   * - gate-level runs
     - Every run uses the 36-lane build, because the small build's netlist is beyond both
       simulators in the memory of this machine. The netlist build of the harness cannot compare
       with the bit-exact model and does not run the checks of the commit spacing, the table version
       and the snapshot against the last commit, which need internal signals (verification plan,
       Netlist build). It reports the ingress rail counts with the reset corrections, because it
       cannot see the calibrated ones.
   * - sequencer testbench seeds outside CI
     - ``arx_seq_tb`` passes its CI seeds 1 to 3. Seed 7 misses the cover goal of a timeout in every
       timed stage and seed 6 that of a window mean on a threshold, and neither is a failed check.
   * - ``arx_sim`` at 36 lanes
     - ``make test`` does not run at 36 lanes, and the only run there is the cold start of
       ``make gate-sim-rtl`` (build document, Harness at 36 lanes).
   * - switch word of a ``PRECODE`` or ``BIT_SWAP`` commit
     - The interface specification puts the first word of the new setting at edge N + 1, but N
       cannot be seen at the ports, so ``commit_data_fields`` checks the switch word only against
       the bound from the bus (14 or 15 words). It runs without the model, which would take the
       control set before the switch word is known.
   * - relative thresholds at the reference scale
     - The resets of the relative thresholds keep today's behaviour at a signal scale of 96 only to
       within one code: ``SREL_THR`` 29 and 37 apply as 21 and 27 (before 22 and 28), ``REL_THR`` 28
       and 71 as 31 and 79 (before 32 and 80).
   * - slicer layout at 8 lanes
     - At 8 lanes the slicer's prefix over the word has 3 of the 7 levels that it has at 72 lanes,
       so its layout timing will not show the critical path of the full word.
