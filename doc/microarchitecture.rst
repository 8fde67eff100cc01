Microarchitecture
=================

The receiver is a fixed-latency stream. Every unit accepts one word per rx_clk cycle, produces one
word per cycle and registers its outputs. Adaptive state (coefficients, level targets, phase and
calibration) changes only between words.

.. code-block:: text

   s_adc_data -> ingress -> ffe -> slicer -> [mlse] -> decode -> m_rx_data, m_rx_rel, m_rx_valid
                    ^        ^       |  |                  ^
        [tical] ----+  [adapt]-------+  +--> cdr --> m_pi_code
                                                        |
   sig_det -> sync -> seq (stage enables, link_up) -----+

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
main tap 256 (1.0) and zero elsewhere.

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

Decoder
-------

For every lane the decoder forms G[n] = (d[n] + d[n-1]) mod 4 when ``precode`` is set, or G[n] = d[n]
otherwise, maps G through the Gray code of the interface specification, swaps the two bits when
``bit_swap`` is set and registers the result. ``m_valid`` is ``s_valid`` and ``link_up`` in the cycle
before, so a drop of ``link_up`` clears ``m_valid`` at the next edge without waiting for the pipeline.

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

Loop filter
~~~~~~~~~~~

Not yet written.

Sequencer
---------

Not yet written.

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
   * - ``seq_state``
     - sequencer stage
   * - ``cdr_freq``
     - clock-loop frequency accumulator
