Interface
=========

argali-rx receives one word of ADC samples in every rx_clk cycle and delivers two bits and a two-bit
reliability for every symbol of that word. The datapath never stalls. Every port change described here
is seen at a rising edge of its clock, and "cycle k" is the clock period that ends with rising edge k.

The block is built from one source for two sizes through the top-level parameter ``LANES``.

.. list-table:: Builds
   :header-rows: 1

   * - item
     - large build
     - small build
   * - ``LANES`` (symbols per word)
     - 144
     - 72
   * - symbol rate
     - 53.125 GBd
     - 26.5625 GBd
   * - bits per rx_clk cycle
     - 288
     - 144
   * - rx_clk
     - 368.9 MHz
     - 368.9 MHz
   * - pclk
     - 100 MHz, asynchronous to rx_clk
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

Until the register file is built, ``irq`` is low and every APB access completes in its first access
cycle with ``s_apb_pslverr`` high and ``s_apb_prdata`` zero.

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
order work in the same way on either source.

``m_rx_rel`` gives the reliability of each symbol in four grades, 0 the least reliable. From the
detector it is the add-compare-select margin on the survivor path at the step that decided the
symbol, graded by three programmed thresholds. From the final slicer it is graded from the magnitude
of the slicer error by three other thresholds, so a sample near a decision threshold is graded low.
The section on the sequence detector in the microarchitecture document gives both formulas and the
reset thresholds.

Phase interpolator and skew trims
---------------------------------

An increase of ``m_pi_code`` by one delays the sampling instant of every slice by 1/64 UI. The code
wraps modulo 64 and moves by at most 4 codes from one cycle to the next, so the difference of two
successive codes, taken as a signed number from -32 to 31, is the step. The interpolator outside the
block integrates the steps, so a wrap is a continuous rotation of the sampling phase.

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
     - 8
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
     - ``m_rx_data`` after edge k + 37
     - 37

The latency is the same whether the detector or the final slicer delivers the word.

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
     - Every APB access is refused while in reset (``s_apb_pready`` is low). rx_clk-domain state is
       unchanged, and the link keeps running with the settings it has.

A soft relock through the sequencer keeps the phase code and moves it only within the slew limit.

Settings and calibration in traffic
-----------------------------------

Settings that act on one word together reach it together. A commit of adapted taps, targets and rho
takes effect between two words, and the first word equalized with the new taps is also the first
word sliced and detected with the new targets and rho. Every word carries a one-bit table version for
this, and the detector keeps the old and new expected-value tables until the words of the old
version have left it. A further commit is not accepted until then. Interleave calibration changes the
ingress offsets and gains and the skew trims between words. A window of calibration or adaptation in
which a level is under-represented or saturation is excessive is discarded and changes nothing, so a
long single-level run leaves every correction, trim, tap, target and rho unchanged. None of these
updates makes a gap, loss or duplicate.

Rule for the register file
--------------------------

The register file is not built yet. A reset of one clock domain alone will never change the settings
in force in the other domain. A pclk reset is sent to the rx_clk domain as a link-down request. The
rx_clk end stops taking sets, aligns its last-seen toggles and acknowledges, and only then do the
pclk shadow registers and outgoing toggles return to their reset values. A request in flight when
either end resets completes with PSLVERR.
