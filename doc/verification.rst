==================================
Merak-TIADC Verification Plan
==================================

1. Testbench
============

The top-level testbench (``dv/tb``) drives ``mk_top`` through its ports only
and is written from the Interface Specification, the Datapath and Unit
Contract and the Estimator specification. It runs in Verilator with plain
SystemVerilog classes. Every test has a cycle watchdog and prints
``TEST PASSED`` or ``TEST FAILED`` for its own checks. The run then goes to
``dv/tb/check.py``, which replays the recorded input timeline through the
bit-accurate model and compares every output record, and which measures the
requirement targets. A test passes only when both pass.

The components are listed below.

.. list-table:: Testbench components
   :header-rows: 1

   * - Component
     - File
     - Function
   * - Converter model
     - ``tb_converter.svh``
     - sixteen sub-ADCs with offset, gain and spectral parameter, drift,
       12-bit quantization with over-range, early lanes
   * - Calibration path model
     - ``tb_calpath.svh``
     - NCO replica, path gain and delay, switch settling
   * - APB requester
     - ``tb_apb.svh``
     - setup and access phases, PSLVERR capture, random idle values
   * - AXI sink
     - ``tb_axis.svh``
     - TREADY always, random, periodic dips and scheduled holds
   * - Recorder
     - ``tb_recorder.svh``
     - ``timeline.txt``, ``observed.txt``, ``ideal.txt``, ``meta.txt``
   * - Register shadow
     - ``tb_shadow.svh``
     - values in force, expected PSLVERR
   * - Output reference
     - ``tb_scoreboard.svh``
     - FIFO, latency, flags and accuracy of accepted beats
   * - Environment
     - ``tb_env.svh``
     - cycle loop, inject replica, port checks
   * - Tests
     - ``tb_tests.svh``, ``tests``
     - test sequences and their run lines

1.1 Plant
---------

Sub-ADC ``k`` produces the code ``clamp(round(v*2048), -2048, 2047)`` of
``v = alpha_k + (1+beta_k)*s``, and the over-range bit is set when the clamp
acts. In the timing model ``s`` is the input at the skewed instant
``n - phi_k``. In the bandwidth model every tone of the input passes through
the first-order response of the method paper (section VI-B, eq. 45, with
M = 16), evaluated analytically per tone. The input is a sum of tones, each
live over a window of samples: the paper's ten tones at ``2*i*pi/25`` scaled
to a peak of 0.95 of full scale, band-limited noise as 24 tones of random
frequency below ``0.8*pi``, a tone at ``0.85*pi``, and clipping bursts that
scale the input by three. Parameters can drift linearly with time. A lane can
reach the port up to three clocks early, which ``LANE_DELAY`` removes.

Thermal noise can be added at the input of every sub-ADC, ahead of the
quantizer, on input and reserved samples alike. It is white and Gaussian,
drawn from a generator of its own that is seeded from the test seed
(``+seed=``), so switching it on leaves the other random draws of a run
unchanged. The noisy plant uses 0.14 code LSB rms (6.8e-5 of full scale),
which ``+noise_lsb=`` can override. The level is chosen so that an ideal
12-bit converter keeps its SNDR within 1 dB of noiseless quantization. With
uniform quantization error of ``LSB^2/12`` the noise raises the error power by
the factor ``1 + 12*0.14^2 = 1.24``, a loss of 0.92 dB. On the ten-tone input,
which repeats every 25 samples, the noiseless error power is 0.076 LSB^2 and
the measured loss is 0.70 dB. Every test with the noisy plant measures this
loss on its own input over 65,536 samples at start and fails above 1 dB, or
when the drawn noise is more than 5% off its set level. The tests with the
noisy plant are ``target1_accuracy``, every ``target3_robustness`` run and
``guard_drift_noise``. The other tests run without noise.

When ``cal_inject[l]`` is high in cycle ``c``, the lane-``l`` sample of the
block at the port in cycle ``c + lead`` is taken from the calibration path
instead of the input. The path carries the tone
``REF_AMP/2048*cos(2*pi*(P(c) + l*F)/2^32)`` from the testbench's own NCO
replica, with a common gain, a pure delay and a first-order lag of time
constant ``tau``. The switch closes ``settle`` samples before the sampling
instant with the node at the input voltage, so the sample carries the
remainder of that step. The sub-ADC's offset, gain and spectral parameter act
on the path signal as on the input. Each test programs ``TRIM_PHASE`` and
``TRIM_AMP`` from the path's gain and phase at the reference frequency.

The reference frequency lies near 0.203 of a turn a sample, with the phase
step ``16*Msigma*F`` between two updates of one sub-ADC at 0.75 of a turn.
At Msigma 7 this is the recommended ``0x3400_0000``.

1.2 Checks in the simulation
----------------------------

The testbench checks the following in every cycle, independently of the RTL
and of the bit-accurate model.

.. list-table:: Simulation checks
   :header-rows: 1

   * - Check
     - Rule
   * - Inject replica
     - ``cal_inject`` equals the reserved-instant sequence of the Datapath
       and Unit Contract, section 4.2, from Msigma, mode and lead in force,
       and two strobes are at least 7 samples apart
   * - DAC replica
     - ``cal_dac_word`` equals ``rnd(REF_AMP*cos_t(idx(P(c))), 17)``
   * - Output FIFO reference
     - ``m_axis_tvalid`` in every cycle follows a reference of section 5.1 of
       the Interface Specification, so a block reaching an empty FIFO is
       offered exactly 107 cycles after it entered, every valid block gives
       one beat unless counted as dropped or discarded, and invalid blocks
       and blocks ingested before a reset give none
   * - Handshake
     - an offered beat stays offered with TDATA and TUSER stable until
       accepted
   * - Beat flags
     - reconstructed flags equal the strobed lanes of the block, clipped
       flags cover every over-range lane, the overflow flag marks the first
       beat written after a discard, bits 39:38 are zero, the window-invalid
       flag is set next to an invalid block and clear far from one, the
       reject flag is set for a block whose reserved sample was spoiled
   * - Reset
     - PREADY, TVALID, ``cal_inject`` and ``irq`` low in every cycle with
       ``rst_n`` low
   * - APB
     - no wait state outside reset, PSLVERR as section 6.1 of the Interface
       Specification where it fixes it
   * - Clamp range
     - every readback of live or banked alpha, beta and phi is a
       sign-extended 24-bit value inside its clamp limit
   * - Accuracy
     - SNDR of the accepted beats against the ideal input ``x(nT)``, where a
       test sets a floor

1.3 Post-run check
------------------

``check.py <run_dir>`` runs ``python -m dv.model.replay`` on the timeline and
compares the expectation with the observation after ordering both by cycle
and record kind. The comparison covers every accepted beat, ``cal_inject``,
``cal_dac_word`` and ``irq`` in every cycle with ``rst_n`` high, and the data
and ``PSLVERR`` of every APB read and the response of every write. A single
difference fails the test and the first cases are printed with the lanes that
differ. A cycle out of reset whose record carries no ``irq`` value fails the
test as well. For target tests it also reads the ideal samples and computes
the SNDR of the beats over 65,536 samples, the largest interleave spur of a
65,536-point Blackman-Harris spectrum, and the same SNDR for the
double-precision model. The target tests clear ``CTRL.CM_REMOVE``, because the
SNDR is taken against ``x(nT)`` and a bank without the mean gain and phi
leaves the plant's own mean gain and delay in the output. That model runs the
NLMS estimator of the method paper on the same reserved 12-bit codes to the
end of the window, with the reference phase, ``TRIM_AMP``, ``MU`` and ``ZETA``
taken from the timeline. The estimator updates in auto mode only, and
``CTRL``, ``MU`` and ``ZETA`` are taken as sampled in ``T0`` of each slot. A
target 1 window must lie under one bank. ``check.py`` finds the commit
requests of ``CMD.COMMIT`` and of the timer (Merak-TIADC Parameter Bank,
section 2.1) in the timeline and fails the run when a request falls later than
256 clocks before the first block of the window. The whole window is then
compensated with six sequential aGSI iterations using the estimate that the
last commit before it snapshots, with the updates written back before its
start cycle. For target 3 each span of ``COMMIT_INTERVAL`` cycles of the
window is compensated using the estimate at the start of the span, as the
design commits its banks. With thermal noise the estimate of any single cycle
carries the estimator's own jitter, and a reference frozen at one cycle moved
by 1.2 dB between the seeds of target 3. The SNDR with the estimate frozen at
the first block of the window is printed as well. The worst spur is printed
with its bin. Reserved samples that the testbench spoiled on purpose, and
clipped ones, are left out of that estimate, as a perfect guard would. For
target 3 the converged value of each of the 48 parameters is its mean over the
1,024 cycles before the events start, and the value in force in that last
cycle and every later write must lie within 1e-3 of it.

The flags of every beat of the 4,096-beat window of target 3 are compared with
rules taken from the timeline and the specification, not from the model. The
reconstructed flags must equal the strobed lanes, and every lane that is
over range at the ADC must carry its clipped flag (Interface Specification,
section 5.2). A beat must carry the reject flag exactly when a reserved
sample of its block is rejected. This is the case when the sample is near
over-range by the rule of the Estimator specification, section 7.1 (its own
lane, the lane before it, or its lane in any of the ``GUARD_CTRL[3:0]``
blocks before it), or when the model's record of the residual test shows it
rejected as an outlier. Each clipping burst must put at least one sample
over range. The specification defines no flag for a burst sample that stays
in range, so such samples are only counted. From eight blocks after the tone
starts to its end every beat must carry the out-of-band flag, and no beat
further than 80 blocks from an event may carry it.

The testbench replaces reserved samples of the measurement window only, so
every replaced sample has its beat and its residual test inside the run. The
number replaced must lie within four binomial standard deviations of 1 % of
the ``N`` reserved samples of that span, ``0.01*N +/- 4*sqrt(0.0099*N)``,
which is 93.6 +/- 38.5 (0.59 % to 1.41 %) for the 9,362 reserved samples of
a window at Msigma 7. The count of samples drawn by the testbench must equal
``N`` as counted from ``cal_inject``. Every replaced sample must be rejected,
as an outlier or for over-range, with the reject flag on its beat, or be
accepted outside acquisition with its error at or below the outlier threshold
in force, ``min(OUTLIER_CEIL, max(thr, OUTLIER_FLOOR))``, where it cannot be
told from a clean sample. Such samples carry no flag, and they are counted
and their largest error is printed. A replaced sample that is neither tested
nor rejected (held, skipped as busy or cancelled) has no flag in the
specification and is only counted.

A missing file, an unparsed record or a crash of the checker fails the test,
and so does a target run whose record lacks its target note, its measurement
window or, for target 3, its events, its replacement span or its
replacement counts.

1.4 Record formats
------------------

The testbench writes the timeline and the observation, and the bit-accurate
model writes its expectation in the observation format. Fields are
hexadecimal without a prefix, cycles count testbench clocks from the start of
simulation and continue through resets, and lines starting with ``#`` are
comments. The records are listed below.

.. list-table:: Timeline and observation records
   :header-rows: 1

   * - Record
     - File
     - Meaning
   * - ``R <cycle>``
     - timeline
     - ``rst_n`` is low in this cycle
   * - ``C <cycle> <valid> <ovr:4> <data:48> <tready>``
     - timeline
     - port inputs sampled at the end of the cycle, data with lane 15 first,
       one line every cycle
   * - ``W <cycle> <addr:3> <wdata:8> <strb:1>``
     - timeline
     - APB write with its access phase in this cycle
   * - ``Q <cycle> <addr:3>``
     - timeline
     - APB read with its access phase in this cycle
   * - ``B <cycle> <tdata:64> <tuser:10>``
     - observation
     - beat accepted in this cycle
   * - ``I <cycle> <inject:4> <dac:3> <irq:1>``
     - observation
     - ``cal_inject``, ``cal_dac_word`` and ``irq`` in every cycle with ``rst_n``
       high
   * - ``Q <cycle> <addr:3> <rdata:8> <pslverr>``
     - observation
     - read data and PSLVERR returned in the access phase
   * - ``E <cycle> <addr:3> <pslverr>``
     - observation
     - write response

The model's cycle 0 is the cycle after the last ``R`` line of a reset.
``ideal.txt`` holds one line per valid block with its cycle and the sixteen
ideal samples, and ``meta.txt`` holds the test name, the error count, the
measurement window and the event windows of the run.

2. Tests
========

The top-level tests are listed below with their stimulus and their own
checks. Each is also compared with the bit-accurate model.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - ``smoke``
     - manual mode, staged parameters equal to the plant, ten tones, TREADY
       high
     - ``ID``, ``LATENCY``, active bank, SNDR at least 50 dB
   * - ``converge``
     - auto, timing model, Msigma 7, six aGSI iterations, NLMS with mu 1 and
       zeta ``0x432``, paper vectors with drift
     - live state within a mean-square error of 1e-6 of the plant, SNDR at
       least 50 dB
   * - ``bandwidth``
     - auto, bandwidth model in the plant and in ``CTRL.MODEL``, paper
       vectors as the bandwidth parameter
     - live state within a mean-square error of 1e-6 of the plant, SNDR at
       least 50 dB after the equalizer
   * - ``msigma_sweep``
     - Msigma 7, 9, 11, 63, then 7 to 9, 9 to 7, 7 to 7 and 63 to 7 at
       changing block residues, two writes before one boundary, rejected
       values
     - inject replica every cycle, spacing, ``MSIGMA`` unchanged by rejected
       writes
   * - ``backpressure``
     - single dips, 63-clock, 64-clock and 100-clock holds,
       ``CMD.DISCARD`` while stalled and while running, random TREADY,
       periodic dips, valid gaps
     - no overflow after 63 clocks, overflow after 64, ``CNT_OVERFLOW``
       against the reference, overflow interrupt and its clear, return to
       the fixed latency after a gap and after ``CMD.DISCARD``,
       ``CNT_CLEAR``
   * - ``reset_traffic``
     - random initial state, three resets under traffic (one during a stall,
       one with a write in flight), access phase in cycle 0 and setup phase
       in cycle 0
     - reset values read in the first access, window-invalid flags
   * - ``lane15_lane0``
     - Msigma 17 (lane 15, then lane 0 two blocks later), 15 and 7
     - reconstructed flags at the block edge
   * - ``ovr_reserved``
     - Msigma 63, one reserved sample of lane 5 driven to over-range
     - live state of the lane unchanged by it and changed by the next clean
       sample, ``CNT_REJ_OVR`` is 1, reject flag, ``OVR_STATUS`` and its
       clear
   * - ``valid_gap``
     - gaps of 1, 12 and 40 blocks in ``s_adc_valid``
     - no beats for invalid blocks, window-invalid flags,
       ``CNT_REJ_INVALID`` equals the strobed lanes of invalid blocks
   * - ``sign_check``
     - offset 0.05 on every sub-ADC and nothing else, from zero
     - alpha never below -0.002 on its way, live state converged
   * - ``path_trim``
     - lead 2, path gain 0.93, delay 1.5 samples, lag 3.8 samples, switch
       closing 32 samples ahead, ``REF_AMP`` 2047, mean removal on
     - live state converged, ``CNT_CLAMP`` zero, phi inside its range
   * - ``bank_commit``
     - manual mode, two parameter sets committed in turn under traffic, a
       commit inside the 128-clock hold-off
     - active bank, bank and live readback, ``COMMIT_PENDING``,
       ``CNT_COMMIT``
   * - ``apb_access``
     - writes to read-only and unmapped addresses, unmapped reads, partial
       byte strobes, counter, bank and derived-term reads under traffic,
       ``IRQ_STATUS`` write 1 to clear, ``CNT_CLEAR``
     - PSLVERR where section 6.1 fixes it, ``ID`` and ``LATENCY`` unchanged
       by writes, unmapped reads return zero
   * - ``apb_read_timing``
     - freeze mode, reads with their setup phase in the cycle after the
       access phase of a write: ``CMD.DISCARD`` with a backlog,
       ``CMD.CNT_CLEAR``, ``IRQ_STATUS`` write 1 to clear, two read-write
       registers; ``CNT_COMMIT`` and ``IRQ_STATUS`` read in every other cycle
       around two commits each, at both parities; ``CNT_UPDATE`` read in
       every other cycle in auto mode, at both parities
     - a read does not see the count, overflow bit or clear of its own
       setup cycle and sees them from the next read on, the written value
       is read back at once, ``CNT_COMMIT`` and ``CNT_UPDATE`` never fall
   * - ``mode_change``
     - iteration count, form, Msigma and parameter control changed under
       traffic
     - inject replica, latency
   * - ``lane_delay``
     - lanes up to three clocks early, ``LANE_DELAY`` set, lead 3
     - SNDR at least 50 dB
   * - ``target1_accuracy``, ``target1_accuracy_seed2`` to
       ``target1_accuracy_seed8``
     - noisy plant at seeds 1 to 8, paper vectors, ten tones, lead 4, auto
       with six aGSI iterations and mean removal off, ``MU`` 1.0 and from
       clock 1,200 the steady-state 0.125 (Estimator specification, section
       7.11), freeze and one ``CMD.COMMIT`` at clock 2,200, then 4,096 beats
       from 300 clocks after the commit
     - target 1 by ``check.py`` on a record under one bank, no commit during
       the record
   * - ``target1_accuracy_auto``
     - as ``target1_accuracy`` at seed 1, but auto mode throughout with
       ``COMMIT_INTERVAL`` 4,608, and the 4,096 beats from 300 clocks after
       the first timer commit
     - as ``target1_accuracy``
   * - ``target2_convergence``
     - 32 fixed seeds of mismatch in [-0.1, 0.1], band-limited noise,
       Msigma 7, NLMS mu 1, zeta ``0x432``
     - target 2: live state read after 20,000 sample periods
   * - ``target3_robustness``, ``target3_robustness_seed2`` to
       ``target3_robustness_seed4``
     - plant and input of target 1 at seeds 1 to 4, the guard settings of
       the Merak-TIADC Estimator, section 7.10, auto mode at ``MU`` 1.0 for
       2,500 clocks, then 1% of reserved samples replaced by random codes,
       two 1,000-sample clipping bursts and a 5,000-sample tone at
       ``0.85*pi``
     - target 3: parameters within 1e-3, events flagged and counted, SNDR
       outside the events by ``check.py``
   * - ``target3_robustness_steady``, ``target3_robustness_steady_seed2``
       to ``target3_robustness_steady_seed4``
     - as ``target3_robustness``, with ``MU`` 0.125 from clock 1,200, the
       steady-state step of the Estimator specification, section 7.11
     - as ``target3_robustness``
   * - ``target4_latency``
     - every combination of parameter control, model, form and iteration
       count under traffic
     - target 4: ``LATENCY`` and every beat at 107 clocks
   * - ``guard_startup``
     - recommended guard settings from reset, then a timing to bandwidth
       model change
     - acquisition entered and left, no rollback, live state converged after
       each start
   * - ``guard_oob_startup``, ``guard_oob_startup_pi``
     - offsets of 0.1 added to the method paper's vectors, with an image at
       0.875 pi (alternating at pi for ``_pi``), ten tones at 0.7, from reset
     - out-of-band flag at start-up, convergence, flag cleared afterwards
   * - ``guard_oob_band``, ``guard_oob_band_gsi``, ``guard_oob_band_099``,
       ``guard_oob_band_099_gsi``, ``guard_oob_band_low``,
       ``guard_oob_band_085``, ``guard_oob_band_090``,
       ``guard_oob_band_082``
     - ideal plant, zero bank, freeze with six aGSI or GSI iterations,
       Msigma 7, ``TRIM_AMP`` 0, ``OOB_THRESH`` 0x4E20, 100 clocks of zero
       input, then 700 clocks of a tone of 0.3 (0.1 for ``_low``) at 0.95 pi,
       0.99 pi, 0.85 pi, 0.90 pi or 0.82 pi on every lane
     - TUSER bit 35 on every beat from 32 blocks into the tone, ``STATUS``
       bit 10 while it runs, ``CNT_OOB`` above 0, ``IRQ_STATUS`` bit 4 and
       ``irq``; a miss is a target figure
   * - ``guard_oob_inband``, ``guard_oob_inband_multitone``
     - settings of ``guard_oob_band`` with a tone of 0.3 at 0.3 pi, or the
       ten tones of target 1 at a peak of 0.95
     - from 32 blocks into the input no beat flagged, no out-of-band event,
       ``STATUS`` bit 10, ``IRQ_STATUS`` bit 4 and ``irq`` low
   * - ``guard_rollback``
     - forced divergence at Msigma 7 with updates in flight
     - live state equal to the last good bank after the rollback, step
       backoff 1
   * - ``guard_rollback_trim``
     - calibration path with 3% more gain and 0.02 samples more delay than
       the trims, then a rollback
     - every parameter within 1e-3 of its converged value after the
       rollback
   * - ``guard_divergence``
     - ``MU`` at its largest legal value 0x1FFFF, where each update flips
       the error along ``g``, restored after the rollback
     - one rollback, backoff raised and recovered, converged at the end
   * - ``guard_drift``, ``guard_drift_noise``
     - slow drift of alpha, beta and phi with the recommended guard settings,
       without and with the noisy plant
     - no rollback, no return to acquisition, tracking error, fewer than 1%
       of the reserved samples tested in the last 5,500 clocks rejected as
       outliers
   * - ``guard_reacquire``
     - block valid low for 40 clocks, then every offset steps by 5e-3
     - restart of acquisition without software, convergence
   * - ``guard_wdog_window1``
     - noisy plant, recommended guard settings with ``REJECT_RESTART`` 0,
       window lowered from 1,024 clocks to 1 below its count, seven
       ``WDOG_MULT`` pulses of 1 for the cycles ``E`` and ``L``, placed 1 to
       3 clocks after a commanded flip to each bank, then a window lowered
       from 1,024 to 128 below its count with ``WDOG_MULT`` 1
     - every step of the watchdog of the Estimator specification, section
       7.6, matches ``RESIDUAL_FLOOR`` and ``inc_freeze`` at the ports of
       mk_guard; at least 1,000 decisions in consecutive cycles, 7
       divergences right after a clean window end, the copies of the flip
       cycle and of the cycle after it loaded for both banks, and ``LIVE``
       alpha after each load equal to the bank snapshot of its capture cycle
   * - ``guard_wdog_commit_pending``
     - settings of ``guard_wdog_window1`` with a window of 200 clocks and
       ``WDOG_MULT`` 1 written inside it, and a command commit that would
       start in ``L``, one held by the hold-off of a flip 60 clocks before
       ``L``, and one running since 20 clocks before ``L``
     - rollback load in ``L``, the held commits started in ``L+1`` and in
       the first cycle after the hold-off, the running one flipped and the
       requested one started after its hold-off, the bank of the commit
       started in ``L+1`` equal to the copy loaded
   * - ``guard_oob_thresh``
     - settings of ``guard_oob_band`` with the tone at 0.95 pi, and
       ``OOB_THRESH`` written while the fold measure flags it: 0, all ones,
       1 and powers of two from 2^14 to 2^27, each followed by 0x4E20
     - at least four writes while ``OOB`` is set with ``P`` at or below
       ``OOB_THRESH``, one of them to 0, ``OOB`` clear after every cycle with
       ``OOB_THRESH`` 0, ``STATUS`` bit 10 clear at 0 and at all ones and set
       at 1 and 0x4E20, at least four changes of ``OOB``, flagged beats
   * - ``branch_outlier_run``
     - recommended guard settings with ``REJECT_RESTART`` 0, an offset step
       of 0.01 that makes every tested slot an outlier for 2,100 clocks, then
       ``REJECT_RESTART`` 255, a second step of 0.01 after re-acquisition
     - no restart while it is 0, restart within 40 clocks of the write of
       255 (the count held at 255), none 1,700 clocks into the second step
       and one by 1,950 clocks, at least 4,480 outliers (280 a sub-ADC)
   * - ``branch_backoff``
     - guard with the relative test and the restart off, window of 128
       clocks, every reserved sample replaced by a random code for ten
       windows, then clean samples
     - ``CNT_FREEZE`` and step backoff after every divergence (1 to 7, then
       held at 7), backoff down one step a clean window to 0, no further
       rollback
   * - ``branch_ref_sat``
     - timing model, six passes abandoned 5 to 261 clocks after their start,
       then ``REF_FREQ`` 0x7D00_0000 (``|G_2|`` about 4.4) and ``REF_AMP``
       2028, offsets and gains that keep reserved samples inside full scale
     - ``REF_ERROR`` set, live state read every 400 clocks and unchanged,
       no estimator update, ``CNT_REJ_OVR`` 0
   * - ``branch_ref_term_sat``
     - timing model at the band edge ``REF_FREQ`` 0x6666_6666, ``REF_AMP``
       2047 through a path gain that matches the largest legal ``TRIM_AMP``
       0x145A2, then the words 0x145A3, 0x145A6, 0x1874A, 0x1977F and
       0x3FFFF and a byte-0 write that would merge to 0x145A6
     - ``REF_ERROR`` clear and updates in both parts, no term ``u_l`` at its
       limit, ``CNT_REJ_OVR`` 0, each saturating word answered with
       ``PSLVERR`` and 0x145A2 kept. The terms are counted on ``fe_slot_u``
       of ``mk_farrow_est`` by the probe ``dv/tb/tb_ref_probe.sv``
   * - ``reg_limits``
     - ``MU``, ``TRIM_AMP`` and ``MSIGMA`` written at each limit, one LSB
       beyond, with bits above the field and with partial strobes, then auto
       mode at Msigma 7 at the band edge with ``TRIM_AMP`` 0x145A2, refused
       words while running, and ``MU`` 0x1FFFF
     - ``PSLVERR`` and the value read back after every write, no
       acquisition restart or backoff from a refused word, updates with no
       term ``u_l`` at its limit
   * - ``ref_band``
     - auto mode converged at ``REF_FREQ`` 0x3400_0000, then 0x6666_6667
       with a clipping burst and a valid gap, 0x7D00_0000, the band edges
       0x9999_9999, 0x9999_999A, 0x6666_6666 and 0x6666_6667, and
       0x3400_0000 again, followed by the same burst and gap;
       ``IRQ_ENABLE`` holds bit 8 only
     - ``REF_ERROR`` at every value, ``IRQ_STATUS`` bit 8 and ``irq`` on
       each rise and not while the error stays, no live parameter, update
       or reject counter moves during the error, updates resume and the
       state is converged after it, the burst and gap are counted after it
   * - ``est_lms``, ``est_lms_mu05``
     - LMS at ``MU`` 0.2 and 0.5, Msigma 7, four plant seeds of the target 2
       plant
     - target 2 figure after 20,000 sample periods
   * - ``est_lms_switch``
     - NLMS to sample 10,000, then LMS from a block boundary
     - target 2 figure, no busy skips
   * - ``est_m7_band``, ``est_m7_band_high``
     - target 2 case in the bandwidth model at ``REF_FREQ`` 0x3400_0000
       and 0x6400_0000: 32 plant seeds, noisy plant, ``LEAD`` 4, auto with
       mean removal, sample periods counted from cycle 0 after reset
     - target 2 figure after 20,000 sample periods
   * - ``est_m<M>_<model>``, ``est_m<M>_<model>_low``,
       ``est_m<M>_<model>_high``
     - Msigma 9, 11 and 63, timing and bandwidth model, at the testbench's
       reference frequency for the Msigma and at two frequencies off the
       2^20 grid, four plant seeds each
     - target 2 figure after 20,000 sample periods
   * - ``soak``, ``soak_seed2``
     - 12,000 random clocks at seeds 1 and 2: writes to every setting (with
       random byte strobes, values out of range included), commands alone
       and together, reads over the whole map, TREADY holds of up to 145
       clocks, valid gaps, clipping bursts, forced over-range, outlier codes,
       a tone at 0.85 pi, two or three resets of one to three clocks under
       traffic, and two auto-mode episodes with ``MU`` 0x1FFFF that end in
       a rollback racing a commit request
     - ``irq`` in the setup cycle of every ``IRQ_STATUS`` read equal to the
       enabled bits it returns, a bank flip within 700 clocks of every commit
       request,
       ``CNT_OVERFLOW`` equal to the scoreboard's count
   * - ``lead_decrease_data``, ``lead_decrease_data_m7``
     - freeze (``CTRL`` 0x169), zero bank from reset, ``TRIM_AMP`` 0, ten
       tones at 0.95 of full scale, Msigma 9 with ``LEAD`` 5 then 0 (Msigma 7
       with 3 then 0), the decrease in force in a cycle ``c`` where sample
       ``16*c-1`` is an instant
     - no two reconstructed flags closer than the Msigma, no lane flagged
       again within six blocks, worst rebuilt reserved sample within eight
       blocks of the drain at most 1.5 times the worst of the same run
       elsewhere
   * - ``lead_decrease_busy``
     - auto, Msigma 7, ``TRIM_AMP`` 0, random codes on every lane, ``LEAD``
       0 to 40, then 3 five cycles later
     - flag spacing and same-lane distance as above, ``CNT_BUSY_SKIP`` zero,
       ``CNT_UPDATE`` at least 500

The output FIFO reference takes a block's beat into the FIFO at the end of
cycle ``t + 106`` and offers it from cycle ``t + 107``. This is the reading
of section 5.1 of the Interface Specification under which an overflow or a
discard returns the stream to the fixed latency, and under it a TREADY hold
of 64 clocks with continuous input overflows in its last cycle while a hold
of 63 clocks does not.

With the lag of ``path_trim`` the reference tone reaches the sub-ADCs 14 dB
below the DAC amplitude at the recommended reference frequency, and the
phi gradient shrinks with it. At ``REF_AMP`` 1024 the live phi after 3,000
clocks still differs from the plant by a mean-square 6.6e-5, so the test
runs the DAC at full amplitude.

The seeds of ``target2_convergence`` are 1 to 32 of the testbench's own
generator, so the mismatches do not depend on the simulator seed. Sample
periods count from cycle 0 after reset, and a freeze written to land at
sample 20,000 stops the estimator before the live state is read.

3. Requirement Coverage
=======================

The requirement properties, corner cases and targets map to tests as
follows.

.. list-table:: Requirement coverage
   :header-rows: 1

   * - Requirement
     - Covered by
   * - Output matches the bit-accurate model exactly
     - ``check.py`` in every test
   * - No parameter leaves its clamp range
     - readback range check in every test, ``path_trim``
   * - No parameter updates from a rejected sample
     - ``ovr_reserved``, ``valid_gap``, ``target3_robustness``
   * - One output sample per input sample position at the fixed latency
     - output FIFO reference in every test, ``backpressure``,
       ``target4_latency``
   * - Reserved instant on lane 15 followed by lane 0
     - ``lane15_lane0``
   * - Msigma or iteration count changed mid-stream
     - ``msigma_sweep``, ``mode_change``
   * - Over-range on a reserved sample
     - ``ovr_reserved``
   * - Bank commit while the stages hold blocks of the old bank
     - ``bank_commit``
   * - Reset under traffic, access in the first cycle after reset
     - ``reset_traffic``
   * - Target 1, accuracy
     - ``target1_accuracy*``
   * - Target 2, convergence
     - ``target2_convergence`` (timing model), ``est_m7_band_high``
       (bandwidth model)
   * - Target 3, robustness
     - ``target3_robustness``, ``target3_robustness_steady`` (steady-state
       step)
   * - Target 4, latency
     - ``target4_latency``

Under the sequence rule two reserved instants are never closer than 7
samples, so lane 0 of the block after a reserved lane 15 is never reserved.
``lane15_lane0`` therefore covers lane 15 followed by lane 0 two blocks later
(Msigma 17) and by the lowest lane of the next block (Msigma 7 and 15).

The design review findings that need a top-level test are covered as listed
below.

.. list-table:: Design review coverage
   :header-rows: 1

   * - Finding
     - Covered by
   * - R1, Msigma change restarting the sequence
     - ``msigma_sweep``, ``lead_decrease_data``
   * - R4, invalid blocks and stale data in windows
     - ``reset_traffic``, ``valid_gap``
   * - R5, skid FIFO never draining
     - ``backpressure``
   * - R6, sign of the NLMS update
     - ``sign_check``, ``target2_convergence``
   * - R7, calibration path delay
     - ``path_trim``
   * - R8, dropped estimator samples
     - ``target2_convergence``, ``lead_decrease_busy``
   * - R9, latency budget
     - ``target4_latency``
   * - R2, rollback overwritten by updates in flight
     - ``guard_rollback``
   * - R3, guard locking the estimator out
     - ``guard_startup``
   * - R10, out-of-band monitor gating updates
     - ``guard_oob_startup``, ``guard_oob_startup_pi``, ``target3_robustness``
   * - R15, rollback of mean-removed parameters
     - ``guard_rollback_trim``
   * - R16, outlier gate locking out calibration
     - ``guard_reacquire``

4. Cover Points
===============

The testbench counts the cover points below and prints each with its count
(``cover <count> <name>``) at the end of a run, and ``meta.txt`` keeps the
same lines. A cover point missing from the list of a test that names it was
not reached.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point (printed name)
     - Test
   * - three reserved lanes in one block
     - every test at Msigma 7
   * - reserved lane 15 and a reserved lane in the next block
     - ``lane15_lane0``, ``msigma_sweep``
   * - Msigma change from M, block residue r
     - ``msigma_sweep``, ``mode_change``
   * - sequence held by a lead decrease
     - ``msigma_sweep``, ``lead_decrease_data``, ``lead_decrease_busy``
   * - overflow, FIFO full with no acceptance
     - ``backpressure``
   * - discard with a backlog, running
     - ``backpressure``
   * - discard with a backlog, stalled
     - ``backpressure``
   * - beat accepted at the fixed latency
     - every test
   * - reset with beats held
     - ``reset_traffic``
   * - reset with an APB transfer started
     - ``reset_traffic``
   * - APB access phase in cycle 0 after reset
     - ``reset_traffic``
   * - commit with blocks in flight
     - ``smoke``, ``bank_commit``
   * - commit request inside the hold-off
     - ``bank_commit``
   * - over-range on a reserved sample
     - ``ovr_reserved``
   * - reserved sample in an invalid block
     - ``valid_gap``, ``backpressure``
   * - iterations i, form f, model m
     - ``target4_latency`` (all 28 settings)
   * - guard event reject on a beat
     - ``target3_robustness``
   * - guard event out of band on a beat
     - ``target3_robustness``, ``guard_oob_startup``
   * - guard event rollback on a beat
     - ``guard_rollback``, ``guard_divergence``
   * - guard event acquisition on a beat
     - every test
   * - guard acquisition exit after reset
     - ``guard_startup``
   * - guard acquisition entry on a model change
     - ``guard_startup``
   * - guard acquisition restart on consecutive outliers
     - ``guard_reacquire``
   * - guard out-of-band flag at start-up
     - ``guard_oob_startup``
   * - guard out-of-band flag by the fold measure
     - ``guard_oob_band``
   * - guard rollback with updates in flight
     - ``guard_rollback``
   * - guard rollback with a common trim error
     - ``guard_rollback_trim``
   * - guard step backoff after a divergence
     - ``guard_divergence``
   * - guard step backoff recovered
     - ``guard_divergence``
   * - guard clean windows under drift
     - ``guard_drift``
   * - guard consecutive-outlier count held at 255
     - ``branch_outlier_run``
   * - guard step backoff held at 7
     - ``branch_backoff``
   * - guard window of one clock with rollbacks
     - ``guard_wdog_window1``
   * - guard rollback with a commit pending
     - ``guard_wdog_commit_pending``
   * - guard OOB_THRESH written while the fold measure flags
     - ``guard_oob_thresh``

No legal ``TRIM_AMP`` brings a reference term ``u_l`` to its limit
(Merak-TIADC Estimator, section 10.3), so the plan has no cover point for
it, and the saturation of these terms is reached by no test.

5. Results
==========

The results below come from ``make test`` on seed 1, with ``check.py``
comparing every top-level run with the bit-accurate model, the runs that
miss a target figure included. Every top-level run matched the model
exactly. The failing runs are the known failures of
``dv/known_failures.txt``, each of which ``make test`` counts as expected
only when its run equals the model and misses a target figure alone
(Merak-TIADC Build and Check Flow, section 4). The table gives the figures
that the tests measure.

.. list-table:: Measured results (make test, seed 1)
   :header-rows: 1

   * - Test
     - Measured
     - Limit
   * - ``target1_accuracy*``
     - one committed bank, eight noise seeds and the auto run: SNDR 59.17 to
       59.52 dB against 59.35 to 59.68 dB for the double-precision model,
       worst interleave spur -89.4 dBFS (table below)
     - 1 dB below the model, -80 dBFS
   * - ``target2_convergence``
     - mean over 32 seeds of the parameter MSE after 20,000 sample periods
       from cycle 0 after reset: alpha 8.0e-9, beta 4.0e-8, phi 2.5e-8
     - 1e-6
   * - ``target3_robustness`` (seed 1)
     - largest move from the converged mean 5.81e-4; 86 of 9,362 reserved
       samples replaced (0.92 %), all rejected with the reject flag; 7 of
       9,490 clean ones rejected; every over-range lane of both bursts (34
       and 35 of 1,000 samples) flagged clipped and the 17 and 17 reserved
       samples near them flagged reject; SNDR outside the events 57.71 dB
       against 57.83 dB
     - 1e-3, 55.1 to 132.1 replaced, every event flagged, 1 dB
   * - ``target3_robustness_seed2``
     - 6.76e-4; 98 replaced (1.05 %), all rejected; 7 of 9,478 clean; bursts
       as seed 1; 57.77 dB against 57.76 dB
     - as above
   * - ``target3_robustness_seed3``
     - 6.56e-4; 102 replaced (1.09 %), all rejected; 8 of 9,474 clean;
       57.42 dB against 57.79 dB
     - as above
   * - ``target3_robustness_seed4``
     - 6.91e-4; 87 replaced (0.93 %), 86 as outliers and 1 for over-range in
       a burst, all flagged; 2 of 9,490 clean; 57.71 dB against 57.65 dB
     - as above
   * - ``target3_robustness_steady`` (seed 1)
     - ``MU`` 0.125 from clock 1,200: largest move 1.72e-4; 86 replaced
       (0.92 %), all rejected with the reject flag; 0 of 9,490 clean
       rejected; bursts as ``target3_robustness``; the tone flagged on 305 of
       305 beats; 59.47 dB against 59.60 dB
     - as above
   * - ``target3_robustness_steady_seed2``
     - 2.35e-4; 98 replaced (1.05 %), all rejected; 0 of 9,478 clean;
       59.39 dB against 59.52 dB
     - as above
   * - ``target3_robustness_steady_seed3``
     - 1.80e-4; 102 replaced (1.09 %), all rejected; 0 of 9,474 clean;
       59.32 dB against 59.49 dB
     - as above
   * - ``target3_robustness_steady_seed4``
     - 1.89e-4; 87 replaced (0.93 %), 86 as outliers and 1 for over-range in
       a burst, all flagged; 0 of 9,490 clean; 59.40 dB against 59.56 dB
     - as above
   * - ``target4_latency``
     - 1,620 beats at 107 cycles over 112 mode settings
     - fixed, at most 120
   * - ``converge``, ``bandwidth``, ``smoke``
     - SNDR 56.7 dB, 58.3 dB and 61.3 dB
     - 50 dB
   * - ``guard_rollback_trim``
     - largest distance from the converged value after the rollback 1.09e-4
     - 1e-3
   * - ``est_lms``, ``est_lms_mu05``
     - beta MSE 1.40e-6 at ``MU`` 0.2 (fails), 3.4e-8 at ``MU`` 0.5
     - 1e-6
   * - ``est_m7_band``, ``est_m7_band_high``
     - mean over 32 seeds of the parameter MSE: alpha 1.7e-7, beta 2.9e-6,
       phi 5.5e-6 at 0x3400_0000 (fail), alpha 2.1e-8, beta 1.4e-7, phi
       1.2e-7 at 0x6400_0000
     - 1e-6
   * - ``est_m9_timing`` and its low and high runs
     - largest MSE 2.0e-7, 5.5e-8, 3.5e-8
     - 1e-6
   * - ``est_m11_timing`` and its low and high runs
     - largest MSE 3.6e-8, 5.7e-8, 3.4e-8
     - 1e-6
   * - ``est_m63_timing`` and its low and high runs
     - largest MSE 8.1e-5, 1.6e-4, 1.0e-5 (fail)
     - 1e-6
   * - ``est_m9_band`` and its low and high runs
     - largest MSE 2.9e-5, 7.8e-4, 1.8e-4 (fail)
     - 1e-6
   * - ``est_m11_band`` and its low and high runs
     - largest MSE 4.8e-5, 1.1e-3, 3.0e-4 (fail)
     - 1e-6
   * - ``est_m63_band`` and its low and high runs
     - largest MSE 2.0e-3, 2.2e-3, 1.7e-3 (fail)
     - 1e-6
   * - ``lead_decrease_data``, ``lead_decrease_data_m7``
     - worst rebuilt reserved sample 0.0006 FS near the drain against
       0.0006 FS far from it at Msigma 9, 0.0005 against 0.0005 FS at
       Msigma 7, no flags closer than the Msigma
     - 1.5 times the far figure
   * - ``lead_decrease_busy``
     - ``CNT_BUSY_SKIP`` 0 with ``CNT_UPDATE`` 1,343
     - 0
   * - every top-level test
     - exact match of every beat, strobe, DAC word and APB response
     - exact

The target 1 runs are listed below by noise seed. They come from ``make test
T='top.target1*'``, where each run takes 12 to 20 s on one core, under 3 s of
it in simulation and the rest in ``check.py``. The columns for the steady-state
steps 0.25 and 1.0 are runs of the same test on the testbench of that build
with ``+steady_mu=4000`` and ``+steady_mu=10000``, which ``make test`` does
not run. At ``MU`` 1.0 three of the eight seeds miss -80 dBFS, and the auto
run at ``MU`` 1.0 reads -80.7, -77.5 and -83.1 dBFS at seeds 2, 5 and 6. The
offset error is the rms distance of the committed ``alpha`` from the plant, in
code LSB, as the test prints it. The spur frequency is a fraction of the
sample rate.

.. list-table:: Target 1 by noise seed, one committed bank
   :header-rows: 1

   * - Seed
     - SNDR and model at 0.125 (dB)
     - Worst spur at 0.125 (dBFS, at)
     - Offset error at 0.125 and 1.0 (LSB)
     - Worst spur at 0.25 (dBFS)
     - Worst spur at 1.0 (dBFS, at)
   * - 1
     - 59.25, 59.41
     - -89.9, 0.375
     - 0.090, 0.149
     - -89.2
     - -84.8, 0.3125
   * - 2
     - 59.41, 59.59
     - -90.9, 0.26
     - 0.077, 0.282
     - -91.0
     - -78.9, 0.25
   * - 3
     - 59.35, 59.52
     - -90.3, 0.0625
     - 0.083, 0.239
     - -88.1
     - -81.6, 0.25
   * - 4
     - 59.17, 59.35
     - -89.4, 0.0625
     - 0.102, 0.243
     - -87.5
     - -80.7, 0.3125
   * - 5
     - 59.49, 59.66
     - -90.3, 0.1875
     - 0.083, 0.292
     - -87.5
     - -79.2, 0.25
   * - 6
     - 59.30, 59.46
     - -92.3, 0.33
     - 0.081, 0.250
     - -88.0
     - -79.9, 0.1875
   * - 7
     - 59.33, 59.47
     - -90.3, 0.0625
     - 0.087, 0.249
     - -89.4
     - -80.5, 0.375
   * - 8
     - 59.41, 59.58
     - -90.6, 0.0625
     - 0.062, 0.184
     - -88.9
     - -80.8, 0.3125
   * - 1, auto mode
     - 59.52, 59.68
     - -91.9, 0.26
     - 0.065, not run
     - not run
     - not run

The unit testbenches (``dv/unit``) and the model tests all passed in the same
run. The ``lead_decrease`` rows come from
``make test T='top.lead_decrease_*'`` on the sequencer with the lead
decrease hold. Code coverage is reported in the Merak-TIADC Code Coverage
document.

The ``est_m7_band`` rows come from ``make test T='top.est_m7_band*'`` at
commit ``25ed74c``, 25 s of run time each after the build.

The target 3 rows at ``MU`` 1.0 come from
``make test T='top.target3_robustness top.target3_robustness_seed*'`` with
the replacements limited to the measurement window and the flag checks of
section 1.3, on unchanged RTL. The ``target3_robustness_steady`` rows come
from ``make test T='top.target3_robustness_steady*'`` at commit ``05f9ed2``,
where ``make test T='top.target3_robustness*'`` printed the figures of the
``MU`` 1.0 rows again. The table was first taken before the read data of the setup-phase cycle and
the reference configuration error were added. The ``.ci/run`` of commit
``0952f7e`` (RTL as at ``de623b8``, two cores, Merak-TIADC Build and Check
Flow, section 9.1) ran every test with ``irq`` compared in every cycle and
printed the same target 2 to 4 figures and the SNDR of ``converge``,
``bandwidth`` and ``smoke`` given above. The ``.ci/run`` of commit
``7fbdee1``, with the same RTL and the checks of the present tree, printed
every figure of the table but the target 1 rows again. The model tests,
``dv/model/tests/test_fixed_regs.py`` included, pass on the model with the
register header that carries the new bits.
