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
A polyphase filter would build the 400-digit tree sixteen times instead of
three, which is about four times the area of the selects and trees together.

The select works one clock ahead of the tree, on the history entries one
position younger and on the input block, and its result is registered, so the
lane fan-out and the tree each have a clock of their own. The valid bits of
this early window are gated with ``rst_n``, because the histories it stands in
for are cleared at the same edge.

3. Arithmetic
=============

Every fixed tap is split at elaboration into its non-adjacent-form digits, and
each digit adds one shifted copy of a sample to a carry-save tree. Rows are
kept unsigned by flipping the sample sign bit, so no row is sign-extended, and
the constants this leaves are folded with the rounding half into one constant
row. The timing and bandwidth subfilters share one tree per subfilter and lane.
A digit that both tables hold for a tap, with the same shift and sign, is added
without a multiplexer. The other digits of the two tables are paired in shift
order, and ``TAG_MODEL`` selects the row of each pair. The tree ends in a
register, and the next clock holds the carry-propagate add, the rounding shift
and the saturation.

Every Pass 2 lane registers its own copy of ``TAG_MODEL`` and ``TAG_BANK``
and selects its own bank terms. A single register would drive the row
multiplexers of all 48 trees and the bank multiplexers of all lanes.

Every sum is as wide as its bound needs and no wider. A tree holds the sum of
the tap magnitudes times ``2^17`` plus the rounding half. The aGSI sum of
section 4.4 of the Datapath and Unit Contract takes every tap of
``LPF_Q[1..51]`` at most once, on a difference ``Rg - X`` below ``2^18`` in
magnitude, and adds ``Rg * 2^20`` and the rounding half, which needs 42 bits.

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
   * - 5
     - c
     - Pass 1 window select (block ``c + 4`` at the input)
   * - 6
     - c
     - Pass 1 carry-save tree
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
     - 400 digit rows of 18 bits, 42-bit sum
   * - Pass 1 window selects
     - 3
     - 118 samples, 4, 4 and 1 shift levels
   * - aGSI multipliers
     - 36
     - 21 by 19 bits (tap by ``Rg - X``), 21 by 18 bits (tap by ``Rg`` or
       ``X``)
   * - Pass 2 trees
     - 48
     - 128 digit rows of 18 bits, of which 12, 13 and 16 for ``C_1``,
       ``C_2`` and ``C_3`` are shared by both tables, 41, 40 and 41-bit sum
   * - Pass 2 multipliers
     - 64
     - 20 by 18, 20 by 20, 17 by 20 and 14 by 20 bits
   * - aGSI sums
     - 3
     - up to 13 products and ``Rg``, 42-bit sum
   * - History and pipeline registers
     - about 29,000
     - flip-flops, 28,872 in the netlist of ``make synth-stage-netlist`` at
       ``19f82e7``

7. Verification
===============

The unit testbench ``dv/unit/mk_gsi_stage`` drives random blocks into the full
stage and into a reduced configuration (four lanes,
half-lengths 12 and 4), both with ``STAGE`` = 3. It compares every output
sample and tag bit with a stream that ``gen.py`` computes from the
specification equations, with the tables cut to the same half-lengths. The
stimulus covers Msigma changes between 7 and 63, both forms and both models,
bank changes, iteration counts 0 to 7, valid gaps, saturation of ``Rg``, ``R``,
``V_l`` and ``x'``, and a reset of one or three clocks in mid-stream. Three
sets aim at the edges of the Pass 1 window, which is taken one clock ahead of
its own entry. ``reset_edges`` gives 111 resets of 1 to 9 clocks in traffic,
each followed by a reserved block on a lane that steps through all sixteen.
``gap_edges`` starts valid gaps of 1 to 3 blocks at every offset from -5 to +5
around a block reserved on lanes 0 to 2 and 13 to 15, and ``slot_sweep`` puts
every lane at every slot in both forms and both models, with the newest, the
next and the oldest block of the window invalid in turn. The
bound checker ``dv/sva/mk_gsi_stage_sva.sv`` checks latency and tag
pass-through, pass-through of inactive blocks and zero output of invalid
blocks.

8. Synthesis Results
====================

The stage is synthesized by the synthesis step of the stock OpenROAD flow for
ASAP7 with RVT cells. OpenSTA then times the netlist with ``syn/sta.tcl`` at
the slow corner (WC) against the 1875 ps clock of ``syn/constraint.sdc``.
Paths from ``rst_n`` are not timed before placement. The reduced configuration
is the one of the unit testbench (``LANE_COUNT`` 4, ``LPF_HALF_LENGTH`` 12 and
``VDF_HALF_LENGTH`` 4).

8.1 Runs
--------

The reduced runs used the flow command below, with the options given in the
table, and each netlist was timed as the ``run_sta`` helper of the Makefile
does.

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/stage/config.mk \
     WORK_HOME=$PWD/build/syn/pnr synth

The full stage is run by ``make synth-stage``. The flow reads it with
``syn/stage/hierarchy.tcl``, which keeps one Pass 1 slot, one Pass 2 lane and
the aGSI unit as modules and flattens everything below them. No port of these
modules carries a constant, and the constant rows of every carry-save tree
fold inside them. The front end elaborates each instance as a module of its
own, so the script merges kept modules that are equal up to the names of
internal objects. The sixteen Pass 2 lanes then share one module, and each of
the five distinct modules is mapped once with the ABC area script
(``ABC_AREA=1``). The target writes the stage timing to
``build/syn/stage/setup_WC.txt`` and the timing of each kept module, from
``syn/stage/module_sta.tcl``, to ``build/syn/stage_modules.txt``.

Every run was made from a copy of the repository on the shared 8-core machine.
The run time is that of the synthesis step, and timing the reduced stage takes
less than 30 s more. The reduced runs and the first two full runs were made on
the stage RTL before the lane copies of the tag selects, the shared digit rows
and the narrower aGSI sum of section 3, and they have not been repeated. The
results are listed below.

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
     - flow command above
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
   * - full, earlier RTL
     - flat, ABC speed script (flow default)
     - not measured
     - not measured
     - ``make synth-stage`` of that time without its two options
     - did not finish, stopped after more than an hour in ABC mapping of
       1.51 million generic gates
   * - full, earlier RTL
     - by module, ABC area script
     - 2,674,146
     - -2034.5 ps
     - ``make synth-stage`` of that time (``SYNTH_HIERARCHICAL=1
       ABC_AREA=1``)
     - 68 min 16 s
   * - full
     - kept boundaries, ABC area script
     - 1,990,358
     - +59.4 ps
     - ``make synth-stage``
     - 42 min 41 s, then 5 min 22 s of timing

The last full run is of the RTL before the register stage on the Pass 1
window select and met the 1875 ps clock with no failing endpoint. The netlist
of the present RTL (1,911,275 cells, +258.0 ps) is given in the Merak-TIADC
Build and Check Flow, section 6.6. Mapping module by module doubles the cell count of
the reduced stage, because the constant rows of a carry-save tree cannot be
folded into ``mk_gsi_csa`` when that module is mapped on its own, which is why
that mapping is no longer used.

8.2 Full Stage
--------------

The table below is of the full run of section 8.1, before the register stage
on the Pass 1 window select. The cell counts are taken from the flow's
``synth_stat.txt``, and the timing of each kept module from
``build/syn/stage_modules.txt``. Each module was mapped once, so the count of
a Pass 2 lane is repeated sixteen times in the total. The table gives the
cells and the slack of the register endpoints inside each module, and the
peak memory of ``yosys-abc`` while it mapped the module (of ``yosys`` for the
stage module itself).

.. list-table:: Full stage by module, 1875 ps, slow corner
   :header-rows: 1

   * - Module
     - Instances
     - Cells each
     - Cells in total
     - Worst slack
     - Worst path
     - ABC time
     - ABC memory
   * - ``mk_gsi_pass2`` (lane)
     - 16
     - 94,491
     - 1,511,856
     - +255.6 ps
     - ``TAG_VALID`` of history entry 10 (``Xr`` mask) to the ``C_2``
       tree of lane 4
     - 3 min 25 s
     - 2.20 GB
   * - ``mk_gsi_pass1``, slot 0
     - 1
     - 102,029
     - 102,029
     - +59.4 ps
     - ``TAG_VALID`` of history entry 5 (window mask) to the tree
     - 3 min 54 s
     - 2.23 GB
   * - ``mk_gsi_pass1``, slot 1
     - 1
     - 102,119
     - 102,119
     - +70.7 ps
     - ``TAG_VALID`` of history entry 3 (window mask) to the tree
     - 12 min 31 s
     - 2.47 GB
   * - ``mk_gsi_pass1``, slot 2
     - 1
     - 75,793
     - 75,793
     - +111.5 ps
     - ``TAG_VALID`` of history entry 6 (window mask) to the tree
     - 3 min 26 s
     - 2.02 GB
   * - ``mk_gsi_agsi``
     - 1
     - 178,507
     - 178,507
     - +747.4 ps
     - ``Rg - X`` history to an aGSI product
     - 5 min 9 s
     - 2.00 GB
   * - ``mk_gsi_stage`` without the kept modules
     - 1
     - 20,054
     - 20,054
     - +441.1 ps
     - ``s_x_tag`` to the slot history, +1187.2 ps to the outputs
     - about 1 min with the end of the script
     - 1.32 GB
   * - Total
     - 
     - 
     - 1,990,358
     - +59.4 ps
     - 
     - 42 min 41 s, the whole synthesis step
     - 2.48 GB

The mapping times are read from the flow log at 15 s intervals. Slot 1 was
mapped while the shared machine had run out of free memory, so its time is not
comparable with that of slot 0. Reading and merging the modules took
4 min 6 s, generic synthesis before the first ABC call about 7 min, and
writing the database 2 min 8 s. The peak memory was 0.97 GB for reading,
2.48 GB for synthesis (``yosys-abc`` while it mapped slot 1), 4.4 GB for
writing the database and 6.1 GB for timing.

The worst path of the stage ends in the carry register of the Pass 1 tree of
slot 0 (clock 6). It starts at the ``TAG_VALID`` bit of history entry 5, which
masks one block of the Pass 1 window, passes three buffers and the mask gate,
and spends the remaining 1.5 ns in the window select and the carry-save tree.
The Pass 2 trees keep at least 255.6 ps. The netlist area is 213,881 um2, of
which the sixteen Pass 2 lanes take 159,956 um2.

The cell count is far above the planned 130,000 cells. The 48 Pass 2 trees
alone hold 6,144 digit rows of 18 bits, and the ABC area script maps the trees
and multipliers to simple cells without the library's full-adder cell.
``NAND2``, ``INV``, ``XOR2``, ``AOI21``, ``OAI21``, ``NOR2`` and ``MAJ``
make up 78,396 of the 94,491 cells of a Pass 2 lane.
