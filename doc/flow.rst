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
     - coefficient check, model tests, unit testbenches, top-level tests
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
     - the same for ``mk_top``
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
the repository root and ``+incdir+rtl``. Each build is checked by:

* Verilator ``--lint-only -Wall`` with every ``.v`` file read as Verilog-2005
  and the waivers of ``rtl/lint_waivers.vlt``, where every waiver carries its
  reason. Any warning fails.
* slang ``--std 1364-2005 -Wextra -Werror``, so SystemVerilog syntax in RTL and
  implicit width truncation fail.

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
--x-assign unique --x-initial unique -O2 -j 2`` and run from the repository
root with ``+verilator+rand+reset+2``, ``+verilator+seed+1`` (``SEED=`` on the
make command line, or the test line's own seed plusarg) and
``+build_dir=<unit build folder>``, which is where ``gen.py`` writes. A run
passes only if the simulator exits 0, its log has a line containing
``TEST PASSED`` and no line contains ``TEST FAILED`` or ``%Error``. A build
error fails every run of its testbench. A build is stopped after 1200 s and a
run after 600 s, and either then fails.

Known failures are listed in ``dv/known_failures.txt``, one
``<test name> <reason>`` a line. They still run. A listed test that fails is
reported as XFAIL and a listed test that passes as XPASS, and neither fails the
target. Any other failure does. The last line of the output is
``N passed, N failed``, where failed includes the XFAIL runs. Logs are in
``build/ci/test/<unit>/`` and the results of the last run in
``build/ci/test/results.json``.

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
at once. Logs and the outputs of any latch are in ``build/elab/``.

Note that a Verilog-2005 function is static unless it is declared
``automatic``. A static function called on only some paths of a
combinational block holds its argument, and ``read_slang`` then builds a
latch for it, so such functions must be ``automatic``. A loop variable
declared in the module and used in a combinational block that does not
assign it on every path gives a latch for the same reason.

6. Synthesis and Timing
=======================

``make synth-stage`` and ``make synth`` run the synthesis step of the stock
OpenROAD flow for ASAP7 from ``syn/config.mk`` and ``syn/constraint.sdc``. The
config reads the block's file list, selects the slang front end, the slow
(WC) and fast (BC) NLDM corners with RVT cells, and ``SYNTH_ARGS = -noabc``.
OpenSTA then times the netlist at the slow corner with the 1875 ps clock, and
the report, which gives the cell count, worst slack, total negative slack and
the worst path, is written to ``build/syn/stage_report.txt`` or
``build/syn/top_report.txt``.

The SDC sets separate minimum and maximum delays on every port: input and
output maximum 30 % and minimum 5 % of the period. Before placement the reset
has no buffer tree, so the synthesis timing excludes paths from ``rst_n``.
Flow products stay under ``build/syn/``, and nothing is copied from the flow
into the repository.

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
test on a clean copy of the tree, then applies each row to its own copy in
``build/mutants/<id>/`` and runs its test there. Only a failing test run,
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
and then ``make -k ci``, so every check of ``ci`` runs even when one fails.
It repeats the test summary as its last line. The synthesis, layout and
study targets are not run in CI.

10. Run Times
=============

The times below were measured on an 8-core machine shared with other jobs, so
they are upper bounds.

.. list-table:: Measured run times
   :header-rows: 1

   * - Target
     - Time
     - Conditions
   * - ``make venv``
     - 19 s
     - empty build folder
   * - ``make lint``
     - 2 min 54 s
     - Verilator on ``mk_top`` takes 2 min 40 s of it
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
     - fresh clone, empty ``HOME``, 8 cores: lint, test (top-level build
       7 min), elab, formal (3 min), mutants (12 min, the M02 equivalence
       proof 8 min of it) and coverage (10 min)
