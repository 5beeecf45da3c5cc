// =============================================================================
// tb_tests_branches.svh : directed tests for guard and reference saturations
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
task automatic read_backoff(output int backoff);
  bit [31:0] status;
  apb_read(REG_STATUS, status);
  backoff = int'(status[9:7]);
endtask

// Polls STATUS until acquisition is set; returns the cycle of the read
task automatic wait_acquisition(longint limit, output longint seen_at);
  bit [31:0] status;
  seen_at = -1;
  while (env.cycle < limit) begin
    apb_read(REG_STATUS, status);
    if (status[3]) begin
      seen_at = env.cycle;
      return;
    end
  end
endtask

// Every offset steps at once; returns the first sample the step reaches
task automatic offset_step(real step, output longint step_at);
  foreach (env.conv.alpha[k]) env.conv.alpha[k] += step;
  step_at = env.cycle;
endtask

// -----------------------------------------------------------------------------
// Consecutive-outlier count held at 255
// -----------------------------------------------------------------------------
// With the restart off, an offset step makes every tested slot an outlier, so
// every run[k] passes 255 and stays there. A restart threshold of 255 written
// afterwards must then restart acquisition at the next outlier. A count that
// wrapped would sit near 45 and need about 210 more outliers per sub-ADC.
task automatic test_branch_outlier_run();
  longint step_at, seen_at, written_at, start_count, end_count;
  env.budget = 11500;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  guard_settings();
  apb_write(REG_REJECT_RESTART, 0);
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2500);
  expect_acquisition(0, "outlier run, before the step");
  apb_write(REG_IRQ_STATUS, 32'hFF);

  // About 300 outliers on every sub-ADC
  read_counter(REG_CNT_REJ_OUTLIER, start_count);
  offset_step(1.0e-2, step_at);
  for (int i = 0; i < 23; i++) begin
    tick(90);
    expect_acquisition(0, $sformatf(
                       "outlier run, restart off, %0d clocks after the step", env.cycle - step_at));
  end
  read_counter(REG_CNT_REJ_OUTLIER, end_count);
  $display("outlier run: %0d outliers in %0d clocks after the step", end_count - start_count,
           env.cycle - step_at);
  if (end_count - start_count < 16 * 280)
    env.error($sformatf(
              "outlier run: %0d outliers, fewer than 280 a sub-ADC", end_count - start_count));
  expect_read(REG_IRQ_STATUS, 0, "outlier run: IRQ_STATUS.ACQUIRE with the restart off",
              1 << IRQ_ACQUIRE);

  // The held count of 255 meets a threshold of 255 at the next outlier
  apb_write(REG_REJECT_RESTART, 32'h0000_00FF);
  written_at = env.cycle;
  wait_acquisition(written_at + 40, seen_at);
  if (seen_at < 0) env.error("outlier run: no restart within 40 clocks of REJECT_RESTART 255");
  else begin
    $display("outlier run: restart seen %0d clocks after REJECT_RESTART 255", seen_at - written_at);
    env.cover_hit("guard consecutive-outlier count held at 255");
  end
  expect_read(REG_IRQ_STATUS, 1 << IRQ_ACQUIRE, "outlier run: IRQ_STATUS.ACQUIRE after the restart",
              1 << IRQ_ACQUIRE);
  expect_counter(REG_CNT_FREEZE, 0, "outlier run: CNT_FREEZE");

  // Acquisition follows the new offsets, and the restart cleared every count
  tick(2500);
  expect_acquisition(0, "outlier run, after re-acquisition");
  read_counter(REG_CNT_UPDATE, start_count);
  offset_step(1.0e-2, step_at);
  wait_cycle(step_at + 1700);
  expect_acquisition(0, "outlier run, 1700 clocks into the second step");
  wait_acquisition(step_at + 1950, seen_at);
  if (seen_at < 0) env.error("outlier run: no restart after 255 outliers of the second step");
  else $display("outlier run: second restart seen %0d clocks after the step", seen_at - step_at);
  read_counter(REG_CNT_UPDATE, end_count);
  $display("outlier run: %0d updates written across the second step", end_count - start_count);
  finish();
endtask

// -----------------------------------------------------------------------------
// Step backoff held at 7
// -----------------------------------------------------------------------------
// Every reserved sample is replaced by a random code, with the relative test
// and the restart off, so every window ends in a divergence and a rollback to
// the same last good copy. Ten divergences raise the backoff to 7 and hold it
// there, then clean samples bring it down one step a clean window.
task automatic test_branch_backoff();
  localparam int DIVERGENCES = 10;
  localparam int WINDOW = 128;
  real state[48];
  longint seen_at, count, clean_at;
  int backoff, last, expected;
  bit [31:0] status;
  env.budget = 7500;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  guard_settings(WINDOW);
  apb_write(REG_OUTLIER_MULT, 0);
  apb_write(REG_REJECT_RESTART, 0);
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(2000);
  expect_acquisition(0, "backoff, before the replaced samples");
  apb_read(REG_STATUS, status);
  if (!status[6]) env.error("backoff: no valid last good copy before the replaced samples");
  if (status[9:7] != 0) env.error($sformatf("backoff: %0d before any divergence", status[9:7]));

  env.outlier_rate = 1.0;
  for (int n = 1; n <= DIVERGENCES; n++) begin
    wait_counter(REG_CNT_FREEZE, n, env.cycle + 3 * WINDOW, "backoff divergence", seen_at);
    if (seen_at < 0) break;
    read_counter(REG_CNT_FREEZE, count);
    read_backoff(backoff);
    expected = n < 7 ? n : 7;
    $display("backoff: divergence %0d seen in cycle %0d, backoff %0d", count, seen_at, backoff);
    if (count != n) env.error($sformatf("backoff: CNT_FREEZE %0d, expected %0d", count, n));
    if (backoff != expected)
      env.error($sformatf("backoff: %0d after divergence %0d, expected %0d", backoff, n, expected));
    else if (n > 7) env.cover_hit("guard step backoff held at 7");
    // Clean samples from the middle of the last diverging window, so that
    // none of the replaced ones is still in the loop after its rollback
    if (n == DIVERGENCES - 1) begin
      wait_cycle(seen_at + WINDOW / 2);
      env.outlier_rate = 0.0;
    end
  end
  env.outlier_rate = 0.0;
  clean_at = env.cycle;
  read_state(state);
  expect_acquisition(0, "backoff, after the divergences");

  // One step down at the end of every clean window, MU/128 to MU
  last = 7;
  while (last != 0 && env.cycle < clean_at + 10 * (WINDOW + 1)) begin
    tick(20);
    read_backoff(backoff);
    if (backoff > last || backoff < last - 1)
      env.error($sformatf("backoff: %0d after %0d during clean windows", backoff, last));
    if (backoff != last) read_state(state);
    last = backoff;
  end
  if (last != 0) env.error($sformatf("backoff: still %0d after ten clean windows", last));
  expect_counter(REG_CNT_FREEZE, DIVERGENCES, "backoff: CNT_FREEZE after the clean windows");
  expect_acquisition(0, "backoff, at the end");
  finish();
endtask

// -----------------------------------------------------------------------------
// Reference terms at the 23-bit limit
// -----------------------------------------------------------------------------
// Near the Nyquist frequency |G_2| of the timing model is about 4.4, so a
// reference of 0.99 of full scale would drive u_2 past |u_l| < 4 on about a
// quarter of the slots. 0x7D00_0000 lies outside the design band of the
// subfilters, so every slot carries the reference configuration error and
// nothing updates. Before the last reference, six passes are abandoned
// between 5 and 261 clocks after their start. The live state is read back
// every 400 clocks for the model comparison.
task automatic test_branch_ref_sat();
  localparam bit [31:0] FREQ = 32'h7D00_0000;
  localparam int REF_AMP = 2028;
  bit [31:0] abandoned[6] = '{
      32'h7F80_0000,
      32'h6E80_0000,
      32'h8000_0000,
      32'h7500_0000,
      32'h3400_0000,
      32'h7C00_0000
  };
  int spacing[6] = '{5, 77, 150, 259, 260, 261};
  real state[48], first[48];
  real ma, mb, mp;
  longint start_count, end_count, at;
  tb_apb_request req;
  env.budget = 5500;
  env.conv.paper_vectors();
  foreach (env.conv.alpha[k]) begin
    env.conv.alpha[k] = 0.25 * env.conv.alpha[k];
    env.conv.beta[k]  = -0.05;
  end
  env.conv.multitone(0.95);
  start();
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  setup_reference_at(7, FREQ, REF_AMP);

  // Abandoned passes, each REF_FREQ write a set number of clocks after the
  // one before, and the last one back to FREQ
  at = env.cycle + 4;
  foreach (abandoned[i]) begin
    void'(env.apb.post(1, REG_REF_FREQ, abandoned[i], 4'hF, at));
    at += spacing[i];
  end
  req = env.apb.post(1, REG_REF_FREQ, FREQ, 4'hF, at);
  while (!req.done) tick();
  read_counter(REG_CNT_UPDATE, start_count);
  expect_ref_error(1, "reference at 0x7D00_0000");
  read_state(first);
  for (int i = 0; i < 6; i++) begin
    tick(400);
    read_state(state);
  end
  if (largest_move(state, first) != 0.0)
    env.error($sformatf("reference at %h: live state moved by %.3e", FREQ,
                        largest_move(state, first)));
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  read_counter(REG_CNT_UPDATE, end_count);
  expect_counter(REG_CNT_REJ_OVR, 0, "reference at the limit: CNT_REJ_OVR");
  live_error(ma, mb, mp, 1);
  $display("reference at %h: %0d updates, mean-square error alpha %.3e beta %.3e phi %.3e", FREQ,
           end_count - start_count, ma, mb, mp);

  if (end_count != start_count)
    env.error($sformatf("reference at %h: %0d updates, expected none", FREQ,
                        end_count - start_count));
  finish();
endtask

// -----------------------------------------------------------------------------
// Reference terms at the largest legal TRIM_AMP
// -----------------------------------------------------------------------------
// At the band edge 0x6666_6666 |G_2| of the timing model is 3.14, so u_2
// would reach |u_l| < 4 from TRIM_AMP 0x145A6, u_3 from 0x1874A and u_1 from
// 0x1977F. A path gain of 1.2726 at REF_AMP 2047 gives the tone that the
// largest legal TRIM_AMP, 0x145A2, matches, and sub-ADC gains of 0.76 keep
// every reserved sample inside full scale. The saturating words are refused
// and the trim in force stays.
task automatic count_ref_terms(output longint high[4], output longint low[4]);
  foreach (high[l]) begin
    high[l] = ref_term_high[l];
    low[l]  = ref_term_low[l];
  end
endtask

task automatic expect_ref_terms(string what, longint high[4], longint low[4], bit [3:0] saturated);
  longint now_high[4], now_low[4];
  count_ref_terms(now_high, now_low);
  for (int l = 0; l < 4; l++) begin
    longint up = now_high[l] - high[l];
    longint down = now_low[l] - low[l];
    $display("%s: u_%0d at +limit on %0d slots, at -limit on %0d", what, l, up, down);
    if (saturated[l] && up + down == 0)
      env.error($sformatf("%s: u_%0d never at its limit", what, l));
    if (!saturated[l] && up + down != 0)
      env.error($sformatf("%s: u_%0d at its limit on %0d slots", what, l, up + down));
    if (saturated[l] && up + down != 0)
      env.cover_hit($sformatf("reference term of subfilter %0d at its limit", l));
  end
endtask

// Plant whose matched trim at REF_AMP 2047 is the largest legal TRIM_AMP
task automatic band_edge_plant();
  env.path.gain = real'(TRIM_AMP_WRITE_LIMIT) / 65536.0 * 2048.0 / 2047.0;
  env.conv.paper_vectors();
  foreach (env.conv.alpha[k]) begin
    env.conv.alpha[k] = 0.1 * env.conv.alpha[k];
    env.conv.beta[k]  = -0.24;
  end
  env.conv.multitone(0.95);
endtask

task automatic test_branch_ref_term_sat();
  localparam int REF_AMP = 2047;
  bit [31:0] refused[5] = '{
      32'h0001_45A3,
      32'h0001_45A6,
      32'h0001_874A,
      32'h0001_977F,
      32'h0003_FFFF
  };
  bit [31:0] limit = 32'(TRIM_AMP_WRITE_LIMIT);
  longint high[4], low[4], start_count, end_count;
  real state[48];
  real ma, mb, mp;
  env.budget = 6000;
  band_edge_plant();
  start();
  setup_reference_at(7, REF_BAND_HIGH, REF_AMP);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  $display("matched trims: TRIM_AMP %h", env.path.trim_amp(REF_BAND_HIGH, REF_AMP));
  if (env.path.trim_amp(REF_BAND_HIGH, REF_AMP) != limit)
    env.error("matched trims: TRIM_AMP is not the largest legal value");
  expect_read(REG_TRIM_AMP, limit, "matched trims: TRIM_AMP");
  expect_ref_error(0, "reference at 0x6666_6666");

  // Largest legal word, no term at its limit
  tick(300);
  count_ref_terms(high, low);
  read_counter(REG_CNT_UPDATE, start_count);
  for (int i = 0; i < 5; i++) begin
    tick(400);
    read_state(state);
  end
  read_counter(REG_CNT_UPDATE, end_count);
  $display("largest legal TRIM_AMP: %0d updates", end_count - start_count);
  if (end_count == start_count) env.error("largest legal TRIM_AMP: no estimator update");
  expect_ref_terms("largest legal TRIM_AMP", high, low, 4'b0000);
  expect_counter(REG_CNT_REJ_OVR, 0, "largest legal TRIM_AMP: CNT_REJ_OVR");
  live_error(ma, mb, mp, 1);
  $display("largest legal TRIM_AMP: mean-square error alpha %.3e beta %.3e phi %.3e", ma, mb, mp);

  // Saturating words, whole and through byte 0, refused
  count_ref_terms(high, low);
  read_counter(REG_CNT_UPDATE, start_count);
  foreach (refused[i]) begin
    expect_write(REG_TRIM_AMP, refused[i], 4'hF, 1, $sformatf("TRIM_AMP %h", refused[i]));
    expect_read(REG_TRIM_AMP, limit, $sformatf("TRIM_AMP after %h", refused[i]));
  end
  expect_write(REG_TRIM_AMP, 32'h0000_00A6, 4'h1, 1, "TRIM_AMP byte 0 merged to 0x145A6");
  expect_read(REG_TRIM_AMP, limit, "TRIM_AMP after byte 0");
  for (int i = 0; i < 3; i++) begin
    tick(400);
    read_state(state);
  end
  read_counter(REG_CNT_UPDATE, end_count);
  $display("after the refused words: %0d updates", end_count - start_count);
  if (end_count == start_count) env.error("after the refused words: no estimator update");
  expect_ref_terms("after the refused words", high, low, 4'b0000);
  expect_ref_error(0, "after the refused words");
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  finish();
endtask
