// =============================================================================
// mk_nlms.v : estimator state, update pipelines and manual load
// =============================================================================

module mk_nlms (
    clk,
    rst_n,
    fe_read_lane,
    fe_slot_use,
    fe_slot_lane,
    fe_slot_code,
    fe_slot_u,
    fe_mu,
    fe_zeta,
    fe_lms,
    fe_busy,
    est_load,
    est_load_alpha,
    est_load_beta,
    est_load_phi,
    gd_outlier,
    nl_test,
    nl_test_lane,
    nl_test_error,
    est_alpha,
    est_beta,
    est_phi,
    inc_busy_skip,
    inc_clamp,
    inc_update,
    est_busy
);

  `include "mk_defs.vh"

  // ---------------------------------------------------------------------------
  // Formats and timing
  // ---------------------------------------------------------------------------
  localparam integer ORDERS = 4;
  localparam integer U_W = 23;
  localparam integer MU_W = 18;
  localparam integer ZETA_W = 24;
  localparam integer PHI_OP_W = 20;
  localparam integer BETA_OP_W = 22;
  localparam integer PHI2_W = 17;
  localparam integer PHI3_W = 14;
  localparam integer NORM_W = 22;
  localparam integer COUNT_W = 2;
  localparam integer SLOT_U_W = ORDERS * U_W;
  localparam integer AGE_W = 5;
  localparam integer SWEEP_W = 5;
  localparam integer EPOCH_W = 3;
  localparam integer ERR_W = 24;

  // Slot stages are named by the cycle after T0 in which they are visible.
  localparam integer ENTRY = 5;
  localparam integer READ = 9;
  localparam integer TEST = 14;
  localparam integer WRITE = 15;

  localparam [AGE_W-1:0] AGE_IDLE = 5'd31;
  localparam [AGE_W-1:0] CANCEL_AGE = 5'd18;  // load in T0-13..T0+4
  localparam [SWEEP_W-1:0] SWEEP_IDLE = 5'd18;

  // Load sweep, counted from 1 in L+1: two sub-ADCs read a cycle, each phi2
  // written two cycles after its read and phi3 two cycles later
  localparam integer SWEEP_WIDTH = 2;
  localparam integer PAIR_W = LANE_IDX_W - 1;
  localparam [SWEEP_W-1:0] SWEEP_READ_LAST = 5'd8;
  localparam [SWEEP_W-1:0] SWEEP_SQUARE_FIRST = 5'd3;
  localparam [SWEEP_W-1:0] SWEEP_SQUARE_LAST = 5'd10;
  localparam [SWEEP_W-1:0] SWEEP_CUBE_FIRST = 5'd5;
  localparam [SWEEP_W-1:0] SWEEP_CUBE_LAST = 5'd12;

  // phi2 and phi3 of a write-back, in cycles after the write
  localparam integer REFRESH_SQUARE = 2;
  localparam integer REFRESH_CUBE = 4;
  localparam signed [PAR_W-1:0] ALPHA_MAX = ALPHA_LIMIT[PAR_W-1:0];
  localparam signed [PAR_W-1:0] BETA_MAX = BETA_LIMIT[PAR_W-1:0];
  localparam signed [PAR_W-1:0] PHI_MAX = PHI_LIMIT[PAR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_read_lane;
  input wire [MAX_RESERVED-1:0] fe_slot_use;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_slot_lane;
  input wire [MAX_RESERVED*ADC_W-1:0] fe_slot_code;
  input wire [MAX_RESERVED*SLOT_U_W-1:0] fe_slot_u;
  input wire [MU_W-1:0] fe_mu;
  input wire [ZETA_W-1:0] fe_zeta;
  input wire fe_lms;
  input wire fe_busy;
  input wire est_load;
  input wire [LANES*PAR_W-1:0] est_load_alpha;
  input wire [LANES*PAR_W-1:0] est_load_beta;
  input wire [LANES*PAR_W-1:0] est_load_phi;
  input wire [MAX_RESERVED-1:0] gd_outlier;
  output wire [MAX_RESERVED-1:0] nl_test;
  output wire [MAX_RESERVED*LANE_IDX_W-1:0] nl_test_lane;
  output wire [MAX_RESERVED*ERR_W-1:0] nl_test_error;
  output wire [LANES*PAR_W-1:0] est_alpha;
  output wire [LANES*PAR_W-1:0] est_beta;
  output wire [LANES*PAR_W-1:0] est_phi;
  output wire [COUNT_W-1:0] inc_busy_skip;
  output wire [COUNT_W-1:0] inc_clamp;
  output wire [COUNT_W-1:0] inc_update;
  output wire est_busy;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic signed [PAR_W-1:0] clamp;
    input signed [PAR_W-1:0] value;
    input signed [PAR_W-1:0] limit;
    begin
      if (value > limit) begin
        clamp = limit;
      end else if (value < -limit) begin
        clamp = -limit;
      end else begin
        clamp = value;
      end
    end
  endfunction

  function automatic [COUNT_W-1:0] count3;
    input [MAX_RESERVED-1:0] bits;
    begin
      count3 = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg signed [PAR_W-1:0] alpha_reg[0:LANES-1];
  reg signed [PAR_W-1:0] beta_reg[0:LANES-1];
  reg signed [PAR_W-1:0] phi_reg[0:LANES-1];
  reg signed [PHI2_W-1:0] phi2_reg[0:LANES-1];
  reg signed [PHI3_W-1:0] phi3_reg[0:LANES-1];
  reg [LANES-1:0] busy_reg;

  // ---------------------------------------------------------------------------
  // Load tracking
  // ---------------------------------------------------------------------------
  reg [AGE_W-1:0] load_age_reg;
  reg [SWEEP_W-1:0] sweep_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_age_reg    <= AGE_IDLE;
      sweep_count_reg <= SWEEP_IDLE;
    end else if (est_load) begin
      load_age_reg    <= {{AGE_W - 1{1'b0}}, 1'b1};
      sweep_count_reg <= {{SWEEP_W - 1{1'b0}}, 1'b1};
    end else begin
      if (load_age_reg != AGE_IDLE) begin
        load_age_reg <= load_age_reg + 1'b1;
      end
      if (sweep_count_reg != SWEEP_IDLE) begin
        sweep_count_reg <= sweep_count_reg + 1'b1;
      end
    end
  end

  wire recent_load = (load_age_reg <= CANCEL_AGE);

  // Load epoch, which cancels every update in the loop at a load
  reg [EPOCH_W-1:0] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {EPOCH_W{1'b0}};
    end else if (est_load) begin
      epoch_reg <= epoch_reg + 1'b1;
    end
  end
  // Load sweep of phi2 and phi3, two sub-ADCs a cycle. The loaded phi stays
  // in place during the sweep, because the load cancels every slot that could
  // write before the sweep ends.
  wire sweep_read = (sweep_count_reg != {SWEEP_W{1'b0}}) && (sweep_count_reg <= SWEEP_READ_LAST);
  wire sweep_square_write = (sweep_count_reg >= SWEEP_SQUARE_FIRST) &&
      (sweep_count_reg <= SWEEP_SQUARE_LAST);
  wire sweep_cube_write = (sweep_count_reg >= SWEEP_CUBE_FIRST) &&
      (sweep_count_reg <= SWEEP_CUBE_LAST);
  wire [PAIR_W-1:0] sweep_read_pair = sweep_count_reg[PAIR_W-1:0] - 1'b1;
  wire [PAIR_W-1:0] sweep_square_pair =
      sweep_count_reg[PAIR_W-1:0] - SWEEP_SQUARE_FIRST[PAIR_W-1:0];
  wire [PAIR_W-1:0] sweep_cube_pair = sweep_count_reg[PAIR_W-1:0] - SWEEP_CUBE_FIRST[PAIR_W-1:0];
  wire [SWEEP_WIDTH*PHI2_W-1:0] sweep_square;
  wire [SWEEP_WIDTH*PHI3_W-1:0] sweep_cube;

  genvar sweep_lane;
  generate
    for (sweep_lane = 0; sweep_lane < SWEEP_WIDTH; sweep_lane = sweep_lane + 1) begin : g_sweep
      localparam integer OFFSET = sweep_lane;

      reg signed [PHI_OP_W-1:0] sweep_phi_reg;

      // Only the operand bits of the clamped phi are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PAR_W-1:0] read_phi = phi_reg[{sweep_read_pair, OFFSET[0]}];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (sweep_read) begin
          sweep_phi_reg <= read_phi[PHI_OP_W-1:0];
        end
      end

      mk_nlms_power u_power (
          .clk     (clk),
          .s_phi   (sweep_phi_reg),
          .m_square(sweep_square[sweep_lane*PHI2_W+:PHI2_W]),
          .m_cube  (sweep_cube[sweep_lane*PHI3_W+:PHI3_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Slot pipelines
  // ---------------------------------------------------------------------------
  wire [MAX_RESERVED-1:0] slot_start;
  wire [MAX_RESERVED-1:0] slot_skip;
  wire [MAX_RESERVED-1:0] slot_test;
  wire [MAX_RESERVED-1:0] slot_write;
  wire [MAX_RESERVED-1:0] slot_clamped;
  wire [MAX_RESERVED-1:0] slot_retire;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] read_lane;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] write_lane;
  wire [MAX_RESERVED*PAR_W-1:0] new_alpha;
  wire [MAX_RESERVED*PAR_W-1:0] new_beta;
  wire [MAX_RESERVED*PAR_W-1:0] new_phi;

  reg [MAX_RESERVED-1:0] refresh_write_reg[1:REFRESH_CUBE];
  reg [LANE_IDX_W-1:0] refresh_lane_reg[0:MAX_RESERVED-1][1:REFRESH_CUBE];
  reg signed [PHI_OP_W-1:0] refresh_phi_reg[0:MAX_RESERVED-1];
  wire [MAX_RESERVED*PHI2_W-1:0] refresh_square;
  wire [MAX_RESERVED*PHI3_W-1:0] refresh_cube;

  genvar slot;
  generate
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin : g_slot
      reg [LANE_IDX_W-1:0] lane_reg[ENTRY+1:WRITE];
      reg [ADC_W-1:0] code_reg[ENTRY+1:READ+1];
      reg [SLOT_U_W-1:0] u_reg[ENTRY+1:READ+1];
      reg use_reg[ENTRY+1:READ];
      reg live_reg[ENTRY+1:WRITE];
      reg started_reg[READ+1:WRITE];
      reg [EPOCH_W-1:0] epoch_tag_reg[READ+1:WRITE];
      reg signed [BETA_OP_W-1:0] norm_beta_reg;
      reg signed [PHI_OP_W-1:0] norm_phi_reg;
      reg signed [PHI2_W-1:0] norm_phi2_reg;
      reg signed [PHI3_W-1:0] norm_phi3_reg;
      reg signed [PAR_W-1:0] loop_alpha_reg;
      reg signed [PAR_W-1:0] loop_beta_reg;
      reg signed [PAR_W-1:0] loop_phi_reg;
      reg signed [PHI2_W-1:0] loop_phi2_reg;
      reg signed [PHI3_W-1:0] loop_phi3_reg;
      wire [LANE_IDX_W-1:0] norm_lane = fe_read_lane[slot*LANE_IDX_W+:LANE_IDX_W];
      wire signed [NORM_W-1:0] norm_alpha;
      wire signed [NORM_W-1:0] norm_beta;
      wire signed [NORM_W-1:0] norm_phi;
      wire signed [PAR_W-1:0] loop_alpha_new;
      wire signed [PAR_W-1:0] loop_beta_new;
      wire signed [PAR_W-1:0] loop_phi_new;
      wire loop_clamped;
      wire [ERR_W-1:0] loop_error;
      integer field_stage;
      integer tag_stage;
      integer stage;
      integer refresh_step;

      // Normalization read in T0+3
      always @(posedge clk) begin
        norm_beta_reg <= beta_reg[norm_lane][BETA_OP_W-1:0];
        norm_phi_reg  <= phi_reg[norm_lane][PHI_OP_W-1:0];
        norm_phi2_reg <= phi2_reg[norm_lane];
        norm_phi3_reg <= phi3_reg[norm_lane];
      end

      // Slot fields from T0+5 to the loop
      always @(posedge clk) begin
        lane_reg[ENTRY+1] <= fe_slot_lane[slot*LANE_IDX_W+:LANE_IDX_W];
        code_reg[ENTRY+1] <= fe_slot_code[slot*ADC_W+:ADC_W];
        u_reg[ENTRY+1]    <= fe_slot_u[slot*SLOT_U_W+:SLOT_U_W];
        for (field_stage = ENTRY + 2; field_stage <= WRITE; field_stage = field_stage + 1) begin
          lane_reg[field_stage] <= lane_reg[field_stage-1];
        end
        for (field_stage = ENTRY + 2; field_stage <= READ + 1; field_stage = field_stage + 1) begin
          code_reg[field_stage] <= code_reg[field_stage-1];
          u_reg[field_stage]    <= u_reg[field_stage-1];
        end
      end

      // A load from T0-13 to T0+8 clears the live bit, and a later one before
      // the write-back moves the epoch away from the slot's tag.
      always @(posedge clk) begin
        if (!rst_n) begin
          for (stage = ENTRY + 1; stage <= READ; stage = stage + 1) begin
            use_reg[stage] <= 1'b0;
          end
          for (stage = ENTRY + 1; stage <= WRITE; stage = stage + 1) begin
            live_reg[stage] <= 1'b0;
          end
          for (stage = READ + 1; stage <= WRITE; stage = stage + 1) begin
            started_reg[stage] <= 1'b0;
          end
        end else begin
          use_reg[ENTRY+1]  <= fe_slot_use[slot];
          live_reg[ENTRY+1] <= fe_slot_use[slot] & ~recent_load & ~est_load;
          for (stage = ENTRY + 2; stage <= READ; stage = stage + 1) begin
            use_reg[stage] <= use_reg[stage-1];
          end
          for (stage = ENTRY + 2; stage <= READ; stage = stage + 1) begin
            live_reg[stage] <= live_reg[stage-1] & ~est_load;
          end
          for (stage = READ + 1; stage <= WRITE; stage = stage + 1) begin
            live_reg[stage] <= live_reg[stage-1];
          end
          started_reg[READ+1] <= slot_start[slot];
          for (stage = READ + 2; stage <= WRITE; stage = stage + 1) begin
            started_reg[stage] <= started_reg[stage-1];
          end
        end
      end

      // Loop read and busy test in T0+9
      assign read_lane[slot*LANE_IDX_W+:LANE_IDX_W] = lane_reg[READ];
      assign slot_start[slot] = use_reg[READ] & ~busy_reg[lane_reg[READ]];
      assign slot_skip[slot] = use_reg[READ] & busy_reg[lane_reg[READ]];

      always @(posedge clk) begin
        epoch_tag_reg[READ+1] <= epoch_reg;
        for (tag_stage = READ + 2; tag_stage <= WRITE; tag_stage = tag_stage + 1) begin
          epoch_tag_reg[tag_stage] <= epoch_tag_reg[tag_stage-1];
        end
      end

      always @(posedge clk) begin
        loop_alpha_reg <= alpha_reg[lane_reg[READ]];
        loop_beta_reg  <= beta_reg[lane_reg[READ]];
        loop_phi_reg   <= phi_reg[lane_reg[READ]];
        loop_phi2_reg  <= phi2_reg[lane_reg[READ]];
        loop_phi3_reg  <= phi3_reg[lane_reg[READ]];
      end

      mk_nlms_norm u_norm (
          .clk         (clk),
          .s_u         (fe_slot_u[slot*SLOT_U_W+:SLOT_U_W]),
          .s_beta      (norm_beta_reg),
          .s_phi       (norm_phi_reg),
          .s_phi2      (norm_phi2_reg),
          .s_phi3      (norm_phi3_reg),
          .s_mu        (fe_mu),
          .s_zeta      (fe_zeta),
          .s_lms       (fe_lms),
          .m_norm_alpha(norm_alpha),
          .m_norm_beta (norm_beta),
          .m_norm_phi  (norm_phi)
      );

      mk_nlms_loop u_loop (
          .clk         (clk),
          .s_u         (u_reg[READ+1]),
          .s_code      (code_reg[READ+1]),
          .s_alpha     (loop_alpha_reg),
          .s_beta      (loop_beta_reg),
          .s_phi       (loop_phi_reg),
          .s_phi2      (loop_phi2_reg),
          .s_phi3      (loop_phi3_reg),
          .s_norm_alpha(norm_alpha),
          .s_norm_beta (norm_beta),
          .s_norm_phi  (norm_phi),
          .m_alpha     (loop_alpha_new),
          .m_beta      (loop_beta_new),
          .m_phi       (loop_phi_new),
          .m_clamped   (loop_clamped),
          .m_error     (loop_error)
      );

      // Residual test in T0+14
      assign slot_test[slot] = started_reg[TEST] & live_reg[TEST] &
          (epoch_tag_reg[TEST] == epoch_reg) & ~est_load;
      assign nl_test_lane[slot*LANE_IDX_W+:LANE_IDX_W] = lane_reg[TEST];
      assign nl_test_error[slot*ERR_W+:ERR_W] = loop_error;

      // Write-back in T0+15
      assign slot_retire[slot] = started_reg[WRITE];
      assign slot_write[slot] = started_reg[WRITE] & live_reg[WRITE] &
          (epoch_tag_reg[WRITE] == epoch_reg) & ~est_load & ~gd_outlier[slot];
      assign slot_clamped[slot] = loop_clamped;
      assign write_lane[slot*LANE_IDX_W+:LANE_IDX_W] = lane_reg[WRITE];
      assign new_alpha[slot*PAR_W+:PAR_W] = loop_alpha_new;
      assign new_beta[slot*PAR_W+:PAR_W] = loop_beta_new;
      assign new_phi[slot*PAR_W+:PAR_W] = loop_phi_new;

      // phi2 and phi3 refresh, written in T0+17 and T0+19
      always @(posedge clk) begin
        refresh_phi_reg[slot]     <= loop_phi_new[PHI_OP_W-1:0];
        refresh_lane_reg[slot][1] <= lane_reg[WRITE];
        for (refresh_step = 2; refresh_step <= REFRESH_CUBE; refresh_step = refresh_step + 1) begin
          refresh_lane_reg[slot][refresh_step] <= refresh_lane_reg[slot][refresh_step-1];
        end
      end

      mk_nlms_power u_power (
          .clk     (clk),
          .s_phi   (refresh_phi_reg[slot]),
          .m_square(refresh_square[slot*PHI2_W+:PHI2_W]),
          .m_cube  (refresh_cube[slot*PHI3_W+:PHI3_W])
      );
    end
  endgenerate

  integer refresh_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (
          refresh_stage = 1; refresh_stage <= REFRESH_CUBE; refresh_stage = refresh_stage + 1
      ) begin
        refresh_write_reg[refresh_stage] <= {MAX_RESERVED{1'b0}};
      end
    end else begin
      refresh_write_reg[1] <= slot_write;
      for (
          refresh_stage = 2; refresh_stage <= REFRESH_CUBE; refresh_stage = refresh_stage + 1
      ) begin
        refresh_write_reg[refresh_stage] <= refresh_write_reg[refresh_stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy vector
  // ---------------------------------------------------------------------------
  integer busy_slot;
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {LANES{1'b0}};
    end else begin
      for (busy_slot = 0; busy_slot < MAX_RESERVED; busy_slot = busy_slot + 1) begin
        if (slot_retire[busy_slot]) begin
          busy_reg[write_lane[busy_slot*LANE_IDX_W+:LANE_IDX_W]] <= 1'b0;
        end
        if (slot_start[busy_slot]) begin
          busy_reg[read_lane[busy_slot*LANE_IDX_W+:LANE_IDX_W]] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State writes
  // ---------------------------------------------------------------------------
  // Later statements win: a load over a write-back, a sweep over a refresh.
  integer lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        alpha_reg[lane] <= {PAR_W{1'b0}};
        beta_reg[lane]  <= {PAR_W{1'b0}};
        phi_reg[lane]   <= {PAR_W{1'b0}};
        phi2_reg[lane]  <= {PHI2_W{1'b0}};
        phi3_reg[lane]  <= {PHI3_W{1'b0}};
      end
    end else begin
      for (index = 0; index < MAX_RESERVED; index = index + 1) begin
        if (slot_write[index]) begin
          alpha_reg[write_lane[index*LANE_IDX_W+:LANE_IDX_W]] <= new_alpha[index*PAR_W+:PAR_W];
          beta_reg[write_lane[index*LANE_IDX_W+:LANE_IDX_W]]  <= new_beta[index*PAR_W+:PAR_W];
          phi_reg[write_lane[index*LANE_IDX_W+:LANE_IDX_W]]   <= new_phi[index*PAR_W+:PAR_W];
        end
        if (refresh_write_reg[REFRESH_SQUARE][index]) begin
          phi2_reg[refresh_lane_reg[index][REFRESH_SQUARE]] <= refresh_square[index*PHI2_W+:PHI2_W];
        end
        if (refresh_write_reg[REFRESH_CUBE][index]) begin
          phi3_reg[refresh_lane_reg[index][REFRESH_CUBE]] <= refresh_cube[index*PHI3_W+:PHI3_W];
        end
      end
      for (index = 0; index < SWEEP_WIDTH; index = index + 1) begin
        if (sweep_square_write) begin
          phi2_reg[{sweep_square_pair, index[0]}] <= sweep_square[index*PHI2_W+:PHI2_W];
        end
        if (sweep_cube_write) begin
          phi3_reg[{sweep_cube_pair, index[0]}] <= sweep_cube[index*PHI3_W+:PHI3_W];
        end
      end
      if (est_load) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          alpha_reg[lane] <= clamp(est_load_alpha[lane*PAR_W+:PAR_W], ALPHA_MAX);
          beta_reg[lane]  <= clamp(est_load_beta[lane*PAR_W+:PAR_W], BETA_MAX);
          phi_reg[lane]   <= clamp(est_load_phi[lane*PAR_W+:PAR_W], PHI_MAX);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and outputs
  // ---------------------------------------------------------------------------
  reg [COUNT_W-1:0] busy_skip_reg;
  reg [COUNT_W-1:0] update_reg;
  reg [COUNT_W-1:0] clamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_skip_reg <= {COUNT_W{1'b0}};
      update_reg    <= {COUNT_W{1'b0}};
      clamp_reg     <= {COUNT_W{1'b0}};
    end else begin
      busy_skip_reg <= count3(slot_skip);
      update_reg    <= count3(slot_write);
      clamp_reg     <= count3(slot_write & slot_clamped);
    end
  end

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin : g_state_out
      assign est_alpha[out_lane*PAR_W+:PAR_W] = alpha_reg[out_lane];
      assign est_beta[out_lane*PAR_W+:PAR_W]  = beta_reg[out_lane];
      assign est_phi[out_lane*PAR_W+:PAR_W]   = phi_reg[out_lane];
    end
  endgenerate

  assign nl_test = slot_test;
  assign inc_busy_skip = busy_skip_reg;
  assign inc_update = update_reg;
  assign inc_clamp = clamp_reg;
  assign est_busy      = fe_busy | ((sweep_count_reg != {SWEEP_W{1'b0}}) &&
                                    (sweep_count_reg != SWEEP_IDLE));

endmodule
