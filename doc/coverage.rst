=============================
Merak-TIADC Code Coverage
=============================

1. Method
=========

Code coverage is measured with Verilator line coverage, which counts each
procedural block as a line point and each arm of an ``if``, a ``case`` and a
conditional operator as a branch point. All unit testbenches in ``dv/unit``
and all top-level tests in ``dv/tb/tests`` are built with ``--coverage-line``
and ``--coverage-user`` and run on seed 1 with the flags of ``make test``.
Each top-level run is then compared with the bit-accurate model by
``dv/tb/check.py``, so a test counts as passed only under the same rule as in
``make test``. ``verilator_coverage`` merges the data files of all runs.

A point is counted once per source position, summed over the instances of
its module, so it is covered when any instance reaches it in any test. Only
``rtl/*.v`` is counted. The testbenches and the bound checkers in ``dv/sva``
are left out. The generated cosine table in ``rtl/mk_cos_table.vh`` is listed
in the report but not counted, because its 1,026 case arms would outweigh
the rest of the design. ``mk_top.v`` holds only instances and assignments, so
it carries no point.

The requirement is 90% of the line points and 90% of the branch points. The
target fails below either figure. It also fails when a cover point of the test
plan is not hit, when a test fails that is not a known failure, when a run
writes no coverage data, and when an exclusion matches no point or matches a
point that was hit.

Note that a continuous assignment carries no line point. Most of the
datapath is written as continuous assignments, so it is seen here only
through the branch points of its conditional operators. Its arithmetic is
checked by the model comparison of the tests. Toggle coverage is not
collected, because instrumenting every bit of the sixteen lanes and six
stages would multiply the build time of the top-level testbench.

2. Running
==========

``make coverage`` runs ``scripts/coverage.py`` with the project Python.
The script drives ``scripts/run_tests.py`` for the builds and runs, so test
selection, seeds and time limits behave as in ``make test``. Everything is
written under ``build/coverage``.

The outputs are listed below.

.. list-table:: Outputs in build/coverage
   :header-rows: 1

   * - File
     - Content
   * - ``report.txt``
     - figures per file and in total, cover points, exclusions
   * - ``uncovered.txt``
     - every point never hit, by file, line and arm
   * - ``annotated/``
     - sources annotated by ``verilator_coverage``
   * - ``merged.dat``
     - merged coverage data of every run
   * - ``results.json``
     - result of every test, as written by ``run_tests.py``

``scripts/coverage.py --no-run`` rebuilds the report from the data of the
last run, for example after an exclusion is edited. It runs no test, so its
result is never a sign-off figure.

The top-level build dominates the run time. Coverage is switched off in
``mk_gsi_tap_sum.v`` and ``mk_cos_table.vh`` for that build only, through a
Verilator configuration file that the script writes. These two files hold
about 20,000 of its 25,000 point instances, one per lane, tap and stage, and
instrumenting them raised its build time from 9 to 27 minutes. Their figures
come from the unit testbenches. A point of these files that only the top-level
tests reach would therefore be reported as missed, never as hit. Verilator
keeps the table points where ``mk_calsched.v`` includes the table, which does
not matter because the table is not counted.

3. Results
==========

The figures below were measured on seed 1 with ``scripts/coverage.py
--jobs 1``, the script of ``make coverage``, over 16 unit runs and 19
top-level tests. Every test passed except ``target3_robustness``, a known
failure, whose run is merged like every other. The whole run took 19 minutes
with one build at a time. The top-level build took 9 minutes of it and the
unit build of ``mk_gsi_stage`` 4 minutes.

.. list-table:: Line and branch coverage per file
   :header-rows: 1

   * - File
     - Lines hit
     - Line coverage
     - Branches hit
     - Branch coverage
     - Excluded
   * - ``mk_axis_out.v``
     - 11/12
     - 91.7%
     - 20/20
     - 100.0%
     - 0
   * - ``mk_bweq.v``
     - 24/24
     - 100.0%
     - 17/17
     - 100.0%
     - 6
   * - ``mk_calsched.v``
     - 10/11
     - 90.9%
     - 56/56
     - 100.0%
     - 2
   * - ``mk_cos_lookup.v``
     - 2/2
     - 100.0%
     - 4/4
     - 100.0%
     - 0
   * - ``mk_farrow_est.v``
     - 41/41
     - 100.0%
     - 30/30
     - 100.0%
     - 0
   * - ``mk_gsi_agsi.v``
     - 13/13
     - 100.0%
     - 6/6
     - 100.0%
     - 20
   * - ``mk_gsi_csa.v``
     - 1/1
     - 100.0%
     - 0/0
     - 100.0%
     - 8
   * - ``mk_gsi_pass1.v``
     - 3/3
     - 100.0%
     - 2/2
     - 100.0%
     - 4
   * - ``mk_gsi_pass2.v``
     - 3/3
     - 100.0%
     - 2/2
     - 100.0%
     - 0
   * - ``mk_gsi_stage.v``
     - 18/18
     - 100.0%
     - 34/34
     - 100.0%
     - 4
   * - ``mk_gsi_tap_sum.v``
     - 4/4
     - 100.0%
     - 6/6
     - 100.0%
     - 39
   * - ``mk_guard.v``
     - 8/8
     - 100.0%
     - 8/8
     - 100.0%
     - 0
   * - ``mk_ingest.v``
     - 12/12
     - 100.0%
     - 10/10
     - 100.0%
     - 0
   * - ``mk_nlms.v``
     - 35/35
     - 100.0%
     - 34/34
     - 100.0%
     - 0
   * - ``mk_nlms_loop.v``
     - 15/15
     - 100.0%
     - 2/2
     - 100.0%
     - 0
   * - ``mk_nlms_norm.v``
     - 14/14
     - 100.0%
     - 4/4
     - 100.0%
     - 0
   * - ``mk_ogcorr.v``
     - 9/9
     - 100.0%
     - 8/8
     - 100.0%
     - 0
   * - ``mk_pbank.v``
     - 38/38
     - 100.0%
     - 54/54
     - 100.0%
     - 0
   * - ``mk_pbank_div.v``
     - 5/5
     - 100.0%
     - 4/4
     - 100.0%
     - 0
   * - ``mk_ram_1r1w.v``
     - 2/2
     - 100.0%
     - 4/4
     - 100.0%
     - 0
   * - ``mk_recip.v``
     - 10/10
     - 100.0%
     - 0/0
     - 100.0%
     - 2
   * - ``mk_regs.v``
     - 70/70
     - 100.0%
     - 78/78
     - 100.0%
     - 0
   * - Total
     - 348/350
     - 99.4%
     - 383/383
     - 100.0%
     - 85

Two points were never hit. The branch of ``mk_axis_out.v`` in which the
offered beat is accepted while the second register is held and a FIFO read
returns (lines 121 to 123) is reachable and needs a test. The saturation of
the distance counter of ``mk_calsched.v`` (lines 235 and 236) has not been
shown to be unreachable, so it stays counted as missed.

4. Cover Points
===============

The cover points of the test plan are those of the Verification Plan,
section Cover Points. The testbench counts them and prints
``cover <count> <name>`` at the end of every top-level run, and the script
reads these lines from the run logs. A point given with letters for numbers,
such as ``Msigma change from M, block residue r``, is hit by any value. The
point ``iterations i, form f, model m`` must be hit at all 28 settings of
iterations 0 to 6, GSI and aGSI form, and timing and bandwidth model.

Cover points written as SVA ``cover property`` or as covergroups would be
read from the coverage data, because ``get_coverage()`` returns 0 under
Verilator. The design has none at present, and the report says so.

Every cover point of the plan was hit, as listed below. The settings point
was also hit with iteration count 7, which acts as 6.

.. list-table:: Test plan cover points
   :header-rows: 1

   * - Cover point
     - Count
     - Hit by
   * - three reserved lanes in one block
     - 24530
     - 19 tests
   * - reserved lane 15 and a reserved lane in the next block
     - 12446
     - 19 tests
   * - Msigma change from M, block residue r
     - 215
     - 84 settings, 6 tests
   * - overflow, FIFO full with no acceptance
     - 3
     - ``backpressure``
   * - discard with a backlog, running
     - 1
     - ``backpressure``
   * - discard with a backlog, stalled
     - 1
     - ``backpressure``
   * - beat accepted at the fixed latency
     - 86297
     - 19 tests
   * - reset with beats held
     - 34
     - ``reset_traffic``, ``target2_convergence``
   * - reset with an APB transfer started
     - 1
     - ``reset_traffic``
   * - APB access phase in cycle 0 after reset
     - 1
     - ``reset_traffic``
   * - commit with blocks in flight
     - 12
     - ``bank_commit``, ``lane15_lane0``, ``lane_delay``, ``msigma_sweep``, ``smoke``
   * - commit request inside the hold-off
     - 1
     - ``bank_commit``
   * - over-range on a reserved sample
     - 1
     - ``ovr_reserved``
   * - reserved sample in an invalid block
     - 139
     - ``backpressure``, ``valid_gap``
   * - iterations i, form f, model m
     - 94242
     - all 28 settings, 19 tests

5. Exclusions
=============

Exclusions are listed in ``dv/coverage_exclusions.txt``, one line each with
the file, the position and the reason. The position is a line, a line range,
a ``/pattern/`` matched against the source line of the point, or
``function:name`` for every point of a function body. A suffix ``@arm``
restricts it to one arm (``@else``). Only unreachable code is excluded.

The exclusions in force are listed below.

.. list-table:: Exclusions
   :header-rows: 1

   * - File
     - Position
     - Points
     - Reason
   * - ``mk_bweq.v``
     - ``function:acc_width``
     - 5
     - elaboration-time constant function
   * - ``mk_calsched.v``
     - ``function:start_entry``
     - 2
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:bit_length``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:tap_of``
     - 1
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:largest_tap``
     - 6
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:pair_possible``
     - 7
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:distance_rom``
     - 2
     - elaboration-time constant function
   * - ``mk_gsi_csa.v``
     - ``function:rows_after``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_csa.v``
     - ``function:level_count``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_pass1.v``
     - ``function:bit_length``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_stage.v``
     - ``function:bit_length``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:tap_of``
     - 1
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:digit_of``
     - 8
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:digit_count``
     - 6
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:max_digits``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:tap_offset``
     - 6
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:offset_row``
     - 4
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:magnitude``
     - 6
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:bit_length``
     - 4
     - elaboration-time constant function
   * - ``mk_recip.v``
     - ``function:seed_table``
     - 2
     - elaboration-time constant function
   * - ``mk_bweq.v``
     - ``/if \(group < GROUPS\)/@else``
     - 1
     - 33 taps fill 9 groups in 3 parts exactly, so group < GROUPS always holds
