=============================
Merak-TIADC Design Review
=============================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had no
part in it and who saw only the requirements and the plan. Each finding below
is a concrete failing case worked through the plan. The plan was corrected
before the specification was written. Findings R1 to R12, the lesser
observations R18 to R24 and the two-pass convergence finding R25 come from
that review, and a later reading of the corrected plan added R13 to R17. The
cascaded timing and bandwidth compensation, an extension of the plan for the
later work of the requirements, was reviewed in the same way and gave C1 to
C5. The cascade is later work and is not built in this release, so no test or
run covers those five findings, and each row names the test or run that
would. A finding whose test does not pass, or whose run was not made, is also
listed in Merak-TIADC Known Issues, section 1.

2. Test Names
=============

Simulation tests are named as ``scripts/run_tests.py`` names them, which are
the names that ``make test T=<name>`` takes. Proofs are named by their task,
and other runs by their make target. The forms are listed below.

.. list-table:: Names used in the review table
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Test or run
   * - ``top.<name>``
     - top-level run of ``dv/tb/tests``
   * - ``<unit>.<name>``
     - unit run listed in ``dv/unit/<unit>/tests``
   * - ``<unit>``
     - unit testbench without a ``tests`` file (one run)
   * - ``model`` (``test_...``)
     - the pytest cases of ``dv/model/tests``, with the case that covers the
       finding
   * - ``<unit>_prove``, ``<unit>_cover``
     - task of ``dv/formal/<unit>.sby`` run by ``make formal``, with the
       property name
   * - ``make <target>``
     - synthesis, layout or study target of the Makefile

Every top-level run is also replayed through the bit-accurate model by
``dv/tb/check.py``, which compares every beat, strobe, DAC word and APB
response. That comparison is not repeated in each row. Synthesis figures are
given once, in Merak-TIADC Build and Check Flow, section 6.5.

3. Findings
===========

The findings are listed below with their fix and the tests or runs that cover
them.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 36 7 25 27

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
     - ``mk_calsched`` (7 to 9, 9 to 7, 63 to 7 and 7 to 7 at every residue,
       lead 0 and 5, no two instants closer than 7 samples),
       ``top.msigma_sweep`` (9 to 7 and 63 to 7 at every residue, every
       strobe checked for a spacing of at least 7 samples), ``model``
       (``test_msigma_change_spacing_every_residue``), ``mk_calsched_prove``
       (``p_spacing``). The top-level run covers two of the four pairs at
       every residue (known issue). A lead decrease after a lane-15 instant
       is covered by ``top.lead_decrease_data`` and
       ``top.lead_decrease_data_m7`` (reconstructed flags never closer than
       the Msigma, rebuilt reserved samples near the drain as accurate as
       elsewhere) and ``model`` (``test_lead_change.py``).
   * - R2
     - A watchdog rollback was overwritten by updates already in the
       estimator loop, so every restored entry held the diverged value plus
       one step.
     - high
     - Rollback carries an epoch that cancels stale write-backs, new reads
       wait one loop depth, and a pending commit is ordered after the
       rollback.
     - ``top.guard_rollback`` (rollback with updates in flight, every
       parameter equal to the last good bank), ``top.guard_divergence``,
       ``mk_nlms.rollback``, ``mk_nlms_prove`` (``p_epoch_current``, no
       write-back with a stale epoch), ``mk_pbank_prove``
       (``p_rollback_first``), and the bound assertions
       ``a_no_stale_write`` of ``dv/sva/mk_nlms_sva.sv`` and
       ``a_rollback_no_start`` of ``dv/sva/mk_pbank_sva.sv`` in every run
   * - R3
     - After reset or a model change the outlier gate and watchdog locked the
       estimator out, because the start-up residual exceeds thresholds tuned
       for steady state.
     - high
     - Acquisition state with an absolute ceiling only and the watchdog
       disarmed. The last-good copy carries its model and a model change
       invalidates it.
     - ``top.guard_startup`` (start-up and a timing to bandwidth model change
       with the target 3 guard settings, both converging below 1e-6),
       ``mk_nlms.outlier`` (outlier multiple 4, floor 1 LSB, ceiling 0.25 and
       ``REJECT_RESTART`` 8 from start-up, with a parameter step, a freeze
       and a reference change, equal to the unit model but with no
       convergence check)
   * - R4
     - Invalid blocks and pre-reset register contents fed the stage windows
       and the estimator.
     - medium
     - Invalid blocks are zeroed at ingest, window taps of invalid blocks are
       masked by reset tags, the guard rejects reserved samples of invalid
       blocks, and beats whose windows reached an invalid block are flagged.
     - ``top.reset_traffic`` (three resets under traffic from a random
       initial state), ``top.valid_gap`` (``CNT_REJ_INVALID`` against the
       strobes that fell into gaps), ``mk_gsi_stage.mixed`` and
       ``mk_gsi_stage.saturate`` (reset in mid-stream and valid gaps),
       ``mk_gsi_stage.reset_edges``, ``mk_gsi_stage.gap_edges`` and
       ``mk_gsi_stage.slot_sweep`` (resets and gaps at the edges of the Pass 1
       window), ``mk_nlms.guard`` (invalid-block rejections). The window-invalid flag
       is checked on every beat of every top-level run.
   * - R5
     - One beat enters and at most one leaves every clock, so a skid FIFO
       never drains and latency grows for ever after a stall.
     - medium
     - Fixed latency while the FIFO is empty. On overflow the backlog is
       discarded, counted and flagged at resumption. A register command does
       the same.
     - ``mk_axis_out``, ``top.backpressure`` (single dips, 63, 64 and
       100-clock holds, overflow count, resumption flag and return to the
       fixed latency), ``mk_axis_out_prove`` (``p_level_model``,
       ``p_drop_count``, ``p_empty_latency``)
   * - R6
     - The NLMS update had the wrong sign, and alpha diverged.
     - high
     - ``e = sigma - sigma_hat`` and ``gamma += mu*e*grad/(zeta+|grad|^2)``
       in both models and the RTL.
     - ``top.sign_check``, ``top.target2_convergence``, ``mk_nlms.nlms``,
       ``mk_nlms.lms``, ``model``
       (``test_nlms_converges_on_exact_plant``,
       ``test_converges_to_double_nlms``)
   * - R7
     - The reference had no term for the calibration path delay, so a common
       delay of several samples clamped every phi.
     - high
     - Phase and amplitude trim registers. The common gain and timing are
       removed at commit, selectable by register.
     - ``top.path_trim`` (settling, delay and gain in the path, trims
       programmed, mean removal on, convergence and ``CNT_CLAMP`` zero),
       ``mk_pbank`` (mean removal on and off)
   * - R8
     - The seven-clock estimator loop held nine serial operations, so every
       second sample was dropped and the regressor lost rank.
     - high
     - phi squared and cubed are refreshed outside the loop, the loop closes
       in seven clocks and no sample is dropped in steady state. The
       Merak-TIADC Estimator, section 10.1, asks for a reference whose phase
       step stays away from 0 and pi, and the step is not checked in the
       RTL (known issue).
     - ``mk_nlms.nlms``, ``mk_nlms.lms``, ``mk_nlms.bandwidth``,
       ``mk_nlms.guard``, ``mk_nlms.load``, ``mk_nlms.offgrid``,
       ``mk_nlms.outlier`` and ``mk_nlms.rollback`` (every ``mk_nlms`` run
       but ``mk_nlms.msigma``, in which a busy skip at a constant Msigma of 7
       fails the run), ``top.est_lms_switch`` (``CNT_BUSY_SKIP`` zero at
       Msigma 7), ``top.target2_convergence``,
       ``mk_nlms_prove`` (``p_one_in_flight``, ``p_skip_count``, which
       proves that every busy skip is counted, and ``p_skip_only_busy``),
       the bound assertion ``a_skip_only_busy`` of
       ``dv/sva/mk_nlms_sva.sv`` (a slot is skipped only when its sub-ADC
       started an update in the six cycles before its busy test) in every
       ``mk_nlms`` and top-level run, and ``a_no_skip_at_msigma_7`` of
       ``dv/sva/mk_top_sva.sv`` (no busy skip while ``MSIGMA`` reads 7 and
       has read 7 in the 83 cycles before) in every top-level run,
       ``top.lead_decrease_busy`` (``LEAD`` 0 to 40 to 3 at Msigma 7, no
       sub-ADC flagged again within six blocks, ``CNT_BUSY_SKIP`` zero)
   * - R9
     - The stage budget assumed one operation per pipeline stage, which gives
       130 to 178 clocks in total against 120.
     - high
     - Carry-save trees per pipeline stage, precomputed ``hinv*phi^l`` and
       an aGSI correction that reuses Pass 1 values. Stage budget 16 clocks,
       total 107.
     - ``top.target4_latency`` (``LATENCY`` and the latency of every beat in
       all 112 mode settings), ``make synth`` (stage step, the full-size
       stage timed at the slow corner). Stages 2 to 6 and paths across unit
       boundaries are not timed (known issue).
   * - R10
     - The guard gated updates on the out-of-band monitor, which reads about
       -29 dBFS at start-up from uncorrected offsets alone.
     - medium
     - The out-of-band monitor flags, counts and interrupts but never gates
       updates.
     - ``top.guard_oob_startup`` and ``top.guard_oob_startup_pi`` (start-up
       offsets with an image at 0.875 pi or alternating at pi, flagged out of
       band and still converging), ``top.target3_robustness`` and
       ``top.target3_robustness_seed2``, ``top.target3_robustness_seed3`` and
       ``top.target3_robustness_seed4`` (the 0.85 pi tone). Small offsets
       under a full-scale input are not flagged (known issue).
   * - R11
     - The cell estimate was several times too low, and one full stage needs
       more memory to lay out than the machine has.
     - high
     - The stage is parameterized in lanes and taps. A stage with fewer
       lanes does not elaborate at full filter length, so the layout flow
       takes the three modules that stage synthesis keeps instead.
     - ``make synth`` (stage step, cell count of the full-size stage), and
       the layout runs of the stage in ``make pnr``:
       ``make pnr-unit RUN=mk_gsi_agsi_slot1`` (the aGSI unit at one slot,
       0.6 % of the stage), ``make pnr-unit RUN=mk_gsi_pass1_slot2`` (Pass 1
       slot 2, 2.0 %) and ``make pnr-unit RUN=mk_gsi_pass2`` (one Pass 2
       lane, 2.8 %) and ``make pnr-unit RUN=mk_gsi_pass1`` (Pass 1 slot 0,
       2.7 %). Pass 1 slot 0 met with its port delays from a register clock
       pin, and Pass 1 slot 2 so on earlier RTL. The aGSI slot and the Pass 2
       lane met only with port delays from the ideal clock edge (Merak-TIADC
       Build and Check Flow, section 7.4). The run ``mk_gsi_agsi`` (the aGSI
       unit at three slots) was not made, and Pass 1 slot 1 has no run, so
       these have no layout (known issue).
   * - R12
     - Offset and gain as ``(y - alpha)*g`` is three operations in series
       against a two-clock budget.
     - medium
     - ``x = y*g + o`` with the offset and the rounding constant merged into
       the partial products.
     - ``make synth`` (``mk_ogcorr`` step at the slow corner),
       ``make pnr-unit RUN=mk_ogcorr`` (routed, setup met at the slow corner
       and hold at the fast corner)
   * - R13
     - Subtracting the mean beta at commit leaves a gain mismatch, because
       gain is multiplicative. Even sub-ADCs at beta 0.10 and odd ones at 0
       give corrected gains 1.0476 and 1.0526, an image near -52 dBFS.
     - high
     - ``g_k = (1 + mean beta)/(1 + beta_k)`` and ``o_k = -alpha_k*g_k``.
       The mean phi is removed only in the timing model.
     - ``mk_pbank`` (a mean-removed timer commit with odd betas at the
       upper limit and even ones at minus half of it, and mean-removed
       commits of random betas, gains checked against the unit model)
   * - R14
     - Discarding the backlog withdrew a beat already offered on the stream,
       which breaks the AXI4-Stream rule that valid and payload hold until
       accepted.
     - high
     - The offered beat stays until accepted, and only the beats behind it
       are discarded, on overflow and on the discard command.
     - ``mk_axis_out``, ``top.backpressure`` (discard while stalled),
       ``mk_axis_out_prove`` (``p_valid_held``, ``p_payload_stable``). The
       hold rule is also checked on every beat of every top-level run and by
       the bound assertions of ``dv/sva/mk_axis_out_sva.sv``.
   * - R15
     - A rollback loaded mean-removed parameters into the estimator, moving
       every beta and phi by the common trim error.
     - high
     - Each bank keeps the raw snapshot taken before mean removal, for
       readback and for rollback.
     - ``top.guard_rollback_trim`` (3% common gain and 0.02-sample common
       delay trim errors, every parameter back within 1e-3 of its converged
       value), ``mk_pbank`` (raw snapshot readback and rollback loads)
   * - R16
     - After convergence a real parameter step made every sample an outlier,
       and the outlier mean never rose again, so calibration stopped for
       good.
     - medium
     - Return to acquisition after ``REJECT_RESTART`` consecutive residual
       rejections on one sub-ADC, not counting over-range or invalid-block
       rejections.
     - ``top.guard_reacquire`` (valid gap, then every offset steps by 5e-3,
       and the estimator re-acquires without software),
       ``top.branch_outlier_run`` (restart at the held count of 255),
       ``mk_nlms.outlier``
   * - R17
     - Lowering Msigma could place the next instant before the change block,
       and the plan's tables disagreed on whether the sequence restarts.
     - medium
     - One rule, the same as R1, defined on absolute sample indices.
     - ``mk_calsched`` (63 to 7 at every residue), ``model``
       (``test_msigma_change_spacing_every_residue``), ``mk_calsched_prove``
       (``p_spacing``)
   * - R18
     - Only saturation set a sample's clipped flag, so an input that the ADC
       reported as over range left the stream unmarked.
     - low
     - The over-range bit travels in the block tag and sets the clipped flag
       of its sample.
     - Every beat of every top-level run (each over-range lane must carry
       the clipped flag), exercised by ``top.ovr_reserved`` and the clipping
       bursts of ``top.target3_robustness``
   * - R19
     - Pass 2 of every stage needs the corrected input ``y`` of its own
       block, and the plan gave the stages after the first no copy of it.
     - low
     - Each stage carries its own ``y`` delay line beside the iterate.
     - ``mk_gsi_stage.mixed``, ``mk_gsi_stage.saturate`` and
       ``mk_gsi_stage.rounding`` (stage outputs against the stage
       equations), ``top.target1_accuracy`` (six aGSI iterations)
   * - R20
     - Auto mode had no source of commits, and a model change kept the
       ``hinv`` terms of the other model in the bank.
     - low
     - A commit timer (``COMMIT_INTERVAL``) requests commits in auto mode,
       and every model change forces a commit.
     - ``mk_pbank`` (timer, timer below its minimum, model change during a
       commit), ``mk_pbank_prove`` (``p_model_flip``, ``p_served``),
       ``top.guard_startup`` (model change in auto mode)
   * - R21
     - The guard saw only the over-range bit of the reserved sample itself,
       so clipping on a neighbouring lane or in the blocks just before the
       instant went unseen.
     - low
     - A per-lane over-range history over a window of blocks qualifies every
       reserved sample.
     - ``mk_nlms.guard`` (random over-range and invalid blocks, rejections
       against the model), ``top.target3_robustness`` (every clipping burst
       carries clipped and reject flags), ``top.ovr_reserved``
   * - R22
     - The last-good copy held only the reciprocal gain, so a rollback could
       not give beta back to the estimator.
     - low
     - The copy holds alpha, beta and phi.
     - ``top.guard_rollback`` (every alpha, beta and phi equal to the last
       good bank), ``mk_nlms.rollback``
   * - R23
     - The FIFO RAM reads one clock after its address, so a beat could not
       pass an empty FIFO in one clock and the fixed latency grew by one.
     - low
     - A bypass register beside the RAM offers a beat that arrives at an
       empty FIFO.
     - ``mk_axis_out`` (fill level of one at full rate), ``mk_axis_out_prove``
       (``p_empty_latency``), ``top.target4_latency``
   * - R24
     - The ingest latency did not allow for the lane alignment delay, so a
       delayed lane could miss its block.
     - low
     - The latency is counted from the aligned block.
     - ``top.lane_delay`` (lanes arriving 0 to 3 clocks early, aligned by
       ``LANE_DELAY``), ``mk_ingest``
   * - R25
     - The two-pass form at Msigma 9 with phi at 0.1 converged more slowly
       than a pure Jacobi sweep (57.3 dB against 59.8 dB in a NumPy model of
       the plan), and its rate depended on the low-pass design.
     - medium
     - The convergence study compares the two-pass form with the sequential
       aGSI and a pure Jacobi sweep over Msigma and phi, and the low-pass
       filter is chosen with it.
     - ``make study`` (Merak-TIADC Convergence Study, sections 2 to 5),
       ``make coeffs-check``
   * - C1
     - The two structures in series solve the timing and the bandwidth
       systems one after the other, while a sub-ADC's row is the convolution
       of its own timing and bandwidth responses. With the method paper's
       timing vectors and a bandwidth phi in [-0.1, 0.1] the error is about
       3e-3 of full scale, near -50 dB SNDR against 58 dB for the joint
       solve.
     - high
     - The cascade is kept, and its envelope over the product of the rms
       timing phi and the rms spread of the bandwidth phi is stated.
       Accuracy is measured against the joint double-precision solve, on a
       plant inside the envelope.
     - Not built, because the cascade is later work. It needs a study of the
       cascade against the joint solve with the envelope curve in
       ``make study``, and a top-level cascade accuracy test against the
       joint double-precision solve.
   * - C2
     - One 12-bit DAC word cannot carry two tones in two Nyquist zones. Each
       zone filter passes the other tone's image, so the estimator fits four
       tones, and a shared word clips when the two amplitudes exceed full
       scale.
     - high
     - A second DAC word port, ``cal_dac_word2``, with the same lead and
       strobes, and a DAC and zone of its own outside the block.
     - Not built, because the cascade is later work. It needs a top-level
       test that compares both DAC words with the model, run with a
       calibration path model of two DACs in two zones.
   * - C3
     - Plain NLMS on beta and the timing and bandwidth phi is badly
       conditioned, because the phase effect of the bandwidth phi nearly
       duplicates that of the timing phi. 1e-6 takes about 110,000 samples
       instead of 40,000.
     - high
     - Preconditioned update with the inverse mean Gram matrix of the
       programmed tones, formed by mk_farrow_est after its serial pass, and
       the identity in the single models.
     - Not built, because the cascade is later work. It needs a cascade
       convergence run (32 seeds, 40,000 samples) and a unit test of the
       preconditioning matrix against the model.
   * - C4
     - Tones on odd multiples of 1/64 turn both step by a quarter turn
       between visits, which leaves three observables for four unknowns.
       Rank is lost whenever ``16*Msigma*(f2 - f1)`` or
       ``16*Msigma*(f2 + f1)`` is a whole number, and the residual stays
       small, so the guard sees nothing.
     - high
     - A rule on both phase steps for the programmed Msigma, checked by
       mk_calsched on every frequency or Msigma change. A breach is a
       reference configuration error (no update, status bit, interrupt).
     - Not built, because the cascade is later work. It needs top-level tests
       that break each rule once and check no update, the status bit and the
       interrupt, and then recover. The single-tone phase step rule of
       Merak-TIADC Estimator, section 10.1, is not checked either (known
       issue).
   * - C5
     - Removing the mean bandwidth phi at commit leaves a per-sub-ADC error
       near 1.5e-3 at 0.8 pi and a passband tilt, because a common bandwidth
       shift is not a common delay.
     - medium
     - The means of beta and the timing phi are removed, the mean bandwidth
       phi never, and the bandwidth phi is clamped like the timing phi.
     - Not built, because the cascade is later work. It needs a bank unit
       test and the bandwidth and cascade top-level tests with mean removal
       on. In the bandwidth model that is built, phi is not mean-removed
       (Merak-TIADC Parameter Bank, section 3.3), which ``mk_pbank`` checks
       in its bandwidth commits.
