=====================================
Merak-TIADC Build and Check Flow
=====================================

1. Overview
===========

Every build, check and implementation step is a target of the top-level
Makefile and runs from the repository root. Products go under ``build/``,
which is never committed. Python code runs in a virtual environment at
``build/venv`` that ``make venv`` creates with pinned NumPy, SciPy and pytest,
so a clean machine with an empty ``HOME`` needs no other set-up. Yosys runs
with ``TMPDIR=/tmp``.

The flow uses the tools below. A missing tool or file list fails the target
that needs it.

.. list-table:: Tools
   :header-rows: 1

   * - Tool
     - Version
     - Used by
   * - Verilator
     - 5.052
     - lint, test, mutants
   * - slang
     - 11.0
     - lint
   * - Verible
     - head of 2026-06
     - lint, format
   * - Yosys with read_slang
     - 0.69
     - elab, synth-stage, synth
   * - OpenROAD flow scripts, OpenSTA
     - 26Q2, 3.1.0
     - synth-stage, synth, pnr
   * - Python
     - 3.11
     - test, coeffs-check, study, mutants

2. Targets
==========

The table lists every target. ``make ci`` runs lint, test, elab, formal,
mutants and coverage, and it is the command that continuous integration runs.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Checks
     - In CI
   * - ``venv``
     - creates ``build/venv`` once (stamp file ``build/venv/.installed``)
     - yes
   * - ``lint``
     - Verilator ``-Wall`` and slang on each shipped build, Verible lint and
       Verible style check
     - yes
   * - ``format``
     - rewrites the style-checked files with ``verible-verilog-format``
     - no
   * - ``test``
     - coefficient check, model tests, unit testbenches, top-level tests,
       built with coverage points
     - yes
   * - ``elab``
     - latches, undriven and multiply driven nets, combinational loops
     - yes
   * - ``coeffs-check``
     - frequency response of the committed coefficient tables
     - part of test
   * - ``study``
     - convergence study of the double-precision model
     - no
   * - ``synth-stage``
     - synthesis of one full-size ``mk_gsi_stage`` and its slow-corner timing
     - no
   * - ``synth``
     - every unit of ``mk_top`` at full size and the stage, side by side
       under a memory bound, then the top-level glue and the table of
       section 6
     - no
   * - ``synth-unit UNIT=<module>``
     - synthesis of one unit from ``rtl/<module>.f``, setup at the slow
       corner and hold at the fast corner
     - no
   * - ``synth-unit-sta UNIT=<module>``
     - both corners of an existing unit netlist, without synthesis
     - no
   * - ``synth-stage-sta``
     - setup and kept-module timing of an existing stage netlist
     - no
   * - ``synth-stage-hold``
     - fast-corner hold of the netlist that ``synth-stage`` wrote
     - no
   * - ``synth-glue``
     - ``mk_top.v`` with every unit as a black box, timed against one flop
       per unit port bit
     - no
   * - ``synth-table``
     - collects the unit figures into ``build/syn/synth_table.txt``
     - no
   * - ``pnr``
     - stock layout flow on the reduced stage
     - no
   * - ``mutants-draw``
     - draws one-line RTL faults into the mutant table
     - no
   * - ``mutants``
     - runs each drawn fault against its test, and runs the equivalence
       proof of a row that holds one
     - yes
   * - ``formal``
     - SymbiYosys proofs of ``dv/formal`` (Merak-TIADC Formal Verification)
     - yes
   * - ``coverage``
     - line and branch coverage of ``rtl/`` over every unit and top-level
       test, with the test plan's cover points (Merak-TIADC Code Coverage)
     - yes

3. Lint
=======

The shipped builds are ``rtl/mk_top.f`` (top ``mk_top``) and
``rtl/mk_gsi_stage.f`` (top ``mk_gsi_stage``). A file list holds paths from
the repository root and ``+incdir+rtl``. RAMs sit behind ``mk_ram_1r1w`` on
the ASAP7 ``fakeregfile_64x64`` macro, whose simulation model
``dv/sim_models/fakeregfile_64x64.v`` is listed in ``dv/sim_models/models.f``.
``rtl/mk_top.f`` and the unit lists that hold a RAM read that list with
``-f``, so lint, elab and the testbenches see the model, while synthesis
keeps only the plain source lines of a list and never reads it. Each build is checked by:

* Verilator ``--lint-only -Wall`` with every ``.v`` file read as Verilog-2005
  and the waivers of ``rtl/lint_waivers.vlt``, where every waiver carries its
  reason. Any warning fails.
* slang ``--std 1364-2005 -Wextra -Werror``, so SystemVerilog syntax in RTL and
  implicit width truncation fail.

Six full stages take most of the Verilator time on ``mk_top``, so Verilator
reads ``mk_top`` with a copy of ``mk_gsi_stage`` that holds only the module
header, the includes and the port declarations, with every output tied to
zero. The copy is cut from ``rtl/mk_gsi_stage.v`` at lint time into
``build/lint/stub/`` and waived as a whole, so the port widths that
``mk_top`` connects are checked against the real declarations. The full stage
is linted on its own with its default parameters. Slang reads the whole
design, all six stages included.

Verible lint runs on ``rtl/*.v`` with its default rules, less those that ask
for SystemVerilog forms. The rules turned off are listed with their reasons in
the Makefile. The style check runs ``verible-verilog-format --verify`` on
``rtl/*.v`` and every ``dv/**/*.sv`` file, and ``make format`` rewrites the
same set. No testbench file is excluded at present.

Note that ``verible-verilog-format`` aborts on a port declared in the module
body as ``input wire signed [...]``. The form ``input signed [...]`` is
accepted and means the same in Verilog-2005, so RTL must use it.

Verilator 5.052 applies a waiver for a header file only where the header is
read first, and a lint comment inside the header is lost the same way.
``mk_defs.vh`` is included by many modules, so each module wraps its include
in ``/* verilator lint_off UNUSEDPARAM */`` and
``/* verilator lint_on UNUSEDPARAM */``.

4. Tests
========

``make test`` runs, in order, the coefficient check, the model tests
(``pytest dv/model/tests``), every unit testbench and every top-level test.
``make test T=<names>`` runs a subset. A name is a test name, a glob, or a unit
name, which selects all runs of that unit.

A unit testbench is a folder ``dv/unit/<unit>/`` that contains ``files.f`` and
``tb_<unit>.sv`` with top module ``tb_<unit>``. An optional ``gen.py`` runs
first, with the venv Python and the unit's build folder as its only argument.
An optional ``tests`` file holds one run a line, ``<name> <plusargs...>``.
Without it the unit has one run. The top-level testbench is built from
``dv/tb/files.f`` with top module ``tb_top`` and runs every line of
``dv/tb/tests`` in the same format.

Test names are formed as below.

.. list-table:: Test names
   :header-rows: 1

   * - Test
     - Name
   * - coefficient check
     - ``coeffs``
   * - model tests
     - ``model``
   * - unit without a ``tests`` file
     - ``<unit>``
   * - unit run
     - ``<unit>.<name>``
   * - top-level run
     - ``top.<name>``

Every testbench is built with ``--binary --assert --timing -Wno-fatal
--x-assign unique --x-initial unique -O2 -j 2`` and, in ``make test``,
``--coverage-line --coverage-user``, so ``make coverage`` can take the same
runs (section 4.1). Each run is made from the repository root with ``+verilator+rand+reset+2``, ``+verilator+seed+1`` (``SEED=`` on the
make command line, or the test line's own seed plusarg) and
``+build_dir=<unit build folder>``, which is where ``gen.py`` writes. A run
passes only if the simulator exits 0, its log has a line containing
``TEST PASSED`` and no line contains ``TEST FAILED`` or ``%Error``. A build
error fails every run of its testbench. In ``make test`` a build is stopped
after 2400 s and a run after 900 s, and either then fails.

Known failures are listed in ``dv/known_failures.txt``, one
``<test name> <reason>`` a line. They still run. A listed test that fails is
reported as XFAIL and a listed test that passes as XPASS, and neither fails the
target. Any other failure does. The last line of the output is
``N passed, N failed``, where failed includes the XFAIL runs. Logs are in
``build/ci/test/<unit>/`` and the results of the last run in
``build/ci/test/results.json``.

4.1 Scheduling and Coverage Build
---------------------------------

``scripts/run_tests.py --jobs N`` keeps at most N cores busy, where a build
holds two and a run or a step holds one. ``make test`` sets N to the core
count (``JOBS=`` on the make command line). Builds start with the top-level
testbench, because it is the largest, and the runs of a testbench start as
soon as its build is done, the longest runs of the last results first. Each
result line is printed as its run ends, and the failing lines are repeated
before the summary.

With ``--coverage`` every testbench is built with the coverage flags, and
each run writes ``<run>.dat`` next to its log. The top-level build leaves
coverage off in ``mk_gsi_tap_sum.v`` and ``mk_cos_table.vh`` (Merak-TIADC
Code Coverage, section 2). The counters add no logic that a testbench or a
design reads, and section 10.2 gives the runs that were compared with a
plain build.
``make coverage`` then calls ``scripts/coverage.py --from build/ci/test``,
which takes those runs only if every unit and top-level test ran with
coverage, none failed other than a known failure, and no file under ``rtl/``
or ``dv/`` and no ``scripts/run_tests.py`` is newer than the results.
Otherwise it says why and runs the suite itself in ``build/coverage``.

5. Elaboration
==============

``make elab`` reads the design with ``read_slang``, runs ``hierarchy -check``
and ``proc``, and then fails on a parse or elaboration error, on any latch
cell (``$dlatch``, ``$adlatch``, ``$sr``, ``$dlatchsr``), or on any problem
that ``check -assert`` reports (undriven net, multiply driven net, logic
loop). The design is then flattened and ``check -assert`` runs again, so a
loop through module ports is found too. There is no synthesis.

The six stages of the whole design need about 15 GB after ``proc``, so the
check runs in two parts. ``mk_top`` is read from ``rtl/mk_top.f`` with
``mk_gsi_stage`` as a black box, and one full-size ``mk_gsi_stage`` (stage 1)
is read from ``rtl/mk_gsi_stage.f``. The stage run also deletes every register
and memory and fails if any input still reaches an output, so no loop can
pass through the black box. ``make elab ELAB_SPLIT=`` reads the whole design
at once. The register-file macro ``fakeregfile_64x64`` is a black box in both
runs, as it is to synthesis. Logs and the outputs of any latch are in ``build/elab/``.

Note that a Verilog-2005 function is static unless it is declared
``automatic``. A static function called on only some paths of a
combinational block holds its argument, and ``read_slang`` then builds a
latch for it, so such functions must be ``automatic``. A loop variable
declared in the module and used in a combinational block that does not
assign it on every path gives a latch for the same reason.

Note also that the front end evaluates constant functions once for every
parameter set of every instance, and ``read_slang`` does so for the
black-boxed stages as well. A localparam that sums over all earlier taps in
every generate iteration grows with the square of the tap count, and in
``mk_gsi_tap_sum`` it made the ``mk_top`` part of ``make elab`` take 11
minutes. ``mk_gsi_tap_sum`` therefore builds the row count and row base of
every tap once, as packed tables.

6. Synthesis and Timing
=======================

Six full stages and the estimator make several million ASAP7 cells, more than
one flat run fits in 24 GB, so ``make synth`` is hierarchical. Each distinct
unit that ``mk_top`` instantiates is synthesized at full size on its own by
the synthesis step of the stock OpenROAD flow for ASAP7, and the netlist of
each is timed by OpenSTA. The glue of ``mk_top`` is then synthesized with
every unit as a black box, and the table of every unit is written last.
``make synth`` runs all of it unattended and fails when a step fails or a
figure is missing. Flow products stay under ``build/syn/``, and nothing is
copied from the flow into the repository.

6.1 Units
---------

Every run uses ``syn/config.mk`` and ``syn/constraint.sdc``. The config reads
the unit's file list (``rtl/<unit>.f`` from the repository root, where the
flow drops the ``+incdir`` and ``-f`` lines), selects the slang front end, the
slow (WC) and fast (BC) NLDM corners with RVT cells and ``SYNTH_ARGS =
-noabc``, and names the register-file macro ``fakeregfile_64x64`` in
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The flow reads the macro as a
black box, and the timing reads its Liberty view at both corners. The units
are listed below.

.. list-table:: Units of make synth
   :header-rows: 1

   * - Unit
     - File list
     - Run by
   * - ``mk_ingest``, ``mk_ogcorr``, ``mk_calsched``, ``mk_bweq``,
       ``mk_axis_out``, ``mk_regs``, ``mk_pbank``, ``mk_farrow_est``,
       ``mk_nlms``, ``mk_guard``
     - ``rtl/<unit>.f``
     - ``make synth-unit UNIT=<unit>``, flat, ABC speed script
   * - ``mk_gsi_stage`` (stage 1)
     - ``rtl/mk_gsi_stage.f``
     - ``make synth-stage``, which keeps one Pass 1 slot, one Pass 2 lane
       and the aGSI unit as modules (``syn/stage/hierarchy.tcl``) and maps
       them with the ABC area script, then ``make synth-stage-hold``
   * - glue of ``mk_top``
     - ``rtl/mk_top.v`` alone
     - ``make synth-glue``

``make synth-stage`` also writes the timing of each kept module to
``build/syn/stage_modules.txt``. The six stages differ only in the constant
``STAGE`` that is written into the tag, so stage 1 stands for all six.

The steps of ``make synth`` run side by side, at most ``SYNTH_JOBS`` (4) at a
time, and each writes its output to ``build/syn/log/<step>.log`` with its
wall-clock time and peak memory from ``/usr/bin/time``. The stage chain takes
one job and the units share the other three, longest first, so the stage
and the three largest units set the memory bound of the run. The steps and
their sizes are listed below. The sizes are those of earlier single runs.

.. list-table:: Steps of make synth
   :header-rows: 1

   * - Step
     - Waits for
     - Work
     - Earlier run time and peak memory
   * - ``stage``
     - nothing
     - stage netlist
     - 41 min, 2.4 GB
   * - ``stage-sta``
     - ``stage``
     - setup at the slow corner, then each kept module
     - 5 min and 6.1 GB for the setup report, the module report not
       measured
   * - ``stage-hold``
     - ``stage-sta``
     - hold at the fast corner
     - 9 min, 6.2 GB
   * - one step per unit
     - nothing
     - ``make synth-unit UNIT=<unit>``
     - 41 min and 0.9 GB for ``mk_nlms``, under 20 min and 0.6 GB for
       each other unit
   * - ``glue``
     - ``stage`` and every unit
     - ``make synth-glue``
     - 2 min, 0.4 GB
   * - table
     - every step
     - ``make synth-table``
     - seconds

A failed step leaves the others running, and the table is written in any case,
listing what is missing. A step that runs longer than ``SYNTH_STEP_LIMIT`` (4
hours) is stopped with every process it started, and fails. From the earlier
figures the stage chain should take about an hour on a machine of its own, and
the units finish within it. With four jobs the peaks add up to about 8 GB, so
another layout or build can share a 24 GB machine. The stage timing runs are
kept one after the other, because side by side they would double the largest
peak. ``mk_bweq`` has no complete run yet, so its size is not in this budget.

A unit or stage netlist is mapped again only when the digest of its inputs
changes. The digest covers the sources of the file list, every ``rtl/*.vh``,
the config, the clock period line of the SDC, the flow variables of the run
and, for the stage, ``syn/stage/hierarchy.tcl``. The flow's own rule, which
maps again after any newer file time, is not used, so a source or SDC that was
touched but not changed leaves the netlist in place. The digest, the commit,
the number of changed files and the time are kept in ``rtl_state.txt`` next to
the reports, and the digest of a completed netlist in ``netlist_digest.txt``.
A timing report runs again when the netlist, the SDC, the config or its script
is newer than the report. Synthesis takes only the clock period from the SDC,
so after a change of the port budgets the timing runs again on the existing
netlists.

A netlist of an earlier flow has no digest file and is mapped again. With
``SYNTH_STAGE_REUSE=1`` a stage netlist of that kind is taken as found
instead, for example one from an earlier ``make synth-stage`` in the same
build folder, and its ``rtl_state.txt`` and the table say that its sources
were not checked. For a test of the flow itself, ``SYNTH_UNITS`` can list a
few units, and ``SYNTH_STAGE=`` and ``SYNTH_GLUE=`` leave out the stage and
the glue. Such a run gives no figure of the design.

6.2 Constraints
---------------

The SDC sets a 1875 ps clock on ``clk`` and separate minimum and maximum delays
on every port. Inputs and outputs get a maximum of 30 % and a minimum of 5 % of
the period. A unit input that leaves a register in its driving unit gets a
maximum of 10 % instead, which is the budget for the clock-to-Q delay and the
wire between the units. Those inputs are listed by name in the SDC, grouped
by the unit that drives them, and each was checked against the assignment of
its net in the driving unit's RTL. The period is set by a ``set clk_period`` line, because the flow
takes the delay target of ABC from that line.

6.3 Timing
----------

``syn/sta.tcl`` reads the Liberty files of one corner, the netlist and the
SDC, and writes a report with the cell count, worst slack, total negative
slack, failing endpoints, the worst path and the five worst endpoint groups.
Every netlist is timed twice: setup at the slow corner (``setup_WC.txt``) and
hold at the fast corner (``hold_BC.txt``). The clock is ideal and the nets have
no wire load before placement, so hold is checked against the flop and macro
figures only. The reset has no buffer tree before placement either, so paths
from ``rst_n`` are not timed.

The glue is timed by reading ``build/syn/glue/boundary.v``, which
``syn/boundary.py`` writes from the port declarations of every unit netlist: a
DFFHQNx1 on each input bit and one driving each output bit, clocked by the
unit's ``clk``. The glue paths therefore run from register to register, and
the top-level ports keep the delays of the SDC. The glue cell count leaves
the boundary flops out.

A black box in a netlist would hide every path through it, so
``syn/sta.tcl`` stops when an instance has neither a library cell nor a
module.

``make synth-table`` writes ``build/syn/synth_table.txt``, one line per unit
with the cells, the area, both slacks and failing endpoint counts, the run
time and peak memory of the synthesis steps (from the flow logs), the time
and peak memory of the timing runs (from ``/usr/bin/time``), the RTL state
and the worst setup path. The cell count is that of OpenSTA and the area
that of the flow's ``synth_stat`` report, with the register-file macros at
the area of their Liberty view. Under ``make synth`` the table also lists the
wall-clock time and peak memory of every step. The same rows are written as
a reStructuredText list-table (``synth_table.rst``) for section 6.5 and as a
Markdown table (``synth_table.md``) for the README. A missing unit, report,
log or field fails the target, and the unit is listed with the reason.

6.4 What Is Not Timed
---------------------

A path that crosses a unit boundary is never timed as a whole. Each side is
timed against its budget instead, a register output of the driving unit
against 10 % of the period and any other unit output against the 30 % output
delay. Stages 2 to 6 are not synthesized, because they differ from stage 1
only in a constant. Clock tree, wire load and placement effects and the paths
from ``rst_n`` are left to the layout flow, and the register-file macros are
timed only through their Liberty views.

6.5 Results
-----------

The figures below come from ``make synth-unit`` for each unit, from
``make synth-stage`` on a copy of the tree for the stage, followed by
``make synth-stage-hold``, and from ``make synth-glue``, on an 8-core machine
shared with other builds. The RTL column gives
the time (UTC) at which the sources of that run were taken from the working
tree, and the flow also writes their digest. Time and memory are those of the
synthesis steps from the flow logs.

.. list-table:: Synthesis and timing per unit, clock 1875 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Setup slack, WC
     - Hold slack, BC
     - Synthesis time and peak memory
     - RTL taken
   * - ``mk_ingest``
     - 4,692
     - +1162.1 ps
     - +36.7 ps
     - 0 min 23 s, 0.2 GB
     - 18:03
   * - ``mk_ogcorr``
     - 29,157
     - +333.8 ps
     - +48.3 ps
     - 5 min 0 s, 0.2 GB
     - 17:53
   * - ``mk_calsched``
     - 9,809
     - +205.0 ps
     - +1.4 ps
     - 2 min 7 s, 0.2 GB
     - 18:05
   * - ``mk_bweq``
     - not finished
     -
     -
     -
     -
   * - ``mk_axis_out``
     - 3,025
     - +366.2 ps
     - +10.7 ps
     - 0 min 23 s, 0.2 GB
     - 18:05
   * - ``mk_regs``
     - 28,042
     - +126.5 ps
     - +52.8 ps
     - 16 min 15 s, 0.3 GB
     - 18:46
   * - ``mk_pbank``
     - 67,416
     - +58.5 ps
     - +36.7 ps
     - 5 min 16 s, 0.3 GB
     - 18:11
   * - ``mk_farrow_est``
     - 123,955
     - +2.5 ps
     - +36.7 ps
     - 18 min 36 s, 0.6 GB
     - 17:23
   * - ``mk_nlms``
     - 231,303
     - -229.4 ps (461 failing)
     - +36.7 ps
     - 40 min 44 s, 0.9 GB
     - 18:46
   * - ``mk_guard``
     - 64,237
     - +102.6 ps
     - +36.7 ps
     - 18 min 59 s, 0.5 GB
     - 17:33
   * - ``mk_gsi_stage``
     - 1,990,358
     - +59.4 ps
     - +36.7 ps
     - 40 min 33 s, 2.4 GB
     - 16:28
   * - glue of ``mk_top``
     - 109
     - +1253.1 ps
     - +21.7 ps
     - 0 min 11 s, 0.4 GB
     - 18:25


The notes below go with the table.

* ``mk_nlms`` misses 1875 ps at the slow corner. The worst paths run from
  ``fe_slot_u`` (a register output, 10 % budget) into the first products of
  the normalization in ``u_norm``. An earlier run on a rebalanced
  normalization, which was not kept, reached -548.8 ps at 897 endpoints.
* ``mk_regs`` failed by 65.7 ps at one endpoint, the path from
  ``s_apb_paddr`` through the address decode to ``s_apb_pslverr``, which was
  combinational and got the 30 % input and 30 % output delays of the SDC.
  ``s_apb_pslverr`` now leaves a register loaded from the setup-phase
  decode, and the row gives the run on that RTL. Its worst path is now
  ``s_apb_paddr`` to ``s_apb_prdata``.
* ``mk_calsched`` has 1.4 ps of hold slack at the write address of a
  register-file macro, whose Liberty view asks for 50 ps of hold on every
  input. The layout flow must repair hold at that pin.
* The stage figures are from a copy taken at 16:28, before a change of
  ``mk_coeffs.vh``, and from the SDC of that copy, in which the stage data
  inputs still had the 30 % budget. The setup report ran 5 min 22 s at
  6.1 GB, the hold report 8 min 40 s at 6.2 GB.
* ``mk_bweq`` has no figures. One run was stopped by the kernel for lack of
  memory at 2.8 GB while other builds filled the machine, and two were
  stopped while still in ABC mapping, after 26 and 52 minutes of processor
  time.
* The glue was timed with the ports of ``mk_bweq``, ``mk_farrow_est`` and
  ``mk_nlms`` read from their RTL by Yosys, because their netlists were not
  ready at that time. The ports are the same as those of a netlist.

7. Layout
=========

One full ``mk_gsi_stage`` needs more memory than a 24 GB machine has, so
``make pnr`` runs the stock flow to the end on a reduced stage of the same RTL.
``syn/stage/config.mk`` includes the common config and sets the reduced
parameters in ``VERILOG_TOP_PARAMS``. Results are under ``build/syn/pnr/``.

8. Mutation Testing
===================

``make mutants-draw`` runs ``scripts/draw_mutants.py``, which draws RTL lines
from ``rtl/mk_*.v`` with ``shuf`` and a random source built from a fixed seed,
half from control logic (conditions, and assignments to state, valid, counter,
enable and similar signals or holding a comparison) and half from the datapath.
Each line gets one fault from ``dv/mutants/operators.txt``. The rows go to
``dv/mutants/mutants.tsv`` with the columns below. The first draw takes 30
lines. A later draw needs ``--add N`` and only appends rows.

.. list-table:: Mutant table columns
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - row name, ``M01`` upward
   * - ``file``, ``line``
     - RTL line of the fault
   * - ``class``
     - ``control`` or ``datapath``
   * - ``operator``
     - fault operator
   * - ``old``, ``new``
     - line text without its indentation, before and after
   * - ``unit``
     - module of the file
   * - ``test``
     - test name that must catch the fault
   * - ``waiver``
     - reason a survivor is accepted, empty otherwise

``make mutants`` runs ``scripts/run_mutants.py``. It first runs every named
test on a clean copy of the tree, in one call of the test runner that uses
every core, then applies each row to its own copy in ``build/mutants/<id>/``
and runs its test there. Rows run side by side, one for every two cores, and
the rows whose waiver names an equivalence proof start first, because the
proof is the longest step. Only a failing test run,
including its cycle watchdog, is a kill. A build error, a line that no longer
holds the old text, an empty test column, a test that fails on the clean tree
and a wall-clock time-out are reported and fail the target, and so do any
survivor without a waiver, more than two waived survivors and an equivalence
proof that does not pass. The
table of results is ``build/mutants/report.txt``.

9. Continuous Integration
=========================

``.ci/run`` checks that the tools are on the path, installs ``python3-venv``
only when the Python lacks it, prints the tool versions, runs ``make venv``
and then ``make -k ci``. The ``ci`` target runs lint, test, elab, formal and
mutants side by side with ``make -k -O``, as many at once as half the cores
(at least one, at most five), and then coverage, which takes the runs of
test. Every check runs even when another fails, and the output of each
target is printed in one piece when it ends. ``.ci/run`` repeats the test
summary as its last line. The synthesis, layout and study targets are not
run in CI.

10. Run Times
=============

10.1 Earlier Flow
-----------------

The times below were measured before the checks ran side by side, on an
8-core machine shared with other jobs, so they are upper bounds. They are
kept as the reference for section 10.2.

.. list-table:: Run times of the earlier flow
   :header-rows: 1

   * - Target
     - Time
     - Conditions
   * - ``make venv``
     - 19 s
     - empty build folder
   * - ``make lint``
     - 2 min 54 s
     - Verilator on the whole ``mk_top`` takes 2 min 40 s of it
   * - ``make test T='coeffs model mk_*'``
     - 5 min 41 s
     - nine unit testbenches, builds included, no top-level test
   * - ``make elab``
     - 15 s and 28 s
     - ``mk_top`` with the stage as a black box (2.0 GB), then one stage
       (2.4 GB)
   * - ``make elab ELAB_SPLIT=``
     - not finished
     - stopped for lack of memory at 9 GB after 2 min 39 s
   * - ``make pnr``, synthesis step
     - 10 min 27 s
     - reduced stage, 104,632 cells
   * - ``.ci/run`` (``make venv ci``)
     - 40 min
     - fresh clone, empty ``HOME``, 8 cores, one check after the other:
       lint, test (top-level build 7 min), elab, formal (3 min), mutants
       (12 min, the M02 equivalence proof 8 min of it) and coverage
       (10 min, its own top-level build 9 min)

10.2 Present Flow
-----------------

The parts below were measured one at a time on the same 8-core machine while
other engineers built and synthesized on it, with a load average of 15 to
33, so the wall-clock times are far above those of a machine of its own. The
processor time (user and system, children included, from ``/usr/bin/time``)
depends much less on the load and is the figure to add up for a machine with
fewer cores.

.. list-table:: Run times of the present flow
   :header-rows: 1

   * - Part
     - Wall clock
     - Processor time
     - Conditions
   * - ``make lint-verilator-top``
     - 10 s
     - 4.0 s
     - ``mk_top`` with the port-only stage, 63 MB
   * - Verilator on the whole ``mk_top`` (the earlier form)
     - not finished
     - more than 4 min 45 s
     - stopped at 2.2 GB to free memory for the other engineers
   * - ``make lint-verilator-stage``
     - 35 s
     - 29 s
     - one full stage, 387 MB
   * - ``make lint-slang``
     - 3.0 s
     - 2.6 s
     - ``mk_top`` and one stage
   * - ``make elab``
     - 3 min 52 s
     - 3 min 39 s
     - ``mk_top`` with six black-boxed stages 45 s, then one stage 3 min 7 s,
       3.3 GB at most
   * - ``make lint-verible``, ``make lint-style``
     - 1 s, 2 s
     - 0.3 s, 1.9 s
     -
   * - six unit testbenches, plain build
     - 5 min 30 s
     - 4 min 13 s
     - ``mk_nlms``, ``mk_pbank``, ``mk_calsched``, ``mk_axis_out``,
       ``mk_regs``, ``mk_ingest``, 13 runs, builds included, ``--jobs 2``
   * - the same with ``--coverage``
     - 9 min 8 s
     - 7 min 30 s
     - as above. The earlier flow built and ran these in test and again in
       coverage (11 min 43 s of processor time), the present flow once
   * - ``make synth-glue``
     - 1 min 38 s
     - 5 s for the synthesis
     - glue synthesis 19 s, timing of both corners 1 min 19 s

The runs of the coverage build printed the same log as those of the plain
build, line for line, apart from the command line and the simulator's own
time and memory figures, for all 13 unit runs above. The top-level testbench was not compared in the
two builds, because two top-level builds could not be run in the session.

The whole ``.ci/run`` was not run after these changes, because the machine
was shared with heavy builds for the whole session. The changes cut processor
time in two places: Verilator lint of ``mk_top`` (minutes to seconds) and the
second build and run of every testbench for coverage (the unit figures above
show a third less processor time). The other parts keep their work and gain
only from running side by side. On 8 cores the checks of ``ci`` share the
machine, so the run takes about as long as the longest of test and mutants,
plus the coverage merge. On 2 cores they run one after the other, each on
both cores.
