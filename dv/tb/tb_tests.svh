// =============================================================================
// tb_tests.svh : top-level test sequences, included in tb_top
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
task automatic tick(int count = 1);
  repeat (count) @(posedge clk);
endtask

task automatic wait_cycle(longint target);
  while (env.cycle < target) @(posedge clk);
endtask

task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
  tb_apb_request req = env.apb.post(1, addr, data, strb, env.cycle);
  while (!req.done) @(posedge clk);
endtask

task automatic apb_read(bit [11:0] addr, output bit [31:0] data);
  tb_apb_request req = env.apb.post(0, addr, 0, 0, env.cycle);
  while (!req.done) @(posedge clk);
  data = req.rdata;
endtask

task automatic expect_read(bit [11:0] addr, bit [31:0] expected, string what,
                           bit [31:0] mask = 32'hFFFF_FFFF);
  bit [31:0] data;
  apb_read(addr, data);
  if ((data & mask) !== (expected & mask))
    env.error($sformatf("%s: read %h, expected %h under mask %h", what, data, expected, mask));
endtask

function automatic bit [31:0] q22(real value);
  longint word = longint'($floor(value * 4194304.0 + 0.5));
  return word[31:0];
endfunction

function automatic real from_q22(bit [31:0] word);
  return real'($signed(word)) / 4194304.0;
endfunction

function automatic bit [31:0] ctrl_word(int mode, bit model = 0, bit agsi = 1, int iter = 6,
                                        bit lms = 0, bit cm_remove = 0);
  bit [31:0] word = 0;
  word[1:0] = 2'(mode);
  word[CTRL_MODEL] = model;
  word[CTRL_FORM] = agsi;
  word[CTRL_ITER_LSB+:3] = 3'(iter);
  word[CTRL_EST_LMS] = lms;
  word[CTRL_CM_REMOVE] = cm_remove;
  return word;
endfunction

// Reference frequency near 0.203 of a turn a sample with the phase step
// between two updates of one sub-ADC, 16*Msigma*F, at 0.75 turn; at Msigma 7
// this is the recommended 0x3400_0000
function automatic bit [31:0] ref_freq_for(int msigma);
  real period = 16.0 * real'(msigma);
  real steps = $floor(0.203125 * period - 0.75 + 0.5) + 0.75;
  longint word = longint'($floor(steps / period * 4294967296.0 + 0.5));
  return word[31:0];
endfunction

// Msigma, reference and trims for the plant's calibration path
task automatic setup_reference(int msigma, int ref_amp = 1024);
  bit [31:0] freq = ref_freq_for(msigma);
  if (env.path.lead != 0) apb_write(REG_LEAD, env.path.lead);
  apb_write(REG_MSIGMA, msigma);
  apb_write(REG_REF_AMP, ref_amp);
  apb_write(REG_TRIM_PHASE, env.path.trim_phase(freq));
  apb_write(REG_TRIM_AMP, env.path.trim_amp(freq, ref_amp));
  apb_write(REG_REF_FREQ, freq);
endtask

task automatic stage_parameters(real scale = 1.0);
  for (int k = 0; k < LANES; k++) begin
    apb_write(REG_STAGE_BASE + 12'(16 * k), q22(scale * env.conv.alpha[k]));
    apb_write(REG_STAGE_BASE + 12'(16 * k + 4), q22(scale * env.conv.beta[k]));
    apb_write(REG_STAGE_BASE + 12'(16 * k + 8), q22(scale * env.conv.phi[k]));
  end
endtask

task automatic read_live(int k, output real alpha, output real beta, output real phi);
  bit [31:0] word;
  apb_read(REG_LIVE_BASE + 12'(16 * k), word);
  alpha = from_q22(word);
  apb_read(REG_LIVE_BASE + 12'(16 * k + 4), word);
  beta = from_q22(word);
  apb_read(REG_LIVE_BASE + 12'(16 * k + 8), word);
  phi = from_q22(word);
endtask

// Mean-square error of the live estimator state against the plant, per
// parameter kind
task automatic live_error(output real mse_alpha, output real mse_beta, output real mse_phi,
                          input bit show = 0);
  real a, b, p, pa, pb, pp;
  longint n = 16 * env.cycle;
  mse_alpha = 0.0;
  mse_beta  = 0.0;
  mse_phi   = 0.0;
  for (int k = 0; k < LANES; k++) begin
    read_live(k, a, b, p);
    env.conv.lane_params(k, n, pa, pb, pp);
    if (show)
      $display(
          "  sub-ADC %2d: alpha %8.5f (%8.5f) beta %8.5f (%8.5f) phi %8.5f (%8.5f)",
          k,
          a,
          pa,
          b,
          pb,
          p,
          pp
      );
    mse_alpha += (a - pa) * (a - pa) / LANES;
    mse_beta += (b - pb) * (b - pb) / LANES;
    mse_phi += (p - pp) * (p - pp) / LANES;
  end
endtask

task automatic expect_converged(real limit, string what);
  real ma, mb, mp;
  live_error(ma, mb, mp, 1);
  $display("%s: mean-square error alpha %.3e beta %.3e phi %.3e (limit %.1e)", what, ma, mb, mp,
           limit);
  if (ma >= limit || mb >= limit || mp >= limit)
    env.error($sformatf("%s: parameter error above %.1e", what, limit));
endtask

task automatic expect_sndr(real limit);
  $display("SNDR %.2f dB over %0d samples (limit %.1f dB)", env.sb.sndr_db(), env.sb.sndr_samples,
           limit);
  if (env.sb.sndr_samples == 0) env.error("no samples for the SNDR check");
  else if (env.sb.sndr_db() < limit)
    env.error($sformatf("SNDR %.2f dB below %.1f dB", env.sb.sndr_db(), limit));
endtask

task automatic expect_counter(bit [11:0] addr, longint expected, string what);
  bit [31:0] data;
  apb_read(addr, data);
  if (longint'(data) != expected)
    env.error($sformatf("%s reads %0d, expected %0d", what, data, expected));
endtask

// Overflow count against the reference, once the count has been still
task automatic check_overflow_count();
  while (env.cycle - env.sb.last_drop_cycle < 8) tick();
  expect_counter(REG_CNT_OVERFLOW, env.sb.dropped, "CNT_OVERFLOW");
endtask

// Let every block already ingested leave
task automatic drain();
  tick(LAT_TOTAL + 8);
endtask

task automatic start();
  wait_cycle(env.reset_end);
  expect_read(REG_ID, ID_VALUE, "ID");
  expect_read(REG_LATENCY, LAT_TOTAL, "LATENCY");
endtask

task automatic finish();
  drain();
  env.finished = 1;
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
task automatic run_test();
  env.rec.note($sformatf("latency %0d", LAT_TOTAL));
  case (test_name)
    "smoke":               test_smoke();
    "converge":            test_converge();
    "msigma_sweep":        test_msigma_sweep();
    "backpressure":        test_backpressure();
    "reset_traffic":       test_reset_traffic();
    "lane15_lane0":        test_lane15_lane0();
    "ovr_reserved":        test_ovr_reserved();
    "valid_gap":           test_valid_gap();
    "sign_check":          test_sign_check();
    "path_trim":           test_path_trim();
    "bank_commit":         test_bank_commit();
    "mode_change":         test_mode_change();
    "lane_delay":          test_lane_delay();
    "apb_access":          test_apb_access();
    "bandwidth":           test_bandwidth();
    "target1_accuracy":    test_target1_accuracy();
    "target2_convergence": test_target2_convergence();
    "target3_robustness":  test_target3_robustness();
    "target4_latency":     test_target4_latency();
    "guard_startup":       test_guard_startup();
    "guard_oob_startup":   test_guard_oob_startup();
    "guard_oob_band":      test_guard_oob_band();
    "guard_oob_inband":    test_guard_oob_inband();
    "guard_rollback":      test_guard_rollback();
    "guard_rollback_trim": test_guard_rollback_trim();
    "guard_divergence":    test_guard_divergence();
    "guard_drift":         test_guard_drift();
    "guard_reacquire":     test_guard_reacquire();
    "guard_wdog_window1":  test_guard_wdog_window1();
    "guard_wdog_commit_pending": test_guard_wdog_commit_pending();
    "guard_oob_thresh":    test_guard_oob_thresh();
    "branch_outlier_run":  test_branch_outlier_run();
    "branch_backoff":      test_branch_backoff();
    "branch_ref_sat":      test_branch_ref_sat();
    "branch_ref_term_sat": test_branch_ref_term_sat();
    "soak":                test_soak();
    "apb_read_timing":     test_apb_read_timing();
    "ref_band":            test_ref_band();
    "reg_limits":          test_reg_limits();
    "lead_decrease_data":  test_lead_decrease_data();
    "lead_decrease_busy":  test_lead_decrease_busy();
    default: begin
      if (estimator_test(test_name)) run_estimator_test(test_name);
      else begin
        env.error($sformatf("unknown test %s", test_name));
        env.finished = 1;
      end
    end
  endcase
endtask

// Manual parameters equal to the plant's, so the output must follow x(nT)
task automatic test_smoke();
  env.budget = 3000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL));
  stage_parameters();
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  tick(200);
  expect_read(REG_STATUS, 32'h0000_0001, "STATUS after one commit", 32'h0000_0003);
  env.sb.sndr_from = env.cycle;
  tick(1200);
  expect_sndr(50.0);
  finish();
endtask

task automatic test_converge();
  env.budget = 6000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  foreach (env.conv.alpha_drift[k]) begin
    env.conv.alpha_drift[k] = (k % 2 == 0 ? 1.0 : -1.0) * 2.0e-8;
    env.conv.beta_drift[k]  = 1.0e-8;
  end
  start();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 256);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2500);
  env.sb.sndr_from = env.cycle;
  tick(1000);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  expect_converged(1.0e-6, "converge");
  expect_sndr(50.0);
  finish();
endtask

// Msigma changes at many block residues; the strobe replica checks every
// cycle and the spacing of instants
task automatic test_msigma_sweep();
  int steady[4] = '{7, 9, 11, 63};
  int old_msigma[2] = '{9, 63};
  env.budget = 16000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL));
  stage_parameters();
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  foreach (steady[i]) begin
    apb_write(REG_MSIGMA, steady[i]);
    tick(150);
  end
  apb_write(REG_MSIGMA, 7);
  for (int i = 0; i < 16; i++) begin
    tick(3 + i % 7);
    apb_write(REG_MSIGMA, 9);
    tick(2 + i % 9);
    apb_write(REG_MSIGMA, 7);
    tick(1 + i % 5);
    apb_write(REG_MSIGMA, 7);
  end
  for (int i = 0; i < 12; i++) begin
    apb_write(REG_MSIGMA, 63);
    tick(5 * i + 1);
    apb_write(REG_MSIGMA, 7);
    tick(4 + i % 7);
  end
  // Changes from 9 and from 63 back to 7 at every block residue (design
  // review R1). A write reaches the inject timeline three cycles after it is
  // posted.
  foreach (old_msigma[i])
    for (int r = 0; r < old_msigma[i]; r++) begin
      apb_write(REG_MSIGMA, old_msigma[i]);
      tick(2 + old_msigma[i] / 16);
      while ((env.cycle + 3 - env.reset_end) % old_msigma[i] != r) tick();
      apb_write(REG_MSIGMA, 7);
      tick(3);
    end
  // two writes before one boundary: the last one applies
  env.apb.post(1, REG_MSIGMA, 11, 4'hF, env.cycle);
  env.apb.post(1, REG_MSIGMA, 9, 4'hF, env.cycle);
  tick(100);
  // rejected values change nothing
  apb_write(REG_MSIGMA, 8);
  apb_write(REG_MSIGMA, 5);
  apb_write(REG_MSIGMA, 65);
  expect_read(REG_MSIGMA, 9, "MSIGMA after rejected writes");
  tick(200);

  // Lead changes: 0 to 4 at once, 4 to 9 drains, and a 2 written during that
  // drain starts a second one when it ends. The plant keeps lead 0, so only
  // the strobes and the reserved flags are checked here.
  apb_write(REG_LEAD, 4);
  tick(40);
  apb_write(REG_LEAD, 9);
  tick(2);
  apb_write(REG_LEAD, 2);
  tick(40);
  apb_write(REG_LEAD, 5);
  tick(1);
  apb_write(REG_LEAD, 5);
  tick(40);
  apb_write(REG_LEAD, 0);
  tick(100);
  finish();
endtask

task automatic test_backpressure();
  longint checked_before;
  env.budget = 6000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_OVERFLOW);
  tick(200);

  // CMD.DISCARD with only the offered beat held discards nothing
  apb_write(REG_CMD, 1 << CMD_DISCARD);
  tick(4);
  expect_counter(REG_CNT_OVERFLOW, 0, "CNT_OVERFLOW after CMD.DISCARD with one beat held");
  if (irq) env.error("overflow interrupt after CMD.DISCARD with one beat held");

  // single dips leave a backlog; a valid gap lets it go
  for (int i = 0; i < 5; i++) begin
    env.sink.hold(env.cycle + 2, 1);
    tick(20);
  end
  checked_before = env.sb.latency_checked;
  env.add_gap(env.cycle + 2, 6);
  tick(LAT_TOTAL + 40);
  if (env.sb.latency_checked <= checked_before)
    env.error("latency did not return to the fixed value after a gap");

  // a 63-clock hold fills the FIFO, CMD.DISCARD while running empties it
  env.sink.hold(env.cycle + 1, 63);
  tick(90);
  if (env.sb.dropped != 0) env.error("reference: a 63-clock hold overflowed");
  expect_counter(REG_CNT_OVERFLOW, 0, "CNT_OVERFLOW after a 63-clock hold");
  checked_before = env.sb.latency_checked;
  apb_write(REG_CMD, 1 << CMD_DISCARD);
  tick(20);
  check_overflow_count();
  if (env.sb.latency_checked <= checked_before)
    env.error("latency did not return to the fixed value after CMD.DISCARD");
  apb_write(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW);

  // a 64-clock hold overflows in its last cycle, a 100-clock hold as well
  env.sink.hold(env.cycle + 1, 64);
  tick(80);
  check_overflow_count();
  if (!irq) env.error("irq low after an overflow with the overflow interrupt enabled");
  apb_write(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW);
  tick(2);
  if (irq) env.error("irq still high after IRQ_STATUS was cleared");
  env.sink.hold(env.cycle + 1, 100);
  tick(130);
  check_overflow_count();

  // discard while stalled
  env.sink.hold(env.cycle + 1, 50);
  tick(20);
  apb_write(REG_CMD, 1 << CMD_DISCARD);
  tick(60);
  check_overflow_count();

  // random TREADY and periodic dips, then recovery through a gap
  env.sink.pattern = tb_axis_sink::READY_RANDOM;
  env.sink.percent = 90;
  tick(300);
  env.sink.pattern = tb_axis_sink::READY_DIPS;
  env.sink.dip_period = 13;
  tick(200);
  env.sink.pattern = tb_axis_sink::READY_ALWAYS;
  checked_before   = env.sb.latency_checked;
  env.add_gap(env.cycle + 2, 80);
  tick(LAT_TOTAL + 120);
  if (env.sb.latency_checked <= checked_before) env.error("latency did not return after the gap");
  check_overflow_count();
  apb_write(REG_CMD, 1 << CMD_CNT_CLEAR);
  tick(2);
  expect_counter(REG_CNT_OVERFLOW, 0, "CNT_OVERFLOW after CNT_CLEAR");
  finish();
endtask

task automatic test_reset_traffic();
  bit [31:0] data;
  tb_apb_request req;
  env.budget = 5000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  env.sink.pattern = tb_axis_sink::READY_RANDOM;
  env.sink.percent = 97;
  start();
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 0, 4));
  apb_write(REG_MSIGMA, 9);
  tick(400);

  // reset with beats held and a write in flight; the first access after it
  // has its access phase in cycle 0
  req = env.apb.post(1, REG_MSIGMA, 11, 4'hF, env.cycle);
  tick();
  env.assert_reset(5);
  tick(3);
  if (!req.aborted) env.error("the write cut by reset was not aborted by the requester");
  req = env.apb.post(0, REG_CTRL, 0, 0, env.cycle);
  req.setup_in_reset = 1;
  while (!req.done) tick();
  if (req.aborted) env.error("read in the first cycle after reset did not complete");
  else begin
    if (req.access_cycle != env.reset_end)
      env.error($sformatf("first access in cycle %0d, expected %0d", req.access_cycle, env.reset_end
                ));
    if (req.rdata != 32'h0000_0168) env.error($sformatf("CTRL after reset reads %h", req.rdata));
  end
  expect_read(REG_MSIGMA, 7, "MSIGMA after reset");
  tick(300);

  // second reset: setup phase in cycle 0
  env.assert_reset(3);
  tick(3);
  wait_cycle(env.reset_end);
  apb_read(REG_LATENCY, data);
  if (data != LAT_TOTAL) env.error("LATENCY after the second reset");
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6));
  tick(400);

  // reset during a long stall
  env.sink.hold(env.cycle + 5, 60);
  tick(40);
  env.assert_reset(8);
  tick(8);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(300);
  finish();
endtask

task automatic test_lane15_lane0();
  env.budget = 3000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL));
  stage_parameters();
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  apb_write(REG_MSIGMA, 17);
  tick(500);
  apb_write(REG_MSIGMA, 15);
  tick(400);
  apb_write(REG_MSIGMA, 7);
  tick(400);
  finish();
endtask

// Over-range on one reserved sample: rejected, counted, and the sub-ADC's
// parameters do not move; the next clean sample moves them
task automatic test_ovr_reserved();
  int lane = 5;
  real a0, b0, p0, a1, b1, p1, a2, b2, p2;
  longint strobe_at;
  env.budget = 4000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(63);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(600);
  // next strobe of the lane
  do begin
    tick();
    strobe_at = env.cycle - 1;
  end while (!(env.strobe_cycle[strobe_at%HISTORY] == strobe_at &&
               env.strobe_ring[strobe_at%HISTORY][lane]));
  wait_cycle(strobe_at + 30);
  read_live(lane, a0, b0, p0);
  env.ovr_on_next_cal = lane;
  wait_cycle(strobe_at + 63 + 40);
  if (env.ovr_cal_sample < 0) env.error("the forced over-range was not applied");
  read_live(lane, a1, b1, p1);
  if (a1 != a0 || b1 != b0 || p1 != p0)
    env.error(
        $sformatf(
        "sub-ADC %0d moved on a rejected sample: %f %f %f -> %f %f %f", lane, a0, b0, p0, a1, b1, p1
        ));
  wait_cycle(strobe_at + 126 + 40);
  read_live(lane, a2, b2, p2);
  if (a2 == a1 && b2 == b1 && p2 == p1)
    env.error("a clean reserved sample did not update the parameters either");
  expect_counter(REG_CNT_REJ_OVR, 1, "CNT_REJ_OVR");
  expect_read(REG_OVR_STATUS, 1 << lane, "OVR_STATUS");
  apb_write(REG_CMD, 1 << CMD_OVR_CLEAR);
  // The clear acts in the cycle after the write, which a back-to-back read
  // samples in its setup phase, so the check waits for it
  tick();
  expect_read(REG_OVR_STATUS, 0, "OVR_STATUS after OVR_CLEAR");
  finish();
endtask

task automatic test_valid_gap();
  env.budget = 3000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(200);
  env.add_gap(env.cycle + 3, 1);
  tick(150);
  env.add_gap(env.cycle + 3, 12);
  tick(150);
  env.add_gap(env.cycle + 3, 40);
  tick(200);
  drain();
  expect_counter(REG_CNT_REJ_INVALID, env.invalid_reserved, "CNT_REJ_INVALID");
  if (env.invalid_reserved == 0) env.error("no strobed lane fell into a valid gap");
  expect_read(REG_IRQ_STATUS, 1 << IRQ_REJECT, "IRQ_STATUS reject bit after invalid blocks",
              1 << IRQ_REJECT);
  finish();
endtask

// Bandwidth mismatch of the method paper, section VI-B, with its equalizer.
// The estimator converges in auto mode first. The plant's own parameters are
// then loaded in manual mode, so that the second SNDR shows the compensation and
// the equalizer without the estimator's residual error.
task automatic test_bandwidth();
  env.budget = 9000;
  env.conv.bandwidth = 1;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 256);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 1));
  tick(3000);
  env.sb.sndr_from = env.cycle;
  tick(1000);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 1));
  tick(40);
  expect_converged(1.0e-6, "bandwidth");
  $display("estimated parameters:");
  expect_sndr(50.0);

  // Plant parameters through the manual bank
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL, 1));
  stage_parameters();
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  tick(200);
  env.sb.sndr_from    = env.cycle;
  env.sb.signal_power = 0.0;
  env.sb.error_power  = 0.0;
  env.sb.sndr_samples = 0;
  tick(1200);

  // 1 dB below the double-precision model of this case, 59.8 dB
  // (Merak-TIADC Convergence Study, section 11)
  $display("plant parameters:");
  expect_sndr(58.8);
  finish();
endtask

// Offset alone, from zero: alpha must rise towards +0.05 (design review R6)
task automatic test_sign_check();
  real a, b, p, last;
  env.budget = 3000;
  env.conv.clear_mismatch();
  foreach (env.conv.alpha[k]) env.conv.alpha[k] = 0.05;
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  for (int i = 0; i < 8; i++) begin
    tick(100);
    read_live(3, a, b, p);
    $display("cycle %0d: alpha[3] %.6f", env.cycle, a);
    if (a < -0.002) env.error($sformatf("alpha moved away from +0.05: %f", a));
  end
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  expect_converged(1.0e-6, "sign_check");
  finish();
endtask

// Calibration path with settling, delay and gain; trims programmed
task automatic test_path_trim();
  bit [31:0] data;
  env.budget = 6000;
  env.path.lead   = 2;
  env.path.tau    = 3.8;
  env.path.settle = 32.0;
  env.path.delay  = 1.5;
  env.path.gain   = 0.93;
  void'($value$plusargs("path_tau=%f", env.path.tau));
  void'($value$plusargs("path_settle=%f", env.path.settle));
  void'($value$plusargs("path_delay=%f", env.path.delay));
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  // The lag takes 14 dB off the tone at the reference frequency, so the DAC
  // runs at full amplitude to keep the phi gradient usable.
  setup_reference(7, 2047);
  apb_write(REG_COMMIT_INTERVAL, 256);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6, 0, 1));
  tick(3000);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 6, 0, 1));
  tick(40);
  expect_converged(1.0e-6, "path_trim");
  expect_counter(REG_CNT_CLAMP, 0, "CNT_CLAMP");
  for (int k = 0; k < LANES; k++) apb_read(REG_BANK_A_BASE + 12'(16 * k + 8), data);
  finish();
endtask

// Commits while the stages hold blocks of the other bank
task automatic test_bank_commit();
  bit [31:0] data;
  env.budget = 5000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL));
  for (int i = 0; i < 6; i++) begin
    stage_parameters(i % 2 == 0 ? 1.0 : 0.5);
    apb_write(REG_CMD, 1 << CMD_COMMIT);
    tick(180);
    expect_read(REG_STATUS, (i % 2 == 0) ? 1 : 0, "active bank", 32'h0000_0003);
    for (int k = 0; k < LANES; k += 5) begin
      bit [11:0] base = ((i % 2 == 0) ? REG_BANK_B_BASE : REG_BANK_A_BASE) + 12'(16 * k);
      real scale = i % 2 == 0 ? 1.0 : 0.5;
      expect_read(base, q22(scale * env.conv.alpha[k]), "bank alpha");
      expect_read(base + 4, q22(scale * env.conv.beta[k]), "bank beta");
      expect_read(base + 8, q22(scale * env.conv.phi[k]), "bank phi");
      expect_read(REG_LIVE_BASE + 12'(16 * k), q22(scale * env.conv.alpha[k]), "live alpha");
    end
  end
  expect_counter(REG_CNT_COMMIT, 6, "CNT_COMMIT");

  // a second request within the hold-off waits and is reported
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  tick(10);
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  apb_read(REG_STATUS, data);
  if (!data[1]) env.error("STATUS.COMMIT_PENDING clear while a commit waits for the hold-off");
  tick(300);
  apb_read(REG_STATUS, data);
  if (data[1]) env.error("commit still pending after the hold-off");
  expect_counter(REG_CNT_COMMIT, 8, "CNT_COMMIT after the waiting commit");
  finish();
endtask

task automatic test_mode_change();
  env.budget = 4000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6));
  tick(300);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 3));
  tick(150);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 0, 0));
  tick(150);
  apb_write(REG_MSIGMA, 11);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 0, 5));
  tick(150);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 7));
  apb_write(REG_MSIGMA, 7);
  tick(150);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 2));
  tick(100);
  apb_write(REG_CTRL, ctrl_word(MODE_OFF, 0, 1, 6));
  tick(150);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6));
  tick(300);
  finish();
endtask

// Lanes reaching the port early, aligned by LANE_DELAY
task automatic test_lane_delay();
  bit [31:0] delays = 0;
  env.budget = 3000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  env.path.lead = 3;
  for (int k = 0; k < LANES; k++) begin
    env.conv.lane_early[k] = (k * 7) % 4;
    delays[2*k+:2] = 2'((k * 7) % 4);
  end
  start();
  apb_write(REG_LANE_DELAY, delays);
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL));
  setup_reference(7);
  stage_parameters();
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  tick(200);
  env.sb.sndr_from = env.cycle;
  tick(800);
  expect_sndr(50.0);
  finish();
endtask

// Unmapped and read-only addresses, byte strobes, W1C and counters under
// traffic
task automatic test_apb_access();
  bit [31:0] data;
  env.budget = 2000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  apb_write(REG_ID, 32'h1234_5678);
  apb_write(REG_LATENCY, 0);
  apb_write(REG_CNT_UPDATE, 0);
  apb_write(REG_LIVE_BASE, 0);
  apb_write(12'h070, 32'hFFFF_FFFF);
  apb_write(12'h600, 32'hFFFF_FFFF);
  apb_write(12'hFFC, 32'hFFFF_FFFF);
  expect_read(12'h070, 0, "unmapped read");
  expect_read(12'h0A8, 0, "unmapped read");
  expect_read(12'h7F0, 0, "unmapped read");
  expect_read(REG_ID, ID_VALUE, "ID after a write");
  expect_read(REG_LATENCY, LAT_TOTAL, "LATENCY after a write");

  // byte strobes on read-write registers
  apb_write(REG_REF_AMP, 32'h0000_0123, 4'h1);
  apb_write(REG_REF_AMP, 32'h0000_0200, 4'h2);
  apb_write(REG_COMMIT_INTERVAL, 32'h00AB_CDEF, 4'h4);
  apb_write(REG_TRIM_PHASE, 32'h89AB_CDEF, 4'hA);
  apb_write(REG_STAGE_BASE + 12'h14, 32'h00FF_FFF0, 4'h3);
  apb_write(REG_LANE_DELAY, 32'h0, 4'h0);
  for (int a = 'h004; a <= 'h06C; a += 4) apb_read(12'(a), data);

  // byte strobes on MSIGMA and CMD, the CMD read and the unmapped +C words
  apb_write(REG_MSIGMA, 32'h0000_0B00, 4'h2);
  apb_write(REG_MSIGMA, 32'hFFFF_FF09, 4'h1);
  expect_read(REG_MSIGMA, 9, "MSIGMA after strobed writes");
  apb_write(REG_MSIGMA, 7);
  apb_write(REG_CMD, 1 << CMD_DISCARD, 4'h2);
  expect_read(REG_CMD, 0, "CMD read");
  apb_read(REG_STAGE_BASE + 12'h1C, data);
  apb_read(REG_LIVE_BASE + 12'h2C, data);
  apb_write(REG_STAGE_BASE + 12'h3C, 32'h1234);

  // counters, W1C and the interrupt
  apb_write(REG_IRQ_ENABLE, 32'h7F);
  tick(300);
  for (int a = 'h080; a <= 'h0A4; a += 4) apb_read(12'(a), data);
  apb_read(REG_IRQ_STATUS, data);
  apb_write(REG_IRQ_STATUS, data, 4'h0);
  expect_read(REG_IRQ_STATUS, data, "IRQ_STATUS after a write without strobes", data);
  apb_write(REG_IRQ_STATUS, data);
  apb_read(REG_STATUS, data);
  apb_write(REG_CMD, 1 << CMD_CNT_CLEAR, 4'hE);
  for (int a = 'h080; a <= 'h0A4; a += 4) apb_read(12'(a), data);
  apb_write(REG_CMD, 1 << CMD_CNT_CLEAR);
  for (int a = 'h080; a <= 'h0A4; a += 4) apb_read(12'(a), data);
  for (int k = 0; k < LANES; k += 7)
    for (int f = 0; f < 4; f++) begin
      apb_read(REG_BANK_A_BASE + 12'(16 * k + 4 * f), data);
      apb_read(REG_BANK_DERIVED + 12'(16 * k + 4 * f), data);
    end
  tick(100);
  finish();
endtask

// Requirement target 1 on a record under one committed bank, measured by
// check.py over 4096 beats. The bank is committed after the estimator has
// settled at the steady-state step, because at MU 1.0 it keeps the jitter of
// single samples. +commit_interval= stays in auto mode and takes the bank from
// the first timer commit, and +steady_mu= (hexadecimal) sets another step.
localparam bit [31:0] TARGET1_STEADY_MU = 32'h0000_2000;
localparam int TARGET1_ACQUIRE = 1200;
localparam int TARGET1_SETTLE = 2200;

// RMS distance of the active bank from the plant
task automatic bank_error(bit bank_b);
  bit [31:0] word[3];
  real plant[3], sum[3] = '{0.0, 0.0, 0.0};
  bit [11:0] base = bank_b ? REG_BANK_B_BASE : REG_BANK_A_BASE;
  for (int k = 0; k < LANES; k++) begin
    env.conv.lane_params(k, 16 * env.cycle, plant[0], plant[1], plant[2]);
    for (int f = 0; f < 3; f++) begin
      apb_read(base + 12'(16 * k + 4 * f), word[f]);
      sum[f] += (from_q22(word[f]) - plant[f]) * (from_q22(word[f]) - plant[f]) / LANES;
    end
  end
  $display("bank %s against the plant, rms: alpha %.3f LSB, beta %.2e, phi %.2e",
           bank_b ? "B" : "A", $sqrt(sum[0]) * 2048.0, $sqrt(sum[1]), $sqrt(sum[2]));
endtask

task automatic test_target1_accuracy();
  bit [31:0] steady_mu = TARGET1_STEADY_MU;
  bit [31:0] status;
  int interval = 0;
  longint commit_at, commits, commits_after;
  void'($value$plusargs("steady_mu=%h", steady_mu));
  void'($value$plusargs("commit_interval=%d", interval));
  env.budget = 12000;
  env.path.lead = 4;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  plant_noise("target 1");
  start();
  setup_reference(7);
  if (interval != 0) apb_write(REG_COMMIT_INTERVAL, interval);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));

  // Acquisition at MU 1.0, then the steady-state step
  wait_cycle(env.reset_end + TARGET1_ACQUIRE);
  apb_write(REG_MU, steady_mu);

  // One bank: the commit of a freeze, or the first timer commit
  if (interval == 0) begin
    wait_cycle(env.reset_end + TARGET1_SETTLE);
    apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
    tick(40);
    apb_write(REG_CMD, 1 << CMD_COMMIT);
    commit_at = env.cycle;
  end else begin
    if (interval < 4096 + 400)
      env.error($sformatf("target 1: COMMIT_INTERVAL %0d is too short for one bank", interval));
    commit_at = env.reset_end + interval - 1;
    wait_cycle(commit_at);
  end
  tick(300);
  apb_read(REG_STATUS, status);
  if (status[1]) env.error("target 1: commit still pending 300 clocks after its request");
  read_counter(REG_CNT_COMMIT, commits);
  $display("target 1: MU %.4f from clock %0d, %0d commits, record from clock %0d, bank of %0d",
           real'(steady_mu) / 65536.0, TARGET1_ACQUIRE, commits, env.cycle - env.reset_end,
           commit_at - env.reset_end);

  env.sb.sndr_from = env.cycle;
  env.rec.note($sformatf("metrics_from %0h", env.cycle));
  env.rec.note("metrics_beats 4096");
  env.rec.note($sformatf("lead %0d", env.path.lead));
  env.rec.note("target 1");
  bank_error(status[0]);
  wait_cycle(env.sb.sndr_from + 4096 + 20);
  read_counter(REG_CNT_COMMIT, commits_after);
  if (commits_after != commits)
    env.error($sformatf("target 1: %0d commits during the record", commits_after - commits));
  $display("SV SNDR over the measured blocks: %.2f dB", env.sb.sndr_db());
  finish();
endtask

// Requirement target 2: 32 fixed seeds, live state after 20,000 samples
task automatic test_target2_convergence();
  real ma, mb, mp, sum_a, sum_b, sum_p;
  longint start_at;
  int seeds = 32;
  tb_rng draw;
  void'($value$plusargs("seeds=%d", seeds));
  env.budget = longint'(seeds) * 1500 + 2000;
  sum_a = 0.0;
  sum_b = 0.0;
  sum_p = 0.0;
  for (int s = 1; s <= seeds; s++) begin
    draw = new(longint'(s));
    env.conv.clear_input();
    env.conv.random_mismatch(draw, 0.1);
    env.conv.noise(draw, 0.15, 24, 0.8);
    if (s > 1) begin
      env.assert_reset(4);
      tick(4);
    end
    wait_cycle(env.reset_end);
    apb_write(REG_ZETA, 32'h432);
    apb_write(REG_MU, 32'h1_0000);
    setup_reference(7);
    // Sample periods count from cycle 0 after reset. The freeze lands so that
    // the state after sample 20,000 is what is read.
    start_at = env.reset_end;
    env.apb.post(1, REG_CTRL, ctrl_word(MODE_FREEZE), 4'hF, start_at + 20000 / 16 - 2);
    wait_cycle(start_at + 20000 / 16 + 40);
    live_error(ma, mb, mp);
    $display("seed %0d: mean-square error alpha %.3e beta %.3e phi %.3e", s, ma, mb, mp);
    sum_a += ma / seeds;
    sum_b += mb / seeds;
    sum_p += mp / seeds;
  end
  $display("target 2: mean over %0d seeds: alpha %.3e beta %.3e phi %.3e (limit 1e-6)", seeds,
           sum_a, sum_b, sum_p);
  env.rec.note($sformatf("target2 %.6e %.6e %.6e", sum_a, sum_b, sum_p));
  if (sum_a >= 1.0e-6 || sum_b >= 1.0e-6 || sum_p >= 1.0e-6)
    env.miss_target("target 2 missed: mean-square parameter error not below 1e-6");
  finish();
endtask

// Requirement target 4: LATENCY and the measured latency in every mode
task automatic test_target4_latency();
  int count = 0;
  env.budget = 9000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  for (int mode = 0; mode < 4; mode++)
    for (int model = 0; model < 2; model++)
      for (int agsi = 0; agsi < 2; agsi++)
        for (int iter = 0; iter <= 6; iter++) begin
          apb_write(REG_CTRL, ctrl_word(mode, model, agsi, iter));
          if (count % 8 == 0) expect_read(REG_LATENCY, LAT_TOTAL, "LATENCY");
          tick(12);
          count++;
        end
  drain();
  expect_read(REG_LATENCY, LAT_TOTAL, "LATENCY");
  $display("target 4: %0d beats at the fixed latency %0d over %0d mode settings",
           env.sb.latency_checked, LAT_TOTAL, count);
  finish();
endtask

`include "tb_tests_estimator.svh"
`include "tb_tests_guard.svh"
`include "tb_tests_branches.svh"
`include "tb_tests_soak.svh"
`include "tb_tests_regs.svh"
`include "tb_tests_lead.svh"
