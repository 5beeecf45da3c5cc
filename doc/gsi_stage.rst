=============================================
Merak-TIADC Iteration Stage Microarchitecture
=============================================

1. Design
=========

mk_gsi_stage computes one block-parallel iteration as defined in the Datapath
and Unit Contract, section 4.4. Pass 1 rebuilds the reserved samples of block
``c = b + 1`` as soon as block ``b + 5`` has entered, the aGSI correction is
added, and Pass 2 then recomputes the observed samples of block ``b`` from the
window ``b - 1`` to ``b + 1`` with the new reserved values. Every intermediate
sum is exact, and all rounding happens at the points the specification names.

The stage keeps its own histories of ``x``, ``y``, the tag and the slot list of
the last fifteen blocks, and a valid history of twenty-three blocks for
``TAG_WINV``. Data registers are not reset. Every read of a stored block is
masked with the valid bit stored next to it, and that bit is reset, so a block
from before reset or from a valid gap reads as zero.

2. Reserved Slots
=================

The reserved lanes of a valid block are assigned on entry to at most three
slots in ascending lane order. Because reserved samples are never closer than
seven samples, slot ``s`` never holds a lane below ``7s``. Slot 1 therefore
selects among nine window positions and slot 2 among two. The stage relies on
this spacing, and the bound checker asserts it on every valid input block.

Pass 1 uses a window select per slot rather than a polyphase filter over all
sixteen lanes. The select is a barrel shift of the 118-sample window by the slot
lane, which costs four multiplexer levels for slot 0 and fewer for the others.
A polyphase filter would build the 380-digit tree sixteen times instead of
three, which is about four times the area of the selects and trees together.

3. Arithmetic
=============

Every fixed tap is split at elaboration into its non-adjacent-form digits, and
each digit adds one shifted copy of a sample to a carry-save tree. Rows are
kept unsigned by flipping the sample sign bit, so no row is sign-extended, and
the constants this leaves are folded with the rounding half into one constant
row. The timing and bandwidth subfilters share one tree per subfilter and lane,
with the row of each digit selected by ``TAG_MODEL``. The tree ends in a
register, and the next clock holds the carry-propagate add, the rounding shift
and the saturation.

The aGSI term of a reserved sample takes up to twelve earlier reserved samples
from the same and the four preceding blocks. The tap ``LPF_Q`` is read from a
table indexed by distance and is zero beyond 51 or for a slot that is not a
reserved sample of a valid block. ``Rg - X`` of every slot is stored for four
blocks so that a neighbour never recomputes it. Within one block the earlier
slot is multiplied as ``Rg`` and ``X`` apart, because their difference is not
ready in the same clock.

4. Pipeline
===========

The table gives the work of each clock for the block ``b`` that is at the input
in clock 0 (``c = b + 1``). Results are registered at the end of each clock, and
the output of block ``b`` is presented in clock 16.

.. list-table:: Pipeline
   :header-rows: 1

   * - Clock
     - Block
     - Operation
   * - 0
     - b
     - slot assignment, into the histories
   * - 6
     - c
     - window select and Pass 1 carry-save tree (block ``c + 4`` has entered)
   * - 7
     - c
     - carry-propagate add, rounding and saturation to ``Rg``, aGSI taps by
       distance
   * - 8
     - c
     - aGSI products, ``Rg - X`` into the history
   * - 9
     - c
     - sum ``Rg * 2^20 + A`` with the rounding half
   * - 10
     - c
     - saturation to ``R``, ``Xr`` of block ``c``
   * - 11
     - b
     - Pass 2 carry-save trees for ``V_1`` to ``V_3``
   * - 12
     - b
     - carry-propagate add, rounding and saturation to ``V_l``, bank terms of
       ``TAG_BANK``
   * - 13
     - b
     - products ``hinv * y``, ``hp_l * V_l``
   * - 14
     - b
     - sum ``T`` with the rounding half
   * - 15
     - b
     - saturation to ``x'``, output select, ``TAG_CLIP`` and ``TAG_WINV``

The bank terms are sampled in clock 12 of each block, so a bank must stay
unchanged for at least thirteen clocks after the last block that names it
entered the stage.

5. Parameters
=============

The parameters below select a reduced configuration of the same RTL for the
layout flow. The full configuration uses the defaults.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``STAGE``
     - 1
     - stage index, active when ``TAG_ITER`` (7 counts as 6) is at least this
   * - ``LANE_COUNT``
     - 16
     - lanes per block
   * - ``LPF_HALF_LENGTH``
     - 51
     - half-length of ``LPF_Q`` used, centre taps of the tables
   * - ``VDF_HALF_LENGTH``
     - 16
     - half-length of the VDF subfilters used

The reach in blocks follows from these values. When it is shorter than in the
full configuration, an input delay keeps the latency at ``LAT_STAGE``. A
configuration whose Pass 1 and Pass 2 reach add up to more than five blocks
cannot meet ``LAT_STAGE`` and does not elaborate.

6. Resources
============

The full configuration contains the arithmetic listed below.

.. list-table:: Arithmetic of one stage
   :header-rows: 1

   * - Unit
     - Count
     - Size
   * - Pass 1 trees
     - 3
     - 380 digit rows of 18 bits, 42-bit sum
   * - Pass 1 window selects
     - 3
     - 118 samples, 4, 4 and 1 shift levels
   * - aGSI multipliers
     - 36
     - 19 by 19 bits (tap by ``Rg - X``, ``Rg`` or ``X``)
   * - Pass 2 trees
     - 48
     - up to 128 digit rows of 18 bits, 42-bit sum
   * - Pass 2 multipliers
     - 64
     - 20 by 18, 20 by 20, 17 by 20 and 14 by 20 bits
   * - History and pipeline registers
     - about 24,000
     - flip-flops

7. Verification
===============

The unit testbench ``dv/unit/mk_gsi_stage`` drives random blocks into the full
stage and into the reduced configuration of the layout flow (four lanes,
half-lengths 12 and 4), both with ``STAGE`` = 3. It compares every output
sample and tag bit with a stream that ``gen.py`` computes from the
specification equations, with the tables cut to the same half-lengths. The
stimulus covers Msigma changes between 7 and 63, both forms and both models,
bank changes, iteration counts 0 to 7, valid gaps, saturation of ``Rg``, ``R``,
``V_l`` and ``x'``, and a reset of one or three clocks in mid-stream. The
bound checker ``dv/sva/mk_gsi_stage_sva.sv`` checks latency and tag
pass-through, pass-through of inactive blocks and zero output of invalid
blocks.

8. Synthesis
============

One full stage is synthesized and timed at the slow corner with
``make synth-stage``. The results are listed below.

.. list-table:: Synthesis of one stage
   :header-rows: 1

   * - Item
     - Value
   * - Generic gates entering technology mapping
     - 1.51 million
   * - Cells after mapping
     - not measured, the run did not finish
   * - Worst slack at 1875 ps
     - not measured, the run did not finish
