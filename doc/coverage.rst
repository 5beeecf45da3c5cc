=============================
Merak-TIADC Code Coverage
=============================

1. Method
=========

Code coverage is measured with Verilator line coverage, which counts every
procedural block as a line point and every arm of an ``if``, a ``case`` and a
conditional operator as a branch point. Every unit testbench in ``dv/unit``
and every top-level test in ``dv/tb/tests`` is built with ``--coverage-line``
and ``--coverage-user`` and run on seed 1 with the flags of ``make test``.
Each top-level run is then compared with the bit-accurate model by
``dv/tb/check.py``, so a test counts as passed only under the same rule as in
``make test``. ``verilator_coverage`` merges the data files of every run.

A point is counted once per source position, summed over every instance of
its module, so it is covered when any instance reaches it in any test. Only
``rtl/*.v`` is counted. The testbenches and the bound checkers in ``dv/sva``
are left out. The generated cosine table in ``rtl/mk_cos_table.vh`` is listed
in the report but not counted, because its 1,026 case arms would outweigh
the rest of the design. ``mk_top.v`` holds only instances and assignments, so
it carries no point.

The requirement is 90% of the line points and 90% of the branch points. The
target fails below either figure. It also fails when a cover point of the test
plan is not hit, when a test fails, when a run writes no coverage data, and
when an exclusion matches no point or matches a point that was hit.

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
instrumenting them raised its build time from 10 to 27 minutes. Their figures
come from the unit testbenches. A point of these files that only the top-level tests reach would
therefore be reported as missed, never as hit.

3. Results
==========

RESULTS_PLACEHOLDER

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

COVER_PLACEHOLDER

5. Exclusions
=============

Exclusions are listed in ``dv/coverage_exclusions.txt``, one line each with
the file, the position and the reason. The position is a line, a line range,
a ``/pattern/`` matched against the source line of the point, or
``function:name`` for every point of a function body. A suffix ``@arm``
restricts it to one arm (``@else``). Only unreachable code is excluded.

The exclusions in force are listed below.

EXCLUSION_PLACEHOLDER
