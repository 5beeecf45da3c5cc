// =============================================================================
// tb_tests_guard.svh : guard, watchdog and robustness tests
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Settings recommended for the robustness case (Estimator specification,
// section 7.10); a shorter watchdog window keeps the directed tests short.
// +outlier_mult= and +outlier_floor= (hexadecimal) replace the two residual
// test settings for comparison runs.
task automatic guard_settings(int window = 32'h400);
  bit [31:0] mult = 32'h0000_0060;
  bit [31:0] floor = 32'h0000_0C00;
  void'($value$plusargs("outlier_mult=%h", mult));
  void'($value$plusargs("outlier_floor=%h", floor));
  apb_write(REG_GUARD_CTRL, 32'h0000_0002);
  apb_write(REG_OUTLIER_MULT, mult);
  apb_write(REG_OUTLIER_FLOOR, floor);
  apb_write(REG_OUTLIER_CEIL, 32'h0010_0000);
  apb_write(REG_ACQ_EXIT, 32'h0000_0800);
  apb_write(REG_OOB_THRESH, 32'h0000_4E20);
  apb_write(REG_WDOG_MULT, 32'h0000_0040);
  apb_write(REG_WDOG_WINDOW, window);
  apb_write(REG_REJECT_RESTART, 32'h0000_0008);
endtask

// Thermal noise of the noisy plant (Verification Plan, section 1.1) on every
// sample from cycle 0, with its own generator seeded by +seed=; +noise_lsb=
// sets another level. The ideal converter's loss at this level is measured on
// the test input and must stay within 1 dB.
localparam real THERMAL_NOISE_LSB = 0.14;

task automatic plant_noise(string what);
  longint unsigned seed = 1;
  real level = THERMAL_NOISE_LSB;
  real clean_db, noisy_db, drawn;
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("noise_lsb=%f", level));
  env.conv.thermal_noise(level / 2048.0, seed + 2000);
  env.conv.ideal_sndr(65536, level / 2048.0, seed + 3000, clean_db, noisy_db, drawn);
  env.rec.note($sformatf("noise_lsb %.4f", level));
  $display("%s: thermal noise %.3f LSB rms, seed %0d, drawn %.4f LSB rms", what, level, seed,
           drawn * 2048.0);
  $display("%s: ideal converter SNDR %.2f dB noiseless, %.2f dB noisy, loss %.2f dB (limit 1 dB)",
           what, clean_db, noisy_db, clean_db - noisy_db);
  if (clean_db - noisy_db > 1.0)
    env.error($sformatf("%s: thermal noise costs the ideal converter %.2f dB", what,
                        clean_db - noisy_db));
  if (magnitude(drawn * 2048.0 - level) > 0.05 * level)
    env.error($sformatf("%s: noise drawn at %.4f LSB rms, set to %.4f", what, drawn * 2048.0,
                        level));
endtask

task automatic read_counter(bit [11:0] addr, output longint value);
  bit [31:0] data;
  apb_read(addr, data);
  value = longint'(data);
endtask

task automatic read_state(output real state[48]);
  for (int k = 0; k < LANES; k++) read_live(k, state[3*k], state[3*k+1], state[3*k+2]);
endtask

// Raw snapshot of the active bank
task automatic read_active_bank(output real state[48]);
  bit [31:0] status, word;
  bit [11:0] base;
  apb_read(REG_STATUS, status);
  base = status[0] ? REG_BANK_B_BASE : REG_BANK_A_BASE;
  for (int k = 0; k < LANES; k++)
    for (int f = 0; f < 3; f++) begin
      apb_read(base + 12'(16 * k + 4 * f), word);
      state[3*k+f] = from_q22(word);
    end
endtask

function automatic real largest_move(real now[48], real reference[48]);
  real worst = 0.0;
  foreach (now[i])
  if (magnitude(now[i] - reference[i]) > worst) worst = magnitude(now[i] - reference[i]);
  return worst;
endfunction

task automatic expect_acquisition(bit expected, string what);
  bit [31:0] status;
  apb_read(REG_STATUS, status);
  if (status[3] != expected)
    env.error($sformatf("%s: STATUS.ACQUISITION %0d, expected %0d", what, status[3], expected));
endtask

// Polls a counter until it reaches `count`; returns the cycle of the read
task automatic wait_counter(bit [11:0] addr, longint count, longint limit, string what,
                            output longint seen_at);
  longint value = 0;
  seen_at = -1;
  while (env.cycle < limit) begin
    read_counter(addr, value);
    if (value >= count) begin
      seen_at = env.cycle;
      return;
    end
  end
  env.error($sformatf("%s: counter %03h still %0d by cycle %0d", what, addr, value, limit));
endtask

// The relative outlier test and the restart are off, so a residual that grows
// under the largest legal step size rises until the watchdog finds it. With
// the settings of section 7.10 the outlier test rejects the growing errors
// instead, and the restart holds the guard in acquisition.
task automatic rollback_settings();
  guard_settings(256);
  apb_write(REG_OUTLIER_MULT, 0);
  apb_write(REG_REJECT_RESTART, 0);
endtask

// Converged plant with the guard on, then a divergence through the largest
// legal step size; returns the state read back right after the rollback.
// At MU 2 - 2^-16 an NLMS update turns the error along g into its negative
// plus twice the sample's own error, so the parameter error takes a random
// walk (noise gain mu/(2-mu)) and the residual passes four times the floor
// within one or two windows. At MU 1.75 the gain is 7 and the residual
// settles, so the watchdog finds nothing.
task automatic rollback_case(string what, bit freeze_after, output real converged[48],
                             output real restored[48], output real good[48]);
  longint seen_at, freeze;
  bit [31:0] status;
  int mu_div = 32'h1_FFFF;
  void'($value$plusargs("mu_div=%h", mu_div));
  rollback_settings();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6, 0, 1));
  tick(2000);
  expect_acquisition(0, what);

  // The last timer commit; two clean windows later its snapshot is the last
  // good copy
  apb_write(REG_COMMIT_INTERVAL, 32'h000F_FFFF);
  tick(900);
  apb_read(REG_STATUS, status);
  if (!status[6]) env.error($sformatf("%s: no valid last good copy", what));
  read_active_bank(good);
  read_state(converged);
  $display("%s: state before the divergence within %.3e of the active bank", what, largest_move(
           converged, good));

  // Divergence, then a freeze within the cancel span of the rollback so that
  // the state read back is the loaded one
  apb_write(REG_MU, mu_div);
  wait_counter(REG_CNT_FREEZE, 1, env.cycle + 4000, what, seen_at);
  if (freeze_after) apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 6, 0, 1));
  else apb_write(REG_MU, 32'h1_0000);
  env.rec.note($sformatf("rollback seen %0h", seen_at));
  if (freeze_after) read_state(restored);
  read_counter(REG_CNT_FREEZE, freeze);
  apb_read(REG_STATUS, status);
  $display("%s: rollback seen in cycle %0d, %0d rollbacks, backoff %0d", what, seen_at, freeze,
           status[9:7]);
  if (status[9:7] == 0) env.error($sformatf("%s: no step backoff after the divergence", what));
  else env.cover_hit("guard step backoff after a divergence");
  expect_read(REG_IRQ_STATUS, 1 << IRQ_ROLLBACK, $sformatf("%s: IRQ_STATUS.ROLLBACK", what),
              1 << IRQ_ROLLBACK);
endtask

// -----------------------------------------------------------------------------
// Requirement target 3: outliers, clipping bursts and an out-of-band tone
// -----------------------------------------------------------------------------
// The parameter moves, the outlier accounting and the flags on the beats are
// measured by check.py against the model's record of every update.
// +steady_mu= (hexadecimal) writes the steady-state step of target 1 at its
// clock after acquisition, ahead of the events.
task automatic test_target3_robustness();
  longint burst_at[2], tone_at, rejected_start, rejected_end, count, settled_at;
  bit [31:0] status;
  bit [31:0] steady_mu = 0;
  void'($value$plusargs("steady_mu=%h", steady_mu));
  env.budget = 9000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  plant_noise("target 3");
  start();
  guard_settings();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  settled_at = env.cycle + 2500;
  if (steady_mu != 0) begin
    wait_cycle(env.reset_end + TARGET1_ACQUIRE);
    apb_write(REG_MU, steady_mu);
    $display("target 3: MU %.4f from clock %0d", real'(steady_mu) / 65536.0, TARGET1_ACQUIRE);
  end
  tick(int'(settled_at - env.cycle));
  expect_acquisition(0, "target 3 after convergence");

  env.rec.note($sformatf("reference_state %0h", env.cycle));
  env.sb.sndr_from = env.cycle;
  env.rec.note($sformatf("metrics_from %0h", env.cycle));
  env.rec.note("metrics_beats 4096");
  env.rec.note($sformatf("lead %0d", env.path.lead));
  env.rec.note("target 3");

  // Replacements over the measurement window only, so that every one has its
  // beat and its residual test inside the run
  env.outlier_from = 16 * env.cycle;
  env.outlier_to   = 16 * (env.cycle + 4096);
  env.outlier_rate = 0.01;
  env.rec.note($sformatf("replacement %0h %0h %.4f", env.outlier_from, env.outlier_to,
                         env.outlier_rate));
  burst_at[0] = 16 * (env.cycle + 400);
  burst_at[1] = 16 * (env.cycle + 2800);
  tone_at = 16 * (env.cycle + 1400);
  foreach (burst_at[i]) begin
    env.conv.add_burst(burst_at[i], 1000, 3.0);
    env.rec.note($sformatf("event burst %0h %0h", burst_at[i], burst_at[i] + 1000));
  end
  env.conv.add_tone(0.1, 0.85 * PI, 0.0, tone_at, tone_at + 5000);
  env.rec.note($sformatf("event tone %0h %0h", tone_at, tone_at + 5000));

  // Over-range rejections of each burst
  foreach (burst_at[i]) begin
    wait_cycle(burst_at[i] / 16 - 10);
    read_counter(REG_CNT_REJ_OVR, rejected_start);
    wait_cycle(burst_at[i] / 16 + 90);
    read_counter(REG_CNT_REJ_OVR, rejected_end);
    $display("target 3: burst %0d raised %0d over-range rejections", i,
             rejected_end - rejected_start);
    if (rejected_end == rejected_start)
      env.error($sformatf("target 3: burst %0d raised no over-range rejection", i));
  end

  wait_cycle(env.sb.sndr_from + 4096 + 8);
  read_counter(REG_CNT_OOB, count);
  if (count == 0) env.error("target 3: the out-of-band tone raised no out-of-band event");
  read_counter(REG_CNT_REJ_OUTLIER, count);
  $display("target 3: %0d of %0d reserved samples replaced, %0d rejected as outliers",
           env.outliers, env.outlier_draws, count);
  env.rec.note($sformatf("replaced %0d %0d", env.outliers, env.outlier_draws));
  if (env.outliers == 0) env.error("target 3: no reserved sample was replaced");
  read_counter(REG_CNT_FREEZE, count);
  if (count != 0) env.error($sformatf("target 3: %0d watchdog rollbacks", count));
  expect_acquisition(0, "target 3 at the end");
  finish();
endtask

// -----------------------------------------------------------------------------
// Design review R3: start-up and a model change with target-3 settings
// -----------------------------------------------------------------------------
task automatic test_guard_startup();
  bit [31:0] status;
  env.budget = 7500;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  guard_settings();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 256);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2800);
  expect_acquisition(0, "start-up");
  expect_converged(1.0e-6, "start-up with the guard on");
  env.cover_hit("guard acquisition exit after reset");

  // Timing to bandwidth model: the plant and CTRL.MODEL change together
  apb_write(REG_IRQ_STATUS, 32'hFF);
  env.conv.bandwidth = 1;
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 1));
  tick(4);
  expect_acquisition(1, "model change");
  apb_read(REG_STATUS, status);
  if (status[6]) env.error("model change: the last good copy is still valid");
  expect_read(REG_IRQ_STATUS, 1 << IRQ_ACQUIRE, "IRQ_STATUS.ACQUIRE after the model change",
              1 << IRQ_ACQUIRE);
  env.cover_hit("guard acquisition entry on a model change");
  tick(3200);
  expect_acquisition(0, "after the model change");
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 1));
  tick(40);
  expect_converged(1.0e-6, "bandwidth model after the change");
  expect_counter(REG_CNT_FREEZE, 0, "CNT_FREEZE");
  finish();
endtask

// -----------------------------------------------------------------------------
// Design review R10: large offsets at start-up are out of band, and the
// estimator still converges
// -----------------------------------------------------------------------------
// Offsets of 0.1 at k/16 of the sample rate, with k from +offset_step=
// (7 by default, an image at 0.875 pi, and 8 for a pattern alternating at pi)
task automatic test_guard_oob_startup();
  longint seen_at, count;
  bit [31:0] status;
  int step = 7;
  void'($value$plusargs("offset_step=%d", step));
  env.budget = 4500;
  env.conv.paper_vectors();
  // With the reserved samples rebuilt, a pattern at pi leaves almost no
  // power after the monitor's high-pass filter, so only the fold measure
  // can flag it.
  foreach (env.conv.alpha[k])
  env.conv.alpha[k] += 0.1 * $cos(2.0 * PI * real'(step) * real'(k) / 16.0);
  $display("start-up: offsets of 0.1 at %0d/16 of the sample rate", step);
  // A lower input keeps the converter out of clipping with the larger offsets
  env.conv.multitone(0.7);
  start();
  guard_settings();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  wait_counter(REG_CNT_OOB, 1, 600, "start-up out-of-band flag", seen_at);
  $display("start-up: out-of-band flag raised by cycle %0d", seen_at);
  env.cover_hit("guard out-of-band flag at start-up");
  tick(3000);
  apb_read(REG_STATUS, status);
  if (status[10]) env.error("out-of-band flag still set after convergence");
  expect_acquisition(0, "large offsets");
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  expect_converged(1.0e-6, "large offsets with the out-of-band flag");
  finish();
endtask

// -----------------------------------------------------------------------------
// Design review R2: rollback with updates in flight loads the last good bank
// -----------------------------------------------------------------------------
task automatic test_guard_rollback();
  real converged[48], restored[48], good[48];
  env.budget = 9000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  rollback_case("rollback", 1, converged, restored, good);
  $display("rollback: state after the rollback differs from the last good bank by %.3e",
           largest_move(restored, good));
  foreach (restored[i])
    if (q22(restored[i]) != q22(good[i])) begin
      env.error($sformatf(
                "rollback: parameter %0d reads %f, last good bank %f", i, restored[i], good[i]));
      break;
    end
  env.cover_hit("guard rollback with updates in flight");
  finish();
endtask

// -----------------------------------------------------------------------------
// Design review R15: rollback with a common trim error restores the raw state
// -----------------------------------------------------------------------------
task automatic test_guard_rollback_trim();
  real converged[48], restored[48], mean_beta, mean_phi;
  env.budget = 9000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  // The trims are set for an ideal path, the path has 3 % more gain and
  // 0.02 samples more delay
  env.path.gain  = 1.0;
  env.path.delay = 0.0;
  rollback_case_trimmed(converged, restored);
  mean_beta = 0.0;
  mean_phi  = 0.0;
  for (int k = 0; k < LANES; k++) begin
    mean_beta += (converged[3*k+1] - env.conv.beta[k]) / LANES;
    mean_phi += (converged[3*k+2] - env.conv.phi[k]) / LANES;
  end
  $display("rollback with trim error: common beta %.4f, common phi %.4f, move %.3e (limit 1e-3)",
           mean_beta, mean_phi, largest_move(restored, converged));
  if (mean_beta < 0.02 || mean_phi < 0.01)
    env.error("rollback with trim error: the common trim error does not show in the state");
  if (largest_move(restored, converged) > 1.0e-3)
    env.error("rollback with trim error: a parameter is more than 1e-3 from its converged value");
  finish();
endtask

task automatic rollback_case_trimmed(output real converged[48], output real restored[48]);
  longint seen_at;
  bit [31:0] status;
  int mu_div = 32'h1_FFFF;
  void'($value$plusargs("mu_div=%h", mu_div));
  rollback_settings();
  setup_reference(7);
  env.path.gain  = 1.03;
  env.path.delay = 0.02;
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6, 0, 1));
  tick(2600);
  expect_acquisition(0, "rollback with trim error");
  read_state(converged);
  apb_read(REG_STATUS, status);
  if (!status[6]) env.error("rollback with trim error: no valid last good copy");
  apb_write(REG_MU, mu_div);
  wait_counter(REG_CNT_FREEZE, 1, env.cycle + 4000, "rollback with trim error", seen_at);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 6, 0, 1));
  env.rec.note($sformatf("rollback seen %0h", seen_at));
  read_state(restored);
  env.cover_hit("guard rollback with a common trim error");
endtask

// -----------------------------------------------------------------------------
// Divergence: rollback, step backoff and recovery
// -----------------------------------------------------------------------------
task automatic test_guard_divergence();
  real converged[48], restored[48], good[48];
  longint freeze;
  bit [31:0] status;
  env.budget = 9000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  rollback_case("divergence", 0, converged, restored, good);

  // The step size is restored at the rollback; the backoff unwinds one step
  // a clean window
  tick(1500);
  apb_read(REG_STATUS, status);
  if (status[9:7] != 0) env.error($sformatf("divergence: backoff still %0d", status[9:7]));
  else env.cover_hit("guard step backoff recovered");
  read_counter(REG_CNT_FREEZE, freeze);
  if (freeze != 1) env.error($sformatf("divergence: %0d rollbacks, expected 1", freeze));
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 6, 0, 1));
  tick(40);
  expect_converged(1.0e-6, "after the divergence");
  finish();
endtask

// -----------------------------------------------------------------------------
// Slow drift never trips the watchdog, and clean samples pass the residual
// test. A code that steps by one LSB under drift gives |e| of about one LSB.
// -----------------------------------------------------------------------------
task automatic test_guard_drift();
  longint count, rejected_start, rejected_end, updates_start, updates_end, tested;
  env.budget = 9000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  foreach (env.conv.alpha_drift[k]) begin
    env.conv.alpha_drift[k] = (k % 2 == 0 ? 1.0 : -1.0) * 4.0e-8;
    env.conv.beta_drift[k]  = 3.0e-8;
    env.conv.phi_drift[k]   = (k % 3 == 0 ? -1.0 : 1.0) * 2.0e-8;
  end
  if ($test$plusargs("noise_lsb")) plant_noise("drift");
  start();
  guard_settings(256);
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2000);
  expect_acquisition(0, "drift");
  apb_write(REG_IRQ_STATUS, 32'hFF);
  read_counter(REG_CNT_REJ_OUTLIER, rejected_start);
  read_counter(REG_CNT_UPDATE, updates_start);
  tick(5500);
  read_counter(REG_CNT_REJ_OUTLIER, rejected_end);
  read_counter(REG_CNT_UPDATE, updates_end);
  tested = rejected_end - rejected_start + updates_end - updates_start;
  $display("drift: %0d of %0d tested reserved samples rejected as outliers (limit 1%%)",
           rejected_end - rejected_start, tested);
  if (tested == 0) env.error("drift: no reserved sample tested");
  else if (100 * (rejected_end - rejected_start) > tested)
    env.error($sformatf("drift: %0d of %0d clean reserved samples rejected as outliers",
                        rejected_end - rejected_start, tested));
  read_counter(REG_CNT_FREEZE, count);
  if (count != 0) env.error($sformatf("drift: %0d watchdog rollbacks", count));
  else env.cover_hit("guard clean windows under drift");
  expect_read(REG_IRQ_STATUS, 0, "drift: IRQ_STATUS rollback and acquisition",
              (1 << IRQ_ROLLBACK) | (1 << IRQ_ACQUIRE));
  expect_acquisition(0, "drift at the end");
  expect_converged(1.0e-6, "drift, tracked");
  finish();
endtask

// -----------------------------------------------------------------------------
// Design review R16: an offset step after a valid gap restarts acquisition
// -----------------------------------------------------------------------------
task automatic test_guard_reacquire();
  longint gap_at, seen_at, count;
  env.budget = 7000;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  guard_settings();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2500);
  expect_acquisition(0, "re-acquisition, before the step");
  apb_write(REG_IRQ_STATUS, 32'hFF);

  // Valid low for 40 clocks, and every offset 5e-3 higher after it
  gap_at = env.cycle + 4;
  env.add_gap(gap_at, 40);
  wait_cycle(gap_at + 20);
  foreach (env.conv.alpha[k]) env.conv.alpha[k] += 5.0e-3;
  wait_counter(REG_CNT_REJ_OUTLIER, 8, env.cycle + 400, "offset step outliers", seen_at);
  tick(200);
  expect_read(REG_IRQ_STATUS, 1 << IRQ_ACQUIRE, "IRQ_STATUS.ACQUIRE after the offset step",
              1 << IRQ_ACQUIRE);
  env.cover_hit("guard acquisition restart on consecutive outliers");
  tick(3000);
  expect_acquisition(0, "re-acquisition, after the step");
  read_counter(REG_CNT_REJ_OUTLIER, count);
  $display("re-acquisition: %0d outliers rejected", count);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  expect_converged(1.0e-6, "re-acquisition");
  finish();
endtask

// -----------------------------------------------------------------------------
// Out-of-band tones whose aliases on the reserved lattice all lie in band
// -----------------------------------------------------------------------------
localparam int OOB_QUIET_CYCLES = 100;
localparam int OOB_TONE_CYCLES = 700;
localparam int OOB_RUN_IN = 32;
// The tone's last blocks rebuild reserved samples from the silence after it
localparam int OOB_TAIL = 20;

// Zero bank from reset, frozen, no amplitude trim, out-of-band interrupt on
task automatic oob_band_settings(bit agsi);
  apb_write(REG_MSIGMA, 7);
  apb_write(REG_TRIM_AMP, 0);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, agsi, 6));
  apb_write(REG_OOB_THRESH, 32'h0000_4E20);
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_OOB);
endtask

// Every lane carries round(amp*2048*cos(w*n + 0.3)) over the tone span.
// +turns= gives w in units of pi, +amp= the amplitude and +agsi= the form.
task automatic test_guard_oob_band();
  real turns = 0.95;
  real amp = 0.3;
  int agsi = 1;
  longint tone_at, seen, flagged, count, missed;
  bit [31:0] status, power, irq_status;
  string missing[$];
  string clear = "";
  void'($value$plusargs("turns=%f", turns));
  void'($value$plusargs("amp=%f", amp));
  void'($value$plusargs("agsi=%d", agsi));
  env.budget = 1500;
  start();
  oob_band_settings(agsi[0]);
  tone_at = env.reset_end + OOB_QUIET_CYCLES;
  env.conv.add_tone(amp, turns * PI, 0.3, 16 * tone_at, 16 * (tone_at + OOB_TONE_CYCLES));
  $display("out of band: tone of %.2f at %.3f pi from cycle %0d, %s", amp, turns, tone_at,
           agsi ? "aGSI" : "GSI");

  // Beats of the tone's blocks after the run-in
  wait_cycle(tone_at + OOB_RUN_IN + LAT_TOTAL);
  seen = env.beats_seen;
  flagged = env.beats_oob;
  wait_cycle(tone_at + OOB_TONE_CYCLES / 2);
  apb_read(REG_OOB_POWER, power);
  apb_read(REG_STATUS, status);
  $display("out of band: OOB_POWER %0d against OOB_THRESH 20000, STATUS.OOB %0d", power,
           status[10]);
  if (!status[10]) missing.push_back("STATUS bit 10");
  else if (power <= 32'h0000_4E20) env.cover_hit("guard out-of-band flag by the fold measure");
  wait_cycle(tone_at + OOB_TONE_CYCLES + LAT_TOTAL);
  seen = env.beats_seen - seen;
  flagged = env.beats_oob - flagged;
  $display("out of band: %0d of %0d beats after the run-in flagged", flagged, seen);
  if (seen != OOB_TONE_CYCLES - OOB_RUN_IN)
    env.error($sformatf("out of band: %0d beats of the tone, expected %0d", seen,
                        OOB_TONE_CYCLES - OOB_RUN_IN));

  read_counter(REG_CNT_OOB, count);
  if (count == 0) missing.push_back("CNT_OOB");
  apb_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_OOB]) missing.push_back("IRQ_STATUS bit 4");
  if (!irq) missing.push_back("irq");

  // An unflagged tone misses a figure of the requirements, so that check.py
  // can still prove the run equal to the model. The figure counts the tone
  // beats without TUSER bit 35 and each indication left clear.
  missed = seen - flagged + missing.size();
  foreach (missing[i]) clear = {clear, " ", missing[i]};
  env.rec.note($sformatf("oob_missed %0d", missed));
  if (missed != 0)
    env.miss_target($sformatf("out of band: %0d of %0d tone beats without TUSER bit 35, clear:%s",
                              seen - flagged, seen, missing.size() == 0 ? " none" : clear));
  finish();
endtask

// In-band input under the same settings: an onset from silence may flag,
// but nothing after the run-in. +input=multitone gives the ten tones of
// target 1 at a peak of 0.95, otherwise a tone of 0.3 at +turns= pi.
task automatic test_guard_oob_inband();
  real turns = 0.3;
  string input_name = "tone";
  longint tone_at, seen, flagged, count_before, count_after;
  bit [31:0] status;
  void'($value$plusargs("turns=%f", turns));
  void'($value$plusargs("input=%s", input_name));
  env.budget = 1500;
  start();
  oob_band_settings(1);
  tone_at = env.reset_end + OOB_QUIET_CYCLES;
  if (input_name == "multitone")
    for (int i = 1; i <= 10; i++)
    env.conv.add_tone(0.095, 2.0 * i * PI / 25.0, 0.0, 16 * tone_at,
                      16 * (tone_at + OOB_TONE_CYCLES));
  else env.conv.add_tone(0.3, turns * PI, 0.3, 16 * tone_at, 16 * (tone_at + OOB_TONE_CYCLES));
  $display("in band: %s from cycle %0d", input_name, tone_at);

  wait_cycle(tone_at + OOB_RUN_IN + LAT_TOTAL);
  seen = env.beats_seen;
  flagged = env.beats_oob;
  apb_write(REG_IRQ_STATUS, 1 << IRQ_OOB);
  read_counter(REG_CNT_OOB, count_before);
  wait_cycle(tone_at + OOB_TONE_CYCLES - OOB_TAIL);
  read_counter(REG_CNT_OOB, count_after);
  apb_read(REG_STATUS, status);
  seen = env.beats_seen - seen;
  flagged = env.beats_oob - flagged;
  $display("in band: %0d of %0d beats after the run-in flagged, %0d out-of-band events",
           flagged, seen, count_after - count_before);
  if (seen == 0) env.error("in band: no beat after the run-in");
  if (flagged != 0) env.error($sformatf("in band: %0d beats with TUSER bit 35", flagged));
  if (count_after != count_before)
    env.error($sformatf("in band: CNT_OOB rose from %0d to %0d", count_before, count_after));
  if (status[10]) env.error("in band: STATUS bit 10 set");
  expect_read(REG_IRQ_STATUS, 0, "in band: IRQ_STATUS.OOB", 1 << IRQ_OOB);
  if (irq) env.error("in band: irq high");
  finish();
endtask

// -----------------------------------------------------------------------------
// Watchdog cycles at the ports of mk_guard
// -----------------------------------------------------------------------------
// A command write with its access phase in cycle a flips the bank in a + 63
// (Parameter Bank specification, sections 2.2 and 4).
localparam int COMMIT_FLIP = 63;
localparam int COMMIT_START = 2;
localparam int COMMIT_SPAN = 61;
// Clocks for the commit that a rollback requests and its hold-off
localparam int ROLLBACK_SETTLE = 420;
// Lanes whose LIVE alpha is read before the first write-back after a load
localparam int LOAD_READS = 10;

task automatic wait_request(tb_apb_request req);
  while (!req.done) @(posedge clk);
endtask

task automatic expect_probe_clean(string what);
  if (gp_errors != 0)
    env.error($sformatf("%s: %0d differences between the watchdog ports and section 7.6", what,
                        gp_errors));
endtask

// Last flip at or before a block cycle, -1 for none
function automatic int flip_before(longint at);
  for (int i = gp_flip.size() - 1; i >= 0; i--) if (gp_flip[i] <= at) return i;
  return -1;
endfunction

// LIVE alpha of the first lanes right after the load of gp_load[index]
// against the bank snapshot that the probe saw in the capture cycle
task automatic expect_loaded_copy(int index, string what);
  bit [31:0] word;
  longint capture = gp_load_capture[index];
  if (!gp_capture_alpha.exists(capture)) begin
    env.error($sformatf("%s: no capture recorded for the load in cycle %0d", what,
                        gp_load[index]));
    return;
  end
  for (int k = 0; k < LOAD_READS; k++) begin
    apb_read(REG_LIVE_BASE + 12'(16 * k), word);
    if (env.model_cycle() > gp_load[index] + 28)
      env.error($sformatf("%s: LIVE read in cycle %0d, after the first write-back", what,
                          env.model_cycle()));
    if (word[23:0] != gp_capture_alpha[capture][24*k+:24]) begin
      env.error($sformatf("%s: LIVE alpha %0d reads %h after the load in cycle %0d, snapshot of cycle %0d holds %h",
                          what, k, word[23:0], gp_load[index], capture,
                          gp_capture_alpha[capture][24*k+:24]));
      break;
    end
  end
endtask

// Converged plant with thermal noise, so that R stays above the level of 64,
// the guard on and timer commits stopped
task automatic watchdog_start(string what, int window);
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  plant_noise(what);
  start();
  guard_settings(window);
  apb_write(REG_REJECT_RESTART, 0);
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2400);
  expect_acquisition(0, what);
  apb_write(REG_COMMIT_INTERVAL, 32'h000F_FFFF);
  tick(300);
  if (gp_first) env.error($sformatf("%s: watchdog not armed", what));
endtask

// WDOG_WINDOW 1: every armed cycle decides and moves the floor. A WDOG_MULT
// of 1 for the cycles E and L gives one divergence, placed 1 to 3 cycles
// after a commit flip in each direction, so that the copy loaded is the one
// captured in the cycle before the flip, in the flip cycle or in the cycle
// after it. The lowered windows and the WDOG_MULT pulses each act first in
// a decision cycle.
task automatic test_guard_wdog_window1();
  tb_apb_request req, pulse[2];
  longint flip_at, target, adjust, loads, capture;
  int index, offset;
  bit hit[2][3];
  string what = "window 1";
  env.budget = 9500;
  watchdog_start(what, 32'h400);

  // Window lowered below the running count, then every armed cycle decides
  while (gp_wcnt < 100) tick();
  apb_write(REG_WDOG_WINDOW, 1);
  tick(20);

  adjust = 0;
  for (int round = 0; round < 3; round++) begin
    for (int k = 1; k <= 3; k++) begin
      if (round == 0 && k > 1) break;
      req = env.apb.post(1, REG_CMD, 1 << CMD_COMMIT, 4'hF, env.cycle);
      wait_request(req);
      flip_at = req.access_cycle + COMMIT_FLIP;
      target = flip_at + k + adjust;
      loads = gp_load.size();
      pulse[0] = env.apb.post(1, REG_WDOG_MULT, 1, 4'hF, target - 2);
      pulse[1] = env.apb.post(1, REG_WDOG_MULT, 32'h40, 4'hF, target - 2);
      wait_request(pulse[1]);
      tick();
      if (gp_load.size() != loads + 1) begin
        env.error($sformatf("%s: %0d rollback loads for the pulse aimed at cycle %0d", what,
                            gp_load.size() - loads, target - env.reset_end));
        tick(ROLLBACK_SETTLE);
        continue;
      end
      expect_loaded_copy(loads, what);

      // The first pulse calibrates the cycle of the WDOG_MULT write
      if (round == 0) adjust = target - env.reset_end - (gp_load[loads] - 1);
      capture = gp_load_capture[loads];
      index = flip_before(capture + 1);
      offset = index < 0 ? 99 : int'(capture - gp_flip[index]);
      $display("%s: divergence in cycle %0d, copy of cycle %0d loaded, %0d after the flip to bank %0d",
               what, gp_load[loads] - 1, capture, offset, index < 0 ? -1 : gp_flip_bank[index]);
      if (round > 0 && offset >= -1 && offset <= 1) hit[gp_flip_bank[index]][offset+1] = 1;
      tick(ROLLBACK_SETTLE);
    end

    // One more flip, so that the next round flips the other way
    if (round == 1) begin
      apb_write(REG_CMD, 1 << CMD_COMMIT);
      tick(ROLLBACK_SETTLE);
    end
  end

  // A longer window, then one lowered below its count with WDOG_MULT 1 set
  // ahead, which diverges in the first cycle of the new window
  apb_write(REG_WDOG_WINDOW, 32'h400);
  while (gp_wcnt < 300) tick();
  apb_write(REG_WDOG_MULT, 1);
  loads = gp_load.size();
  apb_write(REG_WDOG_WINDOW, 32'h80);
  tick(4);
  apb_write(REG_WDOG_MULT, 32'h40);
  tick();
  if (gp_load.size() != loads + 1)
    env.error($sformatf("%s: %0d rollback loads after the window was lowered", what,
                        gp_load.size() - loads));
  tick(ROLLBACK_SETTLE);

  $display("%s: %0d decisions, %0d in consecutive cycles, %0d floor moves at window 1", what,
           gp_decisions, gp_consecutive, gp_window1_floor_moves);
  $display("%s: %0d divergences (%0d at window 1, %0d right after a clean end), %0d loads",
           what, gp_divergences, gp_window1_divergences, gp_diverge_after_clean, gp_load.size());
  $display("%s: %0d decisions in the first cycle of a new WDOG_MULT, %0d of a new WDOG_WINDOW",
           what, gp_mult_at_decision, gp_window_at_decision);
  foreach (hit[bank, slot])
  $display("%s: copy of flip cycle %0d to bank %0d loaded: %0d", what, slot - 1, bank,
           hit[bank][slot]);
  expect_probe_clean(what);
  if (gp_consecutive < 1000 || gp_window1_floor_moves < 100)
    env.error($sformatf("%s: %0d consecutive decisions and %0d floor moves", what,
                        gp_consecutive, gp_window1_floor_moves));
  if (gp_window1_divergences < 7 || gp_diverge_after_clean < 7)
    env.error($sformatf("%s: %0d divergences at window 1, %0d right after a clean end", what,
                        gp_window1_divergences, gp_diverge_after_clean));
  if (gp_mult_at_decision < 14 || gp_window_at_decision < 2)
    env.error($sformatf("%s: %0d WDOG_MULT and %0d WDOG_WINDOW writes first act in a decision",
                        what, gp_mult_at_decision, gp_window_at_decision));
  for (int bank = 0; bank < 2; bank++)
    for (int slot = 1; slot < 3; slot++)
      if (!hit[bank][slot])
        env.error($sformatf("%s: no copy of flip cycle %0d to bank %0d loaded", what, slot - 1,
                            bank));
  env.cover_hit("guard window of one clock with rollbacks");
  finish();
endtask

// A rollback while a commit is pending: one that would start in L, one held
// by the hold-off of the flip before, and one running since before L. The
// natural window end is the decision, with WDOG_MULT 1 written within the
// window, so the bus is free for the command writes around it.
task automatic test_guard_wdog_commit_pending();
  localparam int WINDOW = 200;
  tb_apb_request req;
  longint decision, target, start_at, loads, flips, load_at;
  int index;
  bit seen[3];
  string what = "commit pending";
  string names[3] = '{"start in L", "hold-off", "commit running"};
  env.budget = 8000;
  watchdog_start(what, WINDOW);
  for (int scenario = 0; scenario < 3; scenario++) begin
    decision = gp_decisions;
    while (gp_decisions == decision) tick();
    target = gp_decided_at + WINDOW + env.reset_end;
    apb_write(REG_WDOG_MULT, 1);
    loads = gp_load.size();
    flips = gp_flip.size();
    case (scenario)
      0: begin
        req = env.apb.post(1, REG_CMD, 1 << CMD_COMMIT, 4'hF, target - 2);
        wait_request(req);
      end
      1: begin
        req = env.apb.post(1, REG_CMD, 1 << CMD_COMMIT, 4'hF, target - 123);
        wait_request(req);
        req = env.apb.post(1, REG_CMD, 1 << CMD_COMMIT, 4'hF, req.access_cycle + COMMIT_FLIP + 9);
        wait_request(req);
      end
      default: begin
        req = env.apb.post(1, REG_CMD, 1 << CMD_COMMIT, 4'hF, target - 22);
        wait_request(req);
      end
    endcase
    while (env.cycle <= target + 1) tick();
    apb_write(REG_WDOG_MULT, 32'h40);
    tick();
    if (gp_load.size() != loads + 1 || gp_load[gp_load.size()-1] != target - env.reset_end + 1) begin
      env.error($sformatf("%s, %s: no rollback load in cycle %0d", what, names[scenario],
                          target - env.reset_end + 1));
      tick(ROLLBACK_SETTLE);
      continue;
    end
    load_at = gp_load[loads];
    expect_loaded_copy(loads, what);
    tick(ROLLBACK_SETTLE);

    // Flips after the command writes: the next start after L must follow L
    index = flip_before(load_at);
    for (int i = int'(flips); i < gp_flip.size(); i++)
      $display("%s, %s: flip in cycle %0d (start %0d), load in cycle %0d", what, names[scenario],
               gp_flip[i], gp_flip[i] - COMMIT_SPAN, load_at);
    start_at = -1;
    for (int i = int'(flips); i < gp_flip.size(); i++)
      if (gp_flip[i] - COMMIT_SPAN > load_at) begin
        start_at = gp_flip[i] - COMMIT_SPAN;
        index = i;
        break;
      end
    if (start_at < 0) begin
      env.error($sformatf("%s, %s: no commit started after the load", what, names[scenario]));
      continue;
    end
    case (scenario)
      0: begin
        // Held in L by the rollback, started in L+1 with the loaded state
        seen[0] = start_at == load_at + 1;
        if (gp_flip_alpha[index] != gp_capture_alpha[gp_load_capture[loads]])
          env.error($sformatf("%s: bank of the commit started in L+1 differs from the copy loaded",
                              what));
      end
      1: begin
        // Pending behind the hold-off of a flip within 128 clocks before L
        seen[1] = gp_flip.size() > flips && gp_flip[flips] < load_at
                  && gp_flip[flips] + 128 > load_at && start_at == gp_flip[flips] + 128;
      end
      default: begin
        // Started before L, flipped after it, and the requested one followed
        seen[2] = gp_flip.size() > flips + 1 && gp_flip[flips] - COMMIT_SPAN < load_at
                  && gp_flip[flips] > load_at && start_at >= gp_flip[flips] + 128;
      end
    endcase
    $display("%s, %s: load in cycle %0d, next start in cycle %0d, case seen %0d", what,
             names[scenario], load_at, start_at, seen[scenario]);
    if (!seen[scenario])
      env.error($sformatf("%s, %s: the commit and the load did not meet as intended", what,
                          names[scenario]));
  end
  expect_probe_clean(what);
  env.cover_hit("guard rollback with a commit pending");
  finish();
endtask

// -----------------------------------------------------------------------------
// OOB_THRESH written while the fold measure flags a tone at 0.95 pi
// -----------------------------------------------------------------------------
task automatic test_guard_oob_thresh();
  bit [31:0] steps[$] = '{0, 32'h4E20, 32'hFFFF_FFFF, 32'h4E20, 1, 32'h4E20, 0};
  int holds[$] = '{40, 40, 40, 40, 30, 30, 30};
  // STATUS.OOB at the end of each of these holds: clear at 0, and at all
  // ones, where neither P nor the reserved power can pass the threshold
  bit flag_after[7] = '{0, 1, 0, 1, 1, 1, 0};
  longint tone_at, flagged, toggles;
  bit [31:0] status, power;
  string what = "OOB_THRESH";
  env.budget = 1500;
  start();
  oob_band_settings(1);
  tone_at = env.reset_end + OOB_QUIET_CYCLES;
  env.conv.add_tone(0.3, 0.95 * PI, 0.3, 16 * tone_at, 16 * (tone_at + OOB_TONE_CYCLES));
  wait_cycle(tone_at + 150);
  apb_read(REG_OOB_POWER, power);
  apb_read(REG_STATUS, status);
  $display("%s: OOB_POWER %0d, STATUS.OOB %0d before the writes", what, power, status[10]);
  if (!status[10] || power > 32'h0000_4E20)
    env.error($sformatf("%s: the tone is not flagged by the fold measure alone", what));

  // Thresholds across the fold measure's reserved power, 12 clocks each
  for (int e = 14; e <= 27; e++) begin
    steps.push_back(32'h1 << e);
    holds.push_back(12);
  end
  steps.push_back(32'h4E20);
  holds.push_back(30);
  toggles = gp_oob_toggles;
  flagged = env.beats_oob;
  foreach (steps[i]) begin
    apb_write(REG_OOB_THRESH, steps[i]);
    tick(holds[i]);
    if (i < 7) begin
      apb_read(REG_STATUS, status);
      if (status[10] != flag_after[i])
        env.error($sformatf("%s: STATUS.OOB %0d with OOB_THRESH %h, expected %0d", what,
                            status[10], steps[i], flag_after[i]));
    end
  end
  wait_cycle(tone_at + OOB_TONE_CYCLES + LAT_TOTAL);
  apb_write(REG_OOB_THRESH, 0);
  tick(20);

  $display("%s: %0d writes, %0d while the fold measure flags, %0d of them to 0, %0d flag changes",
           what, gp_thresh_changes, gp_thresh_while_fold, gp_thresh_zero_while_fold,
           gp_oob_toggles - toggles);
  expect_probe_clean(what);
  if (gp_thresh_while_fold < 4 || gp_thresh_zero_while_fold < 1)
    env.error($sformatf("%s: %0d writes while the fold measure flags, %0d to 0", what,
                        gp_thresh_while_fold, gp_thresh_zero_while_fold));
  if (gp_oob_toggles - toggles < 4)
    env.error($sformatf("%s: OOB changed %0d times", what, gp_oob_toggles - toggles));
  if (env.beats_oob == flagged) env.error($sformatf("%s: no beat flagged", what));
  env.cover_hit("guard OOB_THRESH written while the fold measure flags");
  finish();
endtask
