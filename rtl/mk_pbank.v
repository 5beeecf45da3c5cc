// =============================================================================
// mk_pbank.v : double-buffered parameter banks and commit pipeline
// =============================================================================

module mk_pbank (
    clk,
    rst_n,
    cfg_mode,
    cfg_model,
    cfg_cm_remove,
    cfg_commit_interval,
    cfg_stage_alpha,
    cfg_stage_beta,
    cfg_stage_phi,
    cmd_commit,
    est_alpha,
    est_beta,
    est_phi,
    gd_rollback,
    gd_rollback_alpha,
    gd_rollback_beta,
    gd_rollback_phi,
    est_load,
    est_load_alpha,
    est_load_beta,
    est_load_phi,
    bank_active,
    bank_model,
    bank_a_g,
    bank_a_o,
    bank_a_hinv,
    bank_a_hp1,
    bank_a_hp2,
    bank_a_hp3,
    bank_a_alpha,
    bank_a_beta,
    bank_a_phi,
    bank_b_g,
    bank_b_o,
    bank_b_hinv,
    bank_b_hp1,
    bank_b_hp2,
    bank_b_hp3,
    bank_b_alpha,
    bank_b_beta,
    bank_b_phi,
    commit_pending,
    inc_commit
);

  // verilator lint_off UNUSEDPARAM
  `include "mk_defs.vh"
  `include "mk_coeffs.vh"
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------------------
  // Local widths and constants
  // ---------------------------------------------------------------------------
  localparam integer INTERVAL_W = 20;
  localparam integer HOLDOFF_W = 8;
  localparam integer ITEM_W = 5;
  localparam integer HALF_W = PAR_W / 2;
  localparam integer HALF_SUM_W = HALF_W + 4;
  localparam integer SUM_W = PAR_W + 4;
  localparam integer DIV_W = PAR_W - 1;  // divider operands, 2^21 to 2^23
  localparam integer QUO_W = 20;
  localparam integer Q1_W = 21;  // phi - mean phi, |q1| <= 2*PHI_LIMIT
  localparam integer Q2_W = 19;
  localparam integer Q3_W = 17;
  localparam integer TERM_W = 25;
  localparam integer SIDE_W = ITEM_W + Q1_W + Q2_W + Q3_W;
  localparam integer O_PROD_W = PAR_W + G_W + 1;
  localparam integer HP1_FULL_W = HINV_W + Q1_W - 18;
  localparam integer HP2_FULL_W = HINV_W + Q2_W - 18;
  localparam integer HP3_FULL_W = HINV_W + Q3_W - 18;
  localparam integer SPLIT_W = 10;  // low part of q in the first product cycle
  localparam integer LOW_W = HINV_W + SPLIT_W + 1;
  localparam integer Q1_HIGH_W = Q1_W - SPLIT_W;
  localparam integer Q2_HIGH_W = Q2_W - SPLIT_W;
  localparam integer Q3_HIGH_W = Q3_W - SPLIT_W;
  localparam integer HIGH1_W = HINV_W + Q1_W - SPLIT_W;
  localparam integer HIGH2_W = HINV_W + Q2_W - SPLIT_W;
  localparam integer HIGH3_W = HINV_W + Q3_W - SPLIT_W;

  localparam [INTERVAL_W-1:0] MIN_INTERVAL = 20'd128;
  localparam [HOLDOFF_W-1:0] HOLDOFF_LOAD = BANK_HOLDOFF[HOLDOFF_W-1:0];
  localparam [DIV_W-1:0] ONE_Q22 = 23'h40_0000;
  localparam [G_W-1:0] ONE_Q18 = 20'h4_0000;
  localparam [O_W-1:0] O_RESET = 30'h1000;
  localparam [ITEM_W-1:0] LAST_ITEM = 5'd31;

  localparam signed [PAR_W-1:0] ALPHA_MAX = ALPHA_LIMIT[PAR_W-1:0];
  localparam signed [PAR_W-1:0] BETA_MAX = BETA_LIMIT[PAR_W-1:0];
  localparam signed [PAR_W-1:0] PHI_MAX = PHI_LIMIT[PAR_W-1:0];

  // Centre taps of the subfilters
  localparam signed [COEF_W-1:0] K1_TIMING = VDF_T_C1[VDF_HALF*COEF_W+:COEF_W];
  localparam signed [COEF_W-1:0] K2_TIMING = VDF_T_C2[VDF_HALF*COEF_W+:COEF_W];
  localparam signed [COEF_W-1:0] K3_TIMING = VDF_T_C3[VDF_HALF*COEF_W+:COEF_W];
  localparam signed [COEF_W-1:0] K1_BANDWIDTH = VDF_B_C1[VDF_HALF*COEF_W+:COEF_W];
  localparam signed [COEF_W-1:0] K2_BANDWIDTH = VDF_B_C2[VDF_HALF*COEF_W+:COEF_W];
  localparam signed [COEF_W-1:0] K3_BANDWIDTH = VDF_B_C3[VDF_HALF*COEF_W+:COEF_W];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [1:0] cfg_mode;
  input wire cfg_model;
  input wire cfg_cm_remove;
  input wire [INTERVAL_W-1:0] cfg_commit_interval;
  input wire [LANES*PAR_W-1:0] cfg_stage_alpha;
  input wire [LANES*PAR_W-1:0] cfg_stage_beta;
  input wire [LANES*PAR_W-1:0] cfg_stage_phi;
  input wire cmd_commit;
  input wire [LANES*PAR_W-1:0] est_alpha;
  input wire [LANES*PAR_W-1:0] est_beta;
  input wire [LANES*PAR_W-1:0] est_phi;
  input wire gd_rollback;
  input wire [LANES*PAR_W-1:0] gd_rollback_alpha;
  input wire [LANES*PAR_W-1:0] gd_rollback_beta;
  input wire [LANES*PAR_W-1:0] gd_rollback_phi;
  output wire est_load;
  output wire [LANES*PAR_W-1:0] est_load_alpha;
  output wire [LANES*PAR_W-1:0] est_load_beta;
  output wire [LANES*PAR_W-1:0] est_load_phi;
  output wire bank_active;
  output wire bank_model;
  output wire [LANES*G_W-1:0] bank_a_g;
  output wire [LANES*O_W-1:0] bank_a_o;
  output wire [LANES*HINV_W-1:0] bank_a_hinv;
  output wire [LANES*HP1_W-1:0] bank_a_hp1;
  output wire [LANES*HP2_W-1:0] bank_a_hp2;
  output wire [LANES*HP3_W-1:0] bank_a_hp3;
  output wire [LANES*PAR_W-1:0] bank_a_alpha;
  output wire [LANES*PAR_W-1:0] bank_a_beta;
  output wire [LANES*PAR_W-1:0] bank_a_phi;
  output wire [LANES*G_W-1:0] bank_b_g;
  output wire [LANES*O_W-1:0] bank_b_o;
  output wire [LANES*HINV_W-1:0] bank_b_hinv;
  output wire [LANES*HP1_W-1:0] bank_b_hp1;
  output wire [LANES*HP2_W-1:0] bank_b_hp2;
  output wire [LANES*HP3_W-1:0] bank_b_hp3;
  output wire [LANES*PAR_W-1:0] bank_b_alpha;
  output wire [LANES*PAR_W-1:0] bank_b_beta;
  output wire [LANES*PAR_W-1:0] bank_b_phi;
  output wire commit_pending;
  output wire inc_commit;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function [PAR_W-1:0] clamp_par;
    input [PAR_W-1:0] value;
    input [PAR_W-1:0] limit;
    begin
      if ($signed(value) > $signed(limit)) begin
        clamp_par = limit;
      end else if ($signed(value) < -$signed(limit)) begin
        clamp_par = -limit;
      end else begin
        clamp_par = value;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commit control
  // ---------------------------------------------------------------------------
  reg                   pending_reg;
  reg                   busy_reg;
  reg  [ HOLDOFF_W-1:0] holdoff_reg;
  reg  [INTERVAL_W-1:0] timer_reg;
  reg                   started_model_reg;
  reg                   active_reg;
  reg                   active_model_reg;
  reg                   inc_commit_reg;
  reg                   target_reg;
  reg                   commit_model_reg;
  reg                   commit_cm_reg;
  reg                   mean_reg;
  reg                   mean_total_reg;
  reg                   issue_reg;
  reg  [    ITEM_W-1:0] issue_item_reg;
  reg                   flip;

  wire [INTERVAL_W-1:0] interval;
  wire                  timer_hit;
  wire                  request;
  wire                  start;
  wire                  manual_source;

  assign interval = (cfg_commit_interval < MIN_INTERVAL) ? MIN_INTERVAL : cfg_commit_interval;
  assign timer_hit = (cfg_mode == MODE_AUTO) && ({1'b0, timer_reg} + 1'b1 >= {1'b0, interval});
  // No commit starts with a rollback load, so a pending one snapshots the
  // rolled-back state.
  assign start = pending_reg && !busy_reg && (holdoff_reg == {HOLDOFF_W{1'b0}}) && !gd_rollback;
  assign request       = timer_hit || cmd_commit || gd_rollback ||
                         ((cfg_model != started_model_reg) && !start);
  assign manual_source = (cfg_mode == MODE_MANUAL) || (cfg_mode == MODE_OFF);

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg         <= {INTERVAL_W{1'b0}};
      pending_reg       <= 1'b0;
      busy_reg          <= 1'b0;
      holdoff_reg       <= {HOLDOFF_W{1'b0}};
      started_model_reg <= 1'b0;
      active_reg        <= 1'b0;
      active_model_reg  <= 1'b0;
      inc_commit_reg    <= 1'b0;
      target_reg        <= 1'b0;
      commit_model_reg  <= 1'b0;
      commit_cm_reg     <= 1'b0;
      mean_reg          <= 1'b0;
      mean_total_reg    <= 1'b0;
      issue_reg         <= 1'b0;
      issue_item_reg    <= {ITEM_W{1'b0}};
    end else begin
      // Auto commit timer
      if (cfg_mode != MODE_AUTO || timer_hit) begin
        timer_reg <= {INTERVAL_W{1'b0}};
      end else begin
        timer_reg <= timer_reg + 1'b1;
      end

      pending_reg <= request || (pending_reg && !start);

      if (holdoff_reg != {HOLDOFF_W{1'b0}}) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end

      // Start
      if (start) begin
        busy_reg          <= 1'b1;
        started_model_reg <= cfg_model;
        target_reg        <= !active_reg;
        commit_model_reg  <= cfg_model;
        commit_cm_reg     <= cfg_cm_remove;
      end
      mean_reg       <= start;
      mean_total_reg <= mean_reg;

      // Item issue
      if (mean_reg) begin
        issue_reg      <= 1'b1;
        issue_item_reg <= {ITEM_W{1'b0}};
      end else if (issue_reg) begin
        issue_reg      <= (issue_item_reg != LAST_ITEM);
        issue_item_reg <= issue_item_reg + 1'b1;
      end

      // Flip after the last item is written
      inc_commit_reg <= flip;
      if (flip) begin
        busy_reg         <= 1'b0;
        holdoff_reg      <= HOLDOFF_LOAD;
        active_reg       <= target_reg;
        active_model_reg <= commit_model_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot source
  // ---------------------------------------------------------------------------
  wire [LANES*PAR_W-1:0] snap_alpha;
  wire [LANES*PAR_W-1:0] snap_beta;
  wire [LANES*PAR_W-1:0] snap_phi;
  wire [LANES*PAR_W-1:0] staged_alpha;
  wire [LANES*PAR_W-1:0] staged_beta;
  wire [LANES*PAR_W-1:0] staged_phi;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_snap
      wire [PAR_W-1:0] stage_alpha;
      wire [PAR_W-1:0] stage_beta;
      wire [PAR_W-1:0] stage_phi;
      wire [PAR_W-1:0] live_alpha;
      wire [PAR_W-1:0] live_beta;
      wire [PAR_W-1:0] live_phi;

      assign stage_alpha = clamp_par(cfg_stage_alpha[lane*PAR_W+:PAR_W], ALPHA_MAX);
      assign stage_beta = clamp_par(cfg_stage_beta[lane*PAR_W+:PAR_W], BETA_MAX);
      assign stage_phi = clamp_par(cfg_stage_phi[lane*PAR_W+:PAR_W], PHI_MAX);
      assign live_alpha = clamp_par(est_alpha[lane*PAR_W+:PAR_W], ALPHA_MAX);
      assign live_beta = clamp_par(est_beta[lane*PAR_W+:PAR_W], BETA_MAX);
      assign live_phi = clamp_par(est_phi[lane*PAR_W+:PAR_W], PHI_MAX);

      assign staged_alpha[lane*PAR_W+:PAR_W] = stage_alpha;
      assign staged_beta[lane*PAR_W+:PAR_W] = stage_beta;
      assign staged_phi[lane*PAR_W+:PAR_W] = stage_phi;
      assign snap_alpha[lane*PAR_W+:PAR_W] = manual_source ? stage_alpha : live_alpha;
      assign snap_beta[lane*PAR_W+:PAR_W] = manual_source ? stage_beta : live_beta;
      assign snap_phi[lane*PAR_W+:PAR_W] = manual_source ? stage_phi : live_phi;
    end
  endgenerate

  // Without a rollback the load buses carry the clamped staging values in
  // every cycle, so the mode stays off this port path. est_load marks the
  // cycles in which they are read.
  assign est_load       = (start && manual_source) || gd_rollback;
  assign est_load_alpha = gd_rollback ? gd_rollback_alpha : staged_alpha;
  assign est_load_beta  = gd_rollback ? gd_rollback_beta : staged_beta;
  assign est_load_phi   = gd_rollback ? gd_rollback_phi : staged_phi;

  // ---------------------------------------------------------------------------
  // Bank storage
  // ---------------------------------------------------------------------------
  wire                   write_valid;
  wire [     ITEM_W-1:0] write_item;
  wire [        G_W-1:0] write_quo;
  wire [        O_W-1:0] write_o;
  wire [      HP1_W-1:0] write_hp1;
  wire [      HP2_W-1:0] write_hp2;
  wire [      HP3_W-1:0] write_hp3;

  wire [LANES*PAR_W-1:0] raw_alpha   [0:1];
  wire [LANES*PAR_W-1:0] raw_beta    [0:1];
  wire [LANES*PAR_W-1:0] raw_phi     [0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg [LANES*PAR_W-1:0]  alpha_reg;
      reg [LANES*PAR_W-1:0]  beta_reg;
      reg [LANES*PAR_W-1:0]  phi_reg;
      reg [LANES*G_W-1:0]    g_reg;
      reg [LANES*O_W-1:0]    o_reg;
      reg [LANES*HINV_W-1:0] hinv_reg;
      reg [LANES*HP1_W-1:0]  hp1_reg;
      reg [LANES*HP2_W-1:0]  hp2_reg;
      reg [LANES*HP3_W-1:0]  hp3_reg;

      wire write_raw;
      wire write_derived;

      assign write_raw     = start && (active_reg != bank);
      assign write_derived = write_valid && (target_reg == bank);

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_entry
        wire write_gain;
        wire write_filter;

        assign write_gain   = write_derived && (write_item == 2 * lane);
        assign write_filter = write_derived && (write_item == 2 * lane + 1);

        // The banks are control state, so reset loads the terms of zero
        // parameters.
        always @(posedge clk) begin
          if (!rst_n) begin
            alpha_reg[lane*PAR_W+:PAR_W]  <= {PAR_W{1'b0}};
            beta_reg[lane*PAR_W+:PAR_W]   <= {PAR_W{1'b0}};
            phi_reg[lane*PAR_W+:PAR_W]    <= {PAR_W{1'b0}};
            g_reg[lane*G_W+:G_W]          <= ONE_Q18;
            o_reg[lane*O_W+:O_W]          <= O_RESET;
            hinv_reg[lane*HINV_W+:HINV_W] <= ONE_Q18;
            hp1_reg[lane*HP1_W+:HP1_W]    <= {HP1_W{1'b0}};
            hp2_reg[lane*HP2_W+:HP2_W]    <= {HP2_W{1'b0}};
            hp3_reg[lane*HP3_W+:HP3_W]    <= {HP3_W{1'b0}};
          end else begin
            if (write_raw) begin
              alpha_reg[lane*PAR_W+:PAR_W] <= snap_alpha[lane*PAR_W+:PAR_W];
              beta_reg[lane*PAR_W+:PAR_W]  <= snap_beta[lane*PAR_W+:PAR_W];
              phi_reg[lane*PAR_W+:PAR_W]   <= snap_phi[lane*PAR_W+:PAR_W];
            end
            if (write_gain) begin
              g_reg[lane*G_W+:G_W] <= write_quo;
              o_reg[lane*O_W+:O_W] <= write_o;
            end
            if (write_filter) begin
              hinv_reg[lane*HINV_W+:HINV_W] <= write_quo;
              hp1_reg[lane*HP1_W+:HP1_W]    <= write_hp1;
              hp2_reg[lane*HP2_W+:HP2_W]    <= write_hp2;
              hp3_reg[lane*HP3_W+:HP3_W]    <= write_hp3;
            end
          end
        end
      end

      assign raw_alpha[bank] = alpha_reg;
      assign raw_beta[bank]  = beta_reg;
      assign raw_phi[bank]   = phi_reg;
    end
  endgenerate

  assign bank_a_alpha   = g_bank[0].alpha_reg;
  assign bank_a_beta    = g_bank[0].beta_reg;
  assign bank_a_phi     = g_bank[0].phi_reg;
  assign bank_a_g       = g_bank[0].g_reg;
  assign bank_a_o       = g_bank[0].o_reg;
  assign bank_a_hinv    = g_bank[0].hinv_reg;
  assign bank_a_hp1     = g_bank[0].hp1_reg;
  assign bank_a_hp2     = g_bank[0].hp2_reg;
  assign bank_a_hp3     = g_bank[0].hp3_reg;
  assign bank_b_alpha   = g_bank[1].alpha_reg;
  assign bank_b_beta    = g_bank[1].beta_reg;
  assign bank_b_phi     = g_bank[1].phi_reg;
  assign bank_b_g       = g_bank[1].g_reg;
  assign bank_b_o       = g_bank[1].o_reg;
  assign bank_b_hinv    = g_bank[1].hinv_reg;
  assign bank_b_hp1     = g_bank[1].hp1_reg;
  assign bank_b_hp2     = g_bank[1].hp2_reg;
  assign bank_b_hp3     = g_bank[1].hp3_reg;

  assign bank_active    = active_reg;
  assign bank_model     = active_model_reg;
  assign commit_pending = pending_reg || busy_reg;
  assign inc_commit     = inc_commit_reg;

  // ---------------------------------------------------------------------------
  // Mean removal
  // ---------------------------------------------------------------------------
  wire [LANES*PAR_W-1:0] target_alpha;
  wire [LANES*PAR_W-1:0] target_beta;
  wire [LANES*PAR_W-1:0] target_phi;

  assign target_alpha = raw_alpha[target_reg];
  assign target_beta  = raw_beta[target_reg];
  assign target_phi   = raw_phi[target_reg];

  // Half sums in S+1, total in S+2
  // The low and high halves of the 16 values are summed apart, so that each
  // carry chain in S+1 spans only half a word.
  reg        [HALF_SUM_W-1:0] beta_low;
  reg        [HALF_SUM_W-1:0] phi_low;
  reg signed [HALF_SUM_W-1:0] beta_high;
  reg signed [HALF_SUM_W-1:0] phi_high;
  reg        [HALF_SUM_W-1:0] beta_low_reg;
  reg        [HALF_SUM_W-1:0] phi_low_reg;
  reg signed [HALF_SUM_W-1:0] beta_high_reg;
  reg signed [HALF_SUM_W-1:0] phi_high_reg;
  integer                     index;

  always @(*) begin
    beta_low  = {HALF_SUM_W{1'b0}};
    phi_low   = {HALF_SUM_W{1'b0}};
    beta_high = {HALF_SUM_W{1'b0}};
    phi_high  = {HALF_SUM_W{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      beta_low = beta_low + {{(HALF_SUM_W - HALF_W) {1'b0}}, target_beta[index*PAR_W+:HALF_W]};
      phi_low = phi_low + {{(HALF_SUM_W - HALF_W) {1'b0}}, target_phi[index*PAR_W+:HALF_W]};
      beta_high = beta_high + {{(HALF_SUM_W - HALF_W) {target_beta[index*PAR_W+PAR_W-1]}},
                               target_beta[index*PAR_W+HALF_W+:HALF_W]};
      phi_high = phi_high + {{(HALF_SUM_W - HALF_W) {target_phi[index*PAR_W+PAR_W-1]}},
                             target_phi[index*PAR_W+HALF_W+:HALF_W]};
    end
  end

  always @(posedge clk) begin
    if (mean_reg) begin
      beta_low_reg  <= beta_low;
      phi_low_reg   <= phi_low;
      beta_high_reg <= beta_high;
      phi_high_reg  <= phi_high;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] beta_sum;
  wire signed [SUM_W-1:0] phi_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign beta_sum = $signed(
      {beta_high_reg, {HALF_W{1'b0}}}
  ) + $signed(
      {{(SUM_W - HALF_SUM_W) {1'b0}}, beta_low_reg}
  );
  assign phi_sum = $signed(
      {phi_high_reg, {HALF_W{1'b0}}}
  ) + $signed(
      {{(SUM_W - HALF_SUM_W) {1'b0}}, phi_low_reg}
  );

  // verilator lint_off UNUSEDSIGNAL
  reg signed [PAR_W-1:0] beta_mean_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [PAR_W-1:0] phi_mean_reg;

  // Item 0 enters in S+2 and reads pm before it is formed. A gain item never
  // uses q1, so only items from 1 on need the new pm. Reset keeps the value
  // that item 0 reads known.
  always @(posedge clk) begin
    if (!rst_n) begin
      beta_mean_reg <= {PAR_W{1'b0}};
      phi_mean_reg  <= {PAR_W{1'b0}};
    end else if (mean_total_reg) begin
      beta_mean_reg <= commit_cm_reg ? beta_sum[SUM_W-1:4] : {PAR_W{1'b0}};
      phi_mean_reg  <= (commit_cm_reg && !commit_model_reg) ? phi_sum[SUM_W-1:4] : {PAR_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Front end: phi powers and h(0, phi')
  // ---------------------------------------------------------------------------
  wire [      3:0] issue_lane;
  // verilator lint_off UNUSEDSIGNAL
  wire [PAR_W-1:0] issue_beta;
  // verilator lint_on UNUSEDSIGNAL
  wire [PAR_W-1:0] issue_phi;

  assign issue_lane = issue_item_reg[ITEM_W-1:1];
  assign issue_beta = target_beta[issue_lane*PAR_W+:PAR_W];
  assign issue_phi  = target_phi[issue_lane*PAR_W+:PAR_W];

  // Stage F0: phi' and the gain divisor
  reg                      f1_valid_reg;
  reg         [ITEM_W-1:0] f1_item_reg;
  reg signed  [  Q1_W-1:0] f1_q1_reg;
  reg         [ DIV_W-1:0] f1_den_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire signed [   PAR_W:0] issue_q1;
  // verilator lint_on UNUSEDSIGNAL
  assign issue_q1 = $signed(
      {issue_phi[PAR_W-1], issue_phi}
  ) - $signed(
      {phi_mean_reg[PAR_W-1], phi_mean_reg}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= issue_reg;
    end
  end

  always @(posedge clk) begin
    f1_item_reg <= issue_item_reg;
    f1_q1_reg   <= issue_q1[Q1_W-1:0];
    f1_den_reg  <= ONE_Q22 + issue_beta[DIV_W-1:0];
  end

  // Stage F1: phi'^2
  reg                      f2_valid_reg;
  reg         [ITEM_W-1:0] f2_item_reg;
  reg signed  [  Q1_W-1:0] f2_q1_reg;
  reg signed  [  Q2_W-1:0] f2_q2_reg;
  reg         [ DIV_W-1:0] f2_den_reg;

  wire signed [2*Q1_W-1:0] square;
  // Products keep full width. The ranges in Merak-TIADC Parameter Bank,
  // section 3.3, bound the bits that are kept.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [2*Q1_W-1:0] square_round;
  // verilator lint_on UNUSEDSIGNAL
  assign square       = f1_q1_reg * f1_q1_reg;
  assign square_round = (square + (1 <<< 21)) >>> 22;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    f2_item_reg <= f1_item_reg;
    f2_q1_reg   <= f1_q1_reg;
    f2_q2_reg   <= square_round[Q2_W-1:0];
    f2_den_reg  <= f1_den_reg;
  end

  // Stage F2: phi'^3 and the first two terms of h
  reg                           f3_valid_reg;
  reg         [     ITEM_W-1:0] f3_item_reg;
  reg signed  [       Q1_W-1:0] f3_q1_reg;
  reg signed  [       Q2_W-1:0] f3_q2_reg;
  reg signed  [       Q3_W-1:0] f3_q3_reg;
  reg signed  [     TERM_W-1:0] f3_t1_reg;
  reg signed  [     TERM_W-1:0] f3_t2_reg;
  reg         [      DIV_W-1:0] f3_den_reg;

  wire signed [  Q1_W+Q2_W-1:0] cube;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [  Q1_W+Q2_W-1:0] cube_round;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [COEF_W+Q1_W-1:0] term1;
  wire signed [COEF_W+Q2_W-1:0] term2;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [COEF_W+Q1_W-1:0] term1_round;
  wire signed [COEF_W+Q2_W-1:0] term2_round;
  // verilator lint_on UNUSEDSIGNAL

  assign cube        = f2_q2_reg * f2_q1_reg;
  assign cube_round  = (cube + (1 <<< 21)) >>> 22;
  // One constant product for each model, so that neither is a full multiplier
  assign term1       = commit_model_reg ? K1_BANDWIDTH * f2_q1_reg : K1_TIMING * f2_q1_reg;
  assign term2       = commit_model_reg ? K2_BANDWIDTH * f2_q2_reg : K2_TIMING * f2_q2_reg;
  assign term1_round = (term1 + (1 <<< 19)) >>> 20;
  assign term2_round = (term2 + (1 <<< 19)) >>> 20;

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg <= 1'b0;
    end else begin
      f3_valid_reg <= f2_valid_reg;
    end
  end

  always @(posedge clk) begin
    f3_item_reg <= f2_item_reg;
    f3_q1_reg   <= f2_q1_reg;
    f3_q2_reg   <= f2_q2_reg;
    f3_q3_reg   <= cube_round[Q3_W-1:0];
    f3_t1_reg   <= term1_round[TERM_W-1:0];
    f3_t2_reg   <= term2_round[TERM_W-1:0];
    f3_den_reg  <= f2_den_reg;
  end

  // Stage F3: third term, partial sum
  reg                           f4_valid_reg;
  reg         [     ITEM_W-1:0] f4_item_reg;
  reg signed  [       Q1_W-1:0] f4_q1_reg;
  reg signed  [       Q2_W-1:0] f4_q2_reg;
  reg signed  [       Q3_W-1:0] f4_q3_reg;
  reg signed  [     TERM_W-1:0] f4_partial_reg;
  reg signed  [     TERM_W-1:0] f4_t3_reg;
  reg         [      DIV_W-1:0] f4_den_reg;

  wire signed [COEF_W+Q3_W-1:0] term3;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [COEF_W+Q3_W-1:0] term3_round;
  // verilator lint_on UNUSEDSIGNAL
  assign term3       = commit_model_reg ? K3_BANDWIDTH * f3_q3_reg : K3_TIMING * f3_q3_reg;
  assign term3_round = (term3 + (1 <<< 19)) >>> 20;

  always @(posedge clk) begin
    if (!rst_n) begin
      f4_valid_reg <= 1'b0;
    end else begin
      f4_valid_reg <= f3_valid_reg;
    end
  end

  always @(posedge clk) begin
    f4_item_reg    <= f3_item_reg;
    f4_q1_reg      <= f3_q1_reg;
    f4_q2_reg      <= f3_q2_reg;
    f4_q3_reg      <= f3_q3_reg;
    f4_partial_reg <= $signed({2'b00, ONE_Q22}) + f3_t1_reg + f3_t2_reg;
    f4_t3_reg      <= term3_round[TERM_W-1:0];
    f4_den_reg     <= f3_den_reg;
  end

  // Stage F4: h and the divider operands
  reg                      div_valid_reg;
  reg         [ DIV_W-1:0] div_num_reg;
  reg         [ DIV_W-1:0] div_den_reg;
  reg         [SIDE_W-1:0] div_side_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire signed [TERM_W-1:0] h_value;
  // verilator lint_on UNUSEDSIGNAL
  wire                     filter_item;
  assign h_value     = f4_partial_reg + f4_t3_reg;
  assign filter_item = f4_item_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      div_valid_reg <= 1'b0;
    end else begin
      div_valid_reg <= f4_valid_reg;
    end
  end

  always @(posedge clk) begin
    div_num_reg  <= filter_item ? ONE_Q22 : (ONE_Q22 + beta_mean_reg[DIV_W-1:0]);
    div_den_reg  <= filter_item ? h_value[DIV_W-1:0] : f4_den_reg;
    div_side_reg <= {f4_item_reg, f4_q1_reg, f4_q2_reg, f4_q3_reg};
  end

  // ---------------------------------------------------------------------------
  // Shared divider
  // ---------------------------------------------------------------------------
  wire              quo_valid;
  wire [ QUO_W-1:0] quo;
  wire [SIDE_W-1:0] quo_side;

  mk_pbank_div #(
      .NUM_W (DIV_W),
      .QUO_W (QUO_W),
      .SIDE_W(SIDE_W)
  ) u_div (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(div_valid_reg),
      .s_num  (div_num_reg),
      .s_den  (div_den_reg),
      .s_side (div_side_reg),
      .m_valid(quo_valid),
      .m_quo  (quo),
      .m_side (quo_side)
  );

  // ---------------------------------------------------------------------------
  // Back end: offset term and hinv powers
  // ---------------------------------------------------------------------------
  wire [ITEM_W-1:0] quo_item;
  wire [  Q1_W-1:0] quo_q1;
  wire [  Q2_W-1:0] quo_q2;
  wire [  Q3_W-1:0] quo_q3;
  // verilator lint_off UNUSEDSIGNAL
  wire [   QUO_W:0] quo_plus;
  // verilator lint_on UNUSEDSIGNAL
  wire [   G_W-1:0] quo_round;

  assign {quo_item, quo_q1, quo_q2, quo_q3} = quo_side;
  assign quo_plus = {1'b0, quo} + 1'b1;
  assign quo_round = quo_plus[QUO_W:1];

  // Stage R: round half up to 18 fraction bits, alpha, first half of hinv*q
  // Each hinv*q is split at bit SPLIT_W of q into two partial products, which
  // stage B1 adds. The products take hinv as quo_half + quo_odd, so no
  // increment comes before them. hinv stays below 2^19 (Merak-TIADC Parameter
  // Bank, section 3.3), where this equals the signed rounded quotient.
  wire        [QUO_W-2:0] quo_half;
  wire                    quo_odd;
  wire signed [QUO_W-1:0] hinv_base;

  assign quo_half  = quo[QUO_W-1:1];
  assign quo_odd   = quo[0];
  assign hinv_base = $signed({1'b0, quo_half});

  wire signed [Q1_HIGH_W-1:0] q1_high;
  wire signed [Q2_HIGH_W-1:0] q2_high;
  wire signed [Q3_HIGH_W-1:0] q3_high;
  wire signed [    SPLIT_W:0] q1_low;
  wire signed [    SPLIT_W:0] q2_low;
  wire signed [    SPLIT_W:0] q3_low;

  assign q1_high = quo_q1[Q1_W-1:SPLIT_W];
  assign q2_high = quo_q2[Q2_W-1:SPLIT_W];
  assign q3_high = quo_q3[Q3_W-1:SPLIT_W];
  assign q1_low  = {1'b0, quo_q1[SPLIT_W-1:0]};
  assign q2_low  = {1'b0, quo_q2[SPLIT_W-1:0]};
  assign q3_low  = {1'b0, quo_q3[SPLIT_W-1:0]};

  wire signed [HIGH1_W-1:0] hp1_high;
  wire signed [HIGH2_W-1:0] hp2_high;
  wire signed [HIGH3_W-1:0] hp3_high;
  wire signed [  LOW_W-1:0] hp1_low;
  wire signed [  LOW_W-1:0] hp2_low;
  wire signed [  LOW_W-1:0] hp3_low;

  // quo_odd * q, sign-extended
  wire signed [HIGH1_W-1:0] odd1_high;
  wire signed [HIGH2_W-1:0] odd2_high;
  wire signed [HIGH3_W-1:0] odd3_high;
  wire signed [  LOW_W-1:0] odd1_low;
  wire signed [  LOW_W-1:0] odd2_low;
  wire signed [  LOW_W-1:0] odd3_low;

  assign odd1_high = quo_odd ? {{HINV_W{q1_high[Q1_HIGH_W-1]}}, q1_high} : {HIGH1_W{1'b0}};
  assign odd2_high = quo_odd ? {{HINV_W{q2_high[Q2_HIGH_W-1]}}, q2_high} : {HIGH2_W{1'b0}};
  assign odd3_high = quo_odd ? {{HINV_W{q3_high[Q3_HIGH_W-1]}}, q3_high} : {HIGH3_W{1'b0}};
  assign odd1_low  = quo_odd ? {{(LOW_W - SPLIT_W - 1) {1'b0}}, q1_low} : {LOW_W{1'b0}};
  assign odd2_low  = quo_odd ? {{(LOW_W - SPLIT_W - 1) {1'b0}}, q2_low} : {LOW_W{1'b0}};
  assign odd3_low  = quo_odd ? {{(LOW_W - SPLIT_W - 1) {1'b0}}, q3_low} : {LOW_W{1'b0}};

  assign hp1_high  = hinv_base * q1_high + odd1_high;
  assign hp2_high  = hinv_base * q2_high + odd2_high;
  assign hp3_high  = hinv_base * q3_high + odd3_high;
  assign hp1_low   = hinv_base * q1_low + odd1_low;
  assign hp2_low   = hinv_base * q2_low + odd2_low;
  assign hp3_low   = hinv_base * q3_low + odd3_low;

  reg                      r_valid_reg;
  reg        [    G_W-1:0] r_quo_reg;
  reg        [ ITEM_W-1:0] r_item_reg;
  reg        [  PAR_W-1:0] r_alpha_reg;
  reg signed [HIGH1_W-1:0] r_hp1_high_reg;
  reg signed [HIGH2_W-1:0] r_hp2_high_reg;
  reg signed [HIGH3_W-1:0] r_hp3_high_reg;
  reg signed [  LOW_W-1:0] r_hp1_low_reg;
  reg signed [  LOW_W-1:0] r_hp2_low_reg;
  reg signed [  LOW_W-1:0] r_hp3_low_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= quo_valid;
    end
  end

  always @(posedge clk) begin
    r_quo_reg      <= quo_round;
    r_item_reg     <= quo_item;
    r_alpha_reg    <= target_alpha[quo_item[ITEM_W-1:1]*PAR_W+:PAR_W];
    r_hp1_high_reg <= hp1_high;
    r_hp2_high_reg <= hp2_high;
    r_hp3_high_reg <= hp3_high;
    r_hp1_low_reg  <= hp1_low;
    r_hp2_low_reg  <= hp2_low;
    r_hp3_low_reg  <= hp3_low;
  end

  // Stage B1: o = rnd(-alpha*g, 11) + 2^12, with 2^12 folded in before the shift
  wire signed [O_PROD_W-1:0] offset_product;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [O_PROD_W-1:0] offset_shifted;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [HINV_W+Q1_W-1:0] hp1_upper;
  wire signed [HINV_W+Q2_W-1:0] hp2_upper;
  wire signed [HINV_W+Q3_W-1:0] hp3_upper;
  wire signed [HINV_W+Q1_W-1:0] hp1_lower;
  wire signed [HINV_W+Q2_W-1:0] hp2_lower;
  wire signed [HINV_W+Q3_W-1:0] hp3_lower;
  wire signed [HINV_W+Q1_W-1:0] hp1_product;
  wire signed [HINV_W+Q2_W-1:0] hp2_product;
  wire signed [HINV_W+Q3_W-1:0] hp3_product;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [HINV_W+Q1_W-1:0] hp1_shifted;
  wire signed [HINV_W+Q2_W-1:0] hp2_shifted;
  wire signed [HINV_W+Q3_W-1:0] hp3_shifted;
  // verilator lint_on UNUSEDSIGNAL

  assign offset_product = -($signed(r_alpha_reg) * $signed({1'b0, r_quo_reg}));
  assign offset_shifted = (offset_product + (1 <<< 10) + (1 <<< 23)) >>> 11;
  assign hp1_upper = {r_hp1_high_reg, {SPLIT_W{1'b0}}};
  assign hp2_upper = {r_hp2_high_reg, {SPLIT_W{1'b0}}};
  assign hp3_upper = {r_hp3_high_reg, {SPLIT_W{1'b0}}};
  assign hp1_lower = {{(HINV_W + Q1_W - LOW_W) {r_hp1_low_reg[LOW_W-1]}}, r_hp1_low_reg};
  assign hp2_lower = {{(HINV_W + Q2_W - LOW_W) {r_hp2_low_reg[LOW_W-1]}}, r_hp2_low_reg};
  assign hp3_lower = {{(HINV_W + Q3_W - LOW_W) {r_hp3_low_reg[LOW_W-1]}}, r_hp3_low_reg};
  assign hp1_product = hp1_upper + hp1_lower;
  assign hp2_product = hp2_upper + hp2_lower;
  assign hp3_product = hp3_upper + hp3_lower;
  assign hp1_shifted = (hp1_product + (1 <<< 17)) >>> 18;
  assign hp2_shifted = (hp2_product + (1 <<< 17)) >>> 18;
  assign hp3_shifted = (hp3_product + (1 <<< 17)) >>> 18;

  reg                         b1_valid_reg;
  reg        [    ITEM_W-1:0] b1_item_reg;
  reg        [       G_W-1:0] b1_quo_reg;
  reg        [       O_W-1:0] b1_o_reg;
  reg signed [HP1_FULL_W-1:0] b1_hp1_reg;
  reg signed [HP2_FULL_W-1:0] b1_hp2_reg;
  reg signed [HP3_FULL_W-1:0] b1_hp3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b1_valid_reg <= 1'b0;
    end else begin
      b1_valid_reg <= r_valid_reg;
    end
  end

  always @(posedge clk) begin
    b1_item_reg <= r_item_reg;
    b1_quo_reg  <= r_quo_reg;
    b1_o_reg    <= offset_shifted[O_W-1:0];
    b1_hp1_reg  <= hp1_shifted[HP1_FULL_W-1:0];
    b1_hp2_reg  <= hp2_shifted[HP2_FULL_W-1:0];
    b1_hp3_reg  <= hp3_shifted[HP3_FULL_W-1:0];
  end

  // Saturate and write
  function [HP1_W-1:0] sat_hp1;
    input signed [HP1_FULL_W-1:0] value;
    begin
      if (value > $signed({{(HP1_FULL_W - HP1_W + 1) {1'b0}}, {(HP1_W - 1) {1'b1}}})) begin
        sat_hp1 = {1'b0, {(HP1_W - 1) {1'b1}}};
      end else if (value < $signed({{(HP1_FULL_W - HP1_W + 1) {1'b1}}, {(HP1_W - 1) {1'b0}}})) begin
        sat_hp1 = {1'b1, {(HP1_W - 1) {1'b0}}};
      end else begin
        sat_hp1 = value[HP1_W-1:0];
      end
    end
  endfunction

  function [HP2_W-1:0] sat_hp2;
    input signed [HP2_FULL_W-1:0] value;
    begin
      if (value > $signed({{(HP2_FULL_W - HP2_W + 1) {1'b0}}, {(HP2_W - 1) {1'b1}}})) begin
        sat_hp2 = {1'b0, {(HP2_W - 1) {1'b1}}};
      end else if (value < $signed({{(HP2_FULL_W - HP2_W + 1) {1'b1}}, {(HP2_W - 1) {1'b0}}})) begin
        sat_hp2 = {1'b1, {(HP2_W - 1) {1'b0}}};
      end else begin
        sat_hp2 = value[HP2_W-1:0];
      end
    end
  endfunction

  function [HP3_W-1:0] sat_hp3;
    input signed [HP3_FULL_W-1:0] value;
    begin
      if (value > $signed({{(HP3_FULL_W - HP3_W + 1) {1'b0}}, {(HP3_W - 1) {1'b1}}})) begin
        sat_hp3 = {1'b0, {(HP3_W - 1) {1'b1}}};
      end else if (value < $signed({{(HP3_FULL_W - HP3_W + 1) {1'b1}}, {(HP3_W - 1) {1'b0}}})) begin
        sat_hp3 = {1'b1, {(HP3_W - 1) {1'b0}}};
      end else begin
        sat_hp3 = value[HP3_W-1:0];
      end
    end
  endfunction

  assign write_valid = b1_valid_reg;
  assign write_item  = b1_item_reg;
  assign write_quo   = b1_quo_reg;
  assign write_o     = b1_o_reg;
  assign write_hp1   = sat_hp1(b1_hp1_reg);
  assign write_hp2   = sat_hp2(b1_hp2_reg);
  assign write_hp3   = sat_hp3(b1_hp3_reg);

  always @(*) begin
    flip = b1_valid_reg && (b1_item_reg == LAST_ITEM);
  end

endmodule
