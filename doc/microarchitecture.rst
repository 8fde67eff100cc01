Microarchitecture
=================

The receiver is a fixed-latency stream. Every unit accepts one word per rx_clk cycle, produces one
word per cycle and registers its outputs. Adaptive state (coefficients, level targets, phase and
calibration) changes only between words.

.. code-block:: text

   s_adc_data -> ingress -> ffe ---+--------------> retime -> slicer -> [mlse] -> decode -> m_rx_data
                    ^        ^      |                   ^   ^    (final)                   m_rx_rel
                    |        |      +-> slicer --+------+   |                              m_rx_valid
                 [tical]  [adapt]    (tentative) |          |
                                                 +-> cdr ---+ TED
                                                      |
                                                      +--> m_pi_code
   sig_det -> sync -> seq (stage enables, link_up) --> every loop

Units in brackets are not built yet. Until they are, the top drives their outputs with the reset
values listed under `Settings`_.

Formats
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - ADC and ingress samples x
     - 8-bit two's complement
   * - ingress offset
     - 10-bit two's complement, LSB 1/4 of the sample LSB
   * - ingress gain
     - 10-bit unsigned, LSB 1/512 (reset 512, which is 1.0)
   * - FFE coefficients c[k], k = -4 .. 11
     - 10-bit two's complement, LSB 1/256
   * - FFE output y, level targets T, thresholds
     - 10-bit two's complement, LSB of the sample
   * - detector postcursor rho
     - 8-bit two's complement, LSB 1/128
   * - slicer error e
     - 8-bit two's complement, saturated
   * - decisions d
     - level index 0 to 3, 0 the most negative level
   * - phase code
     - 6-bit unsigned, 1/64 UI, wraps
   * - skew trim
     - 6-bit two's complement, 1/512 UI

Packed buses hold element i in bits [W(i+1)-1:Wi]. The coefficient bus holds tap k at element k + 4,
so element 4 is the main tap. The level bus holds T[j] at element j. The expected-value bus holds
E[i][j] at element 4i + j.

In the formulas below, ``sat_w(v)`` clamps v to the range of a w-bit two's complement number, and
``>>>`` is an arithmetic right shift, which rounds toward minus infinity.

Ingress
-------

Lane n of the ingress uses offset o and gain g of slice n mod 36. For an ADC sample x:

.. code-block:: text

   v   = 4 x - o                          (11 bits, LSB 1/4)
   p   = v g                              (21 bits, LSB 1/2048)
   out = sat_8((p + 1024) >>> 11)

A lane is flagged saturated when x is -128 or 127, or when the clamp of ``sat_8`` is active. The
saturation count of a word is the number of flagged lanes. The ingress has two register stages: the
ADC input register and the output register.

The input register holds the raw ADC word. The offset subtraction, the 11 x 10-bit multiply, the
rounding and the clamp lie between the two registers and use the offset and gain present in that
cycle. The count is summed from ``m_sat`` by an adder tree into a register of its own, one cycle
later. It counts every word, whatever its valid flag, because calibration and adaptation watch it
before data valid. The rows below are for an ADC word that the ingress samples at edge k.

.. list-table:: Ingress registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - input
     - edge k
     - the ADC word x and ``s_valid``
   * - output
     - edge k + 1
     - ``m_data``, ``m_sat`` and ``m_valid``, computed with the offset and gain presented at edge k + 1
   * - count
     - edge k + 2
     - ``m_sat_count`` of the word

Only the two valid flags and the count are reset, all to zero. The sample and flag registers load in
every cycle, in reset too.

Feed-forward equalizer
----------------------

Output lane n is the equalized value of sample m = n - 4, where samples with negative index come from
the previous word:

.. code-block:: text

   acc[n] = sum over k = -4 .. 11 of c[k] x[m - k]      (22 bits, exact)
   y[n]   = sat_10((acc[n] + 128) >>> 8)

A word uses one coefficient set for all 16 products of every lane, including the products of samples
taken from the previous word. The equalizer has two register stages from its input port to its output
register.

Coefficients are double-buffered. The shadow set on ``coef_shadow`` is copied into the active set when
``coef_commit`` is high. The shadow set sampled at edge k with ``coef_commit`` high applies to the word
that the equalizer samples at edge k + 1 and to every later word, and the word sampled at edge k
itself still uses the old set. All 16 taps change at the same edge. On reset the active set is the
main tap 256 (1.0) and zero elsewhere. ``coef_active`` shows the active set, so it changes after the
edge that samples the commit.

The active set is kept in three registers that load together: the coefficients shown on
``coef_active``, their radix-4 Booth digits and a correction word. The recoding of the shadow set and
the sum behind its correction word are done before the commit edge, so a commit adds no cycle. Digit i
(i = 0 .. 4) of a coefficient c is -2 c[2i+1] + c[2i] + c[2i-1] with c[-1] = 0, stored as a negate
flag (bit 2i+1), a double flag and a single flag. The digits are shared by every lane.

Every lane forms one row per tap and digit, 80 rows in all. A row selects 0, x or 2x as a 10-bit
number, inverts it when the negate flag is set and is shifted left by 2i. The sign bit of every row is
inverted, so no row needs sign extension. The correction word adds back the bias of the inverted sign
bits, the ones that complete the negations and the rounding constant 128. The 81 rows are reduced by
3:2 compressors in a 22-bit field that wraps, which is exact because the sum fits 22 bits, and a single
carry-propagate adder ends the tree. The table below is for a word that the equalizer samples at
edge k.

.. list-table:: Equalizer registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - history
     - edge k
     - samples ``LANES`` - 15 to ``LANES`` - 1 of the word, used by the next word
   * - stage 1
     - edge k
     - the 81 rows of every lane reduced to four by eight compressor levels, the valid flag
   * - output
     - edge k + 1
     - ``m_data`` after the last two compressor levels, the adder, rounding and ``sat_10``, and
       ``m_valid``

The history register loads in every cycle, whatever ``s_valid`` and ``rst_n``, so lanes 0 to 14 of a
word always reach back into the word sampled one edge before. ``LANES`` must be at least 15. Only the
active set and the two valid flags are reset. The history, stage 1 and output data registers are not.
The lanes are built in identical groups, each the largest number of lanes up to nine that divides
``LANES``, so that synthesis can build one group and repeat it.

Slicer
------

From the four level targets T[0..3] and rho the slicer forms, in a registered stage:

.. code-block:: text

   shift[i]    = (rho T[i] + 64) >>> 7                  (i = 0 .. 3)
   E[i][j]     = sat_10(T[j] + shift[i])                (i, j = 0 .. 3)
   theta[k]    = (T[k] + T[k+1]) >>> 1                  (k = 0 .. 2)
   th[i][k]    = theta[k] + shift[i]                    (11 bits, not saturated)

A change of T or rho presented at edge k is used for the word that the slicer samples at edge k + 1
and later, and ``m_expected`` shows the same table. For a lane with equalized value y and previous
decision p, the decision and error are:

.. code-block:: text

   d = [y > th[p][0]] + [y > th[p][1]] + [y > th[p][2]]
   e = sat_8(y - E[p][d])

The previous decision of lane n is the decision of lane n - 1, and that of lane 0 is the decision of
lane ``LANES`` - 1 of the previous word. Because p depends on the previous lane, the slicer computes d
for all four values of p in every lane and resolves the chain with a parallel prefix over the word,
seeded with the last decision of the previous word.

Per word, the slicer also counts transitions, the number of lanes n with d[n] different from d[n-1]
(lane 0 compared with the previous word), and the error sum, the sum of abs(e) over the word.
Decisions, errors, the valid flag and the expected-value table come out of the second register stage.
The transition count and the error sum come one stage later, so in any cycle they describe the word
that was on ``m_dec`` in the cycle before.

The decision d counts the thresholds that lie below y, which defines it for targets in any order. The
magnitude abs(e) of an error of -128 is 128. The sums are exact: ``m_trans`` (9 bits) reaches at most
``LANES`` and ``m_err_sum`` (16 bits) at most 128 ``LANES``, which is 18,432 in the large build.

The slicer has a table register and three register stages. The rows below are for a word that the
slicer samples at edge k + 1.

.. list-table:: Slicer registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - table
     - edge k
     - E (16 x 10 bits) and th (12 x 11 bits), from T and rho presented at edge k
   * - stage 1
     - edge k + 1
     - four candidate decisions and y per lane, a copy of E, the valid flag
   * - stage 2
     - edge k + 2
     - ``m_dec`` and ``m_err`` per lane, ``m_expected``, the seed, ``m_valid``
   * - stage 3
     - edge k + 3
     - ``m_trans``, ``m_err_sum``

The table stage holds the multiply rho T[i] with its rounding constant and one add. The shift and the
shifted thresholds are 11 bits wide and never overflow, because the shift lies in -511 to 512. Stage 1
holds the twelve compares of every lane against the shared thresholds and the count of their results.
Each lane then carries a map from the previous symbol to its decision, four entries of two bits.

Stage 2 resolves the chain with a Kogge-Stone prefix. At level s (counted from 0) the map of lane n is
composed with the map of lane n - 2^s, and after ceil(log2 ``LANES``) levels lane n holds the map
from the seed to d[n]. That is 8 levels of 4:1 multiplexers of 2-bit values in the large build and 7
in the small build. The seed is lane ``LANES`` - 1 of the stage 2 decision register, and it selects
one entry of every lane's map. In parallel with the prefix, every lane forms its four candidate errors
y - E[p][d_p] from the stage 1 copy of E, and the resolved decision of the previous lane selects one
of them. Stage 3 forms abs(e) of every lane from ``m_err`` and sums the magnitudes and the transition
flags in two balanced adder trees.

``m_expected`` is the stage 2 copy of the table and shows the table used for the errors beside it. T
and rho presented at edge k appear on ``m_expected`` after edge k + 2.

Only the two valid flags are reset. The table, the lane registers, the seed and the statistics are
datapath registers without reset. Words pass through the slicer in every cycle, in reset too, and
every word is resolved with the last decision of the word before it, valid or not. Only the first
word after power-up has an undefined seed. It passes during the power-up reset, with ``m_valid`` low.

Decoder
-------

For every lane the decoder forms G[n] = (d[n] + d[n-1]) mod 4 when ``precode`` is set, or G[n] = d[n]
otherwise, maps G through the Gray code of the interface specification, swaps the two bits when
``bit_swap`` is set and registers the result. ``m_valid`` is ``s_valid`` and ``link_up`` in the cycle
before, so a drop of ``link_up`` clears ``m_valid`` at the next edge without waiting for the pipeline.

The decoder is one register stage. The sum mod 4 is formed on the whole word at once, as the
exclusive-or of the two words with the carry of every low bit moved into the high bit of its own
symbol. The register that holds lane ``LANES`` - 1 of the previous word is loaded in every cycle,
whatever ``s_valid`` and ``link_up`` are, and has no reset. With ``precode`` set, the first word
after power-up therefore has an undefined previous symbol in lane 0. ``m_data`` and ``m_rel`` are
datapath registers without reset, and only ``m_valid`` is reset. ``s_rel`` is registered unchanged
beside the data.

Clock loop
----------

Timing detector
~~~~~~~~~~~~~~~

The Mueller-Muller detector for the partial-response target is computed from tentative decisions and
slicer errors on every lane. The product of lane n is credited to the slice of its error:

.. code-block:: text

   u[n] = e[n] (d[n-1] - d[n+1])

Lane ``LANES`` - 1 needs the first decision of the next word, so a word's sum covers lanes 0 to
``LANES`` - 2 of that word and lane ``LANES`` - 1 of the previous word. The word total is
``TED = sum u[n]`` and the per-slice sum of slice s adds the u[n] whose lane has slice (n - 4) mod 36.
The per-slice sums go to interleave calibration. A positive TED means early sampling, so the loop
raises the code.

The products are formed without a multiplier. A difference d[n-1] - d[n+1] of magnitude 0 to 3 selects
e, 2e or both, taken from the error or its negation (a 9-bit value, so -128 is negated exactly). The two
terms of every lane of a slice are reduced by a 3:2 carry-save tree to a sum and a carry vector, a
13-bit add gives the per-slice sum, and the 72 vectors of the 36 slices are reduced by a second tree
and one 18-bit add to the word total. Neither sum can overflow for ``LANES`` up to 288. The error of
lane ``LANES`` - 1 and the last two decisions of the word are held for one word. A word presented on
``s_dec`` and ``s_err`` at edge k gives ``m_ted`` and ``m_slice_ted`` after edge k, and these
registers are not reset.

Loop filter
~~~~~~~~~~~

The loop filter adds one more register stage. It takes the registered TED together with ``s_trans``,
which arrives one cycle after the decisions and so describes the same word. Let R be the phase
accumulator and F the frequency accumulator, both in units of 2^-24 code (``ARX_LOOP_FRAC``), and kp,
ki the tracking gains when ``track`` is high and the acquisition gains otherwise:

.. code-block:: text

   g     = 1 if s_trans >= cfg_min_trans, else 0
   P     = g sat_32((TED << 24) >>> kp)
   F'    = sat_28(F + g ((TED << 24) >>> ki) + a D)
   A     = R + P + F                              (34 bits, exact)
   i     = A >>> 24
   step  = min(max(i, -4), 4)
   R'    = sat_32(A - (step << 24))
   code' = (code + step) mod 64

Here a is 1 while ``track`` is low and 0 otherwise, and D is the term of the `Frequency detector`_.
R keeps the fraction of a code that the interpolator cannot take, and also any part of a larger step
that the slew limit holds back, so a step is delayed and never lost. The saturation of R at 128 codes
is reached only when the demand exceeds the slew limit for a long time. A word with fewer transitions
than ``cfg_min_trans`` gives no detector update, but F is still added to the phase, so the code keeps
following the frequency offset through a long single-level run.

.. list-table:: Loop filter registers
   :header-rows: 1

   * - register
     - format
     - reset
   * - code (``m_pi_code``)
     - 6-bit unsigned, wraps
     - 0
   * - R, phase accumulator
     - 32-bit two's complement, 8 integer and 24 fractional bits of a code
     - 0
   * - F, frequency accumulator (``m_freq``)
     - 28-bit two's complement, code per cycle with 24 fractional bits, saturating at 8 codes
     - 0

.. list-table:: Loop filter control, in order of priority
   :header-rows: 1

   * - condition at the edge
     - effect
   * - ``rst_n`` low
     - code, R and F are 0, the lock detector is cleared
   * - ``restart`` high
     - R and F are 0, the code holds, the lock detector and the frequency detector's qualifier are
       cleared
   * - ``enable`` low
     - code, R, F and the window sum of the lock detector hold
   * - otherwise
     - code, R and F are updated as above

The gains are shifts, so the loop gain per code of phase error is the detector gain Kd times 2^-kp.
Kd is about 360 per code in the large build and about 180 in the small build on the flat channel with
levels at -96, -32, 32 and 96. With the nine cycles of loop delay the proportional loop alone is stable
for a gain below 2 sin(pi / 34), about 0.18. The reset value kp = 12 gives 0.088 in the large build,
where the phase margin is about 45 degrees, and 0.044 in the small build, where kp = 11 gives the same
bandwidth. The integral gain Kd 2^-ki is 0.0027 for ki = 17 during acquisition and half that for
ki = 18 in tracking, which puts the integral zero at 0.03 and 0.015 rad per cycle, well below the
crossover. Acquisition must reach 150 ppm, which is 1.38 codes per cycle in the large build and 0.69
in the small build. Both are inside the range of F and the slew limit of 4 codes per cycle.

.. list-table:: Clock loop settings
   :header-rows: 1

   * - port
     - meaning
     - reset
   * - ``cfg_kp_acq``, ``cfg_ki_acq``
     - proportional and integral shifts while ``track`` is low
     - 12, 17
   * - ``cfg_kp_trk``, ``cfg_ki_trk``
     - proportional and integral shifts while ``track`` is high
     - 12, 18
   * - ``cfg_kf_acq``
     - frequency-detector shift while ``track`` is low
     - 3
   * - ``cfg_min_trans``
     - least transition count of a word that updates the loop
     - 8
   * - ``cfg_flock_win``
     - frequency-lock window, 2^(``cfg_flock_win`` + 4) cycles
     - 4 (256 cycles)
   * - ``cfg_flock_thr``
     - frequency-lock threshold, units of 2^-12 code per cycle
     - 128

Frequency detector
~~~~~~~~~~~~~~~~~~

In the large build the proportional-integral loop alone pulls in only about 100 to 120 ppm. At 150 ppm
the phase slips by one UI every 46 cycles, and the nine cycles of loop delay turn the response to each
slip by about 70 degrees, so the mean pull on F is weak and can have the wrong sign. A rotational
frequency detector therefore drives F during acquisition. It crosses the TED with the slicer error sum
Q (``s_err_sum``) of the same word, so both inputs carry the same delay and the measurement does not
depend on it:

.. code-block:: text

   D[k] = (TED[k-1] Q[k] - TED[k] Q[k-1]) >>> cfg_kf_acq

With a phase error tau in UI, TED is about -K sin(2 pi tau) and Q is about q0 - b cos(2 pi tau),
lowest at the right phase. The mean of D then has a magnitude of about K b sin(2 pi dtau) 2^-kf,
where dtau is the phase change per word, and adding D to F as it is moves F towards the line rate. The constant part q0
adds only q0 (TED[k-1] - TED[k]) 2^-kf, whose sum over any run of words telescopes to a term of F
proportional to the latest TED. At the reset shift that term is about 5 percent of the proportional
path in the large build and acts only while ``track`` is low.

``s_err_sum`` describes the word that was on ``m_dec`` in the cycle before, which is the word of the
registered TED, so the two need no further alignment. The detector keeps the TED and Q of the
previous word and has two register stages of its own. The first holds the two 18 x 17-bit products
(35 bits), and the second holds their difference (36 bits) shifted right by ``cfg_kf_acq``. The loop
filter adds D to F as a third operand of a 44-bit sum ahead of the saturation to 28 bits. A product
counts only when both of its words meet ``cfg_min_trans``, and this qualifier is the only reset
state of the detector. Reset and ``restart`` clear it, so D is 0 in the three updates of F that
follow either. The detector's own delay lies outside the phase loop and does not change its
stability.

D is in the units of F. On the flat channel of the large build the cross product averages a few
10^5 per word at 150 ppm, where F must reach 1.38 x 2^24. With the reset shift of 3, F settles
within about 900 cycles of the start of frequency acquisition. A shift of 4 still locks at 18.5 dB
but can take up to about 39,000 cycles.

D is added only while ``track`` is low, so the detector has no effect on the locked loop. The
detector is four times weaker in the small build, because K and b both scale with ``LANES``, but
there the proportional-integral loop pulls in by itself.

Frequency lock
~~~~~~~~~~~~~~

The frequency-lock detector sums F over windows of 2^(``cfg_flock_win`` + 4) cycles, counting only
cycles with ``enable`` high, and takes the window mean with a shift. Only the window sum waits for
``enable``. The mean, the compare and the flag of a window that has ended go on while ``enable`` is
low. At the end of every window the
mean is compared with the mean of the window before (0 for the first window after a restart or a
reset). A window is quiet when the two means differ by less than ``cfg_flock_thr`` x 2^12 in units of
F. ``m_freq_lock`` rises at the end of a quiet window that follows another quiet window, and falls at
the end of a window that is not quiet. When cycle k is the last cycle of a window, ``m_freq_lock``
changes at edge k + 2. The reset threshold of 128 is 1/32 code per cycle, about 3.4 ppm in the large build.

Means are compared rather than end values because sinusoidal jitter swings F. The jitter tone of the
requirements goes through about two periods in a 256-cycle window, so the window mean cancels most of
the swing that an end value would show. Note that a change of ``cfg_flock_win`` while ``enable`` is high gives
one window with a meaningless mean, and that a run of words that all fail ``cfg_min_trans`` leaves F
still and can report lock.

Sequencer
---------

arx_seq brings the link up in a fixed order of stages and returns it to an earlier stage on a timeout,
a lock loss or a signal loss. The stage register drives the unit enables directly, so every enable is
high in its own stage and every later stage and changes at the same edge as the stage.

.. list-table:: Stages
   :header-rows: 1

   * - stage
     - code
     - left for the next stage when
     - timeout
     - enable that rises on entry
   * - signal detect
     - 0
     - ``sig_det`` has been high for ``cfg_sigdet_min`` cycles in a row
     - none
     - none
   * - ADC calibration
     - 1
     - ``cal_done`` is high and the stage has lasted ``cfg_cal_min`` cycles
     - ``cfg_timeout_cal``
     - ``en_cal``
   * - frequency acquisition
     - 2
     - ``freq_lock`` is high
     - ``cfg_timeout_facq``
     - ``en_cdr``
   * - phase lock
     - 3
     - a lock-monitor window ends with a mean below ``cfg_lock_thr``
     - ``cfg_timeout_plock``
     - ``cdr_track``
   * - FFE adaptation
     - 4
     - the stage has lasted ``cfg_adapt_min`` cycles
     - ``cfg_timeout_adapt``
     - ``en_adapt``
   * - detector enable
     - 5
     - the stage has lasted ``cfg_det_min`` cycles
     - ``cfg_timeout_det``
     - ``en_det``
   * - data valid
     - 6
     - never
     - none
     - ``link_up``

A stage timer counts the cycles of the current stage, the first cycle included, and saturates at
65,535. A condition seen in cycle k moves the stage at edge k, so a stage with a minimum time m lasts
exactly m cycles (one cycle when m is 0). When the exit condition of a stage with a timeout is still
false in its t-th cycle, where t is its timeout, the stage times out: the sequence returns to ADC
calibration, ``restart`` is high for the first cycle there, and ``timeout_count`` counts up. The
restart pulse tells the loop owners to reload their presets. A timeout of 0 times out in the first
cycle of the stage. An exit condition met in the same cycle as a timeout wins.

Calibration and adaptation are not built yet. Until they are, ``cal_done`` is tied high and the
minimum times of calibration and adaptation are placeholders that stand in for convergence. They are
programmed times, and reaching the next stage says nothing about a converged unit.

Lock monitor
~~~~~~~~~~~~

The lock monitor adds ``err_sum`` (the sum of abs(e) over one word) over windows of
2^``cfg_lock_win`` cycles. Every stage change starts a new window, so a window never spans two
stages. The window mean per lane, in units of 1/16 LSB, is compared with the thresholds without a
divide:

.. code-block:: text

   m = (S << 4) >> cfg_lock_win                  (S the window sum)
   lock found   when m <  cfg_lock_thr x LANES
   lock lost    when m >= cfg_unlock_thr x LANES

Because the thresholds are integers, m compared with ``cfg_lock_thr`` x ``LANES`` gives exactly the
comparison of the true mean with ``cfg_lock_thr``/16 LSB. ``LANES`` is a parameter of arx_seq and the
product is a constant multiply. When cycle k is the last cycle of a window, its result can move the
stage at edge k + 2, so phase lock lasts at least 2^``cfg_lock_win`` + 2 cycles.

In phase lock a window with the lock found moves the link to FFE adaptation. In data valid a window
with the lock lost is a lock loss: the link returns to frequency acquisition, ``lock_loss`` is high
for one cycle, ``relock_count`` counts up and ``link_up`` falls at the same edge. There is no restart
pulse, so the adapted state is kept. If ``freq_lock`` is still high the link passes straight on to
phase lock.

Signal loss
~~~~~~~~~~~

``sig_det`` reaches the sequencer already synchronized. When it is low in any stage past signal
detect, the link returns to signal detect at the next edge, so ``link_up`` and every enable fall and
``hold`` rises at that edge. ``hold`` is ``sig_det`` inverted and registered, and it is high only in
signal detect. There is no restart pulse and no count, so the loops keep their state through a short
loss. Signal loss takes priority over every other event of the same cycle.

.. list-table:: Sequencer outputs
   :header-rows: 1

   * - port
     - meaning
     - reset
   * - ``m_state``
     - stage code
     - 0
   * - ``en_cal``, ``en_cdr``, ``cdr_track``, ``en_adapt``, ``en_det``, ``link_up``
     - stage enables as in the stage table
     - 0
   * - ``hold``
     - every loop holds, ``sig_det`` was low in the cycle before
     - 1
   * - ``restart``
     - one cycle after a timeout, presets are reloaded
     - 0
   * - ``lock_loss``
     - one cycle after a lock loss in data valid
     - 0
   * - ``timeout_count``, ``relock_count``
     - 16-bit counts of timeouts and lock losses, saturating
     - 0

The reset values of the timeouts split the acquisition budget of 60,000 cycles: 6,000 for signal
detect and calibration, 16,000 for frequency acquisition and phase lock together, 28,000 for FFE
adaptation and 2,000 for the detector stage. The lock thresholds come from the mean abs(e) of a
locked receiver, about 0.8 sigma of the noise. That is about 7 LSB at an SNR of 18.5 dB and about
10 LSB at 15 dB with the level spacing of 64 LSB, while an unlocked receiver shows about 16 LSB or
more.

.. list-table:: Sequencer settings
   :header-rows: 1

   * - port
     - meaning
     - reset
   * - ``cfg_sigdet_min``
     - cycles of ``sig_det`` high before calibration
     - 256
   * - ``cfg_cal_min``
     - least calibration time, a placeholder
     - 256
   * - ``cfg_adapt_min``
     - adaptation time, a placeholder
     - 1,024
   * - ``cfg_det_min``
     - detector pipeline fill
     - 64
   * - ``cfg_timeout_cal``
     - calibration timeout
     - 6,000
   * - ``cfg_timeout_facq``
     - frequency acquisition timeout
     - 12,000
   * - ``cfg_timeout_plock``
     - phase lock timeout
     - 4,000
   * - ``cfg_timeout_adapt``
     - adaptation timeout
     - 28,000
   * - ``cfg_timeout_det``
     - detector stage timeout
     - 2,000
   * - ``cfg_lock_win``
     - lock-monitor window, 2^``cfg_lock_win`` cycles
     - 9 (512 cycles)
   * - ``cfg_lock_thr``
     - lock threshold, 1/16 LSB
     - 192 (12 LSB)
   * - ``cfg_unlock_thr``
     - lock-loss threshold, 1/16 LSB
     - 240 (15 LSB)

Timing correction
-----------------

The clock loop cannot follow the jitter tone of the requirements in the large build, because its
delay of nine words lets about 0.04 UI rms of the tone through (see the float model's delay study).
The residual sampling error of a word is measured by the same detector after the fact, and the
equalized samples of that word are corrected by it before the final decisions. The correction sits
outside the loop, so it adds latency to the data but none to the loop.

For word w, with TED(w) the word sum of the timing detector, tentative decisions d from the first
slicer and level targets T:

.. code-block:: text

   S(w)    = TED(w-1) + TED(w) + TED(w+1)                      (20 bits, exact)
   t(w)    = sat_16((S(w) g) >>> s)
   c[i][j] = sat_8((t(w) (T[j] - T[i])) >>> 8)                  (i, j = 0 .. 3)
   y'[n]   = sat_10(y[n] + c[d[n-1]][d[n+1]])

g is the 10-bit unsigned ``cfg_gain`` and s the 5-bit ``cfg_shift``. d[-1] is lane ``LANES`` - 1 of
word w - 1 and d[``LANES``] is lane 0 of word w + 1. With ``enable`` low, y' = y. A positive TED
means early sampling, and the slope of the equalized signal at lane n is about T[d[n+1]] - T[d[n-1]]
per UI, so the correction adds a positive multiple of TED times that slope. t is the estimated
sampling error in units of about 1/256 UI.

The final decisions come from a second slicer that takes y' and the same targets and rho. The first
slicer keeps feeding the clock loop, so the loop never sees its own correction.

arx_retime samples y of word w at edge f. The decisions of the same word arrive two cycles later
(edge f + 2), and TED(w) one cycle after that (edge f + 3). y' of word w is in the output register
after edge f + 7. The valid flag travels with the samples.

The reset values are g = round(133 x 144 / ``LANES``), limited to 1023 for reduced sizes below 19
lanes, and s = 15, from a detector gain of about
21,000 per UI per word in the large build on the flat channel (about 330 per code).

Word w uses the ``level``, ``enable``, ``cfg_gain`` and ``cfg_shift`` presented at edge f + 4, the
edge that samples TED(w + 1). A change presented at edge k therefore applies first to the word
sampled at edge k - 4, and every word sees one set of settings.

The unit has four arithmetic stages behind the input delay lines. The rows below are for word w.

.. list-table:: Timing correction registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - y delay line
     - edges f to f + 6
     - y (``LANES`` x 10 bits), seven words deep
   * - decision delay line
     - edges f + 2 to f + 6
     - d (``LANES`` x 2 bits), five words deep, and lane ``LANES`` - 1 of word w - 1 at edge f + 6
   * - TED and pair sum
     - edge f + 3
     - TED(w), and TED(w - 1) + TED(w) (19 bits)
   * - products
     - edge f + 4
     - (TED(w - 1) + TED(w)) g (29 bits) and TED(w + 1) g (28 bits), copies of the settings
   * - estimate
     - edge f + 5
     - t(w) (16 bits), slopes T[j] - T[i] for i different from j (12 x 11 bits)
   * - correction table
     - edge f + 6
     - c (16 x 8 bits)
   * - output
     - edge f + 7
     - ``m_data``, ``m_valid``

S(w) is never registered. TED(w + 1) arrives at the edge that needs S(w) g, so S(w) g is formed as
the sum of two products, which is exact because both are. The estimate stage holds that 30-bit add,
the shift by s and the clamp. The table stage holds twelve 16 x 11-bit multiplies and their clamps,
and the four diagonal entries are constant 0. The output stage holds, per lane, a 16:1 select of the
table by (d[n-1], d[n+1]), an 11-bit add and the clamp. With ``enable`` low the select result is
bypassed, so ``m_data`` is y delayed by eight edges.

Only the eight valid flags are reset, to 0. The delay lines, the arithmetic stages and ``m_data`` load
in every cycle, in reset too. The data of word w depend only on inputs presented at edges f to
f + 4, so a word that leaves with ``m_valid`` high never depends on state from before a reset.

Table stage and settings versions
---------------------------------

The level targets and rho reach every consumer through one shared table stage (arx_table). It holds
two banks, each with its own T[0..3], rho, expected values E and shifted thresholds th, formed by the
formulas of the slicer section. Bank b of a bus sits above bank 1 - b in the bus order, so bank 0 is
in the low half. A one-bit table version travels with every word from the equalizer on, and every
consumer (both slicers, the timing correction and the detector) takes the bank named by the version
of the word in hand.

A commit is one cycle with ``commit`` high. It loads the shadow coefficients into the equalizer and,
at the same edge, the presented T and rho into the bank that is not current, and both the equalizer
and the table stage invert their version bit at that edge. The derived E and th of the new bank are
registered one edge later, which is before the first word with the new version reaches a slicer.
Every word that the equalizer samples after the commit edge therefore carries the new version and
uses the new taps, targets and rho together.

The old bank stays in use until every word of the old version has left the detector. The table stage
drops ``m_ready`` at the commit edge and raises it again ``ARX_TABLE_DRAIN`` (64) cycles later. A
commit is accepted only while ``m_ready`` is high, and the top presents it to the equalizer and the
table stage together, so neither can take a commit that the other refuses. After reset both banks
hold the reset targets and rho, both version bits are 0 and ``m_ready`` is high.

Sequence detector
-----------------

The detector (arx_mlse) runs ``LANES``/18 sliding-block Viterbi decoders over the corrected word. It
has four states, the previous symbol, and sixteen branches. Decoder k of word w decodes lanes 18k to
18k + 17 from a window of 42 symbols, lanes 18k - 12 to 18k + 29. Lanes below 0 are the last lanes
of word w - 1 and lanes from ``LANES`` up are the first lanes of word w + 1, so the detector waits
for one word of look-ahead. Steps t = 0 to 41 of the window take the symbol of lane n = 18k - 12 + t.
The first 12 steps acquire, steps 12 to 29 decide, and the last 12 truncate.

The branch metric of step t from state i (the symbol before) to state j (this symbol) is:

.. code-block:: text

   D        = clamp(y[n] - E_v[i][j], -63, 63)
   BM[i][j] = (D^2 + 8) >> 4                                  (0 .. 248, 8 bits)

where y[n] is the corrected sample of lane n and E_v is the expected-value table of the bank named
by the version of the word that holds lane n. Before step 0 every path metric is 0. At step t the
candidates into state j are c[i] = PM[i] + BM[i][j], and:

.. code-block:: text

   PM'[j]     = min over i of c[i]
   p_t[j]     = the lowest i with c[i] = PM'[j]              (survivor predecessor)
   m_t[j]     = min(min over i /= p_t[j] of c[i] - PM'[j], 255)   (margin, 8 bits)

After step 41 the best state s_41 is the lowest state with the least path metric, and the survivor
path is traced back by s_(t-1) = p_t[s_t]. The decisions of lanes 18k to 18k + 17 are s_12 to s_29.
The symbol of step t is decided by the add-compare-select of step t + 1, so its reliability is:

.. code-block:: text

   margin = m_(t+1)[s_(t+1)]
   rel    = [margin >= r0] + [margin >= r1] + [margin >= r2]   (12 <= t <= 29)

with r0, r1 and r2 the 8-bit ``cfg_rel_thr`` fields (reset 32, 80 and 144), 0 the least reliable.

Path metrics are 10-bit two's complement numbers that wrap. Two candidates are compared by the sign
of their difference, taken modulo 2^10. A branch metric is at most 248 and every state is reachable
from every state in one step, so the spread of the four path metrics never exceeds 248 and two
candidates differ by at most 496, below the half range of 512. The modulo compare therefore gives the
same order as the exact sums, and the formulas above hold exactly. The detector's bound checker
asserts both the spread and the compare bound on every step.

The detector also takes the final slicer's decisions and errors. A per-word enable selects the
source of the delivered word. With enable high the decoders' decisions and reliabilities are
delivered. With enable low the final slicer's decisions are delivered with the same latency, and the
reliability is taken from the final slicer error e of the lane:

.. code-block:: text

   rel = 3 - ([abs(e) >= s0] + [abs(e) >= s1] + [abs(e) >= s2])

with s0, s1 and s2 the 8-bit ``cfg_slicer_rel_thr`` fields (reset 14, 22 and 28). The enable is the
sequencer's detector enable and the ``det_enable`` setting, sampled with the word at the detector
input. The decoders run in both modes, so a change of source switches between two streams that are
already aligned and makes no gap, loss or duplicate. The disagreement count of a word is the number
of its lanes where the decoders' decision differs from the final slicer's decision, in both modes.

.. list-table:: Detector timing, word w loaded into the input register at edge g
   :header-rows: 1

   * - signal
     - edge
   * - ``s_data``, ``s_version``, ``s_valid`` of word w (corrected word)
     - g
   * - ``s_dec``, ``s_err`` of word w (final slicer)
     - g + 2
   * - ``m_dec``, ``m_rel``, ``m_valid`` of word w
     - g + 24
   * - ``m_disagree`` of word w
     - g + 25

Only the valid flags are reset. The delay lines, the metric pipeline and the output registers load in
every cycle, in reset too.

Sizes below the shipped builds take the parameters ``DECODERS``, ``BLOCK``, ``ACQ`` and ``TRUNC``.
The shipped builds use ``LANES``/18 decoders with 18, 12 and 12.

Loop latency
------------

.. list-table:: Clock-loop latency, rx_clk cycles
   :header-rows: 1

   * - stage
     - cycles
   * - interpolator model (outside the block)
     - 2
   * - ingress (input register and correction)
     - 2
   * - equalizer
     - 2
   * - slicer decisions and errors
     - 2
   * - detector sum
     - 1
   * - loop filter and code register
     - 1

A step of ``m_pi_code`` after edge m changes the word sampled at edge m + 2, whose detector sum
reaches the code register at edge m + 9. The loop therefore has nine cycles of delay.

Settings
--------

Until the register file is built, the top drives every setting with its reset value.

.. list-table::
   :header-rows: 1

   * - setting
     - reset value
   * - level targets T[0..3]
     - -96, -32, 32, 96
   * - rho
     - 0
   * - ingress offset, every slice
     - 0
   * - ingress gain, every slice
     - 512 (1.0)
   * - shadow coefficients
     - main tap 256, others 0, never committed
   * - ``precode``, ``bit_swap``
     - 0, 0
   * - timing correction ``enable``, ``cfg_gain``, ``cfg_shift``
     - 1, round(133 x 144 / ``LANES``) limited to 1023 (133 large, 266 small), 15

Observation points
------------------

The top-level testbench reads these nets of ``arx_top`` through the simulator's public-signal list.
They are part of the specification.

.. list-table::
   :header-rows: 1

   * - net
     - meaning
   * - ``ffe_y``
     - equalizer output word (``LANES`` x 10 bits)
   * - ``ffe_valid``
     - valid flag beside ``ffe_y``
   * - ``slicer_dec``
     - slicer decisions (``LANES`` x 2 bits), two cycles after ``ffe_y``
   * - ``slicer_err``
     - slicer errors (``LANES`` x 8 bits), beside ``slicer_dec``
   * - ``retime_y``
     - corrected equalizer word (``LANES`` x 10 bits), eight cycles after ``ffe_y``
   * - ``final_dec``
     - final decisions (``LANES`` x 2 bits), two cycles after ``retime_y``
   * - ``seq_state``
     - sequencer stage
   * - ``cdr_freq``
     - clock-loop frequency accumulator
