Floating-point model
====================

The floating-point model runs the receiver algorithm of argali-rx without quantization and gives the
reference curves that the RTL is judged against. It is written in Python with NumPy and SciPy
(``model/arx_float.py``) and reads the same channel tables as the C++ testbench.

.. code-block:: text

   python3 model/arx_float.py --sweep snr=15:22:0.5 --channel optical [--build 200g] [--out ser.csv]
   python3 model/arx_float.py --compare-detectors
   python3 model/arx_float.py --rho-study
   python3 model/arx_float.py --check-theory
   python3 model/arx_float.py --check-detectors
   python3 model/arx_float.py --jitter-study [--build 200g]
   python3 model/arx_float.py --jitter-study --build 200g --slope-weights=-8,9,-70,22,60,-24,9
   python3 model/arx_float.py --write-channels

Receiver algorithm
------------------

The transmitter sends PRBS7, PRBS15 or PRBS31 (``--pattern``, default 31). Each pair of bits is a
symbol, the first bit of the pair is the first bit of the Gray code, and the Gray code of the interface
specification gives the level index. Symbols go through the channel at the sampling phase of the
clock loop, and white Gaussian noise is added to every baud-rate sample.

The link runs in words of ``LANES`` symbols and in adaptation windows of 512 words. ``--build``
selects the word size and the other settings of one build from the table below, and ``--lanes`` sets
another word size. Without either the model runs the large build. The pulse responses, the noise and
the jitter are defined in UI in every build, as in the testbench, so a build changes the number of
symbols in a word and nothing of the channels. A cycle is one word in every build.

.. list-table:: Build settings
   :header-rows: 1

   * - setting
     - small
     - large
     - 200G
   * - ``LANES``
     - 72
     - 144
     - 288
   * - loop delay, cycles
     - 9
     - 9
     - 9
   * - slew limit of the phase code, codes per cycle
     - 4
     - 4
     - 8
   * - saturation limit of an adaptation window
     - 16,384
     - 16,384
     - 32,768
   * - timing-correction gain and shift
     - 266, 15
     - 133, 15
     - 67, 15
   * - clock-loop shifts kp and ki in acquisition
     - 12, 18
     - 12, 18
     - 13, 19
   * - clock-loop shifts kp and ki in tracking
     - 11, 18
     - 11, 18
     - 12, 21
   * - frequency-detector shift in acquisition
     - 0
     - 0
     - 0

The 200G clock-loop shifts are those that the `Loop-gain study`_ below recommends. The loop delay,
the slew limit, the timing correction and the clock-loop shifts are used by the loop-gain study
alone. The adaptation runs with the same shifts in every build.

Every window is sampled at one phase, equalized with one coefficient set and sliced with
one set of targets and rho. These are the values committed at the end of the window before, so the
expected-value table travels with the window as the table version travels with the word in the RTL.

Equalizer and adaptation
~~~~~~~~~~~~~~~~~~~~~~~~

The equalizer has 16 taps (c[-4] to c[11]), and equalized lane n is sample n - 4. The taps, the four
level targets T and the detector postcursor rho are adapted by the sign-sign LMS of the Adaptation
section of the microarchitecture, with the same signs, pins, windows, cap, shifts, decimation and
window rules and without quantization. One lane of each word is drawn at random (by a NumPy
generator, not the LFSR) and moves the integrators with its slicer error e = y - E[p][d], where
E[p][d] = T[d] + rho T[p]:

.. code-block:: text

   c[k] = c[k] - step_c sgn(e) sgn(x[m - k])        (k = -4 .. 11, k /= 0)
   T[d] = T[d] + step_t sgn(e)
   rho  = rho  + step_r sgn(e) sgn(T[p])

Here x[m - k] is the sample that tap k multiplies for that lane, and sgn(x) is +1 for x >= 0. The main
tap is held at 1.0, c[-1] and c[+1] are clamped to their windows after each sample, and so is rho to
0 and its cap. Every sample of a window sees the values committed at its start, so the updates of a
window are summed and kept or dropped at its end. A window is discarded, and moves nothing, when a
level was decided fewer times than the least count among its samples or when more of its lanes
saturated than the limit allows. A lane saturates when its sample lies outside the 8-bit ADC range (at
or above 126.5 LSB or below -127.5 LSB, with the outer level at 96 LSB as in the testbench). The model
does not quantize, so its published values are the integrators themselves and are not truncated.

Adaptation starts with a blind phase of 8 qualifying windows (``--blind-windows``), as in the RTL. In
a blind window the taps and targets hold, and each taken sample moves rho by its neighbouring
equalizer outputs alone:

.. code-block:: text

   u   = (y[n] - rho y[n-1]) / LSB
   rho = rho + min(2^-(12 + s) abs(u), 1/128) sgn(u) sgn(y[n-1])

Here s is the blind shift (``--blind-shift``, default 5), LSB is the target LSB, and sgn(u) is 0 for
u = 0.

.. list-table:: Adaptation settings
   :header-rows: 1

   * - setting
     - option
     - default
     - float step or value
   * - tap shifts, acquisition and tracking
     - ``--tap-shifts``
     - 5, 8
     - 2^-shift x 1/256
   * - target shifts
     - ``--level-shifts``
     - 5, 8
     - 2^-shift target LSB (1/32 of a level unit)
   * - rho shifts
     - ``--rho-shifts``
     - 6, 9
     - 2^-shift x 1/128
   * - window, least count of a level, saturation limit
     - ``--window``, ``--level-min``, ``--sat-max``
     - 512, 32, that of the build
     - as in the RTL
   * - windows of c[-1] and c[+1]
     - ``--pre-window``, ``--post-window`` (``--pre``, ``--post`` for one value)
     - 0:0, 0:0
     - tap units
   * - rho cap and preset
     - ``--rho-max``, ``--rho-preset``
     - 0.75, 0
     -
   * - blind phase, windows and shift
     - ``--blind-windows``, ``--blind-shift``
     - 8, 5
     - 2^-(12 + shift) per target LSB of u, at most 1/128
   * - groups held
     - ``--freeze``
     - none
     - ``taps``, ``levels``, ``rho``

The clock loop is a first-order stand-in. After each window the phase moves by 0.05 UI times the
mean timing-detector output ``e[n] (d[n-1] - d[n+1])`` of the window (``--phase-gain``), so it settles
where that mean is zero, as the loop of the RTL does. It has no code quantization and no jitter.

A link starts cold at 32 dB (``--start-snr``), as the testbench sweep does. The clock loop runs alone
for 16,384 cycles (``--lock-cycles``), adaptation then runs 131,072 cycles at the acquisition shifts
(``--acquisition``) and 32,768 cycles at the tracking shifts (``--settle``), and the points of a sweep
follow in turn on the same link at the tracking shifts. Each point is counted from its first window
(``--point-settle``, default 0). A cycle is one word. The acquisition is longer than the adaptation
stage of the sequencer, so that all three channels have converged before counting.

Presets are the reset values of the RTL (taps 0 apart from the main tap, targets -96, -32, 32 and 96
LSB, rho 0). ``--rho-preset`` sets another rho preset, as firmware can with a force.

``--equalizer solved`` replaces the adaptation by a direct least-squares solve at the lock point,
which the clock-loop delay study below also uses.

Slicer and detectors
~~~~~~~~~~~~~~~~~~~~

The slicer compares y with the thresholds ``(T[k] + T[k+1]) / 2 + rho T[p]`` for the previous
decision p. The chain of previous decisions is resolved exactly, by a parallel prefix over the
four-entry maps. The sequence detector is a four-state Viterbi on the E table of each symbol's window
with squared-distance branch metrics, and it is run in two forms:

.. list-table::
   :header-rows: 1

   * - form
     - trellis
     - column
   * - sliding block
     - windows of 12 acquisition, 18 decided and 12 truncation symbols, each started with equal path
       metrics and traced back from its best end state
     - ``ser_detector``, the algorithm of the RTL
   * - full length
     - one trellis over the whole counted run, started with equal path metrics and traced back once
       from the best state at its end
     - ``ser_viterbi``, the reference

Ties go to the lowest state in both forms. The full-length detector is vectorized by cutting the
trellis into blocks of 128 steps. The min-plus products of the blocks give the path metrics at the
block starts, the blocks are then run again from those metrics, and the single traceback composes
the survivor maps of the blocks. This gives the same decisions as a sequential Viterbi.
``--check-detectors`` compares both forms with plain sequential Viterbi code on 20,011 symbols at rho
0, 0.5 and 0.75, with a new table after each 2,100 symbols, and fails on any difference. It
passes.

Channel tables
--------------

The three channel tables are in ``dv/tests/cases`` (``channel_flat.txt``, ``channel_postcursor.txt``
and ``channel_optical.txt``). They are generated by ``python3 model/arx_float.py --write-channels``
and say so in their first line. Lines are plain text, and anything after ``#`` is a comment.

.. list-table:: Table format
   :header-rows: 1

   * - line
     - meaning
   * - ``levels l0 l1 l2 l3``
     - nominal transmitted level of level index 0 to 3
   * - ``oversample N``
     - table points per UI (64)
   * - ``cursor i``
     - table index of the main-cursor sampling instant
   * - ``pulse``
     - followed by one value per line, the received pulse p(t) at t = (index - cursor) / N UI

Values between points are interpolated linearly, and the pulse is zero outside the table. Every table
covers -8 to +18 UI and is tapered to zero over the first and last UI.

.. list-table:: Channels
   :header-rows: 1

   * - channel
     - levels
     - pulse
     - cursors -1, 0, +1, +2
   * - flat
     - -3, -1, 1, 3
     - raised cosine, roll-off 0.3
     - 0, 1, 0, 0
   * - postcursor
     - -3, -1, 1, 3
     - raised cosine plus 0.5 of it delayed by one UI
     - 0, 1, 0.5, 0
   * - optical
     - -3, -1.1, 0.9, 2.6
     - raised cosine through a 4th-order Bessel low-pass at 0.5 baud and a first-order pole at
       0.35 baud, cursor at the peak
     - 0.165, 1, 0.216, 0.007

SNR and theoretical SER
-----------------------

SNR is the mean signal power at the ADC input over the noise variance. The signal power is taken at
the cursor phase for independent, equally likely levels:

.. code-block:: text

   P = var(l) sum p(k)^2 + mean(l)^2 (sum p(k))^2        (k integer UI offsets from the cursor)

which is 5 for the flat channel. The testbench uses the same definition, and every table states its
P in a comment. The scale of the pulse cancels in the ratio.

The theoretical SER of PAM4 with equally spaced levels in AWGN is

.. code-block:: text

   SER = 1.5 Q(sqrt(SNR / 5)) = 0.75 erfc(sqrt(SNR / 10))          (SNR linear)

and is 2e-4 at 18.225 dB. ``--check-theory`` draws ideal PAM4 decisions in AWGN at 14 dB (2 million
symbols) and 17 dB (8 million symbols). It fails with a non-zero exit when either count is more than
4.5 standard deviations from the formula, or when twice the formula is not rejected. The column
``ser_theory`` of a sweep is this formula on every channel, so on the optical channel it is the
equal-level reference and not a bound.

SER sweep
---------

A sweep runs one point per SNR on one link. A point adds windows until both the slicer and the
sliding-block detector have counted at least 400 errors or the cap (``--max-symbols``, default 8
million) is reached. A column that has run a quarter of the cap and is projected to count fewer than
200 errors by the cap stops the point once the other column is done. The full-length detector then
runs once over all the symbols of the point. For each column the required SNR at SER 2e-4 is found by
linear interpolation of log10(SER) against SNR between the two points around 2e-4 that counted at
least 400 errors in that column.

.. list-table:: Sweep output columns
   :header-rows: 1

   * - column
     - meaning
   * - ``snr_db``
     - SNR of the point, dB
   * - ``ser_slicer``, ``ser_detector``, ``ser_viterbi``
     - SER of the tentative decisions, the sliding-block detector and the full-length detector
   * - ``ser_theory``
     - 0.75 erfc(sqrt(SNR / 10))
   * - ``errors_slicer``, ``errors_detector``, ``errors_viterbi``
     - errors counted
   * - ``symbols``
     - symbols counted
   * - ``ok_slicer``, ``ok_detector``
     - 1 when the column counted at least 400 errors
   * - ``disagree``
     - fraction of symbols where the sliding-block and full-length decisions differ
   * - ``rho``, ``phase_ui``
     - rho and sampling phase at the end of the point
   * - ``discarded``
     - adaptation windows discarded since the cold start

The sweeps below were run with ``python3 model/arx_float.py --sweep snr=15:22:0.5 --channel C`` and
the default seed, and with ``--lanes 72`` or ``--equalizer solved`` where the row says so. The rows
of the 200G build were run with ``--build 200g`` added, which is the command of ``make float-sweep
BUILD=200g CHANNEL=C``. Each sweep took 6 to 8 minutes on one core. The flat and optical rows of the
large and the 200G build were run on the present revision, the large-build rows with ``--build
large`` (``make float-sweep CHANNEL=C``), and these gave the same figures as the earlier runs. The
other rows were not run again. The points from 19 dB up on the flat channel (19.5 dB in the 200G
build), from 19.5 dB up on the postcursor channel and from 20 dB up on the optical channel count
fewer than 400 detector errors and are not used for the detector columns. The sliding-block and
full-length decisions did not differ in any point, and no adaptation window was discarded.

.. list-table:: Required SNR at SER 2e-4, with adaptation
   :header-rows: 1

   * - channel
     - detector
     - full length
     - slicer
     - theory
     - rho
     - lock phase, UI
   * - flat
     - 18.228 dB
     - 18.228 dB
     - 18.229 dB
     - 18.225 dB
     - 0.001
     - -0.001
   * - optical
     - 18.692 dB
     - 18.692 dB
     - 19.500 dB
     - 18.225 dB
     - 0.428
     - -0.205
   * - optical, ``--lanes 72``
     - 18.710 dB
     - 18.710 dB
     - 19.533 dB
     - 18.225 dB
     - 0.435
     - -0.208
   * - optical, ``--equalizer solved``
     - 18.720 dB
     - 18.720 dB
     - 19.516 dB
     - 18.225 dB
     - 0.429
     - -0.205
   * - postcursor
     - 18.410 dB
     - 18.410 dB
     - 19.424 dB
     - 18.225 dB
     - 0.498
     - 0.001
   * - flat, 200G build
     - 18.257 dB
     - 18.257 dB
     - 18.257 dB
     - 18.225 dB
     - 0.001
     - -0.001
   * - optical, 200G build
     - 18.737 dB
     - 18.737 dB
     - 19.495 dB
     - 18.225 dB
     - 0.429
     - -0.205

rho and the lock phase are those at the 18.5 dB point. On the flat channel the model is 0.003 dB
from the theory, which is within the spread of 400-error points. The optical row with 72 lanes samples
one lane in 72 for adaptation, as the small build does, and is the reference for the small-build
sweep. On the optical channel the adapted equalizer does as well as the direct least-squares solve,
within the spread of the points.

The 200G build lies 0.029 dB (flat) and 0.045 dB (optical) above the large build. A point of 400 to
500 errors has a spread of about 5 percent in SER, which is about 0.03 dB at this slope, so the
differences are one to two spreads and the word size moves the reference by no more than about
0.05 dB. On the flat channel the two 200G points around 2e-4 (18 and 18.5 dB, 500 and 451 errors) lie
1.6 and 1.1 standard deviations above the formula. The optical row of the 200G
build is the float-model reference of the 200G accuracy target.

``--check-theory`` was run with the default seed and passed. At 14 dB it counted 37,636 errors in 2
million symbols against 37,502 expected (bound 871), and at 17 dB 9,316 in 8 million against 9,272
(bound 433). Twice the formula was rejected at both SNRs.

Sliding block against full length
---------------------------------

``--compare-detectors`` brings one link up per case as for a sweep, moves it to the case's SNR and
counts 10 million symbols (``--symbols``) with adaptation running. Every decision of the
sliding-block detector is compared with the full-length decision of the same symbol. The command
fails when a case differs in 1 in 100,000 symbols or more. In the cap cases rho is forced to 0.75 and
frozen while the taps and targets adapt. In the first of them c[+1] keeps its window of 0, so the
equalized postcursor stays near 0.5 and the detector's table does not match the signal. In the second
c[+1] may move within -0.5 to 0.5, so the equalizer raises the postcursor to rho, which is the case of
finding R4 of the design review.

.. list-table:: Sliding-block against full-length decisions, 10,026,972 symbols per case
   :header-rows: 1

   * - channel
     - case
     - SNR, dB
     - rho
     - SER sliding block
     - SER full length
     - SER slicer
     - decisions that differ
   * - flat
     - adapted
     - 18.2
     - 0.001
     - 2.12e-4
     - 2.12e-4
     - 2.12e-4
     - 0
   * - optical
     - adapted
     - 18.7
     - 0.429
     - 2.06e-4
     - 2.06e-4
     - 6.78e-4
     - 0
   * - postcursor
     - adapted
     - 18.4
     - 0.499
     - 2.11e-4
     - 2.11e-4
     - 1.06e-3
     - 0
   * - postcursor
     - rho at the cap, c[+1] at 0
     - 18.4
     - 0.750
     - 2.85e-3
     - 2.85e-3
     - 1.95e-2
     - 1 (1.0e-7)
   * - postcursor
     - rho at the cap, c[+1] free
     - 18.4
     - 0.750
     - 3.27e-4
     - 3.27e-4
     - 3.13e-3
     - 0

Every case is under the 1 in 100,000 of the requirements. The cases were run as
``python3 model/arx_float.py --compare-detectors --cases flat:18.2,optical:18.7`` and
``python3 model/arx_float.py --compare-detectors --cases
postcursor:18.4,postcursor:18.4:cap,postcursor:18.4:cap-open``, which took 4 and 6 minutes on one
core each. Without ``--cases`` the command runs all five.

rho from a preset
-----------------

``--rho-study`` starts a link at the given SNR from a rho preset and prints rho, the phase and the
slicer SER at intervals of 8,192 cycles while rho adapts with the rest. The clock loop runs alone for
16,384 cycles first, the cycles below are counted from the start of adaptation, and the acquisition
shifts hold for the first 131,072 cycles. The first two rows are the float values for the two runs of
finding R5 of the design review, and c[+1] stays in its window of 0 in all rows.

.. list-table:: rho against adaptation cycles
   :header-rows: 1

   * - channel
     - SNR, dB
     - preset
     - blind windows
     - 8,192
     - 16,384
     - 32,768
     - 65,536
     - 131,072
     - 262,144
     - mean of the last eighth
   * - postcursor
     - 18.4
     - 0
     - 8
     - 0.4425
     - 0.4767
     - 0.4921
     - 0.5016
     - 0.5089
     - 0.4986
     - 0.4999
   * - flat
     - 18.2
     - 0.25
     - 8
     - 0.0640
     - 0.0150
     - 0.0048
     - 0.0002
     - 0.0074
     - 0.0003
     - 0.0008
   * - postcursor
     - 32
     - 0
     - 8
     - 0.4544
     - 0.4849
     - 0.4966
     - 0.5010
     - 0.5035
     - 0.4993
     - 0.4998
   * - postcursor
     - 18.4
     - 0
     - 0
     - 0.0364
     - 0.0503
     - 0.0803
     - 0.2363
     - 0.5081
     - 0.4985
     - 0.4999
   * - postcursor
     - 32
     - 0
     - 0
     - 0.0138
     - 0.0089
     - 0.0031
     - 0.0226
     - 0.0890
     - 0.0831
     - 0.0825

On the postcursor channel rho reaches 0.44 by the end of the blind phase and 0.49 within 32,768
cycles, and it settles at 0.50, the rho of the direct least-squares solve (0.499), at 18.4 dB and at
32 dB alike. On the flat channel rho falls from 0.25 to under 0.02 within 16,384 cycles and then
stays within 0.01 of 0. The last two rows turn the blind phase off. The decision-directed update alone
took about 80,000 cycles at 18.4 dB, with a slicer SER near 0.38 and a phase drift of up to 0.13 UI
until then, and at 32 dB it did not converge, leaving rho at 0.083 and the slicer SER at 0.375 after
262,144 cycles.

The first three rows were run with ``python3 model/arx_float.py --rho-study --rho-cases
postcursor:18.4:0,flat:18.2:0.25,postcursor:32:0`` (4 minutes on one core), and the last two with
``--rho-study --blind-windows 0 --rho-cases postcursor:18.4:0,postcursor:32:0``. Without
``--rho-cases`` the command runs the first two rows.

Clock-loop delay study
----------------------

The study closes a clock loop around the model to find how much loop delay the jitter target allows.
The timing detector is ``u[n] = e[n] (d[n-1] - d[n+1])`` on slicer decisions, summed over a word of
``LANES`` symbols. The word sum is divided by the measured detector gain, so the loop works on an
estimate of the timing error in UI. Once per word the proportional-integral filter adds ``g_p x
estimate + f`` to a phase accumulator, with ``f += g_i x estimate``. The code moves by the rounded
accumulator, at most 4 codes of 1/64 UI per word, and the remainder stays. A code change takes effect
on the word sampled D words after the word whose detector sum produced it, so D is the total loop
delay in words. The RTL has D = 9.

The channel is sampled at the per-symbol phase error by interpolation in the table. The data phase
carries +150 ppm and, in the jitter case, a sinusoid of 0.2 UIpp at 1/20,000 of the symbol rate. The
reference run has 150 ppm alone with the same data, noise and gains. The equalizer and targets are the
solved ones at the lock point and stay fixed. Each run starts with the frequency accumulator at the
offset, discards its first 600 words, and counts 3 million symbols less that. SER is taken from the
12/18/12 detector, and the slicer ratio is listed beside it. The SNR is the one at which the
detector SER is about 2e-4 without jitter (18.3 dB flat, 18.7 dB optical, 18.4 dB postcursor).

For every D the gains are chosen as follows. g_p runs over quarter-octave steps from 1 to 2^-10 and
g_i over half-octave steps from g_p / 2 to g_p / 4096. Pairs that are unstable or whose closed-loop
jitter transfer peaks above 3 dB (linear model with the loop delay) are dropped. The rest are ranked
by a predicted rms error (residual tone, detector noise through the loop, code quantization), the best
three are simulated for 2,000 words, and the pair with the lowest measured rms error is used. g_p and
g_i are normalized, so a gain of 1 corrects the whole estimated error in one word. The detector gain
gives the conversion to the RTL's shifts. On the flat channel it is 653 per UI per word for
``LANES`` 144 and 326 for 72, with e in units of the table levels (outer level 3). With e in ADC LSB
(outer level 96 LSB) these are 32 times larger, so g_p = 0.125 at ``LANES`` 144 is a code step of
about 2^-11.4 per unit of the detector sum.

The ratio is the jitter SER over the reference SER, and the rms columns give the sampling error
about the lock point. Every SER in the tables counts at least 400 errors.

.. list-table:: Flat channel, SER ratio against loop delay
   :header-rows: 1

   * - channel
     - LANES
     - D
     - g_p
     - g_i
     - peaking, dB
     - SER jitter
     - SER reference
     - ratio
     - slicer ratio
     - rms jitter, UI
     - rms reference, UI
   * - flat
     - 144
     - 4
     - 0.21
     - 0.00029
     - 2.63
     - 2.44e-04
     - 1.98e-04
     - 1.23
     - 1.23
     - 0.0178
     - 0.0088
   * - flat
     - 144
     - 5
     - 0.149
     - 0.000205
     - 1.63
     - 3.07e-04
     - 1.99e-04
     - 1.54
     - 1.54
     - 0.0235
     - 0.0084
   * - flat
     - 144
     - 6
     - 0.125
     - 0.000173
     - 1.90
     - 3.80e-04
     - 1.97e-04
     - 1.93
     - 1.93
     - 0.0278
     - 0.0083
   * - flat
     - 144
     - 7
     - 0.105
     - 0.000145
     - 1.85
     - 5.05e-04
     - 1.98e-04
     - 2.55
     - 2.55
     - 0.0330
     - 0.0082
   * - flat
     - 144
     - 8
     - 0.0884
     - 0.000122
     - 1.58
     - 7.47e-04
     - 1.97e-04
     - 3.79
     - 3.79
     - 0.0394
     - 0.0081
   * - flat
     - 144
     - 9
     - 0.0884
     - 0.000122
     - 2.92
     - 7.86e-04
     - 1.96e-04
     - 4.02
     - 4.02
     - 0.0404
     - 0.0082
   * - flat
     - 144
     - 10
     - 0.0743
     - 0.000103
     - 2.23
     - 1.29e-03
     - 1.95e-04
     - 6.61
     - 6.60
     - 0.0488
     - 0.0081
   * - flat
     - 144
     - 12
     - 0.0625
     - 8.63e-05
     - 2.45
     - 2.71e-03
     - 1.96e-04
     - 13.81
     - 13.81
     - 0.0613
     - 0.0080
   * - flat
     - 144
     - 16
     - 0.00232
     - 1.6e-06
     - 1.46
     - 5.35e-03
     - 1.95e-04
     - 27.50
     - 27.50
     - 0.0733
     - 0.0077
   * - flat
     - 144
     - 20
     - 0.00232
     - 1.6e-06
     - 1.47
     - 5.51e-03
     - 1.94e-04
     - 28.43
     - 28.43
     - 0.0738
     - 0.0077
   * - flat
     - 144
     - 24
     - 0.00232
     - 1.6e-06
     - 1.48
     - 5.64e-03
     - 1.95e-04
     - 28.97
     - 28.97
     - 0.0742
     - 0.0077
   * - flat
     - 72
     - 4
     - 0.149
     - 0.00657
     - 2.82
     - 1.96e-04
     - 1.92e-04
     - 1.02
     - 1.02
     - 0.0092
     - 0.0075
   * - flat
     - 72
     - 5
     - 0.125
     - 0.00391
     - 2.71
     - 2.03e-04
     - 1.89e-04
     - 1.07
     - 1.07
     - 0.0109
     - 0.0072
   * - flat
     - 72
     - 6
     - 0.125
     - 0.00195
     - 2.99
     - 2.12e-04
     - 1.90e-04
     - 1.11
     - 1.11
     - 0.0135
     - 0.0072
   * - flat
     - 72
     - 7
     - 0.0884
     - 0.00195
     - 2.83
     - 2.33e-04
     - 1.89e-04
     - 1.23
     - 1.23
     - 0.0163
     - 0.0068
   * - flat
     - 72
     - 8
     - 0.0884
     - 0.000122
     - 1.58
     - 2.61e-04
     - 1.89e-04
     - 1.38
     - 1.38
     - 0.0196
     - 0.0065
   * - flat
     - 72
     - 9
     - 0.0884
     - 0.000122
     - 2.92
     - 2.64e-04
     - 1.87e-04
     - 1.42
     - 1.42
     - 0.0197
     - 0.0067
   * - flat
     - 72
     - 10
     - 0.0743
     - 0.000103
     - 2.23
     - 3.06e-04
     - 1.89e-04
     - 1.62
     - 1.62
     - 0.0231
     - 0.0064
   * - flat
     - 72
     - 12
     - 0.0625
     - 8.63e-05
     - 2.45
     - 3.68e-04
     - 1.89e-04
     - 1.95
     - 1.95
     - 0.0275
     - 0.0063
   * - flat
     - 72
     - 16
     - 0.0442
     - 6.1e-05
     - 2.02
     - 7.51e-04
     - 1.88e-04
     - 4.00
     - 4.00
     - 0.0399
     - 0.0061
   * - flat
     - 72
     - 20
     - 0.0372
     - 3.63e-05
     - 2.58
     - 1.29e-03
     - 1.87e-04
     - 6.91
     - 6.91
     - 0.0492
     - 0.0060
   * - flat
     - 72
     - 24
     - 0.0312
     - 3.05e-05
     - 2.77
     - 2.81e-03
     - 1.86e-04
     - 15.14
     - 15.14
     - 0.0624
     - 0.0059

.. list-table:: Optical and postcursor channels
   :header-rows: 1

   * - channel
     - LANES
     - D
     - g_p
     - g_i
     - peaking, dB
     - SER jitter
     - SER reference
     - ratio
     - slicer ratio
     - rms jitter, UI
     - rms reference, UI
   * - optical
     - 144
     - 5
     - 0.149
     - 0.00029
     - 1.66
     - 3.32e-04
     - 2.18e-04
     - 1.52
     - 1.43
     - 0.0237
     - 0.0086
   * - optical
     - 144
     - 9
     - 0.0884
     - 0.000122
     - 2.92
     - 6.90e-04
     - 2.11e-04
     - 3.28
     - 2.81
     - 0.0407
     - 0.0083
   * - optical
     - 72
     - 5
     - 0.125
     - 0.00391
     - 2.71
     - 2.24e-04
     - 2.08e-04
     - 1.07
     - 1.05
     - 0.0111
     - 0.0076
   * - optical
     - 72
     - 9
     - 0.0884
     - 0.000122
     - 2.92
     - 2.87e-04
     - 2.06e-04
     - 1.40
     - 1.26
     - 0.0198
     - 0.0069
   * - postcursor
     - 144
     - 5
     - 0.149
     - 0.000205
     - 1.63
     - 3.36e-04
     - 2.26e-04
     - 1.49
     - 1.29
     - 0.0237
     - 0.0088
   * - postcursor
     - 144
     - 9
     - 0.0884
     - 0.000122
     - 2.92
     - 6.59e-04
     - 2.22e-04
     - 2.97
     - 2.23
     - 0.0406
     - 0.0084
   * - postcursor
     - 72
     - 5
     - 0.125
     - 0.00391
     - 2.71
     - 2.35e-04
     - 2.20e-04
     - 1.07
     - 1.01
     - 0.0114
     - 0.0079
   * - postcursor
     - 72
     - 9
     - 0.0884
     - 0.000122
     - 2.92
     - 2.91e-04
     - 2.14e-04
     - 1.36
     - 1.17
     - 0.0199
     - 0.0072

Feed-forward correction
~~~~~~~~~~~~~~~~~~~~~~~

At D = 9 the study also corrects the equalized samples for the timing error that the loop leaves.
The word's detector sum, divided by the detector gain, estimates the word's residual error tau. Every
sample of the word is corrected by ``y - tau x slope[n]``, where slope[n] is the derivative of the
equalized pulse at offsets -3 to +3 applied to the targets of the tentative decisions around n. The
corrected samples go through the 12/18/12 detector again, and the SER is counted there. The estimate is taken from
one word, or averaged over 3 or 5 words centred on it, which delays the data by one or two words more
but adds nothing to the loop delay.

.. list-table:: Feed-forward correction at D = 9
   :header-rows: 1

   * - channel
     - LANES
     - ratio without correction
     - words averaged
     - SER jitter
     - SER reference
     - ratio
   * - flat
     - 144
     - 4.02
     - 1
     - 2.24e-04
     - 2.02e-04
     - 1.11
   * - flat
     - 144
     - 4.02
     - 3
     - 2.07e-04
     - 1.95e-04
     - 1.06
   * - flat
     - 144
     - 4.02
     - 5
     - 2.06e-04
     - 1.94e-04
     - 1.07
   * - flat
     - 72
     - 1.42
     - 1
     - 2.11e-04
     - 1.95e-04
     - 1.08
   * - flat
     - 72
     - 1.42
     - 3
     - 2.00e-04
     - 1.90e-04
     - 1.05
   * - flat
     - 72
     - 1.42
     - 5
     - 1.93e-04
     - 1.87e-04
     - 1.04
   * - optical
     - 144
     - 3.28
     - 1
     - 2.54e-04
     - 2.28e-04
     - 1.11
   * - optical
     - 144
     - 3.28
     - 3
     - 2.35e-04
     - 2.18e-04
     - 1.08
   * - optical
     - 144
     - 3.28
     - 5
     - 2.31e-04
     - 2.10e-04
     - 1.10
   * - optical
     - 72
     - 1.40
     - 1
     - 2.44e-04
     - 2.33e-04
     - 1.04
   * - optical
     - 72
     - 1.40
     - 3
     - 2.22e-04
     - 2.14e-04
     - 1.04
   * - optical
     - 72
     - 1.40
     - 5
     - 2.15e-04
     - 2.08e-04
     - 1.03
   * - postcursor
     - 144
     - 2.97
     - 1
     - 2.64e-04
     - 2.43e-04
     - 1.08
   * - postcursor
     - 144
     - 2.97
     - 3
     - 2.47e-04
     - 2.28e-04
     - 1.09
   * - postcursor
     - 144
     - 2.97
     - 5
     - 2.45e-04
     - 2.22e-04
     - 1.11
   * - postcursor
     - 72
     - 1.36
     - 1
     - 2.70e-04
     - 2.58e-04
     - 1.05
   * - postcursor
     - 72
     - 1.36
     - 3
     - 2.31e-04
     - 2.29e-04
     - 1.01
   * - postcursor
     - 72
     - 1.36
     - 5
     - 2.27e-04
     - 2.26e-04
     - 1.00

Conclusion
~~~~~~~~~~

In the large build the ratio stays under 2 only for D of 6 or less, and D = 6 (ratio 1.93) leaves
no margin. The tone turns by 0.045 rad per word, and at D = 9 the loop can reject little of it, so
the sampling error is 0.040 UI rms against 0.008 UI without jitter and the ratio is 3.0 to 4.0 on the
three channels. Past D = 12 the best loop does not track the tone at all (error about 0.074 UI rms,
close to the 0.071 UI rms of the tone itself). The small build turns by half as much per word and
meets the target up to D = 12, with a ratio of 1.4 at D = 9.

The feed-forward correction at D = 9 brings the large build to a ratio of 1.1 or less on all three
channels, with the estimate from a single word or averaged over three. Note that the gains of the
table are on a quarter-octave grid, while the RTL has power-of-two shifts and a detector gain that
follows the signal level, so its loop gain can sit up to a factor of 1.4 from the chosen value.

The table was produced with ``python3 model/arx_float.py --jitter-study`` (flat channel, both word
sizes, about 21 minutes on one core beside other runs) and ``python3 model/arx_float.py --jitter-study --study-channels
optical,postcursor`` (D = 5 and 9, about 12 minutes), each with the default seed.

Loop-gain study
---------------

``--jitter-study --build B`` (``make jitter-study BUILD=B``) closes the loop filter of the RTL around
the model at the word size, loop delay and slew limit of build B, in its own shifts, and corrects the
samples as the timing correction of the RTL does at the build's gain. The data phase, the tone, the
offset of 150 ppm, the solved equalizer, the SNRs, the run of 3 million symbols and the first 600
words that are not counted are those of the clock-loop delay study above. The loop starts locked,
with F at the offset, so the study covers tracking. The frequency detector, the frequency hold and
the lock tests are not modeled.

The word's detector sum is taken in ADC LSB with the outer targets at -96 and 96, where the signal
scale G of the loop filter is exactly 1. The loop filter is that of the Loop filter section of the
microarchitecture, without the two-term folding of G:

.. code-block:: text

   A     = R + TED 2^-kp + F
   F'    = sat(F + TED 2^-ki)                    (8 codes per cycle)
   step  = min(max(floor(A), -L), L)             (L the slew limit)
   R'    = sat(A - step)                         (128 codes)

A takes F before the word's own update, so the integral path has one cycle more delay than the
proportional path. With Kd the detector gain in LSB per code of static error, the linear loop is

.. code-block:: text

   L(z) = z^-D (g_p + g_i z^-1 / (1 - z^-1)) / (1 - z^-1),     g_p = Kd 2^-kp,  g_i = Kd 2^-ki

Peaking is the largest closed-loop jitter transfer L / (1 + L), the margin is the factor on both
gains at which the loop becomes unstable, and the tone pass is the magnitude of 1 / (1 + L) at the
tone, which turns 2 pi ``LANES`` / 20,000 rad per cycle (0.090 rad at 288 lanes).

The correction is that of the Timing correction section of the microarchitecture:

.. code-block:: text

   S(w)    = TED(w-1) + TED(w) + TED(w+1)
   h       = (g x 63) >> 6
   t(w)    = sat_16(floor(S(w) h / 2^s))
   c[i][j] = sat_8(floor(t(w) (T[j] - T[i]) / 256))
   y'[n]   = y[n] + c[d[n-1]][d[n+1]]

The reciprocal of the signal scale is 63, its value at outer targets of -96 and 96. The decisions
are the loop's tentative decisions, and the corrected samples go through the 12/18/12 detector. The
model's ADC does not clip, so no lane is passed on uncorrected as a clipped lane is in the RTL. The
sampling error after the correction is the loop's error plus t(w) / 256 UI. Every run also gives the
float correction of the delay study (slopes at offsets -3 to +3, the exact detector gain and an
estimate over 3 words) at the tracking resets, for comparison.

The word sum doubles with the word. Kd is 326.4, 304.3 and 290.3 per code on the flat, optical and
postcursor channels at 144 lanes and 652.8, 608.6 and 580.6 at 288 lanes, so a shift of kp at 288
lanes gives the same loop per cycle as kp - 1 at 144 lanes.

The tables below were produced on the present revision with ``python3 model/arx_float.py
--jitter-study --build 200g --study-channels C`` and the default seed, one channel per process.
``make jitter-study BUILD=200g`` runs the same command for the three channels in turn, and every
channel's rows depend on its own seeds alone. Each channel took
about 17 minutes on one core beside other runs. Every SER counts at least 400 errors.

.. list-table:: Linear loop of the 200G build at D = 9, flat channel
   :header-rows: 1

   * - kp
     - ki
     - g_p
     - g_i
     - peaking, dB
     - margin, dB
     - tone pass
   * - 11
     - 18 to 22
     - 0.319
     - 0.0025 to 0.00016
     - unstable
     -
     -
   * - 12
     - 18
     - 0.159
     - 0.0025
     - 22.4
     - 0.80
     - 0.88
   * - 12
     - 19
     - 0.159
     - 0.0012
     - 19.6
     - 1.06
     - 0.83
   * - 12
     - 20
     - 0.159
     - 0.00062
     - 18.6
     - 1.17
     - 0.81
   * - 12
     - 21
     - 0.159
     - 0.00031
     - 18.2
     - 1.22
     - 0.79
   * - 12
     - 22
     - 0.159
     - 0.00016
     - 18.0
     - 1.25
     - 0.79
   * - 13
     - 19
     - 0.080
     - 0.0012
     - 3.5
     - 6.82
     - 1.68
   * - 13
     - 21
     - 0.080
     - 0.00031
     - 2.0
     - 7.19
     - 1.42
   * - 14
     - 21
     - 0.040
     - 0.00031
     - 1.4
     - 13.10
     - 1.38

The simulated runs at D = 9 follow. The tone columns give the amplitude of the sampling error at the
tone frequency, against the 0.1 UI of the tone, and the ratios of the correction compare corrected
runs with and without the tone.

.. list-table:: SER ratio of the 200G build at D = 9, with and without the timing correction at gain 67
   :header-rows: 1

   * - channel
     - kp
     - ki
     - peaking, dB
     - margin, dB
     - ratio without correction
     - tone left by the loop, UI
     - rms error, UI
     - ratio with correction
     - tone after correction, UI
     - rms error after correction, UI
   * - flat
     - 11
     - 21
     - unstable
     -
     -
     -
     -
     -
     -
     -
   * - flat
     - 12
     - 18
     - 22.4
     - 0.80
     - 25.2
     - 0.102
     - 0.074
     - 2.61
     - 0.013
     - 0.0174
   * - flat
     - 12
     - 19
     - 19.6
     - 1.06
     - 17.4
     - 0.091
     - 0.066
     - 2.10
     - 0.009
     - 0.0157
   * - flat
     - 12
     - 20
     - 18.6
     - 1.17
     - 14.9
     - 0.087
     - 0.063
     - 1.99
     - 0.008
     - 0.0152
   * - flat
     - 12
     - 21
     - 18.2
     - 1.22
     - 13.5
     - 0.085
     - 0.062
     - 1.88
     - 0.007
     - 0.0151
   * - flat
     - 12
     - 22
     - 18.0
     - 1.25
     - 13.3
     - 0.084
     - 0.061
     - 1.92
     - 0.007
     - 0.0150
   * - flat
     - 13
     - 21
     - 2.0
     - 7.19
     - 95.1
     - 0.146
     - 0.104
     - 9.90
     - 0.043
     - 0.0354
   * - flat
     - 14
     - 19
     - 5.5
     - 12.15
     - 85.2
     - 0.141
     - 0.101
     - 8.50
     - 0.040
     - 0.0330
   * - optical
     - 11
     - 21
     - unstable
     -
     -
     -
     -
     -
     -
     -
   * - optical
     - 12
     - 18
     - 17.3
     - 1.41
     - 302.9
     - 0.169
     - 0.142
     - 179.44
     - 0.109
     - 0.1025
   * - optical
     - 12
     - 19
     - 15.5
     - 1.67
     - 22.9
     - 0.105
     - 0.077
     - 2.77
     - 0.022
     - 0.0221
   * - optical
     - 12
     - 20
     - 14.8
     - 1.78
     - 17.1
     - 0.098
     - 0.071
     - 2.41
     - 0.018
     - 0.0200
   * - optical
     - 12
     - 21
     - 14.5
     - 1.83
     - 15.3
     - 0.095
     - 0.069
     - 2.28
     - 0.017
     - 0.0194
   * - optical
     - 12
     - 22
     - 14.3
     - 1.86
     - 14.6
     - 0.094
     - 0.068
     - 2.17
     - 0.016
     - 0.0191
   * - optical
     - 13
     - 21
     - 1.4
     - 7.80
     - 91.5
     - 0.142
     - 0.104
     - 16.82
     - 0.054
     - 0.0479
   * - optical
     - 14
     - 19
     - 5.6
     - 12.76
     - 78.1
     - 0.135
     - 0.098
     - 14.72
     - 0.049
     - 0.0448
   * - postcursor
     - 11
     - 21
     - unstable
     -
     -
     -
     -
     -
     -
     -
   * - postcursor
     - 12
     - 18
     - 15.0
     - 1.81
     - 190.0
     - 0.178
     - 0.136
     - 58.91
     - 0.101
     - 0.0848
   * - postcursor
     - 12
     - 19
     - 13.5
     - 2.07
     - 24.3
     - 0.113
     - 0.082
     - 3.04
     - 0.029
     - 0.0263
   * - postcursor
     - 12
     - 20
     - 12.9
     - 2.19
     - 17.7
     - 0.104
     - 0.076
     - 2.42
     - 0.024
     - 0.0232
   * - postcursor
     - 12
     - 21
     - 12.6
     - 2.24
     - 15.4
     - 0.101
     - 0.073
     - 2.28
     - 0.022
     - 0.0222
   * - postcursor
     - 12
     - 22
     - 12.5
     - 2.27
     - 14.7
     - 0.099
     - 0.072
     - 2.23
     - 0.021
     - 0.0217
   * - postcursor
     - 13
     - 21
     - 1.1
     - 8.21
     - 64.5
     - 0.142
     - 0.103
     - 8.16
     - 0.053
     - 0.0449
   * - postcursor
     - 14
     - 19
     - 5.6
     - 13.17
     - 53.5
     - 0.135
     - 0.098
     - 6.75
     - 0.048
     - 0.0421

The pairs kp = 13, ki = 18 (optical) and kp = 14, ki = 18 (optical and postcursor), which the table
leaves out, lose lock, and their sampling error passes 3 UI within 700 words. In every other run the
code step stayed within 4 codes, so neither the slew limit of 8 nor that of 4 was reached in
tracking.

.. list-table:: Timing-correction gain of the 200G build at kp = 12, ki = 21, D = 9
   :header-rows: 1

   * - gain
     - ratio, flat
     - ratio, optical
     - ratio, postcursor
     - tone after correction, flat, UI
     - tone after correction, optical, UI
     - tone after correction, postcursor, UI
   * - 34
     - 3.78
     - 4.58
     - 4.62
     - 0.0455
     - 0.0553
     - 0.0608
   * - 50
     - 2.31
     - 2.83
     - 2.93
     - 0.0264
     - 0.0361
     - 0.0416
   * - 67
     - 1.88
     - 2.28
     - 2.28
     - 0.0074
     - 0.0168
     - 0.0223
   * - 84
     - 2.13
     - 2.34
     - 2.32
     - 0.0129
     - 0.0036
     - 0.0019
   * - 100
     - 3.37
     - 3.32
     - 3.09
     - 0.0320
     - 0.0228
     - 0.0174

.. list-table:: Loop delay of the 200G build at kp = 12, ki = 21, gain 67
   :header-rows: 1

   * - channel
     - D
     - peaking, dB
     - margin, dB
     - ratio without correction
     - tone left by the loop, UI
     - ratio with correction
   * - flat
     - 7
     - 8.3
     - 3.56
     - 7.9
     - 0.071
     - 1.62
   * - flat
     - 8
     - 12.3
     - 2.31
     - 10.0
     - 0.077
     - 1.77
   * - flat
     - 9
     - 18.2
     - 1.22
     - 13.5
     - 0.085
     - 1.88
   * - flat
     - 10
     - 32.2
     - 0.25
     - 16.1
     - 0.095
     - 2.16
   * - flat
     - 11
     - unstable
     -
     -
     -
     -
   * - optical
     - 7
     - 6.8
     - 4.17
     - 8.3
     - 0.078
     - 1.71
   * - optical
     - 8
     - 10.2
     - 2.92
     - 10.6
     - 0.085
     - 1.90
   * - optical
     - 9
     - 14.5
     - 1.83
     - 15.3
     - 0.095
     - 2.28
   * - optical
     - 10
     - 21.3
     - 0.86
     - 32.7
     - 0.115
     - 3.55
   * - optical
     - 11
     - unstable
     -
     -
     -
     -
   * - postcursor
     - 7
     - 5.9
     - 4.58
     - 7.5
     - 0.081
     - 1.73
   * - postcursor
     - 8
     - 8.9
     - 3.33
     - 10.0
     - 0.089
     - 1.92
   * - postcursor
     - 9
     - 12.6
     - 2.24
     - 15.4
     - 0.101
     - 2.28
   * - postcursor
     - 10
     - 17.8
     - 1.27
     - 35.8
     - 0.124
     - 4.01
   * - postcursor
     - 11
     - 28.2
     - 0.40
     - 276.8
     - 0.182
     - 184.66

The large build was run in the same way at its own resets, with ``python3 model/arx_float.py
--jitter-study --build large --study-channels C --loop-delays 9 --kp 11,12 --ki 18 --study-points
9:11:18,9:12:18 --retime-gains 133`` on the present revision. It checks the study against the
testbench, where ``make jitter BUILD=large`` and its ``--channel`` runs measured a worst ratio of
1.15.

.. list-table:: Large build at its tracking resets (kp = 11, ki = 18, gain 133, D = 9)
   :header-rows: 1

   * - channel
     - peaking, dB
     - margin, dB
     - tone pass, linear
     - ratio without correction
     - tone left by the loop, UI
     - ratio with correction
     - ratio with the float correction
   * - flat
     - 19.6
     - 1.06
     - 0.32
     - 1.57
     - 0.032
     - 1.10
     - 1.02
   * - optical
     - 15.5
     - 1.67
     - 0.34
     - 1.64
     - 0.034
     - 1.14
     - 1.03
   * - postcursor
     - 13.5
     - 2.07
     - 0.36
     - 1.64
     - 0.036
     - 1.10
     - 1.05

Findings
~~~~~~~~

At 288 lanes the large build's tracking shift kp = 11 gives g_p of 0.28 to 0.32 against the limit
of about 0.18 that nine cycles of delay allow, and the loop is unstable on every channel with every
integral shift tried. kp = 12 gives the large build's tracking loop per cycle, with a margin of only
1.2 to 2.2 dB at ki = 21. The tone turns twice as far per cycle as in the large build, so this loop
passes 0.79 to 0.90 of it in the linear model, and the simulated sampling error holds 0.085 to
0.100 UI of the tone's 0.1 UI amplitude. That is more than the 0.7 of the tone (0.073 UI) that the
plan expected, which the model reaches on the flat channel only with seven cycles of delay (0.69). A slower loop is worse,
because the tone then lies near its crossover. kp = 13 passes 1.4 to 1.7 times the tone and kp = 14
about 1.35 times. With ki = 18 at kp = 12 the optical and postcursor channels do not hold the tone
(ratios of 179 and 59 with the correction).

The correction at gain 67 removes about 0.08 UI of the tone and leaves an rms sampling error of
0.015 to 0.022 UI, against 0.014 UI without the tone. Its SER ratio at the chosen shifts is 1.88
(flat), 2.28 (optical) and 2.28 (postcursor). Gain 67, which is round(133 x 144 / ``LANES``), gives
the lowest ratio of the gains tried on all three channels. Gain 84 leaves less of the tone on the
optical and postcursor channels and still gives a higher ratio, so the SER that remains comes from
the part of the sampling error that the two-neighbour slope T[d[n+1]] - T[d[n-1]] does not
describe, and that part grows with the error the loop leaves. On the same runs the float
correction, with slopes at offsets -3 to +3, gives 1.21, 1.32 and 1.28.

The 200G build therefore meets the jitter target of 2 in the model on the flat channel only, with
6 percent to spare where a ratio has a spread of about 5 percent, and misses it on the optical and
postcursor channels by 8 to 14 percent (2.17 to 2.28 at the best pairs) with every power-of-two pair
tried. The limit is set by the slope of the correction, not by a reset, and the seven-weight slope
of the next section brings the three channels to 1.54 or less. The loop at kp = 12 also
keeps the thin margin of the large build's tracking loop. A gain 15 percent above the model's
(1.2 dB on the flat channel) is unstable, while the two-term folding of the signal scale can leave
the loop gain 9.1 percent off. The microarchitecture gives Kd G of about 360 per code in the large
build, 10 percent above the model's 326. One more cycle of loop delay leaves 0.25 to 1.3 dB of
margin.

.. list-table:: Clock-loop and correction resets of the 200G build
   :header-rows: 1

   * - setting
     - large build
     - 200G build
     - reason
   * - ``cfg_kp_trk``
     - 11
     - 12
     - The only stable shift that rejects any of the tone. kp = 11 is unstable at 288 lanes, and
       kp = 13 amplifies the tone.
   * - ``cfg_ki_trk``
     - 18
     - 21
     - The lowest ratio of ki = 18 to 22 within the spread, with less peaking and more margin than
       ki = 19 or 20. ki = 18 loses the tone on the optical and postcursor channels.
   * - ``cfg_kp_acq``
     - 12
     - 13
     - The large build's acquisition loop per cycle (g_p 0.071 to 0.080, peaking 2.8 to 3.5 dB,
       margin 6.8 to 7.8 dB at ki = 19).
   * - ``cfg_ki_acq``
     - 18
     - 19
     - The large build's acquisition integral per cycle (g_i 0.0011 to 0.0012).
   * - ``cfg_kf_acq``
     - 0
     - 0
     - Already the strongest setting. The detector grows four times from the large build while the
       rate it must reach doubles, as it did from the small build to the large one. The float model
       does not run it.
   * - timing-correction gain and shift
     - 133, 15
     - 67, 15
     - round(133 x 144 / 288), the lowest ratio of the gains tried on every channel.

The acquisition shifts and the frequency-detector shift are chosen by the reasoning in the table and
not by a run, because the study starts locked. The 200G cold starts must confirm them.

Slope of the timing correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 200G build takes the slope of the correction from seven neighbours with programmed weights
w[-3] to w[+3] (LSB 1/64), held in the RETIME_SLOPE0 and RETIME_SLOPE1 registers. The model forms
this correction in the arithmetic of the RTL, from the same estimate t(w) as the two-neighbour
correction above:

.. code-block:: text

   p[k]    = t(w) w[k]                                       (k = -3 .. 3)
   e[k][j] = sat_10(floor((p[k] T[j] + 2^11) / 2^12))        (quarter LSB, -512 .. 511)
   y'[n]   = y[n] + floor((sum over k of e[k][d[n+k]] + 2) / 4)

The last line equals floor((4 y[n] + sum + 2) / 4) for the integer y of the RTL. The model's y is
not quantized, so the correction is added to it as the two-neighbour correction is. T are the
targets in ADC LSB with the outer targets at -96 and 96, not rounded, as in the two-neighbour
correction. Decisions of neighbouring words are taken across the word boundary, and each lane uses
the t(w) of its own word.

``--slope-weights`` selects the seven-weight form and may be repeated. It takes seven integers
w[-3..3], ``fold`` or ``fold=RHO`` (the band-limited derivative folded with the target's rho, below)
or ``channel`` (the channel's own slope). Without it the two-neighbour correction runs as before. All
sets of one run correct the same loop runs, so they are compared on identical samples, and a set
gives the same figures whether it runs alone or with others.

The sets tried are:

* The two-neighbour form, w[-1] = -64 and w[+1] = 64. It differs from the two-neighbour correction
  only in the rounding of the entries.
* The band-limited derivative wbl = (-21, 32, -64, 0, 64, -32, 21), the derivative of the sinc
  interpolation at offsets -3 to +3.
* The band-limited derivative through the target's postcursor. The equalized signal between samples
  is about the band-limited interpolation of E[n] = T[d[n]] + rho T[d[n-1]], so its slope is
  sum over k of wbl[k] E[n+k] = sum over k of (wbl[k] + rho wbl[k+1]) T[d[n+k]], with wbl[4] = 0 and
  the term of d[n-4] dropped. The rho of the model's targets is 0 (flat), 0.429 (optical) and 0.499
  (postcursor).
* The channel's own slope, 64 times the slope of the equalized pulse at offsets -3 to +3 (the
  slopes of the float correction), rounded. This is a bound for fixed weights on that channel.
* Sets between these, from a scan of each weight around the best compromise.

Each run counts 11.83 million symbols at kp = 12, ki = 21, D = 9 and gain 67. The figures were
produced on revision eb1b66d with

.. code-block:: text

   python3 model/arx_float.py --jitter-study --build 200g --study-channels C --loop-delays 9 \
       --kp 12 --ki 21 --study-points 9:12:21 --retime-gains 67 --study-symbols 12000000 \
       [--seed 2] --slope-weights=W [--slope-weights=W ...]

for C the channel and W the sets of the table, with the default seed unless the table gives seed
2. A run took about 6 to 8 minutes on one core. Error counts are given as errors with the tone over
errors without it. With 2,500 to 2,900 errors without the tone and 3,800 or more with it, a ratio
has a statistical spread of about 3 percent (0.05). The candidates moved by 0.05 at most between
the two seeds, and the two-neighbour form by 0.08.

On the same runs the two-neighbour correction gives 1.96, 2.15 and 2.28 (seed 1) on the flat,
optical and postcursor channels, against 1.88, 2.28 and 2.28 from the 3 million symbols of the
tables above, and the float correction with an estimate over one word gives 1.25, 1.32 and 1.30.
The folded sets of the channels' own rho are (-21, 32, -64, 0, 64, -32, 21),
(-7, 5, -64, 27, 50, -23, 21) and (-5, 0, -64, 32, 48, -22, 21), and the channels' own slopes are
(-9, 22, -59, 0, 59, -22, 9), (-6, 5, -67, 33, 42, -14, 5) and (2, -7, -59, 29, 48, -18, 8).

.. list-table:: SER ratio of the seven-weight correction, seed 1, ratio (errors with / without the tone)
   :header-rows: 1

   * - weights w[-3] to w[+3]
     - flat
     - optical
     - postcursor
   * - two-neighbour form (0, 0, -64, 0, 64, 0, 0)
     - 1.94 (4,938 / 2,540)
     - 2.14 (6,143 / 2,873)
     - 2.30 (6,702 / 2,909)
   * - band-limited derivative (-21, 32, -64, 0, 64, -32, 21)
     - 1.31 (3,339 / 2,554)
     - 2.48 (7,240 / 2,920)
     - 3.43 (10,094 / 2,946)
   * - band-limited, folded with the channel's rho (see text)
     - 1.31 (3,339 / 2,554)
     - 1.51 (4,367 / 2,883)
     - 1.52 (4,430 / 2,905)
   * - band-limited, folded with rho 0.25 (-13, 16, -64, 16, 56, -27, 21)
     - 1.39 (3,552 / 2,549)
     - 1.67 (4,823 / 2,895)
     - 1.99 (5,796 / 2,906)
   * - band-limited, folded with rho 0.35 (-10, 10, -64, 22, 53, -25, 21)
     - 1.59 (4,075 / 2,559)
     - 1.56 (4,486 / 2,878)
     - 1.74 (5,048 / 2,899)
   * - band-limited, folded with rho 0.37 (-9, 8, -64, 24, 52, -24, 21)
     - 1.69 (4,329 / 2,559)
     - not run
     - 1.68 (4,864 / 2,899)
   * - band-limited, folded with rho 0.4 (-8, 6, -64, 26, 51, -24, 21)
     - 1.78 (4,561 / 2,558)
     - not run
     - 1.64 (4,735 / 2,889)
   * - band-limited, folded with rho 0.43 (-7, 4, -64, 28, 50, -23, 21)
     - 1.92 (4,913 / 2,558)
     - 1.51 (4,364 / 2,887)
     - 1.59 (4,597 / 2,885)
   * - band-limited, folded with rho 0.5 (-5, 0, -64, 32, 48, -22, 21)
     - 2.28 (5,864 / 2,570)
     - 1.50 (4,301 / 2,875)
     - 1.52 (4,430 / 2,905)
   * - channel's own slope (see text)
     - 1.24 (3,104 / 2,511)
     - 1.44 (4,115 / 2,863)
     - 1.49 (4,306 / 2,885)
   * - mean of the three channel sets (-4, 7, -62, 21, 50, -18, 7)
     - 1.73 (4,388 / 2,534)
     - not run
     - 1.69 (4,853 / 2,867)
   * - centre of the scan (-7, 8, -65, 22, 53, -22, 8)
     - 1.59 (4,093 / 2,567)
     - not run
     - 1.58 (4,625 / 2,923)
   * - -7, 8, -65, 22, 57, -22, 8
     - 1.55 (3,985 / 2,564)
     - 1.41 (4,056 / 2,871)
     - 1.55 (4,536 / 2,925)
   * - -8, 9, -70, 24, 57, -24, 9
     - 1.57 (4,024 / 2,563)
     - 1.34 (3,861 / 2,881)
     - 1.51 (4,404 / 2,922)
   * - -7, 8, -68, 22, 60, -22, 8
     - 1.53 (3,914 / 2,561)
     - 1.37 (3,939 / 2,866)
     - 1.52 (4,451 / 2,925)
   * - -8, 9, -70, 22, 60, -24, 9
     - 1.50 (3,837 / 2,564)
     - 1.35 (3,885 / 2,882)
     - 1.50 (4,386 / 2,916)
   * - -8, 9, -75, 25, 61, -25, 9
     - 1.60 (4,118 / 2,568)
     - not run
     - 1.45 (4,229 / 2,914)

The scan changed one weight of the centre set at a time by 3 to 6 (w[-3] by 4, w[-2] by 4, w[-1] by
-3, w[0] by 4, w[+1] by 4 and -3, w[+2] by 5, w[+3] by 6) on the flat and postcursor channels. Its
14 sets gave worst ratios of 1.55 to 1.69 over the two channels. Only the larger w[+1] improved both
channels. Copies of the centre scaled by 1.08 and 1.15 improved the postcursor channel at little
cost on the flat channel, and the candidates combine the two changes.

.. list-table:: SER ratio of the candidates, seed 2, ratio (errors with / without the tone)
   :header-rows: 1

   * - weights w[-3] to w[+3]
     - flat
     - optical
     - postcursor
   * - two-neighbour form (0, 0, -64, 0, 64, 0, 0)
     - 1.87 (4,674 / 2,506)
     - 2.06 (5,982 / 2,897)
     - 2.33 (6,573 / 2,820)
   * - -7, 8, -65, 22, 57, -22, 8
     - 1.54 (3,864 / 2,509)
     - 1.38 (4,009 / 2,899)
     - 1.60 (4,505 / 2,821)
   * - -8, 9, -70, 24, 57, -24, 9
     - 1.58 (3,965 / 2,503)
     - 1.30 (3,797 / 2,917)
     - 1.53 (4,314 / 2,824)
   * - -7, 8, -68, 22, 60, -22, 8
     - 1.54 (3,853 / 2,510)
     - 1.33 (3,887 / 2,913)
     - 1.55 (4,369 / 2,822)
   * - -8, 9, -70, 22, 60, -24, 9
     - 1.52 (3,808 / 2,506)
     - 1.31 (3,834 / 2,925)
     - 1.54 (4,349 / 2,823)

The two-neighbour form gives the figures of the two-neighbour correction within the spread, which
checks the seven-weight arithmetic. The band-limited derivative suits the flat channel, whose
targets have no postcursor, and is worse than the two-neighbour form on the optical and postcursor
channels, because it ignores the rho of their targets. Folded with each channel's own rho it gives
1.31, 1.51 and 1.52, close to the channel's own slope (1.24, 1.44 and 1.49). A single rho does not
serve both kinds of channel. The flat channel reaches 1.69 at rho 0.37 and 1.78 at rho 0.4, while the
postcursor channel needs rho 0.37 or more to stay under 1.7, so the best folded set leaves no margin
under 1.7.

The channels' own slopes have small outer weights (w[+3] of 5 to 9 against 21 in the band-limited
derivative). The compromise takes those, puts w[0] between the 0 of the flat channel and the 29 to
33 of the others, and is scaled up by about 8 percent. The scale helps the optical and postcursor
channels, whose detector gain is 7 and 11 percent below that of the flat channel, so t(w) falls
short of their sampling error by about as much.

.. list-table:: Reset weights of the seven-weight correction (200G build)
   :header-rows: 1

   * - register
     - field
     - reset
   * - RETIME_SLOPE0
     - W_M3, W_M2, W_M1, W_0
     - -8, 9, -70, 22 (0x16BA09F8)
   * - RETIME_SLOPE1
     - W_P1, W_P2, W_P3
     - 60, -24, 9 (0x0009E83C)

The set (-8, 9, -70, 22, 60, -24, 9) gives ratios of 1.31 to 1.54 on the three channels with both
seeds, against the required 2 and within the aim of 1.7. The other candidates are within the spread
of it (worst 1.55 to 1.60), so the choice among them is not critical. The weights are fixed and need
no adaptation. The study covers tracking at kp = 12, ki = 21 and gain 67 in the float model, and
the RTL and the testbench must confirm it.
