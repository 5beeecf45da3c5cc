=============================
Merak-TIADC Design Review
=============================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had no
part in it and who saw only the requirements and the plan. Each finding below
is a concrete failing case worked through the plan. The plan was corrected
before the specification was written, and every finding names the test or run
that covers it. A later reading of the corrected plan added findings R13 to
R17. Findings whose test does not pass yet, or whose run was not made, are
also listed in Merak-TIADC Known Issues (``doc/known_issues.rst``).

2. Findings
===========

The findings are listed below with their fix and covering test or run. Plain
test names are top-level tests of ``dv/tb/tests``. Unit tests are those of
``dv/unit``, model tests are the pytest cases of ``dv/model/tests``, and the
proofs of ``make formal`` are those of ``dv/formal``. Synthesis figures are
given once, in Merak-TIADC Build and Check Flow, section 6.5.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - An Msigma change restarted the sequence at lane 0, so lanes 15 and 0
       of consecutive blocks could both be reserved. The high-pass rows of
       such a pair are nearly singular and the error shrinks only 4% a stage.
     - high
     - The next instant is the first sample at or after the change block that
       lies at least the new Msigma after the last instant. Writing the same
       value is no change.
     - ``mk_calsched`` unit test (7 to 9, 9 to 7, 63 to 7 and 7 to 7 at
       every residue), ``msigma_sweep`` (9 to 7 and 63 to 7 at every
       residue, every strobe checked for a spacing of at least 7 samples,
       output matched against the model)
   * - R2
     - A watchdog rollback was overwritten by updates already in the
       estimator loop, so every restored entry held the diverged value plus
       one step.
     - high
     - Rollback carries an epoch that cancels stale write-backs, new reads
       wait one loop depth, and a pending commit is ordered after the
       rollback.
     - ``guard_rollback`` (rollback with updates in flight, state equal to
       the last good bank), ``mk_nlms`` unit test ``rollback``, ``make
       formal`` (mk_nlms: no write-back with a stale epoch, mk_pbank:
       commit ordered after the rollback)
   * - R3
     - After reset or a model change the outlier gate and watchdog locked the
       estimator out, because the start-up residual exceeds thresholds tuned
       for steady state.
     - high
     - Acquisition state with an absolute ceiling only and the watchdog
       disarmed. The last-good copy carries its model and a model change
       invalidates it.
     - ``guard_startup`` (start-up and a timing to bandwidth model change
       with the target 3 guard settings, both converging), ``mk_nlms`` unit
       test ``outlier`` (recommended guard settings from start-up, with a
       parameter step, a freeze and a reference change)
   * - R4
     - Invalid blocks and pre-reset register contents fed the stage windows
       and the estimator.
     - medium
     - Invalid blocks are zeroed at ingest, window taps of invalid blocks are
       masked by reset tags, the guard rejects reserved samples of invalid
       blocks, and beats whose windows reached an invalid block are flagged.
     - ``reset_traffic`` (three resets under traffic from a random initial
       state, model match), ``valid_gap``, ``mk_gsi_stage`` unit test
       (mid-stream reset and valid gaps)
   * - R5
     - One beat enters and at most one leaves every clock, so a skid FIFO
       never drains and latency grows for ever after a stall.
     - medium
     - Fixed latency while the FIFO is empty. On overflow the backlog is
       discarded, counted and flagged at resumption. A register command does
       the same.
     - ``mk_axis_out`` unit test, ``backpressure`` (single dips, 63, 64 and
       100-clock holds, overflow count, resumption flag and return to the
       fixed latency)
   * - R6
     - The NLMS update had the wrong sign, and alpha diverged.
     - high
     - ``e = sigma - sigma_hat`` and ``gamma += mu*e*grad/(zeta+|grad|^2)``
       in both models and the RTL.
     - ``sign_check``, ``target2_convergence``, ``mk_nlms`` unit tests,
       model tests ``test_nlms_converges_on_exact_plant`` and
       ``test_converges_to_double_nlms``
   * - R7
     - The reference had no term for the calibration path delay, so a common
       delay of several samples clamped every phi.
     - high
     - Phase and amplitude trim registers. The common gain and timing are
       removed at commit, selectable by register.
     - ``path_trim`` (settling and delay in the path, trims programmed,
       convergence and no clamped parameter), ``mk_pbank`` unit test (mean
       removal on and off)
   * - R8
     - The seven-clock estimator loop held nine serial operations, so every
       second sample was dropped and the regressor lost rank.
     - high
     - phi squared and cubed are refreshed outside the loop, the loop closes
       in seven clocks and no sample is dropped in steady state. The
       reference frequency rule keeps the phase step away from 0 and pi.
     - ``mk_nlms`` unit tests with their check that no reserved sample is
       skipped as busy at Msigma 7, ``est_lms_switch`` (``CNT_BUSY_SKIP``
       zero at Msigma 7), ``target2_convergence``
   * - R9
     - The stage budget assumed one operation per pipeline stage, which gives
       130 to 178 clocks in total against 120.
     - high
     - Carry-save trees per pipeline stage, precomputed ``hinv*phi^l`` and
       an aGSI correction that reuses Pass 1 values. Stage budget 16 clocks,
       total 107.
     - ``target4_latency`` (``LATENCY`` and the latency of every beat in
       all 112 mode settings), the stage step of ``make synth`` (full-size
       stage timed at the slow corner)
   * - R10
     - The guard gated updates on the out-of-band monitor, which reads about
       -29 dBFS at start-up from uncorrected offsets alone.
     - medium
     - The out-of-band monitor flags, counts and interrupts but never gates
       updates.
     - ``guard_oob_startup`` (start-up flagged out of band and still
       converging), ``target3_robustness``. Offsets alone barely register at
       the monitor, so the test uses an offset pattern at 0.875 pi (known
       issue).
   * - R11
     - The cell estimate was several times too low, and one full stage needs
       more memory to lay out than the machine has.
     - high
     - The stage is parameterized in lanes and taps, and the layout flow runs
       a reduced configuration of the same RTL.
     - The stage step of ``make synth`` (cell count of the full-size stage).
       The layout of ``make pnr`` was not run (known issue).
   * - R12
     - Offset and gain as ``(y - alpha)*g`` is three operations in series
       against a two-clock budget.
     - medium
     - ``x = y*g + o`` with the offset and the rounding constant merged into
       the partial products.
     - The ``mk_ogcorr`` step of ``make synth`` (``make synth-unit
       UNIT=mk_ogcorr``), timed at the slow corner
   * - R13
     - Subtracting the mean beta at commit leaves a gain mismatch, because
       gain is multiplicative. Even sub-ADCs at beta 0.10 and odd ones at 0
       give corrected gains 1.0476 and 1.0526, an image near -52 dBFS.
     - high
     - ``g_k = (1 + mean beta)/(1 + beta_k)`` and ``o_k = -alpha_k*g_k``.
       The mean phi is removed only in the timing model.
     - ``mk_pbank`` unit test (odd and even betas at opposite ends of
       their range, gains checked against the model)
   * - R14
     - Discarding the backlog withdrew a beat already offered on the stream,
       which breaks the AXI4-Stream rule that valid and payload hold until
       accepted.
     - high
     - The offered beat stays until accepted, and only the beats behind it
       are discarded, on overflow and on the discard command.
     - ``mk_axis_out`` unit test, ``backpressure`` with its stability check,
       ``make formal`` (mk_axis_out proof)
   * - R15
     - A rollback loaded mean-removed parameters into the estimator, moving
       every beta and phi by the common trim error.
     - high
     - Each bank keeps the raw snapshot taken before mean removal, for
       readback and for rollback.
     - ``guard_rollback_trim`` (3% common gain and 0.02-sample common delay
       trim errors, every parameter back within 1e-3 of its converged
       value), raw snapshot readback and rollback loads in the ``mk_pbank``
       unit test
   * - R16
     - After convergence a real parameter step made every sample an outlier,
       and the outlier mean never rose again, so calibration stopped for
       good.
     - medium
     - Return to acquisition after ``REJECT_RESTART`` consecutive residual
       rejections on one sub-ADC, not counting over-range or invalid-block
       rejections.
     - ``guard_reacquire`` (valid gap, then every offset steps by 5e-3, and
       the estimator re-acquires without software), ``mk_nlms`` unit test
       ``outlier``
   * - R17
     - Lowering Msigma could place the next instant before the change block,
       and the plan's tables disagreed on whether the sequence restarts.
     - medium
     - One rule, the same as R1, defined on absolute sample indices.
     - ``mk_calsched`` unit test (63 to 7 at every residue), model test
       ``test_msigma_change_spacing_every_residue``, ``make formal``
       (mk_calsched spacing proof)
