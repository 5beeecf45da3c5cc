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

The script writes three files, each marked as generated on its first line:

* ``rtl/mk_coeffs.vh``: the tables as flat localparam vectors, tap ``d`` of a
  table of half-length ``H`` at bits ``(d+H)*24 +: 24``, plus the number of
  nonzero digits of each SOPOT table (``<NAME>_DIGITS``).
* ``rtl/mk_cos_table.vh``: the function ``cos_quarter``, which returns
  ``round(131071*cos(pi/2*index/1024))`` for ``index`` 0 to 1024.
* ``dv/model/coeff_table.py``: the same integers as Python lists, index
  ``d + H``, and ``COS_QUARTER``.

``make coeffs-check`` runs the script with ``--check``. It parses the committed
``rtl/mk_coeffs.vh`` and ``rtl/mk_cos_table.vh``, recomputes every frequency
response on a grid of 801 frequencies (and 81 values of phi for the VDFs), and
fails on any bound of section 4, on a tap with more than four signed digits, or
on an estimator table that is not the exact product of its committed factors.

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
     - ``q[d] = w[d]/(1 - w[0])``, ``q[0] = 0``
     - 400
   * - ``LPF_W``
     - 103
     - low-pass ``w[d]``, centre included
     - 372
   * - ``BWEQ_E``
     - 33
     - equalizer for ``F(e^jw, 0)``
     - 132
   * - ``EST_B_C0`` .. ``EST_B_C3``
     - 65
     - ``c_l * f0`` of the bandwidth bank, ``c_0`` a unit impulse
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
grid, with ``F`` the first-order bandwidth model of the Tsui and Chan paper
(section VI-B, eq. 45) for M = 16. A guard band from 0.82 pi to pi carries
weight 0.01 so that the taps stay bounded, because without it the fit places
taps of up to 24 there. The model holds an echo at 16 samples whose second
term at 32 samples lies outside 33 taps, so the error cannot reach the timing
bank's bound.

3.3 Low-pass filter
-------------------

``w`` is a type I minimax design of 103 taps with passband [0, 0.8 pi] and
stopband [0.9 pi, pi], solved as a linear program. The stopband weight is 0.1,
chosen with the convergence study because it leaves the smallest passband
error in ``LPF_Q`` after quantization (Merak-TIADC Convergence Study, section 7).
``LPF_Q`` is refitted on its own with ``w[0]`` held, because the rebuilt
reserved sample is ``sum q[d] x[n-d]`` and its error per unit input is the
passband error ``|Q(e^jw) - 1|``.

3.4 Equalizer and estimator tables
----------------------------------

``BWEQ_E`` fits ``1/F(e^jw, 0)`` and ``f0`` fits ``F(e^jw, 0)`` by least
squares over [0, 0.8 pi], each with a guard band of weight 0.001. ``f0`` is
rounded to 20 fraction bits. ``EST_B_Cl`` is the exact convolution of the
committed ``VDF_B_Cl`` with the rounded ``f0``, rounded half up to 20 fraction
bits, and ``EST_B_C0`` is ``f0`` itself on 65 taps.

3.5 Quantization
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
response error over ``|w| <= 0.8 pi``, and over ``|phi| <= 0.1`` for the VDFs. The
timing bank meets 1e-4 (-80 dB, below half an LSB of a 12-bit full-scale sine),
which keeps its model error under the -80 dBFS spur limit of target 1. Four
signed digits limit ``LPF_Q`` to about 1e-3. The convergence study shows that
this costs at most 0.4 dB of SNDR with 12-bit samples against the same
form with unquantized taps (sections 3 and 5 there).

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
     - 2.5e-3
     - 2.1e-3
   * - ``|F0(w) - F(w, 0)|``
     - 7.0e-3
     - 6.4e-3

The bandwidth bounds are what 33 taps can meet, not what a 12-bit converter
would need. The equalizer error is a fixed response ripple common to all
sub-ADCs, so it makes no interleave spur. The ``f0`` error enters the
estimator only at the reference frequency.
