==================================
Merak-TIADC Parameter Bank
==================================

1. Design
=========

mk_pbank holds the two parameter banks (A and B) that the signal path reads.
Each bank contains, for every sub-ADC ``k``, the raw snapshot ``alpha_k``,
``beta_k`` and ``phi_k`` and the derived terms ``g_k``, ``o_k``, ``hinv_k``,
``hp1_k``, ``hp2_k`` and ``hp3_k`` in the formats of the Datapath and Unit
Contract, section 2, together with the mismatch model they were computed for.
One bank is active. A commit snapshots its source into the inactive bank,
computes the derived terms through one shared pipelined divider and then makes
that bank active. Blocks keep the bank named in their tag, so the bank that was
active before a flip is not written again until ``BANK_HOLDOFF`` (128) clocks
after the flip.

Cycles are those of the Datapath and Unit Contract, section 1. A signal "in
cycle ``t``" is its value during that cycle, and a register written "at the end
of cycle ``t``" shows its new value from cycle ``t+1``. All configuration
inputs (``cfg_*``) are registers of mk_regs.

2. Commit Requests
==================

2.1 Request sources
-------------------

A commit is requested in cycle ``t`` by any of the following sources.

.. list-table:: Request sources
   :header-rows: 1

   * - Source
     - Request in cycle ``t``
   * - Timer
     - ``cfg_mode(t)`` is auto and ``timer(t) + 1 >= I(t)``
   * - Command
     - ``cmd_commit(t)`` (the ``CMD.COMMIT`` pulse, one cycle after the APB
       access phase)
   * - Model change
     - ``cfg_model(t)`` differs from the model of the last commit that
       started, and no commit starts in cycle ``t``
   * - Rollback
     - ``gd_rollback(t)``, the rollback load of the Estimator specification,
       section 7.7

``I(t)`` is ``COMMIT_INTERVAL`` in cycle ``t``, or 128 when the register holds
less than 128. The 20-bit timer is 0 after reset. At the end of cycle ``t`` it
becomes 0 when the mode is not auto or the timer requests a commit, and
``timer(t) + 1`` otherwise. In auto mode the timer therefore requests a commit
every ``I`` clocks, the first one in cycle ``I - 1`` after it started from 0.

The model of the last commit that started is the active bank's model while no
commit is in progress (timing after reset). During a commit it is the model of
that commit, so a model change that the running commit already serves does not
request another one.

2.2 Pending request and start
-----------------------------

Requests merge into one pending flag ``pending``, which is 0 after reset::

   start(t)     = pending(t) and not busy(t) and holdoff(t) = 0
                  and not gd_rollback(t)
   pending(t+1) = request(t) or (pending(t) and not start(t))

A request in the cycle in which a commit starts therefore leaves a new pending
commit. No commit starts in a rollback cycle, so a pending commit and the
commit that the rollback requests snapshot the rolled-back state. ``busy`` is high from the cycle after the start cycle ``S`` to the
flip cycle ``F - 1``. ``holdoff`` is 0 after reset, is loaded with 128 at the
end of cycle ``F - 1`` and counts down by one each clock until it reaches 0, so
the next commit starts in cycle ``F + 128`` at the earliest. A command write
whose APB access phase is in cycle ``a`` starts a commit in cycle ``a + 2`` when
nothing holds it back.

``commit_pending`` (``STATUS.COMMIT_PENDING``) is ``pending or busy``. It reads
1 from the cycle after the first request until the flip of the commit that
serves the last request.

3. Commit Arithmetic
====================

3.1 Snapshot
------------

In the start cycle ``S`` the source is chosen by ``cfg_mode(S)``. It is the
live estimator state (``est_alpha``, ``est_beta``, ``est_phi``) in auto and
freeze mode, and the staging registers (``cfg_stage_*``) in manual and off
mode. Every value is clamped to ``[-LIMIT, +LIMIT]`` with ``ALPHA_LIMIT``,
``BETA_LIMIT`` and ``PHI_LIMIT`` of ``rtl/mk_defs.vh``, which leaves estimator
values unchanged and keeps staged values inside the range the derived terms
are sized for. The clamped values are written as the raw snapshot of the
inactive bank at the end of cycle ``S``. ``cfg_model(S)`` and
``cfg_cm_remove(S)`` are held for the whole commit.

In manual and off mode ``est_load`` is high in cycle ``S`` with the clamped
staging values on ``est_load_alpha``, ``est_load_beta`` and ``est_load_phi``,
so the estimator continues from the committed values. In every cycle without a
rollback these buses carry the clamped staging values whatever the mode, and
they are read only while ``est_load`` is high.

3.2 Rollback load
-----------------

In a cycle with ``gd_rollback`` high, ``est_load`` is high with
``gd_rollback_alpha``, ``gd_rollback_beta`` and ``gd_rollback_phi`` (the
last good copy of the watchdog, a raw snapshot taken before mean removal) on
``est_load_alpha``, ``est_load_beta`` and ``est_load_phi``. The mode plays no
part, and no commit starts in that cycle, so the two sources of ``est_load``
never meet. mk_pbank supplies the raw snapshots of both banks
(``bank_a_alpha`` .. ``bank_b_phi``) and ``bank_active`` to the watchdog,
which copies the active bank's snapshot (Estimator specification, section
7.6).

3.3 Mean removal
----------------

With ``a_k``, ``b_k``, ``p_k`` the raw snapshot (integers, LSB 2^-22)::

   bm = (sum_k b_k) >>> 4     when CM_REMOVE is set, else 0
   pm = (sum_k p_k) >>> 4     when CM_REMOVE is set and the model is timing, else 0

The sums are exact and ``>>>`` is an arithmetic shift (floor). The raw
snapshot is kept unchanged for readback and for rollback.

3.4 Derived terms
-----------------

The derived terms of sub-ADC ``k`` are computed with the integer operators of
the Datapath and Unit Contract, section 1, and the division operator
``div(n, d) = floor(n * 2^19 / d)`` described in section 3.5::

   g_k    = (div(2^22 + bm, 2^22 + b_k) + 1) >> 1              Q2.18
   o_k    = rnd(-a_k * g_k, 11) + 2^12                          LSB 2^-29
   q1     = p_k - pm                                            LSB 2^-22
   q2     = rnd(q1 * q1, 22)
   q3     = rnd(q2 * q1, 22)
   h      = 2^22 + rnd(K1 * q1, 20) + rnd(K2 * q2, 20) + rnd(K3 * q3, 20)
   hinv_k = (div(2^22, h) + 1) >> 1                             Q2.18
   hp1_k  = sat20(rnd(hinv_k * q1, 18))                         LSB 2^-22
   hp2_k  = sat17(rnd(hinv_k * q2, 18))
   hp3_k  = sat14(rnd(hinv_k * q3, 18))

``K1``, ``K2`` and ``K3`` are the centre taps (``d = 0``) of ``VDF_T_C1..3``
for the timing model and of ``VDF_B_C1..3`` for the bandwidth model (signed,
20 fraction bits, bits ``16*24 +: 24`` of the table). ``g_k`` is
``(1+bm)/(1+beta_k)`` and ``hinv_k`` is ``1/h(0, phi'_k)``, each rounded half
up to 18 fraction bits. The saturation of ``hp_l`` does not mark anything
clipped. It acts only when ``|q1|`` exceeds about 0.117, which mean removal
can reach in the timing model.

With the clamped snapshot every intermediate value lies in a known range, and
the following bounds hold, so no other saturation exists.

.. list-table:: Ranges of the derived terms
   :header-rows: 1

   * - Value
     - Range
   * - ``2^22 + bm``, ``2^22 + b_k``
     - ``3*2^20`` to ``5*2^20``
   * - ``g_k``
     - 0.6 to 1.67
   * - ``o_k``
     - below ``2^29`` in magnitude
   * - ``q1``
     - ``|q1| <= 2*PHI_LIMIT``
   * - ``h``
     - 0.93 to 1.02 (timing), 0.97 to 1.02 (bandwidth)

3.5 Divider
-----------

``div(n, d)`` is the exact floor quotient for ``2^21 <= d < 2^23`` and
``0 <= n < 2*d``, a 20-bit result. The divider is a restoring divider with one
quotient bit per pipeline stage (20 stages of one 24-bit compare and
subtract), so it needs no divide operator and no seed table. Rounding half up
to 18 fraction bits is the increment and shift of section 3.4. Both uses stay
inside the input range above.

4. Commit Timing
================

A commit that starts in cycle ``S`` works through 32 items, two for each
sub-ADC. Item ``2k`` computes ``g_k`` and ``o_k``, and item ``2k+1`` computes
``hinv_k`` and the ``hp_l``. One item enters the pipeline each clock, so one
divider serves the whole commit. The cycles at which the inactive bank
changes are listed below.

.. list-table:: Commit schedule
   :header-rows: 1

   * - Cycle
     - Action
   * - ``S``
     - start, raw snapshot written at the end of the cycle, and ``est_load``
       high in manual and off mode
   * - ``S+1``
     - the low and high 12 bits of the raw ``b_k`` and ``p_k`` summed apart
   * - ``S+2``
     - ``bm`` and ``pm`` formed from the half sums, in time for item 1
       (item 0 is a gain item and does not use ``pm``)
   * - ``S+2+j``
     - item ``j`` enters the pipeline (``j`` = 0 to 31)
   * - ``S+29+j``
     - item ``j`` written to the inactive bank at the end of the cycle
   * - ``S+60``
     - last item written, and the active bank flips at the end of the cycle
   * - ``F = S+61``
     - first cycle with the new bank active, ``inc_commit`` high

A commit takes 61 clocks from its start cycle to the flip. The block at the
port of mk_ingest in cycle ``F`` is the first block whose tag names the new
bank, and ``bank_model`` reads the new bank's model from cycle ``F``.
``CNT_COMMIT`` and ``IRQ_STATUS.COMMIT`` count the flip at the end of cycle
``F``, so they read the new value from cycle ``F + 1`` on. ``STATUS`` bits 0
and 5 change in cycle ``F``.

Readback of the inactive bank during a commit shows the raw snapshot from
``S + 1`` and each derived term from the cycle after its item is written. The
mean values ``bm`` and ``pm`` are not readable.

5. Reset State
==============

After reset bank A is active and both banks hold the state below, which is the
result of a commit of zero parameters.

.. list-table:: Reset state of each bank
   :header-rows: 1

   * - Field
     - Value
   * - ``alpha``, ``beta``, ``phi``
     - 0
   * - ``g``, ``hinv``
     - ``2^18`` (1.0)
   * - ``o``
     - ``2^12``
   * - ``hp1``, ``hp2``, ``hp3``
     - 0
   * - model
     - timing

``pending``, ``busy``, ``holdoff`` and the timer are 0, so the first commit
can start as soon as it is requested.

6. Ports
========

The boundary of mk_pbank is that of the Datapath and Unit Contract, section
6.2, with the bank vectors of section 6.1. Its outputs are listed below.

.. list-table:: mk_pbank outputs
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``bank_active``, ``bank_model``
     - 1, 1
     - active bank (0 A, 1 B) and its model, registers
   * - ``bank_a_g``, ``bank_a_hinv``, ``bank_a_hp1``
     - 16x20 each
     - derived terms of bank A
   * - ``bank_a_o``
     - 16x30
     - offset terms of bank A
   * - ``bank_a_hp2``, ``bank_a_hp3``
     - 16x17, 16x14
     - derived terms of bank A
   * - ``bank_a_alpha``, ``bank_a_beta``, ``bank_a_phi``
     - 16x24 each
     - raw snapshot of bank A
   * - ``bank_b_*``
     - as bank A
     - bank B
   * - ``est_load``, ``est_load_alpha``, ``est_load_beta``, ``est_load_phi``
     - 1, 16x24 each
     - manual load, section 3.1, or rollback load, section 3.2
   * - ``commit_pending``, ``inc_commit``
     - 1, 1
     - section 2.2 and section 4
