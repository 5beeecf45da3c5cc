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
     - lint, test, mutants, coverage, gate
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
   * - Icarus Verilog
     - 13.0
     - gate-reset, gate-reset-break
   * - SymbiYosys, Yices
     - 0.68, 2.7.0
     - formal
   * - EQY
     - 3bee46b
     - mutants (equivalence proof of a row that names one)
   * - ccache
     - 4.11.2
     - test, mutants, gate, when it is on the path (section 9.1)

2. Targets
==========

The table lists the targets of the flow. ``make ci`` runs lint, test, elab,
formal, mutants and coverage, and it is the command that continuous
integration runs. The parts of lint (``lint-verilator``,
``lint-verilator-top``, ``lint-verilator-stage``, ``lint-slang``,
``lint-verible`` and ``lint-style``) can be run alone, and ``make clean``
removes the synthesis, layout, lint, elaboration, test, mutant, formal and
coverage folders under ``build/``.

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
   * - ``synth-stage-netlist``
     - the stage netlist of ``synth-stage``, without timing
     - no
   * - ``synth``
     - every unit of ``mk_top`` and the stage at full size, at most four steps
       at a time, then the top-level glue and the table of section 6.3. It
       fails when a step fails or a figure is missing, never on a negative
       slack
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
     - ``synth-glue-netlist``, then ``synth-glue-sta``
     - no
   * - ``synth-glue-netlist``
     - ``mk_top`` with every unit as a black box that keeps its parameters
     - no
   * - ``synth-glue-sta``
     - timing of the glue netlist against one flop per unit port bit
     - no
   * - ``synth-table``
     - collects the unit figures into ``build/syn/synth_table.txt``
     - no
   * - ``pnr``
     - every run of section 7.1 through the stock layout flow, one at a time,
       then ``pnr-table``. It fails when a run stops or misses a check of
       section 7.3
     - no
   * - ``pnr-unit RUN=<run>``
     - one layout run and its corner report
     - no
   * - ``pnr-table``
     - collects ``build/pnr/pnr_table.txt``
     - no
   * - ``gate``
     - Verilator, unit netlists in ``mk_top``, every beat compared with the
       bit-accurate model
     - no
   * - ``gate-reset``
     - Icarus, each unit netlist started from X, valid inputs rising over
       unknown data, control outputs known after reset
     - no
   * - ``gate-reset-break``
     - runs the reset check on scratch netlists, each with one reset taken
       out, and lists the removals found and missed
     - no
   * - ``mutants-draw``
     - draws one-line RTL faults into the mutant table
     - no
   * - ``mutants``
     - runs each drawn fault against its test, and runs the equivalence
       proof of a row that holds one
     - yes
   * - ``formal``
     - SymbiYosys proofs of ``dv/formal`` (Merak-TIADC Formal Proofs)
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

Every testbench is built with ``--assert --timing -Wno-fatal --x-assign
unique --x-initial unique -O2 -j 2``, in two steps as in section 9.1, and, in
``make test``,
``--coverage-line --coverage-user``, so ``make coverage`` can take the same
runs (section 4.1). Each run is made from the repository root with ``+verilator+rand+reset+2``, ``+verilator+seed+1`` (``SEED=`` on the
make command line, or the test line's own seed plusarg) and
``+build_dir=<unit build folder>``, which is where ``gen.py`` writes. A run
passes only if the simulator exits 0, its log has a line containing
``TEST PASSED`` and no line contains ``TEST FAILED`` or ``%Error``. A
top-level run that passes is then compared with the bit-accurate model by
``dv/tb/check.py`` and fails unless it prints ``TEST PASSED``. A build error
fails every run of its testbench. In ``make test`` a build is stopped after
3600 s, a run after 900 s and ``check.py`` after 1800 s, and each then fails.

When the testbench misses a figure of the requirements it prints a line that
begins with ``TARGET MISSED``, counts the miss as an error and notes it in
``meta.txt`` as a ``missed`` line. The mean-square parameter error of
``top.target2_convergence`` and of the ``top.est_*`` convergence runs is
measured this way. A top-level run that fails with such a line is also
compared by ``check.py``, provided the simulator exited 0 and no line contains
``%Error``. Any other failing run is not compared. ``check.py`` reports the two
kinds of failure apart, as the table below gives.

.. list-table:: Results of dv/tb/check.py
   :header-rows: 1

   * - Exit
     - Output
     - Run
   * - 0
     - ``TEST PASSED``
     - equals the model in every record, and every figure is met
   * - 3
     - ``TARGET MISSED <reasons>``, then ``TEST FAILED <reasons>``
     - equals the model in every record, and fails only on target figures
   * - 1
     - ``TEST FAILED <reasons>``
     - any other failure, for example a record that differs from the model, a
       testbench error that is not a noted miss, a missing or unreadable
       output file, a missing measurement or a crash of the checker

The target figures of the second row are the SNDR within 1 dB of the
double-precision model (targets 1 and 3), the interleave spur below -80 dBFS
(target 1), the parameter move of at most 1e-3 (target 3) and the mean-square
parameter error below 1e-6 noted by the testbench. A noted miss counts as such
only when every error of the testbench is a noted miss and the figure's own
note in ``meta.txt`` (``target2`` or ``convergence``) is at or above 1e-6. A
run whose error count or notes disagree fails as in the third row.
``scripts/run_tests.py`` takes exit 3 as a missed target only together with
its ``TARGET MISSED`` line and a single ``TEST FAILED`` line, and such a test
fails with the kind ``target`` in ``results.json``.

Known failures are listed in ``dv/known_failures.txt``, one
``<test name> <reason>`` a line. They still run. A listed test is reported as
XFAIL only when it fails with the kind ``target``, so only a top-level run
that equals the model can be a known failure. A listed test that fails in any
other way, by a record that differs from the model, another error, a crash, a
timeout, a missing output or a build error, is reported as FAIL and fails the
target, as does every failure of a test that is not listed. A listed test that
passes is reported as XPASS and does not fail the target. The last line of
the output is ``N passed, N failed``, where failed includes the XFAIL runs.
Logs are in ``build/ci/test/<unit>/``, with the output of ``check.py`` in
``<run>.check.log``, and the results of the last run in
``build/ci/test/results.json``, whose ``xfail`` field marks the XFAIL runs.
``dv/model/tests/test_known_failures.py`` checks these rules in ``make test``
on a run folder made by the model, with one output beat changed, with error
counts and notes that disagree, and through ``run_sim`` with a stand-in
simulator that ends normally, crashes or times out.

4.1 Scheduling and Coverage Build
---------------------------------

``scripts/run_tests.py --jobs N`` keeps at most N cores busy, where the C++
compile of a split model holds two and a Verilator step, a one-file compile,
a run or a step holds one. ``make test`` sets N to the core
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
coverage, none failed other than an XFAIL run, and no file under ``rtl/``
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
figure is missing. It does not fail on a negative slack (section 6.3). Flow
products stay under ``build/syn/``, and nothing is copied from the flow into
the repository.

6.1 Units
---------

Every run uses ``syn/config.mk`` and ``syn/constraint.sdc``. The config reads
the sources of the unit's file list (``rtl/<unit>.f`` from the repository
root, without its ``+incdir`` and ``-f`` lines), selects the slang front end,
the slow (WC) and fast (BC) NLDM corners with the platform's RVT cells and
``SYNTH_ARGS = -noabc``, and names the register-file macro
``fakeregfile_64x64`` in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The flow
reads the macro as a black box, and the timing reads its Liberty view at both
corners. The config also clears ``ADDER_MAP_FILE``, so the flow extracts no
full adders and no run maps the library's full-adder cell. The unit runs and
the layout runs raise ``SYNTH_MEMORY_MAX_BITS`` to 40,000, because the flow
counts the quarter-wave cosine table (2048 x 17 bits) as a memory although it
maps it to gates. The units are listed below.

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
     - ``make synth-stage``, which keeps every Pass 1 slot, every Pass 2
       lane and the aGSI unit as a module, flattens the rest and maps with
       the ABC area script (``syn/stage/hierarchy.tcl``), then ``make
       synth-stage-hold``
   * - glue of ``mk_top``
     - ``rtl/mk_top.f``, every unit a black box
     - ``make synth-glue``

Kept modules with the same body are merged, so the three Pass 1 slots
(their windows start at lanes 0, 7 and 14), one Pass 2 lane and the aGSI unit
are mapped once each. ``make synth-stage`` also writes the slow-corner timing
of each kept module to ``build/syn/stage_modules.txt``. The six stages differ
only in the constant ``STAGE``, which each stage compares with the iteration
count in a block's tag to decide whether it corrects the block or passes it
through, so stage 1 stands for all six apart from that compare.

The glue is mapped from the whole file list of ``mk_top`` with every unit
named as a black box. The slang front end then reads each unit source for
its ports and parameters but does not elaborate its body. It also puts every
localparam of the unit, those of ``rtl/mk_defs.vh`` included, on the
instance. ``syn/glue/parameters.tcl`` removes every instance parameter that
the unit does not declare in its module header. Each ``mk_gsi_stage``
instance of the glue netlist therefore carries its ``STAGE`` (with
``LANE_COUNT``, ``LPF_HALF_LENGTH`` and ``VDF_HALF_LENGTH`` at their
defaults), and a simulator accepts the netlist. ``make synth-glue-netlist``
needs no unit netlist and takes under a minute (section 6.6).

The steps of ``make synth`` run side by side, at most ``SYNTH_JOBS`` (4) at a
time, and each writes its output to ``build/syn/log/<step>.log`` with its
wall-clock time and peak memory from ``/usr/bin/time``. The steps of the
stage chain wait for each other, so the chain holds one job at a time, and
the units share the other three in the order of ``TOP_UNITS`` (``mk_nlms``,
``mk_farrow_est``, ``mk_guard``, ``mk_regs``, ``mk_bweq``, ``mk_pbank``,
``mk_ogcorr``, ``mk_calsched``, ``mk_ingest``, ``mk_axis_out``). The job
count is the only bound on memory. The steps and their sizes are listed
below. The sizes are those of earlier single runs.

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
figures the stage chain takes about an hour on a machine of its own.
``mk_bweq`` took 69 min and 0.9 GB in the run of section 6.5 and is fifth in
the order above, so it can end after the stage chain. With four jobs the
peaks add up to about 8 GB, so another layout or build can share a 24 GB
machine. The stage timing runs are kept one after the other, because side by
side they would double the largest peak.

A unit or stage netlist is mapped again only when the digest of its inputs
changes. The digest covers the sources of the file list, every ``rtl/*.vh``,
the config, the clock period line of the SDC, the flow variables of the run
and, for the stage, ``syn/stage/hierarchy.tcl``. The glue digest covers every
source of ``rtl/mk_top.f`` and ``syn/glue/parameters.tcl`` as well, because the
glue netlist takes the ports and parameters of the units. The flow's own rule, which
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
its net in the driving unit's RTL. The tags to which ``mk_guard`` adds its
flags through one OR gate also take 10 %. ``cfg_mu`` keeps 30 % in every
unit, because ``mk_guard`` shifts it by the step backoff before
``mk_farrow_est`` reads it. The period is set by a ``set clk_period`` line,
because the flow takes the delay target of ABC from that line. The SDC sets
no driving cell, input transition or load on any port.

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
the boundary flops out. The OpenSTA netlist reader does not accept parameter
values on an instance, so ``syn/boundary.py`` also writes
``build/syn/glue/mk_top_sta.v``, a copy of the glue netlist without them, and
the timing reads that copy. ``make synth-glue-sta`` needs every unit netlist
and the stage netlist.

A black box in a netlist would hide every path through it, so
``syn/sta.tcl`` stops when an instance has neither a library cell nor a
module.

A negative slack fails no target. ``make synth``, ``make synth-unit`` and
``make synth-stage`` write the worst slack and the failing endpoint count of
each check into the report and the table, and a unit meets timing only where
the table shows no failing endpoint. The kept modules of the stage are timed
for setup at the slow corner only, and their report
(``build/syn/stage_modules.txt``) is not part of the table.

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

The timing of ``make synth`` leaves out the following.

* A path that crosses a unit boundary is never timed as a whole. Every unit
  output is timed against the output delay of 30 % of the period, and every
  unit input against the input delay of 30 %, or of 10 % where the driving
  unit sends it from a register. A path that is combinational on both sides
  of a boundary gets 70 % of the period on each side, so the two budgets do
  not bound it. Only an input of 10 % is bounded, and only as long as the
  clock-to-Q delay and the wire fit in that 10 %.
* Setup is checked at the slow corner and hold at the fast corner. Setup at
  the fast corner and hold at the slow corner are not checked.
* Stages 2 to 6 are not synthesized, because they differ from stage 1 only
  in a constant.
* Clock tree, wire load and placement effects and the paths from ``rst_n``
  are not timed. The layout runs of section 7 time them for the modules that
  they cover, and the rest of the design has no such timing (section 7.5).
* The ports have no driving cell or load.
* The register-file macros are timed only through their Liberty view, which
  is one typical view (25 C, 0.7 V) read at both corners, so the macro's own
  delays and setup and hold figures are the same at the slow and the fast
  corner.

6.5 Results
-----------

The figures below come from one ``make synth`` on a clone at commit
``aa03c9c``, on an 8-core machine shared with layout runs and top-level
builds at a load average of 15 to 25. The build folder was seeded with that
of an earlier full run at commit ``2906cc5`` (1 h 31 min on a fresh clone),
so the netlists whose sources had not changed since, by digest, were reused,
and ``mk_nlms``, ``mk_farrow_est``, ``mk_ingest`` and ``mk_axis_out`` were
synthesized again. Every unit and the stage were timed again at both
corners, because the timing steps go by file times and the clone's files were
newer than the reports. The run took 1 h 2 min of wall clock with a peak of
6.2 GB in one process (the stage timing). The RTL column gives the time
(UTC) at which each netlist's step took its sources. The reused netlists took
theirs between 23:34 and 01:04 of the earlier run, from commit ``2906cc5``,
and the flow also writes the digest of every netlist's sources. Synthesis time and memory are those of the
flow's synthesis steps, and timing time and memory those of every OpenSTA run
of the unit.

.. list-table:: Synthesis and timing per unit, clock 1875 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup slack, WC
     - Hold slack, BC
     - Synthesis time and peak memory
     - Timing time and peak memory
     - RTL taken (UTC)
   * - ``mk_nlms``
     - 291,874
     - 36,282
     - +155.0 ps
     - +36.7 ps
     - 59 min 14 s, 1.0 GB
     - 1 min 26 s, 1.1 GB
     - 04:24
   * - ``mk_farrow_est``
     - 123,955
     - 14,742
     - +2.5 ps
     - +36.7 ps
     - 30 min 34 s, 0.6 GB
     - 1 min 0 s, 0.5 GB
     - 04:24
   * - ``mk_guard``
     - 63,652
     - 9,005
     - +35.8 ps
     - +36.7 ps
     - 10 min 10 s, 0.5 GB
     - 1 min 53 s, 0.4 GB
     - 23:34
   * - ``mk_regs``
     - 28,042
     - 3,037
     - +126.5 ps
     - +52.8 ps
     - 7 min 6 s, 0.2 GB
     - 3 min 25 s, 0.2 GB
     - 23:45
   * - ``mk_bweq``
     - 178,543
     - 23,018
     - +574.9 ps
     - +36.7 ps
     - 69 min 17 s, 0.9 GB
     - 3 min 51 s, 0.7 GB
     - 23:53
   * - ``mk_pbank``
     - 67,416
     - 9,217
     - +58.5 ps
     - +36.7 ps
     - 13 min 7 s, 0.3 GB
     - 2 min 16 s, 0.4 GB
     - 23:55
   * - ``mk_ogcorr``
     - 29,157
     - 3,501
     - +333.8 ps
     - +48.3 ps
     - 15 min 3 s, 0.2 GB
     - 0 min 50 s, 0.2 GB
     - 00:03
   * - ``mk_calsched``
     - 9,809
     - 1,594
     - +205.0 ps
     - +1.4 ps
     - 6 min 25 s, 0.2 GB
     - 0 min 25 s, 0.2 GB
     - 00:11
   * - ``mk_ingest``
     - 4,673
     - 785
     - +1162.1 ps
     - +36.7 ps
     - 0 min 22 s, 0.2 GB
     - 0 min 23 s, 0.1 GB
     - 04:31
   * - ``mk_axis_out``
     - 2,949
     - 1,638
     - +355.8 ps
     - +10.9 ps
     - 0 min 37 s, 0.2 GB
     - 0 min 24 s, 0.1 GB
     - 04:31
   * - ``mk_gsi_stage``
     - 1,983,885
     - 212,914
     - +59.4 ps
     - +36.7 ps
     - 29 min 14 s, 2.4 GB
     - 22 min 6 s, 5.9 GB
     - 23:34
   * - glue of ``mk_top``
     - 0
     - 0
     - +1253.1 ps
     - +21.7 ps
     - 0 min 8 s, 0.4 GB
     - 0 min 25 s, 0.4 GB
     - 01:04

The notes below go with the table.

* Every unit meets 1875 ps at the slow corner and hold at the fast corner.
  The worst paths of ``mk_nlms`` end at the clamped additions of the update
  loop into the parameter registers.
* ``mk_calsched`` has 1.4 ps of hold slack at the write address of a
  register-file macro, whose Liberty view asks for 50 ps of hold on every
  input. The layout repairs it (section 7.4).
* The glue of ``mk_top`` holds instances and wires only, so its cells and
  area are zero and its paths run from the boundary flop of one unit to that
  of another.
* The ``mk_regs`` row is from the RTL before its read data was registered.
  On the present RTL, which selects the read data in the APB setup phase
  (Merak-TIADC Interface Specification, section 6.1) and has the
  ``ref_error`` input, ``make synth-unit UNIT=mk_regs`` gives 29,496 cells
  and 3,111 um2, with +716.5 ps of setup slack at the slow corner and
  +52.0 ps of hold slack at the fast corner. Its worst setup paths run from
  ``s_apb_paddr`` to the staging registers, and the read path from
  ``s_apb_paddr`` to the read-data register has +725.3 ps. Synthesis took
  3 min 40 s and 0.2 GB, and each corner 1 min 48 s and 1 min 33 s at
  0.3 GB, on the shared machine.
* The ``mk_guard`` row is from the RTL before the reference configuration
  error and the single-sum divergence decision of the watchdog. On the
  present RTL, ``make synth-unit UNIT=mk_guard`` gives 65,271 cells and
  9,202 um2, with +92.2 ps of setup slack at the slow corner and +36.7 ps of
  hold slack at the fast corner. Its worst setup paths run from
  ``nl_test_error`` to the outlier run counters of ``mk_guard_resid``.
  Synthesis took 9 min 41 s and 0.5 GB, and each corner 23 s and 21 s at
  0.4 GB, on the shared machine.
* The ``mk_calsched``, ``mk_ingest`` and ``mk_axis_out`` rows and the glue
  are from the RTL before the reference configuration error, and
  ``mk_axis_out`` also before its RAM write register. ``make synth-unit
  UNIT=mk_axis_out`` on the present RTL is given in section 7.4. Every unit
  of the present RTL is given in section 6.6, and ``make synth`` as a whole
  has not been run again since commit ``aa03c9c``. The sources
  of ``mk_nlms``, ``mk_farrow_est``, ``mk_bweq``, ``mk_pbank``, ``mk_ogcorr``
  and the stage have not changed since that commit, apart from a constant of
  ``rtl/mk_defs.vh`` that only ``mk_regs`` reads.

6.6 Units of the Present RTL
----------------------------

The table below gives ``make synth-unit UNIT=<unit> NUM_CORES=2`` for every
unit and ``make synth-stage-netlist`` for the stage, each on a clone of commit
``0952f7e`` (RTL as at ``de623b8``), on the machine of section 11.4. These
are the netlists of the gate-level runs of that section, named by the digest
of their sources. The stage was mapped by ``make synth-stage-netlist`` and
the glue by ``make synth-glue-netlist``, both without timing. Both were then
timed by ``make synth-stage-sta``, ``make synth-stage-hold`` and ``make
synth-glue-sta`` on a copy of commit ``d666040``, whose ``rtl/``,
``include/`` and ``syn/`` equal those of ``0952f7e``, after the digest of
every netlist had been checked against its sources as ``make synth`` checks
it, so no netlist was mapped again. The time is the wall clock of the whole
synthesis target.

.. list-table:: Synthesis per unit of the present RTL, clock 1875 ps
   :header-rows: 1

   * - Unit
     - Digest
     - Cells
     - Setup slack, WC
     - Hold slack, BC
     - Time and peak memory
   * - ``mk_nlms``
     - ``b6991e44f0``
     - 291,874
     - +155.0 ps
     - +36.7 ps
     - 27 min, 1.1 GB
   * - ``mk_bweq``
     - ``6e56c4359e``
     - 178,543
     - +574.9 ps
     - +36.7 ps
     - 21 min 29 s, 0.9 GB
   * - ``mk_farrow_est``
     - ``fad4ba7928``
     - 123,955
     - +2.5 ps
     - +36.7 ps
     - 10 min 49 s, 0.6 GB
   * - ``mk_pbank``
     - ``a6847b85a1``
     - 67,416
     - +58.5 ps
     - +36.7 ps
     - 3 min 50 s, 0.4 GB
   * - ``mk_guard``
     - ``b8ac2f26bf``
     - 65,271
     - +92.2 ps
     - +36.7 ps
     - 4 min 38 s, 0.5 GB
   * - ``mk_regs``
     - ``46ca5c70a4``
     - 29,496
     - +716.5 ps
     - +52.0 ps
     - 89 s, 0.3 GB
   * - ``mk_ogcorr``
     - ``fec5e422c4``
     - 29,157
     - +333.8 ps
     - +48.3 ps
     - 165 s, 0.2 GB
   * - ``mk_calsched``
     - ``a717c0f965``
     - 10,000
     - +91.3 ps
     - +1.4 ps
     - 65 s, 0.2 GB
   * - ``mk_axis_out``
     - ``2772090bd9``
     - 5,195
     - +399.4 ps
     - -1.4 ps (294 endpoints)
     - 26 s, 0.2 GB
   * - ``mk_ingest``
     - ``e8b0749680``
     - 4,678
     - +1161.3 ps
     - +36.7 ps
     - 19 s, 0.2 GB
   * - ``mk_gsi_stage``
     - ``c36e7e5343``
     - 1,983,885
     - +59.4 ps
     - +36.7 ps
     - 14 min 5 s, 2.5 GB
   * - glue of ``mk_top``
     - ``859d3184d8``
     - 0
     - +1253.1 ps
     - +21.7 ps
     - 40 s, 2.4 GB

The notes below go with the table.

* ``mk_calsched`` lost setup slack to the reference band check (+205.0 ps
  before it), and its worst path runs from ``cfg_msigma[5]`` to
  ``sched_data_reg[103]``.
* Every hold failure of ``mk_axis_out`` is at a write pin of the
  register-file macros (worst from ``write_beat_reg[293]``), because with
  ideal clocks a flop that drives a macro pin directly is 1 to 2 ps short of
  the 50 ps hold of the macro (section 7.4).
* The stage netlist keeps aGSI (177,410 cells), Pass 1 slots 0, 1 and 2
  (102,029, 102,119 and 75,793), one Pass 2 lane (94,155) and its own module
  (20,054), as in section 6.5.
* The stage has no failing endpoint in either check, and its worst slacks
  equal those of section 6.5. The worst setup path runs from
  ``entry_data.tags[220]`` to ``carry_reg[23]`` of the Pass 1 slot 0 filter,
  and the worst hold slack is that of a flop that drives another flop
  directly, in aGSI and in the stage module alike. ``make
  synth-stage-sta`` took 6 min 21 s, of which the setup report took 3 min
  55 s at 5.8 GB and the module report 2 min 23 s at 4.6 GB, and ``make
  synth-stage-hold`` took 3 min 46 s at 5.9 GB. The two ran one after the
  other on the shared machine.
* The glue has no failing endpoint in either check. Its worst setup path
  runs from a boundary flop of ``mk_calsched`` straight to the output
  ``cal_dac_word[0]``, and its worst hold path from a boundary flop of stage
  1 to one of stage 2. ``make synth-glue-sta`` took 30 s at 0.4 GB.
* ``make synth-table`` on these reports and those of the units passes, with
  no missing figure. Because every digest matches, ``make synth`` in the
  same build folder would map no netlist. It would time the units and the
  glue again and keep the stage reports, which are newer than their inputs.

The kept modules of the stage, timed for setup at the slow corner by ``make
synth-stage-sta``, are listed below. No group has a failing endpoint.

.. list-table:: Setup of the kept stage modules, slow corner, clock 1875 ps
   :header-rows: 1

   * - Endpoint group
     - Endpoints
     - Setup slack, WC
   * - aGSI
     - 2,391
     - +733.1 ps
   * - Pass 1 slot 0
     - 133
     - +59.4 ps
   * - Pass 1 slot 1
     - 133
     - +70.7 ps
   * - Pass 1 slot 2
     - 133
     - +111.5 ps
   * - Pass 2 lanes (all 16)
     - 8,544
     - +260.4 ps
   * - stage module, own registers
     - 11,976
     - +816.1 ps
   * - stage outputs
     - 620
     - +1187.2 ps

7. Layout
=========

``make pnr`` lays out the runs of section 7.1 with the stock OpenROAD flow
for ASAP7, from ``syn/config.mk`` (or the run's own config in ``syn/pnr/``,
which includes it) and ``syn/constraint.sdc`` (or the run's own SDC, section
7.2.1), through synthesis, floorplan,
placement, clock tree, routing, the final report and GDS, and then runs the
checks of section 7.3. The rules are in ``syn/pnr.mk``. The runs go one after
the other to bound the memory, each in its own folder ``build/pnr/<run>/``,
and nothing is copied from the flow into the repository. ``make pnr-unit
RUN=<run>`` runs one of them and ``make pnr-table`` collects the figures of
all of them. ``make pnr`` goes on after a run that fails, and fails at the
end.

Every run synthesizes its RTL again in its own folder, with the ABC speed
script and without the digest of section 6.1, so the netlist that is laid out
is not the netlist of ``make synth``. The kept modules of the stage are
mapped there with the speed script, while ``make synth-stage`` uses the area
script. ``NUM_CORES=<n>`` on
the make command line sets the thread count of the flow. Detailed routing
needs less memory with fewer threads, so a run that shares the machine
should set it.

7.1 Runs
--------

A unit of up to 40,000 cells after synthesis is laid out whole from
``rtl/<unit>.f``. A larger unit is laid out at a reduced size set by its
parameters, with fewer lanes, slots or sub-ADCs but never fewer taps or
narrower data, or as the sub-modules that it contains. Each such run has a
config ``syn/pnr/<run>.mk`` that sets the top module, its file list and its
parameters and includes ``syn/config.mk``, so every run shares one config.
Every run also shares one SDC, except a module run whose ports meet registers
of its own unit (section 7.2.1). The config also names the unit (``PNR_UNIT``), the cells of the whole
unit after ``make synth`` (``PNR_UNIT_CELLS``) and the number of copies of the
module in the unit (``PNR_COPIES``), from which the table gives the share of
the unit that the run covers. The runs are listed below with the cell count of
their synthesis. ``make pnr`` runs every one of them, those above 40,000
cells included, although only the runs of section 7.4 have been made.
``mk_guard`` and ``mk_pbank`` are laid out whole as well, above 40,000 cells,
beside the module runs of their units. ``mk_guard`` uses ``syn/config.mk``
and ``mk_pbank`` has its own config, and both are listed in ``PNR_WHOLE`` of
``syn/pnr.mk``. Their cell counts are those of ``make synth-unit`` on the
present RTL (section 6.6).

.. list-table:: Layout runs
   :header-rows: 1

   * - Run
     - Unit
     - Laid out
     - Cells after synthesis
     - Share of the unit
   * - ``mk_ingest``
     - ``mk_ingest``
     - whole unit
     - 4,673
     - 100 %
   * - ``mk_axis_out``
     - ``mk_axis_out``
     - whole unit, register-file macros, floorplan of its own (section 7.4)
     - 2,949, and 5,195 with the RAM write register
     - 100 %
   * - ``mk_calsched``
     - ``mk_calsched``
     - whole unit, register-file macro
     - 9,809
     - 100 %
   * - ``mk_ogcorr``
     - ``mk_ogcorr``
     - whole unit
     - 29,157
     - 100 %
   * - ``mk_regs``
     - ``mk_regs``
     - whole unit, floorplan of its own (section 7.2)
     - 28,042, and 29,496 with the registered read data
     - 100 %
   * - ``mk_guard``
     - ``mk_guard``
     - whole unit (section 7.5.2)
     - 65,271
     - 100 %
   * - ``mk_pbank``
     - ``mk_pbank``
     - whole unit, floorplan of its own (section 7.5.2)
     - 67,416
     - 100 %
   * - ``mk_guard_resid``
     - ``mk_guard``
     - ``mk_guard_resid``, residual outlier test
     - 5,650
     - 8.9 %
   * - ``mk_pbank_div``
     - ``mk_pbank``
     - ``mk_pbank_div``, commit divider (``NUM_W`` 23, ``QUO_W`` 20, ``SIDE_W`` 62)
     - 6,047
     - 9.0 %
   * - ``mk_cos_lookup``
     - ``mk_farrow_est``
     - ``mk_cos_lookup``, cosine table
     - 8,162
     - 6.6 %
   * - ``mk_gsi_agsi_slot1``
     - ``mk_gsi_stage``
     - ``mk_gsi_agsi`` reduced to one slot (``SLOTS`` 1)
     - 11,549
     - 0.6 % (96,707 cells at three slots)
   * - ``mk_bweq_lane``
     - ``mk_bweq``
     - ``mk_gsi_tap_sum``, the filter of one lane, one of 16
     - 12,372
     - 6.9 % each
   * - ``mk_guard_wdog``
     - ``mk_guard``
     - ``mk_guard_wdog``, divergence watchdog
     - 13,574
     - 21.3 %
   * - ``mk_nlms_loop``
     - ``mk_nlms``
     - ``mk_nlms_loop``, update loop of one slot, one of 3
     - 24,780 (23,008 on the estimator RTL before ``aa03c9c``)
     - 8.5 %
   * - ``mk_nlms_norm``
     - ``mk_nlms``
     - ``mk_nlms_norm``, normalization of one slot with its ``mk_recip``, one of 3
     - 54,252 (39,367 on the estimator RTL before ``aa03c9c``)
     - 18.6 %
   * - ``mk_gsi_pass1_slot2``
     - ``mk_gsi_stage``
     - ``mk_gsi_pass1``, Pass 1 slot 2 of stage 1 (``LOW_LANE`` 14, 104-sample window), one of 3
     - 39,483
     - 2.0 %
   * - ``mk_guard_oob``
     - ``mk_guard``
     - ``mk_guard_oob``, out-of-band monitor
     - 45,109
     - 70.9 %
   * - ``mk_gsi_pass2``
     - ``mk_gsi_stage``
     - ``mk_gsi_pass2``, one Pass 2 lane of stage 1, one of 16
     - 56,153
     - 2.8 % each
   * - ``mk_gsi_pass1``
     - ``mk_gsi_stage``
     - ``mk_gsi_pass1``, Pass 1 slot 0 of stage 1 (118-sample window), one of 3
     - 59,867
     - 3.0 %
   * - ``mk_gsi_agsi``
     - ``mk_gsi_stage``
     - ``mk_gsi_agsi``, aGSI unit of stage 1
     - 96,707
     - 4.9 %

The whole units are counted by ``make synth`` (section 6.5), with the
present counts of ``mk_axis_out`` and ``mk_regs`` from ``make synth-unit``
(sections 7.4 and 6.5), and the modules by the synthesis step of their own
run. The counts of ``mk_ingest`` and ``mk_calsched`` are from their RTL before
the reference configuration error. A unit's share is taken
against its count in section 6.5 (``mk_gsi_stage`` 1,983,885,
``mk_nlms`` 291,874, ``mk_bweq`` 178,543, ``mk_farrow_est`` 123,955,
``mk_pbank`` 67,416, ``mk_guard`` 63,652). A module synthesized alone keeps
logic that the unit shares or folds into constants, so the shares of one unit
need not add up.

The config places the register-file macros (``fakeregfile_64x64``) with a
halo of 2 um (``MACRO_PLACE_HALO``), and ``syn/pnr/mk_axis_out.mk`` with
6 um at 30 % utilization. Every pin of this macro lies on one
vertical edge, with the clock pins at one end, and the macro placer may flip
a macro so that its clock pins sit in the halo at the die edge, far from any
site for a clock buffer. After macro placement, ``syn/pnr/macro_orient.tcl``
(the flow's ``POST_MACRO_PLACE_TCL``) therefore flips each macro within its
own footprint so that its clock pins face the core centre. A channel between
two macros that is narrower than a macro takes the pins of one macro only,
because the detailed router cannot bring out the pins of two macros that face
each other across a 4 um channel. Hold at the macro pins is left to the
repair steps of the flow, which repair hold at both corners.

7.2 Kept and Reduced Modules
----------------------------

``mk_pbank``, ``mk_guard``, ``mk_farrow_est``, ``mk_nlms`` and ``mk_bweq``
use ``LANES`` and ``MAX_RESERVED`` from ``rtl/mk_defs.vh`` and have no
parameter for fewer lanes or slots, so they are laid out as the modules that
they contain. ``mk_pbank`` and ``mk_guard``, at about 65,000 cells, also have
whole-unit runs (section 7.5.2). Each module run uses the file list of its unit and the
parameters that the unit gives the module. The filter of a ``mk_bweq`` lane
is ``mk_gsi_tap_sum`` with two slot tables that ``mk_bweq`` builds from
``BWEQ_E`` of ``rtl/mk_coeffs.vh``. ``syn/pnr/mk_bweq_lane.mk`` rebuilds them
from the same table when the flow starts. Tap 8 goes in the top slot, taps 9
to 24 and -8 to 7 go on either side of the empty centre slot, the bottom slot
stays empty, and the timing table is the unit impulse (2^20) at tap 0. Both
tables were compared with the parameters of lane 0 of ``mk_bweq`` elaborated
in Icarus and are equal.

A stage of fewer than 16 lanes does not fit the 16-clock stage latency at the
full filter lengths, and it stops at elaboration, so no reduced stage exists
with all its taps. The stage is therefore laid out as the three modules that
``make synth-stage`` keeps, each with the parameters that stage 1 gives it,
and ``mk_gsi_agsi`` also at one slot. ``syn/stage/config.mk`` holds what these
configs share. The tap tables are read from ``rtl/mk_coeffs.vh`` when the flow
starts and passed as one hex literal each, because the flow hands top
parameters to slang as ``-G NAME=VALUE`` pairs split at spaces. A table that
is not found, or whose length is wrong, stops the run. Pass 1 slot 0 has the
widest window of the three slots and slot 2 the narrowest. The stage logic
outside the kept modules (input delay, window and tag histories) is not laid
out.

``mk_regs`` has 9,208 ports, because the configuration, counter and readback
buses of every unit end in it. At 40 % utilization the die edge of the flow
holds 3,736 pins two tracks apart, and the first run stopped in pin placement
(``PPL-0024``). ``syn/pnr/mk_regs.mk`` therefore sets 20 % utilization and
one track between pins, which gives 10,484 pin slots. The die is kept as
small as the pins allow, because the read multiplexer between
``s_apb_paddr`` and the read-data register reaches every readback port.

7.2.1 Port Budget of a Module Run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budgets of ``syn/constraint.sdc`` are meant for ports between units
(section 6.2). The ports of ``mk_nlms_loop`` meet registers of ``mk_nlms``
instead. Its inputs leave registers of the unit, and its new parameter values
go through the write-back select straight into the parameter registers, so
the 30 % budget at its outputs leaves out most of the period that the unit
gives them. ``syn/pnr/mk_nlms_loop.mk`` therefore sets ``SDC_FILE`` to
``syn/pnr/mk_nlms_loop.sdc``, whose port delays are taken from the unit
netlist. The three runs of the stage modules have SDCs of their own in the
same form, given at the end of this section. Every other run uses
``syn/constraint.sdc``.

``make pnr-budget RUN=<run>`` times the netlist that ``make synth-unit`` wrote
for the run's unit (``PNR_UNIT``), with ``syn/constraint.sdc``, and reports
the worst delay of the unit logic at every port of the module's instances
(``PNR_INSTANCES`` of the run config, ``g_slot*.u_loop`` for
``mk_nlms_loop``). ``BUDGET_NETLIST`` names another netlist of the unit.
The stage netlist is written by ``make synth-stage`` and not by ``make
synth-unit``, so a stage run needs ``BUDGET_NETLIST`` set to
``build/syn/stage/results/asap7/mk_gsi_stage/base/1_2_yosys.v``. For
an output the figure is the clock period less the required time at the loads
of its net outside the module, which is the delay of the logic up to the
capturing register plus that register's setup. For an input it is the
arrival time at the driver of its net. ``syn/pnr/port_budget.tcl`` takes
setup at the slow corner and hold at the fast corner and writes
``build/pnr/<run>/port_budget_WC.txt`` and ``port_budget_BC.txt``, with the
worst path through each output. The netlist of ``mk_nlms`` has 291,874
cells, and each corner took about 35 s and 0.9 GB.

The table below gives what lies behind each port of ``mk_nlms_loop`` in
``mk_nlms`` and the delays that ``make pnr-budget RUN=mk_nlms_loop`` measured
on the ``mk_nlms`` netlist of the present RTL (digest ``b6991e44f0``), the
longest at the slow corner and the shortest at the fast corner, with the
delays that the run's SDC sets.

.. list-table:: Port budget of mk_nlms_loop, clock 1875 ps
   :header-rows: 1

   * - Ports
     - Logic in ``mk_nlms``
     - Longest, WC
     - Maximum delay
     - Shortest, BC
     - Minimum delay
   * - ``s_u``, ``s_code``
     - slot field registers (``u_reg``, ``code_reg``), no logic
     - 108.5 ps
     - 158.9 ps
     - 43.6 ps
     - 43.6 ps
   * - ``s_alpha``, ``s_beta``, ``s_phi``, ``s_phi2``, ``s_phi3``
     - loop read registers (``loop_*_reg``), no logic
     - 108.9 ps
     - 158.9 ps
     - 43.6 ps
     - 43.6 ps
   * - ``s_norm_alpha``, ``s_norm_beta``, ``s_norm_phi``
     - output registers of ``mk_nlms_norm``, no logic
     - 108.4 ps
     - 158.9 ps
     - 43.6 ps
     - 43.6 ps
   * - ``m_alpha``, ``m_beta``, ``m_phi``
     - write-back select of three slots and the load into ``alpha_reg``,
       ``beta_reg`` and ``phi_reg`` of 16 sub-ADCs (a buffer and four gates),
       and ``refresh_phi_reg`` without logic
     - 225.8 ps, 222.3 ps, 229.4 ps
     - 279.4 ps
     - 21.1 ps, 21.0 ps, -6.2 ps
     - -6.2 ps
   * - ``m_clamped``
     - write enable and the count of three slots into the clamp counter
       register (``inc_clamp``)
     - 179.3 ps
     - 229.3 ps
     - 37.8 ps
     - 37.8 ps
   * - ``m_error``
     - unit output ``nl_test_error``, no logic
     - 562.5 ps
     - 562.5 ps
     - 93.7 ps
     - 93.75 ps

For an input the figures are the clock-to-Q delay of the driving register.
For an output they include the setup or hold time of the capturing register,
and a negative minimum means that the path inside the module must take at
least that long, because the logic outside is shorter than the hold time. Each maximum delay is the longest delay of its row plus 50 ps for the
wires and clock skew of the unit layout, which the netlist does not have, and
the three parameter outputs share the largest figure. The minimum delays take
the shortest delay of each row without margin. ``m_error`` is a register
that ``mk_nlms`` passes to its own output, so it keeps the budgets of
``syn/constraint.sdc`` (30 % and 5 %), which the report also gives for it.

The port delays of the unit netlist hold for an ideal clock, on which every
register of ``mk_nlms`` is clocked at the same time. In the run, the clock
tree clocks the registers of the module late by its insertion delay, 166 to
183 ps at the slow corner in the first layout of ``mk_nlms_loop``. A port
delay from the ideal edge would then charge that delay in full to every
output path and leave it out of every input path. The SDC therefore takes
every port delay of the loop, ``m_error`` excepted, from the clock pin of one
register of the module (``error_4_reg[0]``, which the netlist names
``m_error[0]$_DFF_P_``), so the registers of ``mk_nlms`` at the ports are
taken to be clocked as late as the module's own, as they would be on one
tree of the unit. Before the clock tree the pin is at the ideal edge. The SDC
stops the flow when the netlist has no such register.

The modules that the stage keeps meet registers of ``mk_gsi_stage`` in the
same way. Their inputs leave the slot, window and sample histories of the
stage, the bank terms of Pass 2 excepted, and their outputs go into the aGSI unit or through the output select
into the stage output registers. Each of ``syn/pnr/mk_gsi_pass1_slot2.mk``,
``mk_gsi_pass1.mk`` and ``mk_gsi_pass2.mk`` therefore sets ``PNR_INSTANCES``
to the instance of stage 1 that it lays out (``g_pass1[2].pass1_i``,
``g_pass1[0].pass1_i`` and ``g_pass2[0].pass2_i``) and ``SDC_FILE`` to an SDC
of the same name in ``syn/pnr/``. ``syn/pnr/port_budget.tcl`` took the
hierarchical stage netlist without change. On the 1,983,885 cells of the
stage each corner took 3.4 to 4.6 minutes and 4.7 GB.

The table below gives the delays that ``make pnr-budget RUN=<run>
BUDGET_NETLIST=...`` measured for the three runs on the stage netlist of the
present RTL (digest ``c36e7e5343``), with the delays that each run's SDC
sets. As for ``mk_nlms_loop``, each maximum is the longest delay of its row
plus 50 ps and each minimum the shortest delay without margin, the bank
terms of Pass 2 excepted, and the outputs of one row share the largest and
the smallest figure.

.. list-table:: Port budget of the stage runs, clock 1875 ps
   :header-rows: 1

   * - Run
     - Ports
     - Logic in ``mk_gsi_stage``
     - Longest, WC
     - Maximum delay
     - Shortest, BC
     - Minimum delay
   * - ``mk_gsi_pass1_slot2``
     - ``s_lane``
     - slot history register (``slot_hist_reg``), no logic
     - 104.8 ps
     - 154.8 ps
     - 43.5 ps
     - 43.5 ps
   * - ``mk_gsi_pass1_slot2``
     - ``s_window``
     - window history (``x_hist_reg``) and the buffered valid bit of the
       tag history through the valid gate
     - 298.8 ps
     - 348.8 ps
     - 58.3 ps
     - 58.3 ps
   * - ``mk_gsi_pass1_slot2``
     - ``m_rg``, ``m_centre``
     - aGSI differences into ``diff_hist_reg``, and ``rg_reg`` without logic
     - 577.5 ps, 589.0 ps
     - 639.0 ps
     - -6.8 ps, 10.3 ps
     - -6.8 ps
   * - ``mk_gsi_pass1_slot2``
     - ``m_rg_clip``
     - aGSI clip register (``rg_clip_a_reg``), no logic
     - 19.3 ps
     - 69.3 ps
     - -7.1 ps
     - -7.1 ps
   * - ``mk_gsi_pass1``
     - ``s_lane``
     - slot history register, no logic
     - 110.4 ps
     - 160.4 ps
     - 44.0 ps
     - 44.0 ps
   * - ``mk_gsi_pass1``
     - ``s_window``
     - as for slot 2
     - 298.8 ps
     - 348.8 ps
     - 57.2 ps
     - 57.2 ps
   * - ``mk_gsi_pass1``
     - ``m_rg``, ``m_centre``
     - aGSI products of slots 1 and 2 (``product_reg``,
       ``product_centre_reg``), and ``rg_reg`` without logic
     - 1023.2 ps, 1015.4 ps
     - 1073.2 ps
     - -7.0 ps, 66.2 ps
     - -7.0 ps
   * - ``mk_gsi_pass1``
     - ``m_rg_clip``
     - aGSI clip register, no logic
     - 19.3 ps
     - 69.3 ps
     - -7.1 ps
     - -7.1 ps
   * - ``mk_gsi_pass2``
     - ``s_model``, ``s_bank``
     - tag history registers, no logic
     - 116.6 ps
     - 166.6 ps
     - 50.5 ps
     - 50.5 ps
   * - ``mk_gsi_pass2``
     - ``s_window``
     - history of the samples with the aGSI results at the reserved slots
       (``xr_hist_reg``) and the buffered valid bits through the valid gate
     - 386.3 ps
     - 436.3 ps
     - 56.6 ps
     - 56.6 ps
   * - ``mk_gsi_pass2``
     - ``s_y``
     - sample history register (``y_hist_reg``), no logic
     - 107.6 ps
     - 157.6 ps
     - 44.2 ps
     - 44.2 ps
   * - ``mk_gsi_pass2``
     - ``s_hinv_*``, ``s_hp1_*``, ``s_hp2_*``, ``s_hp3_*``
     - stage ports ``bank_a_*`` and ``bank_b_*``, no logic
     - 187.5 ps
     - 187.5 ps
     - 93.75 ps
     - 93.75 ps
   * - ``mk_gsi_pass2``
     - ``m_x``, ``m_clip``
     - output select into ``m_x_data``, and the clip flag into ``m_x_tag``
     - 109.7 ps, 81.1 ps (128.8 ps, 111.2 ps)
     - 178.8 ps
     - 20.3 ps, 24.2 ps (20.0 ps, 24.2 ps)
     - 20.0 ps

The bank terms of Pass 2 are wired straight from the stage ports, so they
keep the budgets of a register input in ``syn/constraint.sdc`` (10 % and
5 %) from the ideal edge, and the report gives these figures for them. Every
other port delay is taken from the clock pin of one register of the module,
``m_centre[0]`` in Pass 1 and ``bank_reg`` in Pass 2, for the reason given
above. The budget of Pass 2 was measured at lane 0, and again at all 16
lanes by ``syn/pnr/port_budget.tcl`` with ``INSTANCES`` set to
``g_pass2[*].pass2_i`` (figures in parentheses). Every input has the same
figure at every lane. The longest output paths are at lane 14 (``m_x``)
and lane 15 (``m_clip``), so the outputs of the SDC take the figures of all
lanes.

The first layout of ``mk_gsi_pass1_slot2`` (``make pnr-unit
RUN=mk_gsi_pass1_slot2`` on a copy at commit ``d666040``) ran with
``syn/constraint.sdc``. Every net is routed with no DRC violation, hold is met with +35.3 ps at the
fast corner, and setup fails at the slow corner at 74 endpoints with a worst
slack of -190.2 ps. The routed database was read with OpenROAD, with the
parasitics that the flow extracted and the propagated clock, and timed
against the old and the new SDC. The table below gives the worst slack per
path group, with setup at the slow corner and hold at the fast corner.

.. list-table:: Slack of the routed mk_gsi_pass1_slot2, old and new budget
   :header-rows: 1

   * - Check and paths
     - ``syn/constraint.sdc``
     - ``syn/pnr/mk_gsi_pass1_slot2.sdc``
   * - setup, from ``s_lane``
     - -190.2 ps, 74 failing
     - +69.0 ps
   * - setup, from ``s_window``
     - +27.7 ps
     - +93.0 ps
   * - setup, register to register
     - +345.9 ps
     - +345.9 ps
   * - setup, register to output
     - +1010.7 ps
     - +1082.6 ps
   * - hold, from the inputs
     - +46.4 ps
     - +100.4 ps
   * - hold, register to register
     - +35.3 ps
     - +35.3 ps
   * - hold, register to output
     - +241.0 ps
     - +51.0 ps

Under the old budget every failing endpoint is a sum or carry register of
the filter (``filter_i.sum_reg``, ``filter_i.carry_reg``) reached from
``s_lane``, which selects the shift of the whole window ahead of the tap
sum. No path from a register fails. The old budget starts ``s_lane`` 562.5 ps
after the ideal edge. The new one starts it 154.8 ps after the clock pin of
``m_centre[0]``, which the tree reaches 148.5 ps after the edge at the slow
corner, while the worst endpoint is clocked at 139.4 ps. Hold at the outputs
falls to +51.0 ps, because the new minimums of -6.8 and -7.1 ps are taken
from the same clock pin, where the old 93.75 ps was taken from the ideal
edge. Under the new budget the routed database meets setup with +69.0 ps and
hold with +35.3 ps. The database was
placed and repaired against the old budget, so these are checks of the
constraints, not a layout result. The second attempt is run with ``make
pnr-unit RUN=mk_gsi_pass1_slot2``, and ``mk_gsi_pass1`` and ``mk_gsi_pass2``
have not been laid out with the new SDCs.

7.3 Checks
----------

After the flow, ``syn/pnr/corner_slack.tcl`` loads the routed database with
the parasitics that the flow extracted, and writes
``7_corner_slack.rpt`` into the flow's report folder with the routed state of
every net and the worst slack and failing endpoints of setup and hold at each
corner on its own. ``scripts/pnr_table.py`` then reads the flow's reports and
the run config, and fails a run on any of the conditions below.

* a report or field that it needs is missing, or a report is older than the
  step before it
* a run config without ``PNR_UNIT``, ``PNR_UNIT_CELLS`` or ``PNR_COPIES``
* any net not routed (``design_is_routed``)
* a router DRC violation (``detailedroute__route__drc_errors`` of the route
  step)
* negative setup slack at the slow corner (WC) or negative hold slack at the
  fast corner (BC)
* a port other than the clock without both a minimum and a maximum delay in
  the SDC that the flow wrote at the end, which shows that the flow read
  ``syn/constraint.sdc`` or the run's own SDC

Setup at the fast corner and hold at the slow corner are written into
``7_corner_slack.rpt`` as well, but they fail no run and are not in the
table.

The layout checks leave out the following.

* The parasitics are read from the one file that the flow extracted, for
  both corners.
* The register-file macros have one typical timing view at both corners, as
  in section 6.4, and the ports have no driving cell or load.
* A run covers one unit or one module of a unit. Paths between units, the
  logic of a unit outside its laid-out modules, stages 2 to 6 and the glue
  of ``mk_top`` have no layout, and neither has a run that did not complete
  (section 7.5).
* The netlists of ``make gate`` and ``make gate-reset`` are those of
  ``make synth``, not the final netlists of these runs, unless
  ``GATE_NETLISTS`` names them (section 11.1).

The table goes to ``build/pnr/pnr_table.txt``, one line per run with the unit,
what was laid out with its parameters and share of the unit, the cells after
synthesis and in the final layout (buffers and tap cells included, filler
cells not), the macros, area, utilization, both slacks, the DRC count, the run
time of the flow steps and their peak memory. The same rows are written as a
reStructuredText table (``pnr_table.rst``) for this section and as a Markdown
table (``pnr_table.md``) for the README.

7.4 Results
-----------

The figures below come from ``make pnr-unit RUN=<run>``, ``mk_ogcorr`` on a
copy of the tree at commit ``4942a30``, ``mk_ingest`` on a copy at commit
``5f61dff`` (after its codes were reset with their tag) and the other runs on
a copy at commit ``157ea5c`` with the configs of this section,
``mk_bweq_lane`` on a copy at commit ``0d1668a`` with four threads, and
``mk_regs``, ``mk_cos_lookup``, the first ``mk_nlms_loop`` and
``mk_nlms_norm`` on a copy at commit ``0952f7e`` with four threads, one after
the other, ``mk_gsi_pass1_slot2`` on a copy at commit ``d666040`` with four
threads, and the second ``mk_nlms_loop`` on a copy at commit ``fdf5898`` with
three threads. Up to ``mk_nlms_norm`` the machine had 8 cores and was
shared with other builds at a load average of 11 to 27, and up to four runs
went side by side with ``NUM_CORES=3`` (``mk_ogcorr`` and the first
``mk_ingest`` ran alone with eight threads). The last two runs had a machine
of 6 cores, shared with other builds. Slack is taken after routing,
with the parasitics that the flow extracted, setup at the slow corner and hold
at the fast corner. The time and peak memory are those of the flow steps from
synthesis to the final report. The table is the reStructuredText output of
``scripts/pnr_table.py`` for the runs that completed.

.. list-table:: Layout per run, clock 1875 ps
   :header-rows: 1

   * - Run
     - Unit
     - Laid out
     - Cells after synthesis
     - Cells
     - Setup slack, WC
     - Hold slack, BC
     - DRC
     - Time and peak memory
     - Result
   * - ``mk_ingest``
     - ``mk_ingest``
     - whole unit
     - 4,673
     - 6,688
     - +958.1 ps
     - +27.6 ps
     - 0
     - 58 min, 3.3 GB
     - met
   * - ``mk_guard_resid``
     - ``mk_guard``
     - ``mk_guard_resid``, 8.9 % of 63,652 cells
     - 5,650
     - 6,311
     - +72.2 ps
     - +45.4 ps
     - 0
     - 1 h 1 min, 2.6 GB
     - met
   * - ``mk_pbank_div``
     - ``mk_pbank``
     - ``mk_pbank_div``, 9.0 % of 67,416 cells, NUM_W=23 QUO_W=20 SIDE_W=62
     - 6,047
     - 7,478
     - +688.0 ps
     - +28.5 ps
     - 0
     - 1 h 29 min, 3.2 GB
     - met
   * - ``mk_calsched``
     - ``mk_calsched``
     - whole unit, two register-file macros
     - 9,809
     - 10,376
     - +163.7 ps
     - +2.2 ps
     - 0
     - 1 h 10 min, 9.1 GB
     - met
   * - ``mk_gsi_agsi_slot1``
     - ``mk_gsi_stage``
     - ``mk_gsi_agsi``, 0.6 % of 1,983,885 cells, LANE_COUNT=16 LANE_W=4 SLOTS=1 SPACING=7 BACK_BLOCKS=4 HALF=51 TABLE_HALF=51 TAP_W=24 SAMPLE_W=18 FRAC=20 TAPS=LPF_TAPS
     - 11,549
     - 11,904
     - +158.0 ps
     - +32.0 ps
     - 0
     - 1 h 50 min, 3.9 GB
     - met
   * - ``mk_bweq_lane``
     - ``mk_bweq``
     - ``mk_gsi_tap_sum``, 1 of 16, 6.9 % of 178,543 cells, HALF=17 TABLE_HALF=17 TAP_W=24 SAMPLE_W=18 OUT_W=16 ROUND_SHIFT=21 TAPS_0=TIMING_SLOTS TAPS_1=BAND_SLOTS
     - 12,372
     - 13,083
     - +81.1 ps
     - +60.7 ps
     - 0
     - 2 h 50 min, 4.4 GB
     - met
   * - ``mk_ogcorr``
     - ``mk_ogcorr``
     - whole unit
     - 29,157
     - 32,188
     - +174.6 ps
     - +39.2 ps
     - 0
     - 2 h 4 min, 9.5 GB
     - met

   * - ``mk_regs``
     - ``mk_regs``
     - whole unit, pins one track apart at 20 % utilization
     - 29,496
     - 39,227
     - +279.9 ps
     - +52.2 ps
     - 0
     - 1 h 20 min, 13.2 GB
     - met
   * - ``mk_cos_lookup``
     - ``mk_farrow_est``
     - ``mk_cos_lookup``, 6.6 % of 123,955 cells, floorplan of section 7.5.1
     - 8,162
     - 8,392
     - +119.0 ps
     - +95.6 ps
     - 0
     - 30 min, 4.8 GB
     - met
   * - ``mk_nlms_loop``
     - ``mk_nlms``
     - ``mk_nlms_loop``, 1 of 3, 8.5 % of 291,874 cells, port budget of section 7.2.1
     - 24,780
     - 25,556
     - +96.9 ps
     - +23.9 ps
     - 0
     - 1 h 20 min, 7.3 GB
     - met
   * - ``mk_nlms_norm``
     - ``mk_nlms``
     - ``mk_nlms_norm`` with its ``mk_recip``, 1 of 3, 18.6 % of 291,874 cells
     - 54,252
     - 57,726
     - +3.7 ps
     - +24.9 ps
     - 0
     - 1 h 29 min, 15.3 GB
     - met
   * - ``mk_gsi_pass1_slot2``
     - ``mk_gsi_stage``
     - ``mk_gsi_pass1``, Pass 1 slot 2, 1 of 3, 2.0 % of 1,983,885 cells, LOW_LANE=14 HALF=51 SPAN=104
     - 39,483
     - 54,941
     - -190.2 ps
     - +35.3 ps
     - 0
     - 1 h 38 min, 12.6 GB
     - missed, setup at 74 endpoints from input ports

Every net of these runs is routed, and the SDC that the flow wrote at the end
holds a minimum and a maximum delay on every port. The other two corner
checks also pass, with setup slack at the fast corner and hold slack at the
slow corner of +618.0 ps and +13.0 ps for ``mk_guard_resid``, +1045.4 ps and
+31.9 ps for ``mk_pbank_div``, and +937.2 ps and +8.5 ps for
``mk_gsi_agsi_slot1``. These two checks are not given for ``mk_ingest`` and
``mk_ogcorr``. The router needed four iterations for ``mk_gsi_agsi_slot1``
(1,444, 86, 29 and 0 violations) and three for ``mk_pbank_div`` (962, 34
and 0), and five for ``mk_guard_resid`` (1,228, 181, 140, 8 and 0). With
three threads, detailed routing of about 6,000 to 12,000 cells peaked at 2.6
to 3.9 GB. The clock tree step repaired hold with 233 buffers at 63 endpoints
in ``mk_ogcorr`` and with 935 hold buffers in ``mk_ingest``.
Detailed routing cleared 3,836 violations in ``mk_ogcorr`` after five
iterations and 1,112 in ``mk_ingest`` after six, and at 29,157 cells it
needed 9.5 GB with eight threads. ``mk_calsched`` ran with four threads
beside other layouts. Its clock tree step repaired hold with 8 buffers at 20
register endpoints, its worst hold path at the fast corner ends at the
write-address pins of a register-file macro, and its setup slack at the fast
corner and hold slack at the slow corner are +569.8 ps and +21.1 ps.

``mk_bweq_lane`` ran alone among the layouts, with four threads, on a machine
whose other six cores were loaded by simulation and synthesis builds at a
load average of 20 to 65, so its time is an upper bound. Detailed routing
needed six iterations (1,222, 89, 33, 1, 1 and 0 violations) and peaked at
4.4 GB, and its setup slack at the fast corner and hold slack at the slow
corner are +705.1 ps and +71.6 ps.

``mk_regs`` ran alone among the layouts with four threads, beside gate-level
builds and a two-core CI run at a load average of 6 to 10. Its metric reports
between the steps take about 20 minutes each at 9,208 ports, so the flow ran
up to routing with ``SKIP_REPORT_METRICS=1`` and ``make pnr-unit
RUN=mk_regs`` then ran the final report and the corner check as usual. The
time in the table is that of the steps without those reports. The clock tree
step repaired hold with 268 buffers. Detailed routing needed eight iterations
(10,078, 1,509, 897, 17, 2, 1, 1 and 0 violations) and peaked at 13.2 GB with
four threads. Setup slack at the fast corner and hold slack at the slow
corner are +649.9 ps and +68.3 ps. The read path from ``s_apb_paddr`` now
ends at the read-data register, and no setup endpoint fails.

``mk_cos_lookup`` ran at the floorplan of section 7.5.1 with four threads,
after ``mk_regs`` and under the same load. Detailed routing needed five
iterations (5,039, 1,619, 1,594, 39 and 0 violations), against more than
7,400 left after 80 minutes of the first iteration at the earlier floorplan.
Setup slack at the fast corner and hold slack at the slow corner are
+682.0 ps and +112.2 ps.

``mk_nlms_loop`` met in its second attempt, which took the port budget of
section 7.2.1 (``syn/pnr/mk_nlms_loop.sdc``). It ran with three threads
beside the final steps of ``mk_gsi_pass1_slot2``, runs to global routing of
other modules, gate-level builds and a CI run, at a load average of 7 to 12.
Detailed routing needed four iterations (3,277, 285, 86 and 0 violations)
and peaked at 7.3 GB. Setup slack at the fast corner and hold slack at the
slow corner are +910.1 ps and +30.2 ps. The first attempt, with the
budget between units, is described below, and its row in the table above is
replaced by that of the second.

The first attempt at this module routed every net with no violation left
after four iterations (3,152, 233, 91 and 0) and met hold at both corners
(+26.1 ps at the fast corner, +44.6 ps at the slow corner, 506 hold
buffers), in 41 min at 7.6 GB. Setup failed at the slow corner at 70 endpoints,
all of them output ports (``m_alpha`` and the other new parameter values,
worst -261.2 ps, total -12,422.9 ps). These outputs leave the update
arithmetic and the clamp without a register, and the run times them against
the output budget of 30 % of ``syn/constraint.sdc``, which is meant for a
port between units. Inside ``mk_nlms`` they drive the parameter registers of
the unit directly, and ``make synth-unit UNIT=mk_nlms`` meets that path
with +155.0 ps (Merak-TIADC Estimator, section 11). Every register endpoint of the
run meets setup, the worst at +90.0 ps, as a query of the routed database
with the flow's parasitics found. The second attempt took the port budget
of section 7.2.1.

Before it, the flow of ``mk_nlms_loop`` was run with the budget of section
7.2.1 to the resizer step (flow target ``3_4_place_resized`` through the
variables of ``syn/pnr.mk``, two threads, 5 min 19 s, 0.8 GB) and on to the
clock tree (``4_1_cts``, 1 min 30 s, 0.6 GB) in a check run. Its synthesis
gives the same netlist as the first attempt, so the two placements differ
only by the SDC.
The databases of these steps and of the first attempt were read with
OpenROAD and timed at the slow corner against either SDC, with the
placement parasitics, or after routing with the parasitics that the flow
extracted, and with the propagated clock after the clock tree. Global
placement and the resizer give the same figures, because the resizer
changed no cell. The table below gives the worst setup slack at the output
ports and at the register endpoints, with the number of failing endpoints of
97 ports and 903 registers.

.. list-table:: Setup slack of mk_nlms_loop at the slow corner, old and new budget
   :header-rows: 1

   * - Database
     - SDC
     - Output ports
     - Register endpoints
   * - first attempt, resizer
     - ``syn/constraint.sdc``
     - -138.6 ps, 38 failing
     - -64.5 ps, 38 failing
   * - first attempt, resizer
     - ``syn/pnr/mk_nlms_loop.sdc``
     - +144.5 ps
     - +301.6 ps
   * - check run, resizer
     - ``syn/constraint.sdc``
     - -250.0 ps, 64 failing
     - -186.7 ps, 66 failing
   * - check run, resizer
     - ``syn/pnr/mk_nlms_loop.sdc``
     - +83.2 ps
     - +216.9 ps
   * - check run, clock tree
     - ``syn/constraint.sdc``
     - -490.4 ps, 73 failing
     - +12.9 ps
   * - check run, clock tree
     - ``syn/pnr/mk_nlms_loop.sdc``
     - +76.0 ps
     - +183.3 ps
   * - first attempt, routed
     - ``syn/constraint.sdc``
     - -261.2 ps, 70 failing
     - +90.0 ps
   * - first attempt, routed
     - ``syn/pnr/mk_nlms_loop.sdc``
     - +202.9 ps
     - +292.7 ps

Under the old budget the register endpoints that fail before the clock tree
are inputs (``s_norm_beta`` and ``s_norm_phi`` into the step products), with
an input delay of 30 %. Under the new budget the worst output of the check
run is ``m_clamped``, from ``g_param[0].step_high_5_reg[6]``, and its worst
register path runs from ``s_norm_phi[2]`` to
``g_param[2].step_high_5_reg[33]``. After the clock tree the check run
meets hold at the fast corner with +21.1 ps (+26.7 ps from the inputs).
Against the old budget the same database misses hold from the inputs by
67.3 ps, because the old minimum is taken from the ideal edge while the
registers are clocked late by the tree. On the routed first attempt the new
budget leaves +76.1 ps of hold at the outputs and +98.4 ps from the inputs
at the fast corner. These are checks of the constraints, not layout results.

``mk_nlms_norm`` maps to 54,252 cells on the present RTL, against 39,367 on
the estimator RTL of the earlier table of section 7.1, so it ran above the
40,000 cells of a whole run as one module of its unit. The clock tree step
repaired hold with 2,224 buffers. Detailed routing needed seven iterations
(7,904, 671, 329, 6, 1, 1 and 0 violations) and peaked at 15.3 GB with four
threads, beside the two-core CI run and gate-level builds. Setup slack at the
fast corner and hold slack at the slow corner are +739.6 ps and +54.0 ps.

``mk_gsi_pass1_slot2`` is the first attempt at a Pass 1 slot. It ran on a
copy of the tree at commit ``d666040`` with four threads, beside gate-level
builds and other layout steps at a load average of 7 to 8. Detailed routing
needed five iterations (4,614, 332, 174, 4 and 0 violations) and peaked at
12.6 GB, and the clock tree step inserted 40 hold buffers. Hold is met at
both corners (+35.3 ps fast, +48.6 ps slow), and setup at the fast corner
(+592.1 ps). Setup fails at the slow corner at 74 endpoints, worst -190.2 ps
on the path from the input port ``s_lane[0]`` to ``filter_i.sum_reg[24]``,
which takes the 562.5 ps input budget of ``syn/constraint.sdc``. In the
stage the slot's inputs come from the stage's own logic, and the timing of
the whole stage netlist (section 6.6) meets the slot 2 group with
+111.5 ps. The module has 39,483 cells after synthesis and 54,941 after
layout, the growth coming from the timing repair of these input paths. A
second attempt needs the port budget of section 7.2.1 taken from the stage
netlist, and has not been made.

``mk_axis_out`` does not complete after two attempts. Its FIFO RAM takes the
write data straight from the ports ``s_out_data`` and ``s_out_tag``, whose
minimum input delay of 93.75 ps is counted from the ideal clock edge, while
the clock tree balances the macro clock pins with the registers of the unit.
The table below gives the hold path at the macro write-data pins after the
clock tree step, before repair. The slow-corner figures, buffer counts and
outcomes are those of ``make pnr-unit RUN=mk_axis_out``. The fast-corner
figures and the latency come from the clock tree step replayed in OpenROAD on
the placement of the same run.

.. list-table:: Hold at the mk_axis_out macro write-data pins, clock 1875 ps
   :header-rows: 1

   * - Macro orientation
     - Clock latency at the macro, BC
     - Worst hold, BC
     - Worst hold, WC
     - Hold buffers
     - Outcome
   * - as placed (R180, MX), first attempt
     - 222 ps
     - -155.1 ps
     - -189.6 ps
     - 871
     - buffer limit at -127.1 ps
   * - clock pins towards the core, second attempt
     - 91 to 146 ps
     - -82.2 ps
     - -123.1 ps
     - 866
     - buffer limit at -20.9 ps

With the macros as placed, 159 ps of the 222 ps latency is wire, because the
clock pins sat 2.3 um above the die edge and the nearest clock buffer was
26 um or more away. Turned towards the core, the macro branch is balanced
with the register tree, and each of the 293 write-data pins still needs 50 to
130 ps of extra delay to cover the 50 ps hold of the macro, most of it at the
slow corner. The repair stops at the resizer's limit on buffers (20 % of the
instances). A run between the two, with the clock pins of two macros facing
each other across one channel, stopped in detailed routing with no path
(``DRT-0255``), which gave the channel rule of section 7.1.

After the two attempts, every write pin of the FIFO RAM was moved onto a write
register of the unit (Merak-TIADC Datapath and Unit Contract, section 4.6).
The write register of the first form was loaded every clock, and the present
form loads it only for a RAM write. Each form was checked by the flow up to
and including the clock tree step with the config and variables of ``make
pnr-unit RUN=mk_axis_out`` and ``NUM_CORES=2``, without routing. The table
gives the worst hold before the repair of that step, the buffers it inserted
and its outcome. Hold at the slow corner is checked as well, because the
repair works on both corners.

.. list-table:: Hold after the clock tree step, mk_axis_out with a write register
   :header-rows: 1

   * - Write register
     - Worst hold before repair, BC
     - Worst hold before repair, WC
     - Hold buffers
     - Outcome
   * - loaded every clock (commit ``7bc9597``)
     - -35.5 ps
     - -101.9 ps
     - 1,073
     - buffer limit at -49.6 ps (WC), 59 macro write-data pins at down to
       -15.3 ps (BC)
   * - loaded for a RAM write only
     - -46.0 ps
     - -76.0 ps
     - 1,074
     - repaired, see below

In both forms the worst pins are the data inputs of the write register, fed
from ``s_out_data`` and ``s_out_tag``. The ports keep their minimum input delay
of 93.75 ps from the ideal clock edge, while the clock reaches the registers
120 to 147 ps after it at the fast corner and up to 222 ps at the slow corner,
so every port-to-flop path needs delay. Loaded every clock, the write register
has no gate in front of its data inputs, and the repair runs out of buffers on
them. The load enable puts a multiplexer in front, which takes the worst of
these pins from -101.9 to -76.0 ps at the slow corner. The macro clock pins
are reached about 50 ps after the write register (171 ps against 120 ps at
the fast corner), so the paths from the write register to the macros need
repair at the fast corner as well.

After the repair of the present form, hold at the fast corner is met at every
endpoint. The worst slack is +0.1 ps at the macro write-data pins, +0.3 ps at
the write-address pins and +7.5 ps at the write enables. At the slow corner,
after the detailed placement that follows the repair, 27 register inputs fed
from the ports remain at down to -6.1 ps, while every macro pin has at least
+60.5 ps. The repair used 1,074 buffers of the resizer's allowance of about
1,270 (20 % of the instances), so the repair after routing has little room.

The full run was then made twice on this RTL with ``make pnr-unit
RUN=mk_axis_out``, alone among the layouts with four threads. Both completed
the clock tree step and global routing without overflow, and both stopped in
the first iteration of detailed routing with ``DRT-0255``, no path to some
pins of the register-file macros. The table lists them.

.. list-table:: Layout attempts of mk_axis_out with a write register
   :header-rows: 1

   * - Attempt
     - Floorplan
     - Hold buffers of the clock tree step
     - Setup after the clock tree step, WC
     - Outcome
   * - first, ``syn/config.mk``
     - 40 % utilization, 2 um macro halo, 73.8 um die
     - 1,074
     - +296.4 ps
     - ``DRT-0255`` on 9 nets at the pins of two macros (write data, read
       data, clock), 22 min
   * - second, ``syn/pnr/mk_axis_out.mk``
     - 30 % utilization, 6 um macro halo, 84.6 um die
     - 1,197
     - +330.8 ps
     - ``DRT-0255`` on 5 nets at the read-data pins of one macro, 20 min

The wider halo and die did not remove the failure, so the channel width
between macros is not its cause. Global routing used at most 19 % of any
layer. The cause has not been found, and the unit has no layout figure.

The figures of the table of the write register forms come from OpenSTA in
OpenROAD with placement parasitics, before the repair on the snapshot that the flow writes with ``CTS_SNAPSHOTS=1`` and
after it on the database of the clock tree step. For the first form, the
repair was replayed on its snapshot and stopped at the same 1,073 buffers.
``make synth-unit UNIT=mk_axis_out`` on the present RTL gives 5,195 cells,
+399.4 ps of setup slack at the slow corner and -1.4 ps of hold at the fast
corner at 294 endpoints, the worst at a macro write-data pin, because with
ideal clocks a flop that drives a macro pin directly is 1 to 2 ps short of the
50 ps hold. Both full layouts of the present RTL stopped in detailed
routing, as listed above.

7.5 Not Laid Out
----------------

The runs below have no complete layout. A run that was stopped before it
could finish is not counted as an attempt.

.. list-table:: Runs without a layout figure
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - State
   * - ``mk_guard_wdog``
     - 13,574
     - no result. The first attempt stopped in pin placement at 3,552 ports
       against 3,028 pin slots, and ``syn/pnr/mk_guard_wdog.mk`` now places
       the pins one track apart. No result of a second attempt, with that
       config, is kept.
   * - ``mk_gsi_pass1_slot2``
     - 39,483
     - first attempt missed setup at its input ports under the budget
       between units (section 7.4). The second attempt, with the port budget
       of section 7.2.1, has no result yet.
   * - ``mk_guard_oob``
     - 45,109
     - above 40,000 cells, and ``mk_guard_oob`` has no parameter for a
       smaller size
   * - ``mk_gsi_pass1``, ``mk_gsi_pass2``
     - 59,867, 56,153
     - not run. Detailed routing needs about 0.28 MB per cell (12.6 GB for
       Pass 1 slot 2 at 54,941 cells, 15.3 GB for ``mk_nlms_norm`` at
       57,726), so each must run alone. Both runs take the port budget of
       section 7.2.1 from the stage netlist. Pass 2 is one lane already.
   * - ``mk_gsi_agsi``
     - 96,707
     - above the 70,000 cells that detailed routing fits on a 23 GB machine.
       aGSI at one slot (``mk_gsi_agsi_slot1``) is laid out.
   * - ``mk_axis_out``
     - 5,195 (2,949 on the earlier RTL)
     - both attempts on the earlier RTL stopped in the clock tree step at the
       hold of the macro write-data pins, and both attempts on the RTL with
       the write register stopped in detailed routing with no path to some
       macro pins (section 7.4)
   * - ``mk_guard``
     - 65,271
     - whole unit, run to global routing only (section 7.5.2), with hold
       and setup not met after it. Detailed routing has not been run.
   * - ``mk_pbank``
     - 67,416
     - whole unit, not started. The config of section 7.5.2 has not been
       through the flow.
   * - glue of ``mk_top``
     - 0
     - instances and wires only, so there is nothing to place

Of the runs that have a layout, ``mk_ingest`` and ``mk_calsched`` are of
their RTL before the reference configuration error. The modules that
``mk_pbank``, ``mk_guard``, ``mk_farrow_est``, ``mk_nlms`` and ``mk_bweq``
contain cover only part of each unit, even where every module is laid out. Their registers and the logic between the modules (for example
the bank arrays of ``mk_pbank`` and the estimator state of ``mk_nlms``) have
no layout run.

7.5.1 Cosine Table Floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both reads of the quarter-wave table in ``mk_cos_lookup`` map to about 7,600
placed cells, of which 36 are flip-flops and the rest small gates. Of these
cells 72 % have four to seven pins, and every output bit depends on every
address bit, so the nets are long for the size of the block (13 um on
average in a core of 45 um). At the default 40 % utilization and placement density of
0.55 the gates were packed at up to 26 signal pins per square micron. Global
routing counts only tracks and found enough, but the detailed router must
also drop a via from M1 to M2 for nearly every pin. Most of its violations
were end-of-line rules on M2 between these short landing wires, which is a
pin access limit and not a lack of tracks.

``syn/pnr/mk_cos_lookup.mk`` therefore sets 25 % utilization, a placement
density of 0.45 and a padding of two sites on each side of a cell in global
placement and one site in detailed placement. The RTL and the table are
unchanged.

The table below compares the two floorplans. Pin density and placement
density are counted in squares of 2.7 um over the core after detailed
placement, and the upper rows come from the flow run up to global routing
(``grt``), with no hold violation at either floorplan. The reduced run is a
copy of the block that keeps bits 1 and 0 of both outputs, which leaves 1,560
placed cells at the pin density of the whole block. It was routed with two
threads.

.. list-table:: mk_cos_lookup floorplans before layout, clock 1875 ps
   :header-rows: 1

   * - Figure
     - 40 %, density 0.55, no padding
     - 25 %, density 0.45, padding 2 and 1 sites
   * - Core
     - 45.6 um x 45.4 um
     - 57.7 um x 57.5 um
   * - Signal pins per square micron, median and 90th percentile
     - 19.8 and 24.0
     - 11.0 and 14.1
   * - Signal pins per square micron, highest square
     - 26.6
     - 16.2
   * - Placement density, 90th percentile
     - 0.61
     - 0.36
   * - Setup slack at WC after detailed placement
     - +185.2 ps
     - +176.4 ps
   * - Setup slack at WC after global routing
     - +176.0 ps
     - +179.9 ps
   * - Global routing, usage of M2 and M3
     - 49.0 % and 47.7 %, no overflow
     - 51.1 % and 49.9 %, no overflow
   * - Global routing, wire length
     - 98,778 um
     - 125,333 um
   * - CPU time of the pin access step
     - 196 s
     - 29 s
   * - Reduced run, violations after router iteration 0
     - 991, of which 749 on M2 (495 end-of-line keep-out)
     - 712, of which 553 on M2 (345 end-of-line keep-out)

The new floorplan lowers the pin density by about 40 % for 27 % more wire,
and the slack after global routing is unchanged. The whole block then routed
at the new floorplan in five iterations with no violation left (section
7.4).

7.5.2 Whole mk_guard and mk_pbank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mk_guard`` and ``mk_pbank`` are laid out whole with ``make pnr-unit
RUN=<unit>``. Detailed routing needs far more memory than the steps before
it (15.3 GB at 57,726 cells for ``mk_nlms_norm``, about 0.27 MB per cell), so
the flow of each unit is first run up to and including global routing (flow
target ``grt``), with the variables that ``ORFS_LAYOUT`` of ``syn/pnr.mk``
gives ``make pnr-unit`` and two threads, in ``build/pnr/<unit>/``.
``make pnr-unit RUN=<unit>`` then goes on from the last step in that folder.

The pin slots are counted by pin placement as about 82 per micron of die
edge one track apart (0.048 um on M4 and M5) and half as many two tracks
apart, less the corners (10,608 slots at 128.7 um for ``mk_regs`` and 6,424
at 155.7 um for ``mk_guard``). The table below gives the floorplan of each
unit. The ``mk_pbank`` figures are estimated from its area, because its flow
has not been run.

.. list-table:: Floorplans of the whole mk_guard and mk_pbank
   :header-rows: 1

   * - Unit
     - Port bits
     - Cell area after synthesis
     - Utilization
     - Die edge
     - Pin spacing
     - Pin slots
     - Slots taken
   * - ``mk_guard``
     - 4,620
     - 9,202 um2
     - 40 %
     - 155.7 um
     - two tracks
     - 6,424
     - 72 %
   * - ``mk_pbank``
     - 10,817
     - 9,217 um2
     - 30 %
     - about 179 um
     - one track
     - about 14,800
     - about 73 %

``mk_guard`` fits at the floorplan of ``syn/config.mk`` and has no config of
its own. At that floorplan ``mk_pbank`` would have about 6,400 slots two
tracks apart, and about 12,900 one track apart, which would take 84 % of the
edge beside logic at the usual density. ``syn/pnr/mk_pbank.mk`` therefore
places the pins one track apart on a die of 30 % utilization. Its 3,484
input bits and 7,333 output bits were counted on the netlist of ``make
synth-unit UNIT=mk_pbank``.

The flow of ``mk_guard`` ran on this machine (6 cores) beside a detailed
routing run, gate-level simulation and a CI test run, at a load average of 7
to 10. Synthesis gives 65,271 cells, as ``make synth-unit``. The table below
gives the time and peak memory of each step, from the last line of its log.

.. list-table:: Steps of mk_guard up to global routing, two threads
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
   * - synthesis (``1_1`` to ``1_synth``)
     - 5 min 18 s
     - 0.48 GB
   * - floorplan (``2_1`` to ``2_4``)
     - 1 min 50 s
     - 0.60 GB
   * - pin placement and global placement (``3_1`` to ``3_3``)
     - 9 min 4 s
     - 1.18 GB
   * - resizer (``3_4``)
     - 4 min 12 s
     - 0.84 GB
   * - detailed placement (``3_5``)
     - 4 min 54 s
     - 0.88 GB
   * - clock tree (``4_1``)
     - 14 min 17 s
     - 1.23 GB
   * - global routing (``5_1``)
     - 38 min 34 s
     - 2.04 GB

The design has 69,085 cells after the resizer and 88,621 after the clock
tree step, of which 483 are clock buffers and 18,657 hold buffers (cells
named ``hold*`` in the database). The flow's own count of hold buffers in
``4_1_cts.json`` reads 15, which is wrong. The hold repair of the clock tree
step did not complete (``RSZ-0066``). It started at -338.1 ps at 2,440
endpoints and stopped at -182.4 ps, and ``4_cts.odb`` timed with placement
parasitics has -130.8 ps of hold at the fast corner at 1,373 endpoints and
-181.2 ps at the slow corner at 1,025. The worst endpoints are the input
data registers of the out-of-band monitor (``u_oob.data_reg[0]``), fed from
``oob_data``. At the fast corner their data arrives at 176 ps, after the
minimum input delay of 93.75 ps from the ideal clock edge, and is required at
307 ps, the clock latency of the register plus its hold time. This is the
port budget of section 7.2.1 again. ``syn/constraint.sdc`` lists
``oob_data`` among the inputs driven by registers of another unit, and in
``mk_top`` those registers would be clocked late by the same tree. Setup at
the slow corner on the same database is -8.0 ps at 5 endpoints
(``u_resid.run_reg[3]``), against +4.3 ps in the flow's metrics of the step.

Global routing found no overflow on any layer, with 20.2 % of the routing
resources used (38.3 % of M2, 33.3 % of M3) and 550,108 um of wire after
the repairs. Pin access took 19 min 26 s of the step. With the global-route
parasitics, the repair of the step took setup from -137.1 ps at 124
endpoints to +0.1 ps, and hold from 369 endpoints to -31.6 ps, where it
stopped (``RSZ-0066``). The design has 89,513 cells after global routing.
The flow's report of the step (``5_global_route.rpt``) then gives a worst
setup slack of -0.71 ps at the slow corner (total -4.05 ps, 8 endpoints)
and a worst hold slack of -30.56 ps (total -33.98 ps, 4 endpoints), the
worst hold path from ``cfg_oob_thresh[21]`` to ``u_oob.gd_oob`` at the slow
corner. The database of the step, routed again
by ``global_route`` in OpenROAD without the flow's incremental routes and
timed with the global-route parasitics, gives setup at the slow corner of
-15.4 ps at 20 endpoints (``u_wdog.candidate_phi_reg``), hold at the fast
corner of -15.2 ps at 13 endpoints (worst ``u_oob.gd_oob``), and hold at
the slow corner of -33.0 ps at 2 endpoints. It holds 19,530 hold buffers and
483 clock buffers.

Detailed routing of ``mk_guard`` at about 0.28 MB per cell would need about
25 GB at the 89,513 cells after global routing, so it cannot run on a
machine of 23 GB as the run stands. The hold
buffers of the SDC artefact above are most of the growth from 69,085 cells.
The run goes on with ``make pnr-unit RUN=mk_guard NUM_CORES=4`` from the
worktree whose ``build/pnr/mk_guard/`` holds it.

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
and runs its test there. Rows run side by side, one on each core, and the
rows whose waiver names an equivalence proof start first, because the proof
is the longest step, followed by the others in order of their test's build
and run time in the baseline, longest first. Only a failing test run,
including its cycle watchdog, is a kill. A build error, a line that no longer
holds the old text, an empty test column, a test that fails on the clean tree
and a wall-clock time-out are reported and fail the target, and so do any
survivor without a waiver, more than two waived survivors and an equivalence
proof that does not pass. The
table of results is ``build/mutants/report.txt``.

9. Continuous Integration
=========================

``.ci/run`` checks that the tools are on the path, installs ``python3-venv``
only when the Python lacks it and ``ccache`` when it is missing, prints the
tool versions, runs ``make venv`` and then ``make -k ci``. A failed ``ccache``
install is reported and the run goes on without the cache, because the cache
changes the build time and nothing else.

The ``ci`` target runs test, lint, elab, formal and mutants side by side with
``make -k -O``, as many at once as half the cores (at least two, at most
five), and then coverage, which takes the runs of test. Make starts them in
that order, so on two cores test runs first beside lint, then beside elab and
formal, which use one thread each, and last beside mutants. Every check runs
even when another fails, and the output of each target is printed in one
piece when it ends. ``.ci/run`` prints the cache statistics and repeats the
test summary as its last line. The synthesis, layout and study targets are
not run in CI.

9.1 Build Time
--------------

Every Verilator build of a run compiles through ``ccache``. The Makefile sets
``OBJCACHE`` and ``CCACHE_DIR=build/ccache`` when ``ccache`` is on the path,
and ``CCACHE=`` on the make command line turns the cache off. The Verilator
run-time library is then compiled once for each set of flags instead of once
for each build, and a mutant build compiles only the C++ files that its fault
changes, because the clean build of the same testbench in the mutant baseline
comes first. A fresh clone starts with an empty cache.

``scripts/run_tests.py`` runs ``--binary`` in two steps, Verilator with
``--main --exe`` and the same flags, and then ``make -j 2`` on the makefile
that Verilator wrote. Verilator runs on one thread and holds one core of
``--jobs``, and so does the C++ build of a model that Verilator left in one
file (``VM_PARALLEL_BUILDS = 0``). A build of a split model holds two cores
while it compiles. The generated sources are the same as those of
``--binary``, and so is the binary at the same optimization, which was
checked file by file on the ``mk_gsi_stage`` testbench.

The models of the unit testbenches are compiled with ``OPT_FAST=-O0``, which
takes 60 to 75 percent of the time of ``-Os``, because a unit run takes
seconds. The top-level model keeps ``-Os`` (section 10.5).

``scripts/run_mutants.py`` runs one row on each core, because a row builds
and runs on one thread for most of its time. Rows with an equivalence proof
start first, and the others follow in order of the build and run time of
their test in the baseline, longest first.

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
other builds and synthesis runs shared it, with a load average of 15 to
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
     - stopped at 2.2 GB to free memory for other builds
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
time and memory figures, for all 13 unit runs above. The top-level
testbench was not compared in the two builds, because no second top-level
build was made.

10.3 Whole Run
--------------

``.ci/run`` was run on fresh clones with an empty ``HOME`` as listed below.
The machine was shared with a full ``make synth``, a layout run and other
builds, so the figures are upper bounds. On two cores the checks of ``ci``
ran one after the other at these commits.

.. list-table:: Whole CI runs
   :header-rows: 1

   * - Cores
     - Commit
     - Wall clock
     - Conditions and outcome
   * - 2
     - ``8a86a57``
     - 109 min (6,532 s)
     - ``taskset -c 0,1``, every other process kept off those two cores. Test
       49 min (top-level build 25 min, stage build 12 min), elab 3 min, formal,
       mutants (33 rows, 32 killed, 1 equivalent) and coverage passed. Lint
       failed on a width warning of ``mk_gsi_tap_sum.v`` that was fixed in the
       next commit
   * - 8
     - ``01dad1b``
     - 24 min (1,460 s)
     - fresh clone, empty ``HOME``. For its first 20 minutes the machine also
       ran ``make synth`` and layout runs, and then nothing else. Lint,
       test (79 runs, 13 known failures), elab, formal (8 runs), mutants
       (33 killed) and coverage passed
   * - 6
     - ``6582829``
     - not finished
     - beside the 2-core run and ``make synth`` on the same machine. The
       top-level build passed its 2,400 s limit, and the ``mk_calsched``
       proof passed the 600 s limit of that time. Unit tests, lint and elab
       passed (``mk_top`` 369 s, stage 659 s)
   * - 8
     - ``de623b8``
     - 37 min (2,205 s)
     - fresh clone, empty ``HOME``, with the split builds and compiler cache
       of section 10.5, beside one other top-level build and for its first
       20 minutes a layout run. Lint, test (81 runs, 13 known failures),
       elab, formal (8 runs), mutants (33 killed) and coverage (100% of
       lines and branches) passed, and the cache served 447 of 694 compiles
   * - 2
     - ``0d1668a``
     - 120 min (7,203 s)
     - ``taskset -c 0,1``, every other process of the machine kept on cores
       2 to 7, which ran other builds, synthesis and layout at a load average
       of 25 to 60 with less than 3 GB of free memory. Lint, test (79 runs, 13
       known failures), elab, formal (8 runs), mutants (33 killed) and
       coverage (the runs of test taken, 100% of lines and branches) passed.
       Venv and lint took 76 s, test 4,517 s (top-level build 2,995 s), elab
       573 s, formal 382 s, mutants 1,650 s and coverage 4 s, so the run
       took 3 s more than two hours. A first attempt lost its top-level build
       to a signal after 936 s, with the machine short of memory, and was
       started again
   * - 2
     - ``0952f7e``
     - 32 min (1,935 s)
     - ``taskset -c 0,1`` on a fresh clone with an empty ``HOME``, every
       other process of the machine kept on cores 2 to 7, which ran a layout
       and gate-level builds at a load average of 6 to 10. The RTL,
       testbench, model, scripts and Makefile are those of ``de623b8``, with
       the cuts of section 10.5. Lint, test (81 runs, 13 known failures),
       elab, formal (8 runs), mutants (33 killed) and coverage (100% of lines
       and branches) passed. Test took 1,763 s with the top-level build at
       1,226 s, and the run used 2,932 s of user and 209 s of system time
       with a peak of 3.3 GB in one process. The compiler cache started empty
       and served 461 of 694 compiles within the run
   * - 2
     - ``7fbdee1``
     - 40 min (2,423 s)
     - as the run above, beside a layout run of 15 GB and gate-level builds
       on cores 2 to 7, with the reference-term test, the target 3 flag
       checks and the wider register header test added since. Lint, test (82
       runs, 13 known failures), elab, formal (8 runs), mutants (33 killed)
       and coverage (100% of lines and branches, every test plan cover
       point) passed. The top-level build took 1,503 s, and the run used
       3,720 s of user and 240 s of system time
   * - 6
     - ``7cc2e53``
     - 27 min (1,632 s)
     - fresh clone, empty ``HOME``, no core pinning, beside two layout runs,
       runs to global routing and gate-level builds. Lint, test (82 runs,
       each of the 13 known failures compared with the model and counted
       as expected), elab, formal (8 runs), mutants (33 killed) and coverage
       (100% of lines and branches, every test plan cover point) passed.
       The run used 3,394 s of user and 227 s of system time with a peak of
       3.3 GB in one process
   * - 6
     - ``ae9f49f``
     - 23 min (1,408 s)
     - as the run above, beside a layout run and a gate-level build, on a
       commit whose files read by ``make ci`` are those of ``7cc2e53``. Every
       check passed with the same counts. The run used 3,259 s of user and
       220 s of system time with a peak of 3.3 GB in one process

The slang front end read ``mk_top.v`` alone in 417 s before the row tables of
``mk_gsi_tap_sum`` were built once per instance, and in 41 s after. ``make
elab`` went from 986 s to 232 s on a loaded machine.

10.4 Two-Core Time
------------------

The parts of ``make ci`` on two cores are listed below. The wall-clock column
is taken from the ``0d1668a`` run of section 10.3, and the processor times
(user and system) were measured with ``/usr/bin/time`` on cores 2 to 7 of the
same loaded machine, where the system share was high. The checks ran one
after the other at that commit.

.. list-table:: Parts of a two-core CI run at ``0d1668a``
   :header-rows: 1

   * - Part
     - Wall clock on two cores
     - Processor time
     - Conditions
   * - ``make venv`` and ``make lint``
     - 76 s
     - 29 s and 36 s
     - one thread each
   * - ``make test``
     - 4,517 s
     - see below
     - 79 runs, builds one at a time
   * - top-level build, Verilator
     - 140 s
     - 193 s
     - one thread, coverage flags
   * - top-level build, C++
     - 2,855 s
     - not measured
     - two files of 72 MB and 76 MB at ``-Os``, which ended after 17 min and
       47 min, two files of 69 MB and 74 MB at ``-O0``, five run-time files
   * - top-level runs
     - 1.6 s to 46 s each
     - 277 s in the simulator
     - 56 runs, ``dv/tb/check.py`` not included
   * - ``mk_gsi_stage`` unit build
     - 331 s
     - 122 s without coverage
     - coverage flags in the run
   * - other unit builds, 10
     - 10 s to 356 s each
     - 16 s to 69 s each without coverage, 29 s to 287 s with it
     - 21 unit runs take 13 s in the simulator
   * - coefficient check, model tests
     - 22 s, 135 s
     -
     - one thread each
   * - ``make elab``
     - 573 s
     - 219 s
     - one thread (section 10.2)
   * - ``make formal``
     - 382 s
     - 417 s
     - eight proofs one after the other, one thread
   * - ``make mutants``, baseline
     - 397 s
     - 458 s
     - ten plain builds, sum of their processor times
   * - ``make mutants``, rows
     - 1,253 s
     - 1,521 s
     - 33 plain builds, each row counted with the build of its test
   * - ``make coverage``
     - 4 s
     -
     - one thread, runs taken from test

Most of the time goes into C++ compiles. Verilator, every unit compile of one
file, elab, formal, lint and the model tests use one thread, and at this
commit a mutant row ran alone on two cores, so one core was idle for much of
the run.

10.5 Cuts
---------

The cuts below keep every test, seed, proof, mutant row, coverage point and
lint step. The cache and the optimization levels were measured on the same
piece before and after, as processor time on cores 2 to 7. The other cuts
change only the order of the work, so they save wall clock and no processor
time, and they were not measured on two cores.

.. list-table:: Build-time cuts
   :header-rows: 1

   * - Cut
     - Measurement
     - Kept
   * - Compiler cache for the run (section 9.1)
     - The run-time library costs 11.3 s in every plain build and is compiled
       once. The mutant baseline of ``mk_pbank`` with three of its rows took
       109.5 s instead of 177.5 s. Every row was killed as before
     - yes
   * - Verilator and C++ compile as separate steps (section 9.1)
     - Same sources and binary as ``--binary`` on ``mk_gsi_stage``. The second
       core takes other work during the Verilator step (140 s for the
       top level) and during every compile of one file
     - yes
   * - Unit models at ``-O0``
     - ``mk_gsi_stage`` plain build 76.3 s instead of 122.3 s, its three runs
       1.5 s instead of 0.9 s in the simulator. The coverage model of
       ``mk_calsched`` 47 s instead of 63 s
     - yes, unit testbenches only
   * - Unit models at ``-O1``
     - ``mk_gsi_stage`` plain build 111.4 s instead of 122.3 s. The
       ``mk_calsched`` coverage model 52 s
     - no, ``-O0`` saves more
   * - One mutant row on each core (section 9.1)
     - A row spends all but a few seconds in Verilator and in compiles of one
       or two files
     - yes
   * - Two checks side by side on two cores (section 9)
     - lint, elab and formal use one thread
     - yes
   * - Top-level model at ``-O0``
     - The two ``-Os`` files of the top-level model compiled at ``-O0`` in
       238 s of processor time, against 17 min and 47 min of wall clock at
       ``-Os`` in the run of section 10.3. The runs then took 5 to 11 times
       longer in the simulator (``smoke`` 10.0 s against 0.9 s,
       ``target3_robustness_seed2`` 43.8 s against 8.0 s, ``guard_drift``
       49.2 s against 4.8 s), about 30 min more over the 56 runs
     - no, ``-O1`` was not measured

The present flow was measured on two cores at ``0952f7e`` in 32 min (section
10.3), below the estimate that was made before that run. The estimate started from the parts of the ``0d1668a`` run above, on
cores as loaded as those. That run took 7,203 s, and for about 3,570 s of it
one of the two cores was idle while a single thread ran (lint, Verilator, the
last 748 s of the top-level compile, compiles of one file, elab, formal, the
mutant baseline and rows). Two checks side by side, the split build and one
mutant row per core give that time to other work. The cache and the unit
models at ``-O0`` take about 1,650 s of processor time off the builds (the
run-time library of 53 builds, the unchanged files of 33 mutant builds and a
quarter to two fifths of every unit compile). The work left fills two cores
for about 4,590 s, and coverage adds 4 s at the end, so the estimate is about
77 min against 120 min. The longest chain, the top-level build (140 s and
then 2,836 s for its larger ``-Os`` file) with its runs, is shorter than that.
The estimate assumed that both cores stay busy and rested on processor times
taken under load. The measured run is shorter mostly because its machine was
less loaded, so its top-level build took 1,226 s against 2,995 s.

11. Gate-Level Simulation
=========================

The synthesized netlists are simulated in two ways, outside CI. ``make gate``
builds the top-level testbench under Verilator with netlists in place of
their RTL and compares every beat of each test with the bit-accurate model.
``make gate-reset`` starts each unit netlist in Icarus with every flop and
macro word unknown, lets its valid inputs rise over unknown data after reset
and checks that its control outputs stay known. Both read the netlists that ``make synth`` (or ``make synth-unit``)
writes, so synthesis runs first. Results go to ``build/gate/``.

11.1 Netlists and Models
------------------------

The netlists are taken from the places listed below. ``GATE_NETLISTS`` takes
``unit=path`` pairs for any other netlist, for example the final netlist of a
layout run.

.. list-table:: Netlists of the gate-level runs
   :header-rows: 1

   * - Unit
     - Netlist
   * - every unit of ``make synth-unit``
     - ``build/syn/unit/<unit>/results/asap7/<unit>/base/1_2_yosys.v``
   * - ``mk_gsi_stage`` and its kept modules
     - ``build/syn/stage/results/asap7/mk_gsi_stage/base/1_2_yosys.v``
   * - glue of ``mk_top``
     - ``build/syn/glue/results/asap7/mk_top/base/1_2_yosys.v``

Before each run, ``gate.mk`` computes the digest of the present sources and
flow settings of every unit by the recipe that ``make synth`` uses for its
``rtl_state.txt``. A netlist is used only when the digest stored beside it is
the same. A netlist without a stored digest is used only when no source it
was built from is newer than it. A missing or different netlist is reported
as not run and fails the target. The glue digest covers every unit source
(section 6.1), so after any RTL change the glue is mapped again by ``make
synth-glue-netlist`` before it is simulated.

The cells are simulated with the five behavioral files of the ASAP7 PDK in
``$(FLOW_HOME)/platforms/asap7/verilog/stdcell`` (``AO``, ``INVBUF``, ``OA``,
``SEQ`` and ``SIMPLE``), read where they lie. Their flops are user-defined
primitives, which start unknown in Icarus. Verilator 5.052 runs the flop
primitive with a scheduling fault, so ``make gate`` replaces the ``SEQ`` file
by ``dv/gate/asap7_dff_verilator.v``, a model of ``DFFHQx4_ASAP7_75t_R``, the
only flop cell of the netlists, and ``gate.py sim --pdk-flops`` keeps the
PDK primitives. With the primitives, the ``mk_pbank`` netlist wrote its bank
entries one item late under Verilator, in ``top.smoke`` and in a side-by-side
run of its RTL and netlist on one random stimulus, while Icarus found the
netlist equal to the RTL on the same bench (19 and 17 commits, 156,000 output
samples each). With the model, Verilator found it equal as well. A netlist
that uses any other flop cell does not build under Verilator. Specify blocks
are ignored, so both simulations have zero delay. The register-file macros
use ``dv/sim_models/fakeregfile_64x64.v``.

11.2 Beat-for-Beat Runs
-----------------------

``make gate`` writes a copy of ``dv/tb/files.f`` for each build, without
every RTL file that defines a module of the netlist and without the checkers
bound to those modules, because they read internal signals that a flat
netlist no longer has. It adds the cell models and the netlists and builds
with the flags of ``make test`` without coverage, plus ``--timescale
1ns/1ps`` for the netlists, which carry no timescale, and ``-CFLAGS -O0``.
Without C++ optimization a build of the testbench with one netlist took 9 to
14 minutes in earlier runs, against 31 to 47 minutes at ``-Os``, and a
test runs for less than a minute. Verilator keeps the whole design in memory
while its ``--build`` step runs the compiler, so ``gate.py`` runs Verilator
without it and then the generated makefile (``compile.log``). The peak
memory of a build is therefore that of Verilator alone or of the largest
compiler process, whichever is larger. Each test of
``GATE_TESTS`` then runs and is checked by ``dv/tb/check.py`` as in ``make
test``, so every beat, strobe, DAC word and APB response is compared with the
bit-accurate model, and ``irq`` in every cycle out of reset.

The default tests are listed below. ``bandwidth`` is the shortest test that
runs the bandwidth model in auto mode until the estimator converges. The
``est_*_band`` runs are as long, but they are known failures, because the
estimator does not reach the target 2 error within their 20,000 samples, and
``target4_latency`` holds each mode for 12 clocks only.
``apb_read_timing`` raises ``irq`` from three causes, reads ``IRQ_STATUS``
before and after its clears and checks the port while the overflow bit is
set. ``backpressure`` is shorter (1,732 cycles) and also raises and clears
the overflow interrupt, but it never reads ``IRQ_STATUS``.

.. list-table:: Tests of GATE_TESTS
   :header-rows: 1

   * - Test
     - Cycles out of reset
     - Exercised at gate level
   * - ``smoke``
     - 1,632
     - timing model in manual mode, staged parameters equal to the plant
   * - ``mode_change``
     - 1,600
     - timing model in auto mode, iteration count, form, Msigma and
       parameter control changed under traffic
   * - ``bandwidth``
     - 5,772
     - bandwidth model in auto mode for 4,000 clocks and then in manual
       mode, so the bandwidth table of ``mk_bweq`` and the bandwidth path of
       ``mk_farrow_est``
   * - ``apb_read_timing``
     - 2,455
     - every ``IRQ_ENABLE`` bit set, ``irq`` raised seven times by the
       acquisition, overflow and commit-done bits and cleared six times by
       writes of ``IRQ_STATUS``, reads in the setup cycle after a write

Each word of ``GATE_UNITS`` is one Verilator build, and units joined by ``+``
share it, with the rest of the design in RTL. A build needs about 2.3 GB
plus 20 KB per gate cell, so the whole design (about 12.6 million cells with
six stages) is never one build. The entries of ``GATE_UNITS`` are listed
below.

.. list-table:: Entries of GATE_UNITS
   :header-rows: 1

   * - Entry
     - Netlist in the build
   * - ``mk_<unit>``
     - the unit netlist, in place of every instance of the unit
   * - ``glue``
     - the netlist of ``mk_top``, which holds only the unit instances, the
       parameters of the stage instances and their wires
   * - ``stage.top``
     - the own module of the stage netlist (20,054 cells) in stage 1, with
       its kept modules in RTL
   * - ``stage.agsi``
     - the kept aGSI module in ``u_stage_1.agsi_i``
   * - ``stage.pass1_0`` to ``stage.pass1_2``
     - the kept Pass 1 slot module in ``u_stage_1.g_pass1[<slot>].pass1_i``
   * - ``stage.pass2``
     - the kept Pass 2 lane module in ``u_stage_1.g_pass2[0].pass2_i``

A stage netlist has 1,983,885 cells, so the stage runs one kept module at a
time. For a kept module, ``gate.py`` copies that module out of the stage
netlist under a plain name and writes a copy of ``rtl/mk_gsi_stage.v`` in
which the one instance becomes an if-generate that picks the netlist module
in stage 1 and the RTL module in every other stage and lane. The Pass 2 lane
module is the same for all sixteen lanes, so lane 0 takes it. For
``stage.top``, ``gate.py`` renames the RTL stage, adds a module
``mk_gsi_stage`` with the same parameters and ports that picks the netlist
in stage 1 and the RTL stage elsewhere, and gives every kept module name of
the netlist a module that holds the RTL module with the parameters of the
stage. The checker bound to ``mk_gsi_stage`` stays in every stage run. The
table of each run is merged into ``build/gate/sim_table.txt`` and
``build/gate/sim_results.json``, one row per entry.

11.3 X-Start Reset Check
------------------------

``make gate-reset`` runs each netlist of ``GATE_RESET_UNITS`` alone in
Icarus, with every flop and macro word unknown at the start. The whole of
``mk_top`` is not run in Icarus, because one stage in RTL did not finish
compiling within five minutes, and the stage netlist is not run whole,
because the Icarus compiler passed 10 GB within one minute on it. The bench
``dv/gate/tb_gate_reset.v`` includes ``gate_unit.vh``, which
``dv/gate/gate.py`` writes into the run folder from the netlist ports and
``dv/gate/reset_ports.txt``. Every bit of every port except ``clk`` and
``rst_n`` must have exactly one row in that file, or the run fails. The
roles of the rows are listed below.

.. list-table:: Port roles of the reset check
   :header-rows: 1

   * - Role
     - Port
     - Drive or check after reset
   * - ``check``
     - output
     - known in every cycle, or with ``when <valid>`` in every cycle in
       which the valid output bit of its bit group is high (``when
       |<valid>``, any bit of the valid output)
   * - ``apb``
     - APB port of ``mk_regs``
     - driven by the APB master of the bench, ``PRDATA`` known at the end
       of every read
   * - ``data``
     - either
     - an input is driven X and an output is not checked, for the reason
       given in the row
   * - ``valid``
     - input
     - high in 3 of 4 cycles, at random, from the second cycle after reset
       (from the first for a top-level input), or with ``low <N>`` from
       cycle N, the first cycle after reset being cycle 0 (``low 0``, from
       the first reset edge)
   * - ``strobe``
     - input
     - low for 256 cycles, then high in 1 of 32 cycles
   * - ``config``
     - input
     - the register's reset value, then a new value in 1 of 512 cycles,
       within the range the row gives
   * - ``known``
     - input
     - a new value in every cycle, or with ``when <valid>`` a new value in
       the cycles in which the named valid input bit is high and X in all
       others
   * - ``sample``
     - input
     - a new value in every cycle

Every input row other than ``data`` names its source, which must be a
checked output of another unit (qualified by a valid bit only where the
input is) or a port of ``mk_top``. The data rows are the sample buses, the
correction coefficients of the datapath units and the clip flags of the
tags (bits 43:28 after ``mk_ogcorr``, TUSER bits 31:16), which are set from
the sample values. The checked outputs are every tag valid bit and the rest
of the tag, the valids, strobes, counters, status, configuration and
commands that pass between units, the reserved-slot lanes and phases while
their valid is high, the estimator and bank parameters, ``cal_inject``,
``cal_dac_word``, ``irq``, ``s_apb_pready``, ``s_apb_pslverr`` and the read
data.

A ``sample`` row is the one place where the chain of checks is open. The
guard decides on the out-of-band power of the samples, and the estimator
error, state and clamps follow the reserved sample codes, so their control
state is known only with known samples. ``mk_nlms`` therefore takes
``fe_slot_code`` and ``mk_guard`` takes ``oob_data`` as known values,
although their sources are data. ``mk_farrow_est`` takes the slot lanes and
phases in every cycle, because the guard qualifies them one cycle later as
``gd_slot_accept``, and ``mk_nlms`` takes ``fe_read_lane`` in every cycle,
because it reads its state with that lane two cycles before
``fe_slot_use``.

Each netlist runs once with a reset of one clock edge and once with four.
The Interface Specification, section 7, gives no minimum length, and one
edge is the hardest case, because a flop without reset in a pipeline is then
loaded from inputs that were still unknown. Four edges are what the
top-level testbench applies. Inputs from other units are X until the first
edge, because their sources are registers that the same edge resets, and
then take their reset-phase values (valids and strobes low, configuration at
its reset value). A valid from another unit also stays low in the first
cycle after reset, because its register was loaded by the last reset edge,
unless its row gives another hold (below).
Top-level inputs stay X through the reset, because the block ignores them
there. After reset the valid inputs rise over unknown data as listed above. ``mk_regs`` is driven by an APB master
that first reads every register of the map once and then makes random reads
and writes, including unmapped addresses, with an unknown bus between
transfers. The strobes stay low for the first 256 cycles, so that a sticky
status bit left unknown is read before an event sets it.

A valid row that ends with ``low <N>`` holds its input low in the first N
cycles after reset, with N read from the reset stages in front of the
producing output. ``fe_slot_use`` of ``mk_nlms`` has ``low 5``, because
``gd_slot_accept`` is low in cycle 0 and passes four reset stages in
``mk_farrow_est``. ``sched_slot_valid`` of ``mk_ingest`` has ``low 0``,
because the reset entry of ``mk_calsched`` holds the first reserved slot, so
the valid can be high during reset and in cycle 0.

A hold of one or more cycles is checked rather than assumed. ``gate.py``
takes the unit output that drives the input from the port wiring of
``rtl/mk_top.v`` and refuses a row that names another source. The run of
that unit then fails when the output is high or unknown after any reset edge
but the last, or in any of the first N cycles after reset, and its ``TEST
PASSED`` line counts these samples as hold samples. The other valids that
``mk_ingest``, ``mk_guard`` and ``mk_nlms`` pass to other units carry ``low
1``, so their low first cycle is checked as well. The tag valid bits that
come from ``mk_ogcorr``, the stage or ``mk_bweq`` carry no ``low`` row, so
their low first cycle rests on the reasoning above. ``GATE_RESET_PORTS``
names another port role file, for example a scratch copy with a longer hold.

Before the first edge every reset flop (a flop whose D pin is driven, directly
or through buffers and inverters, by a gate with ``rst_n``, or a buffered or
inverted copy, as an input) and at
least one checked output must be unknown, or the run fails, because a start
that is not X proves nothing. Every reset flop must be known in the first
cycle after reset. Later cycles do not check them, because some reset flops
load data registers, which are not reset. The checked outputs are then
sampled 2 ns before every edge for the number of cycles that the
``cycles`` row of the unit gives. That number covers the depth of the unit,
the longest path from a control register to a checked output including its
timers, plus the 256 quiet cycles and the mean wait of 512 cycles for a
configuration write. The depths and run lengths are listed below.

.. list-table:: Depth and run length of each unit
   :header-rows: 1

   * - Unit
     - Depth in clocks
     - Cycles run
   * - ``mk_ingest``
     - 5 (lane delay 3, two stages)
     - 1,024
   * - ``mk_calsched``
     - 128 (lead delay line 63, lead drain 63, two registers)
     - 1,024
   * - ``mk_ogcorr``
     - 2
     - 512
   * - ``mk_gsi_stage``
     - 39 (latency 16, window-invalid history 23)
     - 512
   * - ``mk_bweq``
     - 10 (latency 6, valid history 4 blocks)
     - 512
   * - ``mk_axis_out``
     - 65 (FIFO of 64 entries, output register)
     - 1,024
   * - ``mk_guard``
     - 529 (watchdog window up to 511 in the check, event latency 18)
     - 2,048
   * - ``mk_farrow_est``
     - 277 (pass hold 272, five-stage slot pipeline)
     - 1,024
   * - ``mk_nlms``
     - 20 (update pipeline and busy flags)
     - 1,024
   * - ``mk_pbank``
     - 1,280 (commit timer 1,024 at reset and up to 511 in the check, hold-off
       128, commit of sixteen lanes)
     - 2,048
   * - ``mk_regs``
     - about 150 (one read of every register)
     - 2,048

The stage is checked as its own module with every kept module replaced by a
module whose outputs are always X. The kept modules hold only datapath
without reset, and the tags and their valid bits are made in the stage's own
module, so a valid bit that is known with X from every kept module does not
depend on them. The glue holds no cells, so its check reads the netlist of
``mk_top``. Every driven input bit of every unit instance must be wired to
the output bit its row names, that output bit must be checked by its own
unit (or be data for a ``sample`` row), and every control bit of the
top-level outputs must come from a checked unit output. This closes the
chain of the per-unit checks.

``make gate-reset-break`` shows which missing resets the check finds. It
applies each row of ``dv/gate/reset_breaks.txt`` (``GATE_BREAKS``, default
all) to a scratch copy of one netlist under ``build/gate/reset``, ties the
reset input of the gate in front of the named flop to its inactive level
and runs the check on the copy. A removal is found when the check fails
with an unknown output. The removals are deliberate test bugs, and none is
applied to a netlist that any other target reads. The target fails when any
removal is missed.

11.4 Results
------------

The runs of the present flow are listed first. They were made on clones of
commit ``0952f7e``, whose RTL is that of ``de623b8``, with the netlists of
``make synth-unit`` (section 6.6) and ``make synth-glue-netlist``. Each
netlist is named by the digest that the flow stores beside it in
``netlist_digest.txt``, every digest equals that of the sources, and both
tests ran with seed 1 (``make gate GATE_UNITS=<entry>``). The machine was
shared with a layout run and other gate-level builds at a load average of 6
to 10, and the builds ran at most three at a time.

.. list-table:: Gate-level runs of the present flow
   :header-rows: 1

   * - Entry
     - Netlist digests
     - Verilator build
     - ``top.smoke``
     - ``top.mode_change``
   * - ``glue+mk_ingest+mk_calsched+mk_axis_out``
     - glue ``859d3184d8``, ``mk_ingest`` ``e8b0749680``, ``mk_calsched``
       ``a717c0f965``, ``mk_axis_out`` ``2772090bd9``
     - 19,889 cells, Verilator 185 s and 2.8 GB, C++ 128 s and 2.3 GB
     - exact match, 3,215 records
     - exact match, 3,110 records
   * - ``mk_ogcorr+mk_regs``
     - ``mk_ogcorr`` ``fec5e422c4``, ``mk_regs`` ``46ca5c70a4``
     - 58,653 cells, Verilator 273 s and 3.3 GB, C++ 169 s and 2.7 GB
     - exact match
     - exact match
   * - ``mk_farrow_est``
     - ``fad4ba7928``
     - Verilator 642 s and 5.1 GB, C++ 282 s and 2.8 GB
     - exact match
     - exact match
   * - ``mk_nlms``
     - ``b6991e44f0``
     - Verilator 662 s and 8.7 GB, C++ 340 s and 3.8 GB
     - exact match
     - exact match
   * - ``mk_bweq``
     - ``6e56c4359e``
     - Verilator 2,136 s and 6.3 GB, C++ 408 s and 3.1 GB
     - exact match
     - exact match
   * - ``mk_guard``
     - ``b8ac2f26bf``
     - Verilator 283 s and 3.5 GB, C++ 148 s and 2.5 GB
     - exact match
     - exact match
   * - ``mk_pbank``
     - ``a6847b85a1``
     - Verilator 367 s and 3.4 GB, C++ 245 s and 2.4 GB
     - exact match
     - exact match
   * - ``stage.agsi`` (177,410 cells in ``u_stage_1.agsi_i``)
     - stage ``c36e7e5343``
     - Verilator 2,471 s and 6.6 GB, C++ 391 s and 2.9 GB
     - exact match
     - exact match
   * - ``stage.pass1_0`` (102,029 cells in Pass 1 slot 0 of stage 1)
     - stage ``c36e7e5343``
     - Verilator 904 s and 5.0 GB, C++ 266 s and 2.7 GB
     - exact match
     - exact match
   * - ``stage.pass1_1`` (102,119 cells in Pass 1 slot 1 of stage 1)
     - stage ``c36e7e5343``, run at commit ``d666040``
     - Verilator 376 s and 5.0 GB, C++ 197 s and 2.8 GB
     - exact match
     - exact match
   * - ``stage.pass1_2`` (75,793 cells in Pass 1 slot 2 of stage 1)
     - stage ``c36e7e5343``, run at commit ``d666040``
     - Verilator 267 s and 4.1 GB, C++ 132 s and 2.9 GB
     - exact match
     - exact match
   * - ``stage.pass2`` (94,155 cells in Pass 2 lane 0 of stage 1)
     - stage ``c36e7e5343``, run at commit ``d666040``
     - Verilator 282 s and 4.4 GB, C++ 150 s and 2.8 GB
     - exact match
     - exact match
   * - ``stage.top`` (20,054 cells, own module of the stage in stage 1)
     - stage ``c36e7e5343``, run at commit ``d666040``
     - Verilator 338 s and 4.4 GB, C++ 201 s and 2.4 GB
     - exact match
     - exact match

The notes below go with the table.

* Each test compares every beat, strobe, DAC word and APB response with the
  model, and ``irq`` in every cycle (1,632 and 1,600 cycles). ``irq`` is
  never high in either test. The runs of the next table raise it.
* ``top.smoke`` and ``top.mode_change`` run the timing model, and
  ``top.smoke`` runs in manual mode, so the bandwidth table of ``mk_bweq``,
  its window-invalid tag logic and the bandwidth path of ``mk_farrow_est`` are
  not exercised by these two tests. ``top.bandwidth`` was therefore also run on
  the built ``mk_farrow_est`` and ``mk_bweq`` models, and ``top.converge`` on
  the ``mk_farrow_est`` model, each checked by ``dv/tb/check.py``, by a
  script outside the make targets. All three matched the model exactly
  (11,545 records for ``bandwidth``, 7,495 for ``converge``).
* Verilator's inlining step takes a time that grows with the square of the
  number of instances of one cell, and the first build of the ``mk_nlms``
  netlist was stopped after 26 minutes in that step. ``make gate`` now gives
  the simulator a copy of each netlist in which every further 500 instances
  of a cell use a numbered copy of the same cell model (562 copies for
  ``mk_nlms``). The logic, the models and the comparison are unchanged.
* The build memory follows the rule of section 11.2 within 0.6 GB
  (``mk_nlms`` 8.7 GB against 8.1 GB, ``mk_bweq`` 6.3 GB against 5.9 GB).
* ``make synth-glue-netlist`` peaked at 2.4 GB in its first step, where slang
  reads the whole file list.
* ``make synth-glue-sta`` was not run.

The runs below take the tests of ``GATE_TESTS`` at their present default
(section 11.2), so they add ``top.bandwidth`` and ``top.apb_read_timing`` to
the two tests above. They were made on commit ``d666040``, whose RTL is that
of ``0952f7e``, with the netlists of the table above, each taken by its
stored digest, and seed 1 (``make gate GATE_UNITS=<entry>``). The
``mk_farrow_est`` and ``mk_bweq`` runs also took ``top.soak``
(``GATE_TESTS='smoke mode_change bandwidth apb_read_timing soak'``). The
builds ran one at a time, with a layout run and other gate-level builds on
the machine. Each test cell gives the outcome and the run time. Every run of
a test compared the same records, which the first row gives.

.. list-table:: Gate-level runs with the bandwidth and interrupt tests
   :header-rows: 1

   * - Entry
     - Netlist digests
     - Verilator build
     - ``top.smoke`` and ``top.mode_change``
     - ``top.bandwidth``
     - ``top.apb_read_timing``
   * - ``glue+mk_ingest+mk_calsched+mk_axis_out``
     - glue ``859d3184d8``, ``mk_ingest`` ``e8b0749680``, ``mk_calsched``
       ``a717c0f965``, ``mk_axis_out`` ``2772090bd9``
     - 19,889 cells, Verilator 208 s and 2.8 GB, C++ 148 s and 2.2 GB
     - exact match, 3,215 and 3,110 records, 8.0 s and 5.4 s
     - exact match, 11,545 records, 17.5 s
     - exact match, 5,331 records, 11.7 s
   * - ``mk_ogcorr+mk_regs``
     - ``mk_ogcorr`` ``fec5e422c4``, ``mk_regs`` ``46ca5c70a4``
     - 58,653 cells, Verilator 309 s and 3.3 GB, C++ 171 s and 2.8 GB
     - exact match, 5.6 s and 5.4 s
     - exact match, 25.7 s
     - exact match, 13.7 s
   * - ``mk_guard``
     - ``b8ac2f26bf``
     - 65,271 cells, Verilator 239 s and 3.5 GB, C++ 121 s and 2.7 GB
     - exact match, 7.0 s and 3.0 s
     - exact match, 10.5 s
     - exact match, 4.1 s
   * - ``mk_pbank``
     - ``a6847b85a1``
     - 67,416 cells, Verilator 236 s and 3.4 GB, C++ 144 s and 2.5 GB
     - exact match, 3.2 s and 6.8 s
     - exact match, 15.3 s
     - exact match, 8.9 s
   * - ``mk_farrow_est``
     - ``fad4ba7928``
     - 123,955 cells, Verilator 336 s and 5.1 GB, C++ 205 s and 2.8 GB
     - exact match, 9.7 s and 7.9 s
     - exact match, 31.7 s
     - exact match, 12.2 s
   * - ``mk_bweq``
     - ``6e56c4359e``
     - 178,543 cells, Verilator 487 s and 6.3 GB, C++ 340 s and 3.1 GB
     - exact match, 14.5 s and 16.1 s
     - exact match, 55.4 s
     - exact match, 26.3 s
   * - ``mk_nlms``
     - ``b6991e44f0``
     - 291,874 cells, Verilator 708 s and 8.4 GB, C++ 309 s and 3.8 GB
     - exact match, 11.8 s and 13.9 s
     - exact match, 58.6 s
     - exact match, 26.7 s
   * - ``stage.top``
     - stage ``c36e7e5343``
     - 20,054 cells, Verilator 223 s and 2.7 GB, C++ 189 s and 2.4 GB
     - exact match, 10.4 s and 9.5 s
     - exact match, 36.8 s
     - exact match, 14.8 s

The notes below go with the table.

* Every run compared ``irq`` with the model in 5,772 cycles of
  ``top.bandwidth``, where it stays low, and in 2,455 cycles of
  ``top.apb_read_timing``, where it is high in 2,089. There it rises seven
  times, from the acquisition, overflow and commit-done bits, and falls six
  times after writes of ``IRQ_STATUS``. The test also reads ``IRQ_STATUS``
  around the overflow clears and checks the port while the overflow bit is
  set.
* ``top.bandwidth`` runs the bandwidth model in auto mode for 4,000 clocks,
  in which the estimator converges, and then in manual mode with the plant's
  parameters. The estimated state is committed every 256 clocks and read
  through APB, so a fault in the bandwidth path of ``mk_farrow_est`` or in
  the bandwidth table of ``mk_bweq`` changes compared records.
* In ``top.bandwidth`` the window-invalid term of ``mk_bweq`` (bandwidth model
  and an invalid block in the equalizer window) is set in one block only, and
  the stages flag that block as well, so the term cannot be seen on its own.
  The timelines of every test of ``dv/tb/tests``, taken from a ``make test``
  run of the same testbench and RTL, were replayed through the bit-accurate
  model by a script outside the make targets, with the stage and equalizer
  terms counted apart. The
  equalizer term alone was set only in ``top.soak`` at seed 1 (6 blocks), and
  with the term removed from the model 3 of its beats differ, while every
  other test gives the same records. ``top.soak`` was therefore added to the
  ``mk_farrow_est`` and ``mk_bweq`` runs.
* ``top.soak`` matched the model exactly on the ``mk_farrow_est`` netlist
  (22,331 records, 76.8 s) and on ``mk_bweq`` (115.3 s). It runs the
  bandwidth model in 2,888 valid blocks, resets three times under traffic,
  and raises ``irq`` 32 times from all nine ``IRQ_STATUS`` bits (high in
  8,544 of 12,992 cycles).
* The run times are those of the simulation alone, without the check. An
  entry took from 385 s (``mk_guard``) to 1,055 s (``mk_bweq``) of wall
  time, of which the build took 355 s to 827 s and the simulations 25 s to
  228 s. The checks took the rest.
* Verilator took 487 s on ``mk_bweq`` here against 2,136 s in the table
  above, on the same netlist. The cause was not looked into.
* The ``stage.top`` run of the first table read the whole stage netlist
  into its build besides the own module, because ``gate.py`` named the
  netlist twice and took it out once. Verilator keeps the first of two
  definitions of a module, so the own module and the RTL stand-ins were in
  force, and the build reported six duplicate-module warnings. ``gate.py``
  now names the netlist only through the own module, and the ``stage.top``
  row of this table is the run after that change, without the warnings and
  at 2.7 GB against 4.4 GB.

The table below holds the runs of an earlier flow. They were measured by
``make gate`` and ``make gate-reset`` on the netlists of one ``make synth``
run of the RTL of that time, with ``mk_axis_out`` synthesized again after
its ``TUSER`` reset change. The memory is the peak of the Verilator process.
Rows marked as an earlier run come from the netlists of ``make synth-unit``
that are identical to these files, built with the PDK flop primitives and
``-Os``.

.. list-table:: Gate-level results of the earlier flow
   :header-rows: 1

   * - Netlist
     - Cells
     - Verilator build
     - ``smoke`` and ``mode_change``
   * - ``mk_ingest``
     - 4,692
     - earlier run, alone, 31 min, 2.5 GB
     - exact match, 3,215 and 3,110 records
   * - ``mk_calsched``
     - 9,809
     - earlier run, with ``mk_axis_out``, 23 min, 2.6 GB
     - exact match
   * - ``mk_axis_out``
     - 2,949
     - with the glue, ``mk_ingest`` and ``mk_calsched``, 1.8 GB
     - ``smoke`` exact match, ``mode_change`` see the glue
   * - ``mk_ogcorr``
     - 29,157
     - earlier run, with ``mk_regs``, 47 min, 3.5 GB
     - exact match
   * - ``mk_regs``
     - 28,042
     - earlier run, with ``mk_ogcorr``
     - exact match
   * - ``mk_pbank``
     - 67,416
     - alone, 570 s, 3.4 GB
     - exact match (with the PDK flop primitives, 1,357 beats of ``smoke``
       differed, see 11.1)
   * - ``mk_guard``
     - 63,652
     - alone, 584 s, 3.6 GB, PDK flop primitives
     - exact match
   * - ``mk_farrow_est``
     - 123,955
     - not run, the build was stopped twice for lack of memory
     - not run
   * - ``mk_nlms``
     - 231,303
     - not run
     - not run
   * - ``mk_bweq``
     - 178,543
     - not run
     - not run
   * - stage, own module (``stage.top``)
     - 20,054
     - 526 s, 4.3 GB
     - exact match
   * - stage, Pass 2 lane (``stage.pass2``)
     - 94,155
     - in lane 0 of stage 1, 831 s, 4.2 GB
     - exact match
   * - stage, aGSI (``stage.agsi``)
     - 177,410
     - not run
     - not run
   * - stage, Pass 1 slot 2 (``stage.pass1_2``)
     - 75,793
     - in slot 2 of stage 1, 693 s, 3.9 GB
     - exact match
   * - stage, Pass 1 slots 0 and 1
     - 102,029 and 102,119
     - not run
     - not run
   * - glue of ``mk_top``
     - 0
     - with ``mk_ingest``, ``mk_calsched`` and ``mk_axis_out``, 1.8 GB
     - ``smoke`` exact match, ``mode_change`` 339 beats differ (see below)

The notes below go with the table.

* The glue netlist of the earlier flow instantiated the six stages without
  the ``STAGE`` parameter, because the black boxes were read from
  ``boundary.v``, which declares no parameters. Every stage then ran as
  stage 1, so with one to five iterations the stages above the count were
  not bypassed. In ``top.mode_change`` exactly the beats of the 3, 5 and 2
  iteration phases differed, by one LSB at reconstructed lanes. The present
  glue flow (section 6.1) keeps the parameter.
* The glue build reused the Verilator output of an attempt that was stopped
  for lack of memory during its C++ build, so its time is that of the C++
  build alone (142 s).
* The ``mk_nlms`` and ``mk_farrow_est`` netlists are of the committed RTL. A
  change of their sources makes the digest check refuse them until ``make
  synth-unit`` runs again.

The X-start results of the present flow below were measured by ``make
gate-reset`` and ``make gate-reset-break`` on the netlists of section 6.6,
with resets of one and four edges. During the runs the check was changed to
pass buffers and inverters between a reset gate and the D pin of its flop,
and to read a netlist one module at a time, because the present netlists put
a buffer or an inverter there at some flops and ``mk_nlms`` keeps its loops
as modules with reused net names. The rows of ``mk_ingest``,
``mk_calsched``, ``mk_axis_out``, ``mk_ogcorr``, ``mk_regs``,
``mk_farrow_est``, ``mk_nlms`` and ``mk_guard`` were measured again at
commit ``d6e63f4`` with the held valids of section 11.3, on the same netlists
(``mk_farrow_est`` ``fad4ba7928``, ``mk_nlms`` ``b6991e44f0``, ``mk_guard``
``b8ac2f26bf``), and their reset flops were counted by the final check. The
reset flops of the other units were counted before one of these changes, so
the final check counts at least as many. The held valids leave the check of
the other netlists unchanged, because none of them drives or takes a valid
with a ``low`` row. The hold samples are given for the resets of one and four
edges.

.. list-table:: X-start check results of the present flow
   :header-rows: 1

   * - Netlist
     - Reset flops
     - Cycles
     - Resets of one and four edges
   * - ``mk_ingest``
     - 158
     - 1,024
     - passed, 3 and 12 hold samples
   * - ``mk_calsched``
     - 272
     - 1,024
     - passed
   * - ``mk_axis_out``
     - 68
     - 1,024
     - passed
   * - ``mk_ogcorr``
     - 88
     - 512
     - passed
   * - ``mk_regs``
     - 1,409
     - 2,048
     - passed, 362 and 354 APB reads checked
   * - ``mk_guard``
     - 463
     - 2,048
     - passed, 2 and 8 hold samples
   * - ``mk_pbank``
     - 5,791
     - 2,048
     - passed, one edge and four edges in two runs
   * - ``mk_farrow_est``
     - 26
     - 1,024
     - passed, 5 and 8 hold samples
   * - ``mk_bweq``
     - 264
     - 512
     - passed
   * - ``mk_nlms``
     - 101
     - 1,024
     - passed, 1 and 4 hold samples
   * - stage, own module
     - 1,223
     - 512
     - passed
   * - glue of ``mk_top``
     - no cells
     - wiring only
     - passed, 16,498 driven unit input bits and 88 top-level control bits
       wired to checked outputs of the 16 instances

Before the held valids, the check of ``mk_nlms`` failed with a reset of one
edge. ``est_alpha``, ``est_beta``, ``est_phi`` and ``inc_clamp`` were first
unknown in cycle 12 and ``nl_test_error`` in cycle 17, because the bench
raised ``fe_slot_use`` in cycle 1, and the slot used then had made its
normalization read two cycles earlier, before the reset edge, with
``fe_read_lane`` still unknown. In ``mk_top`` the valid cannot rise before
cycle 5. With ``low 5`` on ``fe_slot_use`` both reset lengths pass (2,284 s
for the two runs). The run of ``mk_farrow_est`` found ``fe_slot_use`` low
after every reset edge but the last and in cycles 0 to 4 (528 s), and the
run of ``mk_guard`` found ``gd_slot_accept``, on which the five cycles rest,
low after every reset edge but the last and in cycle 0 (778 s). The ``make gate-reset`` of
``mk_nlms`` and ``mk_farrow_est`` peaked at 3.1 GB, and that of ``mk_guard``
at 0.7 GB.

The hold check fails where a producer raises its output early. On scratch
copies of ``dv/gate/reset_ports.txt`` (``make gate-reset
GATE_RESET_UNITS=mk_ingest GATE_RESET_PORTS=<copy>``), ``mk_ingest`` passed
with ``s_code_tag[0]`` of ``mk_ogcorr`` held low for 2 and 3 cycles and
failed for 4 and 10 cycles, with ``m_code_tag[0]`` high in cycle 3 after a
reset of one edge. A row naming ``mk_guard.gd_slot_accept`` as the source
of ``fe_slot_use`` was refused, because ``rtl/mk_top.v`` drives it from
``mk_farrow_est``. With ``low 1`` on ``sched_slot_valid`` of ``mk_ingest``,
the run of ``mk_calsched`` failed with the valid high in cycle 0, which is the
reset entry of its schedule, so that row has ``low 0``. With ``fe_slot_use``
held low for 1,024 cycles (``GATE_RESET_UNITS=mk_farrow_est
GATE_RESET_CYCLES=1``), the run of ``mk_farrow_est`` failed with it high in
cycle 810.

The glue check was not run again with the held valids. Their rows name the
same sources as before, which that check found wired to checked outputs. It
read the unit netlists of section 6.6 through ``GATE_NETLISTS``.

The removals of the present flow gave the outcomes below. The rows of
``mk_ingest``, ``mk_axis_out``, ``mk_regs``, ``mk_ogcorr``, ``mk_calsched``,
``mk_farrow_est`` and ``mk_nlms`` were run again at commit ``d6e63f4`` with
the same outcomes, except that ``nlms_busy`` is now found with a reset of one
edge (973 s, peak 3.1 GB). ``farrow_pass_age`` took 414 s.

.. list-table:: Single-reset removals of the present flow
   :header-rows: 1

   * - Row
     - Outcome
   * - ``ingest_sticky``
     - found, ``ovr_sticky`` unknown in cycle 0
   * - ``axis_offer``
     - found, ``m_axis_tvalid`` unknown in cycle 0
   * - ``regs_irq_status``
     - found, the read of ``IRQ_STATUS`` returned unknown bits
   * - ``ogcorr_tag_valid``
     - found, ``m_x_tag`` unknown in cycle 0
   * - ``calsched_fill``
     - missed, the bit cannot reach a port
   * - ``calsched_dist``
     - found, ``cal_inject`` unknown in cycle 1
   * - ``farrow_pass_age``
     - missed, the count cannot reach a port
   * - ``bweq_window_valid``
     - found, ``m_out_tag`` unknown in cycle 1 after a reset of one edge
   * - ``nlms_busy``
     - found, ``inc_busy_skip`` unknown in cycle 25 after a reset of one edge
   * - ``stage_tag_valid``
     - found, ``m_x_tag`` unknown in cycle 1 after a reset of one edge
   * - ``guard_wdog_floor``
     - found, ``guard_floor`` unknown in cycle 0 after a reset of one edge
   * - ``pbank_issue``
     - missed, the count cannot reach a port
   * - ``pbank_pending``
     - found, ``commit_pending`` unknown in cycle 0

Of the 13 removals 10 were found, and the three missed are the bits listed in
Merak-TIADC Known Issues that never reach a port.

The earlier X-start results below were measured by ``make gate-reset`` and
``make gate-reset-break`` on the netlists of ``make synth-unit`` for the RTL
of commit ``0d1668a``. The ``mk_regs``, ``mk_axis_out``, ``mk_calsched``,
``mk_ingest`` and ``mk_guard`` RTL has changed since, so their figures hold
for the RTL of that commit only. The machine
was shared with layout runs, synthesis and top-level builds at a load
average of 40 to 57, so the times are upper bounds. The ``mk_regs``,
``mk_calsched`` and ``mk_pbank`` checks ran before the last two changes of
the bench, which hold the valids from other units low in the first cycle
after reset and qualify the guard's rollback values by ``gd_rollback``. The
first two units have no such inputs, and ``mk_pbank`` took the rollback
values as known in every cycle.

.. list-table:: X-start check results
   :header-rows: 1

   * - Netlist
     - Cells
     - Reset flops
     - Cycles
     - Resets of one and four edges
     - Time
   * - ``mk_ingest``
     - 4,673
     - 139
     - 1,024
     - passed
     - 15 s
   * - ``mk_calsched``
     - 9,809
     - 212
     - 1,024
     - passed
     - 118 s
   * - ``mk_axis_out``
     - 2,949
     - 28
     - 1,024
     - passed
     - 14 s
   * - ``mk_ogcorr``
     - 29,157
     - 88
     - 512
     - passed
     - 73 s
   * - ``mk_regs``
     - 28,042
     - 492
     - 2,048
     - passed
     - 521 s
   * - ``mk_pbank``
     - 67,416
     - 4,721
     - 2,048
     - passed
     - 771 s
   * - ``mk_farrow_est``
     - 123,955
     - 26
     - 1,024
     - passed
     - 973 s
   * - ``mk_guard``
     - 63,652
     - 451
     - 2,048
     - passed, reset of one edge only
     - 597 s

The ``mk_farrow_est`` netlist is a read-only copy of the netlist of another
synthesis run of the same RTL, taken because its stored digest equals the
digest of the present sources. The ``mk_nlms`` and ``mk_bweq`` netlists of
that run were not written in time, so these units were left out. At that
commit the stage netlist was not made, so the stage's
own module was not checked, and the glue check, which reads the netlists of
every unit, was not run either.

The removals of ``dv/gate/reset_breaks.txt`` on the netlists of ``0d1668a``
gave the outcomes below. The first eight rows are the removals of the earlier check, of which that check
found two with 128 idle cycles.

.. list-table:: Single-reset removals
   :header-rows: 1

   * - Row
     - Flop
     - Outcome
   * - ``ingest_sticky``
     - ``ovr_sticky[0]`` of ``mk_ingest``
     - found, ``ovr_sticky`` unknown in cycle 0
   * - ``axis_offer``
     - ``offer_valid_reg`` of ``mk_axis_out``
     - found, ``m_axis_tvalid`` unknown in cycle 0
   * - ``regs_irq_status``
     - ``irq_status_reg[5]`` of ``mk_regs``
     - found, the read of ``IRQ_STATUS`` in the register sweep returned
       unknown bits
   * - ``ogcorr_tag_valid``
     - ``m_x_tag[0]`` of ``mk_ogcorr``
     - found, ``m_x_tag`` unknown in cycle 0 after a reset of one edge
   * - ``calsched_fill``
     - ``fill_reg[5]`` of ``mk_calsched``
     - missed, the bit cannot reach a port (section 1 of Merak-TIADC Known
       Issues)
   * - ``pbank_issue``
     - ``issue_item_reg[0]`` of ``mk_pbank``
     - missed, the count cannot reach a port (section 1 of Merak-TIADC
       Known Issues)
   * - ``guard_wdog_floor``
     - ``u_wdog.wd_floor[23]`` of ``mk_guard``
     - found, ``guard_floor`` unknown in cycle 0, reset of one edge only
   * - ``farrow_pass_age``
     - ``pass_age_reg[8]`` of ``mk_farrow_est``
     - missed, the count cannot reach a port (section 1 of Merak-TIADC
       Known Issues)
   * - ``calsched_dist``
     - ``dist_reg[0]`` of ``mk_calsched``
     - found, ``cal_inject`` unknown in cycle 1
   * - ``pbank_pending``
     - ``pending_reg`` of ``mk_pbank``
     - found, ``commit_pending`` unknown in cycle 0
   * - ``nlms_busy``
     - ``busy_reg[3]`` of ``mk_nlms``
     - not run, no netlist
   * - ``bweq_window_valid``
     - ``valid_reg[0]`` of ``mk_bweq``
     - not run, no netlist
   * - ``stage_tag_valid``
     - first flop in a loop behind ``m_x_tag[0]`` of the stage's own module
     - not run, no netlist

Of the eight earlier removals five were found and three were missed, and
of the ten removals run seven were found. Each missed bit is overwritten
before it is first read, so it cannot reach a port. The ``mk_guard`` runs
used only the reset of one edge (``GATE_RESET_CYCLES=1``) to save time.
