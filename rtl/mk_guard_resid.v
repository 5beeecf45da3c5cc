// =============================================================================
// mk_guard_resid.v : residual test, running residual and acquisition
// =============================================================================

module mk_guard_resid (
    clk,
    rst_n,
    nl_test,
    nl_test_lane,
    nl_test_error,
    cfg_mode,
    cfg_model,
    cfg_ref_freq,
    cfg_ref_amp,
    cfg_trim_phase,
    cfg_trim_amp,
    cfg_outlier_mult,
    cfg_outlier_floor,
    cfg_outlier_ceil,
    cfg_acq_exit,
    cfg_reject_restart,
    wd_diverge,
    wd_floor,
    gd_outlier,
    inc_rej_outlier,
    inc_acquire,
    acq,
    entry,
    model_change,
    residual
);

  `include "mk_defs.vh"

  localparam integer COUNT_W = 2;
  localparam integer ERR_W = 24;
  localparam integer LEVEL_W = 24;
  localparam integer MEAN_W = 30;
  localparam integer MEAN_SHIFT = 6;
  localparam integer MULT_W = 8;
  localparam integer THR_W = 28;
  localparam integer PRODUCT_W = MEAN_W + MULT_W;
  localparam integer THR_SHIFT = 10;
  localparam integer RUN_W = 8;
  localparam integer AMP_W = 12;
  localparam integer TRIM_AMP_W = 18;

  localparam [MEAN_W-1:0] MEAN_INIT = 30'h2000_0000;
  localparam [RUN_W-1:0] RUN_MAX = 8'hFF;

  input wire clk;
  input wire rst_n;
  input wire [MAX_RESERVED-1:0] nl_test;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] nl_test_lane;
  input wire [MAX_RESERVED*ERR_W-1:0] nl_test_error;
  input wire [1:0] cfg_mode;
  input wire cfg_model;
  input wire [PHASE_W-1:0] cfg_ref_freq;
  input wire [AMP_W-1:0] cfg_ref_amp;
  input wire [PHASE_W-1:0] cfg_trim_phase;
  input wire [TRIM_AMP_W-1:0] cfg_trim_amp;
  input wire [MULT_W-1:0] cfg_outlier_mult;
  input wire [LEVEL_W-1:0] cfg_outlier_floor;
  input wire [LEVEL_W-1:0] cfg_outlier_ceil;
  input wire [LEVEL_W-1:0] cfg_acq_exit;
  input wire [RUN_W-1:0] cfg_reject_restart;
  input wire wd_diverge;
  input wire [LEVEL_W-1:0] wd_floor;
  output wire [MAX_RESERVED-1:0] gd_outlier;
  output wire [COUNT_W-1:0] inc_rej_outlier;
  output wire inc_acquire;
  output wire acq;
  output wire entry;
  output wire model_change;
  output wire [LEVEL_W-1:0] residual;

  function automatic [COUNT_W-1:0] count3;
    input [MAX_RESERVED-1:0] bits;
    begin
      count3 = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]};
    end
  endfunction

  reg                                 acq_reg;
  reg        [            MEAN_W-1:0] mean_reg;
  reg        [             THR_W-1:0] thr_reg;
  reg        [             RUN_W-1:0] run_reg     [0:LANES-1];

  // ---------------------------------------------------------------------------
  // Residual test in T0+14
  // ---------------------------------------------------------------------------
  reg        [      MAX_RESERVED-1:0] outlier;
  reg        [      MAX_RESERVED-1:0] accept;
  reg        [      MAX_RESERVED-1:0] restart_hit;
  reg        [MAX_RESERVED*ERR_W-1:0] magnitude;
  reg signed [             ERR_W-1:0] error;
  reg        [             ERR_W-1:0] size;
  reg        [               ERR_W:0] folded;
  reg                                 over_ceil;
  reg                                 over_floor;
  reg                                 over_thr;
  reg        [        LANE_IDX_W-1:0] lane;
  reg        [               RUN_W:0] run_next;
  integer                             slot;

  always @(*) begin
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin
      error = nl_test_error[slot*ERR_W+:ERR_W];
      lane = nl_test_lane[slot*LANE_IDX_W+:LANE_IDX_W];
      size = error[ERR_W-1] ? -error : error;
      magnitude[slot*ERR_W+:ERR_W] = size;

      // Compare the ones' complement of the error, with its sign as a half
      // LSB, in place of |error|. The order is the same, and the carry chain
      // of the negation stays off the path into the watchdog.
      folded = {error ^ {ERR_W{error[ERR_W-1]}}, error[ERR_W-1]};
      over_ceil = folded > {cfg_outlier_ceil, 1'b0};
      over_floor = folded > {cfg_outlier_floor, 1'b0};
      over_thr = {{THR_W - ERR_W{1'b0}}, folded} > {thr_reg, 1'b0};

      outlier[slot] = nl_test[slot] & (
          ((cfg_outlier_ceil != {LEVEL_W{1'b0}}) && over_ceil) ||
          (!acq_reg && (cfg_outlier_mult != {MULT_W{1'b0}}) && over_thr && over_floor));
      accept[slot] = nl_test[slot] & ~outlier[slot];

      run_next = {1'b0, run_reg[lane]} + 1'b1;
      restart_hit[slot] = outlier[slot] && (run_next >= {1'b0, cfg_reject_restart});
    end
  end

  wire restart = (cfg_reject_restart != {RUN_W{1'b0}}) && !acq_reg && (|restart_hit);

  // ---------------------------------------------------------------------------
  // Entry conditions
  // ---------------------------------------------------------------------------
  reg started_reg;
  reg model_prev_reg;
  reg auto_prev_reg;
  reg [PHASE_W-1:0] ref_freq_prev_reg;
  reg [AMP_W-1:0] ref_amp_prev_reg;
  reg [PHASE_W-1:0] trim_phase_prev_reg;
  reg [TRIM_AMP_W-1:0] trim_amp_prev_reg;

  wire mode_auto = (cfg_mode == MODE_AUTO);

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg         <= 1'b0;
      model_prev_reg      <= 1'b0;
      auto_prev_reg       <= 1'b0;
      ref_freq_prev_reg   <= {PHASE_W{1'b0}};
      ref_amp_prev_reg    <= {AMP_W{1'b0}};
      trim_phase_prev_reg <= {PHASE_W{1'b0}};
      trim_amp_prev_reg   <= {TRIM_AMP_W{1'b0}};
    end else begin
      started_reg         <= 1'b1;
      model_prev_reg      <= cfg_model;
      auto_prev_reg       <= mode_auto;
      ref_freq_prev_reg   <= cfg_ref_freq;
      ref_amp_prev_reg    <= cfg_ref_amp;
      trim_phase_prev_reg <= cfg_trim_phase;
      trim_amp_prev_reg   <= cfg_trim_amp;
    end
  end

  wire reference_change = (cfg_ref_freq != ref_freq_prev_reg) ||
      (cfg_ref_amp != ref_amp_prev_reg) || (cfg_trim_phase != trim_phase_prev_reg) ||
      (cfg_trim_amp != trim_amp_prev_reg);

  assign model_change = started_reg && (cfg_model != model_prev_reg);
  assign entry = restart || model_change ||
      (started_reg && (reference_change || (mode_auto && !auto_prev_reg)));

  // ---------------------------------------------------------------------------
  // Consecutive outliers per sub-ADC
  // ---------------------------------------------------------------------------
  integer index;
  integer test;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < LANES; index = index + 1) begin
        run_reg[index] <= {RUN_W{1'b0}};
      end
    end else if (entry) begin
      for (index = 0; index < LANES; index = index + 1) begin
        run_reg[index] <= {RUN_W{1'b0}};
      end
    end else if (!acq_reg) begin
      for (test = 0; test < MAX_RESERVED; test = test + 1) begin
        if (outlier[test]) begin
          if (run_reg[nl_test_lane[test*LANE_IDX_W+:LANE_IDX_W]] != RUN_MAX) begin
            run_reg[nl_test_lane[test*LANE_IDX_W+:LANE_IDX_W]] <=
                run_reg[nl_test_lane[test*LANE_IDX_W+:LANE_IDX_W]] + 1'b1;
          end
        end else if (accept[test]) begin
          run_reg[nl_test_lane[test*LANE_IDX_W+:LANE_IDX_W]] <= {RUN_W{1'b0}};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decisions to the loop and the counters
  // ---------------------------------------------------------------------------
  reg [MAX_RESERVED-1:0] outlier_reg;
  reg [MAX_RESERVED-1:0] accept_reg;
  reg [MAX_RESERVED*ERR_W-1:0] magnitude_reg;
  reg [COUNT_W-1:0] outlier_count_reg;
  reg acquire_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      outlier_reg       <= {MAX_RESERVED{1'b0}};
      accept_reg        <= {MAX_RESERVED{1'b0}};
      outlier_count_reg <= {COUNT_W{1'b0}};
      acquire_reg       <= 1'b0;
    end else begin
      outlier_reg       <= outlier;
      accept_reg        <= accept;
      outlier_count_reg <= count3(outlier);
      acquire_reg       <= entry;
    end
  end

  always @(posedge clk) begin
    magnitude_reg <= magnitude;
  end

  // ---------------------------------------------------------------------------
  // Running residual and threshold
  // ---------------------------------------------------------------------------
  // M - n * (M >> 6) + S is summed as carry-save rows with one final add, a
  // negated step row and an accepted magnitude row for each slot. The result
  // is taken modulo 2^30 because M stays below 2^30.
  localparam integer MEAN_ROWS = 2 * MAX_RESERVED + 2;

  wire [          MEAN_W-1:0] mean_step = mean_reg >> MEAN_SHIFT;
  wire [MEAN_ROWS*MEAN_W-1:0] mean_rows;
  wire [          MEAN_W-1:0] mean_sum;
  wire [          MEAN_W-1:0] mean_carry;

  genvar row;
  generate
    for (row = 0; row < MAX_RESERVED; row = row + 1) begin : g_mean_row
      assign mean_rows[(2*row)*MEAN_W+:MEAN_W] = ~(mean_step &{MEAN_W{accept_reg[row]}});
      assign mean_rows[(2*row+1)*MEAN_W+:MEAN_W] = {
        {MEAN_W - ERR_W{1'b0}}, magnitude_reg[row*ERR_W+:ERR_W] & {ERR_W{accept_reg[row]}}
      };
    end
  endgenerate

  assign mean_rows[(2*MAX_RESERVED)*MEAN_W+:MEAN_W]   = mean_reg;

  // The constant row holds the +1 of each negated step row.
  assign mean_rows[(2*MAX_RESERVED+1)*MEAN_W+:MEAN_W] = MAX_RESERVED[MEAN_W-1:0];

  mk_gsi_csa #(
      .ROWS (MEAN_ROWS),
      .WIDTH(MEAN_W)
  ) u_mean (
      .s_rows (mean_rows),
      .m_sum  (mean_sum),
      .m_carry(mean_carry)
  );

  wire [MEAN_W-1:0] mean_next = mean_sum + mean_carry;

  // The threshold drops the low product bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] thr_product = mean_reg * cfg_outlier_mult;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      mean_reg <= MEAN_INIT;
      thr_reg  <= {THR_W{1'b0}};
    end else begin
      if (entry) begin
        mean_reg <= MEAN_INIT;
      end else if (wd_diverge) begin
        mean_reg <= {wd_floor, {MEAN_SHIFT{1'b0}}};
      end else begin
        mean_reg <= mean_next;
      end
      thr_reg <= thr_product[THR_SHIFT+:THR_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Acquisition state
  // ---------------------------------------------------------------------------
  wire [LEVEL_W-1:0] level = mean_reg[MEAN_SHIFT+:LEVEL_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_reg <= 1'b1;
    end else if (entry) begin
      acq_reg <= 1'b1;
    end else if (level < cfg_acq_exit) begin
      acq_reg <= 1'b0;
    end
  end

  assign gd_outlier      = outlier_reg;
  assign inc_rej_outlier = outlier_count_reg;
  assign inc_acquire     = acquire_reg;
  assign acq             = acq_reg;
  assign residual        = level;

endmodule
