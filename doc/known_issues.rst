=========================
Merak-TIADC Known Issues
=========================

1. Open Items
=============

Each line below is a failing test, a missed target, a check not run or a
weakness found by reasoning, with its reason. Failing tests stay in the suite
and are listed in ``dv/known_failures.txt``, so they run in ``make test`` and
are reported without failing it. The open items are listed in the table.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``mk_nlms`` misses 1875 ps
     - Best figure after two attempts: -229.4 ps at 461 endpoints, all in
       the first products of the normalization (``make synth-unit
       UNIT=mk_nlms``, Merak-TIADC Estimator, section 11). A rebalanced
       normalization reached -548.8 ps at 897 endpoints and was not kept. The
       normalization has nine pipeline stages for about nine multiply and
       add steps between ``u_l`` in ``T0+5`` and its use in ``T0+14``, so
       closing it needs a later normalization or an earlier ``u_l``, which
       is a schedule change of the specification.
   * - ``mk_bweq`` has no synthesis figure
     - Its first run was stopped by the kernel for lack of memory while
       other builds filled the machine, and the second and third were
       stopped while still in ABC mapping, after 26 and 52 minutes of
       processor time (``make synth-unit UNIT=mk_bweq``, ABC speed script
       with the 1875 ps target).
   * - Full-size ``mk_gsi_stage`` is far above the planned cell count
     - ``make synth-stage`` gives 1,990,358 cells and meets 1875 ps at the
       slow corner (+59.4 ps, no failing endpoint). The sixteen Pass 2 lanes
       take 1.51 million cells, and the ABC area script builds the adder
       trees from simple cells without the library's full-adder cell.
   * - Layout (``make pnr``) was not run, and no synthesized netlist was
       simulated
     - The reduced stage (4 lanes) is above the 40,000-cell layout guide
       and its figures (104,632 cells, +103.4 ps) predate the current stage
       RTL. The gate-level top-level test from X in Icarus has not been
       run. Both are required for a release.
   * - Paths across unit boundaries are timed by budget only
     - ``make synth`` times every unit against the port delays of
       ``syn/constraint.sdc`` and the glue of ``mk_top`` register to
       register. No path is timed through two units at once, stages 2 to 6
       are not synthesized apart from stage 1 (they differ only in the
       ``STAGE`` constant), and the clock tree, placement and paths from
       ``rst_n`` are left to layout.
   * - ``mk_calsched`` hold slack is +1.4 ps at the fast corner
     - The path ends at the write address of a register-file macro, whose
       Liberty view asks for 50 ps of hold on every input. The layout flow
       must repair hold there.
   * - Register-file write mask polarity is assumed
     - ``wmask_in`` of ``fakeregfile_64x64`` is tied high and taken as
       active high, because neither the Liberty nor the LEF view of the
       platform states its polarity.
   * - Estimator convergence at Msigma 63 and in the bandwidth model
     - Thirteen ``top.est_*`` runs miss the target 2 figure (mean-square
       parameter error below 1e-6 within 20,000 sample periods), although
       the RTL equals the bit-accurate model in every run. Target 2 is
       defined at Msigma 7. At Msigma 63 a sub-ADC gets about 20 updates in
       20,000 samples, and the bandwidth model converges more slowly, with
       the double-precision model missing by the same order. The figures are
       in the Merak-TIADC Verification Plan, section 5.
   * - LMS at the step size of the method paper misses the target 2 figure
     - ``top.est_lms`` (``MU`` 0.2) leaves a beta error of 1.4e-6 after
       20,000 samples. The specification recommends ``MU`` 0.5 for LMS,
       which ``top.est_lms_mu05`` runs.
   * - Slot phase is rounded to 1/4096 turn
     - Off the 2^20 grid of ``REF_FREQ`` or ``TRIM_PHASE`` the reference
       terms ``u_l`` carry a phase error of up to pi/4096 rad. A trim
       residual is common to every slot and may bias phi.
   * - A step size above 2 during acquisition is not caught
     - In acquisition the watchdog is disarmed and only ``OUTLIER_CEIL``
       applies, so a divergence that starts there is caught by neither rule
       (Merak-TIADC Estimator, section 7.10).
   * - Target 3 parameter moves at ``MU`` 1.0 with thermal noise leave
       about 30% margin
     - With 0.14 LSB rms of noise the estimator's own jitter takes a
       parameter up to 5.5e-4 from its mean before any event, and the
       largest move over the four seeds of ``top.target3_robustness*`` is
       6.9e-4 (seed 4). Measured from the state of one cycle it reaches
       8.6e-4. In the model a step of 0.5 halves the jitter.
   * - The double-precision reference follows the bank cadence
     - With thermal noise a reference frozen at the first block of the window
       moves between 57.36 and 58.57 dB over the target 3 seeds, and seed 3
       misses it by 1.15 dB. ``check.py`` compares with the model's estimate
       taken every ``COMMIT_INTERVAL`` cycles (worst gap 0.37 dB) and prints
       both.
   * - Uncorrected offsets alone barely register at the out-of-band monitor
     - An offset pattern alternating at pi reads about 100 on ``OOB_POWER``
       against a threshold of 20,000, so the start-up reading of design
       review finding R10 does not hold at this monitor.
       ``top.guard_oob_startup`` uses an offset pattern at 0.875 pi.
   * - Bandwidth-model compensation is limited by the equalizer window
     - The two-pass aGSI with the committed tables reaches 58.2 dB against
       60.9 dB with an exact equalizer (``make study``, bandwidth model,
       12-bit, Msigma 7). The response of 1/F(e^jw,0) needs taps to
       ``d = 24`` and mk_bweq holds ``d = -16 .. 16``. Moving the window to
       ``d = -8 .. 24`` reaches 60.6 dB in the model and needs one more
       block of history in mk_bweq. No target case uses this model.
   * - The RTL bandwidth test gains less than the model from the new
       equalizer
     - ``top.bandwidth`` rose from 55.75 dB to 56.20 dB with the minimax
       equalizer table, against 1.9 dB in the double-precision study. The
       cause has not been looked into.
   * - ``make test`` runs the coverage-instrumented build
     - Test and coverage share one build. The unit run logs of the plain and
       the instrumented builds were compared and are the same, but no
       top-level run was compared between them.
   * - ``cal_inject`` is gated by ``rst_n``
     - The strobe register holds the cycle-0 strobes at reset, and an AND
       with ``rst_n`` keeps the port low during reset. It is the only output
       that does not leave a register directly.
   * - Verilator places no coverage point on a continuous assignment
     - Coverage of the datapath is judged by the exact model comparison.
   * - Formal proofs leave the arithmetic out
     - The slot-phase arithmetic of ``mk_calsched``, the update arithmetic of
       ``mk_nlms`` and the guard's running levels are not proved, and the
       bank hold-off is proved on the bank write enables rather than on the
       bank values.
   * - The ``mk_calsched`` proof is close to its time limit
     - It takes about 3 minutes of processor time and reached 594 s of the
       600 s wall-clock limit of ``dv/formal/run_formal.sh`` on a loaded
       machine.
   * - Three reachable branch points are never hit
     - The saturation of the consecutive-outlier count of ``mk_guard_resid``,
       the saturation of the step backoff of ``mk_guard_wdog`` and the
       saturated response word of ``mk_farrow_est`` are reached by no test
       (Merak-TIADC Code Coverage, section 3).
   * - The spur figure printed for ``target3_robustness`` is not meaningful
     - ``check.py`` measures the interleave spurs of target 3 over the
       segments left after the events are cut out, where the joins read
       about -40 dBFS in the RTL and the model alike. Only target 1 checks
       the spur limit, and target 3 checks SNDR only, as the requirements
       state.
   * - CI time on 2 cores was not measured
     - ``.ci/run`` took 25 minutes on 8 cores on a fresh clone, with two
       unit syntheses running beside it. The top-level build took 18 minutes
       of it, the ``mk_gsi_stage`` unit build 13 minutes and ``make elab`` of
       ``mk_top`` 14 minutes. ``read_slang`` of ``mk_top.v`` alone, with every
       unit as a black box, takes 295 s and 2.4 GB against 19 s for the
       version before the guard wiring, and the construct behind the rise
       has not been found. On 2 cores the
       checks run one after another and are expected to take two to three
       times as long.
