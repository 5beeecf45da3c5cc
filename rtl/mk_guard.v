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
    res_blk_valid,
    res_ovr_vec,
    cfg_guard_ctrl,
    cfg_outlier_mult,
    cfg_outlier_floor,
    cfg_outlier_ceil,
    cfg_acq_exit,
    cfg_oob_thresh,
    cfg_wdog_mult,
    cfg_wdog_window,
    cfg_reject_restart,
    oob_data,
    oob_tag,
    gd_slot_accept,
    guard_evt,
    inc_rej_ovr,
    inc_rej_invalid,
    inc_rej_outlier,
    inc_freeze,
    inc_oob,
    guard_acquire
);

  `include "mk_defs.vh"

  localparam integer HIST_DEPTH = 15;
  localparam integer HOLD_W = 4;
  localparam integer COUNT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [MAX_RESERVED-1:0] res_slot_valid;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] res_slot_lane;
  input wire [MAX_RESERVED-1:0] res_slot_ovr;
  input wire [MAX_RESERVED-1:0] res_slot_ovr_prev;
  input wire res_blk_valid;
  input wire [LANES-1:0] res_ovr_vec;

  // GUARD_CTRL bits above the hold field and the registers of the outlier
  // test, acquisition, out-of-band monitor and watchdog are not used yet.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] cfg_guard_ctrl;
  input wire [31:0] cfg_outlier_mult;
  input wire [31:0] cfg_outlier_floor;
  input wire [31:0] cfg_outlier_ceil;
  input wire [31:0] cfg_acq_exit;
  input wire [31:0] cfg_oob_thresh;
  input wire [31:0] cfg_wdog_mult;
  input wire [31:0] cfg_wdog_window;
  input wire [31:0] cfg_reject_restart;
  input wire [LANES*X_W-1:0] oob_data;
  input wire [TAG_W-1:0] oob_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [MAX_RESERVED-1:0] gd_slot_accept;
  output wire [TAG_EVT_W-1:0] guard_evt;
  output wire [COUNT_W-1:0] inc_rej_ovr;
  output wire [COUNT_W-1:0] inc_rej_invalid;
  output wire [COUNT_W-1:0] inc_rej_outlier;
  output wire inc_freeze;
  output wire inc_oob;
  output wire guard_acquire;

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

  reg [MAX_RESERVED-1:0] accept_reg;
  reg [COUNT_W-1:0] rej_ovr_reg;
  reg [COUNT_W-1:0] rej_invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg      <= {MAX_RESERVED{1'b0}};
      rej_ovr_reg     <= {COUNT_W{1'b0}};
      rej_invalid_reg <= {COUNT_W{1'b0}};
    end else begin
      accept_reg      <= accept;
      rej_ovr_reg     <= count3(reject_ovr);
      rej_invalid_reg <= count3(reject_invalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Event delay line
  // ---------------------------------------------------------------------------
  reg [GUARD_EVT_LAT-1:0] reject_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reject_line_reg <= {GUARD_EVT_LAT{1'b0}};
    end else begin
      reject_line_reg <= {reject_line_reg[GUARD_EVT_LAT-2:0], |(reject_invalid | reject_ovr)};
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gd_slot_accept  = accept_reg;
  assign inc_rej_ovr     = rej_ovr_reg;
  assign inc_rej_invalid = rej_invalid_reg;
  assign guard_evt       = {{TAG_EVT_W - 1{1'b0}}, reject_line_reg[GUARD_EVT_LAT-1]};

  // Outlier test, acquisition, out-of-band monitor and watchdog not built
  assign inc_rej_outlier = {COUNT_W{1'b0}};
  assign inc_freeze      = 1'b0;
  assign inc_oob         = 1'b0;
  assign guard_acquire   = 1'b0;

endmodule
