// =============================================================================
// tb_mk_nlms.sv : estimator unit testbench against the bit-accurate plan
// =============================================================================

`timescale 1ns / 1ps

module tb_mk_nlms;

  `include "mk_defs.vh"

  localparam int U_W = 23;
  localparam int SLOT_U_W = 4 * U_W;
  localparam int MAX_CYCLES = 20000;
  localparam int WATCHDOG_NS = 2 * (MAX_CYCLES + 100) * 2;
  localparam real LSB = 1.0 / 4194304.0;
  localparam real MSE_LIMIT = 1.0e-6;
  localparam int START_CYCLE = 272;  // end of the pass after reset
  localparam int TARGET_SAMPLES = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [MAX_RESERVED-1:0] res_slot_valid;
  logic [MAX_RESERVED*LANE_IDX_W-1:0] res_slot_lane;
  logic [MAX_RESERVED*ADC_W-1:0] res_slot_code;
  logic [MAX_RESERVED*PHASE_W-1:0] res_slot_phase;
  logic [MAX_RESERVED-1:0] res_slot_ovr;
  logic [MAX_RESERVED-1:0] res_slot_ovr_prev;
  logic res_blk_valid;
  logic [LANES-1:0] res_ovr_vec;
  logic [1:0] cfg_mode;
  logic cfg_model;
  logic cfg_est_lms;
  logic [17:0] cfg_mu;
  logic [23:0] cfg_zeta;
  logic [31:0] cfg_ref_freq;
  logic [17:0] cfg_trim_amp;
  logic [31:0] cfg_guard_ctrl;
  logic [31:0] cfg_outlier_mult;
  logic [31:0] cfg_outlier_floor;
  logic [31:0] cfg_outlier_ceil;
  logic [31:0] cfg_acq_exit;
  logic [31:0] cfg_reject_restart;
  logic [31:0] cfg_wdog_mult;
  logic [31:0] cfg_wdog_window;
  logic [LANES*PAR_W-1:0] bank_alpha;
  logic [LANES*PAR_W-1:0] bank_beta;
  logic [LANES*PAR_W-1:0] bank_phi;
  logic est_load;
  logic [LANES*PAR_W-1:0] est_load_alpha;
  logic [LANES*PAR_W-1:0] est_load_beta;
  logic [LANES*PAR_W-1:0] est_load_phi;

  wire [MAX_RESERVED-1:0] gd_slot_accept;
  wire [TAG_EVT_W-1:0] guard_evt;
  wire [1:0] inc_rej_ovr;
  wire [1:0] inc_rej_invalid;
  wire [1:0] inc_rej_outlier;
  wire inc_freeze;
  wire inc_oob;
  wire inc_acquire;
  wire guard_acquire;
  wire guard_last_good;
  wire [23:0] guard_residual;
  wire [23:0] guard_floor;
  wire [31:0] guard_oob_power;
  wire [MAX_RESERVED-1:0] nl_test;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] nl_test_lane;
  wire [MAX_RESERVED*24-1:0] nl_test_error;
  wire [MAX_RESERVED-1:0] gd_outlier;
  wire [2:0] gd_mu_shift;
  wire gd_rollback;
  wire [LANES*PAR_W-1:0] gd_rollback_alpha;
  wire [LANES*PAR_W-1:0] gd_rollback_beta;
  wire [LANES*PAR_W-1:0] gd_rollback_phi;
  wire gd_oob;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_read_lane;
  wire [MAX_RESERVED-1:0] fe_slot_use;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_slot_lane;
  wire [MAX_RESERVED*ADC_W-1:0] fe_slot_code;
  wire [MAX_RESERVED*SLOT_U_W-1:0] fe_slot_u;
  wire [17:0] fe_mu;
  wire [23:0] fe_zeta;
  wire fe_lms;
  wire fe_busy;
  wire [LANES*PAR_W-1:0] est_alpha;
  wire [LANES*PAR_W-1:0] est_beta;
  wire [LANES*PAR_W-1:0] est_phi;
  wire [1:0] inc_busy_skip;
  wire [1:0] inc_clamp;
  wire [1:0] inc_update;
  wire est_busy;

  // The mk_top step backoff and the mk_pbank load mux around the estimator
  wire [17:0] mu_scaled = cfg_mu >> gd_mu_shift;
  wire load_any = est_load | gd_rollback;
  wire [LANES*PAR_W-1:0] load_alpha = gd_rollback ? gd_rollback_alpha : est_load_alpha;
  wire [LANES*PAR_W-1:0] load_beta = gd_rollback ? gd_rollback_beta : est_load_beta;
  wire [LANES*PAR_W-1:0] load_phi = gd_rollback ? gd_rollback_phi : est_load_phi;

  mk_guard u_guard (
      .clk               (clk),
      .rst_n             (rst_n),
      .res_slot_valid    (res_slot_valid),
      .res_slot_lane     (res_slot_lane),
      .res_slot_ovr      (res_slot_ovr),
      .res_slot_ovr_prev (res_slot_ovr_prev),
      .res_ref_error     (1'b0),
      .res_blk_valid     (res_blk_valid),
      .res_ovr_vec       (res_ovr_vec),
      .nl_test           (nl_test),
      .nl_test_lane      (nl_test_lane),
      .nl_test_error     (nl_test_error),
      .cfg_mode          (cfg_mode),
      .cfg_model         (cfg_model),
      .cfg_ref_freq      (cfg_ref_freq),
      .cfg_ref_amp       (12'd1024),
      .cfg_trim_phase    (32'd0),
      .cfg_trim_amp      (cfg_trim_amp),
      .cfg_guard_ctrl    (cfg_guard_ctrl),
      .cfg_outlier_mult  (cfg_outlier_mult),
      .cfg_outlier_floor (cfg_outlier_floor),
      .cfg_outlier_ceil  (cfg_outlier_ceil),
      .cfg_acq_exit      (cfg_acq_exit),
      .cfg_oob_thresh    (32'd0),
      .cfg_wdog_mult     (cfg_wdog_mult),
      .cfg_wdog_window   (cfg_wdog_window),
      .cfg_reject_restart(cfg_reject_restart),
      .oob_data          ({LANES * X_W{1'b0}}),
      .oob_tag           ({TAG_W{1'b0}}),
      .bank_active       (1'b0),
      .bank_a_alpha      (bank_alpha),
      .bank_a_beta       (bank_beta),
      .bank_a_phi        (bank_phi),
      .bank_b_alpha      ({LANES * PAR_W{1'b0}}),
      .bank_b_beta       ({LANES * PAR_W{1'b0}}),
      .bank_b_phi        ({LANES * PAR_W{1'b0}}),
      .gd_slot_accept    (gd_slot_accept),
      .gd_outlier        (gd_outlier),
      .gd_mu_shift       (gd_mu_shift),
      .gd_rollback       (gd_rollback),
      .gd_rollback_alpha (gd_rollback_alpha),
      .gd_rollback_beta  (gd_rollback_beta),
      .gd_rollback_phi   (gd_rollback_phi),
      .gd_oob            (gd_oob),
      .guard_evt         (guard_evt),
      .inc_rej_ovr       (inc_rej_ovr),
      .inc_rej_invalid   (inc_rej_invalid),
      .inc_rej_outlier   (inc_rej_outlier),
      .inc_freeze        (inc_freeze),
      .inc_oob           (inc_oob),
      .inc_acquire       (inc_acquire),
      .guard_acquire     (guard_acquire),
      .guard_last_good   (guard_last_good),
      .guard_residual    (guard_residual),
      .guard_floor       (guard_floor),
      .guard_oob_power   (guard_oob_power)
  );

  mk_farrow_est u_farrow (
      .clk           (clk),
      .rst_n         (rst_n),
      .res_slot_lane (res_slot_lane),
      .res_slot_code (res_slot_code),
      .res_slot_phase(res_slot_phase),
      .gd_slot_accept(gd_slot_accept),
      .cfg_mode      (cfg_mode),
      .cfg_model     (cfg_model),
      .cfg_est_lms   (cfg_est_lms),
      .cfg_mu        (mu_scaled),
      .cfg_zeta      (cfg_zeta),
      .cfg_ref_freq  (cfg_ref_freq),
      .cfg_trim_amp  (cfg_trim_amp),
      .fe_read_lane  (fe_read_lane),
      .fe_slot_use   (fe_slot_use),
      .fe_slot_lane  (fe_slot_lane),
      .fe_slot_code  (fe_slot_code),
      .fe_slot_u     (fe_slot_u),
      .fe_mu         (fe_mu),
      .fe_zeta       (fe_zeta),
      .fe_lms        (fe_lms),
      .fe_busy       (fe_busy)
  );

  mk_nlms u_nlms (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_read_lane  (fe_read_lane),
      .fe_slot_use   (fe_slot_use),
      .fe_slot_lane  (fe_slot_lane),
      .fe_slot_code  (fe_slot_code),
      .fe_slot_u     (fe_slot_u),
      .fe_mu         (fe_mu),
      .fe_zeta       (fe_zeta),
      .fe_lms        (fe_lms),
      .fe_busy       (fe_busy),
      .est_load      (load_any),
      .est_load_alpha(load_alpha),
      .est_load_beta (load_beta),
      .est_load_phi  (load_phi),
      .gd_outlier    (gd_outlier),
      .nl_test       (nl_test),
      .nl_test_lane  (nl_test_lane),
      .nl_test_error (nl_test_error),
      .est_alpha     (est_alpha),
      .est_beta      (est_beta),
      .est_phi       (est_phi),
      .inc_busy_skip (inc_busy_skip),
      .inc_clamp     (inc_clamp),
      .inc_update    (inc_update),
      .est_busy      (est_busy)
  );

  // ---------------------------------------------------------------------------
  // Checking state
  // ---------------------------------------------------------------------------
  int errors = 0;
  int cycle;
  string test_name;
  string build_dir;
  int fd;

  logic [23:0] expect_alpha[LANES];
  logic [23:0] expect_beta[LANES];
  logic [23:0] expect_phi[LANES];
  logic signed [23:0] plant[LANES][3];
  logic [LANES*PAR_W-1:0] prev_alpha;
  logic [LANES*PAR_W-1:0] prev_beta;
  logic [LANES*PAR_W-1:0] prev_phi;

  // Lanes of slots with their own over-range flags or an invalid block,
  // indexed by the cycle in which an update of theirs would show.
  bit [LANES-1:0] rejected_at[MAX_CYCLES+32];

  int last_load = -100;
  int total_update = 0;
  int total_busy = 0;
  int total_rej = 0;
  int total_clamp = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic real mse_now();
    real sum = 0.0;
    real diff;
    for (int lane = 0; lane < LANES; lane++) begin
      diff = ($signed(est_alpha[lane*PAR_W+:PAR_W]) - plant[lane][0]) * LSB;
      sum += diff * diff;
      diff = ($signed(est_beta[lane*PAR_W+:PAR_W]) - plant[lane][1]) * LSB;
      sum += diff * diff;
      diff = ($signed(est_phi[lane*PAR_W+:PAR_W]) - plant[lane][2]) * LSB;
      sum += diff * diff;
    end
    return sum / 48.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  initial begin
    #(WATCHDOG_NS);
    $display("TEST FAILED: watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Stimulus and comparison
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;
    int flags;
    int model;
    int lms;
    int mu;
    int zeta;
    int amp;
    int guard_ctrl;
    int guard_regs[7];
    int value;
    int valid;
    int lane[3];
    int code[3];
    int phase[3];
    int ovr[3];
    int blk_valid;
    int ovr_vec;
    int mode;
    int freq;
    int load;
    int exp_update;
    int exp_clamp;
    int exp_busy;
    int exp_rej_ovr;
    int exp_rej_inv;
    int exp_evt;
    int exp_est_busy;
    int exp_outlier;
    int exp_acq;
    int exp_acquire;
    int exp_shift;
    int exp_good;
    int exp_freeze;
    int exp_rollback;
    int exp_rb_evt;
    int total_rollback = 0;
    int total_outlier = 0;
    int writes;
    int write_lane;
    int write_alpha;
    int write_beta;
    int write_phi;
    int count;
    real mse_target = -1.0;
    real mse_final;

    if (!$value$plusargs("build_dir=%s", build_dir)) $fatal(1, "no +build_dir");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    fd = $fopen({build_dir, "/", test_name, ".txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/%s.txt", build_dir, test_name);
      $finish;
    end

    count = $fscanf(fd, "%d %h %h %h %h %h %h %h", cycles, flags, model, lms, mu, zeta, amp,
                    guard_ctrl);
    for (int i = 0; i < 7; i++) count += $fscanf(fd, " %h", guard_regs[i]);
    if (count != 15 || cycles > MAX_CYCLES) $fatal(1, "bad header");
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < LANES; k++) begin
        count = $fscanf(fd, "%h", value);
        if (i == 0) bank_alpha[k*PAR_W+:PAR_W] = value[23:0];
        if (i == 1) bank_beta[k*PAR_W+:PAR_W] = value[23:0];
        if (i == 2) bank_phi[k*PAR_W+:PAR_W] = value[23:0];
      end
    end
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < 3; i++) begin
        count = $fscanf(fd, "%h", value);
        plant[k][i] = value[23:0];
      end
    end
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < LANES; k++) begin
        count = $fscanf(fd, "%h", value);
        if (i == 0) est_load_alpha[k*PAR_W+:PAR_W] = value[23:0];
        if (i == 1) est_load_beta[k*PAR_W+:PAR_W] = value[23:0];
        if (i == 2) est_load_phi[k*PAR_W+:PAR_W] = value[23:0];
      end
    end

    cfg_model          = model[0];
    cfg_est_lms        = lms[0];
    cfg_mu             = mu[17:0];
    cfg_zeta           = zeta[23:0];
    cfg_trim_amp       = amp[17:0];
    cfg_guard_ctrl     = guard_ctrl;
    cfg_outlier_mult   = guard_regs[0];
    cfg_outlier_floor  = guard_regs[1];
    cfg_outlier_ceil   = guard_regs[2];
    cfg_acq_exit       = guard_regs[3];
    cfg_reject_restart = guard_regs[4];
    cfg_wdog_mult      = guard_regs[5];
    cfg_wdog_window    = guard_regs[6];
    cfg_mode           = MODE_AUTO;
    cfg_ref_freq       = 32'd0;
    est_load           = 1'b0;
    res_slot_valid     = '0;
    res_blk_valid      = 1'b0;
    res_ovr_vec        = '0;
    for (int k = 0; k < LANES; k++) begin
      expect_alpha[k] = '0;
      expect_beta[k]  = '0;
      expect_phi[k]   = '0;
    end
    foreach (rejected_at[i]) rejected_at[i] = '0;

    repeat (4) @(posedge clk);

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      count = $fscanf(fd, "%h", valid);
      for (int s = 0; s < 3; s++) begin
        count = $fscanf(fd, "%h %h %h %h", lane[s], code[s], phase[s], ovr[s]);
      end
      count = $fscanf(fd, "%h %h %h %h %h %h", blk_valid, ovr_vec, mode, freq, load, mu);
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          exp_update,
          exp_clamp,
          exp_busy,
          exp_rej_ovr,
          exp_rej_inv,
          exp_evt,
          exp_est_busy,
          exp_outlier,
          exp_acq,
          exp_acquire,
          exp_shift,
          exp_good,
          exp_freeze,
          exp_rollback,
          exp_rb_evt,
          writes
      );
      if (count != 16) $fatal(1, "stimulus ends early at cycle %0d", cycle);

      res_slot_valid = valid[2:0];
      for (int s = 0; s < 3; s++) begin
        res_slot_lane[s*LANE_IDX_W+:LANE_IDX_W] = lane[s][3:0];
        res_slot_code[s*ADC_W+:ADC_W] = code[s][11:0];
        res_slot_phase[s*PHASE_W+:PHASE_W] = phase[s];
        res_slot_ovr[s] = ovr[s][0];
        res_slot_ovr_prev[s] = ovr[s][1];
        if (valid[s] && (ovr[s] != 0 || blk_valid == 0)) begin
          rejected_at[cycle+16][lane[s]] = 1'b1;
        end
      end
      res_blk_valid = blk_valid[0];
      res_ovr_vec = ovr_vec[15:0];
      cfg_mode = mode[1:0];
      cfg_ref_freq = freq;
      est_load = load[0];
      cfg_mu = mu[17:0];

      for (int w = 0; w < writes; w++) begin
        count = $fscanf(fd, "%h %h %h %h", write_lane, write_alpha, write_beta, write_phi);
        expect_alpha[write_lane] = write_alpha[23:0];
        expect_beta[write_lane] = write_beta[23:0];
        expect_phi[write_lane] = write_phi[23:0];
      end

      #0.5;

      // Increments, events and status
      if (inc_update !== exp_update[1:0])
        fail($sformatf("inc_update %0d expected %0d", inc_update, exp_update));
      if (inc_clamp !== exp_clamp[1:0])
        fail($sformatf("inc_clamp %0d expected %0d", inc_clamp, exp_clamp));
      if (inc_busy_skip !== exp_busy[1:0])
        fail($sformatf("inc_busy_skip %0d expected %0d", inc_busy_skip, exp_busy));
      if (inc_rej_ovr !== exp_rej_ovr[1:0])
        fail($sformatf("inc_rej_ovr %0d expected %0d", inc_rej_ovr, exp_rej_ovr));
      if (inc_rej_invalid !== exp_rej_inv[1:0])
        fail($sformatf("inc_rej_invalid %0d expected %0d", inc_rej_invalid, exp_rej_inv));
      if (guard_evt !== {exp_acq[0], exp_rb_evt[0], 1'b0, exp_evt[0]})
        fail($sformatf(
             "guard_evt %b expected acquisition %0d, rollback %0d, reject %0d",
             guard_evt,
             exp_acq,
             exp_rb_evt,
             exp_evt
             ));
      if (inc_rej_outlier !== exp_outlier[1:0])
        fail($sformatf("inc_rej_outlier %0d expected %0d", inc_rej_outlier, exp_outlier));
      if (guard_acquire !== exp_acq[0] || inc_acquire !== exp_acquire[0])
        fail($sformatf(
             "acquisition %b entry %b expected %0d %0d",
             guard_acquire,
             inc_acquire,
             exp_acq,
             exp_acquire
             ));
      if (est_busy !== exp_est_busy[0])
        fail($sformatf("est_busy %b expected %0d", est_busy, exp_est_busy));
      if (inc_freeze !== exp_freeze[0] || gd_rollback !== exp_rollback[0] ||
          gd_mu_shift !== exp_shift[2:0] || guard_last_good !== exp_good[0])
        fail($sformatf(
             "watchdog freeze %b rollback %b shift %0d good %b expected %0d %0d %0d %0d",
             inc_freeze,
             gd_rollback,
             gd_mu_shift,
             guard_last_good,
             exp_freeze,
             exp_rollback,
             exp_shift,
             exp_good
             ));
      if (inc_oob !== 1'b0) fail("out-of-band event with the monitor off");
      total_rollback += gd_rollback;

      // State, every lane, every cycle
      for (int k = 0; k < LANES; k++) begin
        if (est_alpha[k*PAR_W+:PAR_W] !== expect_alpha[k] ||
            est_beta[k*PAR_W+:PAR_W] !== expect_beta[k] ||
            est_phi[k*PAR_W+:PAR_W] !== expect_phi[k])
          fail($sformatf(
               "lane %0d state %h %h %h expected %h %h %h",
               k,
               est_alpha[k*PAR_W+:PAR_W],
               est_beta[k*PAR_W+:PAR_W],
               est_phi[k*PAR_W+:PAR_W],
               expect_alpha[k],
               expect_beta[k],
               expect_phi[k]
               ));
        if ($signed(
                est_alpha[k*PAR_W+:PAR_W]
            ) > ALPHA_LIMIT || $signed(
                est_alpha[k*PAR_W+:PAR_W]
            ) < -ALPHA_LIMIT || $signed(
                est_beta[k*PAR_W+:PAR_W]
            ) > BETA_LIMIT || $signed(
                est_beta[k*PAR_W+:PAR_W]
            ) < -BETA_LIMIT || $signed(
                est_phi[k*PAR_W+:PAR_W]
            ) > PHI_LIMIT || $signed(
                est_phi[k*PAR_W+:PAR_W]
            ) < -PHI_LIMIT)
          fail($sformatf("lane %0d state outside its clamp range", k));
        if (rejected_at[cycle][k] && last_load != cycle - 1 && cycle > 0 &&
            (est_alpha[k*PAR_W+:PAR_W] !== prev_alpha[k*PAR_W+:PAR_W] ||
             est_beta[k*PAR_W+:PAR_W] !== prev_beta[k*PAR_W+:PAR_W] ||
             est_phi[k*PAR_W+:PAR_W] !== prev_phi[k*PAR_W+:PAR_W]))
          fail($sformatf("lane %0d updated from a rejected slot", k));
      end

      // Reserved samples dropped as busy at a constant Msigma of 7
      if (flags[1] && inc_busy_skip != 2'd0) fail("reserved sample skipped as busy at Msigma 7");

      total_update += inc_update;
      total_busy += inc_busy_skip;
      total_clamp += inc_clamp;
      total_rej += inc_rej_ovr + inc_rej_invalid;
      total_outlier += inc_rej_outlier;
      if (load != 0 || gd_rollback) last_load = cycle;
      prev_alpha = est_alpha;
      prev_beta  = est_beta;
      prev_phi   = est_phi;
      if (cycle == START_CYCLE + TARGET_SAMPLES / LANES) mse_target = mse_now();
    end
    $fclose(fd);

    mse_final = mse_now();
    $display("%s: %0d cycles, %0d updates, %0d busy skips, %0d rejections, %0d clamped", test_name,
             cycles, total_update, total_busy, total_rej, total_clamp);
    $display("%s: %0d outliers rejected, %0d rollbacks", test_name, total_outlier, total_rollback);
    $display("%s: parameter mse %.3e after %0d samples of updates, %.3e at the end", test_name,
             mse_target, TARGET_SAMPLES, mse_final);
    if (total_update == 0) fail("no update was written");
    if (flags[0] && !(mse_final < MSE_LIMIT))
      fail($sformatf("no convergence, mse %.3e", mse_final));

    // Reset during a pass, checked by the bound reset assertions
    @(negedge clk);
    res_slot_valid = '0;
    res_blk_valid  = 1'b0;
    cfg_ref_freq   = cfg_ref_freq + 32'h0100_0000;
    repeat (8) @(negedge clk);
    if (!fe_busy) fail("no pass running before the reset");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
