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

* mk_guard qualifies every reserved sample against the block valid bit and the
  over-range history, and produces the guard events and rejection counts.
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
   * - Model sum and slope
     - ``P``, ``dP``
     - 24
     - 2^-20
     - never saturate
   * - Model product
     - ``Q``
     - 24
     - 2^-20
     - ``(1+beta)*P``
   * - Gradient, phi term
     - ``g3``
     - 24
     - 2^-20
     - ``(1+beta)*dP``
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
   * - Reciprocal seed
     - ``x0``
     - 10
     - 2^-10
     - unsigned, table ``SEED``
   * - Reciprocal
     - ``x1``
     - 23
     - 2^-22
     - unsigned, ``1/den``
   * - Step factor
     - ``m``
     - 21
     - 2^-18
     - unsigned, ``mu/den`` or ``mu``
   * - Normalized gradient
     - ``n_a``, ``n_b``, ``n_p``
     - 22
     - 2^-18
     - saturated
   * - Parameter step
     - ``d_a``, ``d_b``, ``d_p``
     - 28
     - 2^-22
     - before the clamped add

The clamp keeps ``|phi| <= 0.1``, ``|beta| <= 0.25`` and ``|alpha| <= 0.25``,
and the reference terms are saturated to ``|u_l| < 4``, so ``P``, ``dP``,
``Q``, ``g3``, ``e`` and ``den`` never leave the widths above.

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

With ``p_d = (-d*F) mod 2^32`` and the taps as signed integers with 20
fraction bits, the pass computes for every ``l`` that the table gives::

   GR_l = sat22(rnd(sum_{d=-32..32} C_l[d] * cos_t(idx(p_d)), 19))
   GI_l = sat22(rnd(sum_{d=-32..32} C_l[d] * sin_t(idx(p_d)), 19))

In the timing model ``GR_0 = 2^18`` and ``GI_0 = 0``. The sums are exact. The
pass takes one complex product a clock over 4 x 65 taps, and it borrows the
cosine tables and the first two multipliers of slot 0.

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
sub-ADC ``k`` in cycle ``T0+4`` (section 5). With ``mu``, ``zeta`` and the
estimator choice (``CTRL.EST_LMS``) sampled in cycle ``T0``::

   P'   = u_0 + rnd(u_1*phi' + u_2*phi2' + u_3*phi3', 22)
   dP'  = u_1 + rnd(2*u_2*phi' + 3*u_3*phi2', 22)
   g3   = rnd((2^22 + beta') * dP', 22)
   den  = rnd(2^40 + zeta*2^10 + P'*P' + g3*g3, 10)

``den`` is ``zeta + 1 + P'^2 + g3^2`` with LSB 2^-30, where the 1 is the
offset term of the gradient ``[1, P', g3]``, so ``den >= 2^30`` and the
reciprocal needs no guard against zero. The reciprocal is a seed table and
one Newton-Raphson step::

   E    = bitlength(den) - 31                          0..5
   D    = den >> (E + 10)                              2^20 <= D < 2^21
   x0   = SEED[(D >> 13) mod 128]
   t    = D * x0
   x1   = rnd((x0 << (5 - E)) * (2^31 - t), 23)

``SEED[j] = floor((2^19 + 257 + 2*j) / (514 + 4*j))`` for ``j`` = 0 to 127,
which is ``2^18/(257 + 2*j)`` rounded half up (1020 for ``j`` = 0, 513 for
``j`` = 127). It is a constant table computed at elaboration. ``x1`` is
``1/den`` with LSB 2^-22, within about 2^-16 relative. The step factor and the
normalized gradient follow::

   m    = 4*mu                     LMS
   m    = rnd(mu * x1, 20)         NLMS
   n_a  = m
   n_b  = sat22(rnd(P' * m, 20))
   n_p  = sat22(rnd(g3 * m, 20))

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

   phi2_new = rnd(phi_new * phi_new, 22)       written at the end of T0+16
   phi3_new = rnd(phi2_new * phi_new, 22)      written at the end of T0+17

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
     - mk_farrow_est
     - products ``GR_l*ac``, ``GI_l*as``
   * - ``T0+4``
     - mk_farrow_est, mk_nlms
     - ``u_l``, normalization read
   * - ``T0+5`` to ``T0+8``
     - mk_nlms
     - products, ``P'`` and ``dP'``, ``g3``, ``den``
   * - ``T0+9``
     - mk_nlms
     - ``E``, ``D``, ``x0``, loop read, busy test
   * - ``T0+10`` to ``T0+13``
     - mk_nlms
     - ``t``, ``x1``, ``m``, ``n_*`` and in the loop products, ``P``, ``Q``,
       ``e``
   * - ``T0+14``
     - mk_nlms
     - ``d_a``, ``d_b``, ``d_p``
   * - ``T0+15``
     - mk_nlms
     - clamped add, write-back
   * - ``T0+16``, ``T0+17``
     - mk_nlms
     - ``phi2`` and ``phi3`` written
   * - ``T0+18``
     - mk_guard
     - ``guard_evt`` of the block presented

The loop from the read in ``T0+9`` to the write at the end of ``T0+15`` is
seven clocks. A sub-ADC is reserved at most once in seven blocks at Msigma 7,
so its next slot reads in ``T0+16`` or later and sees the new ``alpha``,
``beta`` and ``phi``. At Msigma 7 that read still sees ``phi2`` and ``phi3``
of the update before, and the normalization read of the next slot (in
``T0+11``) sees the whole state of the update before, so the regressor and the
normalization are one update old. At larger Msigma the same reads see newer
values as the visibility rule of section 1 gives, and the model follows that
rule, not an update count.

5.2 Busy vector
---------------

A used slot (section 6) starts an update of its sub-ADC in its loop read
unless the sub-ADC is busy. Bit ``k`` of the busy vector is set from ``T0+10`` to
``T0+15`` by an update started in ``T0+9``. A slot that finds its bit set in
its own ``T0+9`` is skipped and counted in ``CNT_BUSY_SKIP``. This can happen
only after an Msigma change brings a sub-ADC back within six blocks.

5.3 Manual load
---------------

``est_load`` in cycle ``L`` replaces ``alpha``, ``beta`` and ``phi`` of all
sixteen sub-ADCs with ``clamp(est_load_alpha[k], ALPHA_LIMIT)`` and the like
at the end of cycle ``L``. A sweep then refreshes ``phi2[j]`` at the end of
cycle ``L+1+j`` and ``phi3[j]`` at the end of cycle ``L+2+j`` for ``j`` = 0
to 15, by the equations of section 4.4 from the loaded ``phi``. A load in a
running sweep starts it again.

A slot is cancelled when ``est_load`` is high in any cycle from ``T0-13`` to
``T0+15``. A cancelled slot still takes its busy test and sets its busy bit,
but it writes nothing and is not counted in ``CNT_UPDATE`` or ``CNT_CLAMP``.
This covers every update in flight at the load and every slot whose reads fall
before the end of the sweep.

6. Modes
========

``cfg_mode`` is sampled in cycle ``T0``. A slot that passes the guard is used
only in auto mode and when it is not held. In freeze, manual and off the
state changes only by a manual load, and unused slots are counted nowhere. ``CTRL.EST_LMS`` selects
LMS (1) or NLMS (0) for every slot sampled with it. In auto mode every used
slot goes on to the busy test of section 5.2.

7. Guard
========

7.1 Qualification
-----------------

mk_guard keeps the over-range vectors of the 15 blocks before the current one,
each masked by its own block valid bit and zero after reset. With ``H`` =
``GUARD_CTRL[3:0]`` sampled in cycle ``T0``, a slot (``res_slot_valid`` high)
is rejected for the first reason that applies in the following order.

.. list-table:: Rejection
   :header-rows: 1

   * - Reason
     - Condition
     - Counter
   * - Invalid block
     - ``res_blk_valid`` low
     - ``CNT_REJ_INVALID``
   * - Over-range
     - ``res_slot_ovr``, or ``res_slot_ovr_prev``, or bit ``k`` of the
       over-range vector of any block that left mk_ingest in cycles ``T0-1``
       to ``T0-H``
     - ``CNT_REJ_OVR``

A rejected slot never updates. Rejections are counted in every mode and also
while the estimator is held. ``guard_evt[EVT_REJECT]`` in cycle ``T0+18`` is
high when any slot of the block that left mk_ingest in ``T0`` was rejected.
The other event bits are low.

7.2 Clamp
---------

The clamp is part of the write-back in mk_nlms (section 4.3). A write-back
outside the ranges of ``mk_defs.vh`` cannot occur, and the bound checker of
mk_nlms asserts it.

7.3 Rules not built
-------------------

The following guard functions are specified but not built. Their event bits,
``guard_acquire``, ``inc_rej_outlier``, ``inc_freeze`` and ``inc_oob`` are
driven low, and their registers are stored and read back only.

* Outlier test. An accepted slot whose ``|e|`` (cycle ``T0+13``) exceeds
  ``OUTLIER_MULT`` times the running mean ``|e|`` of accepted slots, and at
  least ``OUTLIER_FLOOR``, is rejected at write-back and counted in
  ``CNT_REJ_OUTLIER``. The write enable of section 4.3 is the hook.
* Acquisition. The guard enters acquisition after reset, a model change, a
  reference change and every return to auto. In acquisition only
  ``OUTLIER_CEIL`` applies and the watchdog is disarmed, until the running
  residual falls below ``ACQ_EXIT``. ``REJECT_RESTART`` consecutive outlier
  rejections on one sub-ADC return the guard to acquisition, so a real
  parameter step after convergence cannot lock the estimator out. Invalid and
  over-range rejections neither count towards this nor reset the count.
  ``EVT_ACQUIRE`` and ``guard_acquire`` report the state.
* Out-of-band monitor. The power of the high-pass filter ``LPF_W`` applied to
  one lane a block of ``oob_data`` is compared with ``OOB_THRESH``. Above it,
  ``EVT_OOB`` is set and ``inc_oob`` pulses. It never gates updates.
* Watchdog. The running residual power is compared with ``WDOG_MULT`` times
  its own running floor over ``WDOG_WINDOW``. On divergence the estimator is
  loaded through the manual-load path of section 5.3 with the raw snapshot
  (before mean removal) of the last good bank, ``mu`` is halved and recovers
  one step per clean window, ``inc_freeze`` pulses and ``EVT_ROLLBACK`` is
  set while the rollback runs. The cancel rule of section 5.3 removes every
  update in flight. A bank becomes good after one clean window under it, and
  a model change invalidates it.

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
   * - ``inc_rej_outlier``, ``inc_freeze``, ``inc_oob``
     - as named
     - none
     - not built, always zero

8.2 Status and state
--------------------

``est_alpha``, ``est_beta`` and ``est_phi`` show the state registers of the
sixteen sub-ADCs directly, so a write at the end of cycle ``t`` shows in cycle
``t+1``. ``est_busy`` (``STATUS`` bit 2) is high in every cycle in which a
slot would be held by a pass (section 3.2) and in cycles ``L+1`` to ``L+17``
of a load sweep. ``guard_acquire`` is low.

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
     - slot valid and not rejected
   * - ``fe_read_lane``
     - mk_farrow_est
     - mk_nlms
     - 12
     - ``T0+4``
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

Every ``fe_*`` signal except ``fe_busy`` is a register output. mk_nlms
performs the normalization read in ``T0+4`` with ``fe_read_lane``, so the read
and ``u_l`` meet in ``T0+5``.

10. Reference Frequency
=======================

``theta`` of one sub-ADC steps by ``16*Msigma*F`` between its updates. The
step must stay away from 0 and from half a turn, or the regressor loses rank,
and ``|G_1|`` grows with the frequency, so ``phi`` converges faster at higher
``F``. At Msigma 7 with ``TRIM_AMP`` 0.5, ``REF_FREQ`` = 0x3400_0000
(0.203 of a turn a sample, a step of 0.75 turn) is the recommended value.
With it, the ``mk_nlms.nlms`` run of ``make test`` brings a timing-model plant
with every parameter in [-0.1, 0.1] to a parameter mean-square error of
2.2e-8 within 20,000 samples of the end of the first pass.

11. Implementation Results
==========================

Each unit is synthesized alone by the stock OpenROAD flow for ASAP7 from
``syn/config.mk``, and its netlist is timed by OpenSTA with ``syn/sta.tcl`` and
``syn/constraint.sdc`` at the slow (WC) corner with the 1875 ps clock. The
mk_nlms run contains mk_nlms_norm, mk_nlms_loop and mk_recip, and the
mk_farrow_est run contains mk_cos_lookup. The commands are the following, with
``UNIT`` the module name and ``LIBS`` the list that the same flow command
prints for ``print-LIB_FILES``::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk \
        WORK_HOME=$PWD/build/caltiming/UNIT DESIGN_NAME=UNIT \
        SYN_FILE_LIST=rtl/mk_top.f SYNTH_MEMORY_MAX_BITS=40000 synth
   NETLIST=build/caltiming/UNIT/results/asap7/UNIT/base/1_2_yosys.v \
        TOP=UNIT LIB_FILES="$LIBS" SDC_FILE=syn/constraint.sdc \
        REPORT=build/caltiming/UNIT.txt sta -no_init -no_splash -exit syn/sta.tcl

The memory limit is raised because the flow counts the quarter-wave cosine
table of mk_cos_lookup (2048 x 17 bits) as a memory, although it is mapped to
gates. The results are listed below. A negative slack is a timing failure.

.. list-table:: Synthesis results at the slow corner, 1875 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
     - Worst path
     - Command
   * - mk_guard
     - 1,025
     - +748.1 ps
     - ``cfg_guard_ctrl[0]`` to ``reject_line_reg[0]``
     - above, ``UNIT`` = ``mk_guard``
   * - mk_farrow_est
     - 117,140
     - -108.7 ps
     - ``g_slot[2].ac_reg[3]`` to ``g_slot[2].re_product_reg[1][43]``
     - above, ``UNIT`` = ``mk_farrow_est``
   * - mk_nlms
     - 228,809
     - -682.5 ps
     - ``fe_slot_u[119]`` to ``g_slot[1].u_norm.a1_1_reg[41]``
     - above, ``UNIT`` = ``mk_nlms``

mk_farrow_est and mk_nlms miss the 1875 ps clock. The worst paths of mk_nlms
start at ``fe_slot_u``, which the SDC gives an input delay of 30 % of the
period, although it is a register output of mk_farrow_est (section 9). The
worst register-to-register path of mk_nlms, from
``g_slot[1].u_norm.b2_1_reg[4]`` to ``g_slot[1].u_norm.slope_2_reg[23]``, has a
slack of -240.6 ps. In the failing paths the carry-propagate add after a
multiply or a sum is mapped as a chain of majority cells, which sets most of
the delay.
