========================================
Merak-TIADC Interface Specification
========================================

1. Overview
===========

Merak-TIADC calibrates a sixteen-way, 12-bit time-interleaved ADC while it
runs. Every clock it takes one block of sixteen samples, one from each
sub-ADC, and after a fixed latency it presents the corrected block as one
AXI4-Stream beat. At reserved instants ``n = r*Msigma`` the calibration path
switches a known tone into the sub-ADC, the sample is zeroed in the signal
path, and the estimator uses it to track the offset, gain and spectral
parameter of that sub-ADC. The compensator rebuilds the reserved samples from
the band limit and corrects every other sample with up to six block-parallel
Gauss-Seidel iterations.

The block has one clock domain. All ports are synchronous to the rising edge
of ``clk`` (533.33 MHz, 1875 ps). ``rst_n`` is a synchronous active-low reset.
The APB port uses ``rst_n`` as PRESETn, so any clock-domain bridge is placed
outside the block.

The unit structure, number formats and exact arithmetic are given in the
Datapath and Unit Contract, and the estimator in the Estimator specification
and the Parameter Bank specification.

2. Ports
========

The top-level module is ``mk_top``, and its ports are listed below. Lane ``k``
of a lane vector occupies bits ``k*W +: W``.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_adc_data``
     - in
     - 192
     - sixteen 12-bit two's complement codes, sub-ADC ``k`` on lane ``k``
   * - ``s_adc_ovr``
     - in
     - 16
     - over-range bit of each lane
   * - ``s_adc_valid``
     - in
     - 1
     - block valid
   * - ``cal_inject``
     - out
     - 16
     - inject strobe of each sub-ADC, ``LEAD`` clocks ahead of its sample
   * - ``cal_dac_word``
     - out
     - 12
     - calibration DAC word, two's complement
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tdata``
     - out
     - 256
     - sixteen signed 16-bit samples (Q1.15), lane ``k`` at ``16k+15:16k``
   * - ``m_axis_tuser``
     - out
     - 40
     - per-beat flags (section 5.2)
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``
     - out
     - 1
     - low only during reset
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response (section 6.1)
   * - ``irq``
     - out
     - 1
     - level interrupt

3. Timing
=========

3.1 Latency
-----------

The aligned block of cycle ``t`` (Datapath and Unit Contract, section 4.1) is
offered on ``m_axis_*`` in cycle ``t + 107`` when the output FIFO is empty.
The latency is the same for every mode, model, form and iteration count, and
``LATENCY`` reads 107.

3.2 Inject timeline
-------------------

The calibration sequencer runs ``LEAD`` clocks ahead of the ADC input.
``cal_inject[k]`` high in cycle ``c`` marks the sample of sub-ADC ``k`` in the
aligned block of cycle ``c + LEAD`` (Datapath and Unit Contract, section 4.1). That
sample is zeroed in the signal path and used by the estimator. ``LEAD`` covers
the switch settling and the ADC pipeline delay, and ``LANE_DELAY`` aligns
lanes that reach the port early.

The settings of the inject timeline (``MSIGMA``, ``LEAD``, ``REF_FREQ``,
``REF_AMP``, ``TRIM_PHASE`` and the off mode) apply from the second cycle after
the access phase that writes them, one clock later than the other settings,
so that ``cal_inject`` and ``cal_dac_word`` leave registers. ``cal_inject``
then passes the reset gate of section 7.

The NCO phase advances by ``16*REF_FREQ`` every clock from 0 in the first
cycle after reset. ``cal_dac_word`` in cycle ``c`` is the tone at the first
sample of inject block ``c`` (``rnd(REF_AMP*cos_t(idx(P(c))), 17)``), and the
analog path outside the block must reproduce the continuous tone
``REF_AMP/2048 * cos(2*pi*(P(c)/2^32 + l*REF_FREQ/2^32))`` at lane ``l`` of
that block, in the Nyquist zone of ``REF_FREQ``. A delay and gain of that path
common to all sub-ADCs are matched by ``TRIM_PHASE`` and ``TRIM_AMP``.
``REF_AMP`` must not exceed 2047, because a larger value wraps the 12-bit
DAC word.

3.3 Reserved instants
---------------------

The instants form one sequence, starting at sample 0 of cycle 0 and
advancing by the Msigma in force. A new Msigma takes effect at the next block
on the inject timeline. The next instant after a change is the first sample of
that block or later that lies at least the new Msigma after the last instant.
While calibration is off or a lead change drains, instants are not injected,
but the sequence still advances over them. Only the held clocks of a lead
decrease, described below, stop it. A lead change suppresses injection for
the old lead's number of clocks, then clears the delay line and continues with
the new lead. A ``LEAD`` value written during a drain is taken when the drain
ends, and starts a second drain if it differs from the lead just taken.

A lead decrease by ``D`` clocks holds the sequence in the first ``D`` clocks
of its drain. A held clock has no instant and takes no new Msigma, and the
sequence then goes on from where it stopped, so every later instant is
injected ``16*D`` samples later. This cancels the shorter lead, and the
instants marked at the ADC port after the drain keep the spacing of those
before it. Two instants at the port are never closer than the Msigma in force
(the new one after a change), so never closer than 7 samples, and a lead
change of either sign brings no sub-ADC back within six blocks. An increase
or a change from lead 0 holds nothing. The Datapath and Unit Contract,
section 4.2, gives the sequence cycle by cycle.

3.4 Reference configuration error
---------------------------------

The estimator can fit the sub-ADC parameters only to a reference that lies in
the design band of its subfilters. A ``REF_FREQ`` value that breaks a rule of
the Estimator specification, section 10.2, is a reference configuration
error. The error is a property of the inject timeline. Inject cycle ``c`` has
the error of the settings in force for it (section 3.2), so after a
``REF_FREQ`` write whose access phase is in cycle ``w`` the new error state
applies to inject cycles ``w+2`` and later.

A reserved sample carries the error state of the inject cycle in which it was
strobed on ``cal_inject``. Samples strobed before a change keep the old state
while they pass the lead delay line, and the first sample strobed under the
new settings carries the new one. A sample that carries the error is zeroed,
rebuilt and flagged as reconstructed in ``TUSER`` like every reserved sample,
but it updates nothing. It makes no estimator update, moves no guard state,
and is counted in no counter. It raises neither the reject flag of ``TUSER``
nor ``IRQ_STATUS`` bit 1, even when its block is invalid or over-range is
near it. Injection, ``cal_dac_word``, compensation and the commits of every
mode go on unchanged. The estimator state does not move, so every auto commit
under the error writes the same parameters. A ``REF_FREQ`` change
starts acquisition and holds the estimator for its pass whether the new value
is legal or not (Estimator specification, sections 3.2 and 7.5).

``STATUS`` bit 11 (``REF_ERROR``) is the error state of inject cycle ``t`` in
cycle ``t``. It is a level and clears when the value in force is legal again.
A read whose setup phase is in cycle ``s`` returns the state of inject cycle
``s``, so after a write whose access phase is in cycle ``w`` a read with its
setup phase in cycle ``w+2`` or later sees the new state. ``IRQ_STATUS`` bit 8
sets when ``REF_ERROR`` rises (section 8). ``REF_ERROR`` is 0 from the second
cycle of a reset and in cycle 0, because the reset value of ``REF_FREQ`` is
legal.

4. Modes
========

The run-time modes are set in ``CTRL``, ``MSIGMA``, ``MU`` and ``ZETA``. A
mode written in cycle ``t`` applies from the block at the port in cycle
``t+1`` on, and never splits a block. The inject-timeline settings of section
3.2 apply one clock later, so ``MSIGMA`` and the start and end of injection
in the off mode follow the inject timeline, while the estimator and the commit
source follow the mode from cycle ``t+1``. The table lists each mode with the point
at which a new value takes effect.

.. list-table:: Modes
   :header-rows: 1

   * - Mode
     - Values
     - Takes effect
   * - Msigma
     - odd, 7 to 63
     - second block on the inject timeline (section 3.2)
   * - Mismatch model
     - timing bank, bandwidth bank with equalizer
     - with the bank committed for it (section 4.2)
   * - Iterations
     - 0 to 6, GSI or aGSI
     - next block at the port
   * - Estimator
     - NLMS or LMS, ``MU``, ``ZETA``
     - next update
   * - Parameter control
     - auto, freeze, manual, off
     - next block, injection on the inject timeline

4.1 Parameter control
---------------------

The four modes of ``CTRL.MODE`` are listed below.

.. list-table:: Parameter control modes
   :header-rows: 1

   * - Mode
     - Injection
     - Estimator updates
     - Commits
   * - auto (0)
     - on
     - on
     - timer and ``CMD.COMMIT``, from the estimator state
   * - freeze (1)
     - on
     - off
     - ``CMD.COMMIT``, from the estimator state
   * - manual (2)
     - on
     - off
     - ``CMD.COMMIT``, from the staging registers, which also load the
       estimator state
   * - off (3)
     - off
     - off
     - ``CMD.COMMIT``, from the staging registers, which also load the
       estimator state

4.2 Bank commits
----------------

Two banks (A and B) hold the parameters in use. A commit snapshots its source,
removes the mean gain (and, in the timing model, the mean phi) when
``CTRL.CM_REMOVE`` is set, computes the derived terms for the model in
``CTRL.MODEL``, writes the inactive bank and flips the active bank at a block
boundary. Blocks already in the pipeline keep the bank named in their tag.
The bank that was active is not written again until 128 clocks after the flip,
so a commit requested earlier waits and ``STATUS.COMMIT_PENDING`` reads 1.
Requests from the timer, ``CMD.COMMIT`` and a model change merge into one
pending commit, whose source follows the mode in force when it starts. A
change of ``CTRL.MODEL`` always requests a commit, and the signal path
switches model with the flip, so every block uses ``hinv`` computed for its
own model. The commit timer counts ``COMMIT_INTERVAL`` clocks in auto mode only. A
stored value below 128 acts as 128. Snapshot values are clamped to the parameter limits, so a
staged value outside them is loaded at the limit. ``STATUS.COMMIT_PENDING``
reads 1 from the cycle after the first request until the flip.

5. Output Stream
================

5.1 Beats and backpressure
--------------------------

Every valid input block produces exactly one beat, in order, unless it is
discarded as below. Once ``m_axis_tvalid`` is high, it stays high and
``m_axis_tdata`` and ``m_axis_tuser`` stay stable until the beat is accepted.

The ADC cannot be stalled. A 64-beat FIFO absorbs ``m_axis_tready`` low. A
block is written into the FIFO in cycle ``t + 106`` and offered from cycle
``t + 107``. ``FIFO_LEVEL`` reads the fill level, counting the offered beat.
Input and output move at most one beat a clock, so a backlog does not drain by
itself, and the latency of section 3.1 holds only while the FIFO is empty.

A valid block that arrives when 64 beats are held and none is accepted in that
cycle is an overflow. The arriving beat is dropped and every held beat except
the one being offered is discarded, which returns the stream to the fixed
latency. With a continuous stream, ``m_axis_tready`` low for 64 consecutive
cycles therefore overflows, and 63 cycles do not. ``CMD.DISCARD`` discards the
held beats in the same way, and with at most one beat held it discards nothing
and sets no flag. A block written in the discard cycle itself is kept and
carries the flag. The offered beat is never withdrawn. Every dropped or
discarded beat is counted in ``CNT_OVERFLOW``, and the first beat written after
a discard carries the overflow flag. An overflow never touches calibration
state.

5.2 TUSER
---------

The per-beat flags are listed below.

.. list-table:: TUSER fields
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 15:0
     - reconstructed
     - lane was a reserved instant and was rebuilt
   * - 31:16
     - clipped
     - over-range at the ADC or saturation on the lane's path
   * - 32
     - overflow
     - beats were discarded before this one
   * - 33
     - window invalid
     - a filter window of this beat reached an invalid block
   * - 34
     - reject
     - a reserved sample of this block was rejected by the guard (invalid
       block, over-range or outlier)
   * - 35
     - out of band
     - the out-of-band flag of the Estimator specification, section 7.8,
       when the block left the equalizer. With ``OOB_THRESH`` nonzero it is
       set by high-pass power above ``OOB_THRESH``, or by rebuilt reserved
       samples whose mean power is above ``OOB_THRESH`` and above four times
       that of the observed samples.
   * - 36
     - rollback
     - a watchdog rollback load was in progress when the block left stage 1
   * - 37
     - acquisition
     - the guard was in acquisition when the block left stage 1
   * - 39:38
     - reserved
     - read as zero

6. Registers
============

6.1 Access
----------

Every APB transfer completes in its access phase with no wait state.
``PSLVERR`` is returned for an unmapped address, for a write to a read-only
register, and for a write whose merged word breaks the limit of its register
in the table below. Such a write changes nothing, and an unmapped read returns zero.
Byte strobes apply to every write, including ``CMD`` and ``IRQ_STATUS``.
Each limit is checked on the whole 32-bit word after the strobes are merged
with the register's value, so a word with any bit set above the field is
refused as well (an ``MU`` word of 0x00040000 is refused, not taken as 0).

.. list-table:: Register write limits
   :header-rows: 1

   * - Register
     - Legal merged word
     - Reason
   * - ``MSIGMA``
     - odd, 7 to 63
     - reserved instants at least seven samples apart
   * - ``MU``
     - 0x00000000 to 0x0001FFFF (below 2.0)
     - NLMS and LMS diverge from a step size of 2 (Merak-TIADC Estimator,
       section 10.3)
   * - ``TRIM_AMP``
     - 0x00000000 to 0x000145A2 (1.2720 of full scale)
     - no reference term ``u_l`` saturates at any legal ``REF_FREQ`` in
       either model (Merak-TIADC Estimator, section 10.3)

``CMD`` reads as zero without an error, and the word at offset +C of ``STAGE`` and
``LIVE`` is unmapped. A written value holds from the cycle after the access
phase, and a ``CMD`` bit acts as a one-cycle pulse in that cycle.

Read data is selected in the setup phase (``s_apb_psel`` high,
``s_apb_penable`` low) into a register, which drives ``s_apb_prdata`` in the
access phase. Every readback value is the value it held in the setup-phase
cycle. This applies to the stored registers, the counters, ``STATUS``,
``IRQ_STATUS``, ``FIFO_LEVEL``, ``OVR_STATUS``, the guard levels, the live
state, both banks and the derived terms alike. An event in the setup-phase
cycle changes its register from the next cycle, so that read does not see it,
and neither does it see an event in the access-phase cycle. A read whose setup
phase is in the cycle after the access phase of a write returns the written
value.

A transfer that is held in reset completes in the first cycle after reset
(section 7), and its read data is the value held in the last reset cycle.
After a reset of two or more cycles these are the reset values. After a reset
of one cycle they are the values from before the reset, because the reset
reaches the registers only at the end of its cycle.

6.2 Register map
----------------

All registers are 32 bits wide. The register map is listed below, with reset
values in hexadecimal.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 4D4B5401
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 00000168
     - 1:0 MODE, 2 MODEL, 3 FORM (1 aGSI), 6:4 ITER (7 acts as 6), 7 EST_LMS,
       8 CM_REMOVE
   * - 0x008
     - ``MSIGMA``
     - RW
     - 00000007
     - 5:0 Msigma
   * - 0x00C
     - ``LEAD``
     - RW
     - 00000000
     - 5:0 lead in clocks
   * - 0x010
     - ``LANE_DELAY``
     - RW
     - 00000000
     - 2k+1:2k delay of lane k in clocks
   * - 0x014
     - ``MU``
     - RW
     - 00010000
     - 17:0 step size, unsigned Q2.16, below 2.0
   * - 0x018
     - ``ZETA``
     - RW
     - 00000432
     - 23:0 regularization, LSB 2^-30
   * - 0x01C
     - ``REF_FREQ``
     - RW
     - 09800000
     - reference phase step per sample, fraction of a turn
   * - 0x020
     - ``REF_AMP``
     - RW
     - 00000400
     - 11:0 DAC amplitude in codes
   * - 0x024
     - ``TRIM_PHASE``
     - RW
     - 00000000
     - phase added to the estimator's reference, fraction of a turn
   * - 0x028
     - ``TRIM_AMP``
     - RW
     - 00008000
     - 17:0 estimator reference amplitude, unsigned Q2.16 of full scale, at
       most 0x145A2
   * - 0x02C
     - ``COMMIT_INTERVAL``
     - RW
     - 00000400
     - 19:0 auto commit period in clocks, a value below 128 acts as 128
   * - 0x030
     - ``CMD``
     - WO
     - 00000000
     - write 1: 0 COMMIT, 1 DISCARD, 2 CNT_CLEAR, 3 OVR_CLEAR
   * - 0x034
     - ``STATUS``
     - RO
     - 0000000C
     - 0 active bank, 1 commit pending, 2 estimator busy, 3 acquisition,
       4 lead draining (1 in the inject cycles whose strobes a lead change
       suppresses, never for a change from lead 0), 5 model of the active
       bank, 6 last good copy valid,
       9:7 step backoff, 10 out of band, 11 reference configuration error
       (REF_ERROR)
   * - 0x038
     - ``FIFO_LEVEL``
     - RO
     - 00000000
     - 6:0 beats held
   * - 0x03C
     - ``LATENCY``
     - RO
     - 0000006B
     - fixed latency in clocks
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 00000000
     - 0 overflow, 1 reject, 2 clamp, 3 commit done, 4 out of band,
       5 rollback, 6 busy skip, 7 acquisition, 8 reference error
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 00000000
     - same bits
   * - 0x048
     - ``OVR_STATUS``
     - RO
     - 00000000
     - 15:0 sticky over-range per lane, cleared by ``CMD.OVR_CLEAR``
   * - 0x04C
     - ``GUARD_CTRL``
     - RW
     - 00000002
     - 3:0 over-range hold in blocks, other bits read as zero
   * - 0x050
     - ``OUTLIER_MULT``
     - RW
     - 00000000
     - 7:0 outlier threshold over the mean ``|e|``, unsigned Q4.4, 0 off
   * - 0x054
     - ``OUTLIER_FLOOR``
     - RW
     - 00000000
     - 23:0 smallest ``|e|`` rejected as outlier, LSB 2^-22
   * - 0x058
     - ``OUTLIER_CEIL``
     - RW
     - 00000000
     - 23:0 ``|e|`` above which a sample is always an outlier, LSB 2^-22,
       0 off
   * - 0x05C
     - ``ACQ_EXIT``
     - RW
     - 00000000
     - 23:0 residual level that ends acquisition, LSB 2^-22
   * - 0x060
     - ``OOB_THRESH``
     - RW
     - 00000000
     - out-of-band power threshold, LSB 2^-28 of full-scale power, 0 off
   * - 0x064
     - ``WDOG_MULT``
     - RW
     - 00000000
     - 7:0 divergence multiple of the floor, unsigned Q4.4, 0 off
   * - 0x068
     - ``WDOG_WINDOW``
     - RW
     - 00000000
     - 23:0 watchdog window in clocks, 0 off
   * - 0x06C
     - ``REJECT_RESTART``
     - RW
     - 00000000
     - 7:0 consecutive outliers on one sub-ADC that restart acquisition,
       0 off
   * - 0x074
     - ``RESIDUAL``
     - RO
     - 00800000
     - 23:0 residual level ``R``, LSB 2^-22
   * - 0x078
     - ``RESIDUAL_FLOOR``
     - RO
     - 00000000
     - 23:0 watchdog floor, LSB 2^-22
   * - 0x07C
     - ``OOB_POWER``
     - RO
     - 00000000
     - out-of-band power ``P``, LSB 2^-28 of full-scale power
   * - 0x080
     - ``CNT_REJ_OVR``
     - RO
     - 00000000
     - reserved samples rejected for over-range
   * - 0x084
     - ``CNT_REJ_INVALID``
     - RO
     - 00000000
     - reserved samples of invalid blocks
   * - 0x088
     - ``CNT_REJ_OUTLIER``
     - RO
     - 00000000
     - reserved samples rejected as outliers
   * - 0x08C
     - ``CNT_BUSY_SKIP``
     - RO
     - 00000000
     - reserved samples skipped, sub-ADC busy
   * - 0x090
     - ``CNT_CLAMP``
     - RO
     - 00000000
     - parameter updates clamped
   * - 0x094
     - ``CNT_FREEZE``
     - RO
     - 00000000
     - watchdog divergences, with or without a rollback load
   * - 0x098
     - ``CNT_OVERFLOW``
     - RO
     - 00000000
     - beats dropped or discarded
   * - 0x09C
     - ``CNT_OOB``
     - RO
     - 00000000
     - out-of-band events
   * - 0x0A0
     - ``CNT_UPDATE``
     - RO
     - 00000000
     - estimator updates written
   * - 0x0A4
     - ``CNT_COMMIT``
     - RO
     - 00000000
     - bank flips
   * - 0x100 + 16k
     - ``STAGE[k]``
     - RW
     - 00000000
     - +0 alpha, +4 beta, +8 phi of sub-ADC k, 24-bit Q2.22
   * - 0x200 + 16k
     - ``LIVE[k]``
     - RO
     - 00000000
     - +0 alpha, +4 beta, +8 phi of the estimator state
   * - 0x300 + 16k
     - ``BANK_A[k]``
     - RO
     - see below
     - +0 alpha, +4 beta, +8 phi as snapshot, +C g
   * - 0x400 + 16k
     - ``BANK_B[k]``
     - RO
     - see below
     - same for bank B
   * - 0x500 + 16k
     - ``DERIVED[k]``
     - RO
     - see below
     - active bank: +0 o, +4 hinv, +8 hp1, +C hp2 (16:0) and hp3 (30:17,
       its sign in bit 31)

Both banks reset to zero parameters (section 7), so after reset alpha, beta
and phi read 0, ``+C`` g of either bank reads 00040000 (1.0), and
``DERIVED[k]`` reads o 00001000, hinv 00040000 (1.0) and 0 in ``+8`` and
``+C``.

Signed fields read sign-extended to 32 bits. The guard registers from
``OUTLIER_MULT`` on store and read back all 32 bits, and only the bits listed
are used. ``GUARD_CTRL`` stores bits 3:0 only. Bits above the listed fields
of the other RW registers are not stored and read as zero, except in
``STAGE``, where they read as the sign of the field. The function of the
guard registers is given in the Estimator specification, section 7, which also lists the values
recommended for the robustness case of the requirements.

6.3 Simultaneous requests
-------------------------

Where two requests meet on one register or resource in the same cycle, the
outcome is fixed as follows.

.. list-table:: Simultaneous requests
   :header-rows: 1

   * - Case
     - Outcome
   * - counter read while it increments
     - the read returns the value of the setup-phase cycle, so an increment
       in the setup-phase or access-phase cycle is not seen, and a read whose
       setup phase is in a later cycle sees it
   * - counter read right after ``CMD.CNT_CLEAR``
     - the clear acts in the cycle after the access phase of the write, so a
       read whose setup phase is in that cycle returns the count before the
       clear
   * - ``STATUS``, ``FIFO_LEVEL``, ``OVR_STATUS``, a guard level, the live
       state, a bank or a derived term read while it changes
     - the read returns the value of the setup-phase cycle
   * - ``IRQ_STATUS`` read while a bit sets
     - a bit set by an event in the setup-phase or access-phase cycle is not
       seen by that read
   * - read right after a write to the same register
     - a read whose setup phase is in the cycle after the access phase of the
       write returns the written value of its fields
   * - counter cleared while it increments
     - the counter holds that cycle's increment, so no event is lost
   * - counter at its maximum
     - it saturates at 0xFFFFFFFF
   * - ``IRQ_STATUS`` bit set and written 1 in one cycle
     - the bit stays set
   * - ``OVR_STATUS`` bit set during ``CMD.OVR_CLEAR``
     - the bit stays set
   * - commit requested while the old bank drains
     - it waits, ``COMMIT_PENDING`` reads 1, and it starts when the 128 clocks
       have passed
   * - several commit requests before a commit starts
     - they merge into one commit
   * - manual load racing an auto commit
     - the timer runs in auto mode only, so the commit source is the one of
       the mode in force when the commit starts
   * - rollback racing a commit
     - no commit starts in the rollback load cycle, the rollback requests a
       commit, and a pending commit starts after the load from the
       rolled-back state. A commit already started completes first
   * - rollback racing a manual load
     - a commit cannot start in the rollback load cycle, so the manual load
       of a commit follows the rollback
   * - ``CTRL.MODEL`` written while a commit is pending
     - the commit uses the model in force when it starts, and a model that
       differs from that of the last commit started requests another commit
   * - ``MSIGMA`` or ``LEAD`` written twice before the block boundary
     - the last value written applies
   * - APB access in the first cycle after reset
     - completes normally, and a read returns the values of the last reset
       cycle, which are the reset values after a reset of two or more cycles

7. Reset
========

``rst_n`` resets all control state: tags and valid bits, the FIFO pointers,
the sequencer, the NCO, the estimator state (to zero), both banks (to zero
parameters, so ``g`` and ``hinv`` are 1.0), the registers and the counters.
Data registers are not reset. While ``rst_n`` is low no port accepts a
transfer. ``s_apb_pready``, ``m_axis_tvalid``, ``cal_inject`` and ``irq`` are
low, and the ADC input is ignored. These four outputs are gated by ``rst_n``
at the port, because each must already be low in the first cycle of a reset,
before the reset has reached any register. Blocks ingested before reset never
produce beats, and the first beats after reset carry the window-invalid flag
until their windows hold only blocks ingested after reset.

8. Interrupt
============

``irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both
set. Each ``IRQ_STATUS`` bit sets on its event and clears when written 1. The
overflow bit sets on every drop or discard, and the reject bit on every
rejection, including reserved samples of invalid blocks and outliers. The out
of band bit sets when the out-of-band flag rises, the rollback bit on every
divergence, and the acquisition bit on every entry into acquisition other
than reset.

The reference error bit sets when ``STATUS.REF_ERROR`` rises. It is set from
cycle ``c + 1`` when ``STATUS.REF_ERROR`` is 1 in cycle ``c`` and was 0 in
cycle ``c - 1``. ``STATUS.REF_ERROR`` is 0 in cycle 0 (section 3.4), so
the bit never sets in the first cycle after reset. An error that
stays present does not set the bit again after it has been cleared.
