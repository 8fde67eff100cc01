Interface
=========

argali-rx receives one word of ADC samples in every rx_clk cycle and delivers two bits and a two-bit
reliability for every symbol of that word. The datapath never stalls. Every port change described here
is seen at a rising edge of its clock, and "cycle k" is the clock period that ends with rising edge k.

The block is built from one source for three sizes through the top-level parameter ``LANES``.

.. list-table:: Builds
   :header-rows: 1

   * - item
     - 200G build
     - large build
     - small build
   * - ``LANES`` (symbols per word)
     - 288
     - 144
     - 72
   * - sliding-block decoders
     - 16
     - 8
     - 4
   * - symbol rate
     - 106.25 GBd
     - 53.125 GBd
     - 26.5625 GBd
   * - bits per rx_clk cycle
     - 576
     - 288
     - 144
   * - rx_clk
     - 368.9 MHz
     - 368.9 MHz
     - 368.9 MHz
   * - pclk
     - 100 MHz, asynchronous to rx_clk
     - same
     - same

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 12 8 56

   * - port
     - dir
     - width
     - clock
     - meaning
   * - ``rx_clk``
     - in
     - 1
     - 
     - recovered clock, symbol clock divided by ``LANES``
   * - ``rx_rst_n``
     - in
     - 1
     - async
     - rx_clk domain reset, active low, synchronized inside
   * - ``pclk``
     - in
     - 1
     - 
     - APB clock
   * - ``presetn``
     - in
     - 1
     - async
     - pclk domain reset, active low, synchronized inside
   * - ``s_adc_data``
     - in
     - 8 x ``LANES``
     - rx_clk
     - ADC word, sample n in bits [8n+7:8n], two's complement, sample 0 oldest
   * - ``sig_det``
     - in
     - 1
     - async
     - signal detect from the analog front end, synchronized inside
   * - ``s_apb_*``
     - in/out
     - APB4
     - pclk
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr`` [11:0], ``pwdata`` [31:0],
       ``pstrb`` [3:0], ``pprot`` [2:0], ``prdata`` [31:0], ``pready``, ``pslverr``
   * - ``m_pi_code``
     - out
     - 6
     - rx_clk
     - phase-interpolator code, unsigned, 1/64 UI per code, wraps
   * - ``m_skew_trim``
     - out
     - 6 x 36
     - rx_clk
     - skew trim of ADC slice s in bits [6s+5:6s], two's complement, 1/512 UI per code
   * - ``m_rx_data``
     - out
     - 2 x ``LANES``
     - rx_clk
     - decoded bits, symbol n in bits [2n+1:2n]
   * - ``m_rx_rel``
     - out
     - 2 x ``LANES``
     - rx_clk
     - reliability of symbol n in bits [2n+1:2n], 0 least reliable
   * - ``m_rx_valid``
     - out
     - 1
     - rx_clk
     - the word on ``m_rx_data`` and ``m_rx_rel`` is valid
   * - ``irq``
     - out
     - 1
     - pclk
     - interrupt, active high, level


Word and lane conventions
-------------------------

Sample i of every ADC word is taken by ADC slice i mod 36, so the slice behind each lane is fixed.
Every internal word keeps the lane order of the ADC word, with lane 0 the oldest symbol. The
equalizer output lane n is the equalized value of ADC sample n - 4 of the same word, counted back into
the previous word for n < 4, so the slice behind output lane n is (n - 4) mod 36. Decoded symbol n on
``m_rx_data`` is the symbol of equalizer lane n.

The two bits of a symbol are a Gray code of the level index. Level index 0 is the most negative
level. With ``bit_swap`` clear, bit 2n+1 is the first bit of the symbol in the transmitted bit stream
and bit 2n the second, so the stream order of a word is bit 1, bit 0, bit 3, bit 2 and so on.

.. list-table:: Gray code
   :header-rows: 1

   * - level index
     - bits [2n+1:2n]
   * - 0
     - 00
   * - 1
     - 01
   * - 2
     - 11
   * - 3
     - 10

Setting ``bit_swap`` exchanges the two bits of every symbol on ``m_rx_data``.

With ``precode`` set, the receiver undoes the transmitter's 1/(1+D) mod 4 precoder. The transmitter
sends level P[n] = (G[n] - P[n-1]) mod 4, where G[n] is the Gray-coded level index of the data, and the
receiver recovers G[n] = (d[n] + d[n-1]) mod 4 from its decisions d. The previous decision of lane 0
is lane ``LANES`` - 1 of the previous word, whether or not that word was valid. A single wrong line
symbol therefore gives two wrong data symbols.

Detector and reliability
------------------------

From the detector stage of the sequencer on, the decisions on ``m_rx_data`` come from the sequence
detector, and before it from the final slicer. The ``det_enable`` setting (reset 1) can keep the final
slicer as the source in every stage. Both sources have the same latency and the source changes between
two words, so a change in traffic makes no gap, loss or duplicate. The precoder inverse and the bit
order work in the same way on either source. In the first word after a change of source, lane 0 is
decoded with the decision delivered for lane ``LANES`` - 1 of the word before, which came from the
previous source.

``m_rx_rel`` gives the reliability of each symbol in four grades, 0 the least reliable. From the
detector it is the add-compare-select margin on the survivor path at the step that decided the
symbol, graded by three programmed thresholds. From the final slicer it is graded from the magnitude
of the slicer error by three other thresholds, so a sample near a decision threshold is graded low.
The section on the sequence detector in the microarchitecture document gives both formulas and the
reset thresholds.

Relative thresholds
-------------------

The thresholds that compare an amplitude are relative to the signal scale, so that one set of
register values serves every channel and analog gain. The signal scale o of a table bank is half the
span of its outer level targets, (T3 - T0) / 2 rounded down, and at least 16. A relative setting R
applies as (R x o) >> 7, so a setting of 128 applies as written at a scale of 128. A detector margin
threshold, which compares a difference of squared distances, applies as (R x o x o) >> 13.

.. list-table:: Relative settings
   :header-rows: 1

   * - field
     - applied value
     - scale
     - reset, and its applied value at o = 96
   * - ``SEQ_THR.LOCK_THR``, ``SEQ_THR.UNLOCK_THR``
     - (R x o) >> 7
     - the word's own bank
     - 256 and 320, applied as 192 and 240
   * - ``SEQ_LOCK.TED_THR``
     - (R x o) >> 7
     - the word's own bank
     - 43, applied as 32
   * - ``REL_THR.THR0`` to ``THR2``
     - (R x o x o) >> 13
     - the word's own bank
     - 28, 71 and 128, applied as 31, 79 and 144
   * - ``SREL_THR.THR0`` to ``THR2``
     - (R x o) >> 7
     - the word's own bank
     - 19, 29 and 37, applied as 14, 21 and 27
   * - ``MON_THR.PE_THR``
     - (R x o) >> 7
     - newest bank
     - 32, applied as 24

The word's own bank is the bank named by the word's settings version, the bank whose expected values
the detector uses for it, so a word's reliability grades follow the targets it was equalized with.
The lock monitor of the sequencer forms the thresholds of every word at the scale of the word's own
bank and compares a window with the sum of the thresholds of its words (microarchitecture document,
Lock monitor). The pseudo-error count uses the newest bank, the one of the last commit, and applies a
new scale one rx_clk cycle after it reaches the count. A committed setting applies at the edge given
in `Commit edges`_. The detector applies ``REL_THR`` and ``SREL_THR`` to the same words as a plain
setting would. An applied detector margin threshold of 256
or more is never reached, because the margin saturates at 255. The branch metrics themselves stay
absolute (microarchitecture document, Branch-metric scale).

Phase interpolator and skew trims
---------------------------------

An increase of ``m_pi_code`` by one delays the sampling instant of every slice by 1/64 UI. The code
wraps modulo 64 and moves by at most the slew limit from one cycle to the next, which is 4 codes in
the small and large builds and 8 codes in the 200G build (434 ppm at 288 lanes). The difference of
two successive codes, taken as a signed number from -32 to 31, is therefore the step. The
interpolator outside the block integrates the steps, so a wrap is a continuous rotation of the
sampling phase.

The loop budget counts an interpolator of fixed latency. A code that appears on ``m_pi_code`` after
rising edge m sets the sampling phase of the ADC word that the block samples at rising edge m + 2.
The testbench models exactly this latency.

A skew trim code t delays slice s by t/512 UI in addition to the interpolator phase.

Valid flag
----------

``m_rx_valid`` is high only for words whose ADC samples were all taken after the link reached the data
valid stage, and it is high for every such word until the link leaves that stage. Once high it stays
high in every cycle, so from data valid on every rx_clk cycle delivers ``2 x LANES`` bits with no gap,
loss or duplicate. When the link leaves data valid (lock loss, signal loss or reset), ``m_rx_valid``
falls within two cycles of the internal stage change. Loss of ``sig_det`` reaches the sequencer
through a two-flop synchronizer, so ``m_rx_valid`` falls at most five rx_clk cycles after ``sig_det``
falls.

While ``m_rx_valid`` is low, ``m_rx_data`` and ``m_rx_rel`` carry no meaning.

Latency
-------

.. list-table:: Latency through the datapath
   :header-rows: 1

   * - from
     - to
     - cycles
   * - ``s_adc_data`` sampled at edge k
     - equalizer output word in its register after edge k + 3
     - 3
   * - equalizer output word
     - tentative decisions and errors in their register
     - 2
   * - equalizer output word
     - corrected word in its register
     - 8, or 9 in the 200G build
   * - corrected word
     - final slicer decisions in their register
     - 2
   * - corrected word
     - detector decisions and reliabilities in their register
     - 25
   * - detector output
     - ``m_rx_data`` after decoding
     - 1
   * - ``s_adc_data`` sampled at edge k
     - ``m_rx_data`` after edge k + 37, or k + 38 in the 200G build
     - 37, or 38 in the 200G build

The latency is the same whether the detector or the final slicer delivers the word. The timing
correction of the 200G build holds every word one cycle longer than in the other builds, and every
later stage keeps its latency.

Timing correction in the 200G build
-----------------------------------

Every equalized word is corrected for its own sampling error before the final slicer and the
detector take it. The error t of word w is a 16-bit two's complement estimate in units of about
1/256 UI, formed from the timing detector sums of words w - 1 to w + 1 with ``RETIME.GAIN`` and
``RETIME.SHIFT`` in every build alike. The small and large builds take the slope of the signal at
lane n from its two neighbours, T[d[n+1]] - T[d[n-1]]. The 200G build takes it over seven
decisions:

.. code-block:: text

   slope[n] = sum over k = -3 .. 3 of w[k] T[d[n+k]]

The weights w[-3] to w[+3] are the fields ``W_M3`` to ``W_P3`` of ``RETIME_SLOPE0`` and
``RETIME_SLOPE1``, each 8-bit two's complement with LSB 1/64 (64 is 1.0). For word w, T[0] to T[3]
are the 10-bit level targets of the bank named by the word's version, d are the tentative decisions
of the first slicer and y the 10-bit equalized samples. The corrected sample y' is exactly:

.. code-block:: text

   p[k]    = t x w[k]                                   k = -3 .. 3, 24-bit signed, exact
   e[k][j] = sat_10((p[k] x T[j] + 2^11) >>> 12)        j = 0 .. 3, LSB 1/4
   S[n]    = 4 y[n] + (sum over k of e[k][d[n+k]]) + 2  exact
   y'[n]   = sat_10(S[n] >>> 2)

Here >>> is an arithmetic shift right, which rounds towards minus infinity, and sat_10 clamps to -512
to 511, so y'[n] is floor(S[n] / 4) clamped to 10 bits. The p[k] and the 28 entries e[k][j] are
formed once per word. A decision outside the word is taken from its neighbour: d[n+k] for
n + k < 0 is lane ``LANES`` + n + k of word w - 1, and for n + k >= ``LANES`` it is lane
n + k - ``LANES`` of word w + 1.

Lane n is passed on uncorrected, y'[n] = y[n], when ``CTRL.RETIME_ENABLE`` is 0 or when the ingress
sample at its main tap is saturated. That sample is ingress lane n - 4 of word w, or lane
``LANES`` + n - 4 of word w - 1 for n < 4.

The scale is that of the other builds. With w[+1] = 64, e[+1][j] is t T[j] / 64 in quarter LSB, that
is t T[j] / 256 LSB. The weights w[-1] = -64 and w[+1] = 64 with the others 0 give the two-neighbour
slope, but not its rounding or its clamp of the correction to 8 bits, so they do not reproduce the
other builds bit for bit. The reset weights are -8, 9, -70, 22, 60, -24 and 9, chosen by the float
model's study of fixed weight sets (float model, Slope of the timing correction).

Every word is corrected with one set of weights. When the ADC word is sampled at edge k, its weights
are those in force after edge k + 8, so a commit of ``RETIME_SLOPE0`` or ``RETIME_SLOPE1`` taken at
edge N applies first to the ADC word sampled at edge N - 8, which is delivered after edge N + 30.

Input range
-----------

The block is specified for an input that meets these conditions at the ADC, where the noiseless
signal is taken at the sampling phase of the main cursor:

* the noiseless outer level at the main cursor is at least 48 LSB;
* no noiseless sample is larger than 144 LSB in magnitude;
* at most 15 percent of the ADC samples of every calibration window (``CAL_CTRL.WINDOW``, 512
  cycles at reset) are at a rail (-128 or 127).

The rest of this specification applies to an input inside this range. The analog gain control of
the module must keep the input there, and ``CNT_SAT`` gives it the count of saturated samples.
Clipping at the ADC cannot be undone by a digital gain. A channel without intersymbol interference
meets the clipping limit first. On a channel with strong intersymbol interference the peak limit
applies first, because beyond it samples of different symbol sequences clip to the same value.

When more than ``CAL_LEVEL.SAT_MAX`` samples of a window are saturated (22 percent at the reset
value), the block cannot calibrate. It then behaves as follows:

* every calibration window is discarded, counted in ``ST_DISCARDS.CAL`` and changes nothing;
* ADC calibration times out after ``SEQ_TIMEOUT0.CAL`` cycles, the timeout is counted in
  ``ST_EVENTS.TIMEOUTS`` and sets ``INT_STATUS.TIMEOUT``, and ADC calibration starts again;
* ``ST_LINK`` shows ADC calibration with ``CAL_DONE``, ``FREQ_LOCK`` and ``LINK_UP`` low, and
  ``m_rx_valid`` stays low.

There is no status bit or interrupt of its own for an input out of range. Between the top of the
range and the saturation limit the block may or may not reach data valid, and nothing is specified
there. Once the input is back in range, the next calibration window is kept and the link comes up
as from a cold start, without a reset, and ``m_rx_valid`` rises within 60,000 rx_clk cycles of the
return.

A saturation burst is a run of ADC words whose samples are held at the rails, as an overload of the
front end gives. It leaves the corrections and the loops as they were (`Settings and calibration in
traffic`_), but the delivered words that are formed from its samples can carry errors. Delivered
word w is the word on ``m_rx_data`` after edge k + 37 (k + 38 in the 200G build), where k is the
edge that sampled ADC word w, so its symbol n is that of ADC sample n - 4 of word w. It is formed
from these ADC samples, counted from sample 0 of word w, in every build:

.. list-table:: ADC samples that form delivered word w
   :header-rows: 1

   * - stage
     - first sample
     - last sample
   * - equalizer (taps -4 to +11)
     - -15
     - ``LANES`` - 1
   * - timing correction (detector sums of words w - 1 to w + 1)
     - -``LANES`` - 17
     - 2 x ``LANES`` - 1
   * - sequence detector (12 lanes into the corrected words on either side)
     - -2 x ``LANES`` - 17
     - 3 x ``LANES`` - 1

The seven-decision slope of the 200G build reaches three lanes into words w - 1 and w + 1, which
needs ADC samples -18 to ``LANES`` + 2 and so stays inside the timing correction's row.

A delivered word may carry errors from a burst only when one of its samples in the last row that
applies (the detector's row when the detector delivers, the timing correction's row when the final
slicer does) belongs to the burst. A burst of ADC words b to e may therefore corrupt delivered words
b - 2 to e + 3 with the detector and b - 1 to e + 2 without it, and every other word must be free of
errors.

Resets
------

Each clock domain has its own reset. ``rx_rst_n`` and ``presetn`` are asynchronous inputs and are
synchronized in their own domain by two flops. The logic uses the synchronized reset synchronously, so
a reset is seen two or three edges after the input falls and is released two or three edges after it
rises. The reset input must be held low for at least four cycles of its clock.

.. list-table:: What each reset does alone
   :header-rows: 1

   * - reset
     - effect
   * - ``rx_rst_n``
     - The sequencer returns to signal detect, ``m_rx_valid`` is low while in reset and until the
       link reaches data valid again, ``m_pi_code`` returns to 0 in one step (a step of up to 32
       codes, larger than the slew limit), the clock loop's frequency and phase accumulators clear,
       the active equalizer coefficients return to the main tap 1.0 and all other taps 0, both table
       banks return to the reset targets and rho, the ingress offsets return to 0, the gains to 1.0
       and ``m_skew_trim`` to 0, the ADC word is ignored, and every counter of the rx_clk domain
       clears. pclk-domain state is unchanged.
   * - ``presetn``
     - Every APB access is refused while in reset (``s_apb_pready`` is low). A transfer in flight
       when ``presetn`` falls is abandoned, as the Registers section (Resets) describes.
       rx_clk-domain state is unchanged, and the link keeps running with the settings it has.

A soft relock through the sequencer keeps the phase code and moves it only within the slew limit.

Settings and calibration in traffic
-----------------------------------

Settings that act on one word together reach it together. A commit of adapted taps, targets and rho
takes effect between two words, and the first word equalized with the new taps is also the first
word sliced and detected with the new targets and rho. Every word carries a one-bit table version for
this, and the detector keeps the old and new expected-value tables until the words of the old
version have left it. A further commit is not accepted until then. Interleave calibration changes the
ingress offsets and gains and the skew trims between words. Its common gain is set during ADC
calibration from the window peak against ``CAL_GAIN.PEAK_TARGET`` and holds from the end of that stage,
but for the gain writes and background steps described below, while the offsets and the matching of the slice gains continue. A window of calibration or adaptation
in which a level is under-represented or saturation is excessive is discarded and changes nothing, so
a long single-level run or a saturation burst leaves every correction, trim, tap, target and rho
unchanged. The clock loop
takes no timing update from a word with more than half of its samples saturated, nor from the words
on either side of it, so a saturation burst leaves the phase and frequency as they were. In data
valid, a lock-monitor window (``SEQ_LOCK.LOCK_WIN``) in which any word gave the clock loop no timing
update, because it had too few transitions or was saturated as above, never declares a lock loss,
so neither a long single-level run nor a saturation burst drops ``m_rx_valid``. None of these
updates makes a gap, loss or duplicate.

A gain write changes the amplitude of the whole receive path in traffic. ``COMMAND.GAIN_WRITE`` takes
the factor ``CAL_SCALE.FACTOR`` in force (F, LSB 1/256) and the common gain C in force, and computes

.. code-block:: text

   C' = (C x F + 128) >> 8
   t' = (t x F + 128) >>> 8      for each of the four level targets t of adaptation

Let w be the first word that the slicer and the detector take with the targets t'. Every lane of w
has the sample at its main tap corrected with C'. Equalizer output lane n takes its main tap from
ingress sample n - 4, which for n < 4 is lane ``LANES`` + n - 4 of word w - 1, so the ingress applies
C' from sample ``LANES`` - 4 of word w - 1 on, four samples before the first sample of w:

* lanes 0 to ``LANES`` - 5 of word w - 1, and every sample before them, are corrected with C;
* lanes ``LANES`` - 4 to ``LANES`` - 1 of word w - 1 are corrected with C'. Each takes the gain of
  its slice (slices 32 to 35, as ``LANES`` is a multiple of 36) formed with C' in place of C,
  min(max(C' + m, 0), 1023), where m is the slice's match, the slice gain less C, in force for
  word w - 1, and the offset in force for word w - 1;
* every lane of word w and of the words after it is corrected with C' and the slice gains formed
  from it.

Word w - 1 and word w here are ingress words, which are the ADC words of the same index. Taps other
than the main tap of lanes 0 to 14 of word w still reach samples of word w - 1 corrected with C, and
the precursor taps of lanes ``LANES`` - 4 to ``LANES`` - 1 of word w - 1 reach samples corrected with
C'. The taps and rho are unchanged, because the equalizer is linear and rho is a ratio, and every
loop gain and threshold that is bound to the amplitude follows the outer target. No symbol is
therefore decided against targets of the other gain, and the write makes no gap, loss or duplicate.
A lock-monitor window that spans the write judges the words of each gain by the thresholds of that
gain (`Relative thresholds`_).
The adaptation windows that hold words from both sides of word w and the calibration windows that
hold samples of both gains, which is every calibration window that holds word w - 1, are discarded
and counted in ``ST_DISCARDS``. ``ST_GAIN.COMMON`` reads C, and the slice gains read through
``IND_DATA`` follow it.

A gain write is refused, changes nothing and sets ``ST_LINK.GAIN_REFUSED`` when any of these holds:

* C' would be 0 or above 1023, or a scaled target would leave the 10-bit range;
* the sequencer is in signal detect or ADC calibration, where the peak target sets C;
* ``ADAPT_CTRL`` freezes or forces the level targets;
* an earlier gain write or background step has not yet taken effect at the slicer.

``GAIN_REFUSED`` clears at the next gain write that is accepted. A gain write takes effect at the
slicer within 72 rx_clk cycles of the rx_clk cycle that takes the command. The bound includes the
wait for a commit of adapted values that the table stage took just before the command, which it must
drain first. A written gain lasts until the next background step or bring-up, because a relock
runs ADC calibration again and sets C from the peak target.

The block also lowers the gain by itself when the signal grows after ADC calibration, so that a
rise of the amplitude or of the noise does not clip at the ingress. This background gain step is a
gain write with the fixed factor 208/256 (0.8125), taken through the same path and with the same
switch of C and t' as above, with no error, gap or slip. It is decided from the step peak of every calibration window, which is the
largest ingress output magnitude of the window over the words with at most half of their samples
saturated. A window that holds samples of both gains is not counted. The rule, with the fields of
``CAL_SCALE``, is:

* a window whose step peak is at or above ``STEP_LIMIT`` adds one to a count of windows over the
  limit, and a window whose step peak is below ``STEP_LIMIT`` - ``STEP_HYSTERESIS`` clears it;
* a step is taken at the end of a window that brings the count to ``STEP_WINDOWS`` or beyond, when
  at least 2^``STEP_INTERVAL`` windows, that window included, have ended since the last accepted
  gain write or step;
* a step clears the count, and the count and the interval restart at every bring-up.

The step is off while ``STEP_ENABLE`` is 0, while the sequencer is in signal detect or ADC
calibration, and while ``ADAPT_CTRL`` freezes or forces the level targets. It waits while a gain
write is in progress, and a ``COMMAND.GAIN_WRITE`` in the cycle of a step wins. A gain write that
arrives while a step is in progress is refused. A step never sets or clears ``GAIN_REFUSED``.
``ST_GAIN.STEPS`` counts the steps since rx_clk reset. The block never raises the gain by itself, and
the next bring-up sets C from the peak target again. With the reset settings and windows, the first
step is taken within three windows (1,536 cycles) of the first window at the limit, and each further
step within five windows (2,560 cycles) of the one before while the peak stays there.

Registers
---------

The register file is an APB4 slave on pclk. Settings are written into pclk shadow registers, grouped
into seven sets, and reach the rx_clk domain only when a write of ``COMMIT`` sends them. Every set
named in one ``COMMIT`` write is taken at the same rx_clk edge, and the settings in force are held in
the rx_clk domain until the next commit or an rx_clk reset. The edge at which each field applies is
given in `Commit edges`_. A read of a setting
returns the shadow register, which is not necessarily the value in force. Status and counters are
read from a snapshot that ``COMMAND.SNAPSHOT`` takes at one rx_clk edge, so the registers of one
snapshot are coherent. Per-slice values and histogram bins are read through ``IND_ADDR`` and
``IND_DATA``. The C header ``sw/arx_rx_regs.h`` gives every address, field and reset value below,
and its ``ARX_FIELD_LIST`` macro lists every field of the registers that every build has, for code
that walks the map. ``ARX_FIELD_LIST_200G`` lists the registers of the 200G build only, and
``ARX_REG_PRESENT(address, lanes)`` tells whether a build with ``BUILD.LANES`` of ``lanes`` has a
register at an address.

Transfers
~~~~~~~~~

Every register is 32 bits wide at a word address, and ``s_apb_paddr`` [1:0] are ignored.
``s_apb_pprot`` is ignored, so every access is allowed whatever its protection type. A write changes
only the bytes whose ``s_apb_pstrb`` bit is set, and for ``COMMIT``, ``COMMAND`` and ``INT_STATUS`` a
bit in a byte without its strobe is taken as 0. Reads of write-only registers return 0, and writes to
read-only registers are ignored. Both complete without error. Bits outside the fields read as 0, and
writes to them are ignored.

``s_apb_pready`` and ``s_apb_pslverr`` are high only in an access phase (``s_apb_psel`` and
``s_apb_penable`` high), because both are gated with it after their registers. A transfer whose
``s_apb_psel`` falls before it completes is abandoned, and the slave is idle in the next cycle. This
happens only at a reset of the requester.

.. list-table:: Completion of a transfer
   :header-rows: 1
   :widths: 35 65

   * - access
     - completion
   * - an address with no register
     - first access cycle, ``s_apb_pslverr`` high, ``s_apb_prdata`` 0
   * - every other register except the three below
     - first access cycle, no error
   * - write of ``COMMIT`` or ``COMMAND`` with at least one bit set
     - ``s_apb_pready`` stays low until the rx_clk domain has taken the request
   * - read of ``IND_DATA``
     - ``s_apb_pready`` stays low until the rx_clk domain has returned the value
   * - one of the last two while the rx_clk domain is in reset, or when an rx_clk reset begins before
       the request is answered
     - ``s_apb_pslverr`` high, ``s_apb_prdata`` 0, and nothing of the request is in force
   * - read of ``IND_DATA`` with a ``SPACE`` of 3 or above 7, or a slice ``INDEX`` above 35
     - first access cycle, ``s_apb_pslverr`` high, ``s_apb_prdata`` 0

A transfer that waits on the rx_clk domain completes within 12 pclk cycles plus 12 rx_clk cycles of
its first access cycle. At 100 MHz and 368.9 MHz a commit and a slice read take 3 wait cycles and a
histogram read 4 or 5. A histogram read that gets no answer from the monitors within 15 rx_clk
cycles completes with PSLVERR, so the bus cannot hang. A write of ``COMMIT`` or ``COMMAND`` with no
bit set completes in its first access cycle and does nothing.

Sets, commands and snapshots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bit s of ``COMMIT`` sends set s (``CTRL`` 0, ``CDR`` 1, ``SEQ`` 2, ``ADAPT`` 3, ``FORCE`` 4, ``CAL`` 5,
``MON`` 6). Because the write holds the bus until the rx_clk domain has taken the sets, no shadow
register can change while its set is in flight. A set that is not named keeps the values in force.

Commit edges
~~~~~~~~~~~~

Let N be the rx_clk edge at which the register file takes a commit. A field applies at edge E when
every register that holds it for its users changes at E. Such a register is the setting in force
itself, a copy of it kept by a unit, or a value formed from the field alone or from the field and a
signal scale or gain. A copy loaded from the setting in force changes one edge after it, and a copy
loaded from the value that the setting takes at the coming edge changes with it. Registers further
down a pipeline that use the field are not counted.

A relative field is combined with a signal scale or gain. ``LOCK_THR``, ``UNLOCK_THR`` and
``TED_THR`` are multiplied by the scale of the bank of each word that reaches the lock monitor,
``REL_THR`` and ``SREL_THR`` by the scale of each bank, and ``CAL_GAIN.SETTLE_STEP`` by the common
gain C, a factor of the window length that ``CAL_CTRL.WINDOW`` sets after N and a factor of each
loop shift that ``OFFSET_SHIFT`` and ``GAIN_SHIFT`` set after N (microarchitecture document, Offset
and gain).
``RETIME.GAIN`` and the ``CDR_GAIN`` fields are folded with the reciprocal of the scale, and
``LEVEL_ACQ`` and ``LEVEL_TRK`` with its octave. The product that changes at N is the new field combined with the scale or gain as
the unit holds it in the cycle before N, and a later change of the scale or gain reaches the product
one edge after it reaches the unit.

.. list-table:: Edge at which a committed field applies, N being the edge that takes the commit
   :header-rows: 1
   :widths: 12 58 30

   * - set
     - fields
     - edge
   * - ``CTRL``
     - every field
     - N
   * - ``CDR``
     - every field
     - N
   * - ``SEQ``
     - every field
     - N
   * - ``ADAPT``
     - ``ADAPT_MAIN``
     - N + 1
   * - ``ADAPT``
     - every other field
     - N
   * - ``FORCE``
     - every field
     - N
   * - ``CAL``
     - every field
     - N
   * - ``MON``
     - every field
     - N + 1

The ``MON`` set passes one register after the setting in force, so that ``PE_THR``, which is applied
through a registered product with the signal scale, and the other fields apply at the same edge.
``ADAPT_MAIN`` enters the tap set from the setting in force at N + 1, the edge at which forced taps,
targets and rho of the same commit are loaded, so one table commit carries all of them or none.

A commit of ``CTRL.PRECODE`` or ``CTRL.BIT_SWAP`` changes ``m_rx_data`` between two words. The word
delivered at edge N + 1 is the first with the new setting, and every word delivered at edge N or
earlier has the old one. With ``PRECODE`` changed, lane 0 of that word is decoded with lane
``LANES`` - 1 of the word before, so a transmitter that switches its precoder at the first symbol of
that word gives error-free data across the commit. Seen from the bus, the first word with the new
setting is delivered no earlier than the second rx_clk edge after the ``COMMIT`` write enters its
access phase, and no later than the first rx_clk edge after the write completes.

Commands and snapshots
~~~~~~~~~~~~~~~~~~~~~~

``COMMAND.SNAPSHOT`` copies every register from ``ST_LINK`` to ``SNR_SUM`` at one rx_clk edge.
The snapshot registers are reset by ``presetn`` to 0 and keep the last snapshot through an rx_clk
reset. ``COMMAND.CLEAR_COUNTERS`` clears the five ``CNT_`` counters at one rx_clk edge.
``COMMAND.CLEAR_HIST`` clears every bin of the four histograms, which takes 256 rx_clk cycles in which
no sample is counted. When one write names both, the snapshot holds the counts from before the
clear. The ``ST_EVENTS`` and ``ST_DISCARDS`` counts clear only on an rx_clk reset. Every ``CNT_``
counter stops at 2^32 - 1.
``COMMAND.GAIN_WRITE`` starts a gain write, as Settings and calibration in traffic describes.

The adaptation groups follow ``ADAPT_CTRL``. A group with its ``FREEZE`` bit set keeps its values. A
group with its ``FORCE`` bit set takes the ``FORCE`` set values through the same commit path as
adapted values, at the next word boundary where the table stage is ready, and keeps requesting commits
while the bit stays set, so that the forced values stay in force. A force wins over an adaptation
update of the same group in the same window. Clearing the ``FORCE`` bit lets the group adapt on from
the forced value.

After a sequencer stage timeout, every group whose ``FREEZE`` bit is clear is loaded with its
``FORCE`` set values and committed before the next bring-up, as if forced for one cycle, so the
``FORCE`` set holds the presets of a bring-up. A frozen group keeps its values through the timeout.

Indirect access
~~~~~~~~~~~~~~~

A read of ``IND_DATA`` fetches the item that ``IND_ADDR`` selects at one rx_clk edge. Slice offsets are
10-bit two's complement with LSB 1/4, gains are unsigned with LSB 1/512 and trims are 6-bit two's
complement, each sign-extended to 32 bits. A histogram bin is a 32-bit count that stops at 2^32 - 1.
A histogram read takes the RAM in place of one update, so one sample is not counted. Its value
includes every update written before it. A read during a clear returns 0 for bins already cleared and
the old count for the others.

Histograms and monitors
~~~~~~~~~~~~~~~~~~~~~~~

Every other rx_clk cycle one lane of the corrected word, in a pseudo-random order, is added to the
histogram of its final-slicer decision. The bin of a sample y (10-bit) is (y >> 2) + 128, so bin b
holds samples from 4b - 512 to 4b - 509. Updates are made in every word with the final slicer's
valid flag set, unless ``MON_CTRL.HIST_FREEZE`` is set or a clear is running. Two updates of one bin
in a row are both counted.

The PRBS checker works on the bit stream of ``m_rx_data`` in transmitted order (bit 2n+1 of symbol n
first with ``BIT_SWAP`` clear, bit 2n first with it set). For the pattern of ``MON_CTRL.PRBS_SEL``
with polynomial x^k + x^j + 1 (PRBS7 7 and 6, PRBS15 15 and 14, PRBS31 31 and 28), bit n of the
stream is flagged when b[n] xor b[n-k] xor b[n-j] is 1, with the earlier bits taken from the
previous valid word. A single wrong bit therefore raises three flags. The checker locks after 16
valid words in a row without a flag and unlocks after 16 valid words in a row each with at least one
flag, and it is unlocked while ``m_rx_valid`` is low. It takes every word in the bit order in force
after the edge that delivers it, which is one word ahead of the decoder. After a commit of
``BIT_SWAP`` at edge N, the word delivered at edge N is therefore checked in the new order and raises
flags, and so do the first k bits of the next word, whose checks reach back into it.

Every ``CNT_`` counter takes a word at the edge at which ``CNT_WORDS`` counts it, so the five
counters of a snapshot cover exactly the same words. The word of a count is a word delivered on
``m_rx_data`` with ``m_rx_valid`` high. When it is delivered after edge c, every counter adds its
figures for that word at edge c + 3, and a snapshot taken at that edge or earlier does not include
it. The figures of a word are these:

.. list-table:: What each counter adds for a delivered word
   :header-rows: 1
   :widths: 22 78

   * - counter
     - figure
   * - ``CNT_WORDS``
     - 1
   * - ``CNT_PRBS_ERR``
     - the flags of the word, when the checker was locked at its start
   * - ``CNT_SAT``
     - the saturated samples of the ingress word that became it (the ADC word 37 cycles earlier, 38
       in the 200G build), that is, ADC samples at a rail and corrected samples clamped to 8 bits
   * - ``CNT_DISAGREE``
     - the lanes whose detector decision differs from the final slicer's decision
   * - ``CNT_PSEUDO_ERR``
     - the lanes whose final-slicer error magnitude is the applied ``MON_THR.PE_THR`` (`Relative
       thresholds`_) or more

Saturation in words that are not delivered with ``m_rx_valid`` high, before data valid or during a
relock, is not counted. The ``SATURATION`` interrupt does not depend on delivery. It is raised by
any ingress word with more than ``MON_THR.SAT_THR`` saturated samples.

``SNR_SUM`` is the sum of e^2 over the last complete window of 2^``SNR_WINDOW`` samples of the
final-slicer error e, one pseudo-randomly chosen lane of every valid word. With level targets T0 to
T3, the SNR at the decision point is (T0^2 + T1^2 + T2^2 + T3^2) / 4 divided by ``SNR_SUM`` /
2^``SNR_WINDOW``. ``SNR_SUM`` stops at 2^32 - 1, is not cleared by ``CLEAR_COUNTERS``, and a change
of ``SNR_WINDOW`` starts a new window. ``PRBS_SEL`` 3 selects PRBS31. An rx_clk reset starts a clear of the
histograms, and they count nothing for the 256 cycles that it takes. A read during that clear returns
what Indirect access gives for a read during a clear.

Interrupts
~~~~~~~~~~

.. list-table:: Interrupt sources, each a sticky bit of ``INT_STATUS``
   :header-rows: 1
   :widths: 20 80

   * - bit
     - set by
   * - ``LOCK_LOSS``
     - the sequencer leaving data valid on lock loss
   * - ``SATURATION``
     - a word with more than ``SAT_THR`` saturated ingress samples
   * - ``SIGNAL_LOSS``
     - a fall of the synchronized ``sig_det``
   * - ``TIMEOUT``
     - a sequencer stage timeout
   * - ``RX_RESET``
     - the rx_clk domain leaving reset, including the first reset after power-up

An event in the rx_clk domain sets its bit within 12 pclk cycles plus 12 rx_clk cycles. Events
during a pclk reset, from the bound stated under Resets below, are kept in the rx_clk domain and set
their bits once the link is up again.
``TIMEOUT`` follows the sequencer's timeout count, so no timeout is reported once that count has
stopped at 65,535. A bit stays
set until a write of 1 clears it, and an event in the same cycle as the clear leaves the bit set.
``irq`` is high while any bit of ``INT_STATUS`` is set with its ``INT_ENABLE`` bit, one pclk cycle
after the bits that cause it.

Resets
~~~~~~

A reset of one domain alone never changes the settings in force in the other. The toggle
handshakes of commits, commands, indirect reads and events survive a reset of either end, and their
synchronizer flops are not reset.

.. list-table:: Register file on a reset of one domain
   :header-rows: 1
   :widths: 20 80

   * - reset
     - effect
   * - ``presetn``
     - A transfer in its setup or access phase when ``presetn`` falls is abandoned, because the
       requester's own reset ends it by dropping ``s_apb_psel``, and no response is seen for it. An
       abandoned write changes no pclk register. A ``COMMIT`` or ``COMMAND`` write or an
       ``IND_DATA`` read whose setup phase the slave has sampled has already sent its request, so
       the commit or command can still take effect in the rx_clk domain and the answer is dropped.
       ``s_apb_pready`` is low during the reset. ``INT_STATUS``, ``INT_ENABLE`` and ``irq`` return
       to 0 at once, as the table below gives. The pclk end also sends a link-down request to the
       rx_clk domain, which stops taking requests, aligns its last-seen toggles with the pclk end
       and acknowledges. The other registers return to their reset values
       only after that acknowledge. The link-down request is withdrawn once every outgoing toggle is
       at its reset value and the rx_clk domain has acknowledged that value, and ``s_apb_pready``
       stays low until the link is up again, at most 12 pclk cycles plus 12 rx_clk cycles after
       ``presetn`` is released. The settings in force, the link and the rx_clk counters are
       unchanged. rx_clk must be running for a pclk reset to complete, but ``irq`` is low from the
       reset on whether it runs or not.
   * - ``rx_rst_n``
     - The settings in force return to their reset values, and the rx_clk end of every handshake
       reloads its last-seen toggle from the synchronized toggle of the pclk end, so a resting toggle
       is never taken as a new request. A request that waits on the rx_clk domain when its reset
       begins, or that starts during it, completes with PSLVERR. The shadow registers are unchanged,
       so software restores the link by committing every set again. ``LINK.RX_READY`` is low from the
       reset until the rx_clk domain takes requests again, and ``INT_STATUS.RX_RESET`` is set when it
       leaves reset.

.. list-table:: pclk registers on a pclk reset
   :header-rows: 1
   :widths: 30 70

   * - return to reset
     - registers
   * - at once
     - ``INT_STATUS``, ``INT_ENABLE``, ``irq`` and the APB response (``s_apb_pready``,
       ``s_apb_pslverr``, ``s_apb_prdata``)
   * - after the link-down acknowledge
     - the shadow registers, ``IND_ADDR``, the command payload and the outgoing toggles, which the
       rx_clk domain reads, and the snapshot registers. ``INT_STATUS`` is cleared again at the same
       time, so an event answer that arrives between the reset and the acknowledge is dropped.

No register of the table can be read or written before the link is up again.

The rx_clk end sees a reset through the reset synchronizer, so the settings in force take their reset
values at the first rx_clk edge that samples the synchronized reset low. A request set up within a few
cycles of the end of an rx_clk reset can complete either way, and after a PSLVERR nothing of it is in
force. An event that has not reached ``INT_STATUS`` when the rx_clk domain is reset can be lost, and
``RX_RESET`` reports the reset. An rx_clk event that occurs 4 pclk cycles plus 4 rx_clk cycles or more
after ``presetn`` falls is delivered once the link is up, and an earlier one can be lost.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - clear of an ``INT_STATUS`` bit and a new event of that bit in the same cycle
     - the bit stays set
   * - ``CLEAR_COUNTERS`` and an increment at the same edge
     - the counter reads 0 after that edge, and the word of that edge is not counted
   * - histogram read and an update of the same bin
     - the read takes the update's RAM slot, and the value read includes every earlier update
   * - force and adaptation of the same group
     - the force wins
   * - write of a setting and a commit of its set
     - cannot meet, because a commit holds the bus until its set is taken
   * - ``SNAPSHOT`` and a counter increment at the same edge
     - the snapshot holds the count before that edge's increment
   * - two sets in one ``COMMIT`` write
     - both take effect at the same rx_clk edge
   * - a commit and an adaptation commit of taps, targets and rho
     - the order is free, and each reaches the words after it whole

Register map
~~~~~~~~~~~~

The tables give a reset that differs between builds for the 200G, the large and the small build.
Most of them are functions of ``LANES``, so a build of another lane count has its own.
``RETIME.GAIN`` resets to 133 x 144 / ``LANES``, and ``CAL_LEVEL.LEVEL_MIN`` and
``CAL_LEVEL.SAT_MAX`` reset to 96 x ``LANES`` / 72 and 8,192 x ``LANES`` / 72, because both count
samples of a slice in one calibration window. ``CDR_FREQ.FLOCK_THR`` resets to 128 x ``LANES`` / 72,
because the code rate of a given frequency offset and its wander in frequency acquisition grow with
the symbols of a word. Each is rounded to the nearest code and held at the largest value of its
field (48, 4,096 and 64 at 36 lanes). ``ADAPT_SAT.SAT_MAX`` counts the saturated samples of every
word in an adaptation window, and it resets to 16,384 x ``LANES`` / 144 from 144 lanes up, held at
the largest value of its field, and to 16,384 below 144 lanes, so the small build keeps the limit of
the large build.

The ``CDR_GAIN`` shifts are set per build rather than by a rule, because the gain of the timing
detector grows with the word and the loop's delay does not. A build of 288 lanes or more takes the
200G values, one of 144 lanes or more the large values and a smaller one the small values.

``RETIME_SLOPE0`` and ``RETIME_SLOPE1`` hold the seven slope weights of the timing correction
(`Timing correction in the 200G build`_) and are present in builds of 288 lanes or more only. In the
other builds their addresses have no register, so a read returns 0, a write is ignored, and both
complete with PSLVERR like any other address without a register.

.. register tables begin, generated by sw/gen_regs.py from sw/regmap.tsv

.. list-table:: Block, commit, interrupts and indirect access
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x000
     - ``ID``
     - ``VALUE``
     - 31:0
     - RO
     - 0x41525831
     - block identifier, ASCII "ARX1"
   * - 0x004
     - ``BUILD``
     - ``LANES``
     - 8:0
     - RO
     - 288 (200G), 144 (large), 72 (small)
     - symbols per word
   * -
     -
     - ``DECODERS``
     - 16:12
     - RO
     - 16 (200G), 8 (large), 4 (small)
     - sliding-block decoders
   * - 0x008
     - ``COMMIT``
     - ``SETS``
     - 6:0
     - WO
     - 0
     - write 1 to send set s (bit s) to the rx_clk domain, all sets of one write in the same cycle
   * - 0x00C
     - ``COMMAND``
     - ``SNAPSHOT``
     - 0
     - WO
     - 0
     - capture every status and counter register at once
   * -
     -
     - ``CLEAR_COUNTERS``
     - 1
     - WO
     - 0
     - clear the monitor counters
   * -
     -
     - ``CLEAR_HIST``
     - 2
     - WO
     - 0
     - clear the four histograms
   * -
     -
     - ``GAIN_WRITE``
     - 3
     - WO
     - 0
     - scale the common gain and the level targets by CAL_SCALE.FACTOR
   * - 0x010
     - ``INT_STATUS``
     - ``LOCK_LOSS``
     - 0
     - W1C
     - 0
     - the link left data valid on lock loss
   * -
     -
     - ``SATURATION``
     - 1
     - W1C
     - 0
     - a word held more saturated samples than SAT_THR
   * -
     -
     - ``SIGNAL_LOSS``
     - 2
     - W1C
     - 0
     - sig_det fell
   * -
     -
     - ``TIMEOUT``
     - 3
     - W1C
     - 0
     - a sequencer stage timed out
   * -
     -
     - ``RX_RESET``
     - 4
     - W1C
     - 0
     - the rx_clk domain was reset, and every set must be committed again
   * - 0x014
     - ``INT_ENABLE``
     - ``ENABLE``
     - 4:0
     - RW
     - 0
     - interrupt enable, one bit for each bit of INT_STATUS
   * - 0x018
     - ``LINK``
     - ``RX_READY``
     - 0
     - RO
     - 0
     - the rx_clk domain is out of reset and takes commits and commands
   * - 0x020
     - ``IND_ADDR``
     - ``INDEX``
     - 7:0
     - RW
     - 0
     - slice (0 to 35) or histogram bin (0 to 255)
   * -
     -
     - ``SPACE``
     - 11:8
     - RW
     - 0
     - 0 slice offset, 1 slice gain, 2 slice skew trim, 4 to 7 histogram of level 0 to 3
   * - 0x024
     - ``IND_DATA``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - value at IND_ADDR, sign-extended for offsets and trims, read from the rx_clk domain

.. list-table:: Control set (set 0)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x040
     - ``CTRL``
     - ``PRECODE``
     - 0
     - RW
     - 0
     - undo the 1/(1+D) mod 4 precoder
   * -
     -
     - ``BIT_SWAP``
     - 1
     - RW
     - 0
     - exchange the two bits of every symbol
   * -
     -
     - ``DET_ENABLE``
     - 2
     - RW
     - 1
     - the sequence detector delivers from its stage on
   * -
     -
     - ``RETIME_ENABLE``
     - 3
     - RW
     - 1
     - feed-forward timing correction
   * - 0x044
     - ``RETIME``
     - ``GAIN``
     - 9:0
     - RW
     - 67 (200G), 133 (large), 266 (small)
     - timing-correction gain
   * -
     -
     - ``SHIFT``
     - 20:16
     - RW
     - 15
     - timing-correction shift
   * - 0x048
     - ``REL_THR``
     - ``THR0``
     - 7:0
     - RW
     - 28
     - detector margin threshold of grade 1, relative to the squared signal scale
   * -
     -
     - ``THR1``
     - 15:8
     - RW
     - 71
     - detector margin threshold of grade 2, relative to the squared signal scale
   * -
     -
     - ``THR2``
     - 23:16
     - RW
     - 128
     - detector margin threshold of grade 3, relative to the squared signal scale
   * - 0x04C
     - ``SREL_THR``
     - ``THR0``
     - 7:0
     - RW
     - 19
     - slicer error magnitude that lowers the grade from 3, relative to the signal scale
   * -
     -
     - ``THR1``
     - 15:8
     - RW
     - 29
     - slicer error magnitude that lowers the grade from 2, relative to the signal scale
   * -
     -
     - ``THR2``
     - 23:16
     - RW
     - 37
     - slicer error magnitude that lowers the grade from 1, relative to the signal scale
   * - 0x050
     - ``RETIME_SLOPE0`` (200G build only)
     - ``W_M3``
     - 7:0
     - RW
     - -8
     - slope weight w[-3] of the timing correction, two's complement, LSB 1/64
   * -
     -
     - ``W_M2``
     - 15:8
     - RW
     - 9
     - slope weight w[-2] of the timing correction, two's complement, LSB 1/64
   * -
     -
     - ``W_M1``
     - 23:16
     - RW
     - -70
     - slope weight w[-1] of the timing correction, two's complement, LSB 1/64
   * -
     -
     - ``W_0``
     - 31:24
     - RW
     - 22
     - slope weight w[0] of the timing correction, two's complement, LSB 1/64
   * - 0x054
     - ``RETIME_SLOPE1`` (200G build only)
     - ``W_P1``
     - 7:0
     - RW
     - 60
     - slope weight w[+1] of the timing correction, two's complement, LSB 1/64
   * -
     -
     - ``W_P2``
     - 15:8
     - RW
     - -24
     - slope weight w[+2] of the timing correction, two's complement, LSB 1/64
   * -
     -
     - ``W_P3``
     - 23:16
     - RW
     - 9
     - slope weight w[+3] of the timing correction, two's complement, LSB 1/64

.. list-table:: Clock-loop set (set 1)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x060
     - ``CDR_GAIN``
     - ``KP_ACQ``
     - 4:0
     - RW
     - 13 (200G), 12 (large), 12 (small)
     - proportional gain shift, acquisition
   * -
     -
     - ``KI_ACQ``
     - 12:8
     - RW
     - 19 (200G), 18 (large), 18 (small)
     - integral gain shift, acquisition
   * -
     -
     - ``KP_TRK``
     - 20:16
     - RW
     - 12 (200G), 11 (large), 11 (small)
     - proportional gain shift, tracking
   * -
     -
     - ``KI_TRK``
     - 28:24
     - RW
     - 21 (200G), 18 (large), 18 (small)
     - integral gain shift, tracking
   * - 0x064
     - ``CDR_FREQ``
     - ``KF_ACQ``
     - 4:0
     - RW
     - 0
     - frequency-detector gain shift, 0 is full strength
   * -
     -
     - ``FLOCK_WIN``
     - 11:8
     - RW
     - 7
     - frequency-lock window, 2^(FLOCK_WIN + 4) qualified cycles
   * -
     -
     - ``FLOCK_THR``
     - 31:16
     - RW
     - 512 (200G), 256 (large), 128 (small)
     - frequency-lock threshold on the drift of the code rate, units of 2^-21 code per cycle squared
   * - 0x068
     - ``CDR_TRANS``
     - ``MIN_TRANS``
     - 8:0
     - RW
     - 8
     - fewest transitions of a word that updates the loop
   * -
     -
     - ``HOLD_SHIFT``
     - 19:16
     - RW
     - 12
     - span of the measured clock rate that holds the phase, log2 words, 5 or less gives 5

.. list-table:: Sequencer set (set 2)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x080
     - ``SEQ_MIN0``
     - ``SIGDET_MIN``
     - 15:0
     - RW
     - 256
     - cycles of signal detect before calibration
   * -
     -
     - ``CAL_MIN``
     - 31:16
     - RW
     - 256
     - shortest calibration stage
   * - 0x084
     - ``SEQ_MIN1``
     - ``ADAPT_MIN``
     - 15:0
     - RW
     - 12288
     - shortest adaptation stage, which also lasts until the decision-free start of rho has ended and until the clock loop has measured its rate over 1,024 words since any change of rate
   * -
     -
     - ``DET_MIN``
     - 31:16
     - RW
     - 64
     - shortest detector stage
   * - 0x088
     - ``SEQ_TIMEOUT0``
     - ``CAL``
     - 15:0
     - RW
     - 6000
     - calibration timeout
   * -
     -
     - ``FACQ``
     - 31:16
     - RW
     - 16384
     - frequency-acquisition timeout
   * - 0x08C
     - ``SEQ_TIMEOUT1``
     - ``PLOCK``
     - 15:0
     - RW
     - 4000
     - phase-lock timeout
   * -
     -
     - ``ADAPT``
     - 31:16
     - RW
     - 28000
     - adaptation timeout
   * - 0x090
     - ``SEQ_TIMEOUT2``
     - ``DET``
     - 15:0
     - RW
     - 2000
     - detector-stage timeout
   * - 0x094
     - ``SEQ_LOCK``
     - ``LOCK_WIN``
     - 3:0
     - RW
     - 9
     - lock-monitor window, log2 cycles
   * -
     -
     - ``TED_THR``
     - 31:16
     - RW
     - 43
     - clock-loop steadiness threshold of phase lock, relative to the signal scale
   * - 0x098
     - ``SEQ_THR``
     - ``LOCK_THR``
     - 15:0
     - RW
     - 256
     - error-sum threshold of lock, relative to the signal scale
   * -
     -
     - ``UNLOCK_THR``
     - 31:16
     - RW
     - 320
     - error-sum threshold of lock loss, relative to the signal scale

.. list-table:: Adaptation set (set 3)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x0A0
     - ``ADAPT_CTRL``
     - ``FREEZE``
     - 2:0
     - RW
     - 0
     - freeze taps (bit 0), targets (bit 1), rho (bit 2)
   * -
     -
     - ``FORCE``
     - 6:4
     - RW
     - 0
     - hold taps (bit 4), targets (bit 5), rho (bit 6) at the force values
   * - 0x0A4
     - ``ADAPT_MAIN``
     - ``MAIN``
     - 9:0
     - RW
     - 256
     - pinned main tap
   * - 0x0A8
     - ``ADAPT_PRE``
     - ``MIN``
     - 9:0
     - RW
     - 0
     - lower limit of c(-1)
   * -
     -
     - ``MAX``
     - 25:16
     - RW
     - 0
     - upper limit of c(-1)
   * - 0x0AC
     - ``ADAPT_POST``
     - ``MIN``
     - 9:0
     - RW
     - 0
     - lower limit of c(+1)
   * -
     -
     - ``MAX``
     - 25:16
     - RW
     - 0
     - upper limit of c(+1)
   * - 0x0B0
     - ``ADAPT_RHO``
     - ``MAX``
     - 7:0
     - RW
     - 96
     - cap of rho
   * - 0x0B4
     - ``ADAPT_SHIFT0``
     - ``TAP_ACQ``
     - 4:0
     - RW
     - 5
     - tap step shift, acquisition
   * -
     -
     - ``TAP_TRK``
     - 12:8
     - RW
     - 8
     - tap step shift, tracking
   * -
     -
     - ``LEVEL_ACQ``
     - 20:16
     - RW
     - 5
     - target step shift, acquisition
   * -
     -
     - ``LEVEL_TRK``
     - 28:24
     - RW
     - 8
     - target step shift, tracking
   * - 0x0B8
     - ``ADAPT_SHIFT1``
     - ``RHO_ACQ``
     - 4:0
     - RW
     - 6
     - rho step shift, acquisition
   * -
     -
     - ``RHO_TRK``
     - 12:8
     - RW
     - 9
     - rho step shift, tracking
   * -
     -
     - ``BLIND_SHIFT``
     - 20:16
     - RW
     - 5
     - rho step shift, decision-free start
   * -
     -
     - ``BLIND_WINDOWS``
     - 31:24
     - RW
     - 8
     - windows of the decision-free start
   * - 0x0BC
     - ``ADAPT_WINDOW``
     - ``WINDOW``
     - 15:0
     - RW
     - 512
     - adaptation window, sampled symbols
   * -
     -
     - ``LEVEL_MIN``
     - 31:16
     - RW
     - 32
     - fewest samples of each level in a kept window
   * - 0x0C0
     - ``ADAPT_SAT``
     - ``SAT_MAX``
     - 15:0
     - RW
     - 32768 (200G), 16384 (large), 16384 (small)
     - most saturated samples in a kept window

.. list-table:: Force set (set 4)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x100 to 0x13C
     - ``FORCE_TAP`` n
     - ``VALUE``
     - 9:0
     - RW
     - 0
     - force value of tap n (n = 0 is c(-4), the main tap n = 4 is pinned by ADAPT_MAIN)
   * - 0x140 to 0x14C
     - ``FORCE_LEVEL`` n
     - ``VALUE``
     - 9:0
     - RW
     - -96, -32, 32, 96
     - force value of target n
   * - 0x150
     - ``FORCE_RHO``
     - ``VALUE``
     - 7:0
     - RW
     - 0
     - force value of rho

.. list-table:: Calibration set (set 5)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x180
     - ``CAL_CTRL``
     - ``FREEZE``
     - 1:0
     - RW
     - 0
     - freeze offset and gain (bit 0), skew (bit 1)
   * -
     -
     - ``WINDOW``
     - 7:4
     - RW
     - 5
     - calibration window, log2 of 16 cycles
   * - 0x184
     - ``CAL_LEVEL``
     - ``LEVEL_MIN``
     - 15:0
     - RW
     - 384 (200G), 192 (large), 96 (small)
     - fewest samples of each level in a kept window
   * -
     -
     - ``SAT_MAX``
     - 31:16
     - RW
     - 32768 (200G), 16384 (large), 8192 (small)
     - most saturated samples in a kept window
   * - 0x188
     - ``CAL_GAIN``
     - ``PEAK_TARGET``
     - 7:0
     - RW
     - 124
     - target of the window peak magnitude
   * -
     -
     - ``OFFSET_SHIFT``
     - 12:8
     - RW
     - 1
     - offset step shift
   * -
     -
     - ``GAIN_SHIFT``
     - 20:16
     - RW
     - 1
     - gain step shift
   * -
     -
     - ``SETTLE_STEP``
     - 31:24
     - RW
     - 16
     - largest step of a settled window of 1,024 samples of a slice at a loop shift of 1
   * - 0x18C
     - ``CAL_SKEW``
     - ``INTERVAL``
     - 15:0
     - RW
     - 1
     - skew interval, windows
   * -
     -
     - ``SHIFT``
     - 20:16
     - RW
     - 14
     - skew estimate shift
   * - 0x190
     - ``CAL_SCALE``
     - ``FACTOR``
     - 9:0
     - RW
     - 256
     - factor of a gain write, LSB 1/256
   * -
     -
     - ``STEP_ENABLE``
     - 10
     - RW
     - 1
     - background gain step on
   * -
     -
     - ``STEP_WINDOWS``
     - 15:12
     - RW
     - 2
     - windows in a row with the step peak at or above STEP_LIMIT that take a step
   * -
     -
     - ``STEP_LIMIT``
     - 23:16
     - RW
     - 127
     - step peak magnitude that counts a window as over
   * -
     -
     - ``STEP_HYSTERESIS``
     - 27:24
     - RW
     - 8
     - the count of windows over restarts at a step peak below STEP_LIMIT - STEP_HYSTERESIS
   * -
     -
     - ``STEP_INTERVAL``
     - 31:28
     - RW
     - 2
     - fewest windows from one gain change to the next step, log2

.. list-table:: Monitor set (set 6)
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x1C0
     - ``MON_CTRL``
     - ``PRBS_SEL``
     - 1:0
     - RW
     - 2
     - checker pattern, 0 PRBS7, 1 PRBS15, 2 PRBS31
   * -
     -
     - ``HIST_FREEZE``
     - 4
     - RW
     - 0
     - stop histogram updates
   * -
     -
     - ``SNR_WINDOW``
     - 12:8
     - RW
     - 16
     - SNR window, log2 samples (8 to 24)
   * - 0x1C4
     - ``MON_THR``
     - ``PE_THR``
     - 7:0
     - RW
     - 32
     - slicer error magnitude that counts a pseudo-error, relative to the signal scale
   * -
     -
     - ``SAT_THR``
     - 24:16
     - RW
     - 0
     - saturated samples of a word above which SATURATION is raised

.. list-table:: Status and counters, read from the last snapshot
   :header-rows: 1
   :widths: 10 16 16 8 7 13 30

   * - address
     - register
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x200
     - ``ST_LINK``
     - ``STATE``
     - 2:0
     - RO
     - 0
     - sequencer stage
   * -
     -
     - ``LINK_UP``
     - 4
     - RO
     - 0
     - data valid
   * -
     -
     - ``FREQ_LOCK``
     - 5
     - RO
     - 0
     - frequency lock
   * -
     -
     - ``CAL_DONE``
     - 6
     - RO
     - 0
     - offset and gain settled
   * -
     -
     - ``ADAPT_FROZEN``
     - 7
     - RO
     - 0
     - the last adaptation window was discarded
   * -
     -
     - ``ADAPT_BLIND``
     - 8
     - RO
     - 0
     - rho is in its decision-free start
   * -
     -
     - ``PRBS_LOCK``
     - 9
     - RO
     - 0
     - PRBS checker locked
   * -
     -
     - ``PI_CODE``
     - 21:16
     - RO
     - 0
     - phase-interpolator code
   * -
     -
     - ``GAIN_REFUSED``
     - 10
     - RO
     - 0
     - the last gain write was refused
   * - 0x204
     - ``ST_FREQ``
     - ``FREQ``
     - 27:0
     - RO
     - 0
     - frequency accumulator, two's complement
   * - 0x208
     - ``ST_RHO``
     - ``RHO``
     - 7:0
     - RO
     - 0
     - rho of the last commit, two's complement
   * - 0x20C
     - ``ST_GAIN``
     - ``COMMON``
     - 9:0
     - RO
     - 0
     - common gain in force, LSB 1/512
   * -
     -
     - ``STEPS``
     - 31:16
     - RO
     - 0
     - background gain steps since rx_clk reset
   * - 0x210 to 0x21C
     - ``ST_LEVEL`` n
     - ``VALUE``
     - 9:0
     - RO
     - 0
     - target n of the last commit, two's complement
   * - 0x220 to 0x25C
     - ``ST_TAP`` n
     - ``VALUE``
     - 9:0
     - RO
     - 0
     - active tap n, two's complement
   * - 0x260
     - ``ST_EVENTS``
     - ``TIMEOUTS``
     - 15:0
     - RO
     - 0
     - stage timeouts since rx_clk reset
   * -
     -
     - ``RELOCKS``
     - 31:16
     - RO
     - 0
     - relocks since rx_clk reset
   * - 0x264
     - ``ST_DISCARDS``
     - ``ADAPT``
     - 15:0
     - RO
     - 0
     - discarded adaptation windows since rx_clk reset
   * -
     -
     - ``CAL``
     - 31:16
     - RO
     - 0
     - discarded calibration windows since rx_clk reset
   * - 0x270
     - ``CNT_WORDS``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - valid words on m_rx_data
   * - 0x274
     - ``CNT_PRBS_ERR``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - PRBS error flags while locked
   * - 0x278
     - ``CNT_SAT``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - saturated ingress samples
   * - 0x27C
     - ``CNT_DISAGREE``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - symbols where detector and final slicer differ
   * - 0x280
     - ``CNT_PSEUDO_ERR``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - slicer errors of magnitude at or above the applied PE_THR
   * - 0x284
     - ``SNR_SUM``
     - ``VALUE``
     - 31:0
     - RO
     - 0
     - sum of squared slicer errors over the last SNR window

.. register tables end
