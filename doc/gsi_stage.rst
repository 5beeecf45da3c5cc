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

8. Synthesis Results
====================

The stage is synthesized by the synthesis step of the stock OpenROAD flow for
ASAP7 with RVT cells. OpenSTA then times the netlist with ``syn/sta.tcl`` at
the slow corner (WC) against the 1875 ps clock of ``syn/constraint.sdc``.
Paths from ``rst_n`` are not timed before placement. The reduced configuration
is the one of the layout flow (``LANE_COUNT`` 4, ``LPF_HALF_LENGTH`` 12 and
``VDF_HALF_LENGTH`` 4).

8.1 Runs
--------

The reduced runs use the flow command of ``make pnr`` below, with the options
given in the table, and each netlist is timed as the ``run_sta`` helper of the
Makefile does. ``make pnr`` makes the first reduced run and writes its timing
to ``build/syn/pnr_synth_report.txt`` before the layout steps start.

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/stage/config.mk \
     WORK_HOME=$PWD/build/syn/pnr synth

The full stage is run by ``make synth-stage``, which maps it module by module
with the ABC area script (``SYNTH_HIERARCHICAL=1``, ``ABC_AREA=1``). Every run
was made from a copy of the repository on the shared 8-core machine. The run
time is that of the synthesis step, and timing the reduced stage takes less
than 30 s more. The results are listed below.

.. list-table:: Synthesis runs at 1875 ps, slow corner
   :header-rows: 1

   * - Configuration
     - Mapping
     - Cells
     - Worst slack
     - Command
     - Run time
   * - reduced
     - flat, ABC speed script (flow default)
     - 104,632
     - +103.4 ps
     - ``make pnr``, synthesis and timing
     - 10 min 27 s
   * - reduced
     - flat, ABC area script
     - 119,843
     - +503.3 ps
     - flow command with ``ABC_AREA=1``
     - 3 min 48 s
   * - reduced
     - by module, ABC area script
     - 242,407
     - +338.1 ps
     - flow command with ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``
     - 4 min 20 s
   * - full
     - flat, ABC speed script (flow default)
     - not measured
     - not measured
     - ``make synth-stage`` without the two options
     - did not finish, stopped after more than an hour in ABC mapping of
       1.51 million generic gates
   * - full
     - by module, ABC area script
     - 2,674,146
     - -2034.5 ps
     - ``make synth-stage``
     - 68 min 16 s

Every reduced run meets timing, and the full stage does not. The ABC area
script gives the faster netlist
as well as the shorter run. Mapping module by module doubles the cell count of
the reduced stage, because the constant rows of a carry-save tree cannot be
folded into ``mk_gsi_csa`` when that module is mapped on its own. The cell
count of such a run therefore overstates the area.

8.2 Critical Paths of the Reduced Stage
---------------------------------------

The five endpoint groups with the least slack in the flow-default run of the
reduced stage are listed below with the pipeline clock of section 4 that ends
in them. A group collects the replicas of one register over lanes, slots and
bits.

.. list-table:: Worst endpoint groups, reduced stage, flow-default mapping
   :header-rows: 1

   * - Endpoint group
     - Clock
     - Operation
     - Worst slack
   * - ``agsi_i.total_reg``
     - 9
     - sum ``Rg * 2^20 + A`` from the aGSI products
     - +103.4 ps
   * - ``g_pass2[*].pass2_i.p1_reg``
     - 13
     - product ``hp_1 * V_1``
     - +103.6 ps
   * - ``g_pass2[*].pass2_i.hy_reg``
     - 13
     - product ``hinv * y``
     - +133.0 ps
   * - ``g_pass2[*].pass2_i.p3_reg``
     - 13
     - product ``hp_3 * V_3``
     - +135.8 ps
   * - ``agsi_i.g_slot[*].g_back[*].g_earlier[*].g_pair.product_reg``
     - 8
     - aGSI products
     - +147.3 ps

The Pass 1 and Pass 2 carry-save trees of clocks 6 and 11 keep at least
399 ps and 572 ps of slack in the same run.

The multipliers have the same widths in both configurations, so their margins
hold for the full stage. The sums do not. In the reduced stage the aGSI sum of
a reserved sample adds three products, and the Pass 1 and Pass 2 trees have 97
and 33 rows. In the full stage the aGSI sum takes up to twelve earlier samples,
and the trees have 380 and up to 128 rows. The margins of the sums are
therefore checked on the full stage in section 8.3.

8.3 Full Stage
--------------

The full stage fails at 3,793 endpoints. The five worst endpoint groups hold
3,200 of them and are the sum and carry registers of the Pass 2 carry-save
trees (clock 11). The worst paths of all five groups start at the ``TAG_MODEL`` bit of history entry 10 of
``tag_hist_reg`` (``entry_data.tags[442]`` in the netlist). That register bit
selects the digit rows of all 48 Pass 2 trees, and the netlist drives its
fanout without a buffer, because each module was mapped on its own and the
net between them is left as it is. On the worst path the flip-flop output and
the first gate after it take 2539 ps of the 3900 ps, so the failure is set by
the unbuffered fanout rather than by the depth of the trees. Such a net is
buffered when the layout flow repairs the design, so this figure describes the
mapping used more than the stage.

When the paths from the tag history are excluded, three endpoints of the
Pass 2 trees still fail, by at most 4.7 ps. Their path starts with a gate of
442 ps, which is the valid mask of the ``Xr`` history (``xr_hist_reg``) driving
the trees of one lane, so it is limited by fanout as well. Every other endpoint
meets timing, the aGSI sum included. Note that in the reduced stage mapping by
module left the aGSI sum with 1132 ps of slack against 103 ps for the flow
default, so this margin does not carry over to a flat mapping.
