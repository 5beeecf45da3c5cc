==============================
Merak-TIADC Estimator
==============================

1. Design
=========

The estimator fits the offset ``alpha``, gain ``beta`` and spectral parameter
``phi`` of every sub-ADC to its reserved samples with the NLMS or LMS update of
the method paper ("A Novel Iterative Structure for Online Calibration of
M-Channel Time-Interleaved ADCs", section IV, eq. 12, 16, 17 and 21). It is
built from three units.

* mk_guard qualifies every reserved sample against the block valid bit, the
  over-range history and its residual, tracks acquisition, runs the
  divergence watchdog with rollback and the out-of-band monitor, and produces
  the guard events and counts.
* mk_farrow_est computes the subfilter responses ``G_l`` at the reference
  frequency in a serial pass, and the reference terms ``u_l`` of up to three
  reserved samples a clock.
* mk_nlms holds the state of the sixteen sub-ADCs, computes the
  normalization, runs the update loop of up to three samples a clock, clamps
  the result and writes it back.

Cycles are those of the Datapath and Unit Contract, section 1. A value read
"in cycle ``t``" includes every write made at the end of cycle ``t-1`` or
earlier, and a register written at the end of cycle ``t`` shows its new value
from cycle ``t+1``. Every reserved sample is handled relative to the cycle
``T0`` in which its block leaves mk_ingest, which is the cycle in which it is
presented on the ``res_*`` ports. A reserved sample is called a slot below,
and ``k`` is its lane, which is also its sub-ADC.

All arithmetic is on integers. ``rnd``, ``satW``, ``cos_t``, ``sin_t`` and
``idx`` are the operators of the Datapath and Unit Contract, section 1, and
``clamp(v, L)`` is ``min(max(v, -L), L)``. The LSB of each quantity is given in
section 2, and each equation below is written on the integer codes.

2. Number Formats
=================

Each quantity of the estimator has the format listed below. The width includes
the sign bit for signed quantities.

.. list-table:: Estimator formats
   :header-rows: 1

   * - Quantity
     - Symbol
     - Width
     - LSB
     - Notes
   * - Step size ``MU``
     - ``mu``
     - 18
     - 2^-16
     - unsigned
   * - Regularization ``ZETA``
     - ``zeta``
     - 24
     - 2^-30
     - unsigned
   * - Reference amplitude ``TRIM_AMP``
     - ``A``
     - 18
     - 2^-16
     - unsigned, of full scale
   * - Reserved code
     - ``c``
     - 12
     - 2^-11
     - ``res_slot_code``, the sample ``sigma``
   * - alpha, beta, phi state
     - ``alpha``, ``beta``, ``phi``
     - 24
     - 2^-22
     - ``PAR_W``, clamped to ``ALPHA_LIMIT``, ``BETA_LIMIT``, ``PHI_LIMIT``
   * - phi squared register
     - ``phi2``
     - 17
     - 2^-22
     - ``rnd(phi*phi, 22)``
   * - phi cubed register
     - ``phi3``
     - 14
     - 2^-22
     - ``rnd(phi2*phi, 22)``
   * - Pass phase residual
     - ``r_d``
     - 20
     - 2^-32 turn
     - section 3.1
   * - Residual angle
     - ``w_d``
     - 15
     - 2^-24 rad
     - section 3.1
   * - Corrected cosine and sine
     - ``cf_d``, ``sf_d``
     - 18
     - 2^-17
     - amplitude 131071, as ``cos_t``
   * - Subfilter response
     - ``GR_l``, ``GI_l``
     - 22
     - 2^-18
     - real and imaginary part of ``G_l``, ``l`` = 0 to 3
   * - Scaled reference
     - ``ac``, ``as``
     - 23
     - 2^-20
     - ``A*cos(theta)``, ``A*sin(theta)``
   * - Reference term
     - ``u_l``
     - 23
     - 2^-20
     - saturated
   * - Model sum
     - ``P``, ``P'``
     - 24
     - 2^-20
     - never saturates
   * - Model product
     - ``Q``
     - 24
     - 2^-20
     - ``(1+beta)*P``
   * - Slope coefficients
     - ``k2``, ``k3``
     - 22, 19
     - 2^-22
     - ``(1+beta')*2*phi'``, ``(1+beta')*3*phi2'``
   * - Gradient, phi term
     - ``g3``
     - 24
     - 2^-20
     - ``(1+beta')*dP'/dphi'``
   * - Error
     - ``e``
     - 27
     - 2^-22
     - exact
   * - Saturated error
     - ``ed``
     - 24
     - 2^-22
     - multiplier operand
   * - Denominator
     - ``den``
     - 36
     - 2^-30
     - ``zeta + |grad|^2``, at least 2^30
   * - Scaled gradient
     - ``Pm``, ``Gm``
     - 24
     - 2^-18
     - ``P'*mu``, ``g3*mu``
   * - Reciprocal seed
     - ``x0``
     - 10
     - 2^-10
     - unsigned, table ``SEED``
   * - Newton-Raphson correction
     - ``z``
     - 12
     - 2^-18
     - ``1 - D*x0``, relative
   * - Normalized gradient
     - ``n_a``, ``n_b``, ``n_p``
     - 22
     - 2^-18
     - ``n_a`` unsigned below 2^20, ``n_b`` and ``n_p`` saturated
   * - Parameter step
     - ``d_a``, ``d_b``, ``d_p``
     - 28
     - 2^-22
     - before the clamped add

The clamp keeps ``|phi| <= 0.1``, ``|beta| <= 0.25`` and ``|alpha| <= 0.25``,
and the reference terms are saturated to ``|u_l| < 4``, so ``P``, ``P'``,
``k2``, ``k3``, ``Q``, ``g3``, ``Pm``, ``Gm``, ``e`` and ``den`` never leave
the widths above.

3. Subfilter Responses
======================

3.1 Serial pass
---------------

The reference is a tone of phase step ``F`` (``REF_FREQ``) per sample, so the
output of subfilter ``C_l`` at a reserved instant of phase ``theta`` is
``A*Re{G_l*exp(j*theta)}`` with ``G_l = sum_d C_l[d]*exp(-j*2*pi*d*F/2^32)``.
The subfilters depend on the mismatch model captured at the start of the pass,
as listed below. Taps outside the table are zero.

.. list-table:: Subfilters by model
   :header-rows: 1

   * - Model
     - ``C_0``
     - ``C_1``, ``C_2``, ``C_3``
   * - timing (0)
     - unit impulse, ``G_0 = 1`` exactly
     - ``VDF_T_C1..3``, ``d`` = -16 to 16
   * - bandwidth (1)
     - ``EST_B_C0``, ``d`` = -32 to 32
     - ``EST_B_C1..3``, ``d`` = -32 to 32

With ``p_d = (-d*F) mod 2^32`` the pass splits the phase of tap ``d`` into
the table index ``i_d = idx(p_d)`` and the residual ``r_d``, which is bits 19
to 0 of ``p_d`` read as a signed 20-bit number (-2^19 to 2^19-1), so that
``p_d = i_d*2^20 + r_d`` modulo 2^32. The table values are corrected by the
first-order term of the residual angle::

   w_d  = rnd(r_d * 25736, 20)
   cf_d = cos_t(i_d) - rnd(sin_t(i_d) * w_d, 24)
   sf_d = sin_t(i_d) + rnd(cos_t(i_d) * w_d, 24)

The constant 25736 is ``round(pi*2^13)``, so ``w_d`` is the residual angle
``2*pi*r_d/2^32`` in units of 2^-24 rad, and ``|w_d| <= 12868``. ``cf_d``
and ``sf_d`` lie in [-131071, 131071] for every index and residual. With the
taps as signed integers with 20 fraction bits, the pass computes for every
``l`` that the table gives::

   GR_l = sat22(rnd(sum_{d=-32..32} C_l[d] * cf_d, 19))
   GI_l = sat22(rnd(sum_{d=-32..32} C_l[d] * sf_d, 19))

In the timing model ``GR_0 = 2^18`` and ``GI_0 = 0``. The sums are exact.
When ``F`` is a multiple of 2^20 every ``w_d`` is zero and ``cf_d``, ``sf_d``
are the table values. The pass takes one tap a clock over 4 x 65 taps, and it
borrows the cosine table and the first two multipliers of slot 0.

3.2 When the pass runs
----------------------

A pass starts in cycle 0 after reset and in every cycle ``c`` in which
``cfg_ref_freq`` or ``cfg_model`` differs from the value captured by the last
pass start. A pass captures both in its start cycle, and a new start abandons
a running pass. Every slot with ``T0`` in ``[c, c + G_HOLD - 1]``, where
``c`` is the last pass start and ``G_HOLD`` is 272, is held. A held slot is
never used and is counted by no counter other than the guard counters of
section 7. Slots with ``T0 < c`` complete with the responses of the previous
pass.

3.3 Accuracy
------------

For every index and every ``w_d``, the pair ``(cf_d, sf_d)`` lies within 1.42
codes of ``131071*exp(j*2*pi*p_d/2^32)``. The error is made of the rounding
of the table and of the correction (half a code each, in each part), the
dropped second-order term (0.04 code) and the rounding of ``w_d`` (0.005
code). With ``G_l`` the exact response of the committed taps at ``F``, the
responses therefore meet, at every ``F``::

   |(GR_l + j*GI_l)*2^-18 - (131071/131072)*G_l|
        <= 1.42*2^-37*sum_d |C_l[d]| + 2^-18.5

The factor 131071/131072 is the amplitude of ``cos_t``, which ``ac`` and
``as`` of section 4.1 carry as well. ``make coeffs-check`` evaluates the
correction for all 4096 indices and all 25,737 values of ``w_d``, and
evaluates the equations of section 3.1 at every ``F`` from 0x3200_0000 to
0x3600_0000 in steps of 2^12 and at 20,000 random ``F`` over the whole 32-bit
range. The bound and the largest error it found are listed below for each
subfilter.

.. list-table:: Response error, ``make coeffs-check``
   :header-rows: 1

   * - Subfilter
     - ``sum |C_l|``
     - Bound
     - Largest error found
   * - ``VDF_T_C1``
     - 4.54
     - 5.2e-5
     - 2.7e-5
   * - ``VDF_T_C2``
     - 4.43
     - 5.1e-5
     - 1.9e-5
   * - ``VDF_T_C3``
     - 4.38
     - 5.0e-5
     - 2.3e-5
   * - ``EST_B_C0``
     - 4.78
     - 5.4e-5
     - 1.1e-5
   * - ``EST_B_C1``
     - 4.11
     - 4.7e-5
     - 1.3e-5
   * - ``EST_B_C2``
     - 4.32
     - 4.9e-5
     - 1.2e-5
   * - ``EST_B_C3``
     - 7.62
     - 8.5e-5
     - 2.0e-5

Without the correction, the phase of each tap would be rounded to 1/4096
turn, and the error would reach 2.3e-3 at frequencies off the 2^20 grid.

The bound is a property of the computation, not of the subfilters. The
subfilters are a Farrow model of the mismatch designed over ``|w| <= 0.8 pi``
(Merak-TIADC Coefficient Design, sections 3.1 and 3.2), so ``G_l`` describes
the mismatch only for a reference inside that band, which is ``|F| <= 0.4``
turn with ``F`` read as a signed fraction of a turn. Outside it the responses
are still computed within the bound, but they no longer follow the mismatch.
At ``REF_FREQ`` 0x7D00_0000, ``|G_1|`` of ``VDF_T_C1`` is 0.84 against about
3.07 for an exact derivative, and ``phi`` runs to its clamp. Such a value is a
reference configuration error (section 10.2).

4. Slot Arithmetic
==================

4.1 Reference terms
-------------------

For a slot with phase ``p`` (``res_slot_phase``) and ``A`` sampled in cycle
``T0``::

   cs   = cos_t(idx(p))
   sn   = sin_t(idx(p))
   ac   = rnd(A * cs, 13)
   as   = rnd(A * sn, 13)
   u_l  = sat23(rnd(GR_l * ac - GI_l * as, 18))        l = 0..3

4.2 Normalization
-----------------

The normalization path reads ``beta'``, ``phi'``, ``phi2'`` and ``phi3'`` of
sub-ADC ``k`` in cycle ``T0+3`` (section 5). With ``mu``, ``zeta`` and the
estimator choice (``CTRL.EST_LMS``) sampled in cycle ``T0``::

   k2   = rnd((2^22 + beta') * phi', 21)
   k3   = rnd(3 * (2^22 + beta') * phi2', 22)
   P'   = u_0 + rnd(u_1*phi' + u_2*phi2' + u_3*phi3', 22)
   g3   = u_1 + rnd(u_1*beta' + u_2*k2 + u_3*k3, 22)
   den  = rnd(2^40 + zeta*2^10 + P'*P' + g3*g3, 10)
   Pm   = rnd(P' * mu, 18)
   Gm   = rnd(g3 * mu, 18)

``k2`` and ``k3`` depend only on the state read, so ``g3``, which is
``(1+beta')`` times the slope of ``P'`` in ``phi'``, is formed from ``u_l``
in one product step, as ``P'`` is. ``den`` is ``zeta + 1 + P'^2 + g3^2`` with
LSB 2^-30, where the 1 is the offset term of the gradient ``[1, P', g3]``, so
``den >= 2^30`` and the reciprocal needs no guard against zero.

The reciprocal is a seed table and one Newton-Raphson step, and its last
product is taken together with the step size and the gradient::

   E    = bitlength(den) - 31                          0..5
   D    = den >> (E + 10)                              2^20 <= D < 2^21
   x0   = SEED[(D >> 13) mod 128]
   z    = rnd(2^30 - D*x0, 12)                         -1106..1104

``SEED[j] = floor((2^19 + 257 + 2*j) / (514 + 4*j))`` for ``j`` = 0 to 127,
which is ``2^18/(257 + 2*j)`` rounded half up (1020 for ``j`` = 0, 513 for
``j`` = 127). It is a constant table computed at elaboration.
``x0*(2^18 + z)`` is ``2^48/D`` within 2e-5 relative, so
``x0*(2^18 + z)*2^-(E+58)`` is ``1/den``. With ``rnd(v, 0) = v``, the
normalized gradient is::

   n_a  = 4*mu                                                LMS
   n_b  = sat22(Pm)                                           LMS
   n_p  = sat22(Gm)                                           LMS
   n_a  = rnd(rnd(mu, E) * x0 * (2^18 + z), 26)               NLMS
   n_b  = sat22(rnd(rnd(Pm, E) * x0 * (2^18 + z), 28))        NLMS
   n_p  = sat22(rnd(rnd(Gm, E) * x0 * (2^18 + z), 28))        NLMS

so ``n_a`` is ``mu/den`` and ``n_b``, ``n_p`` are ``mu*P'/den`` and
``mu*g3/den`` with LSB 2^-18 in NLMS, and ``mu``, ``mu*P'`` and ``mu*g3`` in
LMS. Because ``den`` is at least ``2^(E+30)``, rounding ``Pm`` and ``Gm`` by
``E`` moves ``n_b`` and ``n_p`` by at most half an LSB, and rounding ``mu``
moves ``n_a`` by at most two.

4.3 Update
----------

The loop reads ``alpha``, ``beta``, ``phi``, ``phi2`` and ``phi3`` of sub-ADC
``k`` in cycle ``T0+9``::

   P    = u_0 + rnd(u_1*phi + u_2*phi2 + u_3*phi3, 22)
   Q    = rnd((2^22 + beta) * P, 22)
   e    = c*2^11 - alpha - 4*Q
   ed   = sat24(e)
   d_a  = rnd(ed * n_a, 18)
   d_b  = rnd(ed * n_b, 18)
   d_p  = rnd(ed * n_p, 18)
   alpha_new = clamp(alpha + d_a, ALPHA_LIMIT)
   beta_new  = clamp(beta  + d_b, BETA_LIMIT)
   phi_new   = clamp(phi   + d_p, PHI_LIMIT)

``e`` is ``sigma - sigma_hat`` with ``sigma_hat = alpha + (1+beta)*P``, and
the step is added, so the update is ``gamma + mu*e*grad/(zeta + |grad|^2)``
for NLMS and ``gamma + mu*e*grad`` for LMS. The update is clamped when any of
the three sums lies outside its limit.

4.4 phi2 and phi3
-----------------

``phi2`` and ``phi3`` are refreshed after the loop, from the written value::

   phi2_new = rnd(phi_new * phi_new, 22)       written at the end of T0+17
   phi3_new = rnd(phi2_new * phi_new, 22)      written at the end of T0+19

After reset all five state values of every sub-ADC are zero.

5. Timing
=========

5.1 Pipeline
------------

Each slot has its own pipeline, so the three slots of a block run side by
side and never depend on one another, because they belong to different
sub-ADCs. The steps of a slot occupy the cycles listed below.

.. list-table:: Slot pipeline
   :header-rows: 1

   * - Cycle
     - Unit
     - Step
   * - ``T0``
     - mk_guard, mk_farrow_est
     - qualification, configuration sampled, hold test, ``idx(p)``
   * - ``T0+1``
     - mk_farrow_est
     - ``cs``, ``sn``, guard counts presented
   * - ``T0+2``
     - mk_farrow_est
     - ``ac``, ``as``
   * - ``T0+3``
     - mk_farrow_est, mk_nlms
     - products ``GR_l*ac``, ``GI_l*as``, normalization read
   * - ``T0+4``
     - mk_farrow_est, mk_nlms
     - ``u_l``, products of ``k2`` and ``k3``
   * - ``T0+5``
     - mk_nlms
     - ``k2``, ``k3``, ``u_l`` registered
   * - ``T0+6``
     - mk_nlms
     - products of ``P'`` and ``g3``
   * - ``T0+7``
     - mk_nlms
     - ``P'``, ``g3``
   * - ``T0+8``
     - mk_nlms
     - products of ``den``, ``Pm`` and ``Gm``
   * - ``T0+9``
     - mk_nlms
     - ``den``, ``Pm``, ``Gm``, loop read, busy test
   * - ``T0+10``
     - mk_nlms
     - ``E``, ``D``, ``x0``, rounding by ``E``, and in the loop products of
       ``P`` and ``c*2^11 - alpha``
   * - ``T0+11``
     - mk_nlms
     - ``z``, products with ``x0``, and in the loop ``P``
   * - ``T0+12``
     - mk_nlms
     - products with ``2^18 + z``, and in the loop products of ``Q``
   * - ``T0+13``
     - mk_nlms
     - ``n_*``, and in the loop ``e`` and ``ed``
   * - ``T0+14``
     - mk_nlms, mk_guard
     - products of ``d_a``, ``d_b``, ``d_p``, residual test
   * - ``T0+15``
     - mk_nlms
     - clamped add, write-back unless rejected as outlier
   * - ``T0+16``, ``T0+17``
     - mk_nlms
     - products of ``phi2``, ``phi2`` written
   * - ``T0+18``
     - mk_nlms, mk_guard
     - products of ``phi3``, ``guard_evt`` of the block presented
   * - ``T0+19``
     - mk_nlms
     - ``phi3`` written

Every product of the normalization and the loop is split into partial
products of at most 22 by 12 bits, which are added in the next step. In the
loop, ``P*2^22`` is a shift, so ``Q`` costs one product of ``beta`` by the
two halves of ``P``, and ``e`` is formed from them and
``c*2^11 - alpha - 4*P`` in one sum. Each step ``d_*`` and its clamped add
are one sum as well, because ``alpha*2^18`` has no bits below the rounding
point.

The loop from the read in ``T0+9`` to the write at the end of ``T0+15`` is
seven clocks. A sub-ADC is reserved at most once in seven blocks at Msigma 7,
so its next slot reads in ``T0+16`` or later and sees the new ``alpha``,
``beta`` and ``phi``. At Msigma 7 that read still sees ``phi2`` and ``phi3``
of the update before. The normalization read of the next slot (in ``T0+10``)
sees ``beta`` and ``phi`` of the update before and ``phi2`` and ``phi3`` of
the update before that, so the regressor and the normalization are one update
old in ``beta`` and ``phi`` and two in ``phi2`` and ``phi3``. At larger Msigma the same reads see newer values as
the visibility rule of section 1 gives, and the model follows that rule, not
an update count.

5.2 Busy vector
---------------

A used slot (section 6) starts an update of its sub-ADC in its loop read
unless the sub-ADC is busy. Bit ``k`` of the busy vector is set from ``T0+10`` to
``T0+15`` by an update started in ``T0+9``. A slot that finds its bit set in
its own ``T0+9`` is skipped and counted in ``CNT_BUSY_SKIP``. This can happen
only after an Msigma change brings a sub-ADC back within six blocks. A lead
change brings none back early, because a decrease holds the reserved-instant
sequence (Interface Specification, section 3.3).

5.3 Manual load
---------------

``est_load`` in cycle ``L`` comes from mk_pbank, either for a commit in
manual or off mode (Parameter Bank specification, section 3.1) or for a
watchdog rollback (section 7.7). It replaces ``alpha``, ``beta`` and ``phi``
of all sixteen sub-ADCs with ``clamp(est_load_alpha[k], ALPHA_LIMIT)`` and the like
at the end of cycle ``L``. A sweep then refreshes two sub-ADCs a cycle,
``phi2[j]`` at the end of cycle ``L+3+floor(j/2)`` and ``phi3[j]`` at the end
of cycle ``L+5+floor(j/2)`` for ``j`` = 0 to 15, by the equations of section
4.4 from the loaded ``phi``. A load in a running sweep abandons the writes
still pending and starts it again.

A slot is cancelled when ``est_load`` is high in any cycle from ``T0-13`` to
``T0+15``. A cancelled slot still takes its busy test and sets its busy bit,
but it writes nothing and is not counted in ``CNT_UPDATE`` or ``CNT_CLAMP``.
This covers every update in flight at the load and every slot whose reads fall
before the end of the sweep.

6. Modes
========

``cfg_mode`` is sampled in cycle ``T0``. A slot that passes the
qualification of section 7.1 at ``T0`` is used only in auto mode and when it
is not held. In freeze, manual and off the
state changes only by a manual load, and unused slots are counted nowhere. ``CTRL.EST_LMS`` selects
LMS (1) or NLMS (0) for every slot sampled with it. In auto mode every used
slot goes on to the busy test of section 5.2.

7. Guard
========

mk_guard qualifies every slot in two steps. At ``T0`` it rejects slots of
invalid blocks and slots near over-range. At ``T0+14``, when the error of a
slot that has started its update is known, it applies the residual test, so
an outlier is stopped before its write-back in ``T0+15``. From the residuals
of the slots it accepts it keeps a running residual level, which ends the
acquisition state and feeds the divergence watchdog. The out-of-band monitor
runs apart from the slots on the compensated output. It flags, counts and
interrupts, and never gates an update.

Each rule below is written as register equations. A register written "at the
end of cycle ``c``" shows its new value from cycle ``c+1``, and a register
named without a cycle is read in the cycle of the equation. Cycle 0 is the
first cycle with ``rst_n`` high. Only the bits of the guard registers listed
in the Interface Specification, section 6.2, are used. The other bits are
stored and read back. A setting is sampled in the cycle of the equation that
uses it.

7.1 Qualification
-----------------

A slot (``res_slot_valid`` high) with ``res_ref_error`` high in ``T0`` carries
a reference configuration error (section 10.2) and is dropped before
qualification. It is neither accepted nor rejected. Its bit of
``gd_slot_accept`` is low in ``T0+1``, it adds to no ``inc_*`` port and to no
``EVT_REJECT``, and it is never tested, so it moves no guard state. This holds
for a slot of an invalid block and a slot near over-range as well.

mk_guard keeps the over-range vectors of the 15 blocks before the current one,
each masked by its own block valid bit and zero after reset. The history takes
every block, including a block whose slots are dropped, because it describes
the input and not the slot. With ``H`` = ``GUARD_CTRL[3:0]`` sampled in cycle
``T0``, every other slot is rejected for the first reason that applies in the
following order. Only a slot that passes the first two reasons and starts an
update (section 7.3) meets the third.

.. list-table:: Rejection
   :header-rows: 1

   * - Reason
     - Condition
     - Counter
   * - Invalid block
     - ``res_blk_valid`` low in ``T0``
     - ``CNT_REJ_INVALID``
   * - Over-range
     - ``res_slot_ovr``, or ``res_slot_ovr_prev``, or bit ``k`` of the
       over-range vector of any block that left mk_ingest in cycles ``T0-1``
       to ``T0-H``
     - ``CNT_REJ_OVR``
   * - Outlier
     - residual test of section 7.3 in ``T0+14``
     - ``CNT_REJ_OUTLIER``

A rejected slot never updates. Invalid and over-range rejections are counted
in every mode and also while the estimator is held.

7.2 Clamp
---------

The clamp is part of the write-back in mk_nlms (section 4.3). A write-back
outside the ranges of ``mk_defs.vh`` cannot occur, and the bound checker of
mk_nlms asserts it.

7.3 Residual test
-----------------

A slot is tested in its cycle ``c = T0+14`` when it started an update in
``T0+9`` (section 5.2) and ``est_load`` was low in every cycle from ``T0-13``
to ``T0+14``. Up to three slots are tested in a cycle, and they belong to
different sub-ADCs. For a tested slot with saturated error ``ed`` (section
4.3, 24 bits, LSB 2^-22) the guard forms::

   ae       = |ed|                                   unsigned, at most 2^23
   ceil_out = CEIL != 0 and ae > CEIL
   rel_out  = not acq and MULT != 0 and ae > thr and ae > FLOOR
   outlier  = ceil_out or rel_out

``CEIL``, ``FLOOR`` and ``MULT`` are ``OUTLIER_CEIL[23:0]``,
``OUTLIER_FLOOR[23:0]`` and ``OUTLIER_MULT[7:0]``, ``acq`` is the
acquisition register of section 7.5 and ``thr`` the threshold register of
section 7.4, all in cycle ``c``. In acquisition only the ceiling applies.

An outlier is rejected. Its write enable is low in ``T0+15``, so it writes
nothing, is not counted in ``CNT_UPDATE`` or ``CNT_CLAMP``, and its
``phi2`` and ``phi3`` are not refreshed. Its busy bit is cleared in ``T0+15``
as for any started update. A tested slot that is not an outlier is accepted,
and writes back unless a load in ``T0+15`` cancels it (section 5.3).

Outside acquisition every sub-ADC ``k`` has a consecutive-rejection count
``run[k]`` (8 bits, 0 after reset). At the end of cycle ``c``, for each tested
slot of sub-ADC ``k``::

   run[k] = min(run[k] + 1, 255)     outlier and not acq
   run[k] = 0                        accepted and not acq

and ``run[k]`` is unchanged otherwise. Slots that are never tested (rejected
at ``T0``, unused, held, skipped as busy or cancelled) neither count nor reset
the count. With ``RR`` = ``REJECT_RESTART[7:0]``, a restart is requested in
cycle ``c`` when ``RR != 0``, ``acq`` is 0 and some tested outlier of
sub-ADC ``k`` has ``run[k] + 1 >= RR``. A restart is an entry condition of
section 7.5.

7.4 Running residual
--------------------

The running residual is a 30-bit unsigned register ``M``, which holds 64
times the mean ``ae`` of accepted slots. The residual level is ``R = M >> 6``
(24 bits, LSB 2^-22). ``M`` is ``M_INIT`` = 2^29 after reset. Let ``n`` be the
number of slots accepted in cycle ``c-1`` and ``S`` the sum of their ``ae``.
At the end of cycle ``c`` the first rule that applies sets ``M``::

   M = M_INIT                       an entry condition holds in c (section 7.5)
   M = F << 6                       the watchdog finds divergence in c (section 7.6)
   M = M - n*(M >> 6) + S           otherwise

``F`` is the watchdog floor of section 7.6. ``M`` never exceeds 2^29 + 63.
The outlier threshold is a register written at the end of every cycle::

   thr = (M * MULT) >> 10           28 bits, with M and MULT of that cycle

so ``thr`` is ``OUTLIER_MULT/16`` times the mean, one cycle after ``M``.
After reset ``thr`` is 0.

7.5 Acquisition
---------------

The acquisition register ``acq`` is 1 after reset. An entry condition holds
in cycle ``c >= 1`` when any of the following holds.

* Model change. ``cfg_model`` differs from its value in ``c-1``.
* Reference change. ``cfg_ref_freq``, ``cfg_ref_amp``, ``cfg_trim_phase`` or
  ``cfg_trim_amp`` differs from its value in ``c-1``.
* Return to auto. ``cfg_mode`` is auto and was not auto in ``c-1``.
* Restart. A restart is requested in ``c`` (section 7.3).

At the end of a cycle with an entry condition ``acq`` becomes 1, ``M``
becomes ``M_INIT``, every ``run[k]`` and the step backoff ``B`` (section 7.6)
become 0, and the watchdog is disarmed. In a cycle without one, ``acq``
becomes 0 at the end of the cycle when it is 1 and ``R < ACQ_EXIT[23:0]``.
``ACQ_EXIT`` = 0 therefore keeps the guard in acquisition.

7.6 Divergence watchdog
-----------------------

The watchdog is armed in cycle ``c`` when ``acq`` is 0, ``cfg_mode`` is auto,
no entry condition holds, ``WMULT`` = ``WDOG_MULT[7:0]`` is not 0 and ``WWIN``
= ``WDOG_WINDOW[23:0]`` is not 0. It keeps a window count ``wcnt`` (24 bits),
a first-cycle flag ``first``, the floor ``F`` (24 bits), the step backoff
``B`` (3 bits) and two copies of the parameters of all sixteen sub-ADCs, the
candidate and the last good copy, each with a valid bit. After reset ``wcnt``,
``F``, ``B`` and both valid bits are 0 and ``first`` is 1.

In a cycle in which the watchdog is not armed, ``wcnt`` becomes 0 and
``first`` becomes 1. In an armed cycle with ``first`` = 1, the arming cycle,
the watchdog copies the raw snapshot of the active bank (``bank_a_*`` when
``bank_active`` is 0, ``bank_b_*`` otherwise) into the candidate and sets its
valid bit, sets ``F = R``, and clears ``first``. ``wcnt`` stays 0. In every
other armed cycle::

   last = (wcnt >= WWIN - 1)
   wcnt = last ? 0 : wcnt + 1

so a window is ``WWIN`` consecutive armed cycles after the arming cycle, and a
window lowered below the running count ends in the next armed cycle. In
the last cycle of a window (``last`` = 1) the watchdog decides, unless that
cycle is the cycle ``L`` of section 7.7 that follows a divergence, in which
case the window ends without a decision and nothing else changes. The
decision is::

   div = (16*R > WMULT*F) and (R >= 64)

``R`` and ``F`` are those of the cycle. The level of 64 (1.5e-5) keeps a
floor near zero from turning noise into divergence. A window without divergence is clean,
and at its end::

   last good = candidate, with its valid bit
   candidate = raw snapshot of the active bank in this cycle, valid
   F         = R                       R <= F
   F         = F + ((R - F) >> 3)      R > F
   B         = B - 1                   B > 0

A bank therefore becomes good when a clean window ends that it was active at
the start of. ``F`` follows a falling residual at once and a rising one by an
eighth a window, so slow drift moves the floor with it. At the end of a
window with divergence::

   candidate = last good, with its valid bit
   M         = F << 6                  (section 7.4)
   B         = min(B + 1, 7)

and the rollback of section 7.7 follows. A model change clears both valid
bits at the end of its cycle, so the last good copy never holds another
model's parameters.

The step backoff scales the step size. mk_farrow_est samples ``MU >> B`` in
place of ``MU`` in cycle ``T0`` (section 4.2), with ``B`` of that cycle, so
``mu`` halves at every divergence, down to ``MU/128``, and recovers one step
at the end of every clean window.

7.7 Rollback
------------

Let ``E`` be the last cycle of a window with divergence and ``L = E+1``. The
rollback takes the following steps.

.. list-table:: Rollback sequence
   :header-rows: 1

   * - Cycle
     - Action
   * - ``E``
     - divergence found, ``M``, ``B`` and the candidate set at the end of the
       cycle
   * - ``L``
     - ``inc_freeze`` high. When the last good copy is valid in ``E``,
       ``est_load`` is high with the last good copy on ``est_load_alpha``,
       ``est_load_beta`` and ``est_load_phi``, mk_pbank starts no commit in
       ``L`` and requests one in ``L``, and ``EVT_ROLLBACK`` is set
   * - ``L+3`` to ``L+12``
     - ``phi2`` and ``phi3`` sweep of the load (section 5.3)
   * - ``L`` to ``L+17``
     - ``EVT_ROLLBACK`` high in ``guard_evt``

The load replaces ``alpha``, ``beta`` and ``phi`` of every sub-ADC at the end
of ``L`` exactly as a manual load (section 5.3). The last good copy holds the
raw snapshot, taken before mean removal, so the estimator continues from the
values it had itself estimated. Every slot with ``T0`` from ``L-15`` to
``L+13`` is cancelled. This covers every write-back still in the loop
(``T0+15`` from ``L`` to ``L+15``) and delays the next normalization read of
any sub-ADC to ``L+17`` and its loop read to ``L+23``, both after the sweep. A
commit that is
pending in ``L``, or requested by the rollback, starts in ``L+1`` or later and
therefore snapshots the rolled-back state. A commit that started before ``L``
completes with its own snapshot, and the commit requested in ``L`` follows it.
When the last good copy is not valid in ``E`` no load takes place, and only
``inc_freeze``, ``M`` and ``B`` act.

mk_nlms implements the cancel of section 5.3 for slots in the loop with a
3-bit load epoch. The epoch advances at the end of every cycle with
``est_load`` high. A slot takes the epoch after its loop read in ``T0+9`` and
is tested and written only while the epoch is unchanged and ``est_load`` is
low. The behaviour is that of section 5.3.

7.8 Out-of-band monitor
-----------------------

The monitor reads the compensated samples at the output of stage 6
(``oob_data``, ``oob_tag``), where the reserved samples are rebuilt. Let the
block on ``oob_data`` in cycle ``c`` be ``b``, and ``x_b[l]`` its lane ``l``
(18 bits, LSB 2^-16). The monitor filters lane 8 of block ``b-3`` with the
high-pass taps::

   HPF[0] = 2^20 - LPF_W[0]
   HPF[d] = -LPF_W[d]                  d = +-1 .. +-51

``LPF_W`` is the low-pass table of the Coefficient Tables specification
(20 fraction bits, 103 taps). With ``x(m)`` the sample at interleaved index
``m`` and ``n = 16*(b-3) + 8``::

   s  = sum_{d=-51..51} HPF[d] * x(n-d)       exact
   hp = sat18(rnd(s, 20))                     LSB 2^-16
   sq = (hp*hp) >> 4                          LSB 2^-28, at most 2^30

The samples ``x(n-51)`` to ``x(n+51)`` lie in blocks ``b-6`` to ``b``, the
blocks on ``oob_data`` in cycles ``c-6`` to ``c``. The window is valid when
the tags of all seven have ``TAG_VALID`` set.

The fold measure compares the power of the rebuilt reserved samples with that
of the observed samples. With ``r_l`` the ``TAG_RES`` bit of lane ``l`` in the
tag of block ``b``::

   q_l   = x_b[l] >>> 8                     10 bits signed, LSB 2^-8, floor
   S_res = sum of q_l^2 over lanes with r_l = 1     23 bits, LSB 2^-16
   S_obs = sum of q_l^2 over lanes with r_l = 0     23 bits, LSB 2^-16
   N_res = number of lanes with r_l = 1             0 to 16
   N_obs = 16 - N_res

The accumulators are four unsigned registers, all 0 after reset. At the end
of cycle ``c+2`` they take block ``b`` when its tag has ``TAG_VALID`` set, and
they hold otherwise::

   A_res = A_res - (A_res >> 4) + S_res     27 bits
   A_obs = A_obs - (A_obs >> 4) + S_obs     27 bits
   C_res = C_res - (C_res >> 4) + N_res     9 bits
   C_obs = C_obs - (C_obs >> 4) + N_obs     9 bits

``A_res`` and ``A_obs`` never exceed 2^26 + 15, and ``C_res`` and ``C_obs``
never exceed 271, so none of them wraps. The fold flag ``FOLD`` is a 1-bit
register, 0 after reset and at the end of cycle 0. At the end of every later
cycle ``d`` it is formed from the accumulators and ``OOB_THRESH`` of cycle
``d-1``::

   FOLD = (A_res*C_obs > 4*A_obs*C_res) and (A_res*2^12 > OOB_THRESH*C_res)

with exact products. The first term holds when the reserved samples carry more
than four times the mean power of the observed ones, and the second when their
mean power, scaled by 2^28 as ``P``, exceeds ``OOB_THRESH``, which keeps quiet
inputs unflagged. A stationary in-band signal gives a ratio near 1. ``FOLD``
formed at the end of cycle ``c+4`` is the first to include block ``b``.

The power ``P`` is a 32-bit unsigned register and the flag ``OOB`` a 1-bit
register, both 0 after reset. At the end of cycle ``c+5``::

   P   = P - (P >> 4) + (sq >> 4)      window of cycle c valid
   P   = P                             otherwise
   OOB = (OOB_THRESH != 0) and ((P > OOB_THRESH) or FOLD)

where the comparison uses the new ``P`` and ``OOB_THRESH`` of cycle ``c+5``,
and ``FOLD`` is the register in cycle ``c+5``, which includes block ``b``.
``P`` holds 2^28 times the power of the high-pass output, with a time
constant of 16 blocks. The block ``b`` leaves mk_bweq in cycle ``c+6``, and
mk_guard sets ``EVT_OOB`` in its tag when ``OOB`` is 1 in that cycle. The beat
of block ``b`` is therefore flagged by the power up to the window centred on
block ``b-3``. ``inc_oob`` is high in every cycle in which ``OOB`` is 1 and
was 0 in the cycle before, so ``CNT_OOB`` counts the events, not the beats.

The high-pass response is below 2e-4 up to 0.8 pi and 0.36 at 0.85 pi, so a
tone of amplitude ``A`` at 0.85 pi reads ``P`` near ``0.065 * A^2 * 2^28``.
Uncorrected mismatch puts images out of band during acquisition, so the flag
may be set then, and it never gates updates.

Above about 0.914 pi at Msigma 7 (0.978 pi at Msigma 9) every alias of a tone
on the reserved lattice lies in band, so its observed samples are exactly
those of an in-band signal. The compensator rebuilds that signal, whose
reserved samples carry (Msigma-1)^2 times the power of the observed ones, and
the high-pass output stays near zero, so such a tone is flagged by ``FOLD``
alone. An in-band signal whose power gathers on the reserved instants at more
than four times its mean power elsewhere is flagged too, because no monitor of
the samples can tell it from a folded tone.

7.9 Event flags
---------------

mk_guard presents ``guard_evt`` of the block that left mk_ingest in ``T0`` in
cycle ``T0+18``, and merges it into that block's tag on the way from stage 1
to stage 2. The bits are listed below. ``EVT_OOB`` of ``guard_evt`` is 0,
because the monitor flag joins the tag at the output of mk_bweq (section
7.8).

.. list-table:: guard_evt bits in cycle T0+18
   :header-rows: 1

   * - Bit
     - High when
   * - ``EVT_REJECT``
     - a slot of the block was rejected for any of the three reasons of
       section 7.1
   * - ``EVT_ROLLBACK``
     - ``T0+18`` lies in ``L`` to ``L+17`` of a rollback with a load
   * - ``EVT_ACQUIRE``
     - ``acq`` is 1 in ``T0+18``

7.10 Settings for target 3
--------------------------

The guard is off with the reset values, apart from acquisition, which then
never ends. The settings below are recommended for the robustness case of the
requirements (1 % of reserved samples replaced by random full-scale codes,
1,000-sample clipping bursts and a 5,000-sample tone of amplitude 0.1 at
0.85 pi, Msigma 7, NLMS with ``MU`` 1.0). At ``MU`` 1.0 every update takes
the whole error of its sample into the parameters, so after convergence the
error of a clean reserved sample is the converter's own noise plus the
parameter jitter that this leaves. With 0.14 code LSB rms of thermal noise
its mean ``|e|`` is about 0.25 code LSB (1.2e-4), and it reaches about two
LSB in rare cases. Without noise the running residual falls to about 0.03
LSB, and a reserved code that steps by one LSB under slow drift gives ``|e|``
of one to two LSB. The factor of 6 and the floor of 1.5 LSB keep the share of
clean samples rejected in both cases near 0.1 % or below, and ``R`` lies well
below ``ACQ_EXIT``.

.. list-table:: Recommended guard settings
   :header-rows: 1

   * - Register
     - Value
     - Meaning
   * - ``GUARD_CTRL``
     - 0x00000002
     - over-range hold of two blocks
   * - ``OUTLIER_MULT``
     - 0x00000060
     - reject above 6 times the mean ``|e|``
   * - ``OUTLIER_FLOOR``
     - 0x00000C00
     - and above 7.3e-4 (1.5 code LSB)
   * - ``OUTLIER_CEIL``
     - 0x00100000
     - reject above 0.25 at any time
   * - ``ACQ_EXIT``
     - 0x00000800
     - acquisition ends below a mean ``|e|`` of 4.9e-4
   * - ``OOB_THRESH``
     - 0x00004E20
     - flag above 7.5e-5 of full-scale power out of band
   * - ``WDOG_MULT``
     - 0x00000040
     - divergence at 4 times the floor
   * - ``WDOG_WINDOW``
     - 0x00000400
     - window of 1,024 clocks
   * - ``REJECT_RESTART``
     - 0x00000008
     - eight consecutive outliers on one sub-ADC restart acquisition

A replaced code is accepted only when it lies within the threshold of about
7.3e-4 to 9.3e-4 of the expected sample. It then moves ``alpha`` by at most
0.8 times its error and ``beta`` and ``phi`` by less, because ``|g|^2`` is at
least 1.25 at ``REF_AMP`` 1024 and the recommended reference frequency. The 0.85 pi
tone reads ``P`` near 175,000 against a threshold of 20,000.

With these settings the residual test meets a fast divergence first. It
rejects every error above six times the mean, which holds the parameters,
and eight rejections in a row on one sub-ADC return the guard to
acquisition, where the watchdog is disarmed. The watchdog catches a residual
that grows within the bound of the residual test, by a factor of four over a
window. A step size of 2 or more, which neither would catch in acquisition,
is refused at the register (section 10.3).

7.11 Settings for target 1
--------------------------

At ``MU`` 1.0 every update takes the whole error of one 12-bit sample into
the parameters, so the converged estimate keeps the jitter of a single
sample, and a bank committed from it carries that jitter into every block it
serves. In the accuracy case of the requirements (the method paper's vectors
repeated around the sixteen sub-ADCs, ten tones at 0.95 of full scale, 0.14
code LSB rms of thermal noise, Msigma 7, ``REF_FREQ`` 0x3400_0000) the
offsets of such a bank lie up to 0.3 code LSB rms from the plant, and a
record under that one bank shows offset spurs at multiples of fs/16 above the
-80 dBFS of the target. A smaller step averages the error over more samples.
The estimator therefore acquires at ``MU`` 1.0 and runs at a steady-state
step before the bank that serves the signal is committed. The recommended
sequence is listed below, in clocks from the end of reset.

.. list-table:: Recommended settings for target 1
   :header-rows: 1

   * - Clock
     - Setting
     - Meaning
   * - 0
     - ``MU`` 0x00010000 (1.0), auto mode
     - acquisition at the reset step, the step of target 2
   * - 1,200
     - ``MU`` 0x00002000 (0.125)
     - steady-state step, written after acquisition
   * - 2,200
     - ``CTRL`` freeze, then one ``CMD.COMMIT``
     - one bank from the settled estimate

Auto mode may stay on instead of the freeze. Each timer commit then snapshots
the estimate running at the steady-state step, whatever ``COMMIT_INTERVAL``
holds. The step of 0.125 leaves about a third of the offset error of
``MU`` 1.0, and a step of 0.25 leaves less margin to the target. The figures
of the three steps are given in the Merak-TIADC Verification Plan, section 5.
Target 3 with the guard settings of section 7.10 is met both at ``MU`` 1.0
and with the steady-state step from clock 1,200 in auto mode, where the
largest parameter move falls to about 30 % of that at ``MU`` 1.0
(Merak-TIADC Verification Plan, section 5).

8. Outputs
==========

8.1 Counter increments
----------------------

The estimator reports each event once, as an increment in the cycle listed
below. mk_regs derives the interrupt events from nonzero increments.

.. list-table:: Counter increments
   :header-rows: 1

   * - Port
     - Counter
     - Cycle
     - Counts
   * - ``inc_rej_invalid``
     - ``CNT_REJ_INVALID``
     - ``T0+1``
     - slots of invalid blocks
   * - ``inc_rej_ovr``
     - ``CNT_REJ_OVR``
     - ``T0+1``
     - slots rejected for over-range
   * - ``inc_busy_skip``
     - ``CNT_BUSY_SKIP``
     - ``T0+10``
     - used slots skipped as busy
   * - ``inc_update``
     - ``CNT_UPDATE``
     - ``T0+16``
     - updates written
   * - ``inc_clamp``
     - ``CNT_CLAMP``
     - ``T0+16``
     - written updates that were clamped
   * - ``inc_rej_outlier``
     - ``CNT_REJ_OUTLIER``
     - ``T0+15``
     - slots rejected as outliers (section 7.3)
   * - ``inc_freeze``
     - ``CNT_FREEZE``
     - ``L``
     - divergences found by the watchdog (section 7.7)
   * - ``inc_oob``
     - ``CNT_OOB``
     - first cycle of ``OOB`` high
     - out-of-band events (section 7.8)
   * - ``inc_acquire``
     - none, ``IRQ_STATUS.ACQUIRE``
     - ``c+1``
     - entry conditions in cycle ``c >= 1`` (section 7.5)

8.2 Status and state
--------------------

``est_alpha``, ``est_beta`` and ``est_phi`` show the state registers of the
sixteen sub-ADCs directly, so a write at the end of cycle ``t`` shows in cycle
``t+1``. ``est_busy`` (``STATUS`` bit 2) is high in every cycle in which a
slot would be held by a pass (section 3.2) and in cycles ``L+1`` to ``L+17``
after a load, which contain its sweep (section 5.3). It is also high from the
second cycle of a reset on, because the pass of cycle 0 is pending from the
first reset edge, so ``STATUS`` reads 0x0000000C after a reset of two or more
cycles. The guard state is read in ``STATUS`` and in three read-only
registers of the Interface Specification, section 6.2, each showing its
register in the cycle of the read, as listed below.

.. list-table:: Guard state readback
   :header-rows: 1

   * - Field
     - Value
   * - ``STATUS`` bit 3 (``guard_acquire``)
     - ``acq``
   * - ``STATUS`` bit 6
     - valid bit of the last good copy
   * - ``STATUS`` bits 9:7
     - step backoff ``B``
   * - ``STATUS`` bit 10
     - out-of-band flag ``OOB``
   * - ``RESIDUAL``
     - ``R = M >> 6``
   * - ``RESIDUAL_FLOOR``
     - watchdog floor ``F``
   * - ``OOB_POWER``
     - out-of-band power ``P``

9. Internal Connections
=======================

The three units connect as follows. The slot fields use the slot vector
layout of the Datapath and Unit Contract, section 6.

.. list-table:: Estimator internal signals
   :header-rows: 1

   * - Signal
     - From
     - To
     - Width
     - Cycle
     - Description
   * - ``gd_slot_accept``
     - mk_guard
     - mk_farrow_est
     - 3
     - ``T0+1``
     - slot valid, not dropped and not rejected
   * - ``fe_read_lane``
     - mk_farrow_est
     - mk_nlms
     - 12
     - ``T0+3``
     - lane of each slot for the normalization read
   * - ``fe_slot_use``
     - mk_farrow_est
     - mk_nlms
     - 3
     - ``T0+5``
     - accepted, auto mode, not held
   * - ``fe_slot_lane``, ``fe_slot_code``
     - mk_farrow_est
     - mk_nlms
     - 12, 36
     - ``T0+5``
     - lane and code of each slot
   * - ``fe_slot_u``
     - mk_farrow_est
     - mk_nlms
     - 276
     - ``T0+5``
     - ``u_l`` of slot ``s`` at bits ``(4*s + l)*23 +: 23``
   * - ``fe_mu``, ``fe_zeta``, ``fe_lms``
     - mk_farrow_est
     - mk_nlms
     - 18, 24, 1
     - ``T0+5``
     - configuration sampled in ``T0``
   * - ``fe_busy``
     - mk_farrow_est
     - mk_nlms
     - 1
     - any
     - a pass holds slots, merged into ``est_busy``
   * - ``nl_test``
     - mk_nlms
     - mk_guard
     - 3
     - ``T0+14``
     - slot tested (section 7.3)
   * - ``nl_test_lane``, ``nl_test_error``
     - mk_nlms
     - mk_guard
     - 12, 72
     - ``T0+14``
     - sub-ADC and ``ed`` of each tested slot
   * - ``gd_outlier``
     - mk_guard
     - mk_nlms
     - 3
     - ``T0+15``
     - slot rejected as outlier, write enable held low
   * - ``gd_mu_shift``
     - mk_guard
     - mk_regs
     - 3
     - any
     - step backoff ``B``
   * - ``mu_scaled``
     - mk_guard
     - mk_farrow_est
     - 18
     - any
     - ``MU >> B``, taken as ``cfg_mu``
   * - ``gd_rollback``, ``gd_rollback_alpha`` .. ``gd_rollback_phi``
     - mk_guard
     - mk_pbank
     - 1, 16x24 each
     - ``L``
     - rollback load and the last good copy, which mk_pbank reads only in ``L``
   * - ``bank_active``, ``bank_a_alpha`` .. ``bank_b_phi``
     - mk_pbank
     - mk_guard
     - 1, 16x24 each
     - any
     - raw snapshots for the candidate copy. The bank active in a cycle must hold
       its values in the next one, because mk_guard reads the snapshot one cycle
       after the capture
   * - ``gd_oob``
     - mk_guard
     - mk_regs
     - 1
     - any
     - ``OOB``

Every ``fe_*``, ``nl_*`` and ``gd_*`` signal except ``fe_busy`` is a register
output. mk_nlms
performs the normalization read in ``T0+3`` with ``fe_read_lane``, so ``k2``
and ``k3`` are ready when ``u_l``, which arrives in ``T0+5``, leaves its input
register.

10. Reference Frequency
=======================

10.1 Choice of frequency
------------------------

``theta`` of one sub-ADC steps by ``16*Msigma*F`` between its updates. The
step must stay away from 0 and from half a turn, or the regressor loses rank.
The convergence figures are claimed for steps at least 0.25 turn from 0 and
0.2 turn from half a turn, the smallest distances among the runs that meet
the figure in the Verification Plan, section 5 (steps of 0.3, 0.7 and 0.75
turn at Msigma 7, 9 and 11).
``|G_1|`` grows with the frequency, so ``phi`` converges faster at higher
``F``. At Msigma 7 with ``TRIM_AMP`` 0.5, ``REF_FREQ`` = 0x3400_0000
(0.203 of a turn a sample, a step of 0.75 turn) is the recommended value.
With it, ``make test T=top.target2_convergence`` brings the target 2 plant in
the timing model (32 seeds, every parameter in [-0.1, 0.1]) to a mean-square
error of 8.0e-9 (alpha), 4.0e-8 (beta) and 2.5e-8 (phi) within 20,000
sample periods counted from cycle 0 after reset.

A sub-ADC is updated once every ``16*Msigma`` samples, so the number of
samples needed for a given error grows in proportion to Msigma, and the
20,000-sample figure of the convergence target is reached only at Msigma 7.
In the bandwidth model it is reached there only with ``REF_FREQ`` =
0x6400_0000 (0.391 of a turn a sample, a step of 0.75 turn), which is the
recommended value for that model. The phi gradient of the bandwidth model is
about four times smaller than that of the timing model, and part of it is in
phase with ``F(e^jw, 0)``, where it looks like a gain error. Its useful part
grows with the frequency, with the ripple of eq. 45 of the method paper laid
over it, and 0x6400_0000 lies near a ripple peak close to the top of the
band of section 10.2. With the target 2 plant in the bandwidth model (32
seeds, 0.14 LSB rms of thermal noise, ``LEAD`` 4, 20,000 samples counted
from cycle 0 after reset), ``make test T=top.est_m7_band_high`` reaches a
mean-square error of 2.1e-8 (alpha), 1.4e-7 (beta) and 1.2e-7 (phi) at
0x6400_0000, and ``make test T=top.est_m7_band`` leaves 1.7e-7, 2.9e-6 and
5.5e-6 at 0x3400_0000. For LMS (``CTRL.EST_LMS`` 1), ``MU`` = 0x8000 (0.5)
is the recommended step size.

The slot phase of section 4.1 is rounded to the table grid of 1/4096 turn.
When ``F`` or ``TRIM_PHASE`` is not a multiple of 2^20, ``u_l`` therefore
carries a phase error of up to ``pi/4096`` rad, which is the residual of the
slot phase. It changes from one update of a
sub-ADC to the next when ``16*Msigma*F`` is not a multiple of 2^20, and it is
the same for every slot when only ``TRIM_PHASE`` is off the grid.

10.2 Legal range
----------------

A reference whose subfilter responses do not follow the mismatch (section 3.3)
would drive the estimator to its clamps, so the settings are checked before
any reserved sample is used. The rules are listed below, with ``F`` read as a
signed fraction of a turn. A setting that breaks any of them is a reference
configuration error.

.. list-table:: Reference configuration rules
   :header-rows: 1

   * - Rule
     - Settings checked
     - Legal when
   * - Design band
     - ``REF_FREQ``
     - ``REF_FREQ <= 0x6666_6666`` or ``REF_FREQ >= 0x9999_999A``
       (``|F| <= 0.4`` turn, 0.8 of Nyquist)

mk_calsched checks the rules on the settings in force for every inject cycle,
and the error of that cycle travels with its reserved mask to the slots of the
block, which carry it as ``res_ref_error`` (Datapath and Unit Contract,
sections 4.1 and 4.2). mk_guard drops these slots (section 7.1). Nothing else
in the estimator changes. A change of ``REF_FREQ`` starts a pass (section 3.2)
and is a reference change for acquisition (section 7.5) whether the new value
is legal or not. The watchdog window of section 7.6 runs on the clock and is
not held, and a dropped slot adds nothing to the levels it compares. While the
error lasts the estimator state therefore moves only by a load, and auto
commits keep writing the banks with the same parameters. The ports and
registers that report the error are given in the Interface Specification,
section 3.4.

10.3 Register limits
--------------------

Two settings would run the estimator outside its design range on their own,
so their registers refuse a write beyond the limit with ``PSLVERR`` and keep
the value they hold (Interface Specification, section 6.1).

.. list-table:: Estimator register limits
   :header-rows: 1

   * - Register
     - Largest legal value
     - Reason
   * - ``MU``
     - 0x1FFFF (2 - 2^-16)
     - the update multiplies the error along ``g`` by ``1 - mu*|g|^2/(zeta +
       |g|^2)``, which reaches -1 at ``mu`` 2, so NLMS diverges from there
   * - ``TRIM_AMP``
     - 0x145A2 (1.2720)
     - ``u_2`` of the timing model saturates at the band edge from 0x145A6,
       and a bound over the whole design band and every phase keeps every
       ``u_l`` of both models inside its 23-bit range up to 0x145A2

The ``TRIM_AMP`` limit is the least saturating value over the band less the
margin of the bound (``u_1`` and ``u_3`` of the timing model saturate from
0x1977F and 0x1874A, and no term of the bandwidth model and not ``u_0`` of
the timing model saturates at any 18-bit value). A matched trim above 1.27
would need a tone of more than 1.27 of full scale at the sub-ADC input, which
no converter with a gain near 1 keeps in range.

The same ``MU`` limit applies to LMS. The first element of ``g`` is exactly 1,
so an LMS step of 2 or more multiplies the offset error by ``1 - mu``, at
least 1 in size, and LMS diverges as well. Below 2, LMS is stable only while
``mu*|g|^2`` stays below 2 at every update, and ``|g|^2`` depends on the
reference and grows with ``TRIM_AMP``. That bound depends on other
registers, so it is not checked, and a larger LMS step is caught only by the
watchdog outside acquisition. The recommended LMS step of section 10.1
(0.5) keeps ``mu*|g|^2`` below 2 up to ``|g|^2`` of 4.

11. Implementation Results
==========================

Each unit is synthesized alone by the stock OpenROAD flow for ASAP7 from
``syn/config.mk``, and its netlist is timed by OpenSTA with ``syn/sta.tcl`` and
``syn/constraint.sdc`` at the slow (WC) corner with the 1875 ps clock. The
mk_nlms run contains mk_nlms_norm, mk_nlms_loop, mk_nlms_power and mk_recip,
and the mk_farrow_est run contains mk_cos_lookup. The figures below were taken
with the flow command itself, with ``UNIT`` the module name,
``FILES`` a file list holding the sources named above, and ``LIBS`` the list
that the same flow command prints for ``print-WC_LIB_FILES``::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk \
        WORK_HOME=$PWD/build/syn/UNIT DESIGN_NAME=UNIT \
        SYN_FILE_LIST=FILES SYNTH_MEMORY_MAX_BITS=40000 synth
   NETLIST=build/syn/UNIT/results/asap7/UNIT/base/1_2_yosys.v \
        TOP=UNIT LIB_FILES="$LIBS" SDC_FILE=syn/constraint.sdc \
        CORNER=WC CHECK=setup REPORT=build/syn/UNIT.txt \
        sta -no_init -no_splash -exit syn/sta.tcl

The memory limit is raised because the flow counts the quarter-wave cosine
table of mk_cos_lookup as a memory, although it is mapped to gates. The
results, those of the netlists of the present RTL in the Merak-TIADC Build
and Check Flow, section 6.6, are listed below. A negative slack is a timing
failure.

.. list-table:: Synthesis results at the slow corner, 1875 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
     - Worst path
   * - mk_guard
     - 73,466
     - +301.5 ps
     - ``cfg_wdog_mult[1]`` to ``u_wdog.wd_floor[1]``
   * - mk_farrow_est
     - 123,955
     - +2.5 ps
     - ``run_d_reg`` to ``pass_sin_reg[40]``
   * - mk_nlms
     - 291,874
     - +155.0 ps
     - ``g_slot[0].u_loop/g_param[2].step_low_5_reg[17]`` to
       ``phi_reg[1][14]``

The mk_guard row comes from ``make synth-unit UNIT=mk_guard`` at commit
``a5e3e6b`` with the residual test, acquisition, watchdog and out-of-band
monitor with its fold measure (``mk_guard_resid``, ``mk_guard_wdog``,
``mk_guard_oob``), with the 10 % input budget of ``syn/constraint.sdc`` on
``nl_test_lane`` and ``nl_test_error``, which leave mk_nlms registers. The
sums of the monitor, the running residual and the divergence decision are
carry-save trees with one carry-propagate add each, the two products of the
fold ratio are registered before their compare, and the watchdog copies take
their enables from flops one cycle after the decision. The fast (BC) corner
meets hold with a worst slack of +36.7 ps.

The mk_farrow_est row comes from ``make synth-unit UNIT=mk_farrow_est`` at
commit ``0952f7e``. In mk_farrow_est the products ``G_l*ac`` and ``G_l*as``
are split at bit 11 of ``ac`` and ``as`` into two products of at most
22 x 12 bits, which are added in the rounding of ``u_l``, and no endpoint
fails. Its worst path runs
from the pass control through the operand select of the shared multipliers of
slot 0. The netlist also meets hold at the fast (BC) corner, with a worst
slack of +36.7 ps.

The mk_nlms row comes from ``make synth-unit UNIT=mk_nlms`` at commit
``0952f7e`` with the 10 % input budget on the ``fe_*`` ports, which leave
mk_farrow_est registers. No endpoint fails at the slow corner, and hold is
met at the fast (BC) corner with a worst slack of +36.7 ps. The worst paths
run through the clamped adds of the loop (into the state registers and
``inc_clamp``), and every other endpoint keeps at least +339.6 ps.
mk_nlms_norm and mk_nlms_loop carry the ``keep_hierarchy`` attribute, so each
slot datapath is mapped on its own. A schedule that read the normalization
state in ``T0+4`` and formed each product of ``P'`` and ``dP'`` from whole
operands in one step missed the clock by 229.4 ps at 461 endpoints, all in
those first products.
