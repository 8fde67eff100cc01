Verification plan
=================

Model
-----

The bit-exact model is a C++ library in ``dv/model`` (``arx_model.h`` and ``arx_model.cpp``),
written from the formulas of the microarchitecture specification and the Gray code, bit order and
precoder of the interface specification. It takes one ADC word at a time and computes what every
stage of the datapath makes of it. It carries from word to word exactly the state that the
specification defines and knows nothing of latency, reset or valid flags, so the testbenches align
its results by the documented latencies.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - stage
     - model
     - state carried to the next word
   * - ingress
     - ``ingress_word``: offset, gain, rounding, ``sat_8``, saturation flags and count
     - none
   * - equalizer
     - ``Ffe``: 16 taps over the word and the tail of the previous word, rounding, ``sat_10``
     - the last 15 samples
   * - slicer
     - ``expected_table`` (E and th from T and rho) and ``Slicer`` (decisions, errors, transition
       count, error sum)
     - the last decision
   * - timing detector
     - ``ted``: word total and the 36 per-slice sums
     - decisions and errors of the previous word
   * - timing correction
     - ``retime_estimate``, ``retime_table`` and ``retime_word`` below 288 lanes.
       ``slope_table`` (the 28 entries e[k][j]) and ``slope_word`` (per-lane sum of seven entries,
       rounding and ``sat_10``) from 288 lanes on
     - detector sums of both neighbours, last decision of the word before, or its last three
       decisions from 288 lanes on
   * - final slicer
     - ``Slicer`` on the corrected word with the same table
     - its own last decision
   * - decoder
     - ``Decoder``: precoder inverse, Gray code, bit swap
     - the last final decision
   * - sequence detector
     - ``branch_metric``, ``mlse_window`` (one window from equal metrics, traceback and margins),
       ``mlse_word`` (the decoders of a word from its two neighbours), ``mlse_select`` (source,
       slicer-mode reliability, disagreement count)
     - the corrected words and tables of both neighbours
   * - full-length Viterbi
     - ``viterbi_full``: one trellis over a whole run with the detector's branch metric, clip sides
       and ties, a 2-bit predecessor per state and symbol, one traceback from the best final state
     - none

``Model`` chains the stages. ``Model::set`` takes a ``Settings`` that applies from the next step, and
``Settings::defaults(LANES)`` holds the reset values of the specification's Settings table. Every
stage of a word uses the settings of that word. ``step`` fills the results of the word it is given
up to the tentative decisions and the detector sums. The corrected samples, the final decisions and
the bits of a word need the first decision and the detector sum of the next word, so they are filled
into the record of the word before, which ``finished`` returns after the next step. The first word
starts from a zero history, zero detector sums and a previous decision of 0.

The sequence detector needs one more word of look-ahead. After step n, ``delivered`` returns word
n - 2 with the decoders' decisions and reliabilities, the slicer-mode reliabilities, the
disagreement count, and the decisions, reliabilities and bits that the block delivers. The bits of
``delivered`` are decoded from the delivered decisions, while those of ``finished`` stay the decoded
final-slicer decisions. Every word keeps the expected-value table of its own settings and the
version bit, which a ``set`` that changes the taps, the targets or rho inverts, as does every
``commit``. Word 0 takes its lanes before lane 0 from a zero word with the reset table. The
detector enable of a word is ``det_enable`` of its settings and the sequencer enable last given to
``set_sequencer_enable``.

The detector and slicer reliability thresholds are relative settings. A word is graded with
``REL_THR`` applied as (R * outer * outer) >> 13 and ``SREL_THR`` as (R * outer) >> 7, where outer
is max(16, floor((T3 - T0) / 2)) of the word's own targets, the targets of the bank that holds its
expected-value table. The effective thresholds are compared with the margin (at most 255) and the
error magnitude at full width. The resets are 28, 71 and 128 and 19, 29 and 37, and the model takes
the values that the harness commits.

The loop filter, the sequencer, adaptation and calibration are not modelled, because the
specification does not define them yet.

``dv/model/arx_model_test.cpp`` checks the model against cases worked by hand from the formulas. It
is built and run first by ``make test-unit``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - area
     - cases
   * - arithmetic
     - floor shift of negative numbers, saturation, sign extension
   * - ingress
     - unity gain of both signs, half an LSB rounding up on both sides of zero, gain 1.5, the clamp at
       both ends, rail inputs flagged whether or not the correction brings them inside the range,
       extreme offset and gain, slice n mod 36 and the word count
   * - equalizer
     - an impulse through all 16 taps and on into the next word, rounding at plus and minus one
       half, tap -4 on the newest sample and tap 11 on the oldest, saturation with every tap at -512
       or 511 and samples at the rails
   * - slicer
     - the reset table, a tie going to the lower decision, rho 0.5 with shifts rounded at one half,
       rho -1 with targets at the rails (E clamps and th does not), the floor of theta, one word
       resolved from seeds 0 and 3, error clamps, transition count and error sum
   * - decoder
     - Gray code, bit swap, a precoded stream decoding without error, and one wrong line symbol
       giving exactly two wrong data symbols, also across a word boundary
   * - detector
     - lane n credited to slice (n - 4) mod 36, lane ``LANES`` - 1 taken from the previous word
   * - relative settings
     - outer of the reset targets, of 96.5 (floored), of unsorted and small targets (16) and of the
       rails (511), the linear and square rules for every reset threshold at outer 96 and at 48,
       both rules at their extremes, and a word graded with thresholds above the margin cap
   * - sequence detector
     - branch metric rounding and the clamp at 63, reliability grades on each threshold and the
       magnitude 128 of an error of -128, 400 windows of 6 steps (2, 2, 2) with two tables against
       enumeration of every path wherever the best path is unique (decisions and margins, capped
       margins included), the full-length Viterbi against enumeration over 7 symbols, a clean word
       with a different table in each of the three words, the source select in both modes, and
       ``delivered`` against ``mlse_word`` on the ``finished`` records through a version change, a
       commit and two words with the detector disabled and precoding on, each word graded with
       the thresholds of its own outer (96, then 98). Clipped lanes: the one-sided metric on both
       sides at small differences and at the rails, and against the rule for every sample and
       expected value, the main-tap lane and side of every single flag of a 72-lane word and its
       word before (a flagged sample of 0 is high), the sides the model takes from its own ingress
       (rails, clamps, and offsets that bring a rail sample to 0 or -1), and the decisions of
       clipped lanes through the whole model with rho 0, beside unclipped lanes of about the same
       sample
   * - timing correction
     - rounding and clamp of the estimate, clamp and floor of the correction table, the neighbours
       of lanes 0 and ``LANES`` - 1, a clean signal left unchanged, and the word that ``finished``
       returns
   * - seven-weight correction
     - the reset weights, entries rounding half up on both sides of zero, the entry clamp at 511
       and -512 with the values one beyond, the largest estimate and slope clamping every entry and
       then the sum at lane 0 and at the last lane, the sum of quarter LSB rounded at one half. Each
       weight alone at 1.0 with t = 256 gives y + T[d[n + k]], worked by hand for k = -3 and k = +3
       across both word edges and checked for every k and lane of a random word, with and without
       neighbouring words and with saturated main-tap samples. 400 words of 288 lanes with random
       or extreme weights, estimates and targets agree with the formula evaluated in floating
       point, and with w[-1] = -64 and w[+1] = 64 every lane without a clamp is the two-neighbour
       result or one LSB above it. ``finished`` applies the weights of the word's own settings at
       288 lanes, and at 144 lanes the same weights leave the two-neighbour result unchanged. New
       weights keep the version bit.
   * - chain
     - the path with reset settings is an identity with the four-lane shift, and a new setting takes
       effect from the next step

Unit testbenches
----------------

Each unit testbench is a C++ program in ``dv/unit`` that drives a Verilator build of one unit and
compares every output word, lane by lane, with the model. The build uses the design file list, the
bound checkers of the SVA file list, ``--assert`` and ``--x-initial unique``, and every run starts from
random initial state (``+verilator+rand+reset+2`` and ``+verilator+seed``). A bench stops at the first
mismatch and prints the unit, the lane count, the seed, the cycle, the signal, the lane, the expected
value and the value seen. An assertion failure, a crash or a log without its PASS line fails the
target. A bench also fails when its stimulus has not reached the conditions listed for it below, so
that a run which compares nothing cannot pass.

In the ingress, the equalizer and the slicer every datapath register loads in every cycle, in reset
too, so their data outputs are compared on every word, valid or not. Only the power-up state is
excused. The word that a unit samples at the first edge met the power-up coefficient set or table and
is not compared. The slicer's next word has no defined seed, so its decisions are accepted when they
equal the model's for one of the four seeds, and every seed that matches is carried on until a later
word tells them apart. The specification does not say at which word a change of the timing-correction settings
takes effect, or what a reset does to the words inside ``arx_retime``, so that bench compares a word
only when its settings were steady from two words before it until its result and no reset fell in
that span. The slope weights are the exception. A word takes the weights presented at the edge that
samples the detector sum of the word after it, so the bench changes them as often as every edge and
compares every word with the weights of that one edge. The bench is built with ``SLOPE_REACH`` = 3
from 288 lanes on, as ``arx_top`` sets it, and compares with ``slope_word`` there and with
``retime_word`` below, where the weights are driven as well and must have no effect.

The detector testbench compares ``m_dec``, ``m_rel`` and ``m_disagree`` of every word from the
second on, valid or not and in reset too, because the delay lines, the metric pipeline and the output
registers load in every cycle. ``s_version`` changes as often as every word, and a bank of
``expected`` is rewritten only when no word has named it for 40 cycles and is not named again for
8 cycles, which the table stage's drain of 64 cycles allows. Both threshold sets are sampled with
the word, and the bench changes them as often as every cycle.

The sequencer testbench keeps a cycle-by-cycle reference of ``arx_seq`` and compares ``m_state``,
every enable, ``hold``, ``restart``, ``lock_loss``, ``link_up`` and both counts after every edge. A
condition seen in the cycle before edge t moves the stage at edge t, and a lock-monitor window that
ends in that cycle acts at edge t + 2. A window result acts only in the stage in which its window
started, as the least phase-lock time of 2^``cfg_lock_win`` + 2 cycles implies. The reference
registers L, U and P of every word from the thresholds presented in the cycle before the word's sums
arrive and from the scale of the bank that ``version_next`` names in that cycle. It adds them to the
window beside S and T and judges the window on those sums, as the microarchitecture specification
gives them (Lock monitor). The thresholds, ``cfg_lock_win`` and the scales of both banks change in
traffic. The other settings change in reset or in signal detect, and the minimum time and timeout of
a stage also while the link is in an earlier stage, where they are not used.

A directed run first times out phase lock with ``cal_done`` held high and ``cfg_cal_min`` 0, and ADC
calibration must outlast its restart cycle. A second directed run enters adaptation with
``adapt_blind`` high for its first 0 to 40 cycles, and then again with ``hold_ready`` low for the
same lengths, each time with a low error, two-cycle windows, a minimum time of 6 cycles and a timeout
of 30 cycles. The stage must end at the first edge at which the minimum time, the lock found, a low
``adapt_blind`` and a high ``hold_ready`` all hold, and time out when the flag under test still
holds the stage in its 30th cycle.

The clock-loop testbench computes the detector sums, the loop filter, the frequency detector and the
frequency-lock detector from the formulas of the clock loop and compares ``m_ted``, ``m_slice_ted``,
``m_pi_code``, ``m_freq``, ``m_freq_lock``, ``m_ted_update`` and ``m_hold_ready`` after every edge,
the detector sums from the second edge on. It also keeps the rate estimate of the frequency hold and
compares R, H and its valid flag, the flag of G, b, k, E, Z, E0 and Z0 in the unit's registers after
every edge, and G itself while there is one, because an error of H reaches the code only slowly. D
of the word presented at edge k is added to F at edge k + 3 whatever ``enable`` was in between. The
increment of an enabled cycle joins the estimate at the next edge. A window that clears the estimate
drops the increment of its own cycle, so the estimate starts with the word after that edge. A
restart cycle has no increment. ``enable`` low stops only the accumulation of a lock window, so
``m_freq_lock`` always changes two edges after the last cycle of its window. Reset pulses last three
to six cycles, which flushes the two detector stages.

The restarts of the estimate in tracking follow the microarchitecture specification (Frequency hold,
Restarts in tracking). A registered gap of F to H restarts the estimate only if ``track`` is still
high in the cycle before the restart edge, and a restart drops both the gap that its own edge would
register and a fit waiting to be taken. The random phases that draw ``track`` in every cycle give
registered gaps that meet a low ``track``.

Before the random run, a slew phase holds the demand at exactly the slew limit L, beyond it and at
the rail in both directions for 200 to 400 cycles each (r = 64, ``cfg_kp_trk`` 10, or 2 at the
rail), and then turns four times without a restart. Every update with a demand of L or more must move
the code by exactly L. In each direction at least 300 updates must demand exactly L and 300 more than
L, one run of 300 updates must stay at the limit, and the turns must give four rises and three falls
of ``m_freq_lock``. ``m_freq``, ``m_pi_code``, ``m_freq_lock``, ``m_hold_ready``, R and the
registers of the estimate are compared after every edge.

Two hold phases follow, which close the loop around the unit at a steady rate of
0.61 x ``LANES`` / 72 codes per cycle, once in each direction. Every lane's error follows the
distance of the input phase from the code, about 8 x ``LANES`` per code of detector sum. The
integral shifts are 21 plus one per doubling of the lanes beyond 72 in both gears, so F must still
be more than 0.04 code per cycle off the rate when tracking starts after 1,200 cycles of
acquisition. Tracking then runs 136 words, and three runs of words without transitions follow, of
181, 1,500 and 10,000 words, 100, 1,000 and 3,000 words apart. Over each run the code must follow
the input phase within one code plus 0.01, 0.002 and 0.00064 code per word, the last being the
specification's 0.1 UI over 10,000 words. ``m_freq`` and ``m_pi_code`` are compared with the model in
these phases.

Six rate-step phases close the loop in the same way at 0.61 x ``LANES`` / 72 codes per cycle of
either sign. After 1,200 cycles of acquisition the loop tracks until a settled fit has passed the step
check. The input rate then moves toward zero by 0.5 x ``LANES`` / 72 codes per cycle, which must
restart the estimate through the gap check within 6,000 cycles, or by 0.03 x ``LANES`` / 72, which
must restart it through the step check and not the gap check. A run of 100 words without
transitions starts at the restart and must leave ``m_hold_ready`` low. After a gap restart H must be
invalid and every word of the run must be advanced by F. After a step restart H must keep its value
and valid flag, and every word of the run must be advanced by that H, which must differ from F. Each
size runs once in each direction. The last two phases repeat the smaller size, and after the run the
rate moves by a further 1.0 x ``LANES`` / 72 codes per cycle across zero. This must restart the young
estimate through the gap check and drop the kept H, and a second run of 100 words must be advanced
by F. ``m_hold_ready`` must then rise again within 12,000 cycles. After 100 more tracking words the
code must follow the input within 0.1 UI (6.4 codes) over a run of 400 words without transitions.
``m_freq``, ``m_pi_code``, ``m_hold_ready``, R and the registers of the estimate are compared after
every edge.

After the random run the clock-loop testbench adds two drift phases that test the frequency-lock
rule against the specification rather than against its own model. Each holds one word with a
constant detector sum in acquisition over ten windows of 512 cycles (``cfg_flock_thr`` 128), so F
ramps steadily. The drift rate is measured on the model over the last nine windows and must lie
above 1.5 times the limit of 8 x ``cfg_flock_thr`` units of F per cycle in the first phase and
below 0.7 times it in the second. ``m_freq_lock`` must stay low through the first phase and rise
within four windows in the second.

The decoder testbench takes the precoder inverse, the Gray code and the bit swap from the model. The
previous symbol of lane 0 is lane ``LANES`` - 1 of the word presented at the edge before, in reset
too, and only lane 0 of the first word is excused when it is precoded. ``m_data`` and ``m_rel`` after
edge t are compared with the word presented at edge t, and ``m_valid`` with ``s_valid`` and
``link_up`` at edge t, with ``rst_n`` high at edge t.

The register-file testbench runs ``arx_csr`` alone with rx_clk and pclk at a random ratio from 1:5 to
5:1 and compares every APB completion, every setting in force at the rx_clk end and ``irq`` with a
model built from the register table. It resets each domain alone after odd and even numbers of
commits and during commits, commands and indirect reads, and starts an access in the first cycle
after each reset. A setting must read its reset value from a ``presetn`` pulse until it is written,
and every read-write register of the table is read in that state in every run, in both builds. A run
fails unless it has reached each of its coverage goals. Every next value that leaves the register
file (``cfg_*_next``) is read before every rx_clk edge, and each must equal its setting in force
after that edge, with or without a commit or a reset at the edge.
In the 200G build the seven slope weights of ``RETIME_SLOPE0`` and ``RETIME_SLOPE1`` are read from
``cfg_retime_weight`` and ``cfg_retime_weight_next``, weight k at bits [(k + 3) x 8 +: 8]. In the
other builds both addresses must behave as unmapped, and a quarter of the unmapped accesses go to
them. An event that the register file samples after a ``presetn`` release must set its bit within
12 pclk cycles plus 12 rx_clk cycles of the event.

After the random run the register-file testbench runs four directed reset cases at 100 MHz and
368.9 MHz. Every trial builds a model of its own from a fresh random initial state, so that rx_clk
can stay stopped from power-up, and an assertion failure in a trial fails the run.

* Event after ``presetn``: with the link up and ``RX_RESET`` and zero to three further events
  answered, ``presetn`` is low for four pclk cycles, and a saturation event 0 to 5 rx_clk cycles
  after the release, at eight rx_clk phases, must set ``INT_STATUS.SATURATION`` within 12 pclk
  cycles plus 12 rx_clk cycles (192 trials).
* Requests before ``presetn``: one or two rounds of a commit, a command and a histogram read are
  answered, and after a four-cycle ``presetn`` pulse the rx_clk end must give no command pulse, no
  histogram request and no change of the settings in force (16 trials).
* Late rx_clk: rx_clk starts 2 to 40 pclk cycles after the power-up ``presetn`` release, at 16
  phases, and ``rx_rst_n`` rises 4 to 12 rx_clk cycles later. 30 pclk cycles after that,
  ``INT_STATUS.RX_RESET`` and ``LINK.RX_READY`` must read 1 (48 trials).
* ``irq`` after ``presetn``: rx_clk never runs, ``presetn`` is low for 16 pclk cycles, and ``irq``
  must be low 100 pclk cycles after the release (64 trials).

The adaptation testbench keeps a reference of ``arx_adapt`` built from the microarchitecture
(Adaptation) and compares every output after every edge. Its directed segments give every lane its
own pattern of data signs, so the tap that moves names the sampled lane, and every lane must be drawn
within 16 x ``LANES`` cycles. Windows land one sample under, at and one over the saturation limit
(both at its reset for the lane count and at a small value) and at the least level count and one
under it, and a window that holds cycles without a valid word must still close on ``cfg_window``
taken samples. Further segments check the sign-sign directions of taps, targets and rho, the pinned
main tap, the windows of c(-1) and c(+1), the cap of rho, freeze, force, the commit request, resets
in traffic and a force or a start in the first cycle after a reset. The bench also compares the
register map's reset of ``ADAPT_SAT.SAT_MAX`` with the specification's value for the lane count.

The monitor testbench keeps a reference of ``arx_mon`` and compares its five counters at the edge
that the interface specification gives, through clears (one in the first cycle after every reset)
and resets in traffic. The PRBS checkers run PRBS7, PRBS15 and PRBS31 in the specification's bit
order with isolated errors at chosen positions, the last lane of the word among them. Histogram bins
are read in traffic and in the first cycle after a reset and compared exactly, and SNR sums exactly
where the errors allow and otherwise against their least and largest value. One directed phase gives
every lane its own histogram bin and another gives two lanes per SNR window errors of sizes that
tell how often each was drawn, so every lane of the word must be drawn for the histograms and for
the SNR. The specification does not give the monitor's lane generator, so only that every lane is
reached is checked, not the order of the draws.

Commit edges
~~~~~~~~~~~~

The rule of the interface specification (Registers, Commit edges) is checked by bound assertions in
every simulation that includes the unit, and by the ``formal-csr`` proof. The inputs of the unit
checkers below carry the next values at the top, so a register that matches its inputs of the cycle
before changes at the commit edge. In traffic, commit_fields commits each set alone with every field
moved, and commit_data_fields changes ``PRECODE`` and ``BIT_SWAP`` (Top-level tests).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - rule
   * - ``commit_next_in_step`` (``arx_csr_sva``)
     - the settings in force after an edge equal ``active_next`` before it, for every shadow entry
   * - ``copy_whole`` (``formal-csr``)
     - a register loaded from ``active_next`` equals the settings in force at every edge after the
       first reset, proved unbounded with the commit, reset and link-down rules of the proof
   * - ``settings_apply_together`` (``arx_tical_sva``)
     - ``cfg_window`` and ``cfg_settle_step`` equal their next values of the cycle before
   * - ``group_copies_apply_together`` (``arx_tical_sva``)
     - every group copy of the level minimum, the offset and gain exponents and the offset and match
       limits equals the value computed by the checker from the next values, ``m_cal_done`` and C of
       the cycle before, each limit with its window factor and the factor of its loop shift
   * - ``thresholds_apply_with_set`` (``arx_seq_sva``)
     - L, U and P equal (threshold input x o) >> 7 of the cycle before, o being the scale of the bank
       that ``version_next`` named then, and the threshold inputs being the next values at the top
   * - ``limits_apply_with_set`` (``arx_mlse_sva``)
     - both banks' margin limits equal (``cfg_rel_thr`` x o^2) >> 13 and their slicer limits equal
       (``cfg_slicer_rel_thr`` x o) >> 7, each saturated, and the first enable register equals
       ``enable``, all of the cycle before except o of the margin limits, which is two cycles old
   * - ``settings_apply_with_set`` (``arx_retime_sva``)
     - both scaled gains equal (``cfg_gain`` x r) >> 6, and the shift and the first enable register
       equal ``cfg_shift`` and ``enable``, all of the cycle before
   * - ``gains_apply_with_set`` (``arx_cdr_sva``)
     - the eight folded gain shifts equal the gain inputs plus the fold terms of ``s_recip``, all of
       the cycle before
   * - ``bounds_and_steps_apply_with_set`` (``arx_adapt_sva``)
     - the main tap, the four tap bounds, the rho cap and the six step sizes equal the values the
       checker forms from the inputs and ``s_outer`` of the cycle before. The main tap input is the
       setting in force at the top, so the main tap enters the tap set one edge after the commit,
       with the forced values
   * - ``tap_load_copies_equal`` (``arx_adapt_sva``)
     - every group copy of the tap load, registered from the next values of ``FORCE``, ``FREEZE`` and
       the sequencer's restart, equals the load formed from their present values in every cycle
       after the first reset
   * - ``a_mon_set_edge`` (``arx_mon_sva``)
     - every field of the ``MON`` set reaches the monitor's logic one edge after it is in force,
       ``PE_THR`` through the registered limit

.. list-table:: Alignment, for outputs read after rising edge t
   :header-rows: 1
   :widths: 16 24 60

   * - unit
     - output
     - expected value
   * - ingress, equalizer, slicer
     - ``m_valid``
     - ``s_valid`` at edge t - 1, with ``rst_n`` high at edges t - 1 and t
   * - ``arx_ingress``
     - ``m_data``, ``m_sat``
     - the word sampled at edge t - 1, corrected with the offset and gain presented at edge t
   * -
     - ``m_sat_count``
     - the count of the word sampled at edge t - 2, or 0 when ``rst_n`` is low at edge t
   * - ``arx_ffe``
     - ``m_data``
     - the word sampled at edge t - 1, with the active set after edge t - 2 and the word sampled
       at edge t - 2 as history
   * -
     - ``coef_active``
     - the reset set when ``rst_n`` is low at edge t, else the shadow set when ``coef_commit`` is
       high at edge t, else the set after edge t - 1
   * - ``arx_slicer``
     - ``m_dec``, ``m_err``, ``m_expected``
     - the word sampled at edge t - 1, with the table from T and rho presented at edge t - 2 and the
       last decision of the word sampled at edge t - 2
   * -
     - ``m_trans``, ``m_err_sum``
     - the word sampled at edge t - 2
   * - ``arx_retime``
     - ``m_data``
     - below 288 lanes, the word sampled at edge t - 7, corrected with the detector sums presented
       at edges t - 5, t - 4 and t - 3 and the decisions presented at edges t - 6, t - 5 and t - 4
   * -
     - ``m_data``, 288 lanes
     - the word sampled at edge t - 8, corrected with the detector sums presented at edges t - 6,
       t - 5 and t - 4, the decisions presented at edges t - 7, t - 6 and t - 5 and
       ``cfg_weight`` presented at edge t - 4
   * -
     - ``m_valid``
     - ``s_valid`` at edge t - 7 (t - 8 at 288 lanes), with ``rst_n`` high at every edge from then
       to t. ``m_version``, ``m_sat_high`` and ``m_sat_low`` follow the same word.
   * - ``arx_mlse``
     - ``m_dec``, ``m_rel``
     - the word w sampled at edge t - 24, detected with the words sampled at edges t - 25 and
       t - 23, each with the bank of ``expected`` that its ``s_version`` names, and with ``s_dec``
       and ``s_err`` presented at edge t - 22 and ``enable``, ``cfg_rel_thr`` and
       ``cfg_slicer_rel_thr`` at edge t - 24
   * -
     - ``m_valid``
     - ``s_valid`` at edge t - 24, with ``rst_n`` high at every edge from t - 24 to t
   * -
     - ``m_disagree``
     - the word sampled at edge t - 25

.. list-table:: Stimulus
   :header-rows: 1
   :widths: 16 84

   * - bench
     - stimulus, drawn in phases of 20 to 300 cycles
   * - ``arx_ffe``
     - Samples uniform, rail-heavy, small, or whole words at one rail. A new shadow set in every
       cycle, uniform, every tap at -512 or 511, a single tap at an extreme, or mixed. Commits with
       probability 0, 0.05, 0.3 or 1 per cycle, so commits come back to back and in every cycle for
       whole phases. ``s_valid`` always high or random. ``rst_n`` pulsed low for 1 to 6 cycles at
       random, with commits going on through the pulse.
   * - ``arx_slicer``
     - y near the expected values of the current table with noise of 0, 4 or 30, on the thresholds
       and one either side, uniform, at the rails, or one level for whole words. Targets at reset
       values, sorted, unsorted, or at the rails. rho uniform or one of -128, -127, -64, -1, 0, 1,
       64, 95, 96 and 127. Table changes with probability 0, 0.02, 0.2 or 1 per cycle, reset pulses
       as for ``arx_ffe``.
   * - ``arx_ingress``
     - Samples uniform or rail-heavy. Offsets small or over the whole range, and gains of 0, 512,
       1023 or between 300 and 900, changed in every cycle for 100 cycles of every 1,000 and now and
       then otherwise. Reset pulses as above.
   * - ``arx_retime``
     - y uniform or rail-heavy, random decisions, detector sums within 20,000 of zero or at the
       18-bit extremes. Ingress flags on no sample, on 5 or 50 percent of the samples, or on every
       sample of a word. Targets, ``enable``, ``cfg_gain`` (0 to 1023) and ``cfg_shift`` (0 to 31)
       change about every 150 cycles. Weights at reset, at the two-neighbour pair, all at -128 or
       127, or uniform, redrawn with probability 0, 0.05, 0.3 or 1 per cycle. Every 400 to 900
       cycles, 40 cycles at the largest estimate and slope: ``cfg_gain`` 1023, ``cfg_shift`` 0,
       reciprocal 255, detector sums at one rail, targets -512, -171, 171 and 511 loaded by a
       commit, every weight at 127 or at -128 and every decision 0 or 3. Reset pulses as above.
   * - ``arx_seq``
     - Phases of 120 to 250 cycles (60 more in those that bring the link up), taken in turn, that bring
       the link to data valid and leave it by lock loss (``err_sum`` above the unlock threshold or
       exactly on it, in most exits after 5 to 45 cycles in which half of the words have ``ted_update``
       low) or by signal loss, hold back the exit of one stage until it times out, put one-cycle window
       means just below a threshold at a scale of 128, or drive ``cal_done``, ``freq_lock``,
       ``sig_det`` and ``err_sum`` at random. Minimum times of 0 to 30 cycles, timeouts of 0 to 80
       cycles, windows of 1 to 16 cycles, and of 32 cycles in one phase-lock timeout of every turn.
       ``adapt_blind`` is low for a whole phase, toggled at random, or high for the first cycles of
       every adaptation stage and then low, in most stages before the adaptation timeout and in the
       directed phases at most 12 cycles after the earliest exit. ``hold_ready`` is high for a whole
       phase, toggled at random, or low for the first cycles of every adaptation stage and then high in
       the same way, in which case it is high outside adaptation in seven phases of ten. The directed
       phases hold their adaptation stages by ``adapt_blind`` alone, by ``hold_ready`` alone or by
       both, in turn. Where adaptation is held back by its error level, every second adaptation stage
       is held by ``adapt_blind`` or by ``hold_ready`` instead, with a low error.

       Each bank's scale is 128, 96 or a multiple of 16 up to 496, the same in both banks in half of
       the draws, and in the random phases either scale moves by 1 to 3 in 8 percent of the cycles. A
       commit loads the bank that ``version_next`` does not name with the same scale, a move of 1 to 3,
       any scale from 16 to 511, or the scale times 0.25 or 4, and ``version_next`` follows 0 to 3
       cycles later. Commits come with probability 0, 0.01, 0.05 or 0.3 per cycle in the random phases
       and 0.02 in the timeout phases. Gain writes of 0.25 and 4 load the other bank every 2^w / 2 to
       2^(w + 1) cycles, in phase lock, adaptation and data valid in the phases that bring the link up,
       and in every stage in three random phases of ten. The first gain write of every phase-lock,
       adaptation and data-valid stage falls in the first half of its first window and quarters the
       scale where the result stays at 16 or more. In the phases that bring the link up the windows
       hold four cycles or more, and until the exit from data valid every word has an error sum of 3/5
       to 1 times its own lock level and, outside aimed windows, a detector sum of one sign at 3/5 to 1
       times its own limit. Thresholds are redrawn with probability 0.01 or 0.03 per cycle in all but
       the phases of one-cycle means, and in the random phases ``cfg_lock_win`` is redrawn (0 to 4)
       with probability 0.04 per cycle.

       Half of the windows of a random phase are aimed at the bound of its choice: the lower detector
       bound, the 2^w gap below it, the upper detector bound, or the lock or unlock threshold. Every
       word leans toward the bound and the last word puts the window sum just across it or just inside
       it, which for the gap is the largest T with 16 T below 2^w - Pw x ``LANES``. In the phases that
       bring the link up, the first phase-lock window is aimed into the gap in three phases of four and
       the later ones at the lower detector bound in half of the windows. In one phase-lock timeout of
       every turn every window is aimed into the gap. Every phase opens with a short signal loss, and
       ``rst_n`` is pulsed low for 1 to 5 cycles every 200 to 700 cycles.
   * - ``arx_cdr``
     - Random decisions with uniform, rail, small or one-signed products, so that the detector sum
       stays near a rail for a whole phase. Shifts of 0 to 31, ``cfg_min_trans`` of 0 to ``LANES``,
       transition counts on the threshold, below it or at random. ``enable`` and ``restart`` at
       random, ``track`` low, high or drawn in every cycle for a whole phase, quiet phases without
       transitions for the lock detector, and a push off frequency while the lock is held. Saturation
       counts up to ``LANES`` / 5, exactly ``LANES`` / 2 in 5 percent of the words, and bursts of 1
       to 8 words above ``LANES`` / 2. ``s_recip`` changes in about one cycle in 40, to 63, to any
       value, or into each of the nine two-term forms in turn. ``cfg_flock_win`` (0 to 2) and
       ``cfg_flock_thr`` are drawn in reset. One phase in ten tracks for 700 to 1,600 cycles with many
       held words, no restart and no reset pulse, and with ``cfg_hold_shift`` of 6 to 15, so that
       the blocks of the rate estimate grow. Elsewhere ``cfg_hold_shift`` is 0, 15, 2 to 7 or any
       value. Reset pulses of 3 to 6 cycles.
   * - ``arx_mlse``
     - y on a path through the current table with noise of 0, 4, 12 or 30, uniform, half at the
       rails, or bursts of whole words at one rail. Banks from sorted or unsorted targets with any
       rho, reset-like targets with rho at its cap of 96, 16 random entries, or targets and rho at
       the rails. ``s_dec`` on the path with 0, 2 or 10 % of the lanes redrawn, ``s_err`` small,
       uniform or at the rails. ``s_version`` steady or changed every 1, 3 or 5 words, ``enable``
       steady or toggled with probability 0.3 or 1 per word, ``s_valid`` with probability 1, 0.8 or
       0.3, both threshold sets redrawn with probability 0, 0.01 or 0.3 per cycle (unsorted, 0 and
       255 included). The first 100 cycles are noiseless on the capped table. Reset pulses as for
       ``arx_ffe``.
   * - ``arx_decode``
     - Uniform symbols or one level for whole words. ``cfg_precode``, ``cfg_bit_swap``, ``s_valid``
       and ``link_up`` drawn in every cycle with probabilities that change every 100 cycles. Reset
       pulses as for ``arx_ffe``.

.. list-table:: Conditions every run must reach
   :header-rows: 1
   :widths: 16 84

   * - bench
     - conditions
   * - ``arx_ffe``
     - a quarter of the words valid, 20 commits, 8 commits in a row, two reset pulses, both output
       rails, a word with every tap at an extreme
   * - ``arx_slicer``
     - a quarter of the words valid, 20 table changes, two reset pulses, a word without transitions,
       both error rails, a sample on a threshold in use, rho at -128 and at 96, unsorted targets
   * - ``arx_ingress``
     - a third of the words valid, 100 words with new corrections, two reset pulses, a clamp
       without a rail input
   * - ``arx_retime``
     - half of the words compared, corrected lanes and lanes clamped by the correction, a word with
       the correction disabled, 100 lanes kept from their correction by a saturated main-tap sample
       and 10 of them in lanes 0 to 3, two reset pulses, 20 compared words whose weights differ from
       those presented one edge before and one edge after their own, and at 288 lanes 1,000 lanes
       whose seven entries all clamp on one side and whose sum clamps
   * - ``arx_seq``
     - every stage entered three times, a timeout in each of the five timed stages, two lock losses,
       three phase locks, a window inside the detector bounds spoiled by a word without
       ``ted_update``, a window in data valid above the unlock threshold that a word without
       ``ted_update`` keeps from a lock loss, five signal losses with one in data valid, a window sum
       exactly on a compare bound, two reset pulses, an adaptation exit and 20 data-valid cycles on
       one-cycle means just below a threshold, ``cal_done`` high in a restart cycle with the minimum
       time met, ten scale changes in traffic, 20 version changes, two gain writes of 0.25 and two of
       4, five threshold commits, three ``cfg_lock_win`` commits and a window ended by a new length,
       three windows of both banks at different scales whose result for their stage differs from the
       result at the thresholds of their last word (one with scales a factor of 3 or more apart),
       three phase-lock windows that only the 2^w term keeps from steady (one with 16 T above
       -Pw x ``LANES``), five adaptation exits, and for ``adapt_blind`` and for ``hold_ready`` each,
       20 adaptation cycles in which that flag alone keeps the stage (minimum time met, lock found)
       and three exits as it changes. The directed runs need three phase-lock timeouts with
       ``cal_done`` high, and for each flag 20 held cycles and five exits.
   * - ``arx_cdr``
     - 20 slew-clamped steps, 5 code wraps, saturation of R and of F, 50 unqualified words, 50
       updates with a nonzero D, 100 updates with each gain set, 20 held cycles, two rises and one
       fall of ``m_freq_lock``, two restarts, two reset pulses, five gain changes, 50 words advanced
       by a valid H other than F, 20 restarts of the rate estimate by a window that is not quiet
       while acquiring and five such windows while tracking, 50 block growths, two to blocks of
       2^8 words and five that reach the span of a ``cfg_hold_shift`` of 6 or more, 20 values of H
       formed at a ``cfg_hold_shift`` of 5 or less, 20 words with enough transitions held back by a
       saturation burst, two runs without detector updates over two lock windows, three step and five
       gap restarts in tracking, 20 gap restarts that drop a valid H, ten settled fits that pass the
       step check, three registered gaps dropped by a low ``track`` and five dropped by a restart, five
       young estimates ended by a settled fit, 20 unsettled fits taken in a young estimate, 20 held
       words advanced by F while young without H, ten updates in every two-term form of the loop gain
       and one D in every two-term form of the detector scale. The rate-step phases together need
       four step restarts that keep a valid H, 400 words held by it and four gap restarts that drop
       a valid H
   * - ``arx_mlse``
     - every word from the second compared, a quarter of the words valid, 20 version changes, 4 bank
       rewrites, a word on the capped table, 10 enable changes with words in both modes, 20 threshold
       changes, two reset pulses, samples at both rails, differences clamped at both ends, words with and without
       disagreements, every reliability grade
   * - ``arx_decode``
     - a quarter of the words valid, 100 precoded and 100 swapped words, 10 valid words dropped by
       ``link_up``, a precoder sum that wraps, two reset pulses

``make test-unit BUILD=small`` and ``make test-unit BUILD=large`` build the model test and every
bench for the ``LANES`` of the build. The small build also builds the equalizer, slicer and detector
benches for 18 lanes, where the equalizer is a single lane group and the detector has one decoder. Each bench runs on seeds 1, 2 and 3 for
3,000 cycles, and the clock-loop bench for 20,000.
Builds and logs are kept in ``build/<build>/unit``.

Detector invariant
------------------

The sliding-block decisions must differ from a full-length Viterbi in under 1 in 100,000 symbols at
operating SNR. ``arx_invariant`` (``dv/model``) checks this on the bit-exact model. It makes ADC
samples as the top-level testbench does, from the channel table scaled so that the main cursor of the
outer level is 96 LSB times the gain of the case, with white Gaussian noise, rounding and clipping to
8 bits, but at a fixed sampling phase and without jitter. The samples pass through the whole model
chain of the large build (144 lanes, timing correction at its reset settings), and the decisions that
the decoders give for the corrected words are compared with ``viterbi_full`` run once over the same
corrected samples. Word 0 and the last two words are not compared.

``viterbi_full`` takes the same clip side per symbol as the detector. The program derives it from
the ADC sample at the main tap (high at 127, low at -128), because the ingress at its reset offset
and gain passes every sample unchanged, and it counts every symbol whose side differs from the clip
flags of the model.

The model has no adaptation, so each case uses fixed taps and targets from a least-squares solve in
double precision on 200,000 training symbols at the SNR of the case, for the target
T[d[n]] + rho T[d[n-1]] with T the channel levels times a solved gain. The main tap is pinned at 1.0
and the first precursor at 0. The first postcursor is held at 0 while rho is solved, as in the float
model, and is left free when rho is fixed, because only it can add the postcursor that the fixed rho
asks for. Taps and targets are rounded to their formats and rho to its code. The program prints the
taps, targets, rho and fraction of clipped symbols of every case. The SNR and the sampling phase of
each channel are those of the float model at a detector SER of 2e-4.

.. list-table:: Cases
   :header-rows: 1

   * - case
     - channel
     - SNR
     - phase
     - rho
     - gain
   * - ``flat``
     - flat
     - 18.2 dB
     - 0
     - solved
     - 1.0
   * - ``postcursor``
     - postcursor
     - 18.4 dB
     - 0
     - solved
     - 1.0
   * - ``optical``
     - optical
     - 18.7 dB
     - -0.205 UI
     - solved
     - 1.0
   * - ``postcursor_rho_cap``
     - postcursor
     - 18.4 dB
     - 0
     - code 96 (0.75), the cap
     - 1.0
   * - ``optical_clip``
     - optical
     - 18.7 dB
     - -0.205 UI
     - solved
     - 1.2
   * - ``postcursor_rho_above_cap``
     - postcursor
     - 18.4 dB
     - 0
     - code 127, run only when named
     - 1.0

At the gain of ``optical_clip`` the outer expected values lie beyond the rails, so the one-sided
metric of a clipped lane changes decisions there. The case must have at least 5 percent of its
symbols clipped.

A case passes when its disagreement rate is below 1e-5 over at least the requested number of
symbols, its detector SER lies between 2e-5 and 2e-3, within a factor of ten of the operating point,
and no clip side differs from the model's. A case that cannot run, such as one with a missing
channel table or a singular solve, fails, and the program exits non-zero on any failure.

``make invariant`` runs the five default cases with 10 million symbols each, outside CI. The run
allows at most 99 disagreements per case, so a true rate of 1.17e-5 or more fails with probability
0.95. ``make invariant-short`` runs ``optical``, ``postcursor_rho_cap`` and ``optical_clip`` with
1 million symbols each and allows at most 9. It fails a true rate of 1.6e-5 or more with probability
0.95, so it catches a detector that is clearly off, but only the full run tests the bound itself.

.. list-table:: ``make invariant``, 10,000,080 symbols per case, seed 1
   :header-rows: 1

   * - case
     - clipped
     - disagreements
     - rate
     - detector SER
     - final slicer SER
     - result
   * - ``flat``
     - 0.01 %
     - 0
     - 0
     - 2.24e-4
     - 2.24e-4
     - pass
   * - ``postcursor``
     - 12.8 %
     - 0
     - 0
     - 5.83e-4
     - 1.99e-3
     - pass
   * - ``optical``
     - 4.3 %
     - 0
     - 0
     - 2.47e-4
     - 7.65e-4
     - pass
   * - ``postcursor_rho_cap``
     - 12.8 %
     - 0
     - 0
     - 8.39e-4
     - 4.85e-3
     - pass
   * - ``optical_clip``
     - 14.5 %
     - 0
     - 0
     - 8.09e-4
     - 1.89e-3
     - pass
   * - ``postcursor_rho_above_cap``
     - 12.8 %
     - 2,713
     - 2.71e-4
     - 3.29e-3
     - 1.76e-2
     - fail, as expected above the cap

No case at or below the cap showed a disagreement, which bounds the rate below 3e-7 at 95 %
confidence for each. With the clip sides given to the sliding-block detector alone, ``optical_clip``
showed 527 disagreements in 10 million symbols and ``postcursor_rho_cap`` 936, so both cases catch a
branch metric that differs between the two detectors on clipped lanes. On the postcursor channel the
detector SER is about three times the float model's at the same SNR. The largest noiseless samples
of that channel are 144 LSB, which the 8-bit ADC clips at 127, and the float model does not clip.

Top-level testbench
-------------------

The top-level testbench is ``arx_sim``, a C++ program built with Verilator around ``arx_top`` for
each build (``build/small/arx_sim`` and ``build/large/arx_sim``). It models everything outside the
digital boundary, runs the block from random initial state with assertions on, and checks what the
block delivers against what was transmitted. Expected values come from the transmitted stream or from
the bit-exact model, never from the design.

.. list-table:: Models outside the digital boundary
   :header-rows: 1
   :widths: 20 80

   * - item
     - model
   * - transmitter
     - PRBS7 (x^7 + x^6 + 1), PRBS15 (x^15 + x^14 + 1) or PRBS31 (x^31 + x^28 + 1), two bits per
       symbol with the first bit of the stream on bit 2n+1, Gray mapping to the level index, optional
       1/(1+D) mod 4 precoder, level values from the channel table
   * - channel
     - pulse response from the channel table (flat, strong first postcursor or optical), linear
       between table points, r(t) = sum over j of a[j] p(t - j), scaled so that the main cursor of
       the outer level is 96 LSB times the analog gain (``--analog-gain``, 1.0 by default)
   * - noise
     - white Gaussian noise at the ADC input, variance set by the SNR, where the signal power is the
       mean square of the noiseless samples taken at the main-cursor phase, analog gain included
   * - jitter
     - random jitter (Gaussian, rms in UI), sinusoidal jitter (peak-to-peak amplitude in UI, frequency
       the symbol rate over a divider) and a frequency offset in ppm, all applied to the sampling
       instants
   * - ADC
     - sample i of a word on slice i mod 36, per-slice offset, gain and skew drawn uniformly within
       the stated bounds, skew trim t/512 UI per code, rounding, clipping to 8-bit two's complement
   * - phase interpolator
     - integrates the signed steps of ``m_pi_code`` (-32 to 31), 1/64 UI per code, a code seen after
       edge m sets the phase of the word sampled at edge m + 2; skew trims take the same latency
   * - clocks and resets
     - rx_clk at 368.9 MHz and pclk at 100 MHz with a random pclk phase, both resets held low for
       eight cycles of their own clock at the start, ``sig_det`` high unless a signal-loss event is
       scheduled
   * - APB
     - an APB4 master on pclk that runs the firmware sequences of the next section, one transfer at
       a time, with every address and field taken from the register header

A run starts cold: random interpolator phase, random initial state of every register
(``--x-initial unique`` at build time and a seeded random reset at run time), and the stated
frequency offset. The frequency offset is the transmitter's symbol rate above the local one, so a
positive offset makes the code fall.

Alignment
~~~~~~~~~

The testbench follows the latencies of the interface specification (section Latency) and of the
microarchitecture (sections Observation points and Sequence detector). Lane n of every internal word
is ADC sample n - 4, so the testbench reads each word a fixed number of cycles after the ADC word it
came from. The detector samples the corrected word one edge after ``retime_y`` holds it and delivers
it 24 edges later, and the decoder adds one edge. Until the design file list holds the detector, the
final slicer's decisions are decoded instead.

.. list-table::
   :header-rows: 1

   * - net
     - cycles after the ADC word
     - 200G build
   * - ``ffe_y``
     - 3
     - 3
   * - ``slicer_dec``
     - 5
     - 5
   * - ``retime_y``
     - 11
     - 12
   * - ``final_dec``
     - 13
     - 14
   * - ``m_rx_data`` and ``m_rx_rel``, with the detector
     - 37
     - 38
   * - ``m_rx_data``, without the detector
     - 14
     - 15

The seven-weight correction of the 200G build takes one more stage, so every net from ``retime_y``
on is one cycle later there.

The symbol that a lane carries is set by the sampling phase of its word, which the testbench knows,
rounded to the nearest symbol. When ``m_rx_valid`` rises, the delivered word is compared with the
transmitted stream at that symbol and at the latency above, and no other offset or latency is tried.
More than a quarter of the word wrong fails the run. The failure report then gives the latency at
which ``m_rx_data`` and ``slicer_dec`` do match, for diagnosis only. Because the offset is fixed
until the next loss event, a lost, repeated or slipped symbol shows up as a run of errors, and a
valid word with more than half its symbols wrong fails the run as a slip.

Checks in every run
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - check
     - rule
   * - reset
     - ``m_rx_valid`` is low from the fourth cycle of the initial reset until ``rx_rst_n`` rises
   * - lock
     - ``m_rx_valid`` rises within 60,000 cycles of the release of ``rx_rst_n``, and within 60,000
       cycles of the end of every loss event
   * - gap
     - ``m_rx_valid`` never falls outside the window of a scheduled loss event (signal loss, an
       ``rx_rst_n`` pulse, or a saturation burst and the 2,000 cycles after it)
   * - delivered data
     - every symbol of every valid word equals the transmitted data symbol, counted as symbol and bit
       errors; a test states how many errors it allows, and the words around a commit of
       ``PRECODE`` or ``BIT_SWAP`` are checked as Data switches describes
   * - saturation burst
     - a delivered word is left uncompared only when the rule of the interface specification (Input
       range) allows the burst to corrupt it: for a burst of ADC words b to e, words b - 2 to e + 3
       while the detector delivers and b - 1 to e + 2 while the final slicer does
   * - code slew
     - successive values of ``m_pi_code`` differ by at most 4 codes, except in the initial reset and
       for the step to 0 when an ``rx_rst_n`` pulse is seen
   * - watchdog
     - ``m_rx_valid`` is never low for longer than the stated number of cycles
   * - simulator
     - an assertion failure, a crash or a time-out fails the test

The monitor's bound checker (``arx_mon_sva``) asserts that ``CNT_WORDS`` adds one at the third edge
after a word is delivered with ``m_rx_valid`` high and at no other edge (``a_words_counted``), that
the other four counters move only at an edge at which ``CNT_WORDS`` moves, and that ``CNT_SAT``,
``CNT_DISAGREE`` and ``CNT_PSEUDO_ERR`` then add the saturation count, disagreement count and
pseudo-errors of that word taken at their own stages (``a_counters_with_words`` and
``a_counters``). It also asserts that every field of the ``MON`` set reaches the monitor's logic one
edge after it is in force, ``PE_THR`` through the registered limit (``a_mon_set_edge``).

The slicer SER is counted at ``final_dec`` and the tentative SER at ``slicer_dec``, both against the
transmitted line levels. The detector SER and the BER are counted at ``m_rx_data`` against the
transmitted data, so they measure whichever source delivers the word.
The eye histogram is read from the block's histograms. The simulation time is kept in ps, so an
assertion message at time t refers to rx_clk cycle t / 2711.

Firmware and register checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench reaches the block only through ``sw/arx_rx_regs.h``. The header gives every address,
field mask and reset value, so no address or field is written down twice. After ``presetn`` rises
the testbench brings the link up as firmware would.

.. list-table:: Bring-up
   :header-rows: 1
   :widths: 30 70

   * - step
     - check
   * - read ``ID`` and ``BUILD``
     - the identifier, ``LANES`` and ``DECODERS`` of the build from the header
   * - read ``LINK`` until ``RX_READY``
     - at most 64 reads
   * - read ``INT_STATUS``, clear it, read it again
     - ``RX_RESET`` set after power-up and clear after the write
   * - write every register of the seven sets, read each back
     - the value written, from the reset values and the options (``--precode``, ``--bit-swap``,
       ``--det-enable``, the PRBS pattern, ``--sat-threshold``, ``--force-rho``, ``--adapt-freeze``,
       ``--cal-freeze``, ``--post-window``, ``--snr-window``, ``--stage-min`` (``SEQ_MIN1``),
       ``--lock-window`` (``SEQ_LOCK.LOCK_WIN``), ``--blind-windows``
       (``ADAPT_SHIFT1.BLIND_WINDOWS``), ``--sigdet-min``, ``--cal-min``, ``--cal-window``,
       ``--cal-samples``, ``--cal-shifts``, ``--adapt-timeout``, ``--flock-window``,
       ``--gain-step``, ``--skew-interval``, and in the 200G build ``--slope-weights``)
   * - ``COMMIT`` with all seven bits
     - no error, and the control set is then in force for the data check and the model
   * - ``COMMAND`` with ``CLEAR_COUNTERS`` and ``CLEAR_HIST``, then ``INT_ENABLE`` 0
     - no error

Without options every value written is its reset value, so a run without register writes would
behave the same. At the end of a run the testbench takes a snapshot and reads every status and
counter register, then, unless ``--eye off``, freezes the histograms through ``MON_CTRL`` and
reads all 1,024 bins through ``IND_ADDR`` and ``IND_DATA``. The run closes with accesses that must
be refused or answered at once (an unmapped address, ``COMMIT`` of no set, a write to ``ID``,
``IND_DATA`` of space 3 and of slice 36) and a read of the 36 skew trims, each of which must equal
a value of ``m_skew_trim`` during its read. Outside the 200G build the run also writes and reads
``RETIME_SLOPE0`` and ``RETIME_SLOPE1``, which must behave as unmapped addresses there.

The slope weights of ``RETIME_SLOPE0`` and ``RETIME_SLOPE1`` belong to the control set, so the
model takes them with the rest of that set at every commit. ``--slope-weights`` writes its seven
weights (-3 to +3, each -128 to 127) at bring-up. The option and the two registers exist in the
200G build only, and another build refuses the option. The 200G harness does not build without
both registers in the register header and stops with "cannot run" when its field list lacks them.

Every transfer is checked against the completion rules of the interface specification (section
Registers, Transfers). An access to a plain register completes in its first access cycle without
error, an unmapped address or an indirect address out of range completes at once with
``s_apb_pslverr`` high and ``s_apb_prdata`` 0, and a ``COMMIT``, ``COMMAND`` or ``IND_DATA``
transfer completes within 12 pclk plus 12 rx_clk cycles. After a ``presetn`` pulse the bound starts
12 pclk plus 12 rx_clk cycles after the release, and this holds after power-up too. A waiting
transfer must end with PSLVERR when ``rx_rst_n`` was low at its first access edge and one pclk cycle
later, or fell more than three rx_clk plus four pclk cycles before it completed while it started
before the release, and it must end without error when no ``rx_rst_n`` pulse came near it. Between
the two either outcome is accepted and noted, because the domains are asynchronous. Reads of
settings, ``INT_ENABLE`` and ``IND_ADDR`` must return what was last written, a write-only register
reads 0, and ``ID`` and ``BUILD`` keep their values.

``irq`` is compared after every write of ``INT_STATUS`` or ``INT_ENABLE`` with the enabled bits of
the status last read, two pclk cycles after the write completes. With ``--irq`` the status is
cleared and the named bits are enabled when ``m_rx_valid`` first rises, because calibration
saturates the ingress at times before that, and a handler runs on
every rise of ``irq``. It reads ``INT_STATUS``, clears ``INT_ENABLE`` and reads the status again
(the bits stay set while ``irq`` falls), sets ``INT_ENABLE`` again (``irq`` rises), clears the bits
with a write of one (``irq`` falls) and reads them clear. Every event that the testbench makes for
an enabled bit must raise ``irq`` within 12 pclk plus 12 rx_clk cycles, plus the synchronizer of
``sig_det`` (3 rx_clk cycles) or the ingress and monitor pipeline (8 rx_clk cycles) for a
saturation burst. ``SIGNAL_LOSS`` and ``RX_RESET`` must never be set without a ``sig_det`` fall or
an ``rx_rst_n`` pulse.

With ``--prbs-check`` the testbench runs the PRBS checker of the interface specification on
``m_rx_data`` (three flags per wrong bit, lock after 16 clean valid words, loss after 16 flagged
ones, unlocked while ``m_rx_valid`` is low) and keeps its word count, flag count and lock state for
every valid word. ``CNT_WORDS`` of the snapshot must equal one of its word counts, and
``CNT_PRBS_ERR`` and ``PRBS_LOCK`` must equal the testbench's figures at that word. A test that
expects errors fails when the testbench raised no flag. The bits delivered per cycle are
``CNT_WORDS`` x 2 x ``LANES`` over the cycles from data valid to that word. ``ST_LINK.PI_CODE`` must
be a code of ``m_pi_code`` during the snapshot, and when no commit falls near the snapshot the taps,
targets and rho of ``ST_TAP``, ``ST_LEVEL`` and ``ST_RHO`` must equal the last commit seen at the
observation points.

With ``--check-model`` the testbench also keeps three sums for every valid word, taken from the
model's replay of the same ADC words and never from the block. They are the saturated ingress
samples of the word, the lanes where the model's detector and final slicer disagree, and the lanes
whose final-slicer error reaches the applied ``PE_THR``. The limit takes ``PE_THR`` as committed and
the signal scale of the model word of the ADC word sampled ten cycles after this one (eleven in
the 200G build), which is the newest bank when the monitor forms the limit. ``CNT_SAT``, ``CNT_DISAGREE`` and ``CNT_PSEUDO_ERR``
of every checked snapshot must equal the sums at the word that ``CNT_WORDS`` names. The capture edge
of a ``MON`` commit is known only to lie inside its transfer. When such a commit changes ``PE_THR``
while a word is at the final slicer, the pseudo-error sum is not compared from that word until the
counters clear, and the log says so. A run without the model logs that the counters were not
compared.

With ``--eye check`` the histogram counts of the four levels must add up to half the cycles with a
valid final-slicer word (``ffe_valid`` ten cycles earlier, eleven in the 200G build) between the end of the bring-up clear
(256 cycles after it) and the freeze, within the uncertainty of both commit edges and four counts.
The peak bin of each level must lie within 8 LSB of its target in ``ST_LEVEL``.

Data switches
~~~~~~~~~~~~~

With ``--commit-data`` the testbench writes ``CTRL`` with ``BIT_SWAP``, ``PRECODE`` or both inverted
and commits the control set alone in traffic. From the first access edge of the ``COMMIT`` write, or
from the transmitter's switch when that comes first, every delivered word is held and compared with
the decoding of the transmitted line symbols under the old and the new setting. When the write has
completed and two more words have come, the held words must split at exactly one word into words that
match the old setting and words that match the new one. A word that matches neither, a second switch
or a slip therefore fails the run. Because edge N cannot be seen at the ports, the switch word is
checked against the bound that the interface specification (Registers, Commit edges) gives from the
bus: no earlier than the second rx_clk edge after the first access edge and no later than the first
edge after the completion. The held words then count as symbols and errors under the setting of
their side.

A change of ``PRECODE`` also switches the transmitter's precoder, at lane 0 of a word not yet
generated. The testbench predicts the first access edge of the ``COMMIT`` write from the pclk phase,
adds the distance from the access edge to the switch word of the last switch, and queues the write
so that the receiver switches at that word. A symbol that the two ends code differently is compared
with the decoding of the line symbols and is not an error. Such symbols may fill at most one word
more than lie between the two switches, the extra word for a sampled symbol that moves before the
switch is delivered, and every other symbol must equal the data sent. A change of ``BIT_SWAP`` alone
leaves no such symbol.

The PRBS checker then runs again over the held words, each in the bit order of the rule of the
interface specification (Histograms and monitors), so that the word delivered one edge before the
switch word is read in the new order. Its flags and those of the first bits of the next word are
counted as the block counts them.

Model replay
~~~~~~~~~~~~

With ``--check-model`` the bit-exact model is stepped with the ADC word of edge t after the nets of
edge t have been read, and every change of the settings is replayed to it first. A commit
(``adapt_commit`` high after edge t) is sampled at edge t + 1 and applies from the word that the
equalizer samples at edge t + 2, which is the ADC word of edge t, so the taps, targets and rho of
``adapt_coef``, ``adapt_level`` and ``adapt_rho`` go to ``Model::commit`` before that word. The
ingress corrects the word of edge t with the offset and gain presented at edge t + 1, which are
``ingress_offset`` and ``ingress_gain`` after edge t, and a change of them goes to ``Model::set``
before the same word. At the step of an accepted gain write, the edge at which the ingress gains
take C', the model takes the targets of the commit seen there or, when ``adapt_commit`` is low,
(t x F + 128) >>> 8 of the targets in force, so the word of the step is the first with the scaled
targets, as the interface specification requires. While a reset is in effect and until its release has been seen, the model is
rebuilt with the reset settings, because the block returns to them. The comparison therefore holds
exactly with adaptation and calibration running.

The harness reads ``adapt_commit``, ``adapt_coef``, ``adapt_level``, ``adapt_rho``,
``ingress_offset``, ``ingress_gain`` and ``table_version`` in every RTL build, and a run that needs a
unit or observation point that the build lacks stops with a "cannot run" message and fails.
``table_version`` must be 0 after every reset and invert at every commit edge, and
``adapt_commit`` is never high in two cycles in a row.

Netlist build
~~~~~~~~~~~~~

``make gate-sim`` builds the same harness around the synthesized netlist with ``ARX_NETLIST=1``,
where the RTL builds set 0. The netlist holds only the ports and the observation points that
``dv/gate/observe.py`` gathers (``ffe_y``, ``ffe_valid``, ``slicer_dec``, ``retime_y``,
``final_dec``, ``seq_state`` and ``cdr_freq``), so every other read inside ``arx_top`` is compiled
out, and a run that asks for a check on a signal the netlist lacks stops with "cannot run". The checks
on the ports, the APB and ``irq`` run as in the RTL build, while the commit spacing, the table
version and the snapshot against the last commit print ``CHECK <name> not run: netlist build`` and
never count as passed.

Top-level tests
---------------

``make test-top BUILD=small`` and ``make test-top BUILD=large`` build ``arx_sim`` once and run every
test of the top-level test list in ``dv/tests/cases`` on its fixed seed. Each test is one run of
``arx_sim`` from cold start, and the log of each test is kept in the build folder. The tests run in
parallel, as many at a time as ``TOP_JOBS`` (by default the number of processors), and a test that
runs longer than ``TOP_TIMEOUT`` seconds (900 by default) is stopped and fails. The results are
printed in the order of the test names, with a summary line at the end. Unless stated,
the flat channel is used at an SNR of 32 dB with a frequency offset of +150 ppm, and the test allows
no delivered error.

.. list-table::
   :header-rows: 1
   :widths: 18 7 75

   * - test
     - seed
     - checks
   * - cold_start_plus
     - 11
     - Lock from random phase at +150 ppm with slice offsets up to 6 LSB and skews up to 0.05 UI,
       then 288,000 symbols of PRBS31 without error.
   * - cold_start_minus
     - 12
     - The same at -150 ppm with PRBS15.
   * - prbs_wraps
     - 13
     - 720,000 symbols of PRBS7 without gap or error across at least three wraps of the phase code.
   * - model_match
     - 14
     - At 18 dB, with offsets and skews, ``ffe_y``, ``retime_y``, ``m_rx_data`` and ``m_rx_rel``
       equal the bit-exact model on every lane of every word from lock on (432,000 symbols). The
       model is fed the same ADC words from the first cycle and holds the reset settings, with the
       detector enabled, which is the source of every valid word. Without the detector
       ``m_rx_rel`` must be zero.
   * - signal_loss
     - 15
     - ``sig_det`` falls and the signal is removed for 1,000 cycles. ``m_rx_valid`` must fall within
       5 cycles of ``sig_det`` and stay low while it is low, the link must relock and the data must
       be free of errors afterwards.
   * - saturation_burst
     - 16
     - Three bursts of four words at the ADC rails, 500 cycles apart. The delivered words that the
       interface specification allows a burst to corrupt (Input range) are not compared, and every
       other word must be free of errors. Valid may stay high or fall and relock.
   * - single_level
     - 17
     - The transmitter repeats the top level for 2,000 cycles. ``m_rx_valid`` must stay high, the
       sampling phase must move by at most 0.25 UI against the symbols during the run (the code
       follows the frequency offset), and the data, the run included, must be free of errors.
   * - injected_error
     - 18
     - With precoding off one line symbol is moved to the adjacent level. Exactly one delivered
       symbol is wrong, at the injected position, with at most two bit errors. The block's PRBS count
       must agree with the testbench's.
   * - reset_rx
     - 19
     - ``rx_rst_n`` falls after edge r and is held low for 8 cycles in mid-traffic. ``m_pi_code``
       may move within the slew limit until edge r + 2, must step to 0 at once at edge r + 2 or
       r + 3 and must hold 0 up to edge r + 9, the last edge before the release can be seen.
       ``m_rx_valid`` must be low over the same edges from r + 3, the link must relock and the data
       must be free of errors. A ``COMMIT`` of every set starts in the first pclk cycle after
       ``rx_rst_n`` rises, and the firmware then reads ``RX_RESET`` and commits every set again.
   * - reset_p
     - 20
     - ``presetn`` is pulsed low for 8 pclk cycles in mid-traffic. The link must keep running with no
       valid gap and no error. A read of ``CTRL`` starts in the first pclk cycle after ``presetn``
       rises and must return the reset value, ``ST_LINK`` must read 0, and the firmware then writes
       and commits every set again.
   * - cold_flat_plus, cold_flat_minus, cold_postcursor_plus, cold_postcursor_minus,
       cold_optical_plus, cold_optical_minus
     - 31 to 36
     - Cold start on each channel at +150 and -150 ppm (PRBS31 and PRBS15) with slice offsets up to
       6 LSB, gains within 5 percent and skews up to 0.05 UI. The link must pass the detector stage
       and reach data valid within 60,000 cycles with the detector in the design, then deliver
       288,000 symbols without error, compared with the model as in model_match.
   * - single_level_top, single_level_inner
     - 37, 38
     - A single-level run of 8,000 cycles at the top level (+150 ppm) and at an inner level
       (-150 ppm). Besides the rules of single_level, the taps, targets and rho of every commit, the
       ingress offsets and gains and the skew trims must keep the values they have 1,024 cycles into
       the run until its end. The 1,024 cycles let an adaptation window that began before the run
       close.
   * - cdr_hold_burst_minus
     - 32
     - With ``ADAPT_MIN`` 128, ``DET_MIN`` 8 and ``LOCK_WIN`` 6 at -150 ppm and 26 dB, a burst of
       180 rail words 100 cycles after data valid and a run of 10,000 cycles at level 2 from 400
       cycles, checked as single_level and saturation_burst. The symbols of the run leave about
       5,000 cycles of traffic after the single-level run in the large build and about 20,000 in
       the small build.
   * - cdr_hold_burst_plus
     - 37
     - As cdr_hold_burst_minus at +150 ppm, with a run of 12,000 cycles at the top level.
   * - cdr_hold_short_minus
     - 144
     - As cdr_hold_burst_minus with ``BLIND_WINDOWS`` 0, so the adaptation stage lasts about 128
       cycles and the hold starts from the rate measured over a short stay in adaptation.
   * - cdr_hold_short_plus
     - 145
     - As cdr_hold_short_minus at +150 ppm, with a run of 12,000 cycles at the top level.
   * - commit_traffic
     - 39
     - 720,000 symbols of PRBS31 with adaptation committing, at least 8 commits while valid, no gap
       and no error, compared with the model.
   * - commit_wrap_plus, commit_wrap_minus
     - 40, 41
     - A phase wrap on the edge that samples a commit, at +150 and -150 ppm with PRBS7, then no gap
       and no error. The first run finds the first commit 1,500 cycles after data valid. Further
       runs from the same seed ramp an extra transmitter phase in over 512 cycles, starting 1,024
       cycles before that commit, and correct it by a secant on the code until the code wraps at
       the commit edge (at most eight runs). The runs agree up to the ramp, so the commit stays on
       its edge. The last run is checked in full and fails without the coincidence.
   * - skew_alternate
     - 42
     - Skews of +0.05 UI on even and -0.05 UI on odd slices at 18.42 dB, 0.2 dB above the SNR at
       which theory gives SER 2e-4. At the end every slice's skew plus its trim, less the mean over
       the slices, must be within 4 codes. The detector SER of 3,000,000 symbols counted from
       10,000 cycles after data valid must be at most 2e-4. The trims are still settling in the
       first of those cycles, which are therefore not counted.
   * - trim_centre
     - 43
     - Background calibration over 1,440,000 symbols at 25 dB with offsets, gains and skews. While
       valid, no trim may reach -31 or 30, the limits that calibration keeps it within, and at
       least one trim must move after data valid. From the end of reset on, a cycle in which all
       36 trims step by the same code is a re-centring. It must come exactly two cycles after the
       last change of the trims, with a sum of 36 or more before a step down and -36 or less
       before a step up. A sum of 36 or more, or of -36 or less, must not outlast those two
       cycles.

   * - eye_histogram
     - 61
     - At 25 dB the whole eye is read and checked as described under Firmware and register checks,
       with the PRBS count check.
   * - precode_injected
     - 62
     - Precoding on in the transmitter and through ``CTRL.PRECODE``. One injected line-symbol error
       gives exactly two wrong data symbols, the injected one and the next, with one bit error
       each. The PRBS count must agree and the model must match.
   * - prbs_noise
     - 63
     - At 17.5 dB, where errors come in most words, ``CNT_PRBS_ERR``, ``CNT_WORDS`` and
       ``PRBS_LOCK`` must agree with the testbench's checker.
   * - reg_traffic
     - 64
     - From 200 cycles after data valid, every register of every set is written and all seven sets
       committed, round after round without a pause, with the values in force except
       ``MON_THR.PE_THR`` and ``MON_CTRL.SNR_WINDOW``, which alternate. At least four rounds, no gap
       or error, the model matches and the PRBS count agrees.
   * - commit_fields
     - 122
     - From 200 cycles after data valid, one set at a time is written with every field moved by one
       code and committed alone, and after all seven sets a second pass restores the bring-up
       values, round after round. ``PRBS_SEL`` moves between 2 and 3, which both select PRBS31, and
       ``SNR_WINDOW`` drops by 4. ``PRECODE``, ``BIT_SWAP`` and ``ADAPT_CTRL.FORCE`` keep their
       values, because a change of them in traffic changes the delivered data or replaces the
       adapted taps, and commit_data_fields and the force cases change them instead. Every set must
       be committed alone at least twice, with no gap or error and the PRBS count in agreement.
   * - commit_data_fields
     - 123
     - From 200 cycles after data valid, ``BIT_SWAP`` alone, ``PRECODE`` alone and both are changed
       in turn, each written to ``CTRL`` and committed alone, 400 cycles after the last switch was
       resolved. Every switch is checked as Data switches describes, and at least two of each kind
       must be resolved, with no gap or error and the PRBS count, the flags of the ``BIT_SWAP``
       switches included, in agreement. The case runs without the model, because the switch word is
       known only from the data, after the model has taken the word.
   * - reset_rx_odd, reset_rx_even
     - 65, 66
     - reset_rx with ``BIT_SWAP`` committed at bring-up, after one and after two ``COMMIT`` writes
       of every set. The data after the relock must have its bits swapped.
   * - reset_p_odd, reset_p_even
     - 67, 68
     - reset_p with ``BIT_SWAP`` committed, after one and after two ``COMMIT`` writes. The link
       must keep delivering swapped bits without a gap or an error, so the settings in force did not
       change.
   * - reset_rx_commit, reset_p_commit
     - 69, 70
     - A ``COMMIT`` of every set is started 2,000 cycles after data valid. ``rx_rst_n`` falls at the
       edge that starts its access phase, so the request meets the rx_clk domain in reset and the
       ``COMMIT`` must end with PSLVERR. ``presetn`` falls at the first edge at which the
       ``COMMIT`` waits, and the master abandons it. Then as reset_rx and reset_p, except that the
       access after ``rx_rst_n`` rises waits for the cut ``COMMIT`` to complete.
   * - reset_p_det_off
     - 71
     - ``DET_ENABLE`` 0 is committed at bring-up at 20 dB, and a ``presetn`` pulse falls in traffic.
       The model, which keeps the final slicer as the source, must match every word, so the detector
       was never enabled again.
   * - irq_signal_loss, irq_saturation, irq_lock_loss
     - 72 to 74
     - A signal loss, three saturation bursts (``SAT_THR`` 8) and an SNR drop to 4 dB for 3,000
       cycles, which must end data valid on lock loss. Each event raises ``irq`` with its own bit
       enabled, and the handler checks the masked, raised and cleared states. The link must relock
       and the data must be free of errors outside the events.
   * - rho_preset_flat
     - 75
     - rho is forced to 32 (0.25) through ``FORCE_RHO`` and ``ADAPT_CTRL.FORCE`` at bring-up.
       ``ST_RHO`` must read 32 200 cycles after the commit, the force is released, and ``ST_RHO``
       must be within 0.024 (3 codes) of 0 at the end.
   * - snr_window
     - 77
     - No noise, calibration frozen through ``CAL_CTRL`` and ``MON_CTRL.SNR_WINDOW`` 8. A freeze
       holds the corrections in force, so ``rx_rst_n`` is pulsed at cycle 6,000, before data
       valid, and the commit that follows it freezes the reset offsets and gains before the first
       calibration window closes. rho is held at 8 (0.0625) by a force so that the error is not
       zero. The top level is sent for 3,000 cycles from 3,000 cycles after data valid, which
       makes every lane of every word alike. A snapshot 4,500 cycles after data valid takes
       ``SNR_SUM``. The lane that the monitor takes from each word and the word that starts its
       window are not specified, so the sum must lie between the least and the largest sum of
       e^2, taken from the model's final-slicer errors, over every window of 256 valid words that
       can have closed last before the snapshot. In this run the two bounds meet, so a window of 255 or 257
       samples, or one that never closes, fails. ``final_dec`` must equal the model's decisions.
   * - rho_flat
     - 78
     - The options of model_match at 18 dB, with rho forced to 32 (0.25) at bring-up and released
       before the adaptation stage. At rho 0 the decision-free step does not depend on the sign of
       its rho term, so the preset is needed to test that sign. rho must have fallen below 0.2
       where the decision-free phase ends (``adapt_blind`` falling), which a step of the wrong
       sign cannot do. rho must end within 0.024 (3 codes) of 0, the float model's value on the
       flat channel, and the detector SER must be at most 5e-4, the theoretical SER 0.2 dB below
       18 dB (3.9e-4) with three standard deviations of the count added.
   * - trim_recentre
     - 85
     - Skews of +0.03 UI on every sixth slice and -0.006 UI on the others at 28 dB, inverted 500
       cycles after data valid and every 8,000 cycles after that, over 11,100,000 symbols (about 19
       inversions in the small build and 9 in the large build). The trims of the six slices travel
       far, so the trim sum runs past 36 and past -36 in turn. The checks of trim_centre apply, and
       at least one re-centring in each direction must come while valid. The trim sum must also
       land on exactly 36 or exactly -35 at least once, where re-centring bounds one code off would
       act differently. The sum moves by several codes in an interval while the six travel
       together, so it lands on those values only now and then. Three inversions over 1,296,000
       symbols gave no landing in the small build, and the long train gives several in both builds.
       The case runs at 28 dB because an inversion leaves the six slices up to 0.06 UI off for a
       few intervals, which at 25 dB gave a single symbol error in some runs.
   * - force_release
     - 80
     - Taps, targets and rho are frozen through ``ADAPT_CTRL`` at bring-up, so no commit may come
       after the bring-up. 2,000 cycles after data valid the targets are forced to the values of
       ``ST_LEVEL`` changed by -2, -1, +1 and +2, with the adaptation and force sets in one
       ``COMMIT``. The first commit must carry the forced targets with the taps and rho unchanged,
       within 65 cycles of the write. While the force is held, every commit must carry the forced
       values exactly 65 edges after the one before, and a snapshot 195 cycles after the write must
       read the forced values of every forced group in ``ST_TAP``, ``ST_LEVEL`` or ``ST_RHO``, here
       and in every case with ``--force``. After 1,000 cycles the force is released
       right behind a commit, so that the release falls between two commit slots. Exactly one
       commit must follow, at the next slot, for the request of the last forced edge, and none
       after it to the end of the run.
   * - force_together
     - 81
     - With adaptation running, taps, targets and rho are forced in one ``COMMIT`` 2,000 cycles
       after data valid, to the values read back from the snapshot with c(-2) lowered by 2, c(+2)
       raised by 2, the targets moved by -2, -1, +1 and +2 and rho raised by 2. The first commit
       with any forced value must carry all of them, the held commits are checked as in
       force_release, and the force is released after 2,000 cycles. The model must match every
       word, the PRBS count must agree, and there must be no gap or error.
   * - force_taps_traffic, force_levels_traffic, force_rho_traffic
     - 124, 125, 126
     - With adaptation running, one group alone is forced 2,000 cycles after data valid, to the
       values of force_together, and the first commit with the forced values and the held commits
       are checked as there. The force is released after 2,000 cycles, and at least one window
       commit must follow the release and its pending commit within 4,096 cycles. The model must
       match every word, the PRBS count must agree, and there must be no gap or error.
   * - main_force_commit
     - 142
     - With taps, targets and rho forced and calibration frozen, ``ADAPT_MAIN`` moves by 16 and back 65 times, each time with new forced values in one ``COMMIT`` of both sets at a later phase of the table drain, and every commit must carry the whole old set or the whole new one, the new one within one drain.
   * - plock_timeout_relock
     - 141
     - At an outer level of 56 LSB, 30 dB and ``SEQ_MIN0.CAL_MIN`` 0, phase lock is made to time out from data valid and the ``SEQ`` set is restored, and ADC calibration must last more than one cycle, ``ST_GAIN.COMMON`` must come back within 1/16 of its value before and data valid must return within 60,000 cycles.
   * - rho_cap_burst
     - 82
     - c(+1) is held at 192 (0.75) through ``ADAPT_POST`` and rho is forced to 96 (0.75, its cap)
       at bring-up and held, so the equalized flat channel has a first postcursor of 0.75 that the
       detector matches. Three bursts of four words at the ADC rails, 500 cycles apart, run
       through the detector with its checkers on. The model must match every word, the PRBS count
       must agree, and every delivered word that the bursts cannot corrupt must be free of errors,
       with no slip.
   * - skew_interval
     - 86
     - The link of trim_centre over 288,000 symbols with ``CAL_SKEW.INTERVAL`` set to 3 at
       bring-up, and the checks of trim_centre. From phase lock on, a change of the trims that is
       not a re-centring is a skew step. No trim may move by more than one code in a cycle, and the
       first step after phase lock may not come before two windows have passed. After every step
       a snapshot reads ``ST_DISCARDS.CAL`` before the next window can close. Two steps of one
       phase-lock run must be a whole number of 512-cycle windows apart, and the windows between
       them that were not discarded must make up whole intervals. At least three pairs of steps
       must be checked, and the data must be free of errors.
   * - cal_sat_discard
     - 87
     - ``CAL_LEVEL.SAT_MAX`` is lowered to 1.5 words of rail samples (108 in the small build, 216
       in the large build) and committed 100 cycles after data valid. From 2,000 cycles after
       data valid, three bursts of three words at the ADC rails come 700 cycles apart. However a
       burst splits between two windows, exactly one of them passes the limit, and the background
       saturation has a margin of half a word. ``ST_DISCARDS.CAL``, read through a snapshot before
       the first burst and two windows after the last, must rise by exactly 3. The ingress offsets
       and gains must change only at edges a whole number of windows apart, and never at the end
       of the window that holds the middle word of a burst. When that word lies within 8 cycles of
       a window boundary, either neighbouring window may be the discarded one, and at least one
       burst must lie clear of a boundary. Every delivered word that the bursts cannot corrupt
       must be free of errors.
   * - cold_gain_half_flat, cold_gain_half_optical, cold_gain_half_postcursor
     - 91 to 93
     - Cold starts with the detector on, offsets, gain spread and skews as in cold_flat_plus, at an
       analog gain of 0.5 on each channel (the bottom of the input range), the frequency offset
       alternating in sign. Data valid within 60,000 cycles from the detector stage, then 288,000
       symbols of PRBS31 without error and the block's PRBS count equal to the testbench's. The
       stage trace prints the entry of every sequencer stage.
   * - cold_gain_double_flat, cold_gain_double_optical, cold_gain_double_postcursor
     - 94 to 96
     - The same cold starts at an analog gain of 2.0, above the input range (43 to 48 percent of
       the ADC samples at the rails). The checks of the out-of-range start apply until the gain
       returns to 1.0 at cycle 20,000, and from then on those of cold_gain_half_flat, with data
       valid due within 60,000 cycles of the return.
   * - cold_top_flat, cold_top_optical, cold_top_postcursor
     - 131 to 133
     - The same cold starts at the top of the input range: an analog gain of 1.28 on the flat
       channel, where the limit of 15 percent of the samples at the rails applies, 1.015 on the
       optical channel and 1.0 on the strong-postcursor channel, where the noiseless peak of 144 LSB
       at the main-cursor phase applies. ``--clip-range`` checks the run against the range, with
       at least 12 percent at the rails on the flat channel, so that the run is near the top. The
       fraction is taken over the whole run and not window by window.
   * - jitter_flat, jitter_optical, jitter_postcursor
     - 97 to 99
     - Cold starts as above at unit analog gain with 0.2 UIpp of sinusoidal jitter at 1/20,000 of
       the symbol rate and +150 ppm. Data valid within 60,000 cycles, then 1,440,000 symbols of
       PRBS31 without error, gap or slip, and the PRBS counts equal.
   * - lock_loss_gain_half, lock_loss_gain_unit, lock_loss_gain_double
     - 101 to 103
     - The SNR drop of irq_lock_loss at analog gains of 0.5, 1.0 and 2.0. The lock monitor must
       take the link out of data valid and raise ``LOCK_LOSS``, the link must relock, and the data
       outside the drop must be free of errors. At 2.0 the input is out of range, so the
       out-of-range checks apply first and the gain returns to 1.0 at cycle 20,000, and the drop
       comes 2,000 cycles after the data valid that follows. The data of the three cases at 2.0
       are PRBS31 with the block's PRBS count checked.
   * - lock_loss_half_optical, lock_loss_half_postcursor, lock_loss_double_optical,
       lock_loss_double_postcursor
     - 111 to 114
     - The same SNR drop at analog gains of 0.5 and 2.0 on the optical and strong-postcursor
       channels, the frequency offset alternating in sign, with the gain of 2.0 returned to 1.0 at
       cycle 20,000 as in lock_loss_gain_double.
   * - low_snr_flat, low_snr_optical, low_snr_postcursor
     - 104 to 106
     - From 1,000 cycles after data valid the SNR stays at 15 dB, the lowest point of the sweep.
       ``m_rx_valid`` must not fall (a fall is a gap, because no loss event is scheduled) over
       720,000 symbols, every delivered word is PRBS-counted, the block's count must equal the
       testbench's and flags must have been raised.
   * - low_snr_half_flat, low_snr_half_optical, low_snr_half_postcursor
     - 115 to 117
     - The same step to 15 dB at an analog gain of 0.5 on each channel, the frequency offset
       alternating in sign.
   * - cal_hold_outer, cal_hold_inner
     - 107, 108
     - On the strong-postcursor channel the transmitter repeats the top level (or level 1) for
       9,000 cycles from 3,000 cycles after data valid, with the freeze check of
       single_level_top. The 36 offsets and 36 gains are read through ``IND_DATA`` 3,600 and 9,400
       cycles after data valid and must be equal, and so must their mean, the common gain. From
       the end of the run on (12,000 cycles after data valid) the data must be free of errors, and
       no word may slip at any time. At the top level the run clips at the ADC, because the first
       postcursor adds to the main cursor.
   * - cal_hold_burst
     - 109
     - The strong-postcursor channel with ``CAL_LEVEL.SAT_MAX`` lowered to 1.5 words as in
       cal_sat_discard and a train of 28 bursts of three rail words, one every 256 cycles, from
       3,000 cycles after data valid, so every calibration window of the train holds a whole
       burst over the limit. The readbacks at 3,600 and 7,900 cycles must be equal, and from
       10,000 cycles after data valid, after the train, the data must be free of errors.
   * - rails_optical
     - 110
     - A cold start on the optical channel at unit analog gain. From data valid on, the fraction of
       samples at the 8-bit rails at the ingress output must be no higher than at the ADC output.
       The model replay runs too, so the ingress that the count uses is checked against the
       equalizer output of the same words.
   * - cal_gain_write
     - 118
     - A gain of 1.25 (``CAL_SCALE.FACTOR`` 320) is written on the flat channel 2,000 cycles after
       data valid, by the factor, a commit of the calibration set and ``COMMAND.GAIN_WRITE``.
       ``ST_GAIN.COMMON`` must then read (C x F + 128) >> 8 of the C read before, and
       ``GAIN_REFUSED`` must be 0. The 36 ingress gains must step at one edge, each by C' - C
       on top of its match, and the word of that edge must reach the slicer within 72 cycles of
       the command. The model takes the scaled targets from that word on, and the tentative
       slicer must match it in every word from the command to 64 words after the step. The
       targets, the slice gains and the discards are bounded as described below the table. The
       PRBS count must agree, and the data must be free of errors, gaps and slips.
   * - gain_write_series
     - 143
     - Four gain writes on the flat channel at 30 dB, 1,260 cycles apart from 2,000 cycles after
       data valid, each of ``FACTOR`` 512 when C' and the scaled targets stay in range and 128
       otherwise, with the background step off. Every write must be accepted with
       ``ST_GAIN.COMMON`` at C', no delivered symbol from 64 words before the step to 256 after
       it may be wrong, and the model replay must stay exact across each step.
   * - cal_window_256_plus, cal_window_256_minus, cal_window_256_low, cal_window_256_mid
     - 151 to 154
     - Cold start on the flat channel at 28 dB and an outer level of 84 LSB, with slice offsets up
       to 4 LSB, gain errors up to 3 percent and skews up to 0.03 UI, at +150, -150, +40 and
       -95 ppm. ``SEQ_MIN0`` has ``SIGDET_MIN`` 8 and ``CAL_MIN`` 0, and ``CAL_CTRL.WINDOW`` gives
       256 samples of each slice in a window (3 in the small build, 2 in the large build, 1 in the
       200G build), with ``CAL_LEVEL.LEVEL_MIN`` and ``SAT_MAX`` scaled from their resets to that
       window. Every stay in ADC calibration must be shorter than its timeout of 6,000 cycles,
       data valid must come within 60,000 cycles, and 288,000 symbols of PRBS31 must follow
       without error.
   * - cal_window_512
     - 155
     - The same at +120 ppm with 512 samples of each slice in a window.
   * - cal_window_128, cal_window_64
     - 157, 158
     - The same at -60 and +100 ppm with 128 and 64 samples of each slice in a window. The 200G
       build runs cal_window_128 alone, because its shortest window holds 128 samples of a slice.
   * - cal_window_shortest
     - 156
     - The same at -130 ppm with ``CAL_CTRL.WINDOW`` 0 (16 cycles).
   * - rails_optical_half
     - 119
     - The rail check of rails_optical at an analog gain of 0.5.
   * - rails_optical_half_low_snr
     - 127
     - The rail check of rails_optical_half at +150 ppm, with the SNR stepping from 32 to 15 dB
       1,000 cycles after data valid and staying there for at least 720,000 symbols, with the PRBS
       count checked. The background gain step must bring the ingress back inside the ADC's rails,
       so the rail check counts from the settling point described below the table. With
       ``--expect-step-after-event``, ``ST_GAIN.STEPS`` is read from a snapshot that completes
       before the SNR step and from one at the settling point, and the second count must be the
       higher. At 15 dB the noise at the ADC rises from 0.9 to 6.2 LSB rms against a noiseless
       peak of 70.6 LSB at the main-cursor phase, so the window peak grows by far more than the
       2.4 percent between ``CAL_GAIN.PEAK_TARGET`` (124), from which ADC calibration set the
       common gain, and ``CAL_SCALE.STEP_LIMIT`` (127). Every window after the fall is then at the
       limit, and the step rule of the specification gives a step within three windows. Before
       the fall the window peak stays within 3 LSB of the limit, so a step in frequency
       acquisition is legal, and after it the fall need not reach the limit. The seed takes no
       step before the fall in either build.
   * - rails_optical_ramp
     - 122
     - The rail check of rails_optical_half while the analog gain rises linearly from 0.5 to 0.65
       (a factor of 1.3) over 16,000 cycles from 1,000 cycles after data valid, at 32 dB with the
       noise following the signal. The rail check counts from the settling point described below
       the table. The data must be free of errors, gaps and slips, and the model replay must stay
       exact across every background step.
   * - cal_gain_refused
     - 121
     - Three gain writes that must be refused, each followed by one that must be accepted, on the
       flat channel at -150 ppm. The first halves the gain (``FACTOR`` 128) while the sequencer is
       in ADC calibration. From 2,000 cycles after data valid a factor of 1023 takes C' above 1023,
       and a factor of 320 is written with the targets frozen through ``ADAPT_CTRL``. The accepted
       writes use factors of 205, 320 and 307 and are checked as in cal_gain_write. A refused
       write must set ``GAIN_REFUSED`` and leave ``ST_GAIN.COMMON``, the targets, the ingress gains
       and the tentative slicer's words as they were, within the steps of calibration and
       adaptation. The next accepted write must clear ``GAIN_REFUSED``.
   * - snapshot_counts
     - 137
     - On the strong-postcursor channel at 18 dB, where pseudo-errors come in most words and
       disagreements between the detector and the final slicer in many, three bursts of four to six
       words at the rails are sent, and five snapshots are taken in traffic, three of them within 35
       cycles of the start of a burst, while words of the burst are between the ingress and
       ``m_rx_data``. At every snapshot that valid has held through and at the end of the run,
       ``CNT_SAT``, ``CNT_DISAGREE`` and ``CNT_PSEUDO_ERR`` must equal the model's figures over
       exactly the words that ``CNT_WORDS`` counts, and ``CNT_PRBS_ERR`` the testbench's flags.
       The case fails unless all five snapshots in traffic had their counters compared
       (``--min-snapshots 5``), so a snapshot skipped for a valid gap or a reset cannot leave the
       check to the end of the run alone.
   * - flock_tone_flat_plus_det_on, flock_tone_flat_plus_det_off, flock_tone_flat_minus_det_on,
       flock_tone_flat_minus_det_off, flock_tone_optical_plus_det_on,
       flock_tone_optical_plus_det_off, flock_tone_optical_minus_det_on,
       flock_tone_optical_minus_det_off, flock_tone_postcursor_plus_det_on,
       flock_tone_postcursor_plus_det_off, flock_tone_postcursor_minus_det_on,
       flock_tone_postcursor_minus_det_off
     - 131 to 142
     - Cold starts under the jitter tone (0.2 UIpp at 1/20,000 of the symbol rate) on each channel at
       +150 ppm with PRBS31 and at -150 ppm with PRBS15, with the sequence detector enabled and
       disabled, and offsets, gain spread and skews as in cold_flat_plus. Data valid within 60,000
       cycles, then 72,000 symbols without error, gap or slip, and the PRBS counts equal. A run with
       the detector enabled must pass the detector stage. Each run takes about 5 s in the small
       build and 20 to 34 s in the large build, two at a time on the shared machine (revision
       69f6fb7). On revision 7d36c0b, with less load on the machine, the runs gave the same cycle
       counts and took 3.8 to 7.2 s (small) and 7.7 to 10.1 s (large).
   * - flock_tone_postcursor_prbs7
     - 3004
     - The link of ``random_long_04`` without its events (strong-postcursor channel at 30.27 dB,
       -97.5 ppm, PRBS7, the jitter tone and the detector disabled), checked as the cases above.
   * - flock_wrong_rate_postcursor
     - 218
     - A cold start that declares frequency lock at a wrong rate, in the scenario of
       flock_tone_postcursor_minus_det_on and checked as the cases above. In the small build the
       flag rises at cycle 17,185 with F at 1.240 code per cycle (20,809,324) against 0.691 for
       the line rate (11,596,412), while the phase slips by 0.010 UI per cycle. The first window of
       phase lock still ends steady, the phase slips on by about 21 UI in all, and the loop is
       pulled in about 1,750 cycles into FFE adaptation (``arx_sim --loop-trace``, revision
       dd572d0). The seed was the worst of 30 in the small build. In the large build the same seed
       locks at 1.522 code per cycle against 1.382, the largest error of 15 seeds, and phase lock
       pulls it in. The sequencer must also leave phase lock within 4,000 cycles of every entry
       and the stages from phase lock to the detector stage within 34,000 cycles
       (``--max-stage-cycles``), the bounds of the reset timeouts given below. A run takes about
       5 s in the small build and 10 s in the large build.
   * - acq_tone_postcursor_plus_303
     - 303
     - The options of flock_wrong_rate_postcursor at +150 ppm. With a frequency-lock threshold of
       128 the large build timed out twice in frequency acquisition, because F wandered between
       -0.95 and -1.69 code per cycle around the line rate and two quiet windows never followed each
       other, and data valid missed 60,000 cycles. The case requires data valid within 60,000
       cycles.
   * - acq_tone_postcursor_minus_324
     - 324
     - The same at -150 ppm, which missed data valid in the same way with a threshold of 128.
   * - acq_tone_postcursor_plus_304
     - 304
     - The options of flock_wrong_rate_postcursor at +150 ppm. The ADC clips level 3 after level 3
       on slices 8 to 10, whose drawn gain and offset put their peak at 153 to 155 LSB, so those
       samples sit up to 20 codes below their expected value. With a two-sided branch metric the
       sequence 3 3 3 tied with 3 2 3 and the detector delivered one wrong symbol 658 cycles after
       data valid while the final slicer had none. The case requires no detector error.
   * - lock_gain_write_quarter_plus, lock_gain_write_quarter_minus, lock_gain_write_quarter_low,
       lock_gain_write_quarter_mid
     - 501 to 504
     - Cold start on the flat channel at 19 dB and an outer level of 84 LSB, with slice offsets up
       to 4 LSB, gain errors up to 3 percent and skews up to 0.03 UI, at +150, -150, +95 and
       -60 ppm, through the short stages described below the table with ``ADAPT_MIN`` 12288 and
       the background gain step off. Data valid comes at about 16,000 cycles, and a gain write of
       0.25 (``CAL_SCALE.FACTOR`` 64) is made after the readout that starts there, with its
       command about 1,050 cycles after data valid. At 19 dB the error level of the link lies
       above a quarter of the unlock threshold, and the lock-monitor window that is open at the
       write holds error sums of words taken at the old gain. ``m_rx_valid`` must stay high (a
       fall is a gap), ``ST_EVENTS.RELOCKS`` must read 0 at the end, and the write is checked as in
       cal_gain_write, except that the words around the step may carry a delivered SER of up to
       1e-3, about four times the SER of these starts. The block's PRBS count must agree.
   * - lock_gain_write_half
     - 513
     - The link of lock_gain_write_quarter_plus at 30 dB and +120 ppm with ``ADAPT_MIN`` 128 and
       ``LOCK_WIN`` 6, so that data valid comes at about 7,200 cycles with the error level still
       high, and a write of 0.5 about 1,050 cycles later. It is checked as the cases above, with an
       SER of up to 1e-4 around the step.
   * - cdr_hold_pullin_plus_603, cdr_hold_pullin_plus_613, cdr_hold_pullin_plus_632,
       cdr_hold_pullin_plus_636
     - 603, 613, 632, 636
     - Cold start on the strong-postcursor channel at 28 dB, +150 ppm and an outer level of 66 LSB,
       with slice offsets up to 6 LSB, gain errors up to 4 percent and skews up to 0.05 UI, through
       the short stages with ``ADAPT_MIN`` 8192. From 320 cycles after data valid the transmitter
       repeats level 3 (seeds 603 and 613) or level 0 (632 and 636) for 400 cycles, and the
       sampling phase must move by at most 0.1 UI over the run (``--idle-drift 0.1``). In the small
       and large builds these seeds lock the frequency loop at a steady wrong rate, and adaptation
       pulls it to the line rate in the last few thousand cycles before data valid, so the run
       lies within the 2^``CDR_TRANS.HOLD_SHIFT`` words (4,096) over which the hold fits its rate.
       A slip or a gap fails, and the detector SER from data valid on must be at most 1e-5.
   * - cdr_hold_pullin_burst_658, cdr_hold_pullin_burst_661
     - 658, 661
     - The link of cdr_hold_pullin_plus_603 at 32 dB, with a burst of 50 ADC words at -128
       (``--sat-rail low``) 1,500 cycles after data valid in place of the single-level run. In
       the small and large builds these seeds also reach data valid shortly after such a pull-in.
       The delivered words that the burst may corrupt are not compared, and every other word must
       be free of errors.
   * - cal_offset_shift_zero_plus, cal_offset_shift_zero_minus, cal_offset_shift_zero_low,
       cal_offset_shift_zero_mid
     - 701 to 704
     - Cold start on the flat channel at 28 dB with the outer level and slice errors of
       lock_gain_write_quarter_plus, at +150, -150, +95 and -60 ppm. ``CAL_GAIN.OFFSET_SHIFT`` 0 is committed before ``sig_det``
       rises (``--sigdet-after-commit``), and every other register keeps its reset value, so ADC
       calibration runs at ``CAL_CTRL.WINDOW`` 5. Every stay in ADC calibration must be shorter
       than its timeout of 6,000 cycles, data valid must come within 60,000 cycles, and 288,000
       symbols of PRBS31 must follow without error, with the PRBS count in agreement.
   * - cal_gain_shift_zero_plus, cal_gain_shift_zero_minus, cal_gain_shift_zero_low,
       cal_gain_shift_zero_mid
     - 711 to 714
     - The same with ``GAIN_SHIFT`` 0 in place of ``OFFSET_SHIFT`` 0, so that the gain loop at its
       lowest shift is held to the same timeout and lock bound.

A build without the sequence detector stops every case run with ``--expect-detector`` at once with a
"cannot run" message.

The analog gain scales the channel's signal at the ADC input, before noise, slice gain, offset and
quantization, and the noise follows the scaled signal, so the SNR keeps its meaning. Every run
prints the fraction of samples at the rails (-128 or 127) from data valid on at the ADC output and
at the ingress output, with the largest magnitude at each. The ingress output is that of the
bit-exact model's ingress applied to each ADC word with the offsets and gains seen at
``ingress_offset`` and ``ingress_gain`` after the same edge, the path by which the model replay takes
calibration updates. The run also prints the fraction at the ADC output over the whole run, from
the first word on, so that a run which never reaches data valid reports its clipping. The words
that a saturation burst may corrupt are left out of every count.

``--clip-range LOW,HIGH,PEAK`` fails a run whose fraction at the ADC output over the whole run lies
outside LOW to HIGH percent, or whose noiseless peak at the main-cursor phase is above PEAK LSB.
The peak is the outer level times the sum of the magnitudes of the baud-spaced pulse samples at the
cursor phase, scaled by the analog gain, and is computed from the channel table alone.

``--gain-return CYCLE`` starts the link with the input out of range and sets the analog gain to 1.0
at CYCLE, with the noise scaled with it. Until then ``m_rx_valid`` must stay low and the sequencer
must not leave ADC calibration (seen at ``seq_state``). 1,500 cycles before the return a snapshot
must show ADC calibration with ``CAL_DONE``, ``FREQ_LOCK`` and ``LINK_UP`` low,
``ST_EVENTS.TIMEOUTS`` must equal the number of whole ``SEQ_TIMEOUT0.CAL`` periods since the first
entry into ADC calibration, counted at some cycle between the snapshot write and the read, and
``ST_DISCARDS.CAL`` must count every 512-cycle window since then, less at most one window per
stage entry. The stage trace can take its own snapshot between the two, so the read is bounded by
both. ``INT_STATUS.TIMEOUT`` must be set, and ``irq`` must be high with ``TIMEOUT`` alone
enabled and low again once it is masked. The status is then cleared, the interrupt handler having
been held off for these accesses. The lock bound and the watchdog run from the return.

With ``--stage-trace`` a ``COMMAND.SNAPSHOT`` and a read of ``ST_LINK`` go ahead of every other
transfer, eight cycles apart, from ``LINK.RX_READY`` until data valid. The run prints, for each
stage, the two snapshots between which ``ST_LINK.STATE`` first showed it, and the cycle at which
``seq_state`` first entered it with the number of entries. It then prints the cycles that
``seq_state`` spent in the FFE adaptation stage over all its entries. The stage trace slows the
bring-up writes, which carry the reset values in these cases.

``--max-stage-cycles FIRST-LAST,CYCLES`` bounds every stay of ``seq_state`` in the stages FIRST to
LAST, or in stage FIRST alone when no LAST is given. A stay runs from the cycle in which
``seq_state`` first shows one of these stages to the cycle in which it first shows another, so a
stage that times out in its t-th cycle counts exactly t cycles. The run fails as soon as a stay
passes CYCLES, and also when the stages are never entered or the only stay is still open at the end
of a run that stopped short of data valid. The option can be given more than once, and each bound
prints its number of stays and the longest.

With the reset values of the sequencer set, the stage timeouts bound the time that a frequency lock
can hold the sequence. The flag moves the link to phase lock, which ends within
``SEQ_TIMEOUT1.PLOCK`` (4,000 cycles), either on a steady window or by a timeout that returns the
link to ADC calibration. The stages from phase lock to the detector stage end within 34,000 cycles
(the sum of ``PLOCK``, ``SEQ_TIMEOUT1.ADAPT`` and ``SEQ_TIMEOUT2.DET``, 4,000, 28,000 and 2,000),
on the entry into data valid or a timeout. A lock at a wrong rate that phase lock cannot pull in
therefore ends at most 4,000 cycles after the flag. One that passes phase lock while the phase
still slips, as in flock_wrong_rate_postcursor, can hold until the adaptation timeout, 32,000
cycles after the flag. With the restart from ADC calibration that follows, the specification's
timeouts alone no longer keep data valid within 60,000 cycles.

``--rails-check`` needs ``ingress_offset`` and ``ingress_gain`` among the observation points, and a
build without them stops with a "cannot run" message, because the ingress output would otherwise be
computed with the reset corrections and equal the ADC output.

A rise of the signal or of the noise reaches the ingress rails before the background gain step can
react, because the step is decided from windows that have already clipped. With ``--snr-step`` or
``--gain-ramp`` the rail check therefore counts from the settling point, 10,240 cycles after the SNR
step or after the end of the ramp, and the run goes on for at least 8,192 cycles past that point.
The settling time allows four steps at the specification's rate with the reset settings, which are
at most three windows of 512 cycles to the first step and five to each further one. The counts from
data valid on are printed as well, and every run prints ``gain_steps``, the number of background
steps taken.

``--expect-step-after-event`` counts the steps as firmware would, from ``ST_GAIN.STEPS`` in two
snapshots, the first started 400 cycles before the SNR step or the start of the ramp and the
second at the settling point. It reads no internal signal, so it also runs on a netlist build. The
check fails when the option is given without an SNR step or a ramp, when a read is refused or never
made, when the first snapshot completes at or after the event, and when ``rx_rst_n`` is pulsed
between the reads, because the count clears with it.

The gain checker (``arx_gain_sva``) asserts in every simulation that includes the unit when a
background step may start (``step_when_allowed``), its rate limit (``step_rate_limited``), its
factor (``step_factor``), its count (``step_counted`` and ``count_only_on_step``) and that a step
leaves ``GAIN_REFUSED`` alone (``step_leaves_refused``). The table checker asserts the early-ready
flag that the gain path takes in place of a drain count of its own (``a_ready_early`` in
``arx_table_sva``).

``--gain-ramp +CYCLE,CYCLES,FACTOR`` raises the analog gain linearly, from CYCLE cycles after data
valid, over CYCLES cycles, to FACTOR times its value before the ramp, with the noise following the
signal as for ``--analog-gain``.

``--loop-trace FIRST,LAST`` prints the clock loop in every cycle from FIRST to LAST (cycles from
``rx_rst_n`` release): the stage, the code, the sampling phase against the symbols, F, the mean
H >>> n, R, the detector sum, the update qualifier, the transition count and the saturation count.
Within the same cycles it also prints every final-slicer error with the word's ADC samples around
the lane, and with ``--check-model`` the model's equalized and corrected values, tentative and final
decisions of those lanes, the word's timing estimate and its expected-value table. It is a debugging
aid and checks nothing.

``--cal-readback`` reads every offset and gain twice inside a single-level run or a burst train,
each time after a snapshot of ``ST_DISCARDS``. Each value read must be one that ``ingress_offset``
or ``ingress_gain`` held while its read was served. The first readback must start at least one
calibration window plus the ingress and correction lags (and a margin of 8 cycles) after the event
reaches the calibration, and the second must end 8 cycles before the event's last word does, so
every window that can update a correction between the two reads holds only words of the event. The
tolerance is therefore zero. ``ST_DISCARDS.CAL`` must rise by the number of windows that ended
between the two snapshots (the floor or the ceiling of their distance over the window), and at
least one offset or gain must have changed between data valid and the event, so that unchanged
values show discarded windows rather than a calibration that had stopped.

``--gain-write +CYCLE,GAIN`` writes one gain after data valid, and ``--gain-refused +CYCLE`` makes
the writes of cal_gain_refused. Each write lies between two readouts. The first reads the 36 slice
gains through ``IND_DATA`` and then takes a snapshot of ``ST_LINK``, ``ST_GAIN``, ``ST_LEVEL`` and
``ST_DISCARDS``. The second starts 96 cycles after the command with the snapshot and then reads the
slice gains. An accepted write has a third snapshot 1,600 cycles after its step, when the window
that holds words of both gains has been discarded and the next has been committed.

The step of an accepted write is the first edge after the command's access phase at which the mean
of the 36 values at ``ingress_gain`` moves more than half way to C' - C. At any other edge of the
watch, which ends 96 cycles after the command, the mean may move by at most 17 codes. That is the
largest move of a slice's match in one calibration window, the clamp of 16 codes and the
re-centring code of the update rule in the microarchitecture (Offset and gain). Every slice gain read
through ``IND_DATA`` must be a value that ``ingress_gain`` held during its read. Its match, the slice
gain less C, may move by at most 17 codes for every calibration window that can end between its two
reads. The mean of the 36 is printed beside C' - C.

The targets are bounded by the adaptation steps. A taken sample moves one target integrator by
4096 >> (``LEVEL_TRK`` + 6 - q), where q is the leading one of the outer target, and a window holds
``ADAPT_WINDOW.WINDOW`` taken samples, at most one a cycle. A published target therefore moves by at
most ``WINDOW`` x 2^-(``LEVEL_TRK`` + 6 - q) in a window (2 LSB at the reset settings and an outer
target from 64 to 127), and at most span / ``WINDOW`` + 1 windows end in a span of cycles. The outer
target is taken 8 LSB above the larger one read. After an accepted write ``ST_LEVEL`` must lie within
that bound of t', with the part before the step scaled by F and one more LSB for the rounding. This
holds at the snapshot after the write and at the late one, which must follow at least one adaptation
commit after the step. The targets of a refused write must lie within the bound of those before it,
and they must be equal when the targets are frozen. The write in ADC calibration takes the
acquisition shift. When ``adapt_commit`` is high at the step, its targets must lie within one
window's steps of t', and the step inverts the expected table version as a commit does.

The late snapshot must show ``ST_DISCARDS.ADAPT`` and ``ST_DISCARDS.CAL`` each risen by at least one.
The ingress output over the 64 words after the step, from the model's ingress with the corrections
seen at the observation points, must be C'/C times that over the 64 words before, within 3 percent.
No delivered word from 64 words before the step to 256 after may hold a symbol error. A write made
where noise gives errors anyway takes an SER as a third field of ``--gain-write``, and the symbol
errors of those 321 words may then be at most that SER times their symbols, rounded down.

In ADC calibration the peak servo moves C by itself. The write there must see ``seq_state`` in ADC
calibration from the command to the end of the watch and ``ST_LINK.STATE`` 1 in both snapshots. Because
the window peak at the ingress output is at most 128, the servo lowers C by at most
C (128 - ``PEAK_TARGET``) / 128 + 1 in a window. No edge may lower the mean gain by more than that and
17 codes for the matches, and ``ST_GAIN.COMMON`` may not fall by more than the servo's fall for every
window between the snapshots. A halving is far outside both bounds.

Some cases bring the link up through short stages. ``--sigdet-after-commit`` holds ``sig_det`` low
from power-up until the bring-up ``COMMIT`` has completed, so that the sequencer leaves signal
detect with every set in force. The short stages are ``SIGDET_MIN`` 8 and ``CAL_MIN`` 0
(``--sigdet-min``, ``--cal-min``), ``DET_MIN`` 8 and the ``ADAPT_MIN`` of the case
(``--stage-min``), ``SEQ_TIMEOUT1.ADAPT`` the larger of 8,000 and ``ADAPT_MIN`` + 6,000
(``--adapt-timeout``), ``LOCK_WIN`` 7, or 6 with ``ADAPT_MIN`` below 4,096 (``--lock-window``),
``CAL_CTRL.WINDOW`` 3 with ``CAL_LEVEL.LEVEL_MIN`` and ``SAT_MAX`` scaled from their resets by 1/4
(``--cal-window 3,scaled``, which gives 24 and 2,048 in the small build, 48 and 4,096 in the large
build and 96 and 8,192 in the 200G build) and ``CDR_FREQ.FLOCK_WIN`` 5 (``--flock-window``). Every
other field keeps its reset value. ``--cal-samples`` is not used for them, because it chooses the
window by the samples of a slice and so gives a different window in each build.

``--cal-shifts OFFSET,GAIN`` writes ``CAL_GAIN.OFFSET_SHIFT`` and ``GAIN_SHIFT`` at bring-up.
``--idle-drift UI`` sets the bound on the phase move over a single-level run, 0.25 UI unless
given. ``--max-relocks N`` fails a run whose ``ST_EVENTS.RELOCKS`` reads more than N at the end,
and also a run that ends without that read. ``--sat-rail low`` holds every sample of a burst at
-128.

``make test-top-long`` runs the longer runs of ``dv/tests/cases/top_long.txt`` in the same way,
outside CI, with a time-out of 7,200 s: a single-level run of 60,000 cycles, trim centring over
40,000,000 symbols, the alternating skews over 20,000,000 symbols at -150 ppm, and
``rho_postcursor``, which starts the strong-postcursor channel from a forced rho of 0 and requires
rho within 0.05 of the float model's 0.50 after 3,000,000 symbols. Every top-level test except
eye_histogram runs with ``--eye off``, because the 1,024 indirect reads take about 38,000 cycles.

Every test also runs the bring-up, the end-of-run readout and the register checks above.

A test that fails and cannot be fixed at once stays in the list and is named, with its build and a
reason, in the known-failing list of the harness. It still runs, its result is reported as XFAIL, and
it does not fail the target. A listed test that passes is reported as XPASS so that its entry can be
removed.

The 200G build
~~~~~~~~~~~~~~

``make test BUILD=200g`` runs the unit testbenches whose logic depends on ``LANES`` (clock loop,
register file, slicer, adaptation, monitors and timing correction) at 288 lanes, the directed list
``dv/tests/cases/top_200g.txt`` and the 16 random seeds of ``dv/tests/cases/random_200g.txt``. The
directed list names cases of ``top_tests.txt`` (cold starts and jitter cases on the three channels,
commits and register writes in traffic, resets of each domain alone, saturation bursts, gain writes,
signal loss and relock, the phase-lock timeout, phase wraps on a commit edge, the model comparison
and the eye histogram) and adds cases of its own: ``jitter_postcursor_minus`` (the
strong-postcursor channel under the tone at -150 ppm), ``model_match_frozen`` (the model comparison
with adaptation frozen), ``model_match_slope`` (the model comparison with the slope weights -8, 16,
-64, 0, 64, -16 and 8 written through ``RETIME_SLOPE0`` and ``RETIME_SLOPE1``, so that weights in
the wrong field or order show) and ``build_read``, which requires ``BUILD.LANES`` to read 288 and
``BUILD.DECODERS`` 16.

The four ``cdr_hold`` cases of ``top_tests.txt`` run in the 200G build with twice their symbols.
With the symbols of ``top_tests.txt`` a 288-lane run ends 50 cycles after the single-level run, and
with twice as many about 5,000 cycles of traffic follow it, as in the large build.
``cdr_hold_high_rail_plus`` and ``cdr_hold_high_rail_minus`` run at 28 dB and +133 or -133 ppm with
``ADAPT_MIN`` 128, ``DET_MIN`` 8 and ``LOCK_WIN`` 6. Every sample of a burst of 181 ADC words is held
at +127 (``--sat-rail high``) from 100 cycles after data valid, and a single-level run of 1,500 cycles
at level 3 (+133 ppm) or level 2 (-133 ppm) starts 400 cycles after data valid. They are checked as
cdr_hold_burst_minus, and about 6,000 cycles of traffic follow the run.

The short-stage cases run in the 200G build too. lock_gain_write_quarter_plus to
lock_gain_write_quarter_mid, lock_gain_write_half, cal_offset_shift_zero_plus to
cal_offset_shift_zero_mid and cal_gain_shift_zero_plus to cal_gain_shift_zero_mid run by name. The
cdr_hold_pullin cases run with twice their symbols, so that about 1,300 cycles of traffic follow
the single-level run as in the large build, and the 200G build adds ``cdr_hold_pullin_plus_609``
(level 3).

The harness takes the 200G reset of a register from the header's ``<NAME>_RST_200G`` where the map
gives one and stops with "cannot run" where a field's large and small resets differ and no 200G
value is given. CI runs only the unit testbenches at 288 lanes (``make test-unit BUILD=200g``),
because a verilated 288-lane top is beyond a CI run.

Random top-level tests
----------------------

A random test is one run of ``arx_sim --random --seed N``. The seed draws the whole scenario, the
link and a list of events, and the run prints it first as the option line that repeats it
(``scenario: arx_sim ...``). That line, or the seed alone, runs the same case again. The drawn
options are ordinary ``arx_sim`` options, and every event is an ``--at +CYCLE,KIND[,ARGUMENT]``
option, so an event can be given any number of times and two events can name the same cycle. A
random test checks everything that a directed test checks, plus the checks of the events below.

.. list-table:: Link of a random test
   :header-rows: 1
   :widths: 25 75

   * - item
     - drawn from
   * - channel
     - flat, optical or strong postcursor, equally likely
   * - SNR
     - with probability 0.65 the high band, 25 to 32 dB, in which every delivered symbol must be
       right; otherwise the low band, 17.5 to 19 dB on the flat channel and 18.5 to 20 dB on the
       other two, in which the SER is near its target and errors are certain. A low-band test
       allows errors but checks the block's PRBS count against the testbench's at every snapshot
       and at the end, and requires at least one PRBS flag.
   * - frequency offset
     - uniform within ±150 ppm
   * - ADC slices
     - offsets up to 6 LSB, gain spread up to 5 percent and skews up to 0.05 UI, each bound drawn
       uniformly and each slice's value drawn within it as in the directed tests
   * - jitter
     - the 0.2 UIpp tone at 1/20,000 of the symbol rate with probability 0.3
   * - settings
     - PRBS7, PRBS15 or PRBS31; precoding, bit swap and the detector each on or off (the detector on
       with probability 0.75)
   * - interrupts
     - ``SIGNAL_LOSS`` enabled with probability 0.5, and in the high band on the flat channel
       ``SATURATION`` with probability 0.5 and a random ``SAT_THR`` from 8 to one below the lane
       count. The optical and strong-postcursor channels reach the ADC rails by themselves, so a
       saturation interrupt there has no event behind it.
   * - model
     - ``--check-model`` with probability 0.5
   * - length
     - 200,000 to 400,000 delivered symbols, unless the case gives ``--symbols``

Four to ten events are drawn at cycles from 200 to four fifths of the run's valid span after the
first valid cycle, and each event takes the cycle of the one before it with probability 0.25. At
most two events per test are of the kinds that take the link down (signal loss and ``rx_rst_n``),
because each costs a relock of about 17,000 cycles. Events may fall during a relock or another
event.

.. list-table:: Events
   :header-rows: 1
   :widths: 18 37 45

   * - event
     - stimulus
     - outcome checked
   * - ``sigloss,LEN``
     - ``sig_det`` low and the signal removed for 100 to 3,000 cycles
     - ``m_rx_valid`` low from 5 cycles after the fall until the rise, relock within 60,000 cycles,
       ``SIGNAL_LOSS`` interrupt when enabled
   * - ``sat,LEN``
     - 1 to 8 words at the ADC rails
     - the delivered words that the burst may corrupt (Checks in every run) left uncompared, valid
       may fall and must return, ``SATURATION`` interrupt when enabled
   * - ``reset-rx``
     - an ``rx_rst_n`` pulse of 8 cycles
     - the checks of the ``rx_rst_n`` directed tests: code to 0, valid low, PSLVERR for every
       commit, command or indirect read that meets the reset, ``RX_RESET`` in ``INT_STATUS``, every
       set committed again, relock
   * - ``reset-p``
     - a ``presetn`` pulse of 8 pclk cycles; the firmware drops its queued transfers
     - the checks of the ``presetn`` directed tests: no gap, registers back at reset, the bus held
       until the link between the domains is up, every set written and committed again. The first
       ``CTRL`` read after a release must return the reset value, unless the next pulse abandons it
       while it waits for the link, and then the read after that pulse is checked instead. The run
       fails if any pulse has neither.
   * - ``commit,SETS``
     - a write of every register of each named set (1 to 127, several sets in one write) and one
       ``COMMIT`` of them all
     - completion, PSLVERR rules and read-back of the register file; no gap or error
   * - ``freeze,GROUPS``
     - ``ADAPT_CTRL.FREEZE`` set to the groups (0 releases) and a commit of the adaptation set
     - from two commit slots after the commit until ``FREEZE`` changes, a reset or a valid gap,
       every adaptation commit keeps the frozen taps, targets or rho
   * - ``force,GROUPS,HOLD``
     - force values two codes from those in force, ``FORCE`` set for 200 to 3,000 cycles, then
       released
     - the forced values reach a commit within one drain of the write, and every commit until the
       release, a reset or a valid gap carries them
   * - ``snapshot,SPACE``
     - ``COMMAND.SNAPSHOT``, the status registers and counters, then one indirect read of slice
       offsets, gains or trims, the refused space 3, or a histogram bin
     - when valid has held from before the snapshot to the last read and no reset came between:
       ``ST_LINK`` stage and ``PI_CODE``, taps, targets and rho against the last commit,
       ``CNT_WORDS`` against the testbench's count of valid words and ``CNT_PRBS_ERR`` against its
       PRBS flags, and with the model ``CNT_SAT``, ``CNT_DISAGREE`` and ``CNT_PSEUDO_ERR`` against
       its sums over the same words; a trim read against ``m_skew_trim``; PSLVERR for a refused
       read

A scenario composes these events with the link options above, and the random tests keep every
check of the directed tests: the gap, relock, code slew, delivered-data and watchdog checks of
every run, the bound SystemVerilog checkers, the register file's completion and PSLVERR rules
for every transfer, the interrupt handler's checks of each enabled event, the model comparison
when drawn, and the end-of-run readout. The block's PRBS count is compared at every checked
snapshot and at the end, and a high-band test allows no delivered error, so the data after every
relock must be right. Phase wraps come from the frequency offset, about one every 90 cycles of the
small build at 150 ppm, and no word may be lost or repeated across them.

Some settings are not drawn, because a change of them in traffic changes the delivered data or
the loop dynamics in a way that the checks cannot predict. A commit event writes these registers
with the values in force: ``CTRL`` (precoding, bit swap, detector and timing correction),
``RETIME``, ``RETIME_SLOPE0`` and ``RETIME_SLOPE1`` of the 200G build, ``MON_CTRL.PRBS_SEL``, ``MON_CTRL.HIST_FREEZE``, the clock-loop set, ``SEQ_MIN0``,
``SEQ_MIN1``, ``SEQ_LOCK``, ``SEQ_THR``, ``ADAPT_MAIN``, ``ADAPT_PRE``, ``ADAPT_POST``,
``ADAPT_RHO``, the acquisition shifts, ``ADAPT_WINDOW``, ``ADAPT_SAT`` and every calibration field
but ``CAL_SKEW.INTERVAL``. The fields that it draws are listed below.

.. list-table:: Fields drawn by a commit event
   :header-rows: 1
   :widths: 35 65

   * - field
     - values
   * - ``REL_THR``, ``SREL_THR``
     - three random bytes in rising order, only in a test without the model, because the model
       takes the thresholds when the commit completes rather than at the edge where they act
   * - ``SEQ_TIMEOUT0``, ``SEQ_TIMEOUT1``, ``SEQ_TIMEOUT2``
     - each timeout from its reset value to twice that, at most 65,535
   * - ``ADAPT_SHIFT0.TAP_TRK``, ``LEVEL_TRK``, ``ADAPT_SHIFT1.RHO_TRK``
     - the reset value plus 0 to 2
   * - ``ADAPT_CTRL``
     - the freeze and force groups of the scenario at that time
   * - ``FORCE_TAP``, ``FORCE_LEVEL``, ``FORCE_RHO``
     - any value (rho 0 to 127) while no group is forced; unchanged while a force is held
   * - ``CAL_SKEW.INTERVAL``
     - 1 to 3
   * - ``MON_THR.PE_THR``
     - 0 to 255
   * - ``MON_THR.SAT_THR``
     - 8 to one below the lane count when the saturation interrupt is enabled, else 0 to 511
   * - ``MON_CTRL.SNR_WINDOW``
     - 8 to 24

A test with an ``rx_rst_n`` pulse writes ``FREEZE`` 0 in place of every freeze it draws. The pulse
returns the groups to their reset values and the commit after it brings the freeze back, so the link
would have to come up with reset taps or targets, which the specification does not promise. A
freeze and a force of the same group are not combined, so a force names only groups that are not
frozen and a freeze only groups that are not forced. The specification gives the force priority,
and that case is left to the directed ``force_*`` tests. ``LOCK_LOSS`` and ``TIMEOUT`` are never
enabled, because the specification does not say whether a relock after signal loss, a saturation
burst or a reset sets them. An interrupt event that meets a reset of either domain, or comes while
one is in progress, is not required to raise ``irq`` (the specification allows it to be lost), but
it still explains a status bit. After a ``presetn`` pulse the firmware writes ``INT_ENABLE`` again,
and the interrupt bound of an event runs from that write. A phase wrap on a commit edge is not
searched for, because the search of ``--wrap-at-commit`` takes eight extra cold starts. The
random bursts are excused by the same rule as the directed ones.

Seeds and run times
~~~~~~~~~~~~~~~~~~~

``make test-top`` runs the random list of its build (``dv/tests/cases/random_small.txt`` or
``random_large.txt``) together with the directed list, in one pool of ``TOP_JOBS`` runs, random
tests first. ``make test-random`` runs the random list alone, and ``make test-random-long`` runs
``dv/tests/cases/random_long.txt`` outside CI, with the time-out of the long tests. A failing
random test stays in its list and is named in the known-failing list like a directed test.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - target
     - seeds
     - symbols per test
     - run time
   * - ``make test-random BUILD=small``
     - 16 (1001 to 1016)
     - 200,000 to 400,000
     - 111 s with four at a time on the shared 8-core machine, 122 s of processor time in all, 14 to
       37 s each (revision 17c00b6, the 16 tests run by ``run_top.sh``). In the CI run of revision
       1a1c615 all 16 passed within the 209 s that the 62 cases of ``make test BUILD=small`` took on
       six shared cores.
   * - ``make test-random BUILD=large``
     - 8 (2001 to 2008)
     - 200,000 to 400,000
     - 129 s with ``TOP_JOBS=4`` on the shared machine, 145 s of processor time in all, 20 to 104 s
       each (revision 8bd1fe4). In the CI run of revision 1a1c615 all 8 passed within the 303 s
       that the 54 cases of ``make test BUILD=large`` took.
   * - ``make test-random-long BUILD=small`` and ``BUILD=large``
     - 48 (3001 to 3048)
     - 2,000,000
     - all 48 pass in both builds on revision 61e3a77, ``random_long_04`` among them, two at a
       time beside a CI run and the layouts (``make test-random-long TOP_JOBS=2``). Before the
       harness fix of revision 3e3762b ``random_long_29`` failed in the large build, because the
       harness took a ``CTRL`` read that the next ``presetn`` pulse abandoned as a read of 0
       (Random top-level tests, ``reset-p``).

Cover points
------------

Each cover point is reported by a line of the ``arx_sim`` output and is reached by the test named.
``make coverage`` checks every row against the passing log of its test, with the expressions of
``dv/coverage/cover_points.txt``, and fails when one of them is missed.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - cover point
     - reported as
     - test
   * - lock from cold start at +150 ppm and at -150 ppm
     - lock cycle
     - cold_start_plus, cold_start_minus
   * - phase-code wrap while valid, both directions
     - phase wraps while valid
     - prbs_wraps, cold_start_minus
   * - valid falls and relocks after signal loss
     - relock note
     - signal_loss
   * - valid falls and relocks after an ``rx_rst_n`` pulse, code returns to 0
     - relock note
     - reset_rx
   * - ``presetn`` pulse with valid held
     - APB note, valid cycles
     - reset_p
   * - APB access in the first cycle after each reset
     - APB note
     - reset_rx, reset_p
   * - saturated ADC words in mid-traffic
     - excused words
     - saturation_burst
   * - single-level run of 2,000 cycles
     - single-level note
     - single_level
   * - one injected line-symbol error
     - data error note
     - injected_error
   * - model comparison of ``ffe_y``, ``retime_y``, ``m_rx_data`` and ``m_rx_rel``
     - words compared
     - model_match
   * - coefficient commit while valid
     - commits while valid
     - commit_traffic
   * - phase wrap on a commit edge, both directions
     - phase wraps on a commit edge
     - commit_wrap_plus, commit_wrap_minus
   * - adaptation and calibration frozen through a single-level run
     - single-level note
     - single_level_top, single_level_inner
   * - skew trims converged on alternating skews
     - skew note
     - skew_alternate
   * - paired symbol errors from one line error with precoding on
     - data error note
     - precode_injected
   * - block PRBS count equal to the testbench's, with errors in most words
     - PRBS check note
     - prbs_noise
   * - whole eye read through ``IND_DATA`` and checked
     - eye check note
     - eye_histogram
   * - all seven sets written and committed in every round while valid
     - register writes line
     - reg_traffic
   * - ``PRECODE``, ``BIT_SWAP`` and both changed in traffic, the switch word inside its bound
     - switch notes
     - commit_data_fields
   * - taps forced alone in traffic, read back and released while adaptation runs
     - force notes
     - force_taps_traffic
   * - targets forced alone in traffic, read back and released while adaptation runs
     - force notes
     - force_levels_traffic
   * - rho forced alone in traffic, read back and released while adaptation runs
     - force notes
     - force_rho_traffic
   * - reset of each domain after an odd and an even number of commits, and during a commit
     - APB notes
     - reset_rx_odd, reset_rx_even, reset_p_odd, reset_p_even, reset_rx_commit, reset_p_commit
   * - interrupt raised, masked and cleared for lock loss, saturation and signal loss
     - interrupt notes
     - irq_lock_loss, irq_saturation, irq_signal_loss
   * - lock loss by the lock monitor
     - relock note
     - irq_lock_loss
   * - forced rho read back and released
     - ``ST_RHO`` note
     - rho_preset_flat
   * - background gain step in traffic
     - background gain steps
     - rails_optical_ramp

Code coverage
-------------

``make coverage`` measures line and branch coverage of the RTL on the small build (72 lanes). The
unit testbenches run with their three seeds and every case of ``dv/tests/cases/top_tests.txt`` runs
once, each on a build made with ``--coverage-line`` and ``--coverage-user``. The 72-lane detector
bench is left out, because it takes as long to compile as the top-level simulator and adds no line
or branch to the 18-lane bench and the top-level cases. Every run writes its own data file, and a
run that leaves none fails the target. Points are merged by file, line, kind and line span, so a
line or a branch counts once however many instances and parameter copies hold it, and it is covered
when any of them reached it. The bound checkers and the coverage files are not instrumented.

Lines are the line entries of the lcov file that ``verilator_coverage`` writes from the merged data,
and branches are its branch entries, which also hold the blocks of a line with more than one point.
The target is 90 percent of each over the whole design.

Code that cannot run in a simulation is excluded with Verilator's ``coverage_off`` and
``coverage_on`` pragmas, with the reason on the line above, and ``make coverage`` prints every
exclusion with its reason.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 45 25

   * - file
     - functions
     - reason
   * - ``arx_cdr_adder_tree.v``
     - ``level_count``, ``tree_depth``
     - compute parameters during elaboration only
   * - ``arx_count.v``
     - ``tree_levels``
     - same
   * - ``arx_csr.v``
     - ``status_word``, ``status_present``
     - same
   * - ``arx_csr_shadow.vh``
     - ``field``, ``shadow_entry``, ``shadow_column``
     - same
   * - ``arx_ffe.v``
     - ``group_size``
     - same
   * - ``arx_ffe_word.v``
     - ``correction_base``, ``correction_of``, ``reset_set``, ``negate_heights``
     - same
   * - ``arx_ffe_csa_tree.v``
     - ``level_rows``, ``tree_levels``, ``carry_mask``
     - same
   * - ``arx_ffe_group.v``
     - ``level_rows``, ``tree_levels``
     - same
   * - ``arx_mlse.v``
     - ``step_lane``, ``step_tap``, ``lane_depth``, ``tap_used``, ``last_tap``
     - same

The coverage data holds no cover point of the test plan, because the checkers have no ``cover
property`` and no covergroup, so the cover points are checked from the logs as described above.

.. list-table:: ``make coverage`` of revision 5965a50, 39 unit testbench runs and the 153 top-level cases of the small build
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - lines
     - branches
   * - ``adapt``
     - 251 of 251
     - 113 of 114
   * - ``mon``
     - 158 of 158
     - 73 of 76
   * - ``retime``
     - 42 of 47
     - 14 of 14
   * - ``tical``
     - 353 of 353
     - 179 of 180
   * - every other unit
     - all
     - all
   * - whole design
     - 1,770 of 1,775 (99.7 percent)
     - 752 of 757 (99.3 percent)

All 40 cover point rows are hit.

.. list-table:: Lines and branches that no test reaches
   :header-rows: 1
   :widths: 30 70

   * - place
     - construct and gap
   * - ``arx_mon_counter.v`` line 25, ``arx_mon_hist.v`` line 62, ``arx_mon_stats.v`` line 164
     - Saturation of a 32-bit event counter, histogram bin and SNR sum. No case comes near the top
       of their range.
   * - ``arx_adapt_gain.v`` line 122
     - The background gain step's window count since the last step, held at 65,535. No case runs
       that many calibration windows after a step.
   * - ``arx_tical_common.v`` line 493
     - The calibration's mean magnitude saturated at 255. No case has a mean ingress magnitude of
       256 or more, which the 8-bit samples cannot reach.
   * - ``arx_retime.v`` lines 200 to 207
     - The full-adder row of the seven-weight slope, which only the 200G build has. Coverage is
       measured on the small build, and the 200G unit testbench of the timing correction runs
       outside ``make coverage``.

Mutants of the new units
------------------------

The rows of the detector are judged by its 72-lane testbench with seed 1 and 3,000 cycles. The
table stage, the adaptation, the interleave calibration and the monitors have no testbench of their own, so their
rows are judged by a top-level case of the small build that runs the mutated logic. Every row but
M38 and M44 runs in ``make mutants``. M36 left the table when the detector's branch metrics moved out of the
decoders and its line was gone. M07 and M11 left it when the lock monitor's thresholds became
relative to the signal scale, M15 when its window sums were compared with the sums of the
thresholds of their words, M32 when the equalizer's tree became a column tree, and M21 when the
clock loop's reset assignments were rewritten with its hold mean, for the same reason. The rows of
the clock loop run its testbench for 20,000 cycles, as the unit suite does, because its stimulus
goals (the blocks of the rate estimate growing to 2^8 words and to the span of a ``HOLD_SHIFT`` of 6
or more among them) are not all reached in 10,000.

.. list-table::
   :header-rows: 1

   * - row
     - unit
     - test
     - result
   * - M23, M34, M35
     - arx_table
     - ``model_match``
     - killed by the table checker
   * - M38
     - arx_mlse
     - detector testbench
     - survives, proved equivalent with eqy (``make formal-equiv-m38``)
   * - M37
     - arx_mlse
     - detector testbench
     - killed
   * - M39
     - arx_adapt
     - ``force_release``
     - killed, no commit follows the release where exactly one is expected
   * - M40
     - arx_adapt
     - ``rho_flat``
     - killed, rho is 0.41 when the decision-free phase ends
   * - M41
     - arx_tical
     - ``cold_flat_plus``
     - killed by the calibration checker
   * - M42
     - arx_tical
     - a shorter form of ``trim_recentre`` (skew flips every 6,000 cycles, 1,296,000 symbols) at
       seed 86, which reaches the trim bound in the small build in a tenth of the case's run
     - killed, every trim steps with a trim sum of -35 before it
   * - M43
     - arx_csr
     - register-file testbench, seed 1
     - killed, in ``make mutants``
   * - M44
     - arx_csr
     - register-file testbench, seed 1
     - survives, proved equivalent with eqy (``make formal-equiv-m44``)
   * - M45
     - arx_mon
     - ``snr_window``
     - killed, ``SNR_SUM`` reads 0
   * - M46
     - arx_mon
     - ``eye_histogram``
     - killed

Rows M23 and M34 were drawn in the slicer's former table file. They now point at the same sums in
``arx_table`` with their original operators.

Measurements
------------

``make sweep BUILD=small`` runs ``arx_sim --sweep snr=15:22:0.5 --channel flat`` and writes the
SER-against-SNR curve to ``build/small/ser_flat.csv``. The link is started cold once at 32 dB and the
points then run in turn on the same link, each counting only the words generated at its own SNR.
A point is used when it has counted at least 400 symbol errors of ``m_rx_data`` within its cap of
4,000,000 symbols, and the file also holds the final slicer and tentative SER of the same words.
The first point that does not reach 400 errors is kept in the file as capped and not used, and the
points above it are not run. The file also holds the theoretical SER of the flat channel,
0.75 erfc(sqrt(SNR/10)). The required SNR at SER 2e-4 is interpolated in log SER between the two
used points around it, and its distance from theory must be within 0.2 dB. The target fails
when it is missed or cannot be measured.

``make grades`` checks that a higher reliability grade never has a higher SER. With
``--grade-ser``, ``arx_sim`` counts every delivered symbol of the counted words in its grade on
``m_rx_rel``, and counts it as an error there when ``m_rx_data`` differs from the transmitted symbol. The target makes four runs, on the flat
channel at 16.0 dB and on the optical channel at 16.5 dB, each once at the nominal analog gain and
once with a gain of 1.25 written 2,000 cycles after data valid (``CAL_SCALE.FACTOR`` 320 and
``COMMAND.GAIN_WRITE``, checked as in cal_gain_write). Every run starts cold at 32 dB with PRBS31 at
+150 ppm on seed 31, with the background gain step off (``CAL_SCALE.STEP_ENABLE`` 0), which would
otherwise take back the written gain once the noise is raised. The noise is raised to the run's SNR 6,000 cycles after data valid, after the
write and its late readout, because the write's own check allows no delivered error around the
step. Symbols are counted from 8,000 cycles after data valid until at least 20,000,000 have been
counted.

A grade with fewer than 100 errors is reported as too few to compare. Every pair of grades that both
have 100 errors or more is compared, and a run fails when the higher grade of a pair has the higher
SER, when fewer than two of its grades can be compared, or when any other check of the run fails. A
run is stopped after 1,800 s. The target prints one table of all runs and fails when a run failed,
ended without its grade table or did not exit cleanly. The results are in the build document
(Reliability grades).
