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
   * - sequence detector (arx_mlse)
     - Not built. The final slicer delivers the decisions, ``m_rx_rel`` is zero, and no detector
       SER is measured. The invariants against a full-length Viterbi and the path-metric assertion
       have not run.
   * - adaptation (arx_adapt)
     - Not built. The equalizer keeps its reset taps, the level targets and rho keep their reset
       values, and no coefficient commit happens in the running block. The optical and postcursor
       channels therefore do not reach data valid (the sequencer waits in phase lock), and the
       customer's optical ``arx_sim`` command reports no lock.
   * - interleave calibration (arx_tical)
     - Not built. Ingress offsets and gains stay at zero and 1.0, and ``m_skew_trim`` is zero. The
       calibration stage completes after its programmed minimum time.
   * - monitors (arx_mon)
     - Not built. The PRBS checkers, histograms, SNR estimate and counters are missing. ``arx_sim``
       computes the eye histogram in the testbench and says so.
   * - registers and interrupts (arx_csr)
     - Not built. Every APB access completes with PSLVERR, ``irq`` is low, and every setting is at
       its reset value. Precoding and bit swap cannot be enabled, and the taps cannot be read.
   * - register header for software
     - Not written, because the register map does not exist yet.
   * - ``make pnr``, ``make synth`` of the whole block
     - ``make pnr`` fails with a message. ``make synth`` is written but has not been run.
   * - coverage and formal targets
     - Not part of CI yet, because not every unit runs at the top level. The bound checkers carry
       single-expression forms for the proof tools, and no proof has been run in CI.

Top-level corners not yet testable
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - corner
     - reason
   * - coefficient commit in traffic, and a phase wrap in the same cycle as a commit
     - Needs adaptation or the register file to drive commits. The equalizer unit testbench covers
       commits, back-to-back commits and a commit in every cycle.
   * - single injected error with precoding on
     - Needs the register file to enable precoding. The decoder formula is checked by its bound
       checker and by the model.
   * - reset of either domain during a register commit, and an access in the first cycle after each
       reset to a register
     - Needs the register file. The access after each reset is tested against the present response
       (PSLVERR, or PREADY low during a pclk reset).

Targets and tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - accuracy on the optical channel (within 0.3 dB of the float model)
     - Not measured. Without adaptation the equalizer cannot open the optical eye.
   * - detector invariants (sliding block against full-length Viterbi, path-metric spread)
     - Not run, the detector is not built. The float model's full-length reference is a
       long-window Viterbi (64, 2,048, 64), not a true full-length one.
   * - mutant M15 of arx_seq
     - Survives the sequencer testbench. The fault moves the lock monitor's window mean only for
       windows under 16 cycles and means within 15/16 LSB below a threshold, which the random
       stimulus does not reach. It needs a directed test and stays out of ``make mutants`` until then.
       Two other sequencer mutants (M09, M22) are waived as equivalent, with the reasons in the table.
   * - equalizer area
     - The 18-lane synthesis (``make synth-unit UNIT=arx_ffe UNIT_LANES=18 SYNTH_HIERARCHICAL=1``)
       gives 101,781 cells, which projects to about 0.8 M cells at 144 lanes, above the plan's 0.25
       to 0.45 M. The 144-lane synthesis did not finish in 50 minutes.
   * - slicer area
     - One slicer is 221,128 cells at 144 lanes (``make synth-unit UNIT=arx_slicer``), and the data
       path has two (tentative and final), above the plan's 0.2 M cells for all units other than
       the detector and the equalizer.
   * - timing figures of arx_slicer and arx_cdr
     - Taken on revisions before their last changes (the slicer's statistics stage and the clock
       loop's frequency detector). They have not been repeated.
   * - frequency lock on a run of words without transitions
     - A run in which every word fails the transition count leaves the frequency still, and the
       frequency-lock detector can report lock during it.
   * - phase lock before adaptation on channels with strong ISI
     - The lock threshold of 12 LSB of mean error is above what an unequalized optical or postcursor
       channel reaches, so phase lock times out on those channels until adaptation exists.
   * - testbench check of the phase code during an rx_clk reset
     - The check that ``m_pi_code`` stays at 0 starts one cycle after ``rx_rst_n`` falls and does not
       allow for the two-flop reset synchronizer. It passes with the present gains, and with a larger
       frequency-detector gain it failed on one seed although the design behaved as specified.
   * - CI time
     - ``bash .ci/run`` in a clean clone took 7 minutes 18 seconds on an 8-core machine (29 minutes of
       processor time), within the ten-minute aim there. It was not timed on a 2-core machine, where
       the processor time suggests well over ten minutes.

