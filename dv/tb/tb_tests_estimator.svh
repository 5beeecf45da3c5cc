// =============================================================================
// tb_tests_estimator.svh : estimator convergence and LMS tests
// =============================================================================

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
// Every run of this file is named est_*, so that a test line can give each run
// of the same sequence its own output folder.
function automatic bit estimator_test(string name);
  return name.len() > 4 && name.substr(0, 3) == "est_";
endfunction

task automatic run_estimator_test(string name);
  if (name == "est_lms_switch") test_lms_switch();
  else test_est_convergence();
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Msigma, an explicit reference frequency and the trims for the plant's path
task automatic setup_reference_at(int msigma, bit [31:0] freq, int ref_amp = 1024);
  apb_write(REG_MSIGMA, msigma);
  apb_write(REG_REF_AMP, ref_amp);
  apb_write(REG_TRIM_PHASE, env.path.trim_phase(freq));
  apb_write(REG_TRIM_AMP, env.path.trim_amp(freq, ref_amp));
  apb_write(REG_REF_FREQ, freq);
endtask

// Target-2 plant of one seed from reset
task automatic seed_plant(int seed, bit bandwidth);
  tb_rng draw = new(longint'(seed));
  env.conv.clear_input();
  env.conv.bandwidth = bandwidth;
  env.conv.random_mismatch(draw, 0.1);
  env.conv.noise(draw, 0.15, 24, 0.8);
endtask

// -----------------------------------------------------------------------------
// Convergence from reset
// -----------------------------------------------------------------------------
// Target-2 measurement with the estimator form, model, Msigma and reference
// frequency taken from plusargs. The live state is read after `samples`
// sample periods of the reference in force, as in target2_convergence, or of
// cycle 0 after reset with +from_reset. +lead, +cm_remove and +noise_lsb set
// the lead, mean removal and thermal noise of the plant.
task automatic test_est_convergence();
  real ma, mb, mp, sum_a, sum_b, sum_p;
  longint start_at;
  int seeds = 4;
  int first_seed = 1;
  int msigma = 7;
  int model = 0;
  int lms = 0;
  int mu = 32'h1_0000;
  int samples = 20000;
  int lead = 0;
  int cm_remove = 0;
  bit from_reset = $test$plusargs("from_reset");
  bit [31:0] freq;
  void'($value$plusargs("seeds=%d", seeds));
  void'($value$plusargs("first_seed=%d", first_seed));
  void'($value$plusargs("msigma=%d", msigma));
  void'($value$plusargs("model=%d", model));
  void'($value$plusargs("lms=%d", lms));
  void'($value$plusargs("mu=%h", mu));
  void'($value$plusargs("samples=%d", samples));
  void'($value$plusargs("lead=%d", lead));
  void'($value$plusargs("cm_remove=%d", cm_remove));
  freq = ref_freq_for(msigma);
  void'($value$plusargs("ref_freq=%h", freq));
  env.budget = longint'(seeds) * (samples / 16 + 300) + 2000;
  env.path.lead = lead;
  $display("convergence: Msigma %0d, REF_FREQ %h, model %0d, %s, MU %h, %0d seeds from %0d",
           msigma, freq, model, lms ? "LMS" : "NLMS", mu, seeds, first_seed);
  $display("convergence: LEAD %0d, mean removal %0d, %0d sample periods from %s", lead, cm_remove,
           samples, from_reset ? "cycle 0 after reset" : "the reference write");
  sum_a = 0.0;
  sum_b = 0.0;
  sum_p = 0.0;
  for (int s = first_seed; s < first_seed + seeds; s++) begin
    seed_plant(s, 1'(model));
    if (s == first_seed && $test$plusargs("noise_lsb")) plant_noise("convergence");
    if (s > first_seed) begin
      env.assert_reset(4);
      tick(4);
    end
    wait_cycle(env.reset_end);
    apb_write(REG_ZETA, 32'h432);
    apb_write(REG_MU, mu);
    apb_write(REG_CTRL, ctrl_word(MODE_AUTO, 1'(model), 1, 6, 1'(lms), 1'(cm_remove)));
    if (lead != 0) apb_write(REG_LEAD, lead);
    setup_reference_at(msigma, freq);
    start_at = from_reset ? env.reset_end : env.cycle + 1;
    env.apb.post(1, REG_CTRL, ctrl_word(MODE_FREEZE, 1'(model), 1, 6, 1'(lms), 1'(cm_remove)),
                 4'hF, start_at + samples / 16 - 2);
    wait_cycle(start_at + samples / 16 + 40);
    live_error(ma, mb, mp);
    $display("seed %0d: mean-square error alpha %.3e beta %.3e phi %.3e", s, ma, mb, mp);
    sum_a += ma / seeds;
    sum_b += mb / seeds;
    sum_p += mp / seeds;
  end
  $display("convergence: mean over %0d seeds: alpha %.3e beta %.3e phi %.3e (limit 1e-6)", seeds,
           sum_a, sum_b, sum_p);
  env.rec.note($sformatf("convergence %.6e %.6e %.6e", sum_a, sum_b, sum_p));
  if (sum_a >= 1.0e-6 || sum_b >= 1.0e-6 || sum_p >= 1.0e-6)
    env.miss_target("convergence: mean-square parameter error not below 1e-6");
  finish();
endtask

// -----------------------------------------------------------------------------
// NLMS to LMS under traffic
// -----------------------------------------------------------------------------
// NLMS for the first half of the run, then MU and CTRL.EST_LMS written in two
// back-to-back accesses, so slots of both forms are in flight at the switch.
// The live state is read before and after it for the model comparison.
task automatic test_lms_switch();
  real ma, mb, mp;
  int switch_at = 10000;
  int samples = 20000;
  longint start_at;
  void'($value$plusargs("switch_at=%d", switch_at));
  env.budget = samples / 16 + 1500;
  seed_plant(1, 0);
  wait_cycle(env.reset_end);
  apb_write(REG_ZETA, 32'h432);
  apb_write(REG_MU, 32'h1_0000);
  setup_reference(7);
  start_at = env.cycle + 1;
  wait_cycle(start_at + switch_at / 16 - 250);
  live_error(ma, mb, mp);
  $display("NLMS at sample %0d: mean-square error alpha %.3e beta %.3e phi %.3e",
           16 * (env.cycle - start_at), ma, mb, mp);
  env.apb.post(1, REG_MU, 32'h0_3333, 4'hF, start_at + switch_at / 16 - 2);
  env.apb.post(1, REG_CTRL, ctrl_word(MODE_AUTO, 0, 1, 6, 1), 4'hF, start_at + switch_at / 16);
  wait_cycle(start_at + switch_at / 16 + 4);
  live_error(ma, mb, mp);
  $display("LMS from sample %0d: mean-square error alpha %.3e beta %.3e phi %.3e", switch_at, ma,
           mb, mp);
  env.apb.post(1, REG_CTRL, ctrl_word(MODE_FREEZE, 0, 1, 6, 1), 4'hF, start_at + samples / 16 - 2);
  wait_cycle(start_at + samples / 16 + 40);
  expect_converged(1.0e-6, "lms_switch");
  expect_counter(REG_CNT_BUSY_SKIP, 0, "CNT_BUSY_SKIP");
  finish();
endtask
