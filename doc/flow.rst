=====================================
Merak-TIADC Build and Check Flow
=====================================

1. Overview
===========

Every build, check and implementation step is a target of the top-level
Makefile, run from the repository root. Products go under ``build/``, which is
never committed, and Python runs in ``build/venv``, which ``make venv`` creates
with pinned NumPy, SciPy and pytest, so a clean machine with an empty ``HOME``
needs no other set-up. A missing tool or file list fails the target that needs
it. The tools are listed below.

.. table:: Tools

   ==============================  ===============  =======================================================
   Tool                            Version          Used by
   ==============================  ===============  =======================================================
   Verilator                       5.052            lint, test, mutants, coverage, gate
   slang                           11.0             lint
   Verible                         head of 2026-06  lint, format
   Yosys with read_slang           0.69             elab, synth, pnr
   OpenROAD flow scripts, OpenSTA  26Q2, 3.1.0      synth, pnr, pnr-budget
   Python                          3.11             test, coeffs-check, study, mutants, gate
   Icarus Verilog                  13.0             gate-reset, gate-reset-break
   SymbiYosys, Yices               0.68, 2.7.0      formal
   EQY                             3bee46b          mutants (equivalence proof of a row that names one)
   ccache                          4.11.2           test, mutants, gate, when it is on the path (section 9)
   ==============================  ===============  =======================================================

2. Targets
==========

``make ci`` is the command that continuous integration runs (section 9), and
``make help`` lists the targets below.

.. table:: Make targets

   ==============================  =======  ================================================================================
   Target                          In CI    Runs or checks
   ==============================  =======  ================================================================================
   ``ci``                          yes      test, lint, elab, formal and mutants side by side, then coverage
   ``venv``                        yes      creates ``build/venv`` once
   ``lint``                        yes      Verilator, slang, Verible lint and style check (section 3), each also alone
   ``format``                      no       rewrites the style-checked files with ``verible-verilog-format``
   ``test``                        yes      coefficient check, model tests, unit and top-level tests (section 4)
   ``coeffs-check``                in test  frequency response of the committed coefficient tables
   ``study``                       no       convergence study of the double-precision model
   ``elab``                        yes      latches, undriven and multiply driven nets, combinational loops (section 5)
   ``formal``                      yes      SymbiYosys proofs (Merak-TIADC Formal Proofs)
   ``mutants-draw``                no       draws one-line RTL faults into the mutant table (section 8)
   ``mutants``                     yes      runs each fault against its test, and the equivalence proof a row names
   ``coverage``                    yes      line, branch and cover-point coverage (Merak-TIADC Code Coverage)
   ``synth``                       no       every unit, the stage and the glue, then the table (section 6)
   ``synth-unit UNIT=<unit>``      no       one unit, setup at the slow corner and hold at the fast corner
   ``synth-unit-sta UNIT=<unit>``  no       both corners of an existing unit netlist
   ``synth-stage``                 no       ``synth-stage-netlist``, then ``synth-stage-sta`` (setup, kept modules)
   ``synth-stage-hold``            no       hold of the stage netlist at the fast corner
   ``synth-glue``                  no       ``synth-glue-netlist``, then ``synth-glue-sta``
   ``synth-table``                 no       collects ``build/syn/synth_table.txt``
   ``pnr``                         no       every layout run, then ``pnr-table`` (section 7), fails on any run that fails
   ``pnr-unit RUN=<run>``          no       one layout run and its corner report
   ``pnr-budget RUN=<run>``        no       port delays of a module run from its unit netlist (section 7.2.1)
   ``gate``                        no       netlists in ``mk_top`` under Verilator, compared with the model (section 10)
   ``gate-reset``                  no       each unit netlist from X in Icarus, control outputs known after reset
   ``gate-reset-break``            no       the reset check on netlists with one reset taken out each
   ``clean``                       no       removes the synthesis, layout, lint, elab, test, mutant, formal and coverage
                                            folders
   ==============================  =======  ================================================================================

3. Lint
=======

The shipped builds are ``rtl/mk_top.f`` and ``rtl/mk_gsi_stage.f``. Each is
checked by Verilator ``--lint-only -Wall`` as Verilog-2005 with the reasoned
waivers of ``rtl/lint_waivers.vlt``, and by slang ``--std 1364-2005 -Wextra
-Werror``, and any warning fails. Verilator reads ``mk_top`` with a port-only
copy of the stage and lints the full stage on its own. Verible lint runs on
``rtl/*.v`` without the rules that ask for SystemVerilog forms, and the style
check runs ``verible-verilog-format --verify`` on ``rtl/*.v`` and
``dv/**/*.sv``. Note that the formatter aborts on a body port declared ``input
wire signed``, so RTL must use ``input signed``, and that Verilator 5.052
applies a header waiver only where the header is read first, so each module
wraps its include of ``mk_defs.vh`` in ``lint_off UNUSEDPARAM``.

4. Tests
========

``make test`` runs the coefficient check (``coeffs``), the model tests
(``model``), every unit testbench (``dv/unit/<unit>``, runs ``<unit>.<name>``
from its ``tests`` file) and every top-level test (``top.<name>`` from
``dv/tb/tests``). ``make test T=<names>`` runs a subset by name, glob or unit.
Every testbench is built with ``--assert --timing -Wno-fatal --x-assign unique
--x-initial unique -O2 --coverage-line --coverage-user`` and run with
``+verilator+rand+reset+2`` and ``+verilator+seed+1`` (``SEED=``). A run passes
only if the simulator exits 0, its log has a line with ``TEST PASSED`` and none
with ``TEST FAILED`` or ``%Error``, and a passing top-level run is then
compared with the bit-accurate model by ``dv/tb/check.py``. A build is stopped
after 3600 s, a run after 900 s and ``check.py`` after 1800 s, each then
failing. A testbench that misses a figure of the requirements prints ``TARGET
MISSED`` and notes it in ``meta.txt``, and such a run is still compared if the
simulator exited 0 without ``%Error``. The exits of ``check.py`` are listed
below.

.. table:: Results of dv/tb/check.py

   ====  ==================================  ===============================================================================
   Exit  Output                              Run
   ====  ==================================  ===============================================================================
   0     ``TEST PASSED``                     equals the model in every record, and every figure is met
   3     ``TARGET MISSED``, ``TEST FAILED``  equals the model in every record, and fails only on target figures
   1     ``TEST FAILED <reasons>``           any other failure, for example a record that differs from the model, a
                                             testbench error that is not a noted miss, a missing output or measurement, or a
                                             crash of the checker
   ====  ==================================  ===============================================================================

The target figures of exit 3 are the SNDR within 1 dB of the double-precision
model (targets 1 and 3), the interleave spur below -80 dBFS (target 1), the
parameter move of at most 1e-3 (target 3), the mean-square parameter error
below 1e-6, and the out-of-band flag of a tone above the band on every beat
after its run-in and in ``STATUS``, ``CNT_OOB``, ``IRQ_STATUS`` and ``irq``
(``guard_oob_band*``). A noted miss counts only when every error of the
testbench is a noted miss and its note in ``meta.txt`` is at or above its
limit (1e-6 for the error, one beat or indication left clear for the tone),
and the test then fails with the kind ``target``. Known failures are listed in
``dv/known_failures.txt`` with their reasons and still run. ``make test``
reports them by the rule below.

* A listed test that fails with the kind ``target`` is reported as XFAIL and
  does not fail the target, so only a top-level run that equals the model can
  be a known failure.
* A listed test that fails in any other way (a record that differs from the
  model, another error, a crash, a time-out, a missing output or a build error)
  is reported as FAIL and fails the target, as does every failure of a test
  that is not listed.
* A listed test that passes is reported as XPASS and does not fail the target.

The last line of the output is ``N passed, N failed``, where failed includes
the XFAIL runs, and ``dv/model/tests/test_known_failures.py`` checks the rule.
The coverage counters add no logic that a design reads, and 13 unit runs
printed the same log in a plain and a coverage build (the top-level testbench
was not compared). ``make coverage`` takes the runs of ``make test`` when all
ran with coverage and no source is newer, and otherwise runs the suite.

5. Elaboration
==============

``make elab`` reads the design with ``read_slang`` and fails on an elaboration
error, any latch cell, or any undriven net, multiply driven net or logic loop
that ``check -assert`` finds before or after flattening. The six stages need
about 15 GB, so ``mk_top`` is read with the stage as a black box and one stage
on its own, which fails if any input reaches an output without a register
(``ELAB_SPLIT=`` reads the whole design). Note that a static Verilog-2005
function called on only some paths of a combinational block gives a latch, so
such functions must be ``automatic``.

6. Synthesis and Timing
=======================

Six full stages do not fit one flat run in 24 GB, so ``make synth`` maps each
distinct unit of ``mk_top`` at full size with the stock OpenROAD flow, the
stage once for all six, and times each netlist with OpenSTA. It then maps the
glue with every unit as a black box, times it against the unit boundaries and
writes the table under ``build/syn/``.

6.1 Units
---------

Every run uses ``syn/config.mk`` (slang front end, slow (WC) and fast (BC) NLDM
corners, ``SYNTH_ARGS = -noabc``, no full-adder map, the register-file macro as
a black box) and ``syn/constraint.sdc``, and the unit and layout runs raise
``SYNTH_MEMORY_MAX_BITS`` to 40,000 for the cosine table. Each unit of
``TOP_UNITS`` is run by ``make synth-unit`` from ``rtl/<unit>.f``, flat with
the ABC speed script. The stage (stage 1) is run by ``make synth-stage`` and
``make synth-stage-hold``, which keep every Pass 1 slot, every Pass 2 lane and
the aGSI unit as modules, map each distinct one once with the ABC area script
and flatten the rest. Stage 1 stands for all six apart from the constant
``STAGE``. The glue is run by ``make synth-glue`` with every unit a black box
that keeps its declared parameters.

The steps run at most ``SYNTH_JOBS`` (4) at a time, with logs, times and peak
memory in ``build/syn/log/``. The stage chain (netlist 41 min and 2.4 GB, then
setup and hold of about 6.2 GB each, one after the other) holds one job, so the
peaks add up to about 8 GB. A failed step leaves the others running, and a step
longer than ``SYNTH_STEP_LIMIT`` (4 hours) fails. A netlist is mapped again
only when the digest of its sources, headers, config, clock period and flow
variables changes, so a change of the port budgets needs no new netlist.

6.2 Constraints
---------------

The constraints of ``syn/constraint.sdc`` are listed below. The period is a
``set clk_period`` line, from which the flow takes the delay target of ABC, and
each register input is listed by name and was checked against the assignment of
its net in the driving unit's RTL. Synthesis and its timing take every port
delay from the ideal clock edge. The layout runs keep the budgets but take
every port delay from a register clock pin of the run (section 7.2.1).

.. table:: Constraints of syn/constraint.sdc

   ==============================  =================  ======================================================================
   Item                            Value              Applies to
   ==============================  =================  ======================================================================
   clock                           1875 ps            ``clk``, ideal before layout
   input and output delay          30 % max, 5 % min  every port of a unit
   register input delay            10 % max, 5 % min  a unit input driven by a register of another unit, or by one OR gate
                                                      of ``mk_guard`` on a passing tag. ``cfg_mu`` keeps 30 %, because
                                                      ``mk_guard`` shifts it before ``mk_farrow_est`` reads it
   driving cell, transition, load  none               every port
   ==============================  =================  ======================================================================

6.3 Timing
----------

``syn/sta.tcl`` times every netlist for setup at the slow corner and hold at
the fast corner, with an ideal clock and no wire load, and stops when an
instance has neither a library cell nor a module. Paths from ``rst_n`` are
set false, because the reset net has no buffer tree before placement. The
glue is timed against a DFFHQNx1 on every unit port bit
(``syn/boundary.py``), so its paths run from register to register. The stage
netlist is timed whole at both corners, and its setup is also reported per
kept module (``build/syn/stage_modules.txt``). A negative slack fails no
target, so the table (``build/syn/synth_table.txt``) must be read, and ``make
synth-table`` fails only when a unit, report, log or field is missing.

6.4 What Is Not Timed
---------------------

The timing of ``make synth`` leaves out the following.

* A path across a unit boundary, which is never timed as a whole. A path that
  is combinational on both sides gets 70 % of the period on each side, so the
  budgets do not bound it, and an input of 10 % is bounded only while the
  clock-to-Q delay and the wire fit in it.
* Setup at the fast corner and hold at the slow corner.
* Stages 2 to 6, which differ from stage 1 only in a constant.
* Clock tree, wire load, placement and the paths from ``rst_n``. The layout
  runs time these only inside the modules they cover (section 7.3), so the
  reset and clock distribution of ``mk_top`` is timed nowhere.
* The corners of the register-file macros, whose one typical Liberty view (25
  C, 0.7 V) is read at both corners.

6.5 Results of make synth
-------------------------

The table gives one ``make synth`` on a clone at commit ``aa03c9c`` (8 shared
cores, load average 15 to 25), which took 1 h 2 min of wall clock with a peak
of 6.2 GB in one process (the stage timing). It mapped ``mk_nlms``,
``mk_farrow_est``, ``mk_ingest`` and ``mk_axis_out``, took the other netlists
by digest from a full run at ``2906cc5``, and timed every netlist.

.. table:: make synth at aa03c9c, clock 1875 ps

   ==================  =========  ==========  ==========  ========  ===================  ==================
   Unit                Cells      Area (um2)  Setup, WC   Hold, BC  Synthesis            Timing
   ==================  =========  ==========  ==========  ========  ===================  ==================
   ``mk_nlms``         291,874    36,282      +155.0 ps   +36.7 ps  59 min 14 s, 1.0 GB  1 min 26 s, 1.1 GB
   ``mk_farrow_est``   123,955    14,742      +2.5 ps     +36.7 ps  30 min 34 s, 0.6 GB  1 min 0 s, 0.5 GB
   ``mk_guard``        63,652     9,005       +35.8 ps    +36.7 ps  10 min 10 s, 0.5 GB  1 min 53 s, 0.4 GB
   ``mk_regs``         28,042     3,037       +126.5 ps   +52.8 ps  7 min 6 s, 0.2 GB    3 min 25 s, 0.2 GB
   ``mk_bweq``         178,543    23,018      +574.9 ps   +36.7 ps  69 min 17 s, 0.9 GB  3 min 51 s, 0.7 GB
   ``mk_pbank``        67,416     9,217       +58.5 ps    +36.7 ps  13 min 7 s, 0.3 GB   2 min 16 s, 0.4 GB
   ``mk_ogcorr``       29,157     3,501       +333.8 ps   +48.3 ps  15 min 3 s, 0.2 GB   0 min 50 s, 0.2 GB
   ``mk_calsched``     9,809      1,594       +205.0 ps   +1.4 ps   6 min 25 s, 0.2 GB   0 min 25 s, 0.2 GB
   ``mk_ingest``       4,673      785         +1162.1 ps  +36.7 ps  0 min 22 s, 0.2 GB   0 min 23 s, 0.1 GB
   ``mk_axis_out``     2,949      1,638       +355.8 ps   +10.9 ps  0 min 37 s, 0.2 GB   0 min 24 s, 0.1 GB
   ``mk_gsi_stage``    1,983,885  212,914     +59.4 ps    +36.7 ps  29 min 14 s, 2.4 GB  22 min 6 s, 5.9 GB
   glue of ``mk_top``  0          0           +1253.1 ps  +21.7 ps  0 min 8 s, 0.4 GB    0 min 25 s, 0.4 GB
   ==================  =========  ==========  ==========  ========  ===================  ==================

Every unit meets 1875 ps with no failing endpoint. ``mk_calsched`` has 1.4 ps
of hold at a macro write address (the macro asks for 50 ps). The glue holds
instances and wires only. The rows of ``mk_regs``, ``mk_guard``,
``mk_calsched``, ``mk_ingest``, ``mk_axis_out`` and the glue are of earlier
RTL, and ``make synth`` has not run as a whole since ``aa03c9c``.

6.6 Netlists of the Present RTL
-------------------------------

The table gives ``make synth-unit UNIT=<unit> NUM_CORES=2``, ``make
synth-stage-netlist`` and ``make synth-glue-netlist`` on a clone of commit
``0952f7e`` (RTL as at ``de623b8``). The stage and glue were timed by ``make
synth-stage-sta``, ``make synth-stage-hold`` and ``make synth-glue-sta`` on
commit ``d666040`` (same ``rtl/``, ``include/`` and ``syn/``) with every digest
checked. Five netlists are of later commits, ``mk_regs`` of ``2ab3d29``
(the ``rtl/`` of ``cd3b016``), ``mk_pbank`` of ``c009974``, the stage of
``19f82e7``, ``mk_calsched`` of ``b9e73f2`` (``NUM_CORES=1``) and ``mk_guard``
of ``a5e3e6b``. These are the netlists of section 10.4.

.. table:: Netlists of the present RTL, clock 1875 ps

   ==================  ==============  =========  ==========  ====================  ===================
   Unit                Digest          Cells      Setup, WC   Hold, BC              Time, peak memory
   ==================  ==============  =========  ==========  ====================  ===================
   ``mk_nlms``         ``b6991e44f0``  291,874    +155.0 ps   +36.7 ps              27 min, 1.1 GB
   ``mk_bweq``         ``6e56c4359e``  178,543    +574.9 ps   +36.7 ps              21 min 29 s, 0.9 GB
   ``mk_farrow_est``   ``fad4ba7928``  123,955    +2.5 ps     +36.7 ps              10 min 49 s, 0.6 GB
   ``mk_pbank``        ``3dd631c9dd``  67,222     +428.1 ps   +36.7 ps              about 4 min
   ``mk_guard``        ``9dea403348``  73,466     +301.5 ps   +36.7 ps              2 min 52 s, 0.5 GB
   ``mk_regs``         ``4067d20929``  29,224     +716.0 ps   +47.4 ps              2 min 23 s, 0.3 GB
   ``mk_ogcorr``       ``fec5e422c4``  29,157     +333.8 ps   +48.3 ps              165 s, 0.2 GB
   ``mk_calsched``     ``036504cfdc``  9,985      +309.2 ps   +1.4 ps               35 s, 0.2 GB
   ``mk_axis_out``     ``2772090bd9``  5,195      +399.4 ps   -1.4 ps, 294 failing  26 s, 0.2 GB
   ``mk_ingest``       ``e8b0749680``  4,678      +1161.3 ps  +36.7 ps              19 s, 0.2 GB
   ``mk_gsi_stage``    ``d167e55736``  1,911,275  +258.0 ps   +36.7 ps              8 min 18 s, 2.2 GB
   glue of ``mk_top``  ``859d3184d8``  0          +1253.1 ps  +21.7 ps              40 s, 2.4 GB
   ==================  ==============  =========  ==========  ====================  ===================

Every netlist meets both checks, except the hold of ``mk_axis_out`` at its
macro write pins, where with ideal clocks a flop that drives a macro pin is 1
to 2 ps short of the 50 ps macro hold. The worst path of ``mk_guard`` runs
from ``cfg_wdog_mult`` through the divergence decision into the floor
``u_wdog.wd_floor``. The stage netlist keeps aGSI
(171,978 cells), Pass 1 slots 0, 1 and 2 (79,079, 83,403 and 69,561), one
Pass 2 lane (92,935) and its own module (20,294). It was timed by ``make
synth-stage-sta`` and ``make synth-stage-hold``. Every kept module meets
setup, Pass 1 slots 0 to 2 with +456.6, +478.1 and +430.0 ps, aGSI with
+731.2 ps and the Pass 2 lanes with +258.0 ps, the least of the stage. The
stage netlist before the register stage on the Pass 1 window select
(``c36e7e5343``, 1,983,885 cells) met with +59.4 ps in Pass 1 slot 0. The
``mk_guard`` netlists of earlier RTL, from ``make synth-unit UNIT=mk_guard``,
are given below.

.. table:: Netlists of mk_guard of earlier RTL, clock 1875 ps

   ===========  ==============  ======  =========  ========  ==============================================
   Commit       Digest          Cells   Setup, WC  Hold, BC  RTL
   ===========  ==============  ======  =========  ========  ==============================================
   ``7ab2cf1``  ``20a59c72e7``  64,963  +149.9 ps  +36.7 ps  before the fold measure of the out-of-band monitor
   ``b9e73f2``  ``7136a0d7fe``  76,720  +23.3 ps   +36.7 ps  before the watchdog window count from 1
   ``fa552b0``  ``36cd6a1271``  76,647  -39.6 ps   +36.7 ps  before the carry-save sums and the late watchdog copies
   ===========  ==============  ======  =========  ========  ==============================================

7. Layout
=========

``make pnr`` lays out the runs of section 7.1 (``PNR_RUNS``, the units of
``PNR_WHOLE`` and then the module runs of ``syn/pnr/``) one after the other
with the stock OpenROAD flow for ASAP7, from synthesis to GDS. Each run is
``make pnr-unit RUN=<run>``, which ends with the corner report and the checks
of section 7.3. ``make pnr`` then writes the table and fails if any run
failed. Each run takes its own config ``syn/pnr/<run>.mk``, which includes
``syn/config.mk`` and names the SDC of the run (section 7.2.1). Every run
synthesizes its RTL again in its own work folder and never reads a netlist of
``make synth``. ``NUM_CORES=<n>`` sets the thread count. Detailed routing took about
0.3 MB per cell with two, four and six threads alike, so a run that shares
the machine is limited by its cell count, not its threads, and the runs above
40,000 cells must each run alone.

7.1 Runs
--------

The units of up to 70,000 cells are laid out whole (``PNR_WHOLE`` of
``syn/pnr.mk``), counted by ``make synth-unit`` (section 6.6), and the larger
units as modules (section 7.2). ``mk_guard``, above that count, is also laid
out whole, and its detailed routing needs a swap file on a 24 GB machine
(section 7.4). The config ``syn/pnr/<run>.mk`` of every run sets
``PNR_UNIT``, ``PNR_UNIT_CELLS`` and ``PNR_COPIES``, from which the share of a
module run is taken against the unit count of section 6.5. The runs are listed
below, and the cells of their synthesis are given in sections 7.4 and 7.5.

.. table:: Layout runs

   ======================  =================  ======  ==========================================================
   Run                     Unit               Share   Laid out
   ======================  =================  ======  ==========================================================
   ``mk_ingest``           ``mk_ingest``      100 %   whole unit
   ``mk_axis_out``         ``mk_axis_out``    100 %   whole unit, five macros, own floorplan
   ``mk_calsched``         ``mk_calsched``    100 %   whole unit, two macros
   ``mk_ogcorr``           ``mk_ogcorr``      100 %   whole unit
   ``mk_regs``             ``mk_regs``        100 %   whole unit, own floorplan
   ``mk_guard``            ``mk_guard``       100 %   whole unit
   ``mk_pbank``            ``mk_pbank``       100 %   whole unit, own floorplan
   ``mk_guard_resid``      ``mk_guard``       8.9 %   residual outlier test
   ``mk_pbank_div``        ``mk_pbank``       9.0 %   commit divider (``NUM_W`` 23, ``QUO_W`` 20, ``SIDE_W`` 62)
   ``mk_cos_lookup``       ``mk_farrow_est``  6.6 %   cosine table, own floorplan
   ``mk_gsi_agsi_slot1``   ``mk_gsi_stage``   0.6 %   ``mk_gsi_agsi`` at one slot (``SLOTS`` 1)
   ``mk_bweq_lane``        ``mk_bweq``        6.9 %   filter of one lane (``mk_gsi_tap_sum``), 1 of 16
   ``mk_guard_wdog``       ``mk_guard``       21.3 %  divergence watchdog, own floorplan
   ``mk_nlms_loop``        ``mk_nlms``        8.5 %   update loop of one slot, 1 of 3, own SDC
   ``mk_nlms_norm``        ``mk_nlms``        18.6 %  normalization of one slot with ``mk_recip``, 1 of 3
   ``mk_gsi_pass1_slot2``  ``mk_gsi_stage``   2.0 %   Pass 1 slot 2 of stage 1 (104-sample window), own SDC
   ``mk_guard_oob``        ``mk_guard``       70.9 %  out-of-band monitor
   ``mk_gsi_pass2``        ``mk_gsi_stage``   2.8 %   one Pass 2 lane of stage 1, 1 of 16, own SDC
   ``mk_gsi_pass1``        ``mk_gsi_stage``   2.7 %   Pass 1 slot 0 of stage 1 (118-sample window), own SDC
   ``mk_gsi_agsi``         ``mk_gsi_stage``   4.9 %   aGSI unit of stage 1 at three slots
   ======================  =================  ======  ==========================================================

A module synthesized alone keeps logic that its unit
shares, so the shares of one unit need not add up. ``mk_guard_resid``,
``mk_guard_wdog``, ``mk_guard_oob``, ``mk_pbank_div`` and ``mk_gsi_agsi`` run
by name only and are left out of ``PNR_RUNS`` (``PNR_EXTRA``). The first four
are laid out inside their whole unit, and ``mk_gsi_agsi`` at three slots needs
about 29 GB in detailed routing, so ``mk_gsi_agsi_slot1`` stands for it.

7.2 Kept and Reduced Modules
----------------------------

``mk_farrow_est``, ``mk_nlms`` and ``mk_bweq`` have no parameter for fewer
lanes or slots, and a stage of fewer than 16 lanes does not fit its latency, so
they are laid out as their modules, with the parameters that the unit gives
each. ``mk_guard`` and ``mk_pbank`` are laid out whole and also as modules. The
register-file macros have a 2 um halo, and ``syn/pnr/macro_orient.tcl`` turns
their clock pins towards the core, where a clock buffer can be placed. A
channel narrower than a macro takes the pins of one macro only, because the
router cannot bring out two pin edges facing across a 4 um channel. The signal
pins of the macro are M4 squares at x = 0.012 um and y = 0.108 + 0.096k um from
its origin, and the platform's M4 and M5 tracks lie at 0.012 + 0.048k um. The
macro is 28.000 um high, so a flip about the x axis puts every pin 0.008 um off
its M4 track, and the macro placer leaves the pins off the M5 tracks in every
orientation. The router then finds no path to some of them (``DRT-0255``).
After the flip the script therefore moves each macro by less than one pitch (24
nm at most) so that every signal pin centre lies on an M4 track in y and an M5
track in x, and ``syn/pnr/macro_pin_tracks.tcl`` fails on a database with any
pin off its track (``ODB_FILE=<database> openroad -no_splash -exit
syn/pnr/macro_pin_tracks.tcl``). It found 0 pins off track on the databases of
``mk_axis_out`` (1,040 pins) and ``mk_calsched`` (416) at ``146b180``. The last
hold repair works on the wire estimate of global routing, and the extracted
wires take 3 to 5 ps off the hold at the ``mk_axis_out`` macro write pins, so
``syn/pnr/mk_axis_out.mk`` sets a repair margin of 5 ps
(``HOLD_SLACK_MARGIN``), and ``syn/pnr/mk_calsched.mk`` one of 15 ps for the
write-address pins of its delay line macros. The runs below have a floorplan of their own (pin
placement counts about 82 slots per micron of die edge one track apart).

.. table:: Floorplans of their own

   =================  ======================================  ======================================================
   Run                Floorplan                               Reason
   =================  ======================================  ======================================================
   ``mk_regs``        20 % utilization, pins one track apart  9,208 port bits in 10,484 slots on a 128.7 um die edge
   ``mk_pbank``       30 % utilization, pins one track apart  10,817 port bits in 14,820 slots on a 179.3 um die
   ``mk_guard_wdog``  pins one track apart                    3,552 ports against 3,028 slots two tracks apart
   ``mk_axis_out``    30 % utilization, 6 um macro halo       five macros in a small die
   ``mk_cos_lookup``  25 %, density 0.45, cell padding        pin access of the cosine table
   =================  ======================================  ======================================================

``mk_guard`` fits ``syn/config.mk`` with 4,620 port bits in 6,424 slots. The
cosine table packed up to 26.6 signal pins per square micron at the default
floorplan, where the router left more than 7,400 violations after 80 minutes.
Its own floorplan lowers that to 16.2 for 27 % more wire and the same setup
slack after global routing (+176.0 ps against +179.9 ps).

7.2.1 Port Delays
~~~~~~~~~~~~~~~~~

Every layout run takes each port delay from the clock pin of one register of
the run rather than from the ideal clock edge. In ``mk_top`` the registers on
the far side of a port hang on the same clock tree as those of the run and are
clocked about as late (136 ps in ``mk_ingest``, 163 ps in ``mk_ogcorr``, 235 ps
in ``mk_regs``, 250 to 440 ps in ``mk_guard`` and ``mk_pbank``, 166 to 183 ps in
``mk_nlms_loop``, at the slow corner). A delay from the ideal edge would leave that insertion delay
out of the setup check of every input path, and ask for it as hold buffers on
every input. Before the clock tree the pin is at the ideal edge. The setup
check takes the late arrival at the reference pin without reconvergence
credit, which costs up to about 23 ps at the slow corner.

A run without a port budget of its own takes ``syn/pnr/unit_clock.sdc``. It
sources ``syn/constraint.sdc`` and sets every port delay again, with the same
budget, from the register that the run config names in
``UNIT_CLOCK_REGISTER`` (the netlist name without the cell suffix that
synthesis appends). The SDC stops the flow when the netlist has no such
register. The registers are listed below, each checked by the synthesis and
SDC read of the flow (its ``synth`` target) on the present RTL.

.. table:: Reference register of each run

   ======================  =========================  ==========================================
   Run                     Register                   SDC
   ======================  =========================  ==========================================
   ``mk_ingest``           ``code_d1_reg[0]``         ``unit_clock.sdc``
   ``mk_axis_out``         ``write_beat_reg[0]``      ``unit_clock.sdc``
   ``mk_calsched``         ``msigma_reg[0]``          ``unit_clock.sdc``
   ``mk_ogcorr``           ``tag1_reg[0]``            ``unit_clock.sdc``
   ``mk_regs``             ``ctrl_reg[0]``            ``unit_clock.sdc``
   ``mk_guard``            ``u_oob.hp_reg[0]``        ``unit_clock.sdc``
   ``mk_pbank``            ``bank_a_g[0]``            ``unit_clock.sdc``
   ``mk_guard_resid``      ``magnitude_reg[0]``       ``unit_clock.sdc``
   ``mk_guard_wdog``       ``count_reg[0]``           ``unit_clock.sdc``
   ``mk_guard_oob``        ``hp_reg[0]``              ``unit_clock.sdc``
   ``mk_pbank_div``        ``den_reg[0][0]``          ``unit_clock.sdc``
   ``mk_cos_lookup``       ``cos_value[0]``           ``unit_clock.sdc``
   ``mk_bweq_lane``        ``sum_reg[2]``             ``unit_clock.sdc``
   ``mk_gsi_agsi_slot1``   ``diff_hist_reg[0]``       ``unit_clock.sdc``
   ``mk_gsi_agsi``         ``diff_hist_reg[0]``       ``unit_clock.sdc``
   ``mk_nlms_norm``        ``beta_reg[5][0]``         ``unit_clock.sdc``
   ``mk_nlms_loop``        ``m_error[0]``             ``mk_nlms_loop.sdc``, port budget
   ``mk_gsi_pass1``        ``m_centre[0]``            ``mk_gsi_pass1.sdc``, port budget
   ``mk_gsi_pass1_slot2``  ``m_centre[0]``            ``mk_gsi_pass1_slot2.sdc``, port budget
   ``mk_gsi_pass2``        ``bank_reg``               ``mk_gsi_pass2.sdc``, port budget
   ======================  =========================  ==========================================

The ports of ``mk_nlms_loop`` and of the kept stage modules meet registers of
their own unit, where the 30 % budget between units would take most of the
period. These runs take an SDC of their own name in ``syn/pnr/``, with the port
delays that ``make pnr-budget RUN=<run>`` measured on the unit netlist
(``BUDGET_NETLIST`` for the stage), setup at the slow corner and hold at the
fast corner. Each maximum is the longest delay of its row plus 50 ps for the
wires and skew of the unit layout, and each minimum the shortest delay. Ports
wired straight to a unit port keep the budgets of ``syn/constraint.sdc``. The
budget of ``mk_nlms_loop`` on the ``mk_nlms`` netlist ``b6991e44f0`` is given
below.

.. table:: Port budget of mk_nlms_loop, clock 1875 ps

   ==================================  ===========  ========  ============  ========  ======================================
   Ports                               Longest, WC  Maximum   Shortest, BC  Minimum   Logic in mk_nlms
   ==================================  ===========  ========  ============  ========  ======================================
   ``s_u``, ``s_code``                 108.5 ps     158.9 ps  43.6 ps       43.6 ps   slot field registers
   ``s_alpha`` to ``s_phi3``           108.9 ps     158.9 ps  43.6 ps       43.6 ps   loop read registers
   ``s_norm_*``                        108.4 ps     158.9 ps  43.6 ps       43.6 ps   output registers of ``mk_nlms_norm``
   ``m_alpha``, ``m_beta``, ``m_phi``  229.4 ps     279.4 ps  -6.2 ps       -6.2 ps   write-back into the parameter
                                                                                      registers
   ``m_clamped``                       179.3 ps     229.3 ps  37.8 ps       37.8 ps   count into the clamp counter
   ``m_error``                         562.5 ps     562.5 ps  93.7 ps       93.75 ps  unit output, ``syn/constraint.sdc``
   ==================================  ===========  ========  ============  ========  ======================================

The budgets of the stage runs are given below, for Pass 1 on the stage
netlist ``d167e55736`` of the register stage on the window select and for
Pass 2 on ``c36e7e5343``. The layout of Pass 1 slot 2 in section 7.4 is of
the RTL before that register stage and took the budget of ``c36e7e5343``
(``s_lane`` 154.8 ps, ``s_window`` 348.8 ps, ``m_rg`` and ``m_centre``
639.0 ps at most). The Pass 2 outputs take the figures of all 16 lanes (in parentheses).

.. table:: Port budget of the stage runs, clock 1875 ps

   ======================  =======================  ===================  =========  =================  ========  ==============================
   Run                     Ports                    Longest, WC          Maximum    Shortest, BC       Minimum   Logic in the stage
   ======================  =======================  ===================  =========  =================  ========  ==============================
   ``mk_gsi_pass1_slot2``  ``s_lane``               100.5 ps             150.5 ps   43.5 ps            43.5 ps   slot history register
   ``mk_gsi_pass1_slot2``  ``s_window``             419.9 ps             469.9 ps   57.4 ps            57.4 ps   history or stage input, valid gate
   ``mk_gsi_pass1_slot2``  ``m_rg``, ``m_centre``   640.4 ps             690.4 ps   -6.9 ps            -6.9 ps   aGSI differences
   ``mk_gsi_pass1_slot2``  ``m_rg_clip``            19.3 ps              69.3 ps    -7.1 ps            -7.1 ps   aGSI clip register
   ``mk_gsi_pass1``        ``s_lane``               107.8 ps             157.8 ps   44.0 ps            44.0 ps   slot history register
   ``mk_gsi_pass1``        ``s_window``             419.9 ps             469.9 ps   53.7 ps            53.7 ps   history or stage input, valid gate
   ``mk_gsi_pass1``        ``m_rg``, ``m_centre``   1032.5 ps            1082.5 ps  -7.0 ps            -7.0 ps   aGSI products of slots 1 and 2
   ``mk_gsi_pass1``        ``m_rg_clip``            19.3 ps              69.3 ps    -7.1 ps            -7.1 ps   aGSI clip register
   ``mk_gsi_pass2``        ``s_model``, ``s_bank``  116.6 ps             166.6 ps   50.5 ps            50.5 ps   tag history registers
   ``mk_gsi_pass2``        ``s_window``             386.3 ps             436.3 ps   56.6 ps            56.6 ps   sample history, valid gate
   ``mk_gsi_pass2``        ``s_y``                  107.6 ps             157.6 ps   44.2 ps            44.2 ps   sample history register
   ``mk_gsi_pass2``        bank terms               187.5 ps             187.5 ps   93.75 ps           93.75 ps  unit ports,
                                                                                                                 ``syn/constraint.sdc``
   ``mk_gsi_pass2``        ``m_x``, ``m_clip``      109.7 ps (128.8 ps)  178.8 ps   20.3 ps (20.0 ps)  20.0 ps   output select and tag
   ======================  =======================  ===================  =========  =================  ========  ==============================

7.3 Checks
----------

After the flow, ``syn/pnr/corner_slack.tcl`` times the routed database at each
corner, and ``scripts/pnr_table.py`` fails a run on any condition below.

* a report or field that it needs is missing, or older than the step before
* a run config without ``PNR_UNIT``, ``PNR_UNIT_CELLS`` or ``PNR_COPIES``
* any net not routed, or a router DRC violation
* negative setup slack at the slow corner or hold slack at the fast corner
* a port other than the clock without a minimum and a maximum delay in the SDC
  that the flow wrote at the end
* a port delay in that SDC taken from the ideal clock edge rather than a
  register clock pin (section 7.2.1)

Setup at the fast corner and hold at the slow corner are reported and fail no
run. Both corners read one parasitics file and one macro timing view. Every
port of a run is timed against the delays of its SDC, so a path that leaves a
run is timed by that budget only. A run with ``rst_n`` times it as a port with
the delays of its SDC, and the reset and clock trees of ``mk_top`` are not
built. The logic of ``mk_farrow_est``, ``mk_nlms``, ``mk_bweq`` and the stage
outside their laid-out modules, stages 2 to 6 and the glue have no layout.
``build/pnr/pnr_table.txt`` holds one line per run.

7.4 Results
-----------

The table gives every completed layout, one row per run, from ``make pnr-unit
RUN=<run>`` at the commit of its row, which holds both the RTL and the config
of the run, and a new run adds its row of ``pnr_table.rst`` with the commit.
The three runs at ``10af748`` took its configs on the RTL of ``157ea5c``,
which holds the same RTL of their modules. The port delay column gives how the
SDC of that commit set the port delays, from a register clock pin as the
present check requires (section 7.3), or from the ideal clock edge on every
port or on the ports named. ``mk_guard`` at ``7ab2cf1`` and ``mk_pbank`` took
``mk_guard.sdc`` and ``mk_pbank.sdc``, which set every port delay from the same
registers as ``unit_clock.sdc`` does now. Slack is taken after routing. The
times, with two to eight threads on a shared machine, are upper bounds.

.. table:: Layout per run, clock 1875 ps

   ======================  ===========  ====================  =========  ======  =========  ========  ==========  =========  ===  ===================  ================
   Run                     Commit       Port delays           Synthesis  Cells   Setup, WC  Hold, BC  Setup, BC   Hold, WC   DRC  Time, peak memory    Result
   ======================  ===========  ====================  =========  ======  =========  ========  ==========  =========  ===  ===================  ================
   ``mk_ingest``           ``08798f4``  register pin          4,678      5,768   +845.5 ps  +28.5 ps  +1098.6 ps  +61.3 ps   0    15 min, 3.1 GB       met
   ``mk_axis_out``         ``08798f4``  register pin          5,195      8,056   +364.5 ps  +0.1 ps   +582.2 ps   +61.7 ps   0    18 min, 4.3 GB       met
   ``mk_calsched``         ``02a4d62``  register pin          9,985      10,496  +59.4 ps   +8.9 ps   +604.2 ps   +67.4 ps   0    29 min, 3.8 GB       met
   ``mk_ogcorr``           ``08798f4``  register pin          29,157     31,959  +42.9 ps   +39.4 ps  +886.3 ps   +89.5 ps   0    23 min, 8.7 GB       met
   ``mk_regs``             ``08798f4``  register pin          29,224     38,724  +81.2 ps   +49.6 ps  +657.7 ps   +103.5 ps  0    1 h 7 min, 13.2 GB   met
   ``mk_guard``            ``af11bc1``  register pin          73,466     77,982  +93.9 ps   +24.7 ps  +603.6 ps   +55.0 ps   0    1 h 3 min, 23.1 GB   met
   ``mk_guard``            ``7ab2cf1``  register pin          64,963     69,569  +41.7 ps   +25.2 ps  +600.5 ps   +54.0 ps   0    1 h 13 min, 21.5 GB  met, earlier RTL
   ``mk_pbank``            ``c009974``  register pin          67,222     77,587  +35.1 ps   +16.2 ps  +336.2 ps   +46.7 ps   0    1 h 26 min, 23.0 GB  met
   ``mk_gsi_pass1``        ``5848a81``  register pin          54,096     55,678  +349.5 ps  +34.0 ps  +708.7 ps   +67.9 ps   0    1 h 5 min, 15.4 GB   met
   ``mk_gsi_pass1_slot2``  ``6e8736c``  register pin          39,483     43,566  +34.2 ps   +32.9 ps  +842.7 ps   +67.4 ps   0    57 min, 11.8 GB      met, earlier RTL
   ``mk_guard_resid``      ``10af748``  ideal edge            5,650      6,311   +72.2 ps   +45.4 ps  +618.0 ps   +13.0 ps   0    1 h 1 min, 2.6 GB    met, earlier RTL
   ``mk_pbank_div``        ``10af748``  ideal edge            6,047      7,478   +688.0 ps  +28.5 ps  +1045.4 ps  +31.9 ps   0    1 h 29 min, 3.2 GB   met
   ``mk_gsi_agsi_slot1``   ``10af748``  ideal edge            11,549     11,904  +158.0 ps  +32.0 ps  +937.2 ps   +8.5 ps    0    1 h 50 min, 3.9 GB   met
   ``mk_bweq_lane``        ``0d1668a``  ideal edge            12,372     13,083  +81.1 ps   +60.7 ps  +705.1 ps   +71.6 ps   0    2 h 50 min, 4.4 GB   met
   ``mk_cos_lookup``       ``0952f7e``  ideal edge            8,162      8,392   +119.0 ps  +95.6 ps  +682.0 ps   +112.2 ps  0    30 min, 4.8 GB       met
   ``mk_nlms_loop``        ``fdf5898``  ideal at ``m_error``  24,780     25,556  +96.9 ps   +23.9 ps  +910.1 ps   +30.2 ps   0    1 h 20 min, 7.3 GB   met
   ``mk_nlms_norm``        ``0952f7e``  ideal edge            54,252     57,726  +3.7 ps    +24.9 ps  +739.6 ps   +54.0 ps   0    1 h 29 min, 15.3 GB  met
   ``mk_gsi_pass2``        ``6e8736c``  ideal at bank terms   56,404     57,830  +52.3 ps   +45.2 ps  +792.8 ps   +40.8 ps   0    49 min, 15.6 GB      met
   ======================  ===========  ====================  =========  ======  =========  ========  ==========  =========  ===  ===================  ================

The ideal-edge rows leave the insertion delay of the driving registers out of
the setup check on those ports, so their setup slack does not bound the paths
from them, and each would fail the present check. Each must be laid out again
under its present SDC (section 7.2.1). Three rows are of earlier RTL of their
module. ``mk_guard`` at ``7ab2cf1`` is from before the fold measure of the
out-of-band monitor (``6ae58eb``), ``mk_guard_resid`` from before the outlier
test on the folded error (``e6cd8bc``) and ``mk_gsi_pass1_slot2`` from before
the register stage on the window select (``19f82e7``).

The least setup slack of ``mk_guard`` is on the path from ``cfg_wdog_mult[6]``
through the divergence decision into the floor ``u_wdog.wd_floor[10]``, and
its least hold slack between two entries of the block history of the
out-of-band monitor.

The runs at ``08798f4`` had four threads each, one after the other, the run
at ``02a4d62`` two, and the stage runs four each. ``mk_guard`` at ``7ab2cf1``
ran to global routing with two threads and then with six in the same work
folder, and ``mk_pbank`` with four and then six, so their times are the sums
of their steps. The detailed routing of ``mk_gsi_pass1`` waited 5 minutes for
memory, which its time includes. ``mk_pbank`` and ``mk_guard`` at ``af11bc1``
ran with swap files of 12 GB and 16 GB, because their detailed routing peaked
above the 22 GB that the 24 GB machine leaves free. After global routing
``mk_pbank`` missed setup by 1.76 ps at one output port, on the path from the
input ``gd_rollback`` through the load select, and ``mk_guard`` at
``7ab2cf1`` by 0.18 ps, and both met after detailed routing. The least setup
slack of ``mk_ogcorr`` is on an input path, from the bank select bit
``s_code_tag[1]`` through the gain select, the product and the offset sum into
``g_sat[13].scaled[16]``, and that of ``mk_regs`` from ``s_apb_paddr[4]``
through the read multiplexer into ``s_apb_prdata[15]``.

The earlier attempts that missed are listed below, one line each with its
figure and cause. The ``DRT-0255`` stops at ``mk_axis_out`` came from
macro pins off their tracks (section 7.2), and with the old script and the
pins off track the same run stopped again with ``DRT-0255`` on 4 nets at the
flipped macro.

.. table:: Missed layout attempts

   ========================  ======================  =========================================================================
   Attempt                   Source                  Figure and cause
   ========================  ======================  =========================================================================
   ``mk_regs``, first        before ``10af748``      pin placement (``PPL-0024``), 9,208 port bits against 3,736 slots
   ``mk_guard_wdog``, first  before ``10af748``      pin placement, 3,552 ports against 3,028 slots
   ``mk_axis_out``, first    RTL before ``7bc9597``  macro write-pin hold, buffer limit at -127.1 ps, clock pins at die edge
   ``mk_axis_out``, between  RTL before ``7bc9597``  ``DRT-0255``, pins of two macros facing across a 4 um channel
   ``mk_axis_out``, second   RTL before ``7bc9597``  macro write-pin hold, buffer limit at -20.9 ps, write data from ports
   ``mk_axis_out``, third    RTL of ``388a75c``      ``DRT-0255`` on 9 nets at two macros, 1,074 hold buffers, 40 %, 2 um halo
   ``mk_axis_out``, fourth   RTL of ``388a75c``      ``DRT-0255`` on 5 nets at one macro, 1,197 hold buffers, 30 %, 6 um halo
   ``mk_axis_out``, fifth    ``146b180``             pins on their tracks, 0 DRC, hold -1.8 ps at 8 macro write pins, no margin
   ``mk_nlms_loop``, first   ``0952f7e``             setup -261.2 ps at 70 output ports under the 30 % budget between units
   Pass 1 slot 2, first      ``d666040``             setup -190.2 ps at 74 endpoints from ``s_lane`` under the budget between
                                                     units, hold +35.3 ps, 0 DRC, 54,941 cells, 1 h 38 min, 12.6 GB
   Pass 1 slot 0, first      ``6e8736c``             setup -198.0 ps at 71 endpoints from ``s_lane`` through the window select
                                                     into ``filter_i.sum_reg`` under the budget from the stage netlist, hold
                                                     +32.2 ps, 0 DRC, 81,125 cells, 1 h 29 min, 19.5 GB
   ``mk_guard``, first       ``2aa7d3e``             run to global routing only, setup -35.8 ps at 885 endpoints from
                                                     ``nl_test_error`` through the outlier test into the watchdog enables
   ``mk_pbank``, first       ``2aa7d3e``             run to global routing only, setup -83.8 ps at 13 endpoints from
                                                     ``target_reg`` through the mean sums
   ``mk_pbank``, second      ``c96fdbe``             run to global routing only, setup -0.53 ps at 2 output ports fed from
                                                     ``cfg_mode`` through the load select
   ``mk_calsched``, first    ``7bb152b``             hold -5.8 ps at 3 write-address pins of ``u_line.g_tile[1].u_macro``
                                                     with no repair margin, setup +49.9 ps, 0 DRC, 10,497 cells, 28 min,
                                                     4.7 GB
   ``mk_guard``, third       ``063dfff``             stopped in detailed routing, setup -108.8 ps after global routing at
                                                     2,403 endpoints from ``cfg_wdog_window`` through the window end into
                                                     the watchdog copies, 76,720 cells
   ``mk_guard``, fourth      ``fa552b0``             setup -77.5 ps at 1,256 endpoints from the fold ratio compare and from
                                                     ``cfg_wdog_mult`` and ``nl_test_error`` into about 2,400 copy enables
                                                     in one clock, hold +21.2 ps, 0 DRC, 82,641 cells, 1 h 18 min, 23.2 GB
   ========================  ======================  =========================================================================

7.5 Not Laid Out
----------------

The runs below have no layout, and ``make pnr`` has not run as a whole.

.. table:: Runs without a layout

   ======================  ======  ==================================================================
   Run                     Cells   State
   ======================  ======  ==================================================================
   ``mk_guard_wdog``       13,574  no result of the second attempt, laid out inside the whole ``mk_guard``
   ``mk_guard_oob``        45,109  not run (cells before the fold measure), laid out inside the whole
                                   ``mk_guard``
   ``mk_gsi_agsi``         96,707  not run, above the memory of detailed routing here
   glue of ``mk_top``      0       instances and wires only, nothing to place
   ======================  ======  ==================================================================

8. Mutation Testing
===================

``make mutants-draw`` draws RTL lines from ``rtl/mk_*.v`` with ``shuf`` and a
fixed seed, half from control logic and half from the datapath, and gives each
one fault from ``dv/mutants/operators.txt``. The first draw takes 30 lines, and
``--add N`` appends rows. A row of ``dv/mutants/mutants.tsv`` holds ``id``,
``file``, ``line``, ``class`` (control or datapath), ``operator``, the ``old``
and ``new`` line text, ``unit``, the ``test`` that must catch the fault and a
``waiver``, the reason a survivor is accepted.

``make mutants`` runs every named test on a clean copy, then each row on its
own copy in ``build/mutants/<id>/``, one row on each core. Only a failing test
run is a kill. A build error, a stale line, an empty test column, a test that
fails on the clean tree, a time-out, a survivor without a waiver, more than two
waived survivors and a failed equivalence proof each fail the target.

9. Continuous Integration
=========================

``.ci/run`` checks the tools, installs ``python3-venv`` and ``ccache`` where
missing, and runs ``make venv`` and ``make -k ci``, which runs test, lint,
elab, formal and mutants side by side (half the cores, two to five), then
coverage. Every check runs even when another fails, and synthesis, layout,
study and gate-level targets are not run. Builds compile through ``ccache``,
and the unit models at ``-O0``, while the top-level model keeps ``-Os``,
because at ``-O0`` its runs took 5 to 11 times longer.

9.1 Run Time
------------

The runs of ``.ci/run`` are given below, each on a fresh clone with an empty
``HOME`` on a shared machine, so the times are upper bounds (two-core runs
pinned with ``taskset -c 0,1``). Every check passed in every run, with the
known failures of its commit (13, 14 from ``c71eb6f`` and 15 from ``aa9fb0e``) counted as
expected, 8 formal runs, 33 mutants killed and 100 % of lines and branches.

.. table:: Whole CI runs, .ci/run

   ===========  =====  ================  =========  ===============  ==================================
   Commit       Cores  Wall clock        Test runs  Top-level build  Processor time, peak
   ===========  =====  ================  =========  ===============  ==================================
   ``de623b8``  8      37 min (2,205 s)  81         not given        not given
   ``0952f7e``  2      32 min (1,935 s)  81         1,226 s          2,932 s user, 209 s system, 3.3 GB
   ``7fbdee1``  2      40 min (2,423 s)  82         1,503 s          3,720 s user, 240 s system
   ``7cc2e53``  6      27 min (1,632 s)  82         not given        3,394 s user, 227 s system, 3.3 GB
   ``ae9f49f``  6      23 min (1,408 s)  82         not given        3,259 s user, 220 s system, 3.3 GB
   ``bdda73b``  8      17 min (1,039 s)  83         974 s            2,410 s user, 165 s system
   ``a8c39e2``  2      28 min (1,704 s)  86         not given        not given
   ``c71eb6f``  8      20 min (1,197 s)  108        1,089 s          2,867 s user, 189 s system
   ``aa9fb0e``  8      18 min (1,075 s)  114        not given        not given
   ``c6b9b70``  8      21 min (1,254 s)  117        not given        3,031 s user, 185 s system
   ===========  =====  ================  =========  ===============  ==================================

The RTL of ``0952f7e`` and ``7fbdee1`` is that of ``de623b8``, and ``make ci``
reads the same files at ``ae9f49f`` as at ``7cc2e53``. The run at ``bdda73b``
shared eight cores with a layout run of four threads, and the run at
``a8c39e2`` ran on cores 0 and 1 while detailed routing, gate-level builds and
the stage timing used the others. The run at ``c6b9b70`` shared the machine
with an X-start run of one netlist. Every run is inside the two hours that CI
must keep, and the two-core runs at ``0952f7e`` and ``7fbdee1`` miss the half
hour that it aims at, mostly in the top-level build.

10. Gate-Level Simulation
=========================

``make gate`` runs the top-level testbench under Verilator with netlists in
place of their RTL, and ``make gate-reset`` starts each unit netlist alone in
Icarus from X. Both run outside CI on the netlists of ``make synth``.

10.1 Netlists and Models
------------------------

A netlist from ``build/syn`` or ``GATE_NETLISTS`` (``unit=path``) is used only
when its stored digest equals that of the present sources, and otherwise the
target fails. The cells use the behavioral files of the ASAP7 PDK at zero
delay. Verilator 5.052 mis-schedules the PDK flop primitive (with it, 1,357
beats of ``top.smoke`` differed on the ``mk_pbank`` netlist, which Icarus found
equal to its RTL), so ``make gate`` models ``DFFHQx4_ASAP7_75t_R``, the only
flop cell, with ``dv/gate/asap7_dff_verilator.v``, and a run with ``gate.py sim
--pdk-flops`` is no evidence against a netlist.

10.2 Beat-for-Beat Runs
-----------------------

``make gate`` builds without the RTL and bound checkers of the modules that the
netlist defines, with the flags of ``make test`` without coverage and ``-CFLAGS
-O0``. ``dv/tb/check.py`` compares every beat, strobe, DAC word and APB
response with the model, and ``irq`` in every cycle, for each test of
``GATE_TESTS``, listed below.

.. table:: Tests of GATE_TESTS

   ===================  ======  =======================================================================
   Test                 Cycles  Exercised at gate level
   ===================  ======  =======================================================================
   ``smoke``            1,632   timing model in manual mode
   ``mode_change``      1,600   timing model in auto mode, iterations, form, Msigma and control changed
   ``bandwidth``        5,772   bandwidth model in auto mode until the estimator converges, then manual
   ``apb_read_timing``  2,455   ``irq`` raised seven times and cleared six times through ``IRQ_STATUS``
   ===================  ======  =======================================================================

Each word of ``GATE_UNITS`` is one build (units joined by ``+`` share it), with
the rest of the design in RTL. ``glue`` is the netlist of ``mk_top``,
``stage.top`` the own module of the stage netlist, and ``stage.agsi``,
``stage.pass1_0`` to ``stage.pass1_2`` and ``stage.pass2`` one kept module,
each in stage 1 (Pass 2 in lane 0). A build needs about 2.3 GB plus 20 KB per
gate cell, so the whole design (about 12.6 million cells) is never one build,
and stages 2 to 6 always run in RTL, because a stage netlist has no ``STAGE``
parameter.

10.3 X-Start Reset Check
------------------------

``make gate-reset`` runs each netlist alone in Icarus with every flop and macro
word unknown. Every port bit but ``clk`` and ``rst_n`` must have exactly one
row in ``dv/gate/reset_ports.txt``, and every input row but ``data`` names its
source, a checked output of another unit or a port of ``mk_top``. A bit index
may be a sum of numbers and integers of ``rtl/mk_defs.vh``, and ``[lsb+:width]``
is accepted, so the rows of the tag ports name the tag fields
(``m_x_tag[TAG_CLIP_LSB+:LANES]``) and follow a change of the tag layout. The
roles are listed below.

.. table:: Port roles of the reset check

   ==========  ======  ===================================================================================================
   Role        Port    Drive or check after reset
   ==========  ======  ===================================================================================================
   ``check``   output  known in every cycle, or with ``when <valid>`` in every cycle in which its valid bit is high
   ``apb``     APB     driven by the APB master of the bench, ``PRDATA`` known at the end of every read
   ``data``    either  an input driven X, an output not checked, with the reason in the row
   ``valid``   input   high in 3 of 4 cycles at random from the second cycle after reset, or with ``low <N>`` from cycle N
   ``strobe``  input   low for 256 cycles, then high in 1 of 32 cycles
   ``config``  input   the reset value, then a new value in 1 of 512 cycles, within the range of the row
   ``known``   input   a new value in every cycle, or with ``when <valid>`` while that valid is high and X otherwise
   ``sample``  input   a new value in every cycle
   ==========  ======  ===================================================================================================

The data rows are the sample buses, the correction coefficients and the clip
flags. ``oob_data`` of ``mk_guard`` and ``fe_slot_code`` of ``mk_nlms`` are
data but are driven as ``sample``, because the guard and the estimator decide
on them, so the chain of checks is open there. ``mk_farrow_est`` takes the slot
lanes and phases, and ``mk_nlms`` takes ``fe_read_lane``, in every cycle.

Each netlist runs with a reset of one clock edge, the hardest case, and of
four. A valid from another unit is low in the first cycle after reset, or for N
cycles with ``low <N>`` (``low 5`` on ``fe_slot_use``, ``low 0`` on
``sched_slot_valid``, ``low 3`` on the tag valid of ``mk_ogcorr``, ``low 6``
on that of ``mk_bweq``, ``low 19`` on that of stage 1 into ``mk_guard``,
``low 1`` on the other valids of ``mk_ingest``, ``mk_guard`` and
``mk_nlms``), and the run of the producing unit fails when its output is high
or unknown in those cycles. A row into the stage names the one instance that
its source drives (stage 1). The two tag valid bits from stage 6 into
``mk_bweq`` and into the out-of-band monitor of ``mk_guard`` have no ``low``
row, because the stage netlist runs as stage 1 only, so their low first cycle
is assumed, and the hold of ``mk_bweq`` counts its own six reset stages
only. Before the first edge every reset flop and at least one
checked output must be unknown, and every reset flop must be known after reset.
The checked outputs are sampled 2 ns before every edge for the unit's cycle
count, which covers its depth, 256 quiet cycles and the mean wait for a
configuration write. The stage is checked as its own module with X from every
kept module, and the glue check requires every driven unit input and every
top-level control bit to be wired to a checked output. ``make
gate-reset-break`` takes out the reset of one flop of a scratch netlist per row
of ``dv/gate/reset_breaks.txt`` and fails when the check misses it.

10.4 Results
------------

The runs below used the netlists of section 6.6 at seed 1 (``make gate
GATE_UNITS=<entry>``). Each row gives the last run of its entry and the
commit of the tree it ran on, with the other units in their RTL of that
commit. "Two" stands for ``top.smoke`` and ``top.mode_change``, "four" adds
``top.bandwidth`` and ``top.apb_read_timing``, and "exact" means that every
record matched the model (3,215, 3,110, 11,545 and 5,331 records). The peak
is that of Verilator.

.. table:: Gate-level runs, make gate

   ==========================================  =======  ======  ================  ===========  ==========================================
   Entry                                       Cells    Peak    Tests             Run at       Digests
   ==========================================  =======  ======  ================  ===========  ==========================================
   ``glue+mk_ingest+mk_calsched+mk_axis_out``  19,889   2.8 GB  four exact        ``d666040``  ``859d3184d8``, ``e8b0749680``,
                                                                                               ``a717c0f965``, ``2772090bd9``
   ``mk_ogcorr+mk_regs``                       58,653   3.3 GB  four exact        ``d666040``  ``fec5e422c4``, ``46ca5c70a4``
   ``mk_regs``                                 29,224   2.8 GB  four exact        ``2ab3d29``  ``4067d20929``
   ``mk_calsched+mk_guard``                    86,705   3.9 GB  four exact        ``b9e73f2``  ``036504cfdc``, ``7136a0d7fe``
   ``mk_guard``                                73,466   3.6 GB  four exact        ``a645c39``  ``9dea403348``
   ``mk_guard``, final netlist of its layout   77,982   3.6 GB  four exact        ``af11bc1``  layout at ``af11bc1``
   ``mk_pbank``                                67,222   3.4 GB  four exact        ``c009974``  ``3dd631c9dd``
   ``mk_farrow_est``                           123,955  5.1 GB  four, soak exact  ``d666040``  ``fad4ba7928``
   ``mk_bweq``                                 178,543  6.3 GB  four, soak exact  ``d666040``  ``6e56c4359e``
   ``mk_nlms``                                 291,874  8.7 GB  four exact        ``d666040``  ``b6991e44f0``
   ``stage.top``                               20,294   2.7 GB  four exact        ``5848a81``  stage ``d167e55736``
   ``stage.pass1_0``                           79,079   3.9 GB  four exact        ``a8c39e2``  stage ``d167e55736``
   ``stage.pass1_1``                           83,403   4.0 GB  four exact        ``a8c39e2``  stage ``d167e55736``
   ``stage.pass1_2``                           69,561   3.8 GB  four exact        ``a8c39e2``  stage ``d167e55736``
   ``stage.agsi``                              177,410  6.6 GB  two exact         ``0952f7e``  stage ``c36e7e5343``
   ``stage.pass2``                             94,155   4.4 GB  two exact         ``d666040``  stage ``c36e7e5343``
   ==========================================  =======  ======  ================  ===========  ==========================================

The final netlist of the ``mk_guard`` layout ran with ``GATE_NETLISTS=mk_guard=<work
folder>/results/asap7/mk_guard/base/6_final.v``, and its cells include the
buffers and tap cells of the layout. The RTL of ``0952f7e`` is that of
``de623b8``. The first entry ran with the
``mk_calsched`` netlist before the held sequence (``a717c0f965``), and the
``mk_calsched+mk_guard`` entry with the ``mk_guard`` netlist before the
watchdog window count from 1 (``7136a0d7fe``). The aGSI and Pass 2 modules,
whose RTL did not change with the register stage on the Pass 1 window select,
ran on the stage netlist before it (``c36e7e5343``) and not on
``d167e55736``. ``irq`` is high in 2,089 of the 2,455 cycles of
``top.apb_read_timing`` and low in the other tests, so the kept aGSI and
Pass 2 modules ran with ``irq`` low only. ``top.soak`` (22,331 records) is
the one test that sets the window-invalid term of ``mk_bweq`` on its own. The X-start results of ``make
gate-reset`` on the same netlists are given below. The rows from ``d6e63f4`` on
have the held valids and the final count of reset flops, and the others, whose
netlists take no held valid, ran before it.

.. table:: X-start check, make gate-reset

   ==================  ===========  ======  ==================  ============================================================
   Netlist             Reset flops  Cycles  Run at              Resets of one and four edges
   ==================  ===========  ======  ==================  ============================================================
   ``mk_ingest``       158          1,024   ``d6e63f4``         passed, 3 and 12 hold samples
   ``mk_calsched``     261          1,024   ``b9e73f2``         passed
   ``mk_axis_out``     68           1,024   ``d6e63f4``         passed
   ``mk_ogcorr``       88           512     ``14a9fe4``         passed, 3 and 6 hold samples
   ``mk_regs``         998          2,048   ``2ab3d29``         passed, 362 and 354 APB reads checked
   ``mk_guard``        579          2,048   ``af11bc1``         passed, 2 and 8 hold samples
   ``mk_guard`` final  580          2,048   ``af11bc1``         passed, 2 and 8 hold samples, final netlist of its layout
   ``mk_farrow_est``   26           1,024   ``d6e63f4``         passed, 5 and 8 hold samples
   ``mk_nlms``         101          1,024   ``d6e63f4``         passed, 1 and 4 hold samples
   ``mk_pbank``        5,855        2,048   ``c009974``         passed
   ``mk_bweq``         264          512     ``14a9fe4``         passed, 6 and 9 hold samples
   stage, own module   1,224        512     ``5848a81``         passed, 19 and 22 hold samples
   glue of ``mk_top``  no cells     wiring  before ``d6e63f4``  passed, 16,498 unit input bits and 88 top-level control bits
   ==================  ===========  ======  ==================  ============================================================

The reset flops are those with a reset gate in front of D, so their count
depends on the mapping (1,409 in the ``mk_regs`` netlist ``46ca5c70a4``,
998 in ``4067d20929`` with the same 1,997 flops). The hold check failed, as it must, on scratch port files that held
``s_code_tag[0]`` low for 4 cycles, put ``low 1`` on ``sched_slot_valid``,
held ``fe_slot_use`` low for 1,024 cycles, or held the tag valid of
``mk_ogcorr`` for 4 cycles or that of ``mk_bweq`` for 8 (a hold of 7 passes,
because the bench holds the input of ``mk_bweq`` low in its own first cycle).
A hold of 20 cycles on the tag valid of stage 1 into ``mk_guard`` failed
with a reset of four edges and passed with one, because the random input
valid of the stage left that cycle low. The netlists at ``14a9fe4`` are those of section
6.6 (``fec5e422c4`` and ``6e56c4359e``). The glue check was not run again
with the held valids. Of the 13 removals of ``make gate-reset-break`` below, 10
were found (seven units again at ``d6e63f4``, and ``ogcorr_tag_valid`` and
``bweq_window_valid`` at ``14a9fe4`` with their hold checks). The three missed bits are
overwritten before they are first read, so they cannot reach a port
(Merak-TIADC Known Issues, section 1).

.. table:: Single-reset removals, make gate-reset-break

   =====================  ============================================  ===================================================
   Row                    Flop                                          Outcome
   =====================  ============================================  ===================================================
   ``ingest_sticky``      ``ovr_sticky[0]`` of ``mk_ingest``            found, ``ovr_sticky`` unknown in cycle 0
   ``axis_offer``         ``offer_valid_reg`` of ``mk_axis_out``        found, ``m_axis_tvalid`` unknown in cycle 0
   ``regs_irq_status``    ``irq_status_reg[5]`` of ``mk_regs``          found, a read of ``IRQ_STATUS`` unknown
   ``ogcorr_tag_valid``   ``m_x_tag[0]`` of ``mk_ogcorr``               found, ``m_x_tag[0]`` not low in cycle 0
   ``calsched_fill``      ``fill_reg[5]`` of ``mk_calsched``            missed
   ``calsched_dist``      ``dist_reg[0]`` of ``mk_calsched``            found, ``cal_inject`` unknown in cycle 1
   ``farrow_pass_age``    ``pass_age_reg[8]`` of ``mk_farrow_est``      missed
   ``bweq_window_valid``  ``valid_reg[0]`` of ``mk_bweq``               found, ``m_out_tag[0]`` not low in cycle 1
   ``nlms_busy``          ``busy_reg[3]`` of ``mk_nlms``                found, ``inc_busy_skip`` unknown in cycle 25
   ``stage_tag_valid``    loop flop behind ``m_x_tag[0]`` of the stage  found, ``m_x_tag[0]`` not low in cycle 1, one edge
   ``guard_wdog_floor``   ``u_wdog.wd_floor[23]`` of ``mk_guard``       found, ``guard_floor`` unknown in cycle 0, one edge
   ``pbank_issue``        ``issue_item_reg[0]`` of ``mk_pbank``         missed
   ``pbank_pending``      ``pending_reg`` of ``mk_pbank``               found, ``commit_pending`` unknown in cycle 0
   =====================  ============================================  ===================================================
