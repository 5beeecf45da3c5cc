// =============================================================================
// mk_guard.v : reserved-sample qualification and guard events
// =============================================================================

module mk_guard (
    clk,
    rst_n,
    res_slot_valid,
    res_slot_lane,
    res_slot_ovr,
    res_slot_ovr_prev,
    res_ref_error,
    res_blk_valid,
    res_ovr_vec,
    nl_test,
    nl_test_lane,
    nl_test_error,
    cfg_mode,
    cfg_model,
    cfg_ref_freq,
    cfg_ref_amp,
    cfg_trim_phase,
    cfg_trim_amp,
    cfg_guard_ctrl,
    cfg_outlier_mult,
    cfg_outlier_floor,
    cfg_outlier_ceil,
    cfg_acq_exit,
    cfg_oob_thresh,
    cfg_wdog_mult,
    cfg_wdog_window,
    cfg_reject_restart,
    cfg_mu,
    oob_data,
    oob_tag,
    s_x_tag,
    s_out_tag,
    bank_active,
    bank_a_alpha,
    bank_a_beta,
    bank_a_phi,
    bank_b_alpha,
    bank_b_beta,
    bank_b_phi,
    gd_slot_accept,
    gd_outlier,
    gd_mu_shift,
    mu_scaled,
    gd_rollback,
    gd_rollback_alpha,
    gd_rollback_beta,
    gd_rollback_phi,
    gd_oob,
    guard_evt,
    m_x_tag,
    m_out_tag,
    inc_rej_ovr,
    inc_rej_invalid,
    inc_rej_outlier,
    inc_freeze,
    inc_oob,
    inc_acquire,
    guard_acquire,
    guard_last_good,
    guard_residual,
    guard_floor,
    guard_oob_power
);

  `include "mk_defs.vh"

  localparam integer HIST_DEPTH = 15;
  localparam integer HOLD_W = 4;
  localparam integer COUNT_W = 2;
  localparam integer ERR_W = 24;
  localparam integer LEVEL_W = 24;
  localparam integer MULT_W = 8;
  localparam integer RUN_W = 8;
  localparam integer SHIFT_W = 3;
  localparam integer MU_W = 18;
  localparam integer AMP_W = 12;
  localparam integer TRIM_AMP_W = 18;
  localparam integer PAR_VEC_W = LANES * PAR_W;
  localparam integer POWER_W = 32;
  localparam integer OUTLIER_AT = 15;

  input wire clk;
  input wire rst_n;
  input wire [MAX_RESERVED-1:0] res_slot_valid;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] res_slot_lane;
  input wire [MAX_RESERVED-1:0] res_slot_ovr;
  input wire [MAX_RESERVED-1:0] res_slot_ovr_prev;
  input wire res_ref_error;
  input wire res_blk_valid;
  input wire [LANES-1:0] res_ovr_vec;
  input wire [MAX_RESERVED-1:0] nl_test;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] nl_test_lane;
  input wire [MAX_RESERVED*ERR_W-1:0] nl_test_error;
  input wire [1:0] cfg_mode;
  input wire cfg_model;
  input wire [PHASE_W-1:0] cfg_ref_freq;
  input wire [AMP_W-1:0] cfg_ref_amp;
  input wire [PHASE_W-1:0] cfg_trim_phase;
  input wire [TRIM_AMP_W-1:0] cfg_trim_amp;

  // Only the low fields of the guard registers are used, the rest is stored
  // and read back.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] cfg_guard_ctrl;
  input wire [31:0] cfg_outlier_mult;
  input wire [31:0] cfg_outlier_floor;
  input wire [31:0] cfg_outlier_ceil;
  input wire [31:0] cfg_acq_exit;
  input wire [31:0] cfg_wdog_mult;
  input wire [31:0] cfg_wdog_window;
  input wire [31:0] cfg_reject_restart;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [POWER_W-1:0] cfg_oob_thresh;
  input wire [MU_W-1:0] cfg_mu;
  input wire [LANES*X_W-1:0] oob_data;

  // The monitor reads only the valid bit of the stage 6 tag.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TAG_W-1:0] oob_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TAG_W-1:0] s_x_tag;
  input wire [TAG_W-1:0] s_out_tag;
  input wire bank_active;
  input wire [PAR_VEC_W-1:0] bank_a_alpha;
  input wire [PAR_VEC_W-1:0] bank_a_beta;
  input wire [PAR_VEC_W-1:0] bank_a_phi;
  input wire [PAR_VEC_W-1:0] bank_b_alpha;
  input wire [PAR_VEC_W-1:0] bank_b_beta;
  input wire [PAR_VEC_W-1:0] bank_b_phi;

  output wire [MAX_RESERVED-1:0] gd_slot_accept;
  output wire [MAX_RESERVED-1:0] gd_outlier;
  output wire [SHIFT_W-1:0] gd_mu_shift;
  output wire [MU_W-1:0] mu_scaled;
  output wire gd_rollback;
  output wire [PAR_VEC_W-1:0] gd_rollback_alpha;
  output wire [PAR_VEC_W-1:0] gd_rollback_beta;
  output wire [PAR_VEC_W-1:0] gd_rollback_phi;
  output wire gd_oob;
  output wire [TAG_EVT_W-1:0] guard_evt;
  output wire [TAG_W-1:0] m_x_tag;
  output wire [TAG_W-1:0] m_out_tag;
  output wire [COUNT_W-1:0] inc_rej_ovr;
  output wire [COUNT_W-1:0] inc_rej_invalid;
  output wire [COUNT_W-1:0] inc_rej_outlier;
  output wire inc_freeze;
  output wire inc_oob;
  output wire inc_acquire;
  output wire guard_acquire;
  output wire guard_last_good;
  output wire [LEVEL_W-1:0] guard_residual;
  output wire [LEVEL_W-1:0] guard_floor;
  output wire [POWER_W-1:0] guard_oob_power;

  // ---------------------------------------------------------------------------
  // Over-range history
  // ---------------------------------------------------------------------------
  // Entry h-1 holds the masked over-range vector of the block h cycles back.
  reg [HIST_DEPTH*LANES-1:0] hist_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_reg <= {HIST_DEPTH * LANES{1'b0}};
    end else begin
      hist_reg <= {hist_reg[(HIST_DEPTH-1)*LANES-1:0], res_ovr_vec & {LANES{res_blk_valid}}};
    end
  end

  wire [HOLD_W-1:0] hold_blocks = cfg_guard_ctrl[HOLD_W-1:0];

  reg [LANES-1:0] window_ovr;
  integer depth;

  always @(*) begin
    window_ovr = {LANES{1'b0}};
    for (depth = 1; depth <= HIST_DEPTH; depth = depth + 1) begin
      if (depth <= hold_blocks) begin
        window_ovr = window_ovr | hist_reg[(depth-1)*LANES+:LANES];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot qualification
  // ---------------------------------------------------------------------------
  reg [MAX_RESERVED-1:0] reject_invalid;
  reg [MAX_RESERVED-1:0] reject_ovr;
  reg [MAX_RESERVED-1:0] accept;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin
      reject_invalid[slot] = res_slot_valid[slot] & ~res_blk_valid;
      reject_ovr[slot] = res_slot_valid[slot] & res_blk_valid &
          (res_slot_ovr[slot] | res_slot_ovr_prev[slot] |
           window_ovr[res_slot_lane[slot*LANE_IDX_W+:LANE_IDX_W]]);
      accept[slot] = res_slot_valid[slot] & ~reject_invalid[slot] & ~reject_ovr[slot];
    end
  end

  function automatic [COUNT_W-1:0] count3;
    input [MAX_RESERVED-1:0] bits;
    begin
      count3 = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]};
    end
  endfunction

  // A block under a reference configuration error has its slots dropped
  // here. Every result of the qualification is masked, so such a slot reaches
  // no counter, flag or level.
  wire [MAX_RESERVED-1:0] live = {MAX_RESERVED{~res_ref_error}};
  wire [MAX_RESERVED-1:0] live_accept = accept & live;
  wire [MAX_RESERVED-1:0] live_reject_ovr = reject_ovr & live;
  wire [MAX_RESERVED-1:0] live_reject_invalid = reject_invalid & live;

  reg [MAX_RESERVED-1:0] accept_reg;
  reg [COUNT_W-1:0] rej_ovr_reg;
  reg [COUNT_W-1:0] rej_invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg      <= {MAX_RESERVED{1'b0}};
      rej_ovr_reg     <= {COUNT_W{1'b0}};
      rej_invalid_reg <= {COUNT_W{1'b0}};
    end else begin
      accept_reg      <= live_accept;
      rej_ovr_reg     <= count3(live_reject_ovr);
      rej_invalid_reg <= count3(live_reject_invalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Residual test, running residual and acquisition
  // ---------------------------------------------------------------------------
  wire acq;
  wire entry;
  wire model_change;
  wire wd_diverge;
  wire [LEVEL_W-1:0] wd_floor;
  wire [LEVEL_W-1:0] residual;
  wire rollback_event;

  mk_guard_resid u_resid (
      .clk               (clk),
      .rst_n             (rst_n),
      .nl_test           (nl_test),
      .nl_test_lane      (nl_test_lane),
      .nl_test_error     (nl_test_error),
      .cfg_mode          (cfg_mode),
      .cfg_model         (cfg_model),
      .cfg_ref_freq      (cfg_ref_freq),
      .cfg_ref_amp       (cfg_ref_amp),
      .cfg_trim_phase    (cfg_trim_phase),
      .cfg_trim_amp      (cfg_trim_amp),
      .cfg_outlier_mult  (cfg_outlier_mult[MULT_W-1:0]),
      .cfg_outlier_floor (cfg_outlier_floor[LEVEL_W-1:0]),
      .cfg_outlier_ceil  (cfg_outlier_ceil[LEVEL_W-1:0]),
      .cfg_acq_exit      (cfg_acq_exit[LEVEL_W-1:0]),
      .cfg_reject_restart(cfg_reject_restart[RUN_W-1:0]),
      .wd_diverge        (wd_diverge),
      .wd_floor          (wd_floor),
      .gd_outlier        (gd_outlier),
      .inc_rej_outlier   (inc_rej_outlier),
      .inc_acquire       (inc_acquire),
      .acq               (acq),
      .entry             (entry),
      .model_change      (model_change),
      .residual          (residual)
  );

  // ---------------------------------------------------------------------------
  // Divergence watchdog
  // ---------------------------------------------------------------------------
  mk_guard_wdog u_wdog (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_mode         (cfg_mode),
      .cfg_wdog_mult    (cfg_wdog_mult[MULT_W-1:0]),
      .cfg_wdog_window  (cfg_wdog_window[LEVEL_W-1:0]),
      .acq              (acq),
      .entry            (entry),
      .model_change     (model_change),
      .residual         (residual),
      .bank_active      (bank_active),
      .bank_a_alpha     (bank_a_alpha),
      .bank_a_beta      (bank_a_beta),
      .bank_a_phi       (bank_a_phi),
      .bank_b_alpha     (bank_b_alpha),
      .bank_b_beta      (bank_b_beta),
      .bank_b_phi       (bank_b_phi),
      .wd_diverge       (wd_diverge),
      .wd_floor         (wd_floor),
      .gd_mu_shift      (gd_mu_shift),
      .gd_last_good     (guard_last_good),
      .gd_rollback      (gd_rollback),
      .gd_rollback_alpha(gd_rollback_alpha),
      .gd_rollback_beta (gd_rollback_beta),
      .gd_rollback_phi  (gd_rollback_phi),
      .rollback_event   (rollback_event),
      .inc_freeze       (inc_freeze)
  );

  // ---------------------------------------------------------------------------
  // Out-of-band monitor
  // ---------------------------------------------------------------------------
  mk_guard_oob u_oob (
      .clk           (clk),
      .rst_n         (rst_n),
      .oob_data      (oob_data),
      .oob_tag       (oob_tag),
      .cfg_oob_thresh(cfg_oob_thresh),
      .gd_oob        (gd_oob),
      .oob_power     (guard_oob_power),
      .inc_oob       (inc_oob)
  );

  // ---------------------------------------------------------------------------
  // Event delay line
  // ---------------------------------------------------------------------------
  // Entry i shows the block that left mk_ingest in cycle c - 1 - i. Outliers
  // of that block are known from T0+15 and join it there.
  reg [GUARD_EVT_LAT-1:0] reject_line_reg;
  integer entry_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      reject_line_reg <= {GUARD_EVT_LAT{1'b0}};
    end else begin
      reject_line_reg[0] <= |(live_reject_invalid | live_reject_ovr);
      for (entry_index = 1; entry_index < GUARD_EVT_LAT; entry_index = entry_index + 1) begin
        if (entry_index == OUTLIER_AT) begin
          reject_line_reg[entry_index] <= reject_line_reg[entry_index-1] | (|gd_outlier);
        end else begin
          reject_line_reg[entry_index] <= reject_line_reg[entry_index-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gd_slot_accept          = accept_reg;
  assign inc_rej_ovr             = rej_ovr_reg;
  assign inc_rej_invalid         = rej_invalid_reg;
  assign guard_evt[EVT_REJECT]   = reject_line_reg[GUARD_EVT_LAT-1];
  assign guard_evt[EVT_OOB]      = 1'b0;
  assign guard_evt[EVT_ROLLBACK] = rollback_event;
  assign guard_evt[EVT_ACQUIRE]  = acq;
  assign guard_acquire           = acq;
  assign guard_residual          = residual;
  assign guard_floor             = wd_floor;

  // ---------------------------------------------------------------------------
  // Step backoff and block flags
  // ---------------------------------------------------------------------------
  // The flags of a block are ready exactly as it leaves stage 1, and the
  // out-of-band flag as it leaves the equalizer, so both join the passing
  // tags without a register.
  wire [TAG_W-1:0] block_flags = {{(TAG_W - TAG_EVT_W) {1'b0}}, guard_evt} << TAG_EVT_LSB;
  wire [TAG_W-1:0] oob_flag = {{(TAG_W - 1) {1'b0}}, gd_oob} << (TAG_EVT_LSB + EVT_OOB);

  assign mu_scaled = cfg_mu >> gd_mu_shift;
  assign m_x_tag   = s_x_tag | block_flags;
  assign m_out_tag = s_out_tag | oob_flag;

endmodule
