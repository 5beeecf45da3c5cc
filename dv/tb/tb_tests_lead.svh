// =============================================================================
// tb_tests_lead.svh : lead decreases at the port and in the estimator
// =============================================================================

// The plant takes each strobe with the lead in force, as the soak does
task automatic follow_lead();
  forever begin
    @(posedge clk);
    env.path.lead = env.lead_force;
  end
endtask

// -----------------------------------------------------------------------------
// Decrease after a lane-15 instant, zero bank in freeze
// -----------------------------------------------------------------------------
task automatic test_lead_decrease_data();
  int msigma = 9;
  int lead = 5;
  longint change;
  int before_slot;
  longint near_from;
  longint near_to;
  longint far_from;
  longint far_to;
  int near_count = 0;
  int far_count = 0;
  real near_worst = 0.0;
  real far_worst = 0.0;
  real bound;
  void'($value$plusargs("msigma=%d", msigma));
  void'($value$plusargs("lead=%d", lead));
  env.budget = 2000;
  env.conv.clear_mismatch();
  env.conv.multitone(0.95);
  start();
  fork
    follow_lead();
  join_none
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 6, 0, 1));
  apb_write(REG_TRIM_AMP, 0);
  apb_write(REG_MSIGMA, msigma);
  apb_write(REG_LEAD, lead);
  tick(400);
  env.recon_msigma = msigma;

  // A LEAD posted now is in force in model cycle env.cycle + 3. Post it when
  // sample 16c-1 of that cycle c is an instant of the steady sequence.
  while ((16 * (env.cycle + 3 - env.reset_end) - 1 - env.seq_last) % msigma != 0) tick();
  change = env.cycle + 3 - env.reset_end;
  apb_write(REG_LEAD, 0);
  tick(8);
  before_slot = int'((change - 1 + env.reset_end) % HISTORY);
  if (env.strobe_cycle[before_slot] != change - 1 + env.reset_end
      || !env.strobe_ring[before_slot][LANES-1])
    env.error($sformatf("no lane-15 strobe in cycle %0d before the decrease", change - 1));
  if (env.drain_until != change + lead)
    env.error($sformatf("drain ends in %0d, expected %0d", env.drain_until, change + lead));
  tick(500);

  // Rebuilt reserved samples near the drain against those of the same run far
  // from it. The drain only leaves instants out, so no row near it is worse
  // conditioned than elsewhere, and the ten tones repeat every 25 samples, so
  // the far samples see every phase of the input. Half as much again as the
  // worst far sample covers quantization. The high-pass window reaches four
  // blocks, so near covers eight blocks each side of the port blocks c to
  // c+lead.
  near_from = 16 * (change + env.reset_end - 8);
  near_to   = 16 * (change + env.reset_end + lead + 9);
  far_from  = 16 * (change + env.reset_end - 250);
  far_to    = 16 * (change + env.reset_end + lead + 250);
  foreach (env.recon_sample[i]) begin
    longint n = env.recon_sample[i];
    if (n >= near_from && n < near_to) begin
      near_count++;
      if (env.recon_error[i] > near_worst) near_worst = env.recon_error[i];
    end else if (n >= far_from && n < far_to) begin
      far_count++;
      if (env.recon_error[i] > far_worst) far_worst = env.recon_error[i];
    end
  end
  bound = 1.5 * far_worst;
  $display("rebuilt reserved samples: worst %.4f FS over %0d near the drain, %.4f FS over %0d far",
           near_worst, near_count, far_worst, far_count);
  if (near_count < 8 || far_count < 400)
    env.error($sformatf("%0d near and %0d far reserved samples, too few", near_count, far_count));
  if (near_worst > bound)
    env.error(
        $sformatf(
        "rebuilt reserved sample near the drain off by %.4f FS, bound %.4f FS", near_worst, bound));
  finish();
endtask

// -----------------------------------------------------------------------------
// Lead 0 to 40, then 3, at a steady Msigma of 7 with random codes
// -----------------------------------------------------------------------------
task automatic test_lead_decrease_busy();
  bit [31:0] updates;
  env.budget = 2000;
  env.random_codes = 1;
  start();
  apb_write(REG_TRIM_AMP, 0);

  // The first Farrow pass holds the estimator for 272 cycles after reset
  tick(500);
  env.recon_msigma = 7;
  expect_counter(REG_CNT_BUSY_SKIP, 0, "CNT_BUSY_SKIP before the lead changes");
  apb_write(REG_LEAD, 40);
  tick(5);
  apb_write(REG_LEAD, 3);
  tick(400);
  expect_counter(REG_CNT_BUSY_SKIP, 0, "CNT_BUSY_SKIP after the lead changes");
  apb_read(REG_CNT_UPDATE, updates);
  $display("CNT_UPDATE %0d", updates);
  if (updates < 500) env.error($sformatf("CNT_UPDATE %0d, the estimator hardly ran", updates));
  finish();
endtask
