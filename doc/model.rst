=====================================
Merak-TIADC Bit-Accurate Model
=====================================

1. Design
=========

The bit-accurate model is a transaction-level model of ``mk_top`` written
from the Interface Specification, the Datapath and Unit Contract, the
Estimator specification and the Parameter Bank specification. It replays an
input timeline recorded by the testbench and writes the observation file that
the RTL must reproduce exactly: every accepted beat with its cycle, the inject
strobes, DAC word and ``irq`` of every cycle, and every APB read and write
response.

The control state advances one cycle at a time. This covers the register
file, the calibration sequencer and its lead delay line, lane alignment and
block tags, both parameter banks with their commit schedule, the estimator
slots and the output FIFO. The sequencer of each cycle is given the register
values of the cycle before, so its settings apply one clock later than the
others. A read is answered from the state of its setup-phase cycle, the
cycle before its access phase, so an event or a command pulse in that cycle
is not seen. The sample values of the signal path are a pure
function of the block stream, its tags and the bank named in each tag, so
mk_ogcorr, the six stages and mk_bweq are evaluated afterwards over the whole
run with NumPy ``int64`` arithmetic. The bank contents of a block are taken
when the block is tagged, which the bank holdoff makes equal to what every
later unit reads. All arithmetic is on integers, and the only tables are the
generated tables of ``dv/model/coeff_table.py``.

The model is split into the modules listed below.

.. list-table:: Model modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``fixed_signal.py``
     - operators, mk_ogcorr, mk_gsi_stage, mk_bweq over block streams
   * - ``fixed_front.py``
     - mk_calsched sequencer, NCO and lead delay line, mk_ingest alignment
   * - ``fixed_bank.py``
     - mk_pbank requests, commit schedule, divider and derived terms
   * - ``fixed_estimator.py``
     - mk_guard qualification, Farrow pass, reference terms, NLMS and LMS loop
   * - ``fixed_guard.py``
     - mk_guard outlier test, acquisition, watchdog, out-of-band monitor
   * - ``fixed_regs.py``
     - mk_regs register map, access rules, counters and interrupt status
   * - ``fixed_top.py``
     - cycle loop, output FIFO, beat formatting
   * - ``replay.py``
     - timeline parser and command line
   * - ``fixed_stimulus.py``
     - timeline writer used by the model's own tests

2. Use
======

The model is run from the repository root with the project environment::

   build/venv/bin/python -m dv.model.replay <timeline> <expected_out>

Each reset in the timeline starts a new run of the model, whose cycle 0 is the
cycle after the last ``R`` line of that reset. Nothing is written for cycles
before the first reset. A read with its access phase in cycle 0 has its setup
phase in the last reset cycle. It returns the reset values after a reset of
two or more cycles, and after a reset of one cycle the state that the run
before the reset left. Output lines carry the testbench's cycle numbers in
hexadecimal and are ordered by cycle, and within a cycle as ``B``, ``I``,
``Q``, ``E``. A line that cannot be parsed, a cycle without exactly one ``C``
line, an APB access during reset and a divider or reciprocal input outside
its specified range stop the replay with an error.

The guard functions (outlier test, acquisition, watchdog and out-of-band
monitor with its fold measure) are modelled in ``fixed_guard.py``. The
monitor can also record ``FOLD`` and its four accumulators in every cycle (the
fold trace), which the checks of section 3 use.

3. Checks
=========

The model is checked by ``pytest`` in ``dv/model/tests``, which ``make test``
runs. The double-precision reference is ``dv/model/double_model.py`` with the
committed (quantized) taps and the staged parameters, so the differences
measured below come from the fixed-point arithmetic alone. The checks and
their bounds are listed below.

.. list-table:: Model checks
   :header-rows: 1

   * - Check
     - Bound
     - Test file
   * - mk_ogcorr against ``(c - alpha)(1 + bm)/(1 + beta)``, every code
     - 1 LSB of ``x``
     - ``test_fixed_signal.py``
   * - Each stage iterate against the double two-pass iterate, timing model,
       Msigma 7 and 9, GSI and aGSI with the ``LPF_Q`` term
     - 6 LSB of ``x``
     - ``test_fixed_signal.py``
   * - Pass 1 values against the scalar formulas of the contract, forms mixed
       per block
     - exact
     - ``test_fixed_signal.py``
   * - Output against the double two-pass output, six iterations, both models
       and forms, paper vectors
     - 3 LSB peak, 0.6 LSB rms, SNDR within 0.1 dB
     - ``test_fixed_signal.py``
   * - Output error against the double model compared with the 16-bit
       quantization floor
     - within 5 dB of the floor
     - ``test_fixed_signal.py``
   * - Full replay in manual mode with staged paper vectors against the
       double two-pass aGSI output
     - 3 LSB peak, SNDR within 0.1 dB
     - ``test_fixed_top.py``
   * - Subfilter responses ``G_l`` against the double model
     - 8 LSB of 2^-18
     - ``test_fixed_estimator.py``
   * - Reciprocal of the normalization
     - 2^-15 relative
     - ``test_fixed_estimator.py``
   * - Estimator state after 1,800 blocks at Msigma 7 against the double
       NLMS on the same samples, both models
     - 5e-4 per parameter
     - ``test_fixed_estimator.py``
   * - Derived terms ``g`` and ``hinv`` read back after a manual commit
     - 2^-18 and 2^-17
     - ``test_fixed_top.py``
   * - Register offsets, region bases, reset values, command and interrupt
       bits of ``include/mk_tiadc_regs.h``, compiled by the C compiler,
       against the register map of the model
     - exact
     - ``test_regs_header.py``

The unit-level properties below are checked on the model itself.

.. list-table:: Property checks
   :header-rows: 1

   * - Property
     - Test
   * - Reserved spacing of at least 7 after an Msigma change at every residue
       (7 to 9, 9 to 7, 63 to 7, 7 to 7, 7 to 63, 11 to 13), design review R1
     - ``test_msigma_change_spacing_every_residue``
   * - The same pairs written through ``MSIGMA`` at every distance of the last
       instant from the block, strobes equal to the sequence rule
     - ``test_msigma_write_every_distance_at_top_level``
   * - ``MSIGMA``, ``LEAD``, ``REF_FREQ``, ``REF_AMP``, ``TRIM_PHASE`` and the
       off mode in force two cycles after the write, strobes, DAC word and
       slot phases
     - ``test_inject_settings_apply_two_cycles_after_write``
   * - A ``LEAD`` written during a drain starts a second drain only when it
       differs from the lead just taken
     - ``test_lead_written_during_drain``
   * - DAC word at ``REF_AMP`` 2047 over every table index
     - ``test_dac_word_at_full_amplitude``
   * - One beat per valid block, in order, at latency 107 with TREADY high
     - ``test_one_beat_per_valid_block_at_fixed_latency``
   * - Overflow drop count, resumption flag and return to latency 107 after
       ``CMD.DISCARD``, design review R5
     - ``test_backpressure_overflow_and_discard``
   * - ``CMD.DISCARD`` with one beat or none held discards nothing and sets no
       flag
     - ``test_discard_with_at_most_one_beat_held``
   * - A block written into the FIFO 106 cycles after the port and offered
       after 107
     - ``test_fifo_write_and_offer_cycles``
   * - ``m_axis_tready`` low for 63 cycles of a continuous stream keeps every
       beat, 64 cycles overflow
     - ``test_tready_hold_of_63_and_64_cycles``
   * - Injected samples reserved exactly once across lead changes and drains
     - ``test_reserved_lanes_follow_injection_with_lead``
   * - A lead decrease holds the sequence in the first ``L_old - L_new``
       cycles of its drain, against a reference that leaves the held cycles
       out: port samples a whole number of Msigma apart and no lane back
       within six blocks after 5 to 0 at Msigma 9, 3 to 0 at Msigma 7 and 40
       to 3 at Msigma 7, nothing held by an increase or a change from lead 0
       or by a second drain that is not a decrease, and an Msigma in force in
       a held cycle taking effect at the first cycle not held
     - ``test_lead_change.py``
   * - Reconstructed flags a whole number of Msigma apart across 5 to 0 at
       Msigma 9, and no busy skip across 0 to 40 to 3 at Msigma 7 with
       random codes, through the whole model
     - ``test_case_a_reconstructed_flags_at_top_level``,
       ``test_case_b_no_busy_skip_at_top_level``
   * - Commit start, flip, holdoff and ``STATUS`` timing
     - ``test_commit_timing_and_status``
   * - Model change against the model of the last commit started
     - ``test_model_change_during_commit_requests_another``
   * - Off-mode commit loads the estimator, staged values clamped
     - ``test_off_mode_commit_loads_estimator_and_clamps``
   * - Byte strobes on ``CMD``, ``IRQ_STATUS`` and the ``MSIGMA`` check,
       ``CMD`` read, unmapped word +C of ``STAGE`` and ``LIVE``
     - ``test_byte_strobes_on_cmd_irq_and_msigma``
   * - Sticky over-range from three cycles after the port, set winning over
       ``CMD.OVR_CLEAR``
     - ``test_sticky_overrange_timing``
   * - Reject interrupt and ``CNT_REJ_INVALID`` for reserved samples of
       invalid blocks
     - ``test_reject_interrupt_on_invalid_blocks``
   * - Counter, overflow bit and ``irq`` after ``CMD.DISCARD``, and
       ``CMD.CNT_CLEAR``, read with the setup phase before, in and after the
       cycle of the event
     - ``test_fixed_regs.py``
   * - Read right after a write, first read after resets of one to three
       cycles, ``irq`` recorded in every cycle
     - ``test_fixed_regs.py``
   * - Band rule of ``REF_FREQ`` at its edges and at 20,000 random values
       against a rational form of ``|F| <= 0.4`` turn
     - ``test_band_edges``, ``test_band_rule_at_random_values``
   * - ``STATUS.REF_ERROR`` from the second cycle after the write, interrupt
       bit 8 on every rise only
     - ``test_status_follows_the_inject_timeline``,
       ``test_interrupt_on_every_rise_only``
   * - Slots under the reference error make no update and no reject count,
       and the error travels with the lead
     - ``test_error_slots_update_and_count_nothing``,
       ``test_error_travels_with_the_lead``
   * - Busy skips after an Msigma change, over-range rejection and its TUSER
       flag, cancellation of updates in flight by a manual load
     - ``test_fixed_estimator.py``
   * - Fold measure of the out-of-band monitor at Msigma 7: a tone of 0.3
       at 0.95 pi or 0.99 pi in both forms, and of 0.1 at 0.95 pi, flags
       every beat after its run-in with ``OOB_POWER`` below ``OOB_THRESH``,
       in-band tones at 0.3 pi and 0.7 pi flag none after it, accumulators
       held on invalid blocks and equal to a block-by-block reference, no
       wrap at full-scale input, and
       ``OOB = (OOB_THRESH != 0) and ((P > OOB_THRESH) or FOLD)``
     - ``test_fixed_guard.py``
