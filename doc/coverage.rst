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

The figures below were measured on seed 1 by ``make coverage`` from the runs
of ``make test`` in ``.ci/run`` on a fresh clone of ``c71eb6f``, over 24 unit
runs and 82 top-level tests. The 14 known failures of ``dv/known_failures.txt``
are merged like every
other run. ``mk_ram_1r1w.v`` and ``mk_top.v`` hold no procedural block and
give no point.

.. list-table:: Line and branch coverage per file
   :header-rows: 1

   * - File
     - Lines hit
     - Line coverage
     - Branches hit
     - Branch coverage
     - Excluded points
   * - ``mk_axis_out.v``
     - 12/12
     - 100.0%
     - 26/26
     - 100.0%
     - 0
   * - ``mk_bweq.v``
     - 7/7
     - 100.0%
     - 10/10
     - 100.0%
     - 12
   * - ``mk_calsched.v``
     - 11/11
     - 100.0%
     - 60/60
     - 100.0%
     - 2
   * - ``mk_cos_lookup.v``
     - 2/2
     - 100.0%
     - 4/4
     - 100.0%
     - 0
   * - ``mk_farrow_est.v``
     - 43/43
     - 100.0%
     - 33/33
     - 100.0%
     - 1
   * - ``mk_gsi_agsi.v``
     - 13/13
     - 100.0%
     - 6/6
     - 100.0%
     - 28
   * - ``mk_gsi_csa.v``
     - 1/1
     - 100.0%
     - 0/0
     - 100.0%
     - 8
   * - ``mk_gsi_pass1.v``
     - 4/4
     - 100.0%
     - 2/2
     - 100.0%
     - 4
   * - ``mk_gsi_pass2.v``
     - 5/5
     - 100.0%
     - 10/10
     - 100.0%
     - 0
   * - ``mk_gsi_stage.v``
     - 17/17
     - 100.0%
     - 26/26
     - 100.0%
     - 4
   * - ``mk_gsi_tap_sum.v``
     - 4/4
     - 100.0%
     - 6/6
     - 100.0%
     - 52
   * - ``mk_guard.v``
     - 9/9
     - 100.0%
     - 10/10
     - 100.0%
     - 0
   * - ``mk_guard_oob.v``
     - 27/27
     - 100.0%
     - 16/16
     - 100.0%
     - 3
   * - ``mk_guard_resid.v``
     - 20/20
     - 100.0%
     - 16/16
     - 100.0%
     - 0
   * - ``mk_guard_wdog.v``
     - 17/17
     - 100.0%
     - 30/30
     - 100.0%
     - 0
   * - ``mk_ingest.v``
     - 12/12
     - 100.0%
     - 10/10
     - 100.0%
     - 0
   * - ``mk_nlms.v``
     - 40/40
     - 100.0%
     - 34/34
     - 100.0%
     - 0
   * - ``mk_nlms_loop.v``
     - 9/9
     - 100.0%
     - 6/6
     - 100.0%
     - 0
   * - ``mk_nlms_norm.v``
     - 20/20
     - 100.0%
     - 6/6
     - 100.0%
     - 0
   * - ``mk_nlms_power.v``
     - 3/3
     - 100.0%
     - 0/0
     - 100.0%
     - 0
   * - ``mk_ogcorr.v``
     - 9/9
     - 100.0%
     - 8/8
     - 100.0%
     - 0
   * - ``mk_pbank.v``
     - 39/39
     - 100.0%
     - 78/78
     - 100.0%
     - 0
   * - ``mk_pbank_div.v``
     - 5/5
     - 100.0%
     - 4/4
     - 100.0%
     - 0
   * - ``mk_recip.v``
     - 9/9
     - 100.0%
     - 0/0
     - 100.0%
     - 2
   * - ``mk_regs.v``
     - 55/55
     - 100.0%
     - 62/62
     - 100.0%
     - 0
   * - Total
     - 393/393
     - 100.0%
     - 463/463
     - 100.0%
     - 116

The saturation of the consecutive-outlier count of ``mk_guard_resid.v``
(line 192) is hit by ``branch_outlier_run``, and the saturation of the step
backoff of ``mk_guard_wdog.v`` (line 138) by ``branch_backoff``. The
subfilter response saturation of ``mk_farrow_est.v`` (line 199) cannot act,
because ``sum |C_l|`` is at most 7.62 for every committed table, and it is
excluded.

The branch of ``mk_axis_out.v`` for a FIFO read landing while the second
register is held, and the clamp of the ``mk_calsched.v`` distance counter,
were never hit in earlier runs. The proof invariants ``h_flight_room`` and
``h_since_bound`` of ``make formal`` show both unreachable, and both were
removed from the RTL.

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

In the run of section 3 at ``c71eb6f``, over 82 top-level tests, every cover
point of the plan was hit, as listed below. A point hit by more than six tests
is given with the number of tests. The point ``Msigma change from M, block
residue r`` was hit with 146 pairs of values, and the settings point was also
hit with iteration count 7, which acts as 6.

.. list-table:: Test plan cover points
   :header-rows: 1

   * - Cover point
     - Count
     - Hit by
   * - three reserved lanes in one block
     - 106,013
     - 82 tests
   * - reserved lane 15 and a reserved lane in the next block
     - 60,417
     - 82 tests
   * - Msigma change from M, block residue r
     - 405
     - 28 tests
   * - sequence held by a lead decrease
     - 225
     - ``lead_decrease_busy``, ``lead_decrease_data``,
       ``lead_decrease_data_m7``, ``msigma_sweep``, ``soak``, ``soak_seed2``
   * - overflow, FIFO full with no acceptance
     - 99
     - ``backpressure``, ``soak``, ``soak_seed2``
   * - discard with a backlog, running
     - 49
     - ``backpressure``, ``soak``, ``soak_seed2``
   * - discard with a backlog, stalled
     - 43
     - ``apb_read_timing``, ``backpressure``, ``soak``, ``soak_seed2``
   * - beat accepted at the fixed latency
     - 442,253
     - 82 tests
   * - reset with beats held
     - 161
     - 26 tests
   * - reset with an APB transfer started
     - 6
     - ``reset_traffic``, ``soak``, ``soak_seed2``
   * - APB access phase in cycle 0 after reset
     - 6
     - ``reset_traffic``, ``soak``, ``soak_seed2``
   * - commit with blocks in flight
     - 363
     - 17 tests
   * - commit request inside the hold-off
     - 283
     - ``bank_commit``, ``soak``, ``soak_seed2``
   * - over-range on a reserved sample
     - 15
     - ``ovr_reserved``, ``soak``, ``soak_seed2``
   * - reserved sample in an invalid block
     - 946
     - ``backpressure``, ``guard_reacquire``, ``ref_band``, ``soak``,
       ``soak_seed2``, ``valid_gap``
   * - iterations i, form f, model m
     - 493,095
     - 82 tests
   * - guard event reject on a beat
     - 6,515
     - 14 tests
   * - guard event out of band on a beat
     - 15,674
     - 16 tests
   * - guard event rollback on a beat
     - 269
     - ``branch_backoff``, ``guard_divergence``, ``guard_rollback``,
       ``guard_rollback_trim``, ``soak``, ``soak_seed2``
   * - guard event acquisition on a beat
     - 376,725
     - 82 tests
   * - guard acquisition exit after reset
     - 1
     - ``guard_startup``
   * - guard acquisition entry on a model change
     - 1
     - ``guard_startup``
   * - guard acquisition restart on consecutive outliers
     - 1
     - ``guard_reacquire``
   * - guard out-of-band flag at start-up
     - 1
     - ``guard_oob_startup``
   * - guard out-of-band flag by the fold measure
     - 6
     - ``guard_oob_band``, ``guard_oob_band_090``, ``guard_oob_band_099``,
       ``guard_oob_band_099_gsi``, ``guard_oob_band_gsi``,
       ``guard_oob_band_low``
   * - guard rollback with updates in flight
     - 1
     - ``guard_rollback``
   * - guard rollback with a common trim error
     - 1
     - ``guard_rollback_trim``
   * - guard step backoff after a divergence
     - 2
     - ``guard_divergence``, ``guard_rollback``
   * - guard step backoff recovered
     - 1
     - ``guard_divergence``
   * - guard clean windows under drift
     - 2
     - ``guard_drift``, ``guard_drift_noise``
   * - guard consecutive-outlier count held at 255
     - 1
     - ``branch_outlier_run``
   * - guard step backoff held at 7
     - 3
     - ``branch_backoff``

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
     - Reason
   * - ``mk_bweq.v``
     - ``function:slot_tap``
     - elaboration-time constant function
   * - ``mk_bweq.v``
     - ``function:slot_of``
     - elaboration-time constant function
   * - ``mk_bweq.v``
     - ``function:slot_table``
     - elaboration-time constant function
   * - ``mk_bweq.v``
     - ``function:impulse``
     - elaboration-time constant function
   * - ``mk_calsched.v``
     - ``function:start_entry``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:bit_length``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:tap_of``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:largest_tap``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:pair_possible``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:distance_rom``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:sum_bound``
     - elaboration-time constant function
   * - ``mk_gsi_agsi.v``
     - ``function:wide_bit_length``
     - elaboration-time constant function
   * - ``mk_guard_oob.v``
     - ``function:high_tap``
     - elaboration-time constant function
   * - ``mk_gsi_csa.v``
     - ``function:rows_after``
     - elaboration-time constant function
   * - ``mk_gsi_csa.v``
     - ``function:level_count``
     - elaboration-time constant function
   * - ``mk_gsi_pass1.v``
     - ``function:bit_length``
     - elaboration-time constant function
   * - ``mk_gsi_stage.v``
     - ``function:bit_length``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:tap_of``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:digit_mask``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:bit_count``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:nth_bit``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:distance_of``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:shared_mask``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:row_counts``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:tap_rows``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:row_bases``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:max_tap_rows``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:tap_offset``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:offset_row``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:magnitude``
     - elaboration-time constant function
   * - ``mk_gsi_tap_sum.v``
     - ``function:bit_length``
     - elaboration-time constant function
   * - ``mk_recip.v``
     - ``function:seed_table``
     - elaboration-time constant function
   * - ``mk_farrow_est.v``
     - ``/if \(sum\[ACC_W-1:GE_W\+18\] ==/@else``
     - the sum of the magnitudes of ``C_l`` is at most 7.62 for every committed table, so the magnitudes of ``GR_l`` and ``GI_l`` stay below 2^21 and the 22-bit saturation never acts

