==================================
Merak-TIADC Coefficient Design
==================================

1. Design
=========

Every fixed filter of the block is designed in SciPy by
``scripts/design_coeffs.py`` and committed as generated tables. Each tap is a
signed 24-bit word (``COEF_W``) with 20 fraction bits (``COEF_FRAC``). The taps
of the filters in the signal path are sums of at most four signed powers of
two in canonical signed digit form, so that every fixed multiply is a few
shifted adds. The estimator tables feed a serial multiply and are plain
rounded integers.

The script writes three files, each marked as generated on its first line.

* ``rtl/mk_coeffs.vh`` holds the tables as flat localparam vectors, with tap
  ``d`` of a table of half-length ``H`` at bits ``(d+H)*24 +: 24``, and the
  number of nonzero digits of each SOPOT table (``<NAME>_DIGITS``). The
  equalizer table is the one table that is not centred. Its span is given by
  ``BWEQ_E_FIRST`` and ``BWEQ_E_LAST``, and its tap ``d`` sits at bits
  ``(d-BWEQ_E_FIRST)*24 +: 24``.
* ``rtl/mk_cos_table.vh`` holds the function ``cos_quarter``, which returns
  ``round(131071*cos(pi/2*index/1024))`` for ``index`` 0 to 1024.
* ``dv/model/coeff_table.py`` holds the same integers as Python lists, at
  index ``d + H`` (``d - BWEQ_E_FIRST`` for ``BWEQ_E``), the span of
  ``BWEQ_E`` and ``COS_QUARTER``.

``make coeffs-check`` runs the script with ``--check``. It parses the committed
``rtl/mk_coeffs.vh`` and ``rtl/mk_cos_table.vh``, recomputes every frequency
response on a grid of 801 frequencies (and 81 values of phi for the VDFs), and
fails on any bound of section 4, on a tap with more than four signed digits,
or on an equalizer span other than the design's.

2. Tables
=========

The tables and their contents are listed below.

.. list-table:: Coefficient tables
   :header-rows: 1

   * - Name
     - Taps
     - Content
     - Digits
   * - ``VDF_T_C1`` .. ``VDF_T_C3``
     - 33
     - timing-skew VDF subfilters 1 to 3, centre included
     - 122, 120, 126
   * - ``VDF_B_C1`` .. ``VDF_B_C3``
     - 33
     - bandwidth VDF subfilters 1 to 3, centre included
     - 131, 131, 130
   * - ``LPF_Q``
     - 103
     - refit of ``w[d]/(1 - w[0])`` with ``w[0]`` held (section 3.3),
       ``q[0] = 0``
     - 400
   * - ``LPF_W``
     - 103
     - low-pass ``w[d]``, centre included
     - 372
   * - ``BWEQ_E``
     - 33, ``d`` = -8 to 24
     - equalizer for ``F(e^jw, 0)``
     - 131
   * - ``EST_B_C0`` .. ``EST_B_C3``
     - 65
     - fit of ``F(e^jw, 0) C_l(e^jw)`` for the bandwidth bank, ``C_0 = 1``
     - plain

The subfilter ``c_0`` of both VDFs is a unit impulse and is not stored. The
VDF response is ``H(e^jw, phi) = 1 + sum_l C_l(e^jw) phi^l`` for l = 1 to 3.

3. Filter Design
================

3.1 Timing-skew VDF
-------------------

``C_1`` to ``C_3`` approximate ``exp(-j w phi) - 1`` by weighted least squares
over w in [0, 0.8 pi] (161 points) and phi in [-0.1, 0.1] (41 points), with
unit weight. The response is conjugate symmetric, so the negative frequencies
add nothing. Odd subfilters are antisymmetric and even subfilters symmetric,
which the target holds exactly, and the design keeps that symmetry through
quantization.

3.2 Bandwidth VDF
-----------------

``C_1`` to ``C_3`` approximate ``F(e^jw, phi)/F(e^jw, 0) - 1`` over the same
grid, with ``F`` the first-order bandwidth model of the method paper (Tsui and
Chan, "A Novel Iterative Structure for Online Calibration of M-Channel
Time-Interleaved ADCs", section VI-B, eq. 45) for M = 16. A guard band from
0.82 pi to pi carries weight 0.01 so that the taps stay bounded, because
without it the fit places taps of up to 24 there. The model holds an echo at
16 samples whose second term at 32 samples lies outside 33 taps, so the error
cannot reach the timing bank's bound.

3.3 Low-pass filter
-------------------

``w`` is a type I minimax design of 103 taps with passband [0, 0.8 pi] and
stopband [0.9 pi, pi], solved as a linear program. The stopband weight is 0.1,
chosen with the convergence study because it leaves the smallest passband
error in ``LPF_Q`` after quantization (Merak-TIADC Convergence Study, section 7).
``LPF_Q`` is refitted on its own with ``w[0]`` held, because the rebuilt
reserved sample is ``sum q[d] x[n-d]`` and its error per unit input is the
passband error ``|Q(e^jw) - 1|``.

3.4 Equalizer
-------------

``BWEQ_E`` fits ``1/F(e^jw, 0)`` over [0, 0.8 pi] by complex minimax, solved
as a linear program on the projections of the error on 16 directions as in
section 3.5. Its 33 taps sit at ``d`` = -8 to 24 on ``X[n-d]``, because
``1/F(e^jw, 0)`` holds the factor ``1 - exp(-pi) exp(-j16w)``, an echo 16
samples late whose tail a centred window cannot hold. A guard band from
0.82 pi to pi carries weight 1e-4 so that the taps stay bounded. The taps are
quantized by the minimax form of section 3.6.

The quantized table meets 2.2e-4 with a white-noise gain of 1.43. A
least-squares fit is not used. Four-digit quantization raises its error to
5.5e-4, and its gain above 0.8 pi raises the quantization noise, with a
white-noise gain of 1.66. The two-pass aGSI with tables then loses 0.6 dB of
SNDR in the target 1 case of the bandwidth model. A centred minimax table
over ``d`` = -16 to 16 meets only 1.3e-3 and loses 2.3 dB (Merak-TIADC
Convergence Study, section 10).

3.5 Estimator tables
--------------------

In the bandwidth model the estimator takes ``G_l``, the response of
``EST_B_Cl`` at the reference frequency, as ``F(e^jw, 0) C_l(e^jw)``, where
``C_l`` is the response of the committed ``VDF_B_Cl`` and ``C_0 = 1``. An
error in ``G_0`` biases every estimated gain by about the same relative
amount, so each table is fitted directly to its target on all 65 taps. The
error is measured relative to ``|F(e^jw, 0)|`` for every ``l``, because each
``G_l`` enters the model as ``phi^l G_l`` beside ``G_0``.

The fit is a complex minimax problem solved as a linear program, with the
complex error bounded through its projections on 16 directions. Over the
reference band the error is held to 2e-5, and over [0, 0.8 pi] it is made as
small as that allows. Above 0.82 pi the absolute error is only capped at 2 to
keep the taps bounded. The taps are rounded to 20 fraction bits.

The reference band is ``REF_FREQ`` from 0x3200_0000 to 0x3600_0000 (0.390625
pi to 0.421875 pi). It holds the recommended 0x3400_0000 and every reference
frequency near it whose phase step between two updates of a sub-ADC is 0.75
turn, for Msigma 7 to 63, which are the frequencies the tests use.

The 65-tap window cannot give 1e-4 over the whole band. ``F`` has an echo
every 16 samples with a decay of ``exp(-pi)``, so the echo at 48 samples
(8e-5) lies outside the window, and each ``C_l`` spreads the echo at 32
samples (1.9e-3) past tap 32.

3.6 Quantization
----------------

The free taps are fixed one at a time, largest first, each to the nearest
value with at most four signed digits, and the remaining taps are refitted by
the same least-squares or minimax problem. A coordinate search then moves each
tap up to two representable values either way while the worst-case error
falls.

4. Error Bounds
===============

The bounds below are checked on the committed tables by ``make coeffs-check``,
which also measured the values shown. Every error is the largest absolute
response error over ``|w| <= 0.8 pi``, and over ``|phi| <= 0.1`` for the VDFs.
The estimator errors are relative to ``|F(w, 0)|`` instead, and the first of
them covers only the reference band of section 3.5. The timing bank meets
1e-4 (-80 dB, below half an LSB of a 12-bit full-scale sine), which keeps its
model error under the -80 dBFS spur limit of the accuracy target (Merak-TIADC
requirements, target 1). Four signed digits limit ``LPF_Q`` to about 1e-3.
Merak-TIADC Convergence Study, sections 3 and 5, shows that this costs at most
0.4 dB of SNDR with 12-bit samples against the same form with unquantized
taps.

.. list-table:: Error bounds
   :header-rows: 1

   * - Quantity
     - Bound
     - Measured
   * - ``|H_T(w, phi) - exp(-j w phi)|``
     - 1.0e-4
     - 3.1e-5
   * - ``|H_B(w, phi) - F(w, phi)/F(w, 0)|``
     - 1.2e-3
     - 1.05e-3
   * - ``|Q(w) - 1|``
     - 1.0e-3
     - 8.6e-4
   * - ``|W(w) - 1|``
     - 3.0e-4
     - 2.0e-4
   * - ``|W(w)|`` for ``0.9 pi <= |w| <= pi``
     - 2.5e-3
     - 2.0e-3
   * - ``|E(w) F(w, 0) - 1|``
     - 3.0e-4
     - 2.2e-4
   * - ``|G_l(w) - F(w, 0) C_l(w)| / |F(w, 0)|``, reference band, ``l`` = 0 to 3
     - 1.0e-4
     - 2.4e-5
   * - the same over ``|w| <= 0.8 pi``, ``l`` = 0
     - 2.5e-4
     - 2.0e-4
   * - the same over ``|w| <= 0.8 pi``, ``l`` = 1 to 3
     - 2.5e-3
     - 2.1e-3

The bandwidth bounds are what 33 taps can meet, not what a 12-bit converter
would need. The equalizer bound is set by four-digit quantization, because
its design before quantization meets 1.1e-4. The equalizer error is a fixed response ripple common to all
sub-ADCs, so it makes no interleave spur. The estimator tables enter only at
the reference frequency, where a relative error in ``G_0`` shifts the
estimated gain by about the same amount. The check evaluates the reference
band on 401 frequencies, and its whole-band estimator bounds are what 65 taps
meet with the reference band held.
