======================================
Merak-TIADC Datapath and Unit Contract
======================================

1. Conventions
==============

The block has one clock ``clk`` and one synchronous active-low reset ``rst_n``.
A block is the set of sixteen samples that enters in one clock, one per
sub-ADC, and lane ``k`` always carries sub-ADC ``k``. Sample ``n`` of the
stream is lane ``n mod 16`` of block ``floor(n/16)``.

A unit of latency ``L`` presents in cycle ``t+L`` the result for the input it
sampled in cycle ``t``. Cycle 0 is the first cycle in which ``rst_n`` is high
after a reset. All shared widths, tag fields, latencies and register offsets
are localparams in ``rtl/mk_defs.vh``. Fixed filter taps are the generated
tables of ``rtl/mk_coeffs.vh`` (section 8).

The following operators define every rounding point. All intermediate sums are
exact integers, so the order of additions inside a unit is free.

.. list-table:: Arithmetic operators
   :header-rows: 1

   * - Operator
     - Definition
   * - ``rnd(v, s)``
     - ``(v + 2^(s-1)) >>> s``, round half up, arithmetic shift
   * - ``satW(v)``
     - ``v`` clamped to ``[-2^(W-1), 2^(W-1)-1]``, and the sample is marked
       clipped when the clamp changes the value
   * - ``cos_t(i)``
     - for ``i`` in 0..4095 with ``q = i[11:10]`` and ``r = i[9:0]``:
       ``cos_quarter(r)``, ``-cos_quarter(1024-r)``, ``-cos_quarter(r)``,
       ``cos_quarter(1024-r)`` for ``q`` = 0, 1, 2, 3, where ``cos_quarter``
       is the generated table ``round(131071*cos(pi/2*r/1024))``
   * - ``idx(p)``
     - ``((p + 2^19) >> 20) mod 4096`` for a 32-bit phase ``p``
   * - ``sin_t(i)``
     - ``cos_t((i - 1024) mod 4096)``

2. Number Formats
=================

Each quantity has one format, listed below by its localparam names.

.. list-table:: Formats
   :header-rows: 1

   * - Quantity
     - Width
     - Fraction bits
     - Notes
   * - ADC code ``c``
     - 12
     - 11
     - two's complement, full scale is 1.0
   * - Internal sample ``x``, ``y``
     - 18 (``X_W``)
     - 16
     - range +-2
   * - Output sample
     - 16 (``OUT_W``)
     - 15
     - saturated
   * - alpha, beta, phi state
     - 24 (``PAR_W``)
     - 22
     - clamp at +-``ALPHA_LIMIT`` and +-``BETA_LIMIT`` 1048576, +-``PHI_LIMIT``
       419430 (LSB 2^-22)
   * - ``g``
     - 20 (``G_W``)
     - 18
     - gain reciprocal
   * - ``o``
     - 30 (``O_W``)
     - 29
     - offset term with the rounding constant included
   * - ``hinv``
     - 20 (``HINV_W``)
     - 18
     - ``1/h(0, phi)``
   * - ``hp1``, ``hp2``, ``hp3``
     - 20, 17, 14
     - 22
     - ``hinv*phi^l``
   * - Filter tap
     - 24 (``COEF_W``)
     - 20
     - generated, sum of powers of two
   * - Phase
     - 32 (``PHASE_W``)
     - 32
     - fraction of a turn

3. Block Tag
============

Every block carries a tag of ``TAG_W`` bits through the signal path. Data
registers are not reset, but tag valid bits are, so every unit treats the data
of a block whose tag valid bit is low as zero, both as its own output and as a
tap of any window.

.. list-table:: Tag fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``TAG_VALID``
     - 0
     - block valid
   * - ``TAG_BANK``
     - 1
     - parameter bank used by this block (0 A, 1 B)
   * - ``TAG_MODEL``
     - 2
     - mismatch model of that bank (0 timing, 1 bandwidth)
   * - ``TAG_FORM``
     - 3
     - 0 GSI, 1 aGSI
   * - ``TAG_ITER``
     - 6:4
     - iteration count 0 to 6 (7 acts as 6)
   * - ``TAG_WINV``
     - 7
     - a filter window of this block reached an invalid block
   * - ``TAG_EVT``
     - 11:8
     - guard event flags (``EVT_*``)
   * - ``TAG_RES``
     - 27:12
     - lane was a reserved instant
   * - ``TAG_CLIP``
     - 43:28
     - lane over-range or saturated on its path

4. Signal Path
==============

4.1 mk_ingest
-------------

The lane delay ``D_k`` (``LANE_DELAY`` bits ``2k+1:2k``) delays lane ``k``, so
the aligned block of cycle ``t`` holds lane ``k`` from input cycle ``t-D_k``.
Its valid bit is the AND of ``s_adc_valid`` over the sixteen input cycles
``t-D_k``, and its over-range bits come with their lanes. Latency is counted
from the aligned block.

The tag of the aligned block of cycle ``t`` takes ``TAG_BANK`` and
``TAG_MODEL`` from ``bank_active`` and ``bank_model`` of mk_pbank in cycle
``t``, ``TAG_FORM`` and ``TAG_ITER`` from the configuration in cycle ``t``,
``TAG_RES`` from ``sched_res_mask`` in cycle ``t`` and ``TAG_CLIP`` from the
aligned over-range bits. ``TAG_WINV`` and ``TAG_EVT`` start at zero.

The output code of lane ``k`` is the aligned code, or zero if the block is
invalid or lane ``k`` is reserved.

Up to three reserved samples are exported per block in ascending lane order
(slot 0 holds the lowest lane). A slot carries its lane, its raw aligned code
(not zeroed), its phase from mk_calsched, its own over-range bit, the
over-range bit of the lane before it (lane 15 of the previous aligned block for
lane 0, taken as it is also when that block is invalid), the block valid bit
and the reference error bit (``res_ref_error``), which is ``sched_ref_error``
of the cycle that brought the block's reserved mask. The aligned over-range
vector and block valid bit are exported every cycle for the guard's history.
The export is aligned with the code output, ``LAT_INGEST`` cycles after the
port.

Sticky over-range status sets for every over-range bit of a valid aligned
block as the block leaves mk_ingest, so it reads 1 from three cycles after the
port. It clears on ``CMD_OVR_CLEAR``, and a set in the clearing cycle wins. An
aligned block any of whose lanes was taken from a cycle before cycle 0 is
invalid.

4.2 mk_calsched
---------------

mk_calsched runs on the inject timeline. Its state for inject cycle ``c`` is
the NCO phase ``P(c)``, the reserved-instant sequence and the lead delay line.

Settings. ``MSIGMA``, ``LEAD``, ``REF_FREQ``, ``REF_AMP``, ``TRIM_PHASE`` and
the off mode of ``CTRL.MODE`` in force for inject cycle ``c`` are the register
values of cycle ``c-1`` (the reset values for cycle 0). A value written in the
access phase of cycle ``w`` is therefore in force from inject cycle ``w+2``.
The extra clock lets every output of mk_calsched leave a register, because the
DAC word holds a multiply and the slot phases a three-operand add.

NCO. ``P(0) = 0`` and ``P(c+1) = (P(c) + 16*F(c)) mod 2^32``, where ``F`` is
``REF_FREQ``. The phase of lane ``l`` of inject block ``c`` is
``P(c) + l*F(c)``. The DAC word of cycle ``c`` is
``rnd(REF_AMP * cos_t(idx(P(c))), 17)``.

Sequence. The sequence runs on the inject cycles that no lead decrease holds
(see Lead change), numbered ``k = 0, 1, ...`` from cycle 0, as if the held
cycles did not exist. It holds reserved instants as indices ``16*k + l`` on
this count, and instant ``16*k + l`` is lane ``l`` of run cycle ``k``. The
first is 0, and each next instant is the previous one plus the Msigma in
force. When the Msigma in force for run cycle ``k`` differs from that of run
cycle ``k-1``, the pending instant is replaced by the first index
``n >= 16*k`` with ``n >= r_last + M_new``, where ``r_last`` is the last
instant before run cycle ``k``. Writing the current value is no change. A
held cycle has no instant and takes no Msigma, so a value in force in a held
cycle takes effect at the next run cycle. Until the first lead decrease, run
cycle ``k`` is inject cycle ``k`` and the indices are sample indices
``16*c + l``.

Check. The settings in force for cycle ``c`` are checked against the rules of
the Estimator specification, section 10.2, and ``err(c)`` is 1 when any rule
is broken. ``ref_error`` is ``err(c)`` in cycle ``c``, a register output
that mk_regs reads as ``STATUS`` bit 11. ``err(0)`` is that of the reset
values, which is 0.

Suppression. An instant of cycle ``c`` is strobed and reserved only if the
parameter control mode in force for cycle ``c`` is not off and no lead change
is draining. Suppressed instants still advance the sequence. Only a held
cycle stops it.

Strobes. ``cal_inject[l]`` is high in cycle ``c`` exactly when lane ``l`` of
cycle ``c`` is a strobed instant.

Delay line. Each cycle pushes an entry with the strobe mask, ``err(c)`` and,
for up to three strobed lanes in ascending order, the lane and its phase
``P(c) + l*F(c) + TRIM_PHASE(c)``. The entry of cycle ``c`` reaches mk_ingest
in cycle ``c + L``, where ``L`` is the lead in force, so it belongs to the
block whose latest lane is at the port in cycle ``c + L``, and
``sched_ref_error`` in that cycle is ``err(c)``. A change of the error
therefore reaches the slots exactly with the first block injected under the
new settings, and entries already in the line keep the error of their own
cycle. A cleared or not yet filled entry has no valid slot, and its error bit
is 0. The line is a 64-word RAM of 128-bit entries (section 4.7), written
every clock. Lead 0 takes the entry being formed and lead 1 the entry
register. For a longer lead the entry is read from the RAM one clock before
its use, at an address other than the one being written, and its slot lanes
and phases are undefined while its slots are not valid.

Lead change. The lead in force is sampled from ``LEAD`` only while no change
is draining. When it changes from ``L_old`` to ``L_new`` in cycle ``c``,
strobes are suppressed for cycles ``c`` to ``c + L_old - 1``, entries keep
reaching mk_ingest with ``L_old`` until cycle ``c + L_old - 1``, and in cycle
``c + L_old`` every entry in the line is cleared and reading continues with
``L_new``. The drain then ends. No injected sample escapes zeroing, and no
entry is read twice. A ``LEAD`` value that differs from ``L_new`` when the
drain ends starts the next drain in that cycle, with ``L_new`` as its old
lead.

A decrease (``L_new < L_old``) holds the sequence in the first
``D = L_old - L_new`` cycles of its drain, cycles ``c`` to ``c + D - 1``. An
increase or a change from lead 0 holds nothing. Each held cycle moves every
later instant 16 samples later on the inject timeline, which cancels the
``16*D`` shift of the shorter lead. With the Msigma unchanged, every instant
that reaches mk_ingest after the drain is therefore a whole number of Msigma
after the last one before it. Two reserved samples in the stream at
mk_ingest are never closer than the Msigma in force, and a lead change of
either sign brings no sub-ADC back within six blocks. For example, with
Msigma 9, lead 5 and an instant on sample ``16*c - 1``, a change to lead 0
in cycle ``c`` holds cycles ``c`` to ``c + 4``, and the next instant is lane 8
of cycle ``c + 5``. It reaches mk_ingest 9 samples after the instant of
sample ``16*c - 1``.

4.3 mk_ogcorr
-------------

For lane ``k`` of a valid block, with ``g`` and ``o`` of sub-ADC ``k`` from the
bank named by ``TAG_BANK``::

   x = sat18((c * g + o) >>> 13)

Reserved lanes and invalid blocks give ``x = 0``. A clamp sets the lane's
``TAG_CLIP`` bit. The latency is ``LAT_OGCORR``, and this output is ``y`` of
every stage.

4.4 mk_gsi_stage
----------------

Stage ``s`` (1 to 6) is active for a block when the block is valid and its
``TAG_ITER >= s`` (7 counts as 6). An inactive valid block passes ``x`` and
``y`` unchanged. An invalid block leaves as zero. The latency is
``LAT_STAGE`` in every case.

Let ``X[n]`` be the stage's input ``x`` with samples of invalid blocks set to
zero, and ``RES[n]`` true when sample ``n`` belongs to a valid block and its
``TAG_RES`` bit is set.

Pass 1 runs for every reserved sample ``n``::

   Rg[n] = sat18(rnd(sum_{d=-51..51, d!=0} LPF_Q[d] * X[n-d], 20))

In GSI form ``R[n] = Rg[n]``. In aGSI form (``TAG_FORM`` of the block of
``n``)::

   A[n] = sum over reserved j in [n-51, n-1] of LPF_Q[n-j] * (Rg[j] - X[j])
   R[n] = sat18(rnd(Rg[n] * 2^20 + A[n], 20))

The aGSI term takes the Pass 1 value of every earlier reserved sample of the
window into the row, as a Gauss-Seidel sweep over the reserved rows would. Only
earlier samples are taken, because their windows end before ``n + 51`` and add
no lookahead. ``R`` of a sample in a neighbouring block follows that block's
own form.

This differs from the accelerated form of the method paper (Tsui and Chan,
"A Novel Iterative Structure for Online Calibration of M-Channel
Time-Interleaved ADCs", section V-C, eq. 39 and 40), which applies the
low-pass prefilter ``LPF_W``. That correction moves each earlier reserved
sample by only ``1 - w[0]`` of its Pass 1 step. Merak-TIADC Convergence Study,
section 9, shows it 2.6 dB short of the sequential aGSI at Msigma 9 with
12-bit samples, against 0.4 dB for the form above, which needs the same
hardware. ``LPF_W`` stays in the table for the study.

Pass 2 runs for every observed sample ``n`` of sub-ADC ``k``, with ``C_l`` the
timing or bandwidth subfilter chosen by ``TAG_MODEL`` and ``hinv``, ``hp_l``
from the bank named by ``TAG_BANK``::

   Xr[m] = R[m] if RES[m] else X[m]
   V_l   = sat20(rnd(sum_{d=-16..16, d!=0} C_l[d] * Xr[n-d], 20))   l = 1, 2, 3
   T     = hinv * y[n] * 2^4 - hp1 * V_1 - hp2 * V_2 - hp3 * V_3
   x'[n] = sat18(rnd(T, 22))

The output is ``R[n]`` at reserved samples and ``x'[n]`` elsewhere. Only the
final clamp of ``R`` or ``x'`` sets ``TAG_CLIP``. ``TAG_WINV`` is set when the
stage is active and any of blocks ``b-8`` to ``b+5`` at its input is invalid,
because the aGSI term reaches back 118 samples.

The stage must see block ``b+5`` before it finishes block ``b``, which leaves
about eleven clocks of arithmetic inside ``LAT_STAGE``.

4.5 mk_bweq
-----------

In the bandwidth model (``TAG_MODEL`` = 1)::

   out[n] = sat16(rnd(sum_{d=-8..24} BWEQ_E[d] * X[n-d], 21))

where ``X`` is the stage 6 output with the samples of invalid blocks taken as
zero. The taps reach from block ``b-2`` to block ``b+1``, and ``TAG_WINV`` is
set when block ``b-2``, ``b-1`` or ``b+1`` is invalid. In the timing model
``out[n] = sat16(rnd(x[n], 1))``. A clamp sets ``TAG_CLIP`` of a valid block.
The latency is ``LAT_BWEQ`` in both models.

Each lane is one ``mk_gsi_tap_sum`` tree. Every tap is split into its
non-adjacent-form digits, each digit adds a shifted copy of its sample as a
carry-save row, and one constant row holds the sign offsets and the rounding
half. The timing model uses the same tree with a unit impulse of weight
``2^20`` at ``d = 0`` as its table, and the model bit selects the digit rows
where the two tables differ. The tree ignores the centre of its window, so it
is centred on ``X[n-8]`` and the tap ``d = 8`` takes its spare slot.

The table gives what the registers hold for block ``b`` in each clock after
it is presented at the input.

.. list-table:: mk_bweq pipeline
   :header-rows: 1

   * - Clock
     - Registers hold
   * - 1
     - block ``b`` in the input register, which makes up the latency to
       ``LAT_BWEQ``
   * - 2
     - block ``b`` in the window register
   * - 3
     - block ``b+1`` in the window register and the tag of block ``b``, and
       the trees read blocks ``b-2`` to ``b+1``
   * - 4
     - carry-save sum and carry of each lane
   * - 5
     - rounded and saturated samples with their clamp bits
   * - 6
     - output samples, with the clipped flags of a valid block in its tag

4.6 mk_axis_out
---------------

Each valid block becomes one beat. ``TDATA`` lane ``k`` is bits
``16k+15:16k``. ``TUSER`` holds ``TAG_RES`` (reconstructed), ``TAG_CLIP``, the
overflow flag, ``TAG_WINV`` and ``TAG_EVT`` at the ``TUSER_*`` positions. The
FIFO behaviour is specified in the Interface Specification, section 5.

The FIFO keeps its oldest beats in two output registers, the offered beat and
the one behind it, and the rest in a 64-word RAM. A RAM read is issued only
when at most one register stays full, and its data is loaded into a register
in the next clock, so a beat that arrives at an empty FIFO goes straight to the
offered register and the read latency of the RAM never reaches the port. The
storage is listed in the following table, oldest beat first.

.. list-table:: FIFO storage
   :header-rows: 1

   * - Storage
     - Contents
   * - offered register
     - the beat on ``m_axis_tdata`` and ``m_axis_tuser``
   * - second register
     - the next beat, empty while a RAM read is in flight
   * - RAM read in flight
     - the next beat, read in the previous clock
   * - RAM
     - the remaining beats, up to 62
   * - write register
     - a copy of the newest RAM beat with its address, in the clock after it
       arrived

Every write pin of the RAM is driven by a register of the unit. A beat bound
for the RAM is taken into the write register, which writes it into the macros
in the next clock. In that clock the beat already counts as the newest RAM
word, but a read of its word would return nothing defined. When that beat is
also the oldest in the RAM and a register has room, it is loaded from the
write register into the second register, and no read is issued. This happens
only with exactly one beat in the RAM, as at a steady level of three with a
beat in and a beat out every clock. The write register adds no clock to any
beat, so the order, the fill level, the discards and the latency of section 7
are those of a RAM written directly.

4.7 RAMs
--------

Both RAMs of the design sit behind ``mk_ram_1r1w``, which places the word on
ASAP7 ``fakeregfile_64x64`` macros (64 words of 64 bits, one read and one write
port) side by side. The columns past the word width are written with zeros and
not read. The mapping is given in the following table.

.. list-table:: RAM mapping
   :header-rows: 1

   * - RAM
     - Words x bits
     - Macros
     - Unused columns
   * - mk_axis_out FIFO
     - 64 x 296
     - 5
     - 24
   * - mk_calsched lead delay line
     - 64 x 128
     - 2
     - 0

The Liberty view of the macro times ``rdata_out`` from the rising edge of
``rclk`` only (218 ps clock to output, 50 ps setup and hold on every input), so
a word is read in one clock, like a register. The output is undefined after a
clock without ``ren_in`` and after a read of the word written at the same edge.
Both units use read data only in the clock after the read and never read the
word being written, so the macros add no clock, and the latencies and port
behaviour are those of sections 4.2 and 4.6. The write mask ``wmask_in`` is
tied high and taken as active high (a set bit is written), because neither
platform view states its polarity.

Simulation, lint and the formal proofs read the model
``dv/sim_models/fakeregfile_64x64.v``, written from the Liberty timing. After
an undefined read it returns X in simulation, which Verilator turns into a
random value, and a free value in the formal proofs, so a unit that used such
data would fail its testbench and its proof. Synthesis takes the macro from its
LEF and Liberty views as a black box.

5. Calibration Path
===================

The exact estimator and guard arithmetic, with the cycle at which each
reserved sample reads and writes parameters, is given in the Estimator
specification, and the commit arithmetic and timing in the Parameter Bank
specification. The estimator equations
follow the method paper ("A Novel Iterative Structure for Online Calibration
of M-Channel Time-Interleaved ADCs", section IV) and are summarized below
with the commit arithmetic.

* ``e = sigma - sigma_hat`` with ``sigma = c*2^-11`` the reserved code.
* ``u_l = A*(Re{G_l}*cos(theta) - Im{G_l}*sin(theta))``, ``G_l`` the response
  of subfilter ``l`` at the reference frequency (``EST_B_Cl`` in the bandwidth
  model), ``theta`` the slot phase, ``A`` = ``TRIM_AMP``.
* ``P = sum u_l phi^l``, ``dP = sum l*u_l*phi^(l-1)``,
  ``sigma_hat = alpha + (1+beta)*P``, ``grad = [1, P, (1+beta)*dP]``.
* NLMS ``gamma += mu*e*grad/(zeta + |grad|^2)``, LMS ``gamma += mu*e*grad``,
  each parameter then clamped to its limit.
* At a commit, with ``bm`` the mean beta (zero when removal is off) and ``pm``
  the mean phi in the timing model (zero otherwise or when removal is off):
  ``g_k = (1+bm)/(1+beta_k)``, ``o_k = rnd(-alpha_k*g_k, 11) + 2^12`` (LSB
  ``2^-29``), ``phi'_k = phi_k - pm``, ``hinv_k = 1/h(0, phi'_k)`` with
  ``h(0, phi) = 1 + sum_l C_l[0]*phi^l``, ``hp_l = hinv_k*phi'_k^l``.

6. Unit Ports
=============

Each unit's ports are listed with the direction seen from the unit. Lane
vectors place lane ``k`` at bits ``k*W +: W``, and slot vectors place slot
``s`` at ``s*W +: W``.

6.1 Signal-path units
---------------------

The ports of the signal-path units are listed below.

.. list-table:: mk_ingest
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_adc_data``, ``s_adc_ovr``, ``s_adc_valid``
     - in
     - 192, 16, 1
     - top-level ADC ports
   * - ``cfg_lane_delay``
     - in
     - 32
     - ``LANE_DELAY``
   * - ``cfg_iter``, ``cfg_form``
     - in
     - 3, 1
     - from mk_regs
   * - ``bank_active``, ``bank_model``
     - in
     - 1, 1
     - from mk_pbank
   * - ``sched_res_mask``
     - in
     - 16
     - reserved lanes of the block at the port this cycle
   * - ``sched_slot_valid``, ``sched_slot_lane``, ``sched_slot_phase``
     - in
     - 3, 12, 96
     - its slots
   * - ``sched_ref_error``
     - in
     - 1
     - reference error of the entry that brought the reserved mask
   * - ``ovr_clear``
     - in
     - 1
     - ``CMD_OVR_CLEAR`` pulse
   * - ``m_code_data``, ``m_code_tag``
     - out
     - 192, 44
     - zeroed codes and tag, to mk_ogcorr
   * - ``res_slot_valid``, ``res_slot_lane``, ``res_slot_code``,
       ``res_slot_phase``, ``res_slot_ovr``, ``res_slot_ovr_prev``
     - out
     - 3, 12, 36, 96, 3, 3
     - reserved-sample export
   * - ``res_ref_error``
     - out
     - 1
     - reference error of the block's slots, to mk_guard
   * - ``res_blk_valid``, ``res_ovr_vec``
     - out
     - 1, 16
     - block valid and over-range history
   * - ``ovr_sticky``
     - out
     - 16
     - ``OVR_STATUS``

.. list-table:: mk_calsched
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cfg_msigma``, ``cfg_lead``, ``cfg_mode``
     - in
     - 6, 6, 2
     - mk_regs register outputs
   * - ``cfg_ref_freq``, ``cfg_ref_amp``, ``cfg_trim_phase``
     - in
     - 32, 12, 32
     - mk_regs register outputs
   * - ``cal_inject``, ``cal_dac_word``
     - out
     - 16, 12
     - top-level ports
   * - ``sched_res_mask``, ``sched_slot_*``, ``sched_ref_error``
     - out
     - 16, 3/12/96, 1
     - to mk_ingest
   * - ``lead_draining``, ``ref_error``
     - out
     - 1, 1
     - to mk_regs, ``STATUS`` bits 4 and 11

.. list-table:: mk_ogcorr, mk_gsi_stage, mk_bweq and mk_axis_out
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - mk_ogcorr
     - ``s_code_data`` 192, ``s_code_tag`` 44, ``bank_a_g``, ``bank_b_g``
       (16x20), ``bank_a_o``, ``bank_b_o`` (16x30)
     - ``m_x_data`` 288, ``m_x_tag`` 44
   * - mk_gsi_stage ``#(STAGE)``
     - ``s_x_data`` 288, ``s_y_data`` 288, ``s_x_tag`` 44, ``bank_a_hinv``,
       ``bank_b_hinv`` (16x20), ``bank_a_hp1``, ``bank_b_hp1`` (16x20),
       ``bank_a_hp2``, ``bank_b_hp2`` (16x17), ``bank_a_hp3``,
       ``bank_b_hp3`` (16x14)
     - ``m_x_data``, ``m_y_data`` 288, ``m_x_tag`` 44
   * - mk_bweq
     - ``s_x_data`` 288, ``s_x_tag`` 44
     - ``m_out_data`` 256, ``m_out_tag`` 44
   * - mk_axis_out
     - ``s_out_data`` 256, ``s_out_tag`` 44, ``cmd_discard``, AXI ``m_axis_tready``
     - ``m_axis_tvalid``, ``m_axis_tdata`` 256, ``m_axis_tuser`` 40,
       ``fifo_level`` 7, ``overflow_inc`` 7 (beats discarded this cycle)

mk_guard adds the guard event flags of a block to its tag on the way from
stage 1 to stage 2 (``s_x_tag`` to ``m_x_tag``), exactly ``GUARD_EVT_LAT``
cycles after the block left mk_ingest, and the out-of-band flag to the tag on
the way from mk_bweq to mk_axis_out (``s_out_tag`` to ``m_out_tag``).

6.2 Calibration units
---------------------

mk_farrow_est, mk_nlms and mk_guard form the estimator, whose internal
connections are given in the Estimator specification. mk_pbank holds the
banks. Their connections to the rest of the block are listed below.
Configuration inputs carry the register fields of the Interface Specification
under the name ``cfg_<field>`` (for example ``cfg_mu`` is
``MU[17:0]``, ``cfg_mode`` is ``CTRL[1:0]``, ``cfg_model`` is ``CTRL[2]``).

.. list-table:: Estimator boundary (mk_farrow_est, mk_nlms, mk_guard)
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``res_*`` of mk_ingest
     - in
     - see above
     - reserved samples, ``LAT_INGEST`` after the port
   * - ``cfg_mode``, ``cfg_model``, ``cfg_est_lms``
     - in
     - 2, 1, 1
     - ``CTRL`` fields
   * - ``cfg_mu``, ``cfg_zeta``, ``cfg_ref_freq``, ``cfg_trim_amp``
     - in
     - 18, 24, 32, 18
     - ``MU``, ``ZETA``, ``REF_FREQ``, ``TRIM_AMP``
   * - ``cfg_guard_ctrl``, ``cfg_outlier_mult`` .. ``cfg_reject_restart``
     - in
     - 32 each
     - guard registers
   * - ``oob_data``, ``oob_tag``
     - in
     - 288, 44
     - stage 6 output for the out-of-band monitor
   * - ``s_x_tag``, ``s_out_tag``
     - in
     - 44 each
     - tags of stage 1 and of mk_bweq
   * - ``m_x_tag``, ``m_out_tag``
     - out
     - 44 each
     - the same tags with the guard flags, to stage 2 and mk_axis_out
   * - ``mu_scaled``
     - out
     - 18
     - ``cfg_mu >> gd_mu_shift``, the step that mk_farrow_est takes as ``cfg_mu``
   * - ``est_load``, ``est_load_alpha``, ``est_load_beta``, ``est_load_phi``
     - in
     - 1, 16x24 each
     - manual load from mk_pbank, which cancels in-flight updates
   * - ``est_alpha``, ``est_beta``, ``est_phi``
     - out
     - 16x24 each
     - live estimator state, read by mk_pbank and mk_regs
   * - ``guard_evt``
     - out
     - 4
     - event flags, ``GUARD_EVT_LAT`` after mk_ingest
   * - ``inc_rej_ovr``, ``inc_rej_invalid``, ``inc_rej_outlier``,
       ``inc_busy_skip``, ``inc_clamp``, ``inc_update``
     - out
     - 2 each
     - counter increments this cycle (0 to 3)
   * - ``inc_freeze``, ``inc_oob``
     - out
     - 1 each
     - counter increments
   * - ``est_busy``, ``guard_acquire``
     - out
     - 1 each
     - ``STATUS`` bits 2 and 3
   * - ``bank_active``, ``bank_a_alpha`` .. ``bank_b_phi``
     - in
     - 1, 16x24 each
     - raw snapshots of the active bank for the watchdog copies
   * - ``gd_rollback``, ``gd_rollback_alpha``, ``gd_rollback_beta``,
       ``gd_rollback_phi``
     - out
     - 1, 16x24 each
     - rollback load of the last good copy, to mk_pbank
   * - ``gd_oob``
     - out
     - 1
     - out-of-band flag, to mk_regs
   * - ``inc_acquire``
     - out
     - 1
     - acquisition entry, ``IRQ_STATUS`` bit 7
   * - ``guard_last_good``, ``gd_mu_shift``
     - out
     - 1, 3
     - ``STATUS`` bit 6 and bits 9 to 7
   * - ``guard_residual``, ``guard_floor``, ``guard_oob_power``
     - out
     - 24, 24, 32
     - ``RESIDUAL``, ``RESIDUAL_FLOOR`` and ``OOB_POWER``

.. list-table:: mk_pbank boundary
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cfg_mode``, ``cfg_model``, ``cfg_cm_remove``
     - in
     - 2, 1, 1
     - ``CTRL`` fields
   * - ``cfg_commit_interval``
     - in
     - 20
     - ``COMMIT_INTERVAL``
   * - ``cfg_stage_alpha``, ``cfg_stage_beta``, ``cfg_stage_phi``
     - in
     - 16x24 each
     - staging registers
   * - ``cmd_commit``
     - in
     - 1
     - ``CMD.COMMIT`` pulse
   * - ``est_alpha``, ``est_beta``, ``est_phi``
     - in
     - 16x24 each
     - live estimator state
   * - ``gd_rollback``, ``gd_rollback_alpha``, ``gd_rollback_beta``,
       ``gd_rollback_phi``
     - in
     - 1, 16x24 each
     - rollback load from mk_guard, sent on the load path
   * - ``est_load*``
     - out
     - see above
     - manual and rollback load
   * - ``bank_active``, ``bank_model``
     - out
     - 1, 1
     - to mk_ingest and ``STATUS``
   * - ``bank_a_*``, ``bank_b_*``
     - out
     - see mk_ogcorr and mk_gsi_stage
     - both committed banks
   * - ``bank_a_alpha``, ``bank_a_beta``, ``bank_a_phi`` and the same for B
     - out
     - 16x24 each
     - raw snapshots for readback and rollback
   * - ``commit_pending``, ``inc_commit``
     - out
     - 1, 1
     - ``STATUS`` bit 1 and the flip event

mk_regs reads the live state, the snapshots and the derived terms directly
from these vectors for the readback regions.

7. Latency
==========

The latency budget of each unit is fixed, so the total never depends on the
mode. The table gives the budgets in clocks.

.. list-table:: Latency budget
   :header-rows: 1

   * - Unit
     - Clocks
   * - mk_ingest
     - 2
   * - mk_ogcorr
     - 2
   * - mk_gsi_stage, each of 6
     - 16
   * - mk_bweq
     - 6
   * - mk_axis_out
     - 1
   * - Total (``LATENCY`` register)
     - 107

8. Coefficient Tables
=====================

``scripts/design_coeffs.py`` designs the fixed filters and writes
``rtl/mk_coeffs.vh`` and ``rtl/mk_cos_table.vh``. Each tap is a signed 24-bit
word with 20 fraction bits, and tap ``d`` of a table of half-length ``H`` sits
at bits ``(d+H)*24 +: 24`` of a flat vector. The tables are ``VDF_T_C1..3``
and ``VDF_B_C1..3`` (33 taps), ``LPF_Q`` and ``LPF_W`` (103 taps, ``LPF_Q[0]
= 0``), ``BWEQ_E`` (33 taps) and ``EST_B_C0..3`` (65 taps). ``BWEQ_E`` is not
centred. It holds ``d`` = ``BWEQ_E_FIRST`` to ``BWEQ_E_LAST`` (-8 to 24), with
tap ``d`` at bits ``(d+8)*24 +: 24``. The design and its error bounds are
described in Merak-TIADC Coefficient Design.
