Microarchitecture
=================

The receiver is a fixed-latency stream. Every unit accepts one word per rx_clk cycle, produces one
word per cycle and registers its outputs. Adaptive state (coefficients, level targets, phase and
calibration) changes only between words.

.. code-block:: text

   s_adc_data -> ingress -> ffe ---+--------------> retime -+-> slicer --+-> mlse -> decode -> m_rx_data
                    ^        ^      |                 ^     |   (final)  |                    m_rx_rel
                    |        |      +-> slicer --+----+     +------------+                    m_rx_valid
                  tical    adapt     (tentative) |    |
                    ^        ^                   +-> cdr --> m_pi_code
                    |        +--- table stage (targets, rho, expected values, two banks)
                    +--> m_skew_trim
   sig_det -> sync -> seq (stage enables, link_up) --> every loop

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

Lane n of the ingress uses offset o and gain g of slice n mod 36, except that the last four lanes,
``LANES`` - 4 to ``LANES`` - 1 (slices 32 to 35, as ``LANES`` is a multiple of 36), take g from
``gain_tail``, the tail gains of arx_tical, in place of ``gain``. The tail gains equal the gains of
slices 32 to 35 in every cycle but one, the cycle before a gain write reaches the slice gains, where
they already carry the new common gain (`Gain write`_). For an ADC sample x:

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
     - ``m_data``, ``m_sat`` and ``m_valid``, computed with the offset, gain and tail gains presented
       at edge k + 1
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

The equalizer also keeps the table version, a bit that is inverted at every commit edge and travels
with each word to ``m_version``. A word carries the version that was current when the equalizer
sampled it, so the words that use the new coefficients are exactly the words with the new version.

The active set is kept in three registers that load together: the coefficients shown on
``coef_active``, their radix-4 Booth digits and a correction word. The recoding of the shadow set and
the sum behind its correction word are done before the commit edge, so a commit adds no cycle. Digit i
(i = 0 .. 4) of a coefficient c is -2 c[2i+1] + c[2i] + c[2i-1] with c[-1] = 0, stored as a negate
flag (bit 2i+1), a double flag and a single flag. The digits are shared by every lane.

Every lane forms one row per tap and digit, 80 rows in all. A row selects 0, x or 2x as a 9-bit
number, inverts it when the negate flag is set and is shifted left by 2i. The sign bit of every row
is inverted, so no row needs sign extension. The correction word adds back the bias of the inverted
sign bits, the ones that complete the negations and the rounding constant 128. The negate flags of
the shadow set are summed by the same kind of tree as the lanes use (column 2i holds the 16 flags of
digit i), so the correction word is ready at the commit edge. The correction word is held in one copy
per lane group, and every copy loads the same value at the same edge, so no register drives all the
lane groups.

The rows and the correction word form a heap of 742 bits in 22 columns, from 17 bits in columns 0
and 1 to 81 in column 8 and a single bit in columns 17 to 21. A Dadda tree reduces each column in
ten levels, whose row limits are 63, 42, 28, 19, 13, 9, 6, 4, 3 and 2. A level adds only as many full
and half adders to a column as it takes to bring the column and the carries from the column below
down to the limit, which comes to 698 full and 26 half adders per lane. The carry out of column 21 is
dropped, which is exact because the sum fits 22 bits. A single carry-propagate adder adds the two
rows that are left. A heap entry holds one bit of every lane of a group, so the tree is written once
for the group. The table below is for a word that the equalizer samples at edge k.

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
     - the heap of every lane after the first eight tree levels, at most four bits a column and 82
       bits a lane, the valid flag, the version
   * - output
     - edge k + 1
     - ``m_data`` after the last two tree levels, the adder, rounding and ``sat_10``, ``m_valid``
       and ``m_version``

The history register loads in every cycle, whatever ``s_valid`` and ``rst_n``, so lanes 0 to 14 of a
word always reach back into the word sampled one edge before. ``LANES`` must be at least 15. Only
the active set, the version and the two valid flags are reset, the active set to the reset set and
the version to 0. The history, stage 1 and output registers are not, including the version bits
beside the data.
The lanes are built in identical groups, each the largest number of lanes up to nine that divides
``LANES``, so that synthesis can build one group and repeat it. Every build uses groups of nine
lanes, 8 of them in the small build, 16 in the large build and 32 in the 200G build.

The lane groups (``arx_ffe_group``) hold the products, the tree and the output data of their lanes.
The registers that serve the whole word are kept in one module beside them (``arx_ffe_word``): the
active coefficients with their Booth digits and correction copies, the recoding and negate-flag tree
of the shadow set, the history, the two valid flags and the version with its two delay bits. The
word module depends on ``LANES`` only through the number of correction copies, one per group, so it
is small enough to be laid out on its own at the size of a build.

Slicer
------

The slicer takes E and th from the table stage and uses, for every word, the bank named by the
word's version (see `Table stage and settings versions`_). For a lane with equalized value y and
previous decision p, the decision and error are:

.. code-block:: text

   d = [y > th[p][0]] + [y > th[p][1]] + [y > th[p][2]]
   e = sat_8(y - E[p][d])

The previous decision of lane n is the decision of lane n - 1, and that of lane 0 is the decision of
lane ``LANES`` - 1 of the previous word. Because p depends on the previous lane, the slicer computes d
for all four values of p in every lane and resolves the chain with a parallel prefix over the word,
seeded with the last decision of the previous word.

Per word, the slicer also counts transitions, the number of lanes n with d[n] different from d[n-1]
(lane 0 compared with the previous word), and the error sum, the sum of abs(e) over the word.
Decisions, errors, the valid flag and the version come out of the second register stage. The
transition count and the error sum come one stage later, so in any cycle they describe the word that
was on ``m_dec`` in the cycle before.

The decision d counts the thresholds that lie below y, which defines it for targets in any order. The
magnitude abs(e) of an error of -128 is 128. The sums are exact, because ``m_trans`` (9 bits) reaches
at most ``LANES`` and ``m_err_sum`` (16 bits) at most 128 ``LANES``.

.. list-table:: Slicer figures that follow ``LANES``
   :header-rows: 1

   * - build
     - ``LANES``
     - prefix levels
     - largest ``m_trans``
     - largest ``m_err_sum``
   * - small
     - 72
     - 7
     - 72
     - 9,216
   * - large
     - 144
     - 8
     - 144
     - 18,432
   * - 200G
     - 288
     - 9
     - 288
     - 36,864

The rows below are for a word that the slicer samples at edge k.

.. list-table:: Slicer registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - stage 1
     - edge k
     - four candidate decisions and y per lane, ``s_version``, the valid flag
   * - stage 2
     - edge k + 1
     - ``m_dec`` and ``m_err`` per lane, the seed, ``m_valid``, ``m_version``
   * - stage 3
     - edge k + 2
     - ``m_trans``, ``m_err_sum``

Stage 1 selects the thresholds of the word's bank from ``threshold`` as presented at edge k and holds
the twelve compares of every lane against them and the count of their results. Each lane then
carries a map from the previous symbol to its decision, four entries of two bits.

Stage 2 resolves the chain with a Kogge-Stone prefix. At level s (counted from 0) the map of lane n
is composed with the map of lane n - 2^s, and after ceil(log2 ``LANES``) levels lane n holds the map
from the seed to d[n]. Each level is a 4:1 multiplexer of 2-bit values per lane, and the number of
levels per build is given in the table above. The seed is lane ``LANES`` - 1 of the stage 2 decision
register, and it selects one entry of every lane's map. In parallel with the prefix, every lane
selects its four candidate expected values E[p][d_p] from ``expected`` as presented at edge k + 1,
in the bank named by the stage 1 version. The resolved decision of the previous lane then selects
one of them, and a single 11-bit subtract and clamp per lane forms e.

Stage 3 sums the transition flags and the error magnitudes in balanced adder trees. The magnitude
is summed as the low seven bits of e, inverted when e is negative, and the count of negative lanes is
added at the root, which gives abs(e) without an increment per lane.

Only the two valid flags are reset. The lane registers, the seed, the version bits and the statistics
are datapath registers without reset. Words pass through the slicer in every cycle, in reset too, and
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

The products are formed without a multiplier. A difference d[n-1] - d[n+1] of magnitude 0 to 3
selects e, 2e or both. A negative product takes the inverted error (a 9-bit value, so -128 is
exact), which is -e - 1, and the ones left out are added back in the slice's tree. The missing one
of the single term goes into the low bit of the doubled term, which is otherwise zero. The missing
two of the doubled term is counted over the lanes of the slice, and twice the count enters the tree
as one more vector. This keeps the carry of a negation off the path from ``s_err`` to the sums. The
terms and the count of every slice are reduced by a 3:2 carry-save tree to a sum and a carry vector,
a 13-bit add gives the per-slice sum, and the 72 vectors of the 36 slices are reduced by a second
tree and one 18-bit add to the word total. Neither sum can overflow for ``LANES`` up to 288. The
error of lane ``LANES`` - 1 and the last two decisions of the word are held for one word. A word
presented on ``s_dec`` and ``s_err`` at edge k gives ``m_ted`` and ``m_slice_ted`` after edge k, and
these registers are not reset.

Loop filter
~~~~~~~~~~~

The loop filter adds one more register stage. It takes the registered TED together with ``s_trans``,
which arrives one cycle after the decisions and so describes the same word. Let R be the phase
accumulator and F the frequency accumulator, both in units of 2^-24 code (``ARX_LOOP_FRAC``), and kp,
ki the tracking gains when ``track`` is high and the acquisition gains otherwise:

.. code-block:: text

   g     = 1 if s_trans >= cfg_min_trans and the word is not overloaded, else 0
   X     = TED << 26
   P     = g (sat_32(X >>> pa) + s sat_32(X >>> pb))
   F'    = sat_28(F + g ((X >>> ia) + s (X >>> ib)) + a D)
   V     = H if track is high, g is 0 and H is valid, else F
   A     = R + P + V                              (34 bits, exact)
   i     = A >>> 24
   step  = min(max(i, -L), L)
   R'    = sat_32(A - (step << 24))
   code' = (code + step) mod 64

Here a is 1 while ``track`` is low and 0 otherwise, D is the term of the `Frequency detector`_ and
H is the measured rate of the recovered clock described in `Frequency hold`_. The shifts pa, pb, ia, ib and the
sign s of the second term (+1, -1 or 0) fold the gain shifts kp and ki together with the signal
scale, as described in `Signal scale`_. At the reference scale they reduce to pa = kp + 2 and
ia = ki + 2 with s = 0, which is the loop of a plain shift. R keeps the fraction of a code
that the interpolator cannot take, and also any part of a larger step that the slew limit holds
back, so a step is delayed and never lost. The saturation of R at 128 codes is reached only when the
demand exceeds the slew limit for a long time. A word with fewer transitions than ``cfg_min_trans``
gives no detector update. While tracking, such a word advances the phase by the measured rate H, so
the code keeps following the frequency offset through a long single-level run (`Frequency hold`_).

The slew limit L is the parameter ``SLEW_LIMIT`` of arx_cdr, which the top sets from ``LANES``. It
is 4 codes per cycle in the small and large builds and 8 in the 200G build (288 lanes). A code per
cycle is 1/64 UI per word, so the limit follows 868 ppm in the small build and 434 ppm in the large
and 200G builds. At 288 lanes a limit of 4 would follow only 217 ppm, which must cover 150 ppm, the
slope of the jitter tone (up to 31 ppm) and the overshoot of acquisition. Every register that
carries a step is sized from L. The step has clog2(L + 1) + 1 bits, which is 4 bits at L = 4 and 5
bits at L = 8, because a 4-bit step would read a step of +8 as -8 and run the code backwards. L
must lie between 1 and 31, so that the difference of two successive codes still gives the step.
The unit testbench holds the demand at L and beyond it in both directions for hundreds of cycles
and checks that the code moves by exactly L in every cycle and that the frequency-lock window sums
those steps.

A word is overloaded when more than ``LANES``/2 of its ingress samples, or of the samples of the word
before or after it, are saturated (``s_sat_count``). The detector sum of such a word comes from rail
samples and has no relation to the sampling phase. On the strong-postcursor and optical channels a
burst of a few rail words gives sums large enough to kick the phase by a third of a UI and F by
0.2 code per cycle, after which the loop slips and does not recover. An overloaded word is therefore
treated like a word with too few transitions: it moves neither R nor F, advances the phase by H
while tracking, counts for no frequency-lock window and lowers ``m_ted_update``. The neighbours
are included because the equalizer spreads the rail samples into them. A channel that clips in normal
traffic stays far below the limit (about 13 percent of the samples on the strong-postcursor channel).
The count of a word arrives ``SAT_LATENCY`` cycles ahead of its registered TED (4 at the top, for the
equalizer and the slicer), and a delay line of ``SAT_LATENCY`` + 1 flags, cleared by reset, holds
the flags of the three words.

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
   * - I, phase increment of the last enabled cycle
     - 34-bit two's complement, as A
     - not reset
   * - E and Z, rise and phase sum of the block being filled
     - 48-bit and 54-bit two's complement, 2^-24 and 2^-16 code
     - 0
   * - E0 and Z0, rise and phase sum of the last full block, and whether there is one
     - 48-bit and 54-bit two's complement, 1 bit
     - 0
   * - k, words of the block being filled
     - 14-bit unsigned
     - 0
   * - b, block size 2^b
     - 4-bit unsigned
     - 4
   * - H, measured rate, and its valid flag
     - 28-bit two's complement as F, 1 bit
     - 0
   * - H', the fit of the last full block, its b and whether its blocks no longer grow
     - 28-bit two's complement as F, 4-bit unsigned, 1 bit
     - not reset
   * - G, the last fit taken since the restart, and whether there is one
     - 28-bit two's complement as F, 1 bit
     - 0
   * - flags of the estimate: H' waiting, young, F gap
     - 1 bit each
     - 0

.. list-table:: Loop filter control, in order of priority
   :header-rows: 1

   * - condition at the edge
     - effect
   * - ``rst_n`` low
     - code, R and F are 0, the lock detector and the rate estimate are cleared
   * - ``restart`` high
     - R and F are 0, the code holds, the lock detector, the rate estimate and the frequency
       detector's qualifier are cleared
   * - ``enable`` low
     - code, R, F and the window sum of the lock detector hold, the rate estimate takes the
       increment of the cycle before if that cycle was enabled
   * - otherwise
     - code, R and F are updated as above, the rate estimate as in `Frequency hold`_

The loop gain per code of phase error is the detector gain Kd times G 2^-kp, where G is the
reciprocal of the signal scale (`Signal scale`_). Kd grows with the amplitude of the equalized signal,
so Kd G is the detector gain at the reference scale whatever the amplitude. Kd G is about 360 per
code in the large build and about 180 in the small build on the flat channel with levels at -96,
-32, 32 and 96. With the nine cycles of loop delay the proportional loop alone is stable
for a gain below 2 sin(pi / 34), about 0.18. The acquisition reset kp = 12 gives 0.088 in the large
build, where the phase margin is about 45 degrees, and 0.044 in the small build. The tracking reset
kp = 11 doubles both. The jitter tone of the requirements is at 1/20,000 of the symbol rate, which
is 0.045 rad per cycle in the large build and 0.023 in the small build, close to or above the
crossover at kp = 12, so the tracking loop must be as fast as its delay allows. In the small build
``make jitter`` and the same runs with ``--channel`` measured SER ratios of 1.09 (flat), 1.03
(optical) and 1.24 (strong postcursor) at kp = 11 on revision 4f7033a. The integral gain Kd 2^-ki is 0.0014 for ki = 18 in both gears,
which puts the integral zero at 0.015 rad per cycle, well below the crossover. Acquisition must reach 150 ppm, which is 1.38 codes per cycle in the large build and 0.69
in the small build, and 2.76 in the 200G build. Each is inside the range of F and the slew limit of
its build.

.. list-table:: Clock loop settings
   :header-rows: 1

   * - port
     - meaning
     - reset
   * - ``cfg_kp_acq``, ``cfg_ki_acq``
     - proportional and integral shifts while ``track`` is low
     - 12, 18
   * - ``cfg_kp_trk``, ``cfg_ki_trk``
     - proportional and integral shifts while ``track`` is high
     - 11, 18
   * - ``cfg_kf_acq``
     - frequency-detector shift while ``track`` is low
     - 0
   * - ``cfg_min_trans``
     - least transition count of a word that updates the loop
     - 8
   * - ``cfg_flock_win``
     - frequency-lock window, 2^(``cfg_flock_win`` + 4) counted cycles
     - 7 (2,048 cycles)
   * - ``cfg_flock_thr``
     - frequency-lock threshold on the drift of the code rate, units of 2^-21 code per cycle squared
     - 256 (large), 128 (small)
   * - ``cfg_hold_shift``
     - span of the measured rate H, 2^(``cfg_hold_shift``) words in two blocks, 5 or less gives 32
     - 12

Signal scale
~~~~~~~~~~~~

The detector sum is the product of slicer errors and decision slopes, so it grows with the
amplitude of the equalized signal, and with it the loop bandwidth. The gains are therefore divided
by the signal scale of the newest table bank. ``s_recip`` is r = 96 x 64 / outer from the table
stage (LSB 1/64, 64 for outer targets at -96 and 96), and the loop applies G = r / 64 as two
power-of-two terms. Let p be the position of the leading one of r (0 to 7) and m the eight bits of r
shifted so that this one is at bit 7, so G = (m / 128) 2^(p-6) and m / 128 lies in [1, 2). m / 128
is taken as the nearest of nine values 2^u (1 + s 2^-k):

.. list-table:: Two-term forms of m / 128
   :header-rows: 1

   * - m
     - value
     - u
     - k
     - s
   * - below 132
     - 1
     - 0
     - none
     - 0
   * - 132 to 139
     - 1 + 1/16
     - 0
     - 4
     - +1
   * - 140 to 151
     - 1 + 1/8
     - 0
     - 3
     - +1
   * - 152 to 175
     - 1 + 1/4
     - 0
     - 2
     - +1
   * - 176 to 207
     - 1 + 1/2
     - 0
     - 1
     - +1
   * - 208 to 231
     - 2 - 1/4
     - 1
     - 3
     - -1
   * - 232 to 243
     - 2 - 1/8
     - 1
     - 4
     - -1
   * - 244 to 251
     - 2 - 1/16
     - 1
     - 5
     - -1
   * - 252 and above
     - 2
     - 1
     - none
     - 0

The bounds are the geometric midpoints, so the folded gain is within 9.1 percent of G, on top of
the table's own error of about 3 percent. With e = 8 - p - u the shifts of the loop filter are

.. code-block:: text

   pa = kp + e      pb = pa + k
   ia = ki + e      ib = ia + k

and s is the sign of the table row, 0 where no second term exists. The two extra bits of X keep e
from going below 0 for r up to 255. r = 0 is read as r = 1. The reference r = 63 gives m = 252, so
G is exactly 1 there.

The four pairs of shifts (both gears), s and the square of r are registered off the loop from
``s_recip`` and the shift settings, and ``track`` picks the gear at the edge as before. A change of
``s_recip`` or of a shift setting presented at edge k acts on the update at edge k + 1. The second
term adds one operand to each of the two sums of the loop filter. A negative term is added as its
complement with a carry into the sum, so both sums stay exact, and the loop delay is unchanged.

The frequency detector multiplies two quantities that each follow the amplitude (`Frequency
detector`_), so D is scaled by G^2 in the same way, from the eight leading bits of r^2 (16 bits, LSB
1/4096) and the same table, with a head of four bits. The frequency-lock threshold is compared with
differences of the code advance, which is a rate and does not depend on the amplitude, so it is not
scaled.

Frequency detector
~~~~~~~~~~~~~~~~~~

In the large build the proportional-integral loop alone pulls in only about 100 to 120 ppm. At 150 ppm
the phase slips by one UI every 46 cycles, and the nine cycles of loop delay turn the response to each
slip by about 70 degrees, so the mean pull on F is weak and can have the wrong sign. A rotational
frequency detector therefore drives F during acquisition. It crosses the TED with the slicer error sum
Q (``s_err_sum``) of the same word, so both inputs carry the same delay and the measurement does not
depend on it:

.. code-block:: text

   C[k] = (TED[k-1] Q[k] - TED[k] Q[k-1]) >>> cfg_kf_acq
   Y    = C << 4
   D[k] = (Y >>> da) + s2 (Y >>> db)

With a phase error tau in UI, TED is about -K sin(2 pi tau) and Q is about q0 - b cos(2 pi tau),
lowest at the right phase. The mean of D then has a magnitude of about K b sin(2 pi dtau) 2^-kf,
where dtau is the phase change per word, and adding D to F as it is moves F towards the line rate. The constant part q0
adds only q0 (TED[k-1] - TED[k]) 2^-kf, whose sum over any run of words telescopes to a term of F
proportional to the latest TED. At the reset shift that term is about 5 percent of the proportional
path in the large build and acts only while ``track`` is low.

Here da = 16 - q - u and db = da + k, with q the leading one of r^2 and u, k and s2 the row of the
two-term table for the eight bits of r^2 below and including that one (`Signal scale`_). At the
reference r = 63, r^2 = 3969 gives the row 2 - 1/16 and D is 0.97 times C.

``s_err_sum`` describes the word that was on ``m_dec`` in the cycle before, which is the word of the
registered TED, so the two need no further alignment. The detector keeps the TED and Q of the
previous word and has three register stages of its own. The first holds the two 18 x 17-bit products
(35 bits), the second holds their difference C (36 bits) shifted right by ``cfg_kf_acq``, and the
third holds D (40 bits). The loop filter adds D to F as an operand of a 46-bit sum ahead of the
saturation to 28 bits. A product counts only when both of its words meet ``cfg_min_trans``, and
this qualifier is the only reset state of the detector. Reset and ``restart`` clear it, so D is 0
in the four updates of F that follow either. The detector's own delay lies outside the phase loop and does not change its
stability.

D is in the units of F. On the flat channel of the large build the cross product averages a few
10^5 per word at 150 ppm, where F must reach 1.38 x 2^24.

D is added only while ``track`` is low, so the detector has no effect on the locked loop. The
detector is four times weaker in the small build, because K and b both scale with ``LANES``.

While the phase slips, the mean of the TED over one UI is not zero on the optical and
strong-postcursor channels, because their pulses are not symmetric. With rho at 0 it is about
+0.5 per lane on the optical channel and +0.9 on the strong-postcursor channel, which pushes F
upwards whatever the sign of the offset. The integral path therefore runs F away from the line rate
at +150 ppm, and the detector, whose mean there is about 1/7 of its flat-channel value, must be
strong enough to win. The reset shift of 0 with ki = 18 in acquisition pulls in all three channels
at ±150 ppm in both builds. The slowest case is the large build on the strong-postcursor channel
at +150 ppm, which took about 6,750 cycles from the start of frequency acquisition to frequency lock
at 18.5 dB, against the timeout of 12,000 cycles then in force. That figure was measured with an
earlier lock rule on 512-cycle windows of F and has not been measured with the present rule
(`Frequency lock`_), which needs about two windows of 2,048 cycles more. The constant part of the TED telescopes in D, so the
detector itself has no such bias.

Frequency lock
~~~~~~~~~~~~~~

The frequency-lock detector measures the rate of the recovered clock itself. Over a window of
2^(``cfg_flock_win`` + 4) counted cycles it sums the signed code step of every counted cycle, which
gives the advance A of the code over the window. A cycle is counted when ``enable`` is high and its
word meets ``cfg_min_trans`` (the qualifier g of the loop filter). At the end of every window A is
compared with the advance of the window before (0 for the first window after a restart or a reset).
With W the window length in counted cycles, a window is quiet when

.. code-block:: text

   |A[k] - A[k-1]| x 2^21 < cfg_flock_thr x W^2

``m_freq_lock`` rises at the end of a quiet window that follows another quiet window, and falls at
the end of a window that is not quiet. When cycle k is the last cycle of a window, ``m_freq_lock``
changes at edge k + 2. Only the window sum waits for counted cycles. The difference, the compare
and the flag of a window that has ended go on in any cycle. The code step is registered before it
is added, because it ends the phase path of the loop, so the step of cycle k joins the sum at edge
k + 1, where the difference of a window ending in cycle k is formed from the sum and that step.

.. list-table:: Frequency-lock registers
   :header-rows: 1

   * - register
     - format
     - reset
   * - window count
     - 19-bit unsigned
     - 0
   * - advance of the open window
     - 23-bit two's complement, codes (24-bit in the 200G build)
     - 0
   * - code step of the cycle before
     - 4-bit two's complement, codes (5-bit in the 200G build)
     - not reset
   * - counted and window-end flags of the cycle before
     - 1 bit each
     - 0
   * - advance of the window before
     - 23-bit two's complement, codes (24-bit in the 200G build)
     - 0
   * - difference of the two advances
     - 24-bit two's complement, codes (25-bit in the 200G build)
     - not reset
   * - limit, ``cfg_flock_thr`` x W^2
     - 54-bit unsigned, registered from the settings in every cycle
     - not reset
   * - quiet flag of the last window, ``m_freq_lock``
     - 1 bit each
     - 0

The advance is the sum of F and of the proportional path, so it is the rate that must match the
line rate, and the sum takes the step (4 bits, 5 in the 200G build) instead of the 28-bit F. A loop
that still slips while the frequency detector pulls F slowly has a code rate that drifts at some
rate r (code per cycle squared), and two successive advances then differ by r W^2. The threshold is therefore scaled by
W^2 and is a limit on r itself. A window is quiet only while r < ``cfg_flock_thr`` x 2^-21 code per
cycle squared. The reset threshold is 128 x ``LANES`` / 72, which is 128 in the small build and 256
in the large build. A threshold of 128 allows 2^-14 code per cycle squared. Over 512-cycle windows
that is a difference of 1/32 code per cycle between window means, and over the reset window of
2,048 cycles it is a difference of 256 codes between advances (1/8 code per cycle). The unit
testbench shows the false lock that this rejects. It holds the detector sum constant in acquisition,
so F and the code rate ramp steadily, and ``m_freq_lock`` must stay low at 2.25 times the limit and
rise within four windows at 0.56 times it.

The window is long because the clock wanders during acquisition. With the jitter tone of the
requirements on the strong-postcursor channel, the sequence detector off and PRBS7 (the scenario of
``random_long_04``, small build, ``arx_sim --loop-trace`` on revision d45b5f9), the phase moves by
up to two UI over a few thousand cycles while F swings by about 0.15 code per cycle around the line
rate at periods of 1,000 to 9,000 cycles. The differences of successive advances, over windows that
start at least 4,096 counted cycles into frequency acquisition, are given below. Their spread grows
far more slowly than W^2, so a longer window gains margin.

.. list-table:: Differences of successive advances in the jitter-tone scenario
   :header-rows: 1

   * - window, cycles
     - limit at the reset threshold, codes
     - rms difference, codes
     - largest difference, codes
     - quiet windows
   * - 512
     - 16
     - 55
     - 102
     - 22 percent
   * - 1,024
     - 64
     - 58
     - 183
     - 82 percent
   * - 2,048
     - 256
     - 74
     - 158
     - 100 percent

The threshold follows ``LANES`` because the code rate does. A frequency offset of 150 ppm is 0.691
code per cycle in the small build and 1.382 in the large build, and the wander of the clock in
acquisition grows in the same way. In the large build on the strong-postcursor channel under the
tone, with PRBS15 and the sequence detector on, F moves between about 0.95 and 1.70 code per cycle
while the phase wanders by several UI, and window means lie up to 0.3 code per cycle from the line
rate. Both terms of F take part. Over 512 cycles the integral path and the frequency detector each
move F by up to about 0.3 code per cycle, and the detector's part is mostly noise: the constant part
of Q telescopes, but the cross terms of the TED with the fluctuation of Q do not. Successive advances
there differ by about 290 codes rms and by up to about 800, so a limit of 256 codes passes only
about half of the windows and two quiet windows in a row often fail to come within the timeout,
while a limit of 512 passes nearly all of them. The build document (Cold start to data valid) gives
the cold starts at both thresholds.

A ramp of F that the frequency detector drives while the loop slips is four times as steep in the
large build, because K and b both follow ``LANES``, so it still exceeds the doubled threshold by
twice the factor that it exceeds the threshold of the small build.

The window must also stay short enough for the timeout. The flag rises at the end of the third
window that starts with F settled, and at the end of the third window of the stage (6,144 counted
cycles) at the earliest. On the strong-postcursor channel at +150 ppm under the tone F takes about
6,000 to 8,000 cycles to settle, because the bias of the TED on that channel opposes the frequency
detector (``flock_tone_postcursor_plus_det_off``, small build, ``arx_sim --loop-trace`` on
revision eb1a416). The frequency-acquisition timeout (``cfg_timeout_facq``) is therefore 16,384
cycles. It holds seven windows and their flags, so F may take up to 8,192 cycles to settle. Windows
of 4,096 cycles would raise the flag only after about 20,000 cycles there.

The jitter tone itself barely shows. A window holds 7.4 periods of the tone in the small build and
14.7 in the large build, and the tone moves the phase by at most 0.1 UI (6.4 codes) at each window
end, so it adds at most 26 codes to a difference.

The cold starts of ``make test`` under the tone (the ``flock_tone_*`` cases, 0.2 UIpp at 1/20,000
of the symbol rate, ±150 ppm, the sequence detector enabled and disabled) reached data valid with
one frequency acquisition each on revision 69f6fb7. Frequency acquisition is counted from the entry
of the stage to the entry of phase lock.

.. list-table:: Cold starts under the jitter tone
   :header-rows: 1

   * - build
     - channel
     - frequency acquisition, cycles
     - data valid, cycles
   * - small
     - flat
     - 6,147
     - 21,365 to 22,901
   * - small
     - optical
     - 8,195
     - 23,925 to 25,461
   * - small
     - strong postcursor
     - 4,099 to 12,306
     - 20,341 to 34,022
   * - large
     - flat
     - 6,147
     - 21,365
   * - large
     - optical
     - 6,147 to 8,195
     - 22,389 to 24,437
   * - large
     - strong postcursor
     - 8,195 to 12,291
     - 23,413 to 27,509

The link of ``random_long_04`` (``flock_tone_postcursor_prbs7``) took 8,195 cycles of frequency
acquisition in the small build and 6,147 in the large build. The small-build run at 34,022 cycles
includes a timeout of ADC calibration, which happens before frequency acquisition.

A word with too few transitions leaves F still, so it is evidence neither for nor against lock. A
run of such words therefore freezes the window and leaves ``m_freq_lock`` as it was, and a window
completes only with 2^(``cfg_flock_win`` + 4) words that updated the loop. Note that a change of
``cfg_flock_win`` while ``enable`` is high gives one window with a meaningless advance.

The qualifier is also driven on ``m_ted_update`` beside ``m_ted``, for the sequencer's phase-lock
test. It is combinational from ``s_trans`` and ``cfg_min_trans``.

Frequency hold
~~~~~~~~~~~~~~

A word without a detector update advances the phase by H, the rate of the recovered clock measured
over the words before it. F is not a good measure of that rate. The integral path carries the
low-frequency part of the detector noise, so F wanders around the line rate by several thousandths of
a code per cycle over tens of words, and after a short adaptation stage F is still far from the
line rate while the proportional path carries the difference. This is largest in the 200G build,
whose tracking integral shift is 21. A run of words without updates moves
the phase by the error of the hold times the length of the run, so a 60,000-cycle run needs an error
below about 2·10^-4 code per cycle.

H is therefore measured on the phase itself. Every enabled cycle adds its phase increment
I = A - R to the estimate one cycle later. The words are counted in
blocks of 2^b. For the block being filled the estimate keeps its rise E, the sum of the increments,
and its phase sum Z, the sum over its words of the rise before that word, in units of 2^-16 code.
When a block is full and a full block precedes it, H is the slope of the phase over the two blocks:

.. code-block:: text

   E  = E + I,  Z = Z + (E >>> 8),  k = k + 1      every word taken
   block full when k = 2^b - 1 at a word taken, with E' and Z' its values after that word
   H' = sat_28((E0 >>> b) + ((Z' - Z0) >>> (2b - 8)))    if a full block precedes
   E0' = E0 + E',  Z0' = Z0 + Z' + ((E0 >>> 8) << b),  b' = b + 1
                                                    if a full block precedes and b + 1 < cfg_hold_shift
   E0' = E',  Z0' = Z'                              otherwise
   E' = 0, Z' = 0, k' = 0                           at every full block

H' is registered with its b at the edge of the full block. At the next edge, enabled or not, it
becomes H unless one of the rules of `Restarts in tracking`_ holds it back.

The first term is the mean increment of the older block, and the second corrects it by the
difference of the mean phase of the two blocks, so the weight of each increment rises linearly to the
middle of the two blocks and falls to zero at both ends. The loop's phase error at the ends
therefore enters H divided by the 1.5th power of the span rather than by the span. In the
growth rule the merged block takes the older block's rise into the phase sum of the newer one. From a
restart the blocks start at 16 words and double at every full block until the two blocks span
2^``cfg_hold_shift`` words (4,096 at reset), so H always uses every word since the restart until then,
and a block of that size moves it on every 2^(``cfg_hold_shift`` - 1) words. A setting of 5 or less
keeps the 16-word blocks. A change of ``cfg_hold_shift`` above the span lets the blocks grow on, and
one below it takes effect at the next restart. After a reset, a ``restart`` pulse or a restart in
acquisition, H is valid from the cycle after the end of the second block. A word without an update
is advanced by F while H is not valid.

The estimate runs through acquisition and tracking. While ``track`` is low, every lock window that is
not quiet (`Frequency lock`_) clears the estimate at the edge that updates the quiet flag. The
increment of the cycle before that edge is dropped with it, and the estimate starts again with the
next enabled cycle. The pull-in of acquisition is therefore never in H, and at the rise of
``track``, two quiet windows after the last restart, H already spans at least two lock windows of
words that the frequency detector has settled. Words held by H add H to the phase, so a run or a
saturation burst leaves H where it was.

The estimate drives the phase only while ``track`` is high and only on words without an update, so
acquisition, the frequency detector and jitter tracking are unchanged. A run leaves F as it is, and
the loop resumes with the F it had before the run.

Restarts in tracking
^^^^^^^^^^^^^^^^^^^^

The rate of the loop can also change while ``track`` is high. Adaptation moves the sampling point on
the optical and strong-postcursor channels, and it can pull a loop that has locked at a steady wrong
rate (known issues) to the line rate, often in the last few hundred cycles of the adaptation stage.
A phase move of x codes inside the two blocks shifts H by up to x / 2^b, and a change of rate stays
in H until it has left both blocks. Two checks therefore restart the estimate in tracking, and a
restart in tracking makes the estimate young. The estimate keeps G, the last fit taken since its
restart, beside H:

.. code-block:: text

   settled  b >= 9, or the blocks no longer grow (b + 1 >= cfg_hold_shift)
   taken    H' becomes G one cycle after its block end unless a restart comes at that edge,
            and it becomes H as well unless the estimate is young and H' is not settled
   step     restart instead, if track is high, a G was taken since the last restart, H' is
            settled and |H' - G| >= 2^(27 - b) (8 codes of phase over a block, 2^-24 code
            per cycle)
   gap      restart at the second edge after a cycle in which track is high, H is valid and
            |F - H| >= (LANES / 72) x 2^22 (1/4 code per cycle at 72 lanes), if track is
            still high in the cycle before that edge
   young    set by either restart, cleared when a settled H' becomes H, or by a restart in
            acquisition, a restart pulse or reset
   H        kept with its valid flag at a step restart, cleared at a gap restart

A failing fit never drives the phase, because the step check acts as the fit is taken. The gap
check is registered off the loop, so a held word can still take H in the two cycles before its
restart. Both restarts clear the blocks as in acquisition, the registered gap and the waiting fit
included, so one gap restarts the estimate once. A step comes from a phase move inside the
new fit, so the H from before it still holds the words of a run. A gap shows that H is the rate
from before a pull-in, so held words take F until a settled fit becomes H. ``m_hold_ready`` is low
while the estimate is young, and the sequencer does not leave FFE adaptation while it is low
(`Sequencer`_). Data valid therefore comes at least 1,024 words after the last restart in
tracking. The constants are ``ARX_CDR_RATE_STEP_LOG`` (3), ``ARX_CDR_RATE_CHECK_LOG`` (9) and
``ARX_CDR_RATE_GAP_LOG`` (2).

The step limit is a phase budget. A move that passes two checks shifts H by less than 16 / 2^b
code per cycle, which is 0.05 UI over a run of 400 words at the reset span. A fit over blocks of
fewer than 512 words is not checked, and after a restart in tracking it does not become H, because
such fits follow the jitter tone of the requirements. In the ``jitter_*`` and ``flock_tone_*`` cases
of the small build, successive fits over blocks of 512 words or more differ by at most 2.9 codes
from 6,000 cycles before data valid on. Earlier in adaptation the moves of the sampling point on the optical and strong-postcursor
channels give steps of 9 to 660 codes, and each restarts the estimate. In some starts on the
strong-postcursor channel the sampling point moves by about 0.6 UI in the 300 cycles before data
valid and by smaller amounts later, which gives steps of 9 to 40 codes at the block ends of the
first 5,000 cycles of data valid. These restart the estimate too, and the H from before each
restart holds the words of a run that comes before the next settled fit. F would not do there,
because in the 200G build it stays up to 0.029 code per cycle from the line rate in data valid
(0.18 UI over 400 words).

The gap check finds a pull-in at once, where the step check would see it only at the next block
end, up to 2^(``cfg_hold_shift`` - 1) words later. A loop locked at a steady wrong rate turns at
about twice the frequency offset, 1.38 code per cycle at 150 ppm in the small build, while under the
jitter tone F stays within 0.06 code per cycle of the line rate in the small build. Both scale with
``LANES``.

The sequencer waits because neither F nor a short fit is a good hold right after a pull-in. F
settles to the line rate with a time constant of about 100 cycles, and 320 cycles after a pull-in
that ends at the exit of adaptation it is still up to 0.026 code per cycle off in the large build
(0.16 UI over 400 words). A fit over the few hundred words since the pull-in depends on where the
last restart falls and can take in the tail of the pull-in. With the wait, data valid comes up to
1,800 cycles later in the starts below that are pulled in late in adaptation, and it is unchanged
in every start without a restart in tracking late in adaptation. Note that an estimate that keeps
restarting holds the stage until ``cfg_timeout_adapt``, as any exit condition does.

The table gives the drift of the sampling phase over a single-level run of 400 words, with the
``arx_sim`` options ``--channel postcursor --snr 28 --analog-gain 0.6875 --adc-offset 6 --adc-gain
0.04 --adc-skew 0.05 --sigdet-min 8 --cal-min 0 --stage-min 8192,8 --lock-window 7 --cal-samples
C --pattern prbs31 --idle-pattern +N,400,3`` (C is 256 in the small build, 512 in the large build
and 1,024 in the 200G build) and every other register at reset. Most of the +150 ppm starts of the
small and large builds lock at the wrong rate before adaptation pulls them in.

.. list-table:: Drift over a 400-word run after data valid
   :header-rows: 1

   * - build
     - offset
     - seeds
     - run starts, cycles after data valid
     - largest drift, UI
   * - small
     - +150 ppm
     - 1 to 36
     - 320
     - 0.024
   * - small
     - +150 and -150 ppm
     - 1 to 12
     - 320 and 2,500
     - 0.024
   * - large
     - +150 and -150 ppm
     - 1 to 12
     - 320 and 2,500
     - 0.032
   * - 200G
     - +150 and -150 ppm
     - 1 to 12
     - 320 and 2,500
     - 0.030

A burst of 50 saturated words 3,500 cycles after data valid (``--sat-burst +3500,50`` in place of
the run) gives no wrong word outside b - 2 .. e + 3 in the twelve +150 ppm starts of each build.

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
     - ``cal_done`` is high, ``restart`` is low and the stage has lasted ``cfg_cal_min`` cycles
     - ``cfg_timeout_cal``
     - ``en_cal``
   * - frequency acquisition
     - 2
     - ``freq_lock`` is high
     - ``cfg_timeout_facq``
     - ``en_cdr``
   * - phase lock
     - 3
     - a lock-monitor window ends steady (every word updated the clock loop and the mean timing-detector
       sum is inside the applied ``cfg_ted_thr``)
     - ``cfg_timeout_plock``
     - ``cdr_track``, ``en_skew``
   * - FFE adaptation
     - 4
     - the stage has lasted ``cfg_adapt_min`` cycles, the blind phase of adaptation has ended
       (``adapt_blind`` low), the clock loop's rate estimate is not young (``hold_ready`` high) and
       the latest lock-monitor window of the stage ended with a mean error below the applied
       ``cfg_lock_thr``
     - ``cfg_timeout_adapt``
     - ``en_adapt``
   * - detector enable
     - 5
     - the stage has lasted ``cfg_det_min`` cycles
     - ``cfg_timeout_det``
     - ``en_det``, ``adapt_track``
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

In the cycle of a restart, ``cal_done`` still holds the result of the calibration before, because
the restart clears it only at the edge that ends that cycle. The exit of ADC calibration therefore
needs ``restart`` low, so calibration is never left in the cycle of a restart and, entered by a
restart, lasts at least two cycles unless it times out again or the signal is lost. The restart
clears ``freq_lock`` at the same edge, and the clock loop counts no lock window while ``en_cdr`` is
low, so ``freq_lock`` is low when frequency acquisition begins after a timeout. The exits of phase
lock and adaptation are judged from lock-monitor windows, which every stage change clears at its own
edge, so no result of an earlier stage reaches them. On the way back from signal detect ``cal_done``
is already low, because ``en_cal`` is low there for at least one cycle.

``cal_done`` comes from interleave calibration (see `Interleave calibration`_). The adaptation
stage is never left during the blind phase of adaptation, whatever ``cfg_adapt_min`` is. In a blind
window every sample pulls rho by the correlation of neighbouring outputs, and in a window that takes
part of a single-level run and part of traffic the run pulls rho in one direction in every sample,
which leaves symbol errors after the run. In the same way the stage is never left while
``hold_ready`` from the clock loop is low (`Restarts in tracking`_), so a single-level run at the
start of data valid is held by a rate measured after the last change of the loop's rate. With the
reset settings ``cfg_adapt_min`` alone keeps the stage open past the
blind phase, so that the taps and targets adapt before the error level is judged. ``adapt_track`` selects the tracking
gear of adaptation from the detector stage on, and ``en_skew`` starts skew calibration at phase
lock.

Lock monitor
~~~~~~~~~~~~

The lock monitor adds ``err_sum`` (the sum of abs(e) over one word) over windows of
2^``cfg_lock_win`` cycles. Every stage change starts a new window, so a window never spans two
stages. Its three thresholds are relative to the signal scale o of a table bank, half the span of its
outer targets (`Signal scale of a bank`_), so one set of settings serves every channel and analog
gain. Every word is judged at the scale of the bank named by its own version, and a window is compared
with the sum of the thresholds of the words it holds. A window that spans a gain write or a background
gain step therefore judges the words of each gain by the thresholds of that gain.

The thresholds of a word are registered in the cycle before its sums reach the monitor:

.. code-block:: text

   L = (cfg_lock_thr   x o) >> 7
   U = (cfg_unlock_thr x o) >> 7
   P = (cfg_ted_thr    x o) >> 7

Here o is the scale of the bank that ``version_next`` names, taken from ``outer``, which carries the
scales of both banks. At the top ``version_next`` is the slicer's ``m_version``, ``err_sum`` is the
slicer's ``m_err_sum`` and ``ted`` is the clock loop's ``m_ted``. The slicer registers the word
statistics one edge after the version, and the timing detector registers its sum at the same edge
(`Timing detector`_), so the timing of a word whose ``m_version`` is presented in cycle c is as below.

.. list-table:: Lock-monitor timing of one word, ``m_version`` presented in cycle c
   :header-rows: 1
   :widths: 20 80

   * - cycle or edge
     - action
   * - cycle c
     - ``version_next`` names the bank of the word, and the threshold inputs carry the settings in
       force after edge c
   * - edge c
     - L, U and P of the word are registered
   * - cycle c + 1
     - ``err_sum`` and ``ted`` of the word are on the inputs
   * - edge c + 1
     - ``err_sum``, ``ted``, L, U and P of the word are added to the window

The detector sum of a word also holds lane ``LANES`` - 1 of the word before, and it is judged at the
scale of the word whose other lanes it covers. At the top, the three threshold inputs carry the
register file's next values, so a committed threshold is registered at the commit edge with the rest
of the sequencer set and applies to every word that reaches the monitor after that edge. The words
of the same window before it keep the thresholds they were registered with. At a scale of 96 the
resets (256, 320 and 43) apply as 192, 240 and 32.

With S the window sum of ``err_sum``, T the signed window sum of ``ted``, w the value of
``cfg_lock_win``, and Lw, Uw and Pw the window sums of L, U and P over the same words, the window is
compared without a divide. S << 4 is the window sum in units of 1/16 LSB.

.. code-block:: text

   lock found   when (S << 4) <  Lw x LANES
   lock lost    when (S << 4) >= Uw x LANES
   steady       when every word had ted_update, and 2^w - Pw x LANES <= (T << 4) < Pw x LANES

A window of 2^w words at a constant scale and constant settings has Lw = 2^w x L, and the test gives
the same result as the window mean per lane m = (S << 4) >> w compared with L x ``LANES``. Because
L x ``LANES`` is an integer, m < L x ``LANES`` holds exactly when (S << 4) < 2^w x L x ``LANES``. The
same holds for U and for the upper bound of the detector. The term 2^w of the lower bound makes it
the test t > -P x ``LANES`` of the detector mean t = (T << 4) >>> w, which is rounded toward minus
infinity. A commit of ``cfg_lock_win`` during a window ends the window at the first cycle in which
the low w bits of the window timer, with w of the new setting, are all ones. That window is judged by
the thresholds of the words it holds and with w of the new setting. ``LANES`` is a parameter of
arx_seq, so every product with it is a constant multiply.

.. list-table:: Lock-monitor sums
   :header-rows: 1

   * - register
     - contents
     - width
   * - ``window_acc_reg``, ``window_sum_reg``
     - S in progress and of the last window
     - 31 bits
   * - ``ted_acc_reg``, ``ted_sum_reg``
     - T in progress and of the last window
     - 33 bits, signed
   * - ``lock_thr_acc_reg``, ``lock_thr_sum_reg``
     - Lw in progress and of the last window
     - 33 bits
   * - ``unlock_thr_acc_reg``, ``unlock_thr_sum_reg``
     - Uw in progress and of the last window
     - 33 bits
   * - ``ted_thr_acc_reg``, ``ted_thr_sum_reg``
     - Pw in progress and of the last window
     - 33 bits

A window holds at most 2^15 words, so none of the sums can overflow. The error compare is 43 bits
wide (Lw x ``LANES`` for ``LANES`` below 1,024) and the detector compare 44 bits, signed.

The result of a window (lock found, lock lost, steady) holds until the next window ends or the stage
changes, and a stage change clears it. When cycle k is the last cycle of a window, its result can move
the stage at edge k + 2, so phase lock lasts at least 2^``cfg_lock_win`` + 2 cycles.

In phase lock a steady window moves the link to FFE adaptation. Before adaptation the error level says
little about phase, because an unequalized optical or strong-postcursor channel keeps the mean abs(e)
far above any usable threshold. Once the loop holds phase, the integral path drives the mean detector
output to zero on every channel, and a loop that still slips or pulls shows a mean of one sign. A word
that fails ``cfg_min_trans`` gives no evidence, so it spoils its window. The reset threshold applies
as 32 at a scale of 96, 2 per lane, which on the flat channel is about 0.8 code (1/80 UI) of mean
phase error, well above the
residual of the jitter tone of the requirements over a 512-cycle window. On the three channels the
large and small builds passed phase lock within about 500 cycles of frequency lock with the reset
settings (``arx_sim --trace``, 18.5 dB, ±150 ppm). On the strong-postcursor channel rho is still at
its reset value of 0 in both stages.

In adaptation the stage ends when ``cfg_adapt_min`` has passed, the blind phase of adaptation has
ended and the latest window of the stage had the lock found, so the link reaches data valid only with an open eye. In data valid a window with the
lock lost is a lock loss: the link returns to frequency acquisition, ``lock_loss`` is high
for one cycle, ``relock_count`` counts up and ``link_up`` falls at the same edge. There is no restart
pulse, so the adapted state is kept. If ``freq_lock`` is still high the link passes straight on to
phase lock.

Only a window in which every word had ``ted_update`` high can lose the lock:

.. code-block:: text

   lock lost    when (S << 4) >= Uw x LANES and every word had ted_update

The clock loop lowers ``ted_update`` for a word with too few transitions and for an overloaded word
(`Loop filter`_), and the error sum of such a word says nothing about the lock. In a single-level run
every lane of a word has about the same error, the distance of the run's equalized value from its
expected value, and on a channel that clips the run that distance alone can exceed the threshold. In
``cal_hold_outer`` (large build, strong-postcursor channel, every ingress sample of the outer-level
run saturated) the clipped samples equalize to about 121 LSB against an expected value of 136 LSB
(T[3] of 88 and rho of 70), and ``err_sum`` is 2,132 in every word of the run, 14.8 LSB per lane
against the applied lock-loss threshold of 13.6 LSB (217 at a scale of 87), while the traffic before
it gave about 4 LSB (``arx_sim --loop-trace``, revision 8763e49). The first full window of the run
therefore ended as a lock loss, although the clock loop held the phase to within 0.01 UI. A window
spoiled in this way keeps the stage and the windows after the run judge the lock again, so a run or
burst leaves the link in data valid as the clock loop leaves its phase. In that trace ``ted_update``
is low from one cycle before the first error sum of the run until one cycle after the last, because
the words on either side of an overloaded word count as overloaded. The lock found of adaptation and
the steady window of phase lock are unchanged.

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
   * - ``en_cal``, ``en_cdr``, ``cdr_track``, ``en_skew``, ``en_adapt``, ``adapt_track``,
       ``en_det``, ``link_up``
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
detect and calibration, 20,384 for frequency acquisition and phase lock together, 28,000 for FFE
adaptation and 2,000 for the detector stage, 56,384 in all. The lock thresholds come from the mean abs(e) of a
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
     - least calibration time
     - 256
   * - ``cfg_adapt_min``
     - least adaptation time, the stage lasting at least the blind phase of adaptation
     - 12,288
   * - ``cfg_det_min``
     - detector pipeline fill
     - 64
   * - ``cfg_timeout_cal``
     - calibration timeout
     - 6,000
   * - ``cfg_timeout_facq``
     - frequency acquisition timeout
     - 16,384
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
   * - ``cfg_ted_thr``
     - phase-lock limit of the mean timing-detector sum per lane, 1/16 of its unit
     - 32 (2 per lane)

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
   h       = (g r) >> 6                                         (12 bits)
   t(w)    = sat_16((S(w) h) >>> s)
   c[i][j] = sat_8((t(w) (T[j] - T[i])) >>> 8)                  (i, j = 0 .. 3)
   y'[n]   = sat_10(y[n] + c[d[n-1]][d[n+1]])                   if x[n-4] is not saturated
   y'[n]   = y[n]                                               if x[n-4] is saturated

g is the 10-bit unsigned ``cfg_gain``, s the 5-bit ``cfg_shift`` and r the reciprocal of the signal
scale of the word's own bank (``recip``, LSB 1/64, 63 at outer targets of -96 and 96). TED grows with
the amplitude of the equalized signal and the slopes T[j] - T[i] grow with it again, so without r the
correction would grow with the square of the amplitude. With r it grows as the signal does, and t is
a sampling error in UI whatever the amplitude. d[-1] is lane ``LANES`` - 1 of
word w - 1 and d[``LANES``] is lane 0 of word w + 1. With ``enable`` low, y' = y. A positive TED
means early sampling, and the slope of the equalized signal at lane n is about T[d[n+1]] - T[d[n-1]]
per UI, so the correction adds a positive multiple of TED times that slope. t is the estimated
sampling error in units of about 1/256 UI.

x[n-4] is the ingress sample at the main tap of lane n, because the equalizer's tap 4 multiplies
sample n - 4. It is ingress lane n - 4 of word w, and for n < 4 it is lane ``LANES`` + n - 4 of word
w - 1. It is saturated when its ``m_sat`` flag of the ingress is set, that is when the ADC sample
was at a rail or the ingress clamped it. A clipped sample does not move with the sampling instant,
so the slope of the targets says nothing about its error, and its lane is passed on uncorrected.
Only the main-tap sample is looked at. On the strong-postcursor channel the ADC clips about
13 percent of the samples at the harness's analog gain. A clipped top-level symbol after a top-level
symbol equalizes to 106 or 107 LSB where the target is 127 and the threshold 99.5, and a correction
of the size that the jitter tone calls for pushed such lanes below the threshold
(``jitter_postcursor`` in the large build, revision 0e2a630).

The final decisions come from a second slicer that takes y' and the same table stage. The first
slicer keeps feeding the clock loop, so the loop never sees its own correction.

arx_retime samples y and the version of word w at edge f. The decisions of the same word arrive two
cycles later (edge f + 2), and TED(w) one cycle after that (edge f + 3). The ingress flags
(``s_sat``, one per ingress lane) of word w arrive ``SAT_LATENCY`` cycles before its y (edge
f - ``SAT_LATENCY``), 2 at the top for the equalizer. y' of word w is in the output register after
edge f + 7. The valid flag and the version travel with the samples.

The reset values are g = round(133 x 144 / ``LANES``), limited to 1023 for reduced sizes below 19
lanes, and s = 15, from a detector gain of about
21,000 per UI per word in the large build on the flat channel (about 330 per code). The gain resets
to 266 in the small build, 133 in the large build and 67 in the 200G build, where 66.5 rounds up.

Word w uses the targets T of the bank named by its own version, and ``enable`` and ``cfg_shift``,
all as presented at edge f + 4, the edge that samples TED(w + 1). The scaled gain h of each bank is
registered at every edge from ``cfg_gain`` and that bank's r, and word w takes the h of its own bank
as registered at edge f + 3. A change of ``enable`` or ``cfg_shift`` presented at edge k therefore
applies first to the word sampled at edge k - 4, a change of ``cfg_gain`` to the word sampled at edge
k - 3, and every word sees one set of settings. The targets of a bank and its r are stable while
words of its version are in flight, so the word gets the targets and the scale committed with its
version.

The unit has four arithmetic stages behind the input delay lines. The rows below are for word w.

.. list-table:: Timing correction registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - y delay line
     - edges f to f + 6
     - y (``LANES`` x 10 bits) and its version, seven words deep
   * - decision delay line
     - edges f + 2 to f + 6
     - d (``LANES`` x 2 bits), five words deep, and lane ``LANES`` - 1 of word w - 1 at edge f + 6
   * - flag delay line
     - edges f - ``SAT_LATENCY`` to f + 6
     - the ingress flags and the signs of their samples (2 x ``LANES`` bits), ``SAT_LATENCY`` + 7
       words deep, and the last four of each of word w - 1 at edge f + 6
   * - TED and pair sum
     - edge f + 3
     - TED(w), and TED(w - 1) + TED(w) (19 bits)
   * - scaled gains
     - every edge
     - h of both banks (2 x 12 bits)
   * - products
     - edge f + 4
     - (TED(w - 1) + TED(w)) h (31 bits) and TED(w + 1) h (30 bits), copies of the settings
   * - estimate
     - edge f + 5
     - t(w) (16 bits), slopes T[j] - T[i] for i different from j (12 x 11 bits)
   * - correction table
     - edge f + 6
     - c (16 x 8 bits)
   * - output
     - edge f + 7
     - ``m_data``, ``m_valid``, ``m_version``, and ``m_sat_high`` and ``m_sat_low``, the clip flags
       of each lane's main-tap sample for the detector

S(w) is never registered. TED(w + 1) arrives at the edge that needs S(w) h, so S(w) h is formed as
the sum of two products, which is exact because both are. The product stage picks h by the word's
version ahead of its two multiplies. The estimate stage holds that 32-bit add,
the shift by s and the clamp. The table stage holds twelve 16 x 11-bit multiplies and their clamps,
and the four diagonal entries are constant 0. The output stage holds, per lane, a 16:1 select of the
table by (d[n-1], d[n+1]), an 11-bit add and the clamp. With ``enable`` low the select result is
bypassed, so ``m_data`` is y delayed by eight edges. A lane whose main-tap flag is set is bypassed in
the same way. The flag and ``enable`` are both registers, so the bypass adds an AND of two registers
to the select and nothing to the path through the add. ``make synth-unit UNIT=arx_retime
UNIT_LANES=8`` gives the output registers a worst setup slack of 1,690.8 ps with the flags (revision
627acc3) against 1,641.7 ps without them (revision 0dc803e), and 21,975 cells against 21,922. The
unit's worst path, from ``s_ted`` into the product register, which the flags do not reach, moved from
887.8 ps to 854.2 ps with the new mapping.

Only the eight valid flags are reset, to 0. The delay lines, including the version bits, the
arithmetic stages and ``m_data`` load in every cycle, in reset too. The data of word w depend only on
inputs presented at edges f - ``SAT_LATENCY`` - 1 to f + 4, so a word that leaves with ``m_valid``
high never depends on state from before a reset.

Seven-weight slope
~~~~~~~~~~~~~~~~~~

With the two-neighbour slope the 200G build misses its jitter target on the optical and
strong-postcursor channels in the float model, while the model's correction with slopes at offsets
-3 to +3 meets it (float model, Loop-gain study). arx_top therefore sets ``SLOPE_REACH`` to 3 from
288 lanes, and the slope of lane n is formed from the decisions of lanes n - 3 to n + 3 with seven
programmed weights w[k]. At ``SLOPE_REACH`` = 1, the default and the setting of the small and large
builds, the unit is the one described above and ``cfg_weight`` is not used.

.. code-block:: text

   p[k]    = t(w) w[k]                                         (24 bits, exact, k = -3 .. 3)
   e[k][j] = sat_10((p[k] T[j] + 2^11) >>> 12)                 (1/4 LSB, j = 0 .. 3)
   S[n]    = 4 y[n] + e[-3][d[n-3]] + ... + e[3][d[n+3]] + 2    (14 bits, exact)
   y'[n]   = sat_10(S[n] >>> 2)                                if x[n-4] is not saturated
   y'[n]   = y[n]                                              if x[n-4] is saturated

w[k] is 8-bit two's complement with LSB 1/64, taken from bits 8(k + 3) to 8(k + 3) + 7 of
``cfg_weight``, so w[-3] is the lowest byte. T are the targets of the word's own bank. For n + k < 0,
d[n+k] is lane ``LANES`` + n + k of word w - 1, and for n + k >= ``LANES`` it is lane n + k - ``LANES``
of word w + 1. With ``enable`` low, y' = y, as in the other builds.

The weights w[-1] = -64 and w[1] = 64, with the others 0, give the two-neighbour slope at the scale
of the other builds, since e[1][j] is then t T[j] / 256 LSB. The result is not the same bit for bit,
because every entry is rounded to a quarter LSB and clamped on its own, and S is rounded to the
nearest LSB, where the other builds truncate c.

The weights are taken, like ``cfg_shift``, as presented at edge f + 4, and the targets at the same
edge as in the other builds, so every word sees one set of weights. Both are copied forward to the
stage that uses them. The product of t and the weights has a stage of its own, because the two
multiplies in series do not fit one cycle, so y' of word w is in the output register after edge
f + 8, one edge later than in the other builds. ``m_valid``, ``m_version``, ``m_sat_high`` and
``m_sat_low`` are delayed by the same edge. The rows below replace those of the same name in the
table above. The other rows are unchanged, and the slope register is not built.

.. list-table:: Timing correction registers with the seven-weight slope
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - y delay line
     - edges f to f + 7
     - y and its version, eight words deep
   * - decision delay line
     - edges f + 2 to f + 7
     - d, six words deep, and lanes ``LANES`` - 3 to ``LANES`` - 1 of word w - 1 at edge f + 7
   * - flag delay line
     - edges f - ``SAT_LATENCY`` to f + 7
     - the ingress flags and their signs, ``SAT_LATENCY`` + 8 words deep, and the last four of each
       of word w - 1 at edge f + 7
   * - weights
     - edges f + 4 and f + 5
     - w[-3] to w[3] (56 bits), with the targets of the word's bank copied at f + 5 and f + 6
   * - weight products
     - edge f + 6
     - p[-3] to p[3] (7 x 24 bits)
   * - entry table
     - edge f + 7
     - e (28 x 10 bits), e[k][j] at element 4(k + 3) + j
   * - output
     - edge f + 8
     - ``m_data``, ``m_valid`` (nine valid flags, reset to 0), ``m_version``, ``m_sat_high`` and
       ``m_sat_low``

The weight-product stage holds seven 16 x 8-bit multiplies, and the entry stage 28 24 x 10-bit
multiplies with the rounding add and the clamp. The output stage holds, per lane, seven 4:1 selects
of the entry rows by d[n-3] to d[n+3], a carry-save tree of eight rows in four full-adder levels, one
14-bit add and the clamp. The constant 2 fills the two bits below y in the row of 4 y, so it costs
no row. The bypass is the same as in the other builds. At 288 lanes that is 2,016 selects of 10 bits
and 288 trees per word, and the unit has 36,571 flip-flops against 32,120 for the two-neighbour form
at the same size.

``make synth-unit`` passes only ``LANES`` to the flow, so the unit was synthesized with the same flow
and ``VERILOG_TOP_PARAMS`` set to ``LANES`` and ``SLOPE_REACH`` on the command line of the flow's
make (revision a10d173). The table gives the worst setup slack at the slow corner into each stage.

.. list-table:: Synthesis of arx_retime, slow corner, 2,711 ps
   :header-rows: 1

   * - stage
     - 16 lanes, reach 1
     - 16 lanes, reach 3
     - 72 lanes, reach 3
     - 288 lanes, reach 3
   * - products
     - 940.0 ps
     - 902.6 ps
     - 938.2 ps
     - 846.9 ps
   * - estimate
     - 1,323.5 ps
     - 1,210.3 ps
     - 1,227.1 ps
     - 1,244.8 ps
   * - weight products
     - not built
     - 1,215.8 ps
     - 1,188.2 ps
     - 1,202.4 ps
   * - correction table or entry table
     - 1,265.6 ps
     - 1,161.0 ps
     - 1,161.5 ps
     - 1,129.3 ps
   * - output
     - 1,638.9 ps
     - 1,216.2 ps
     - 1,183.0 ps
     - 1,124.0 ps
   * - worst path of the unit
     - 940.0 ps, ``s_ted`` to the products
     - 902.6 ps, ``s_ted`` to the products
     - 914.6 ps, ``recip`` to the scaled gains
     - 846.9 ps, ``s_ted`` to the products
   * - cells
     - 24,712
     - 66,426
     - 118,595
     - 318,369

The worst path into the entry table at 16 lanes runs from a target copy through its fan-out to the
28 multiplies. The worst path into the output register runs from a decision through its fan-out to
the selects of seven lanes at 16 lanes, and from an entry through its fan-out at 72 and 288 lanes,
because an entry drives the select of every lane. The products and the estimate are the logic of
the other builds, and their slack moves with the mapping only. The 288-lane run took 12 minutes of
synthesis at a peak of 1.1 GB.

Table stage and settings versions
---------------------------------

The level targets and rho reach every consumer through one shared table stage (arx_table). It holds
two banks, each with its own T[0..3] and rho, and forms for both banks, one edge after they are
loaded:

.. code-block:: text

   shift[i]    = (rho T[i] + 64) >>> 7                  (i = 0 .. 3)
   E[i][j]     = sat_10(T[j] + shift[i])                (i, j = 0 .. 3)
   theta[k]    = (T[k] + T[k+1]) >>> 1                  (k = 0 .. 2)
   th[i][k]    = theta[k] + shift[i]                    (11 bits, not saturated)

The shift and the shifted thresholds never overflow 11 bits, because the shift lies in -511 to 512.
Bank b is element b of every two-bank bus (``m_level``, ``m_expected``, ``m_threshold``), so bank 0
is in the low half. A one-bit table version travels with every word from the equalizer on, and every
consumer (both slicers, the timing correction and the detector) takes the bank named by the version
of the word in hand.

A commit is a cycle with ``commit`` high while ``m_ready`` is high. At the commit edge the equalizer
loads the shadow coefficients, the table stage loads the presented T and rho into the bank that is
not current, and both invert their version bit. E and th of the new bank are registered one edge
later, which is before the first word with the new version reaches a slicer. Every word that the
equalizer samples after the commit edge therefore carries the new version and uses the new taps,
targets and rho together.

The old bank stays in use until every word of the old version has left the detector. ``m_ready``
falls at the commit edge and rises again exactly ``ARX_TABLE_DRAIN`` (64) edges later. The table
stage ignores ``commit`` while ``m_ready`` is low, and the top presents a commit to the equalizer
only while ``m_ready`` is high, so neither can take a commit that the other refuses.

.. list-table:: Table stage registers
   :header-rows: 1

   * - register
     - reset
     - contents
   * - banks
     - reset targets and rho in both
     - T and rho of each bank (``m_level``), loaded at an accepted commit
   * - version
     - 0
     - ``m_version``, the bank of the last commit
   * - drain
     - ``m_ready`` high, count 0
     - ``m_ready`` and a 6-bit count of the cycles left. ``m_ready_early`` is high while
       ``m_ready`` is high or the count is 0 or 1.
   * - tables
     - none
     - E (16 x 10 bits), th (12 x 11 bits), outer (9 bits) and recip (8 bits) of both banks, loaded
       in every cycle

The path into the tables register holds the 8 x 10-bit multiply rho T[i], its rounding add, one
more add and the clamp.

Signal scale of a bank
~~~~~~~~~~~~~~~~~~~~~~

The same stage gives every bank its signal scale, half the span of the outer targets, and the
reciprocal of that scale against the reference scale of 96. The loops and thresholds that depend on
amplitude take these in place of a fixed figure, so one set of register resets serves every channel
and analog gain.

.. code-block:: text

   span   = T[3] - T[0]
   outer  = 16 if span < 32, else span >>> 1         (9 bits, m_outer)
   recip  ~ 96 x 64 / outer, saturated at 255        (8 bits, LSB 1/64, m_recip)

The reciprocal is formed without a divide. The position of the leading one of ``outer`` gives a
shift (the shared leading-one cell ``arx_lead_one``, which the clock loop and the adaptation use for
their signal-scale terms as well), and the four bits below it address a 16-entry table that holds 98,304 / (16.5 + m), the
reciprocal at the middle of each mantissa step. The table entry is shifted right by the position of
the leading one plus four, with rounding. The result lies within 3.1 percent of 6,144 / outer, and
within half a code more where the reciprocal is small, which the table checker asserts for both
banks in every cycle. At the reference scale of 96 the reciprocal is 63.

Both values are registered in the same edge as E and th, so they belong to the bank that the word's
version names. The top takes the values of the newest bank (``m_version``) for the loops that do
not follow a word's version (the clock loop, adaptation and the monitors). The timing correction,
the detector and the sequencer's lock monitor pick their bank by the word's version.

Sequence detector
-----------------

The detector (arx_mlse) runs ``LANES``/18 sliding-block Viterbi decoders over the corrected word, 4
in the small build, 8 in the large build and 16 in the 200G build. It has four states, the previous
symbol, and sixteen branches. Decoder k of word w decodes lanes 18k to 18k + 17 from a window of 42
symbols, lanes 18k - 12 to 18k + 29. Lanes below 0 are the last lanes of word w - 1 and lanes from
``LANES`` up are the first lanes of word w + 1, so the detector waits for one word of look-ahead.
Steps t = 0 to 41 of the window take the symbol of lane n = 18k - 12 + t. The first 12 steps
acquire, steps 12 to 29 decide, and the last 12 truncate.

The branch metric of step t from state i (the symbol before) to state j (this symbol) is:

.. code-block:: text

   D        = clamp(y[n] - E_v[i][j], -63, 63)
   BM[i][j] = (D^2 + 8) >> 4                                  (0 .. 248, 8 bits)

where y[n] is the corrected sample of lane n and E_v is the expected-value table of the bank named
by the version of the word that holds lane n.

A sample that the ADC or the ingress clipped tells only that the true value lies beyond the rail, so
its lane is not charged for expected values further out on that side. The clip flag c[n] of lane n
is the ingress saturation flag of the sample at its main tap, which is ingress lane n - 4 of the
same word or, for n < 4, ingress lane ``LANES`` + n - 4 of the word before (the lane the timing
correction leaves uncorrected). The word before is the ingress word of the cycle before, valid or
not, because the flag registers load in every cycle, in reset too. The side is the sign of that
ingress sample: high when it is 0 or more, low otherwise. It is taken from the ingress output and
not from the ADC code, so a rail sample that an offset near the end of its range brings to 0 or
across it takes the side of the output. The difference is made one-sided ahead of the clamp, which
keeps its sign:

.. code-block:: text

   D = 0                       if c[n] high and y[n] < E_v[i][j]
   D = 0                       if c[n] low  and y[n] > E_v[i][j]

so such a branch costs 0. Every other branch keeps the metric above. The spread and compare bounds
below still hold, because a metric can only fall.

The two flags of each lane (high and low) travel beside the samples. The ingress registers them
with the sample at its output, the timing correction delays them by the equalizer latency and the
depth of its own sample line, selects the main-tap lane as above and registers the pair with the
corrected sample, so ``s_sat_high`` and ``s_sat_low`` of lane n reach the detector at edge g with
``s_data`` of word w. The detector keeps them in the sample line of the lane, 12 bits per element,
and feeds them to the branch unit at the lane's first tap with the sample.

Before step 0 every path metric is 0. At step t the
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

with 0 the least reliable. A margin is a difference of squared distances, so it grows with the
square of the amplitude, and its thresholds are relative to the square of the signal scale o of the
word's own bank (half the span of the bank's outer targets, ``outer`` of the table stage):

.. code-block:: text

   r_k = (R_k x o x o) >> 13        (R_k the 8-bit cfg_rel_thr field k, k = 0 .. 2)

The resets 28, 71 and 128 apply as 31, 79 and 144 at o = 96. An applied threshold of 256 or more is
never reached, because the margin saturates at 255.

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
   s_k = (S_k x o) >> 7             (S_k the 8-bit cfg_slicer_rel_thr field k)

with o the scale of the word's bank as above. The resets 19, 29 and 37 apply as 14, 21 and 27 at
o = 96. The enable is the sequencer's detector enable and the ``det_enable`` setting, sampled with the
word at the detector input. ``cfg_rel_thr`` and ``cfg_slicer_rel_thr`` are sampled with the word in
the same way, so every lane of a word uses the thresholds presented at edge g, applied at the scale
of its own bank. The decoders run in both modes, so a change of source switches between two streams that are
already aligned and makes no gap, loss or duplicate. The disagreement count of a word is the number
of its lanes where the decoders' decision differs from the final slicer's decision, in both modes.

.. list-table:: Detector timing, word w loaded into the input register at edge g
   :header-rows: 1

   * - signal
     - edge
   * - ``s_data``, ``s_sat_high``, ``s_sat_low``, ``s_version``, ``s_valid`` of word w (corrected
       word)
     - g
   * - ``s_dec``, ``s_err`` of word w (final slicer)
     - g + 2
   * - ``m_dec``, ``m_rel``, ``m_valid`` of word w
     - g + 24
   * - ``m_disagree`` of word w
     - g + 25

Each decoder is a pipeline of 21 stages, and stage s holds steps 2s and 2s + 1. Stage s reads the
symbols of its steps at tap s, the word loaded s edges after the input register (one tap later for
lanes of word w - 1, one earlier for lanes of word w + 1). A lane is read at two or three steps of
neighbouring windows, at taps 9 apart, or 8 apart when one of the reads is made as a lane of the
word before or after, so its branch metrics are formed once and delayed.

Every lane has a sample delay line that keeps the 10-bit sample up to the first tap that reads the
lane. At that tap the lane's sixteen branch metrics are formed and loaded into a metric line, 16 x 8
bits per element, as deep as the span from the first to the last tap that reads the lane. Element e
holds the metrics of the word now at tap f + 1 + e, with f the first tap, so a stage that reads the
lane at tap s takes element s - f. Beside the sample lines, a tap register per delay holds the
expected-value table of the bank named by the version of the word at that delay, for the delays that
are the first tap of some lane (0 to 8). Tap d is loaded at edge g + d from ``expected`` as it is at
that edge, so a bank must not change while a word of its version is in the detector. The drain time
of the table stage covers this.

The metrics of stage s are therefore registered at edge g + s + 1, as if the stage had formed them
from tap s. Its two add-compare-select steps follow in the next cycle and load the path-metric
register at edge g + s + 2. A step forms the four 10-bit candidate sums of a state and compares
them in six pairs, each by the sign bit of the 10-bit difference of two sums. The winner has no
candidate ahead of it and the runner-up has exactly
one, counting ties in favour of the lower index. Both are selected with one-hot multiplexers. The
margin of the first step is formed in the same stage. The runner-up of the second step is registered,
and its margin is formed in the next stage, so no margin lies on the compare path.

Survivors use a traceback. Steps 13 to 30 each store the predecessor and the reliability of all four
states, and the store is delayed to the end of the window. Two survivor pointers run through the
later steps. For every state, pointer A holds the state of its survivor at step 30 and pointer B the
state at step 21. After step 41 the best state selects both pointers, and two chains of nine 4:1
selects trace s_29 to s_21 and s_20 to s_12 in parallel. The best state is ranked by the six
pairwise compares of an add-compare-select step with all branch metrics zero, the lowest index
winning a tie. The steps whose margin is never read (those outside 13 to 30) build no runner-up
select.

.. list-table:: Detector registers, word w in the input register at edge g
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - sample lines
     - edges g to g + 8
     - per lane, the 10-bit sample and its two clip flags up to the first tap that reads the lane
   * - relative limits
     - every edge
     - per bank, the square of the scale, three 9-bit margin limits and three 8-bit slicer limits
   * - word settings
     - edges g to g + 24
     - version, enable, valid, the slicer thresholds and the margin limits of the word's bank, each as
       deep as its last use
   * - expected-value taps
     - edge g + d, d = 0 to 8
     - the 16 x 10-bit table of the bank named by the version of the word at tap d
   * - metric lines
     - edges g + f + 1 to g + l + 1
     - per lane, 16 x 8 bits for every tap from the first (f) to the last (l) that reads the lane
   * - path metrics, stage s
     - edge g + s + 2
     - 4 x 10 bits after step 2s + 1
   * - runner-up, stage s
     - edge g + s + 2
     - 4 x 10 bits, the runner-up candidates of step 2s + 1
   * - survivor store
     - edges g + s + 2 to g + 22
     - per step 13 to 30, a 2-bit predecessor and a 2-bit reliability for every state. The
       reliability of an odd step is formed one stage later.
   * - survivor pointers
     - edge g + s + 2
     - 2 x 4 x 2 bits, from steps 21 and 30 on
   * - decoder output
     - edge g + 23
     - 18 decisions and reliabilities per decoder
   * - final slicer line
     - edges g + 2 to g + 23
     - per lane, the decision and the reliability from abs(e)
   * - output
     - edge g + 24
     - ``m_dec``, ``m_rel``, ``m_valid`` and one disagreement flag per lane
   * - disagreement count
     - edge g + 25
     - ``m_disagree``, summed from the flags by an adder tree

Only the valid flags are reset. The delay lines, the metric pipeline and the output registers load in
every cycle, in reset too. The metrics of a stage depend only on the inputs of the last s + 2 edges,
because every window starts from zero metrics.

Both banks' applied thresholds are formed off the metric path and registered in every cycle, so a
new setting or scale needs no handshake. Per bank, o^2 is registered from ``outer``, and the three
margin limits are registered from it and from ``cfg_rel_thr`` as presented at the same edge, as
9-bit values saturated at 511. At edge g + 1 the version of word w selects its bank's margin limits
into the threshold line that runs with the word through the decoder stages. The slicer limits are
registered at edge g from the ``cfg_slicer_rel_thr`` and the bank's scale presented at that edge,
saturated at 255, and at edge g + 1 the version of word w selects its bank's slicer limits into a
register for the compare of its errors. A saturated
limit lies above the largest margin (255) or error magnitude (128), so the saturation changes no
grade.

The margin limits of word w read its bank's scale at edge g - 1 and the slicer limits at edge g. The
bound checker asserts that the scale of the bank a word names is the same at both edges. The table
stage registers a bank's scale one edge after the bank is loaded, and a word of the new version
reaches the detector through the equalizer, the slicer and the timing correction, so the condition
holds in the block.

Sizes below the shipped builds take the parameters ``DECODERS``, ``BLOCK``, ``ACQ`` and ``TRUNC``.
The shipped builds use ``LANES``/18 decoders with 18, 12 and 12. A reduced size must satisfy
``LANES`` = ``DECODERS`` x ``BLOCK``, ``BLOCK`` and ``TRUNC`` of at least 2, ``ACQ`` and ``TRUNC`` of at
most ``LANES``, and a window of at most 42 steps. A shorter window is padded with registers after the
decoders to the same latency of 24 cycles.

Branch-metric scale
~~~~~~~~~~~~~~~~~~~

The clip of D at 63 and the shift of 4 in the branch metric stay absolute, unlike the reliability
thresholds. At a scale of 96 the level spacing is 64, so the clip lies at one spacing. A clip
relative to the scale would need a 7-bit magnitude and square in each of the 16 x ``LANES`` branch
units (2,304 in the large build and 4,608 in the 200G build) for scales above 96, and keeping the
metric within 8 bits, as the modulo compare of 10-bit path metrics requires, needs a shift chosen
per bank. That shift moves the metric scale in steps of 2, and the margin rule with it. Keeping the
scale exact takes a multiply per branch, which is larger still. The branch units form the metrics
before the metric lines, so a wider square would lengthen the metric-forming stage and not the
decoders' compare path. The change was not built, because its area and an accuracy sweep of it have
not been assessed. With the clip fixed, a scale above about 95 clips the metric of a branch one
spacing away, and the margins there grow less than the square of the scale, so the grades at such a
scale are lower than the square rule intends.

Adaptation
----------

arx_adapt adapts the 16 equalizer taps, the four level targets and rho by decimated sign-sign LMS.
In every cycle it samples one lane of the word entering the equalizer, waits for the tentative
slicer's decision and error of that lane and moves its integrators by one step. Updates are gathered
over windows, and a window that qualifies is kept and committed to the equalizer and the table stage
together. Each adaptation stage begins with a blind phase, in which rho is acquired from the
equalizer output alone and the taps and targets hold. The decision-directed updates take over when
the blind phase ends.

Lane sampling
~~~~~~~~~~~~~

The lane is drawn by a 31-bit Fibonacci LFSR with the polynomial x^31 + x^28 + 1. One step of the
state s shifts in the bit s[30] xor s[27] at the bottom (s' = {s[29:0], s[30] ^ s[27]}). The state is
the seed 0x2545F491 after reset and advances 16 steps at every edge, in reset too. At every edge the
lane register loads

.. code-block:: text

   L = (r LANES) >> 16                  (r = s[15:0] of the state before the edge)

so every lane is drawn with a probability within 0.3 percent of 1/``LANES`` and the 16 bits of
successive draws do not overlap. Because x^31 + x^28 + 1 is primitive and 16 and 2^31 - 1 are
coprime, the state steps through every nonzero value, and r takes every 16-bit value. The largest
deviation from 1/``LANES`` is then 0.09 percent at 72 lanes, 0.20 percent at 144 lanes and 0.24
percent at 288 lanes. L held in the cycle that ends with edge a is the lane of the word that the
unit samples on ``s_data`` at edge a.

For that word the unit captures the signs of the 16 input samples x[L - 15] to x[L] at edge a, where
an index below 0 is a sample of the word sampled at edge a - 1. With the lane convention of the
equalizer these are the samples that output lane L multiplies, and coefficient element i (tap
i - 4) multiplies x[L - i]. The sign of a sample is sgn(x) = +1 for x >= 0 and -1 for x < 0.

The tentative slicer's decision and error of the word arrive on ``s_dec`` and ``s_err`` at edge
a + 4, after the two stages of the equalizer and the two of the slicer. The parameter
``ERR_LATENCY`` (4, at least 2) sets this distance. At edge a + 4 the unit registers e and d of lane
L and the previous decision p, which is lane L - 1, or lane ``LANES`` - 1 of the word on ``s_dec`` at
edge a + 3 when L is 0. The sample is valid when ``s_valid`` was high at edge a. The update is made at
edge a + 5.

The equalizer output of the word arrives on ``s_y`` two edges before its decisions, at edge
a + ``ERR_LATENCY`` - 2 (a + 2). At that edge the unit registers y[L] and y[L - 1], where y[-1] is
lane ``LANES`` - 1 of the word on ``s_y`` one edge earlier. The blind update of the sample is made at
the same edge a + 5 as the decision-directed update.

Updates
~~~~~~~

Every integrator has 12 fractional bits below the published value (``ARX_ADAPT_FRAC``). The published
value is the integrator truncated, P = I >>> 12. The step of a group is

.. code-block:: text

   step = 4096 >> shift      (0 for a shift above 12)

with the tracking shift of the group when ``track`` is high and the acquisition shift otherwise. The
tap and rho steps are free of the amplitude, because their updates are sign-sign and the taps and
rho are ratios. A target is an amplitude, so its step follows the signal scale: the target shifts
are applied as

.. code-block:: text

   shift_t = min(max(cfg_level_shift + 6 - q, 0), 31)

where q is the position of the leading one of ``s_outer``, the outer target of the newest bank
(6 for outer targets from 64 to 127, so the reset targets keep the set shift). At twice the amplitude
the step doubles, and the targets take the same number of windows to settle. With
sgn(e) = +1, 0 or -1 for a positive, zero or negative error, a taken sample outside the blind phase
moves the working integrators as follows:

.. code-block:: text

   C[i] = C[i] - step_c sgn(e) sgn(x[L - i])     (i = 0 .. 15, i /= 4)
   T[d] = T[d] + step_t sgn(e)
   R    = R    + step_r sgn(e) sgn(T[p])

Here C[i] is coefficient element i, T[d] the target of the decided level and R the rho integrator.
sgn(T[p]) is +1 when the published target T[p] is 0 or more, else -1. A sample with e = 0 moves
nothing. These are the gradient signs of e^2 for e = y - E[p][d] and E[p][d] = T[d] + rho T[p]. The
error falls as a tap moves against sgn(e) sgn(x), as T[d] moves with sgn(e), and as rho moves with
sgn(e) sgn(T[p]). A sample with p = d also scales the target term by 1 + rho, which keeps its sign
because rho is never negative.

A sample is taken at an edge where ``enable`` is high and the sample is valid. ``enable``,
``track``, ``cfg_freeze`` and the window settings act at the edge of the update. The steps of both
gears are registered from the shifts and ``s_outer`` at every edge, so a change of a shift or of the
outer target presented at edge k acts on the update at edge k + 1.

Every result is limited, in integrator units, as below. The limits are applied at every edge to both
the working and the kept set, so a change of a window or the cap presented at edge k holds on the
published values from edge k + 1 on, with or without an update.

.. list-table:: Integrator limits
   :header-rows: 1

   * - integrator
     - width
     - range of the published value
   * - C[i], i /= 3, 4, 5, and T[0 .. 3]
     - 22 bits
     - -512 to 511, saturating
   * - C[3], tap -1
     - 22 bits
     - ``cfg_pre_min`` to ``cfg_pre_max``
   * - C[5], tap +1
     - 22 bits
     - ``cfg_post_min`` to ``cfg_post_max``
   * - R
     - 20 bits
     - 0 to ``cfg_rho_max``, read as unsigned and limited to 127

The bounds of C[3] and C[5] are exactly their min x 4096 and max x 4096. When a min is above its
max, the max wins and the tap is held at the max. The main tap is not an integrator. Element 4 of
``m_coef`` is ``cfg_main`` registered at the edge before, so it is pinned.

The targets are not kept in order. Each target settles on the median of the samples decided at its
own level, and those samples lie between the thresholds on either side of it, so targets that start
in order stay in order. A window in which a level is missing is discarded, which keeps a target from
being pulled across a neighbour.

Windows
~~~~~~~

Updates go to the working set, and the published values come from the kept set. A window holds
``cfg_window`` taken samples. It counts the taken samples of every decided level (n[0..3], samples
with e = 0 included) and adds ``s_sat_count`` into S at every edge with ``enable`` high. The window
ends at the edge of its last sample, and that sample is included in the update, in n and in S. A
``cfg_window`` of 0 or 1 ends a window at every sample. The window qualifies when

.. code-block:: text

   n[j] >= cfg_level_min for every j     and     S <= cfg_sat_max

S stops counting once it reaches 65,536, which is above every setting of ``cfg_sat_max``.

At the end of a window, every group that is not frozen copies its working set into the kept set when
the window qualifies, and reloads its working set from the kept set when it does not. A frozen group
always reloads. ``m_frozen`` shows whether the last window was discarded, and ``m_discard_count``
counts the discarded windows, saturating at 65,535. A long run of one level therefore moves nothing,
however long it lasts. This holds in the blind phase too, because its windows are counted and
qualified in the same way.

While ``enable`` is low no sample is taken, the kept set holds, the working set is reloaded from it
and n and S clear. A window in progress when ``enable`` falls is abandoned without a count, and the
next window starts with the first sample after ``enable`` rises.

Blind phase
~~~~~~~~~~~

On a channel whose first postcursor is about half the cursor, rho at 0 leaves an ISI larger than
half the level spacing. The tentative decisions are then wrong so often that the decision-directed
rho update has no net pull. The blind phase acquires rho without decisions, from the correlation of
neighbouring equalizer outputs, and opens the eye far enough for the decision-directed update to
finish.

A window is blind when fewer than ``cfg_blind_windows`` qualifying windows have ended since
``enable`` rose. ``m_blind`` is high while the current window is blind. The count clears while
``enable`` is low, so every adaptation stage starts with a blind phase, and a ``cfg_blind_windows``
of 0 turns the phase off. With the reset settings the phase lasts 8 windows of 512 samples, at least
4,096 cycles.

In a blind window the taps and the targets take no update, because the decisions are not yet
reliable. Every taken sample moves R by the blind rule, whatever its error:

.. code-block:: text

   z = 128 y[L] - rho y[L - 1]                  (20 bits, exact)
   m = min(abs(z) >> cfg_blind_shift, 4096)
   R = R + m sgn(z) sgn(y[L - 1])

Here rho is the published value ``m_rho`` in the cycle before edge a + 3, read as unsigned. sgn(y)
is +1 for y >= 0 and -1 otherwise, and a sample with z = 0 moves nothing. The step m is a magnitude,
limited to one published LSB, and R is limited to 0 and the cap as in every other update. m is
formed with ``cfg_blind_shift`` as presented at edge a + 4, one edge before the update. In real
terms rho moves by 2^-(12 + ``cfg_blind_shift``) (y[L] - rho y[L - 1]) sgn(y[L - 1]) per sample,
with y in equalizer LSB.

The rule settles where z is uncorrelated with the sign of y[L - 1], at

.. code-block:: text

   rho = E[y[n] sgn(y[n-1])] / E[abs(y[n-1])]

which is 0 on the flat channel and somewhat below the true first postcursor otherwise (about 0.41
for a postcursor of 0.5 with white data and no clipping). The magnitude of z is used, not only its
sign. With an open PAM4 eye the sign of z seldom depends on rho, so a sign-sign rule moves very
slowly near the flat channel's optimum. The loop time constant at the reset shift is about 1,600
samples.

The windows, their qualification, freeze, force and commit work as in the decision-directed phase. A
blind window that qualifies is committed, and the commit carries the unchanged taps and targets with
the new rho. A force during the blind phase loads its group and the phase goes on from the forced
value.

Starting targets
~~~~~~~~~~~~~~~~

The clock loop and the timing correction are scaled by the outer target of the table stage
(`Signal scale of a bank`_), and during frequency acquisition and phase lock that target is the one the
adaptation starts from. The calibration's mean magnitude per sample M (``s_mag``, integer LSB)
therefore sets the starting targets. For equiprobable PAM4 the mean magnitude is 2/3 of the outer
level, so at the edge where ``start`` is high (the sequencer leaving ADC calibration) both sets of
the targets load

.. code-block:: text

   H = (M + 1) >> 1
   T = -(M + H), -H, H, M + H

with a zero fraction, and a commit is requested as by a force. The taps and rho keep their values.
M = 0 means that no magnitude was measured, and the targets then keep their values and no commit is
requested. A force of the targets at the same edge wins, and frozen targets are not loaded.

Bits 0, 1 and 2 of ``cfg_freeze`` and ``cfg_force`` name the taps, the targets and rho. A frozen group
takes no update, and at every window end its working set is reloaded from the kept set, so updates
made before the freeze in the same window are dropped.

A force is a one-cycle request. At the edge where bit g of ``cfg_force`` is high, both sets of group g
load the forced value (``cfg_force_coef``, ``cfg_force_level`` or ``cfg_force_rho``) with a zero
fraction, and a commit is requested. The force wins over an update, a window end, a freeze and
``enable`` low at the same edge, and it acts while ``enable`` is low. Firmware can preset rho this way
for a channel class before the adaptation stage. The limits win over the forced value. Element 4 of
``cfg_force_coef`` is ignored, C[3] and C[5] are clamped to their windows and rho to 0 and the cap.

The sequencer's ``restart`` pulse, which follows a stage timeout, acts as a force of every group that
is not frozen, with the force values as presets. A timeout therefore starts the next bring-up from
the firmware's presets rather than from taps, targets and rho that a cut or failed adaptation stage
left behind. A frozen group keeps its value through the restart, because firmware owns it while the
freeze is set.

Commit
~~~~~~

A commit is requested at the end of every qualifying window unless all three groups are frozen, by
every force, by a load of the starting targets and by a gain write (`Gain write`_). ``m_commit`` is high in a cycle where ``commit_ready`` is high and a request is
pending, where a window request counts only while ``enable`` is high and a force request counts
always. The requests clear at the commit edge, and a request made at that same edge stays pending.
Because ``commit_ready`` falls at the commit edge, ``m_commit`` is never high for two cycles in a row.

A commit carries ``m_coef``, ``m_level`` and ``m_rho`` of the commit cycle, which are the published
values of all three groups, so the taps, targets and rho reach the same word. The harness replays
every commit with these values to the model.

At the top, ``cfg_main`` and the force values are the settings in force, and the bounds and steps
are the next values (`Register file`_). When the register file takes a commit of ``ADAPT_MAIN``,
``ADAPT_CTRL`` or the ``FORCE`` set at edge N, the bound and step registers change at N, and at edge
N + 1 the main tap takes the new ``cfg_main``, every forced group loads its new force value and the
loads and updates of that edge are clamped by the new bounds. ``m_coef``, ``m_level`` and ``m_rho``
therefore change in one step at N + 1. A commit that this unit makes at edge N + 1 or earlier
carries only the values before and every later one only the new values, so all of them reach the
words from one switch word on. A force of the targets that waits for a gain write joins at the edge
where the write is done.

Gain write
~~~~~~~~~~

A gain write scales the common gain C of the calibration and the four level targets by the factor
F of ``cfg_gain_scale`` (``CAL_SCALE.FACTOR``, LSB 1/256) and brings both changes to the same word.
It is run by arx_adapt_gain inside arx_adapt on the ``gain_write`` pulse (``COMMAND.GAIN_WRITE``).
The taps and rho are not changed.

The scaled values are formed off the data path with one 10 x 10-bit multiply per register stage.
The first stage registers C x F, with C from the calibration's ``m_common``, and T[i] x F for the
four published targets. The second stage registers the rounded values and their range check:

.. code-block:: text

   C' = (C F + 128) >> 8            valid for 1 <= C' <= 1023
   T' = (T[i] F + 128) >>> 8        valid for -512 <= T' <= 511

Both sets of every target integrator load T' with a zero fraction, so the fraction bits are
cleared. F is taken at the pulse.

The pulse is refused when the sequencer is in signal detect or ADC calibration (``gain_blocked`` at
the top), when ``cfg_freeze[1]`` or ``cfg_force[1]`` is set, or while an earlier write is in
progress. An accepted write is refused three cycles after its pulse when a value is out of range,
and it is dropped as refused when ``restart`` or ``gain_blocked`` is high before its strobe. A
refused write changes no gain or target. It sets ``m_gain_refused`` (``ST_LINK.GAIN_REFUSED``),
which clears when a later pulse is accepted.

With the pulse in cycle 0, the write runs as below. The table stage's ``m_ready_early`` is high from
two cycles before ``m_ready`` rises until it falls, so the strobe can be placed two cycles before the
table is ready.

.. list-table:: Gain write, pulse in cycle 0 and strobe in cycle k
   :header-rows: 1
   :widths: 25 75

   * - cycle or edge
     - action
   * - cycle 0 to cycle k + 1
     - No commit but the write's own is presented, and window and force requests stay pending.
   * - cycle 1 to cycle k + 1
     - The targets hold. A kept window leaves its target update in the working set, which carries
       it to the next window end, and a force of the targets waits. The products of edge 2 and the
       rounded values of edge 3 therefore describe the targets that the write replaces.
   * - cycle k, k >= 3
     - ``m_gain_apply`` is high with C' on ``m_gain_common``, when the values are in range and the
       table stage will be ready in cycle k + 2.
   * - edge k + 1
     - The calibration registers the strobe into its copy per group of slices. The tail gains of
       slices 32 to 35 become min(max(C' + m_s, 0), 1023), with m_s the match that the slice holds
       after this edge, while the slice gains keep C.
   * - cycle k + 1
     - The ingress corrects lanes ``LANES`` - 4 to ``LANES`` - 1 of the ADC word of edge k + 1
       (word w - 1) with the tail gains, so with C', and its other lanes with the slice gains of C.
   * - edge k + 2
     - Every slice gain becomes min(max(C' + m_s, 0), 1023) and C becomes C', and the tail gains
       take the gains of slices 32 to 35 again. The targets load T'. The ingress output register
       takes word w - 1.
   * - cycle k + 2
     - ``m_commit`` is high and carries T', the taps and rho. The ingress corrects every lane of the
       ADC word of edge k + 2 (word w, the first word of the commit's new version) with the slice
       gains of C'.
   * - edge k + 3
     - The table stage and the equalizer take the commit. The ingress output register takes word w,
       the first word of which every lane is corrected with C', which the equalizer samples at edge
       k + 4 with the new version. Its lanes 0 to 3 take their main tap from lanes ``LANES`` - 4
       to ``LANES`` - 1 of word w - 1, which the equalizer sampled at edge k + 3, so every lane of
       the first word with T' has its main-tap sample corrected with C'.
   * - edge k + 6
     - The slicer takes the first word with T'. The write is in progress until this edge, and a
       pulse from cycle k + 6 on can start the next write.
   * - edge k + 9
     - Adaptation makes the update of the first sample of a C' word.

The pipeline distance from the ingress gain input to the word that the commit's version marks is one
edge, the ingress output register. The slice gains therefore change one edge before the commit edge,
and the commit is presented two cycles after the strobe, which the checker ``arx_gain_sva`` asserts
(``apply_to_commit``). The tail gains change one edge earlier again, because equalizer output lane n
takes its main tap from ingress sample n - 4, which for n < 4 is lane ``LANES`` + n - 4 of the word
before. Counted from the first sample of word w, the first word with the new version, the first
ingress sample corrected with C' is sample -4, lane ``LANES`` - 4 of word w - 1. A tail gain is
formed like the slice gain, from C' and the match of the same slice in force for word w - 1, so a
calibration update that changes the matches at edge k + 2 reaches word w but not the four samples of
word w - 1. The offsets are not scaled and follow their word. The products need k >= 3. A commit
taken before the pulse delays the strobe until its drain of 64 edges ends, so the write's commit is
presented in cycle 64 at the latest, and the slicer takes the first word with T' three edges after
the commit edge.

A window that holds samples of both gains is discarded and counted. The calibration sees word w - 1,
which holds samples of both gains, on ``s_data`` in cycle k + 2 and takes its per-slice word
statistics into the window sums in cycle k + 3, so the window in progress in cycle k + 3 is
discarded. When that window ends in cycle k + 3, the next window starts with word w and is kept. Its
discard still moves the bin edge E, as a discard for an empty bin does. Adaptation takes the first
sample of a C' word at edge k + 9, and a window that has taken samples before it and goes on past it
is discarded. Its working set is reloaded from the kept set, which holds T'. A window that ends
before edge k + 9 holds only words of the old gain, sliced with the old targets, and is judged as
usual. A written C wins over the estimate of a window whose apply follows the strobe, so the apply
carries C'. C then holds (``gain_hold``) until the next ADC calibration sets it from the peak target
or the next write or background step scales it.

Background gain step
~~~~~~~~~~~~~~~~~~~~

The common gain is set during ADC calibration and held afterwards, so a later rise of the amplitude
or of the noise would clip at the ingress although the ADC clips nothing. arx_adapt_gain therefore
starts a write of its own when the window peak of the calibration stays at a limit near full
scale. The step uses the same path as a register write, with the fixed factor
``ARX_GAIN_STEP_FACTOR`` of 208/256 (0.8125, -1.8 dB) in place of ``cfg_gain_scale``, so C and the
four targets are scaled at one word with the rounding and range rules above. Two steps take back a
rise of 1.3 in amplitude.

The calibration sends a step peak Ps with a one-cycle ``m_step_peak_valid`` after every window. Ps is
the window peak without the words that have more than half of their samples saturated
(``s_sat_count`` above LANES/2), because a saturation burst at the ADC is not a rise of the
amplitude. A window that holds samples of both gains sends nothing. The unit counts the windows in a
row with Ps at or above ``cfg_step_limit``. A window with Ps below ``cfg_step_limit`` -
``cfg_step_hysteresis`` restarts the count, and a window between the two leaves it as it is. A step
is started by the window that brings the count to ``cfg_step_windows`` or beyond, when at least
2^``cfg_step_interval`` windows, that one included, have ended since the last accepted write or
step. The windows are counted at ``m_step_peak_valid``, so a window that holds both gains is not
counted.

.. list-table:: Background step settings (``CAL_SCALE``)
   :header-rows: 1

   * - port
     - function
     - reset
   * - ``cfg_step_enable``
     - steps allowed
     - 1
   * - ``cfg_step_windows``
     - windows in a row at or above the limit that start a step
     - 2
   * - ``cfg_step_limit``
     - step peak that counts a window as over
     - 127
   * - ``cfg_step_hysteresis``
     - band below the limit in which the count holds
     - 8
   * - ``cfg_step_interval``
     - log2 of the fewest windows from one write or step to the next step
     - 2

Both counts clear on reset, on ``restart``, and while the step is not allowed, which is while
``cfg_step_enable`` is low, ``gain_blocked`` is high or the targets are frozen or forced. A step is
taken only in IDLE and gives way to a ``gain_write`` pulse of the same cycle. It runs through CHECK,
WAIT, LOAD, COMMIT and SETTLE as a write does, so a register write during a step is refused as busy.
A step that ``restart``, ``gain_blocked`` or the range check stops is dropped without a trace and
leaves ``m_gain_refused`` alone, which reports register writes only. ``m_gain_steps``
(``ST_GAIN.STEPS``) counts the strobes of steps and stops at 65,535.

The unit never steps up. After a step the gain stays below the one that the peak target gave, which
costs at most the quantization of the 8-bit ingress output, and the next bring-up sets C from the
peak target again. A step up would have to be judged from a peak that the next rise of the noise
can push into the rails again, so the gain would hunt, and every change discards a calibration and
an adaptation window.

With the reset settings and windows of 512 cycles, the first step follows at most three windows
after the peak reaches the limit. A further step follows at most five windows after the one before,
because the window in progress at a step holds both gains and the interval counts four whole windows.

Pipeline and registers
~~~~~~~~~~~~~~~~~~~~~~

The rows below are for the word that the unit samples on ``s_data`` at edge a.

.. list-table:: Adaptation registers
   :header-rows: 1

   * - register
     - loaded at
     - contents
   * - LFSR and lane
     - every edge
     - s (31 bits), L for the word at the next edge
   * - sign window
     - edge a
     - 16 signs of lane L, L and the valid flag, and the signs of samples ``LANES`` - 15 to
       ``LANES`` - 1 for the next word
   * - sign delay
     - edges a + 1 to a + 3
     - the sign window, L and the valid flag
   * - equalizer lanes
     - edge a + 2
     - y[L], y[L - 1], and lane ``LANES`` - 1 of the word for the next word
   * - blind product
     - edge a + 3
     - rho y[L - 1] (19 bits), y[L] and the sign of y[L - 1]
   * - sample
     - edge a + 4
     - sign and zero flag of e, d, p, the 16 signs, the valid flag, and sgn(z) sgn(y[L - 1]) and m
   * - working and kept sets
     - edge a + 5
     - C[i] (15 x 22 bits), T (4 x 22 bits), R (20 bits), each twice
   * - window
     - edge a + 5
     - sample count, n[0..3] and S, the discard count, ``m_frozen``, the commit requests and the
       count of blind windows
   * - bounds and main tap
     - every edge
     - windows of C[3] and C[5], the rho cap and ``cfg_main``

The working and kept sets, the window state, the requests, the status outputs and the LFSR are
reset. The sign window, the delay, the sample registers, the equalizer lanes, the blind product and
the bounds are not, apart from their valid flags. The LANES:1 selects of the sign window, the sample
and the equalizer lanes are each in a stage of their own, and the update stage is one lane wide.

The fifteen free tap integrators are split into five groups of three taps in element order. Each
group has its own copies of the sample's valid flag and of its update flag (valid and a nonzero
error), and forms its own update, keep and restore strobes from them. Each integrator has its own
copies of the registered tap steps of both gears. The copies carry the ``keep`` attribute, so
synthesis does not merge them. They are reset with the valid flag and hold the same values as the
shared registers, so the integrators behave exactly as one. The load strobe of the taps has one
registered copy per group as well. Each copy is loaded with the strobe formed from the values that
``cfg_force``, ``cfg_freeze`` and ``restart`` take at the coming edge (``cfg_force_next``,
``cfg_freeze_next`` and ``restart_next``, which include the resets of the register file and the
sequencer). A copy therefore equals the strobe in every cycle, reset included, and a force or a
restart loads the taps at the same edge as the targets and rho.

After reset both sets hold the reset values (taps 0 except the pinned main tap, targets -96, -32, 32
and 96, rho 0), no request is pending and ``m_commit`` is low.

.. list-table:: Adaptation ports beside the data
   :header-rows: 1

   * - port
     - meaning
   * - ``s_data``, ``s_valid``
     - ingress word, the equalizer input
   * - ``s_dec``, ``s_err``
     - tentative slicer decisions and errors, ``ERR_LATENCY`` edges after ``s_data``
   * - ``s_y``
     - equalizer output word, ``ERR_LATENCY`` - 2 edges after ``s_data``
   * - ``s_sat_count``
     - ingress saturation count
   * - ``enable``
     - the sequencer's ``en_adapt``
   * - ``track``
     - the sequencer's ``adapt_track``, so the steps gear down from the detector stage on
   * - ``commit_ready``
     - the table stage's ``m_ready``
   * - ``commit_ready_early``
     - the table stage's ``m_ready_early``
   * - ``start``
     - one-cycle pulse as the sequencer goes from ADC calibration to frequency acquisition
   * - ``s_mag``
     - calibrated mean magnitude per ingress sample, 0 for no measurement
   * - ``s_outer``
     - outer target of the newest table bank
   * - ``m_coef``, ``m_level``, ``m_rho``
     - published taps, targets and rho, in the bus order of the formats above
   * - ``m_commit``
     - commit of all three, to the equalizer and the table stage at the same edge
   * - ``m_frozen``, ``m_discard_count``
     - last window discarded, number of discarded windows
   * - ``m_blind``
     - the current window is blind
   * - ``gain_write``
     - one-cycle pulse of ``COMMAND.GAIN_WRITE``
   * - ``gain_blocked``
     - the sequencer is in signal detect or ADC calibration
   * - ``s_common``
     - common gain C of the calibration
   * - ``m_gain_apply``, ``m_gain_common``
     - strobe and C' of a gain write, to the calibration
   * - ``m_gain_refused``
     - the last gain write was refused
   * - ``step_peak_valid``, ``s_step_peak``
     - step peak Ps of the calibration and its one-cycle strobe
   * - ``m_gain_steps``
     - background steps taken, saturating

.. list-table:: Adaptation settings
   :header-rows: 1

   * - port
     - meaning
     - reset
   * - ``cfg_main``
     - main tap
     - 256 (1.0)
   * - ``cfg_pre_min``, ``cfg_pre_max``
     - window of tap -1
     - 0, 0
   * - ``cfg_post_min``, ``cfg_post_max``
     - window of tap +1
     - 0, 0
   * - ``cfg_rho_max``
     - rho cap
     - 96 (0.75)
   * - ``cfg_tap_shift_acq``, ``cfg_tap_shift_trk``
     - tap step shifts
     - 5, 8
   * - ``cfg_level_shift_acq``, ``cfg_level_shift_trk``
     - target step shifts at outer targets from 64 to 127
     - 5, 8
   * - ``cfg_rho_shift_acq``, ``cfg_rho_shift_trk``
     - rho step shifts
     - 6, 9
   * - ``cfg_blind_shift``
     - shift of the blind rho step
     - 5
   * - ``cfg_blind_windows``
     - qualifying windows of the blind phase (8 bits)
     - 8
   * - ``cfg_window``
     - taken samples per window
     - 512
   * - ``cfg_level_min``
     - least count of every level in a window
     - 32
   * - ``cfg_sat_max``
     - largest saturation sum of a window
     - 16,384
   * - ``cfg_freeze``, ``cfg_force``
     - freeze and force of taps, targets and rho (bits 0, 1, 2)
     - 0, 0
   * - ``cfg_force_coef``, ``cfg_force_level``, ``cfg_force_rho``
     - forced values
     - the reset values
   * - ``cfg_gain_scale``
     - factor F of a gain write, LSB 1/256
     - 256 (1.0)

A window of 512 samples holds about 128 samples of every level, far above the least count of 32, and
gives a commit about every 512 cycles, well above the drain time of the table stage. At the
acquisition shifts one window moves a tap by at most 1/16, a target by at most 4 LSB and rho by at
most 1/16. At an SNR of 18 dB the mean of the sign products changes by about 0.03 per tap LSB of
error, 0.09 per target LSB and 0.05 per rho LSB, so near the optimum every loop corrects about half
of its error or less in one window and does not ring. The tracking shifts are three steps finer and
leave a jitter of well under one LSB. The saturation sum of the postcursor channel at unit gain is
about 13 percent of the samples, 9,800 per window in the large build. The reset limit of 16,384 is
22 percent of the samples of a large-build window and 44 percent in the small build, so it passes
that channel. In the 200G build a window holds 147,456 samples, the channel sums 16,800 to 19,600
and the reset limit is 11 percent of a window, so it discards nearly every window of that channel. A
test of saturation bursts on the flat channel can set a lower limit.

The blind phase of 8 windows at a shift of 5 is about 2.5 time constants, so rho ends it close to
the blind value from any start. On the strong-postcursor channel that leaves a residual ISI well
inside the eye, and the decision-directed update then takes rho on to the first postcursor. A preset
by a force is not needed, and the blind phase starts from it when one is made. The taps start only
after the blind phase, so the adaptation stage of the sequencer must last longer than it.

Interleave calibration
----------------------

arx_tical estimates the offset, gain and timing skew of each of the 36 ADC slices in the background.
It drives the ingress offsets and gains and the skew trims ``m_skew_trim``. Lane n of the ingress
output word belongs to slice n mod 36, so a slice contributes P = ``LANES``/36 samples to every word
(2 in the small build, 4 in the large build and 8 in the 200G build). P is taken as a power of two,
and other multiples of 36 scale the loop gains.

Every slice has its own module (``arx_tical_slice``), which holds the window sums, estimates and
corrections of that slice, and the skew trims are kept in the skew estimator (``arx_tical_skew``).
The logic that serves all slices is kept in one module beside them (``arx_tical_common``): the window
timing and verdict, the update pipeline and the settling count, the registered copies of the settings
and strobes for each group of slices, the common gain from the peak target, the mean magnitude and
bin edge, the step peak, and both stages of arx_tical_reduce. arx_tical itself only connects these
modules. The common module depends on ``LANES`` only through P and the burst limit of the step peak,
so it is small enough to be laid out on its own at the size of a build.

Windows
~~~~~~~

The unit runs while ``enable`` is high and ``hold`` is low. It works in windows of
2^(``cfg_window`` + 4) running cycles, and when it stops, the window in progress is dropped and every
correction and trim holds. Over a window it forms, per slice, the sum S_x of the samples, the sum S_a
of their magnitudes (the magnitude of -128 is 128) and the number of samples in each of four coarse
bins. Across the slices it forms the total A of the magnitudes and the window peak Pk, the largest
magnitude of any sample. With E the bin edge, a sample x falls in:

.. code-block:: text

   bin 0   x < -E
   bin 1   -E <= x < 0
   bin 2   0 <= x < E
   bin 3   x >= E

E is the common mean magnitude per sample (see `Mean magnitude`_) of the latest window that did not
pass the saturation limit, and 64 after reset or ``restart``. For PAM4 levels at -3E/2, -E/2, E/2
and 3E/2, whose mean magnitude is E, the bin edges lie midway between the levels at any amplitude.
A window that is discarded only for an empty bin still moves E, so a signal whose levels all lie
below the reset edge reaches qualified windows from the second window on. The window also adds
``s_sat_count``, which arrives one cycle after its word, and the per-slice sums are registered once,
so both describe the same words.

A window is discarded when any bin of any slice holds fewer than ``cfg_level_min`` samples, or when
the saturation sum exceeds ``cfg_sat_max``. These are the rules of adaptation. A discarded window
changes no offset, match, common gain, ``m_mag`` or trim, counts for neither settling nor skew, and
adds one to ``m_discard_count``. A single-level run leaves the two bins of the other sign empty and a
saturation burst over the limit discards its window, so neither moves an offset or a gain.

A and Pk are built in two registered stages, six slices and then the six groups, and their window
boundaries follow the slices by the same two cycles. Pk leaves out the first 8 words of a window,
because the ingress corrected them before the update of the previous window had reached its output.

Offset and gain
~~~~~~~~~~~~~~~

The gain of slice s is the common gain C plus the slice's match m_s:

.. code-block:: text

   g_s = min(max(C + m_s, 0), 1023)

C has the ingress format (10 bits, LSB 1/512, 512 = 1.0) and m_s is a signed 9-bit code. Both are
registers of the unit, and g_s is formed and registered when either changes, off the data path.

Let n = ``cfg_window`` + 4 + log2 P, the log2 of the samples of one slice in a window, and
round(v, k) = ((v >>> (k - 1)) + 1) >>> 1, which divides by 2^k and rounds halves up. At the end of a
window that is not discarded, every slice is updated by:

.. code-block:: text

   so      = cfg_offset_shift + a
   sg      = cfg_gain_shift + a                 (a = 2 while m_cal_done is high, else 0)
   do      = round(S_x, n - 2 + so)
   dm      = round(A - 36 S_a, n + 3 + sg)
   r       = -1 when m_0 + ... + m_35 >= 36, +1 when the sum is -36 or less, else 0
   offset' = sat_10(offset + clamp(do, -16, 16))
   m'      = sat_9(m + clamp(dm, -16, 16) + r)

S_x is the offset of the window mean in units of 2^(n - 2), which is 1/4 LSB at the ingress output,
so the offset loop has a gain of 2^-so per window and drives the offset to a zero mean.
A - 36 S_a is 36 times the distance of the slice's magnitude sum from the mean of the 36 slices, so
the division by 36 is taken as a shift by 5 and leaves a factor of 36/32 in the loop gain. At a gain
near 1.0 and a mean magnitude of 64, the match loop has about 1.125 x 2^-(sg + 1) per window. Each
slice is matched to the common mean of the slices rather than to a fixed number, so the matches set
no amplitude. The rounding of 36 separate steps would still let the mean match drift, and the mean
gain with it, so the matches are re-centred like the trims. r moves every match by one code in the
same update, which keeps the mean gain within one code of C. The clamp of 16 codes (4 LSB of offset,
3 percent of gain) bounds the effect of a window that mixes a single-level run with traffic and still
qualifies, so the levels stay in their bins and later windows qualify again.

The data pattern dominates the noise of the estimates. With equiprobable PAM4 data at a mean
magnitude of 64, the window mean of one slice has a standard deviation of about 72/sqrt(2^n) LSB,
1.6 LSB for the 2,048 samples of the reset window in the large build and 1.1 LSB for the 4,096
samples of the 200G build. The tracking shift a of 2 lowers the loop gains once the first
convergence is over.

Common gain
~~~~~~~~~~~

The common gain is set by a peak target T = ``cfg_peak_target``, a level below full scale. In every
window that is not discarded while ``gain_hold`` is low:

.. code-block:: text

   dc = round(C (T - Pk), 7)
   C' = min(max(C + dc, 0), 1023)

Pk grows in proportion to C, so a relative error e of C becomes e (1 - (1 + e) T/128) in one window.
At T = 124 a small error falls to 3 percent in one window, and a gain of half the needed value comes
within 1 percent in three windows. From above, a peak clipped at the ingress takes C down by at
least 1 - T/128 (3 percent) per window until the peak falls below full scale. The servo settles where
the window's largest magnitude sits at T, so the ingress clips only what the ADC clipped. A clip-rate
servo is not used, because it would clip by construction and converges too slowly at a negligible
rate.

At the top, ``gain_hold`` is high in every sequencer stage but ADC calibration. It holds C from the
cycle the sequencer leaves that stage, so the amplitude that adaptation starts from stays fixed, and
the matches and offsets go on in the background with the same window discard. C returns to 512 on
``restart`` and reset, and ``cfg_freeze[0]`` holds it with the offsets and matches.

T must lie below full scale. A target of 128 or more cannot be reached, because the ingress output
ends at 127, and it drives C to its limit. Where the ADC clips, which it does on every channel of
the harness while the sampling phase still drifts, Pk is the image of ADC full scale through the slice
with the largest correction, 128 + 6 = 134 LSB times 1.05 for offsets of 6 LSB and a gain spread of 5
percent. C then settles near T/141, so the ingress clips nothing that the ADC did not. The reset
target of 124 keeps the amplitude as close to unit gain as that rule allows, because the clock loop
and the lock thresholds are set for the unit-gain amplitude (mean magnitude 64, outer target about 96).
A gain write (`Gain write`_) or a background step (`Background gain step`_) scales C in traffic,
and C holds the new value until the next ADC calibration.

The sums and peaks across slices are formed by two instances of arx_tical_reduce, one per group of
six slices and one over the six groups, each with a register at its output.

Mean magnitude
~~~~~~~~~~~~~~

``m_mag`` is the common mean magnitude per sample of the latest qualified window, in integer LSB:

.. code-block:: text

   M = (((A << 3) >> n) x 7,282 + 2^20) >> 21

The multiply by 7,282/2^18 stands for the division by 36, within 3.1e-5, and three fraction bits
are kept until the final rounding. ``m_mag`` is 64 after reset or ``restart``. Adaptation takes it on
the ``start`` pulse at the end of ADC calibration, when it describes the amplitude that C holds.

Update timing
~~~~~~~~~~~~~

When cycle k is the last cycle of a window, the per-slice sums are captured at edge k + 1, A and Pk
at edge k + 2, the magnitude errors and the product C (T - Pk) at edge k + 3, the clamped steps, r
and the next common gain at edge k + 4, and the offsets, matches, gains, C, E and ``m_mag`` change at
edge k + 5. The ingress applies the offset and gain present in a cycle to the whole word (the tail
gains equal the slice gains outside a gain write), so an update falls between two words and causes no
gap, loss or duplicate.

Offset and gain have settled after four windows in a row in which every slice had abs(do) no larger
than the offset limit Lo and abs(dm) no larger than the match limit Lg, both taken before the clamp,
and, while ``gain_hold`` is low, 2 abs(T - Pk) was no larger than ``cfg_settle_step`` or C did not
change. The steps of the slices are taken at the ingress output, where the pattern noise of a window
grows with C. That noise grows by the square root of two for each halving of the samples of a slice
in a window, and it doubles for each code of a loop shift below the reference shift of 1, the reset
of both shift fields. The limits follow all three:

.. code-block:: text

   g  = max(10 - n, 0)
   L  = cfg_settle_step x C x 2^floor(g/2) x (181 when g is odd, else 128)
   Lo = min(round(L x 2^max(1 - so, 0), 16), 255)
   Lg = min(round(L x 2^max(1 - sg, 0), 16), 255)

Lo and Lg are ``cfg_settle_step`` x C/512 at 1,024 samples of a slice or more and a shift of 1 or
more, and they grow by 181/128 (the root of two within 0.01 percent) for each halving below. So
and sg include the tracking shift a, which is 0 until offset and gain have settled, so only a shift
field of 0 doubles a limit. At 1,024 samples and the reset shift the standard deviation of do is
about 4.5 codes, so the reset limit of 16 codes lies 3.5 of them out, and every shorter window or
smaller shift keeps that ratio. A limit fixed in codes would keep short windows and a shift of 0
from settling. With 256 samples of a slice the deviation is about 9 codes, and four windows in a row
with all 72 steps within 16 codes seldom come before the stage timeout. Longer windows keep the limit
of 1,024 samples, so the reset windows of the three builds (1,024, 2,048 and 4,096 samples) settle on
``cfg_settle_step`` x C/512. The limit scales with C because a fixed limit would keep a gain of 1.7
from settling within the stage timeout. The peak of a window jitters by several LSB at low SNR, so
the limit of the common gain is wider (8 LSB, 6 percent at the reset settings). A common gain held at
0 or 1023 counts as settled, so a weak signal still ends the stage. A discarded window neither counts
nor breaks the run. When the fourth such window ends in cycle k, ``m_cal_done`` rises at edge k + 6. ``m_cal_done`` then stays high until
``enable`` falls, ``restart`` or reset. With ``cfg_freeze[0]`` set, offsets, matches and C hold and
``m_cal_done`` is high.

The settings, the strobes and the window total reach the slices through one registered copy per
group of six slices, so no driver carries all 36. The copies carry the ``keep`` attribute, so
synthesis does not merge them. The copies of the settings (level minimum, offset and gain exponents,
offset and match limits) load from the register file's next values (``cfg_*_next``), which are the settings in
force after the coming edge. A commit therefore changes every copy at its own edge, together with the
settings that the unit reads in place (``cfg_window``, ``cfg_sat_max``, ``cfg_peak_target``,
``cfg_settle_step``, the skew settings and ``cfg_freeze``). The exponents take ``m_cal_done`` of the
cycle before, and the two limits take C of the cycle before, so a change of either reaches the
copies one edge later. Because the apply strobe is registered, an update due in the first cycle after
the unit stops is still applied.

Skew
~~~~

The clock loop's per-slice detector sums (``s_slice_ted``, each credited to the slice whose error it
uses) are added over the same windows. While ``skew_enable`` is high, every window that is not
discarded adds its sums to interval sums I_s (36 bits, saturating). After ``cfg_skew_interval`` such
windows (one when the setting is 0) the mean across slices is removed and each trim moves by at most
one code:

.. code-block:: text

   D_s  = 36 I_s - (I_0 + I_1 + ... + I_35)
   step = +1 when D_s >= 2^cfg_skew_shift, -1 when D_s <= -2^cfg_skew_shift, else 0
   t_s' = min(max(t_s + step, -31), 30)

A positive detector sum means early sampling, and a positive trim delays the slice by t/512 UI, so a
slice above the mean is delayed. The common part of the sums belongs to the clock loop and is
removed. Trims are kept off the 6-bit rails -32 and 31.

Each slice has its own window accumulator, which is copied to a snapshot when the window ends. The
interval sums and the deviations are formed by a walk over the slices, one slice per cycle, through
one adder and one comparator. The snapshots and the interval sums are kept in two rings that turn by
one slot per walk cycle, so the walk always works on slot 0 and a complete walk leaves every slice in
its own slot. A window that is not discarded starts an add walk, which adds every snapshot to its
interval sum (or loads it, in the first window of an interval) and forms the total of the new
interval sums on the way. When that window closes the interval, a judging walk follows at once. It
forms D_s against the total, slice by slice, and shifts the step of each slice into a register, and
all trims step together in the cycle after it.

.. list-table:: Skew walk timing, window ending in cycle k
   :header-rows: 1

   * - cycle or edge
     - event
   * - edge k
     - snapshot of every window sum
   * - cycle k + 1
     - verdict of the window, add walk started at edge k + 1
   * - cycles k + 2 to k + 37
     - add walk, slice s in cycle k + 2 + s
   * - cycles k + 38 to k + 73
     - judging walk, slice s in cycle k + 38 + s
   * - edge k + 74
     - trims step

The trims of an interval therefore step 74 cycles after the last cycle of the window that closes it.

Independent steps would let the mean trim wander, so the trims are re-centred. When the sum of the
36 trims is 36 or more, every trim steps down by one code, and when it is -36 or less every trim
steps up by one code (each still limited to -31 and 30). The clock loop absorbs the common step of
1/512 UI. A re-centring waits until the sum describes the present trims, which is two cycles after
the last change, and never falls in the same cycle as a step, so a trim changes by at most one code in
any cycle and takes at most one step per interval.

The reset shift of 14 puts the dead zone near 0.7 trim code for one 512-cycle window in the large
build, from a detector gain of about 0.31 per sample and trim code on the flat channel. The 200G
build takes twice the samples per slice and word, so the same shift puts the dead zone near 0.36
trim code.
``skew_enable`` low holds the trims, stops a walk in progress and starts a new interval, so an
interval whose judging walk has not ended takes no step. ``restart`` also stops the walk and starts a
new interval. ``cfg_freeze[1]`` holds the trims, re-centring included, and a step that falls due
while it is set is dropped.

A window is captured only when the walk will be idle in the cycle after the window ends, so the add
walk of a captured window starts at once and no snapshot changes while a walk reads it. Windows of
128 cycles or more (``cfg_window`` of 3 or more) never end during a walk. A shorter window that ends
while a walk is still running is left out of the skew sums. It is not captured, not added and not
counted toward ``cfg_skew_interval``, so every interval holds exactly that many added windows and
adds each of them once. Only an add walk that starts can close an interval, so no interval closes
during a walk.

Control
~~~~~~~

``hold`` or ``enable`` low stops the windows and holds every correction and trim. ``restart`` returns
the offsets and matches to 0, the gains and C to 512 (1.0), E and ``m_mag`` to 64 and the trims to 0,
clears ``m_cal_done`` and starts a new window. The slices take the restart one cycle later, through
their registered copy. Reset does the same and also clears ``m_discard_count``. At the top, ``enable`` is the
sequencer's ``en_cal``, ``skew_enable`` its ``en_skew``, and ``hold`` and ``restart`` its outputs of
the same names. Window sums, estimates and snapshots are datapath registers without reset.

.. list-table:: Interleave calibration ports
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``s_data``
     - 8 x ``LANES``
     - ingress output word
   * - ``s_sat_count``
     - 9
     - ingress saturation count, one cycle after its word
   * - ``s_slice_ted``
     - 13 x 36
     - per-slice detector sums of the clock loop
   * - ``enable``, ``skew_enable``, ``hold``, ``restart``
     - 1 each
     - sequencer controls
   * - ``gain_hold``
     - 1
     - holds the common gain, high outside ADC calibration
   * - ``gain_apply``, ``gain_common``
     - 1, 10
     - strobe and new common gain of a gain write (`Gain write`_)
   * - ``m_offset``, ``m_gain``
     - 10 x 36 each
     - ingress corrections of slice s in bits [10s+9:10s]
   * - ``m_gain_tail``
     - 10 x 4
     - gains of ingress lanes ``LANES`` - 4 + i, slice 32 + i, in bits [10i+9:10i]: the gain of
       slice 32 + i, but in the cycle after ``gain_apply``, where it is min(max(C' + m, 0), 1023)
       with C' the ``gain_common`` of the strobe and m the slice's match in that cycle
   * - ``m_skew_trim``
     - 6 x 36
     - skew trims
   * - ``m_cal_done``
     - 1
     - offset and gain have settled
   * - ``m_mag``
     - 8
     - common mean magnitude per sample of the latest qualified window, LSB
   * - ``m_discard_count``
     - 16
     - discarded windows, saturating
   * - ``m_common``
     - 10
     - common gain C, LSB 1/512
   * - ``m_step_peak_valid``, ``m_step_peak``
     - 1, 8
     - step peak Ps of the window that has just ended, without burst words (`Background gain step`_)

.. list-table:: Interleave calibration settings
   :header-rows: 1

   * - port
     - meaning
     - reset
   * - ``cfg_window``, ``cfg_window_next``
     - window of 2^(``cfg_window`` + 4) cycles, 4 bits
     - 5 (512 cycles)
   * - ``cfg_level_min_next``
     - least samples per bin and slice in a window, 16 bits
     - 96 x ``LANES``/72 (192 in the large build, 384 in the 200G build)
   * - ``cfg_sat_max``
     - most saturated samples in a window, 16 bits
     - 8,192 x ``LANES``/72 (16,384 in the large build, 32,768 in the 200G build)
   * - ``cfg_peak_target``
     - peak target T, LSB, 8 bits, below 128
     - 124
   * - ``cfg_offset_shift_next``, ``cfg_gain_shift_next``
     - loop gain shifts, 5 bits each
     - 1, 1
   * - ``cfg_settle_step``, ``cfg_settle_step_next``
     - largest step of a settled window of 1,024 samples of a slice, codes, 8 bits
     - 16
   * - ``cfg_skew_interval``
     - windows per skew interval, 16 bits
     - 1
   * - ``cfg_skew_shift``
     - skew dead zone 2^``cfg_skew_shift``, 5 bits
     - 14
   * - ``cfg_freeze``
     - bit 0 holds offsets and gains, bit 1 holds trims
     - 0

The reset bin minimum is 3/8 of the expected share of a bin (256 samples in the small build, 512 in
the large and 1,024 in the 200G build), because the register file scales it with ``LANES``. The
reset saturation limit is 22 percent of the samples of a window in every build, scaled in the same
way. Calibration starts before the clock loop and at unit gain, so the limit must pass what a
channel clips before the gain loop has run. A raised-cosine signal at levels of 32 and 96 LSB
sampled at a drifting phase clips in 2 to 5 percent of its samples, and the strong-postcursor
channel in about 11.4 percent (11.1 to 11.7 percent over 250-cycle spans with the ADC offsets and
gain spread of the cold-start tests). A limit of 11 percent would discard nearly every window on
that channel, so the gain could never come down and calibration would time out again and again. The
limit therefore only rejects gross overload.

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

Register file
-------------

The register file is split at the clock boundary. ``arx_csr_apb`` on pclk holds the shadow sets,
``INT_STATUS``, ``INT_ENABLE``, ``IND_ADDR`` and the snapshot copies, decodes every transfer and drives
``irq`` from a register. ``arx_csr_rx`` on rx_clk holds the settings in force and the snapshot capture
registers, muxes the per-slice values and asks the monitors for histogram bins. Every setting of the
units comes from ``arx_csr_rx``, and its reset value is the one given in the unit's own section and
in the register map.

Beside the settings in force (``active``), ``arx_csr_rx`` drives ``active_next``, the value that each
setting register takes at the coming edge: the reset value in reset, the shadow register in the
cycle that takes a commit of its set, and the setting in force otherwise. ``arx_csr`` brings out the
next values (``cfg_*_next``) of every field that a unit copies into a register of its own or builds
a registered product from. They feed the calibration copies, the sequencer thresholds, the detector
enable and limits, the timing-correction enable, gain and shift, the folded clock-loop gains, and
the adaptation bounds and steps. The top connects these units to the next values, so every such
register changes at the commit edge. The adaptation's main tap is not a copy of this kind: it takes
``cfg_main`` in force into the tap set at the edge after the commit, as the forced values are loaded
from the ``FORCE`` set in force, so that one commit reaches the tap set at one edge (Adaptation,
`Commit`_). The unit sections give their timing against the unit's own
ports. The shadow register reaches them through the same cut crossing as the settings in force, and
is stable for the same reason.

Three toggle handshakes run from pclk to rx_clk (``arx_handshake_src`` and ``arx_handshake_dst``):
commands, indirect reads and events. A request toggles the source's request register, the
destination compares the synchronized toggle with its last-seen register and answers by copying it
into its acknowledge register together with an ``ok`` bit, and the source takes the answer when the
synchronized acknowledge equals its request. The command request carries the commit mask and the
command bits. In the cycle that takes it, every named set is copied from the pclk shadow registers
into the registers in force, the snapshot capture registers load, and the command pulses leave one
cycle later. The shadow registers cannot move meanwhile, because the APB transfer that started the
request waits with PREADY low until the answer. The event loop requests again as soon as each answer
is in. Its rx_clk end ORs the events of every cycle into an accumulator and hands over and clears the
accumulator in the same cycle, so no event is lost, and the accumulator leaves reset with
``RX_RESET`` set.

While its reset is asserted, the rx_clk end keeps every last-seen and acknowledge register equal to
the synchronized request with ``ok`` low, so a resting toggle is never taken and every request is
answered with an error. On a pclk reset, ``arx_csr_apb`` raises a link-down level, and the rx_clk end
answers it by aligning in the same way. The pclk end then clears its toggles and registers, and drops
the link-down level only once every request toggle is 0 and every synchronized acknowledge has come
back equal to it. The idle flag of a handshake compares the acknowledge with the toggle before the
edge, so a toggle that the clear takes to 0 at that edge would otherwise count as cleared. The
rx_clk end keeps aligning for one edge after it sees the level fall, so a cleared toggle that arrives
at that edge is not taken either. The rx_clk end therefore takes requests again only from the
cleared toggles, whatever the clock ratio. Transfers wait with PREADY low until the link is up.
The synchronizer flops and the flop that holds the level for that extra edge are not reset.

``INT_STATUS``, ``INT_ENABLE`` and ``irq`` feed no rx_clk logic, so the pclk reset clears them
directly and ``irq`` falls even while rx_clk is stopped. The clear after the link-down acknowledge
clears ``INT_STATUS`` again, together with the registers that the rx_clk end reads.

PREADY and PSLVERR leave their registers through an AND with PSEL and PENABLE. A requester reset
drops PSEL at once, while ``arx_csr_apb`` sees its own reset only two or three edges later through
the synchronizer, so a ready registered for the cut transfer would otherwise show for a cycle outside
an access phase. A transfer whose PSEL falls before completion clears the transfer state at the next
edge, and a late answer of its handshake is ignored.

Monitors
--------

``arx_mon`` takes the delivered word, the corrected word with the final slicer's decisions and
errors two cycles later, the ingress saturation count and the detector's disagreement count.

.. list-table:: Monitor outputs
   :header-rows: 1

   * - output
     - changes at
   * - ``m_sat_event``
     - k, for the saturation count sampled at edge k
   * - ``m_prbs_lock``
     - k + 1, for the delivered word sampled at edge k
   * - ``m_word_count``, ``m_prbs_err_count``, ``m_sat_count``, ``m_disagree_count``, ``m_pe_count``
     - k + 2, for the delivered word sampled at edge k
   * - ``m_snr_sum``
     - k + 2 after the last sample of a window

Every counter adds under the word counter's enable, and the counts formed at earlier stages wait in
delay lines until their word reaches it. The ingress saturation count of a word arrives 35 cycles
before the word is on ``m_rx_data`` (``ARX_INGRESS_TO_DATA``) and the final slicer's errors 24
cycles before (``ARX_FINAL_TO_DATA``), and the detector gives its disagreement count in the cycle of
the word.

.. list-table:: Delay lines of the counters, 9 bits each
   :header-rows: 1

   * - count
     - stages
   * - saturated samples
     - 37
   * - disagreements
     - 2
   * - pseudo-errors, after the flag register
     - 25

A count of a word is at most ``LANES``, which 9 bits hold in every build. The lines are datapath
registers and are not reset. They refill long before a word can be counted again, because
``m_rx_valid`` stays low for thousands of cycles after a reset.

A lane counts as a pseudo-error when its final-slicer error has abs(e) >= P, with P relative to the
signal scale ``s_outer`` of the newest bank:

.. code-block:: text

   P = min((cfg_pe_thr x s_outer) >> 7, 255)

P is registered in every cycle, so a new scale applies one cycle after it reaches the monitor. The
other fields of the ``MON`` set (``cfg_prbs_sel``, ``cfg_hist_freeze``, ``cfg_snr_window`` and
``cfg_sat_thr``) pass one register at the monitor's input for the same reason, so the whole set
applies at the second edge after the commit's capture edge. The reset 32 applies as 24 at a scale of
96.

The PRBS checker forms the flags of a word in one XOR level from the word and the last 31 bits of
the previous valid word, and counts them with the shared flag-count cell (``arx_count``), as the
pseudo-error count does. The flag count of a word has ceil(log2(2 ``LANES``)) + 1 bits, which is 11
bits for the 576 bits of the 200G build. The word count is delayed to the edge of the flag count, so
the two counters hold the same words at every edge. Every counter is a 32-bit saturating counter
with a clear (``arx_mon_counter``).

The lane that the histograms and the SNR window take from the corrected word is drawn in every
cycle by a 16-bit Galois LFSR with the taps 0xB400, which steps once per cycle from 0xACE1 after
reset. With r the top w bits of the state, the lane is

.. code-block:: text

   L = (r LANES) >> w

A draw of 8 bits reaches every lane only while ``LANES`` is at most 256. At 288 lanes it never
draws lanes 9i + 8, whose samples come from slices 4, 13, 22 and 31, so w is 16 above 256 lanes.
The small and large builds keep w = 8 and the lane order that goes with it. Over one period of the
LFSR (65,535 cycles) every lane is drawn as below.

.. list-table:: Monitor lane draw
   :header-rows: 1

   * - build
     - w
     - draws of one lane per period
   * - small
     - 8
     - 768 to 1,024
   * - large
     - 8
     - 256 to 512
   * - 200G
     - 16
     - 227 to 228

Each histogram is a 256 x 32 one-port RAM behind ``arx_ram_sp``, which maps to the ASAP7 macro
``fakeram7_256x32`` in synthesis and is a behavioural model in simulation. An update reads its bin in
one slot and writes the incremented count in the next, and updates start every other cycle, so a
second update of the same bin always reads the first one's result and no bypass is needed. A
histogram read from the register file takes the slot of one update and answers two or three cycles
after its request. A clear writes 0 to one bin in every cycle for 256 cycles, and a read during it
pauses the clear for one cycle. An rx_clk reset starts a clear, because the RAMs are not reset.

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
   * - ``ingress_offset``, ``ingress_gain``
     - offsets and gains in force at the ingress (36 x 10 bits each)
   * - ``ingress_gain_tail``
     - gains in force at ingress lanes ``LANES`` - 4 to ``LANES`` - 1 (4 x 10 bits, lane
       ``LANES`` - 4 + i in bits [10i+9:10i]), which differ from ``ingress_gain`` of slices 32 to 35
       only for the word before the first word of a gain write
   * - ``adapt_commit``
     - accepted commit, high for one cycle
   * - ``adapt_coef``, ``adapt_level``, ``adapt_rho``
     - taps, targets and rho presented with the commit
   * - ``adapt_blind``
     - the adaptation window in progress is in the decision-free phase of rho
   * - ``table_version``
     - version bit of the newest table bank
