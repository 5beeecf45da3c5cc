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
   * - Cascaded timing and bandwidth compensation is not built
     - It is the first item of the later work of the requirements. There is
       no cascade value of ``CTRL.MODEL``, no ``CTRL.SPLIT`` and no second
       calibration DAC word, so design review findings C1 to C5 have no test
       or run (Merak-TIADC Design Review, section 3).
   * - Estimator convergence at Msigma 63 and in the bandwidth model
     - Twelve ``top.est_*`` runs (the six ``est_m63_*`` runs and the six
       ``est_m9_band*`` and ``est_m11_band*`` runs) miss the target 2 figure
       (mean-square parameter error below 1e-6 within 20,000 sample
       periods), although the RTL equals the bit-accurate model in every
       run. Target 2 is defined at Msigma 7, where the bandwidth model meets
       it only at its own reference frequency (next item). At Msigma 63 a
       sub-ADC gets about 20 updates in 20,000 samples, and the bandwidth
       model converges more slowly, with the double-precision model missing
       by the same order. The figures are in the Merak-TIADC Verification
       Plan, section 5.
   * - Target 2 in the bandwidth model is met only at ``REF_FREQ``
       0x6400_0000
     - ``top.est_m7_band`` runs the target 2 case in the bandwidth model at
       the reference of the timing model, 0x3400_0000 (32 seeds, ``LEAD``
       4, mean removal, 0.14 LSB rms of thermal noise, live state after
       20,000 samples counted from cycle 0 after reset). It leaves a
       mean-square error of 1.7e-7 (alpha), 2.9e-6 (beta) and 5.5e-6
       (phi) and fails, while its output equals the model. At the
       recommended bandwidth reference of the Merak-TIADC Estimator,
       section 10.1, ``top.est_m7_band_high`` reaches 2.1e-8, 1.4e-7 and
       1.2e-7. No register selects the reference by model, so a change of
       ``CTRL.MODEL`` needs a write of ``REF_FREQ`` and the trims with it.
   * - LMS at the step size of the method paper misses the target 2 figure
     - ``top.est_lms`` (``MU`` 0.2) leaves a beta error of 1.4e-6 after
       20,000 samples. The specification recommends ``MU`` 0.5 for LMS,
       which ``top.est_lms_mu05`` runs.
   * - The target 3 SNDR is compared with the model of the same run
     - The SNDR outside the events is compared with the double-precision
       model on the samples of the same run, which is the criterion of target
       1, not with the figure that ``top.target1_accuracy`` measures.
   * - A replaced reserved code inside the outlier threshold carries no flag
     - The guard cannot tell a replaced code whose error lies within the
       relative threshold (about 7.3e-4 to 9.3e-4, Merak-TIADC Estimator,
       section 7.10) from a clean sample, so it is accepted without the
       reject flag. ``check.py`` allows this only outside acquisition and at
       or below the threshold in force, and counts such codes. None occurred
       in the eight runs of ``top.target3_robustness*``, in which the four
       seeds replace 86, 98, 102 and 87 codes at either step, all rejected.
   * - A clipping burst has no flag of its own
     - The specification flags the over-range lanes of a burst (clipped) and
       the reserved samples near them (reject), not the burst itself. With
       the ten-tone input at 0.95 of full scale scaled by three, 34 and 35 of
       the 1,000 samples of the two bursts are over range, and the other
       samples carry no flag.
   * - Target 3 parameter moves at ``MU`` 1.0 with thermal noise leave
       about 30% margin
     - With 0.14 LSB rms of noise the estimator's own jitter takes a
       parameter up to 5.5e-4 from its mean before any event, and the
       largest move over the four seeds of ``top.target3_robustness`` and
       ``top.target3_robustness_seed*`` is 6.9e-4 (seed 4). Measured from
       the state of one cycle it reaches 8.6e-4. At the steady-state step of
       0.125 from clock 1,200 the largest move over the same seeds is 2.3e-4
       (``make test T='top.target3_robustness_steady*'``).
   * - The double-precision reference follows the bank cadence
     - With thermal noise a reference frozen at the first block of the window
       moves between 57.36 and 58.57 dB over the target 3 seeds at ``MU``
       1.0, and seed 3 misses it by 1.15 dB. ``check.py`` compares with the model's estimate
       taken every ``COMMIT_INTERVAL`` cycles (worst gap 0.37 dB) and prints
       both.
   * - The spur figure printed for ``target3_robustness`` is not meaningful
     - ``check.py`` measures the interleave spurs of target 3 over the
       segments left after the events are cut out, where the joins read
       about -40 dBFS in the RTL and the model alike. Only target 1 checks
       the spur limit, and target 3 checks SNDR only, as the requirements
       state.
   * - In the bandwidth model the estimated parameters cost 1.6 dB of SNDR
     - At ``MU`` 1 every update fits the latest 12-bit reserved sample, so the
       parameter error settles at a floor (phi 6.3e-7, beta 2.0e-7 mean-square
       after 48,000 and 200,000 samples, Merak-TIADC Convergence Study,
       section 11). ``top.bandwidth`` reads 58.29 dB in auto mode and 59.85 dB
       with the plant's parameters (``make test T=top.bandwidth``). A smaller
       ``MU`` after acquisition was not tried.
   * - Slot phase is rounded to 1/4096 turn
     - Off the 2^20 grid of ``REF_FREQ`` or ``TRIM_PHASE`` the reference
       terms ``u_l`` carry a phase error of up to pi/4096 rad. A trim
       residual is common to every slot and may bias phi.
   * - The phase step rule of the reference is not checked
     - Merak-TIADC Estimator, section 10.1, requires the step ``16*Msigma*F``
       of one sub-ADC to stay away from 0 and half a turn. Only the band rule
       of section 10.2 is checked, so a ``REF_FREQ`` in the band with such a
       step (0, for example) updates with a regressor that has lost rank and
       raises no error.
   * - The LMS step size is not checked against ``|g|^2``
     - LMS is stable only while ``mu*|g|^2`` stays below 2 at every update,
       and ``|g|^2`` depends on the reference and on ``TRIM_AMP``
       (Merak-TIADC Estimator, section 10.3). ``MU`` is refused from 2 on,
       so a smaller LMS step that still breaks the bound is not caught in
       acquisition, and outside it only by the watchdog.
   * - Small offsets under a full-scale input are not flagged out of band
     - With a zero bank, the estimator frozen, Msigma 7 and ``OOB_THRESH``
       0x4E20, offsets alone of 0.02 to 0.1 of full scale, alternating at pi
       or in the method paper's pattern, read 5 or less on ``OOB_POWER``,
       and the fold measure flags every beat and sets ``STATUS`` bit 10. With
       the ten tones of target 1 at 0.95 of full scale added, offsets of 0.02
       and 0.05 in either pattern are not flagged, because the tones raise
       the power of the observed samples more than the folded offsets raise
       that of the rebuilt reserved ones (``make test T=model``,
       ``dv/model/tests/test_fixed_guard.py``). The start-up reading of
       design review finding R10 therefore holds only for offsets that are
       large against the input. Offsets of 0.1 added to the method paper's
       vectors under ten tones at 0.7 are flagged at start-up, both with an
       image at 0.875 pi and alternating at pi, and the estimator still
       converges (``make test T='top.guard_oob_startup*'``).
   * - The out-of-band monitor misses tones just above 0.8 pi
     - A tone of 0.3 at 0.82 pi reads 12,151 on ``OOB_POWER`` against
       ``OOB_THRESH`` 0x4E20 (20,000), and none of the 668 beats after its
       run-in is flagged (``make test T=top.guard_oob_band_082``, a known
       failure whose run equals the model). The high-pass response is still
       low there, in the transition band between 0.8 pi and 0.85 pi
       (Merak-TIADC Estimator, section 7.8), and so little of the tone folds
       onto the reserved instants that the rebuilt reserved samples carry
       less mean power than the observed ones, against the four times that
       the fold measure needs. In the model a tone of 0.3 is flagged on every
       beat after its run-in from 0.83 pi to pi at 0, 1, 3 and 6 iterations
       and Msigma 7, 9, 11 and 63, and at 0.825 pi at Msigma 7 with six
       iterations. With six iterations at Msigma 63 a tone at 0.825 pi is
       flagged on part of its beats only, and at amplitude 0.1 a tone at
       0.83 pi is not flagged and one at 0.835 pi is (``make test T=model``,
       ``dv/model/tests/test_fixed_guard.py``).
   * - The fold measure also flags some in-band signals
     - Above about 0.914 pi at Msigma 7 (0.978 pi at Msigma 9) the observed
       samples of a tone are exactly those of an in-band signal, so the
       monitor flags the rebuilt reserved samples when their power exceeds
       four times that of the observed ones (Merak-TIADC Estimator, section
       7.8). An in-band signal whose power gathers on the reserved instants
       is flagged as well, and a signal that starts from silence raises one
       out-of-band event, because the rebuilt samples of the blocks before it
       see it while the observed ones are still zero.
   * - The saturation of the reference terms is reached by no test
     - ``TRIM_AMP`` is refused above 0x145A2, where no term ``u_l`` reaches
       its limit in either model (``dv/model/tests/test_reference_terms.py``),
       so the saturation of these terms in ``mk_farrow_est`` and the model is
       no longer reached at the top level, and ``mk_farrow_est`` has no unit
       testbench that could drive a larger amplitude.
   * - The top-level Msigma sweep covers two of its four change pairs at
       every residue
     - ``top.msigma_sweep`` runs 9 to 7 and 63 to 7 at every residue, and 7
       to 9 and 7 to 7 at a few. All four pairs at every residue are run
       only by the ``mk_calsched`` unit test and the model test.
   * - ``make test`` runs the coverage-instrumented build
     - Test and coverage share one build. Of the 21 unit runs, 13 were
       compared between the plain and the instrumented build and printed the
       same log. No top-level run was compared between them.
   * - Continuous integration can take longer than the half hour it aims at
     - ``.ci/run`` on a fresh clone took 32 min at ``0952f7e``, 40 min at
       ``7fbdee1`` and 28 min at ``a8c39e2`` on two cores, each on a machine
       shared with other builds, and 20 min at ``c71eb6f``, 18 min at
       ``aa9fb0e`` and 21 min at ``c6b9b70`` on eight cores, not measured on two (Merak-TIADC Build and Check Flow, section 9.1), well
       inside the two hours that it must keep. The build of the
       top-level testbench takes most of it (1,226 s and 1,503 s of the first
       two).
   * - Verilator places no coverage point on a continuous assignment
     - Coverage of the datapath is judged by the exact model comparison.
   * - Formal proofs leave the arithmetic and ``mk_guard`` out
     - The slot-phase arithmetic of ``mk_calsched``, the update arithmetic of
       ``mk_nlms`` and the guard's running levels are not proved, and the
       bank hold-off is proved on the bank write enables rather than on the
       bank values. No formal check covers ``mk_guard``.
   * - ``cal_inject``, ``m_axis_tvalid``, ``s_apb_pready`` and ``irq`` are
       gated by ``rst_n``
     - ``cal_inject``, ``m_axis_tvalid`` and ``irq`` leave their registers
       through an AND with ``rst_n``, and ``s_apb_pready`` is ``rst_n``
       itself, because the Interface Specification, section 7, requires the
       port low in the first cycle of reset, before any register has seen
       it, and the cycle-0 strobes of ``cal_inject`` must stand in their
       register when reset ends. Resetting the strobe register to zero
       breaks the second rule (the ``mk_calsched`` unit test fails). The
       gate is a combinational path from the ``rst_n`` port, which the
       synthesis timing leaves out with every other reset path.
   * - Full-size ``mk_gsi_stage`` is far above the planned cell count
     - ``make synth-stage-netlist`` gives 1,911,275 cells for the stage
       against the planned 130,000 (Merak-TIADC Iteration Stage
       Microarchitecture, section 8.2) and meets 1875 ps (+258.0 ps of setup
       at the slow corner, +36.7 ps of hold at the fast corner, Merak-TIADC
       Build and Check Flow, section 6.6). The sixteen Pass 2 lanes take 1.49
       million cells.
       ``syn/config.mk`` clears the flow's adder map, so no run maps the
       library's full-adder cell, and the ABC area script builds the adder
       trees from simple cells.
   * - Synthesis slack moves with unrelated RTL changes
     - The ABC mapping of the flow reads a delay target with only a driving
       cell and a load, and no port delays, and it maps each unit as one
       netlist. Paths whose logic did not change moved by up to about 170 ps
       between syntheses of ``mk_guard`` after changes elsewhere in the unit
       (``u_resid.thr_reg`` from +135.0 to +325.9 ps). A synthesis figure of
       one run is therefore no bound for the next, and only the layout of the
       same commit counts for sign-off.
   * - ``make synth`` has not run on the present RTL as a whole
     - The synthesis table of the Merak-TIADC Build and Check Flow, section
       6.5, comes from one ``make synth`` at commit ``aa03c9c``, and no
       ``make synth`` has run as a whole since. Every netlist of the present
       RTL has been timed by its own target instead (section 6.6). Every
       unit was timed at both corners by ``make synth-unit``, the stage with
       every kept module by ``make synth-stage-sta`` and ``make
       synth-stage-hold``, and the glue against the unit boundaries by ``make
       synth-glue-sta``. All of them meet both checks, except the hold of
       ``mk_axis_out`` at its macro write pins with ideal clocks.
       What has not run on the present RTL is ``make synth`` as one run,
       with its steps side by side, so its wall-clock time and the step
       times of its table are not measured. The limits of section 6.4 still
       apply to all of it.
   * - Paths across unit boundaries are timed by budget only
     - ``make synth`` times every unit against the port delays of
       ``syn/constraint.sdc`` and the glue of ``mk_top`` register to
       register. No path is timed through two units at once. A path that is
       combinational on both sides of a boundary gets 70 % of the period on
       each side, so the budgets do not bound it (Merak-TIADC Build and Check
       Flow, section 6.4). Stages 2 to 6 are not synthesized apart from
       stage 1 (they differ only in the ``STAGE`` constant), and the clock
       tree, placement and paths from ``rst_n`` are left to layout, which
       times them only inside each of its runs (Merak-TIADC Build and Check
       Flow, section 7.3).
   * - Some timing checks report without failing
     - Synthesis timing checks setup at the slow corner and hold at the fast
       corner only. The layout check fails a run on those two only, and
       reports setup at the fast corner and hold at the slow corner without
       failing it (Merak-TIADC Build and Check Flow, sections 6.4 and 7.3).
       These two figures are given for every completed layout (section
       7.4). No synthesis target fails on a negative slack, so its
       table must be read.
   * - The register-file macro views are incomplete
     - ``fakeregfile_64x64`` has one typical Liberty view (25 C, 0.7 V),
       which both corners read, so its own delays and setup and hold figures
       are not those of the slow or fast corner. ``wmask_in`` is tied high
       and taken as active high, because neither the Liberty nor the LEF
       view of the platform states its polarity.
   * - Layout covers part of the design
     - Seven units are laid out whole and ``mk_farrow_est``, ``mk_nlms``,
       ``mk_bweq`` and the stage only as some of their modules (Merak-TIADC
       Build and Check Flow, section 7.1), so the rest of their logic, stages
       2 to 6 and the glue have no layout. ``mk_guard_wdog`` and
       ``mk_guard_oob`` are laid out only inside the whole ``mk_guard``,
       ``mk_gsi_agsi`` at three slots has no result and Pass 1 slot 1 has no
       run (section 7.5). ``make pnr`` has not run as a whole, only each of
       its runs on its own.
   * - Eight module layouts met only with port delays from the ideal clock
       edge
     - Every run config now takes its port delays from a register clock pin
       of the run, because the registers on the far side of a port are
       clocked as late as those of the run (Merak-TIADC Build and Check Flow,
       section 7.2.1). Eight module runs met under the SDC of an earlier
       commit, which took some or all port delays from the ideal edge, so
       their setup slack leaves out the insertion delay of the driving
       registers on those ports and each would fail the present check of
       ``scripts/pnr_table.py``. None of them has been laid out again. The
       runs and their ports are listed in section 7.4, which also names the
       three met layouts of earlier RTL of their module.
   * - Gate-level simulation covers part of the design
     - On the netlists of the present RTL, ``make gate`` matched the model
       exactly in ``top.smoke`` and ``top.mode_change`` with every unit
       netlist, the glue, and each part of the stage netlist in stage 1 (the
       aGSI module, Pass 1 slots 0 to 2, the Pass 2 lane module in lane 0 and
       the own module of the stage), one part at a time (Merak-TIADC Build
       and Check Flow, section 10.4). The aGSI and Pass 2 modules ran on the
       stage netlist before the register stage on the Pass 1 window select,
       which left their RTL unchanged. The stage netlist is never simulated
       whole. Each run keeps the other parts of stage 1, Pass 2 lanes 1 to 15
       and stages 2 to 6 in RTL.
   * - The aGSI and Pass 2 modules of the stage have run only the timing
       model at gate level
     - ``make gate`` runs ``top.bandwidth``, which takes the bandwidth
       model in auto mode, and ``top.apb_read_timing``, which raises ``irq``
       and clears it, besides ``top.smoke`` and ``top.mode_change``. All four
       matched the model exactly on the glue, on every unit netlist, on the
       own module of the stage and on Pass 1 slots 0 to 2, and ``top.soak``,
       the one test in which the window-invalid term of ``mk_bweq`` reaches a
       beat on its own, matched on ``mk_farrow_est`` and ``mk_bweq``
       (Merak-TIADC Build and Check Flow, section 10.4). The aGSI and Pass 2
       modules of the stage netlist ran only ``top.smoke`` and
       ``top.mode_change``, in which the timing model is in force and ``irq``
       stays low.
   * - The X-start check assumes a low first cycle for two tag valids of
       stage 6
     - The bench holds a valid from another unit low after reset, and the
       run of the producing unit checks that hold only where the row of the
       valid gives ``low <N>`` (Merak-TIADC Build and Check Flow, section
       10.3). The tag valid bits from stage 6 into ``mk_bweq`` and into the
       out-of-band monitor of ``mk_guard`` have no such row, because the
       stage netlist runs as stage 1 only, so their low first cycle is
       assumed.
   * - Stages 2 to 6 run in RTL in every gate-level run
     - ``make synth`` maps the stage for ``STAGE`` 1 only, so ``make gate``
       places stage netlist parts in stage 1 and keeps the other five stages
       in RTL. The glue netlist carries the ``STAGE`` of each stage instance,
       and a stage netlist, which has no parameter, cannot be placed in its
       stead.
   * - The PDK flop primitive is mis-scheduled under Verilator 5.052
     - With the primitive, the ``mk_pbank`` netlist wrote its bank entries
       one item late under Verilator (``top.smoke`` 1,357 beats differ) while
       Icarus found the netlist equal to its RTL. ``make gate`` therefore
       runs the one flop cell of the netlists from
       ``dv/gate/asap7_dff_verilator.v``, with which ``mk_pbank`` matches
       exactly. A Verilator run with ``--pdk-flops`` is not evidence against
       a netlist.
   * - The X-start check rests on known samples at two inputs
     - The guard decides on the out-of-band power and the estimator error,
       and the estimator state follows the reserved sample codes, so
       ``oob_data`` of ``mk_guard`` and ``fe_slot_code`` of ``mk_nlms`` are
       driven with known values although their sources are data
       (Merak-TIADC Build and Check Flow, section 10.3). ``mk_farrow_est``
       takes the slot lanes and phases in every cycle, because it sees them
       qualified only one cycle later through ``gd_slot_accept``, and
       ``mk_nlms`` takes ``fe_read_lane``, a lane pipeline without reset, in
       every cycle. The kept modules of the stage hold no reset and only
       datapath, and are not run from X on their own.
   * - Three single-reset removals cannot be seen at any port
     - ``make gate-reset-break`` passes with the reset of ``fill_reg[5]`` of
       ``mk_calsched``, ``issue_item_reg[0]`` of ``mk_pbank`` or
       ``pass_age_reg[8]`` of ``mk_farrow_est`` taken out.
       ``LEAD`` resets to 0, for which every fill count lets the entry
       through, and every change of ``LEAD`` clears ``fill_reg`` before the
       new lead is compared with it. Every commit sets ``issue_item_reg`` to
       0 in its first cycle, and the item count is read only while items are
       issued. ``pass_started_reg`` resets to 0, so a pass starts in the
       first cycle after reset and loads ``pass_age_reg`` before its value
       is read. In each case the unknown value never reaches a port, so no
       check at the ports can find it.
