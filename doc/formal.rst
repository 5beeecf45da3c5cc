==================================
Merak-TIADC Formal Proofs
==================================

1. Method
=========

SymbiYosys proves the properties that simulation misses most easily: the order
of the output FIFO, the transport of reserved instants through the lead delay
line, exclusive ownership of an estimator update and the progress of a bank
commit. Each unit is instantiated in a property wrapper
(``dv/formal/<unit>_props.sv``) that drives its inputs freely, holds a
reference model written from the Interface Specification, the Datapath and
Unit Contract, the Estimator specification and the Parameter Bank
specification, and states every property as an immediate assertion. The
wrapper is read with ``read_slang`` and reaches RTL state through hierarchical
names where an induction step needs it.

Nothing lost, nothing duplicated and order kept are shown with tracked tokens.
The solver picks arbitrary items (two FIFO beats, one delay-line entry, one
commit request) and the wrapper follows each from its entry to its exit. A
property that holds for an arbitrary pick holds for every item. The
simulation form tracks every item instead.

None of these units has a size parameter, so every proof runs at the full
size of the RTL: the 64-beat FIFO with 296-bit beats, the 64-entry delay line
with leads 0 to 63, sixteen sub-ADCs with three slots, and both banks with the
128-clock holdoff. The proofs are unbounded. Each is a k-induction at a small
depth, and the wrapper adds strengthening assertions (``h_*``) that tie the
RTL state to the model. These are true invariants and are proved with the
properties (``p_*``), so none is assumed.

2. Properties
=============

The table lists every proved property. Mode ``prove`` is k-induction with
``smtbmc yices`` at the depth given, and the result holds for traces of any
length. ``make formal`` runs ``dv/formal/run_formal.sh``, which prints one line
per run.

.. list-table:: Proved properties
   :header-rows: 1

   * - Property
     - Unit
     - Mode
     - Depth
     - Result
     - Make target
   * - A written beat is offered at position 0 with its TDATA and TUSER intact,
       including the overflow flag (``p_first_intact``, ``p_second_intact``)
     - mk_axis_out
     - prove
     - 4
     - pass
     - ``formal``
   * - Of two written beats the earlier leaves first, each exactly once, and a
       discard drops exactly the beats behind the offered one
       (``p_order``, ``p_order_pos``, ``p_level_model``, ``p_drop_count``)
     - mk_axis_out
     - prove
     - 4
     - pass
     - ``formal``
   * - TVALID held and payload stable until TREADY, across overflow and
       discard (``p_valid_held``, ``p_payload_stable``)
     - mk_axis_out
     - prove
     - 4
     - pass
     - ``formal``
   * - Level at most 64, TVALID exactly when a beat is held
       (``p_level_bound``, ``p_valid_model``)
     - mk_axis_out
     - prove
     - 4
     - pass
     - ``formal``
   * - A beat written into an empty FIFO is offered the next cycle
       (``p_empty_latency``)
     - mk_axis_out
     - prove
     - 4
     - pass
     - ``formal``
   * - No RAM read of the word that the write register is writing
       (``p_no_collision``)
     - mk_axis_out
     - prove
     - 4
     - pass
     - ``formal``
   * - Two strobed instants are at least 7 samples apart, across blocks and
       across any sequence of ``MSIGMA``, ``LEAD`` and mode writes
       (``p_spacing``)
     - mk_calsched
     - prove
     - 4
     - pass
     - ``formal``
   * - At most three strobes a block, none while suppressed, and
       ``lead_draining`` follows the drain (``p_per_block``,
       ``p_suppressed``, ``p_draining``)
     - mk_calsched
     - prove
     - 4
     - pass
     - ``formal``
   * - A cycle held by a lead decrease leaves the sequence as it is, and a
       held cycle is reached in the cover run (``p_held_still``, ``c_held``)
     - mk_calsched
     - prove
     - 4
     - pass
     - ``formal``
   * - A strobed entry reaches the ingest side exactly lead clocks later with
       its mask, lanes and phases, and is never read again, before or after a
       lead change or a reset (``p_arrive_now``, ``p_arrive_later``,
       ``p_read_once``, ``p_slots_follow``)
     - mk_calsched
     - prove
     - 4
     - pass
     - ``formal``
   * - At most one update in flight per sub-ADC, and the busy test starts
       exactly the updates the specification starts (``p_one_in_flight``,
       ``p_start_model``, ``p_busy_model``, ``p_skip_count``)
     - mk_nlms
     - prove
     - 4
     - pass
     - ``formal``
   * - A used slot is skipped as busy only when its sub-ADC started an
       update in the six cycles before its busy test, so sub-ADC slots seven
       or more cycles apart are never skipped (``p_skip_only_busy``)
     - mk_nlms
     - prove
     - 4
     - pass
     - ``formal``
   * - No write-back of an update cancelled by ``est_load``, no lost
       write-back, and the state of a sub-ADC changes only by a load or its
       own write-back (``p_write_model``, ``p_update_count``,
       ``p_state_write``)
     - mk_nlms
     - prove
     - 4
     - pass
     - ``formal``
   * - No write-back carries a load epoch older than the last load, an
       outlier never writes, and the tested slots are exactly the started
       and uncancelled ones (``p_epoch_current``, ``p_outlier_no_write``,
       ``p_test_model``)
     - mk_nlms
     - prove
     - 4
     - pass
     - ``formal``
   * - A rollback load starts no commit in its cycle and drives the load
       path, and it requests the commit that follows it
       (``p_rollback_first``, ``p_request_sources``)
     - mk_pbank
     - prove
     - 3
     - pass
     - ``formal``
   * - Neither bank is written while it is active or within 128 clocks of the
       flip that retired it (``p_hold_a``, ``p_hold_b``)
     - mk_pbank
     - prove
     - 3
     - pass
     - ``formal``
   * - A commit request is never lost. A commit that starts after it flips the
       bank at most 250 clocks after the request (61 + 128 + 61), and
       ``COMMIT_PENDING`` reads 1 until then (``p_served``,
       ``p_pending_seen``, ``p_request_sources``)
     - mk_pbank
     - prove
     - 3
     - pass
     - ``formal``
   * - ``bank_model`` changes only with a flip, and ``inc_commit`` marks every
       flip (``p_model_flip``, ``p_flip_counted``)
     - mk_pbank
     - prove
     - 3
     - pass
     - ``formal``

Every proof also has a cover run that reaches the interesting events, so that
no property holds vacuously: two tracked beats leaving in order, a tracked
beat kept over a discard and one dropped, a tracked beat taken from the RAM
write register (depth 8), three strobes in a block,
an arrival during a drain and a drain restarted at its end (depth 12), a busy
skip, a write-back and a cancelled update (depth 16), a derived-term write and
a served request (depth 66).

3. Assumptions and Abstractions
===============================

The environment is constrained only as listed below. Every other input,
including reset after the first cycle, is free in every cycle.

.. list-table:: Constraints
   :header-rows: 1

   * - Unit
     - Constraint
     - Reason
   * - all
     - reset in the first cycle
     - state before the first reset is undefined
   * - mk_calsched
     - ``cfg_msigma`` odd, 7 to 63
     - mk_regs refuses any other value
   * - mk_calsched
     - bit 0 of the first slot phase is 1 in the picked cycle and 0 in every
       other strobed cycle, through ``TRIM_PHASE``
     - marks the tracked entry so a second read shows
   * - mk_calsched
     - the entry of cycle 0 is not picked
     - it is a constant loaded by reset
   * - mk_nlms
     - used slots of one cycle carry different lanes
     - the slots of a block belong to different sub-ADCs
   * - mk_nlms
     - ``mk_nlms_norm`` and ``mk_nlms_loop`` are cut points
     - their results are free, so the control proofs hold for any update value

The slot phases are proved to reach the ingest side as they were pushed. The
phase arithmetic itself and the update arithmetic are checked against the
model in simulation.

4. Simulation Form
==================

Every property is also written as concurrent SVA and runs in Verilator. The
bound checkers in ``dv/sva`` hold the AXI4-Stream rules, the level bound,
the spacing, the holdoff and the busy-skip rule. The rest are in the
checkers below, bound to the units and tracking every item.

.. list-table:: Additional bound checkers
   :header-rows: 1

   * - File
     - Checks
   * - ``dv/formal/mk_axis_out_sva_extra.sv``
     - reference queue: level, head beat intact, drop count, empty latency
   * - ``dv/formal/mk_calsched_sva_extra.sv``
     - expected ingest mask of every strobed cycle, slot lanes, suppression,
       drain status
   * - ``dv/formal/mk_nlms_sva_extra.sv``
     - slot model: start, write-back, busy vector, counts, state changes
   * - ``dv/formal/mk_pbank_sva_extra.sv``
     - holdoff per bank, request served within 250 clocks, flip count

5. Running
==========

``make formal`` runs every task of every ``dv/formal/*.sby`` in turn, with
results in ``build/formal``. A run that fails, errors, times out or leaves the
induction undecided fails the target. Each task is stopped after 1,800 s of
wall clock (``FORMAL_LIMIT`` of ``dv/formal/run_formal.sh``) and then fails.
On a shared machine the whole set took
3 min 25 s in ``make formal``, and the longest proof (mk_calsched) 122 s.
With the RAM write register, the mk_axis_out proof took 1,117 s of wall clock
and 246 s of processor time when run alone through
``dv/formal/run_formal.sh`` on a machine at a load average near 50.
