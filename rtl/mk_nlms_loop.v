// =============================================================================
// mk_nlms_loop.v : error, step and clamped update of one slot
// =============================================================================

// Kept as a module in synthesis, so that each slot datapath is mapped on its
// own. Mapped inside all of mk_nlms, its products came out slower.
(* keep_hierarchy *)
module mk_nlms_loop (
    clk,
    s_u,
    s_code,
    s_alpha,
    s_beta,
    s_phi,
    s_phi2,
    s_phi3,
    s_norm_alpha,
    s_norm_beta,
    s_norm_phi,
    m_alpha,
    m_beta,
    m_phi,
    m_clamped,
    m_error
);

  // Not inlined by the simulator. Each slot instance then compiles apart,
  // which keeps the testbench builds short.
  /*verilator no_inline_module*/

  `include "mk_defs.vh"

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam integer ORDERS = 4;
  localparam integer U_W = 23;  // LSB 2^-20
  localparam integer U_LOW_W = 11;  // unsigned low part of u_l
  localparam integer U_HIGH_W = U_W - U_LOW_W;
  localparam integer PHI_OP_W = 20;
  localparam integer BETA_OP_W = 22;
  localparam integer PHI2_W = 17;
  localparam integer PHI3_W = 14;
  localparam integer MODEL_W = 24;  // P, LSB 2^-20
  localparam integer MODEL_LOW_W = 12;  // unsigned low part of P
  localparam integer MODEL_HIGH_W = MODEL_W - MODEL_LOW_W;
  localparam integer ERR_W = 27;  // LSB 2^-22
  localparam integer ERR_SAT_W = 24;
  localparam integer ERR_LOW_W = 12;  // unsigned low part of ed
  localparam integer ERR_HIGH_W = ERR_SAT_W - ERR_LOW_W;
  localparam integer NORM_W = 22;  // LSB 2^-18
  localparam integer PARAMS = 3;  // alpha, beta, phi

  // Product and sum widths
  localparam integer UP_P_W = U_HIGH_W + PHI_OP_W;
  localparam integer TERM_SUM_W = 46;
  localparam integer GAIN_P_W = BETA_OP_W + MODEL_HIGH_W;
  localparam integer ERROR_SUM_W = 48;
  localparam integer STEP_P_W = ERR_HIGH_W + NORM_W;
  localparam integer UPDATE_SUM_W = 48;

  // The rounding half 2^21 minus one turns the floor of (h*2^22 - beta*P)
  // into h - rnd(beta*P, 22).
  localparam [21:0] ERROR_BIAS = 22'h1F_FFFF;
  localparam signed [TERM_SUM_W-1:0] TERM_HALF = 46'sd2097152;
  localparam signed [UPDATE_SUM_W-1:0] STEP_HALF = 48'sd131072;

  input wire clk;
  input wire [ORDERS*U_W-1:0] s_u;
  input signed [ADC_W-1:0] s_code;
  input signed [PAR_W-1:0] s_alpha;
  input signed [PAR_W-1:0] s_beta;
  input signed [PAR_W-1:0] s_phi;
  input signed [PHI2_W-1:0] s_phi2;
  input signed [PHI3_W-1:0] s_phi3;
  input signed [NORM_W-1:0] s_norm_alpha;
  input signed [NORM_W-1:0] s_norm_beta;
  input signed [NORM_W-1:0] s_norm_phi;
  output signed [PAR_W-1:0] m_alpha;
  output signed [PAR_W-1:0] m_beta;
  output signed [PAR_W-1:0] m_phi;
  output wire m_clamped;
  output wire [ERR_SAT_W-1:0] m_error;

  // ---------------------------------------------------------------------------
  // Sums of split products
  // ---------------------------------------------------------------------------
  function automatic signed [TERM_SUM_W-1:0] term_pair;
    input signed [UP_P_W-1:0] high;
    input signed [UP_P_W-1:0] low;
    begin
      term_pair = $signed({{TERM_SUM_W - UP_P_W - U_LOW_W{high[UP_P_W-1]}}, high,
                           {U_LOW_W{1'b0}}}) + $signed({{TERM_SUM_W - UP_P_W{low[UP_P_W-1]}}, low});
    end
  endfunction

  // state*2^18 + ed*n + 2^17 + bias
  function automatic signed [UPDATE_SUM_W-1:0] update_sum;
    input signed [PAR_W-1:0] state;
    input signed [STEP_P_W-1:0] high;
    input signed [STEP_P_W-1:0] low;
    input signed [UPDATE_SUM_W-1:0] bias;
    begin
      update_sum = $signed({{UPDATE_SUM_W - PAR_W - 18{state[PAR_W-1]}}, state, 18'b0}) + $signed(
          {{UPDATE_SUM_W - STEP_P_W - ERR_LOW_W{high[STEP_P_W-1]}}, high, {ERR_LOW_W{1'b0}}}) +
          $signed({{UPDATE_SUM_W - STEP_P_W{low[STEP_P_W-1]}}, low}) + STEP_HALF + bias;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Products of P
  // ---------------------------------------------------------------------------
  // The clamp keeps |phi| and |beta| inside the operand widths.
  wire signed [PHI_OP_W-1:0] model_coef[1:ORDERS-1];

  assign model_coef[1] = s_phi[PHI_OP_W-1:0];
  assign model_coef[2] = {{PHI_OP_W - PHI2_W{s_phi2[PHI2_W-1]}}, s_phi2};
  assign model_coef[3] = {{PHI_OP_W - PHI3_W{s_phi3[PHI3_W-1]}}, s_phi3};

  reg signed [UP_P_W-1:0] model_high_1_reg[1:ORDERS-1];
  reg signed [UP_P_W-1:0] model_low_1_reg [1:ORDERS-1];

  genvar order;
  generate
    for (order = 1; order < ORDERS; order = order + 1) begin : g_order
      wire signed [U_HIGH_W-1:0] u_high = s_u[order*U_W+U_LOW_W+:U_HIGH_W];
      wire signed [U_LOW_W:0] u_low = {1'b0, s_u[order*U_W+:U_LOW_W]};

      always @(posedge clk) begin
        model_high_1_reg[order] <= u_high * model_coef[order];
        model_low_1_reg[order]  <= u_low * model_coef[order];
      end
    end
  endgenerate

  // c*2^11 - alpha, the part of the error known at the read
  wire signed [ERR_W-1:0] offset = $signed(
      {{ERR_W - ADC_W - 11{s_code[ADC_W-1]}}, s_code, 11'b0}
  ) - $signed(
      {{ERR_W - PAR_W{s_alpha[PAR_W-1]}}, s_alpha}
  );

  reg signed [U_W-1:0] u0_1_reg;
  reg signed [ERR_W-1:0] offset_reg[1:2];
  reg signed [PAR_W-1:0] alpha_reg[1:5];
  reg signed [PAR_W-1:0] beta_reg[1:5];
  reg signed [PAR_W-1:0] phi_reg[1:5];
  integer stage;

  always @(posedge clk) begin
    u0_1_reg      <= s_u[0*U_W+:U_W];
    offset_reg[1] <= offset;
    offset_reg[2] <= offset_reg[1];
    alpha_reg[1]  <= s_alpha;
    beta_reg[1]   <= s_beta;
    phi_reg[1]    <= s_phi;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      alpha_reg[stage] <= alpha_reg[stage-1];
      beta_reg[stage]  <= beta_reg[stage-1];
      phi_reg[stage]   <= phi_reg[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Model sum P
  // ---------------------------------------------------------------------------
  // u_0 is added above the rounding point, which leaves the sum exact.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TERM_SUM_W-1:0] model_sum = $signed(
      {{TERM_SUM_W - U_W - 22{u0_1_reg[U_W-1]}}, u0_1_reg, 22'b0}
  ) + TERM_HALF + term_pair(
      model_high_1_reg[1], model_low_1_reg[1]
  ) + term_pair(
      model_high_1_reg[2], model_low_1_reg[2]
  ) + term_pair(
      model_high_1_reg[3], model_low_1_reg[3]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [MODEL_W-1:0] model_2_reg;

  always @(posedge clk) begin
    model_2_reg <= model_sum[TERM_SUM_W-1:22];
  end

  // ---------------------------------------------------------------------------
  // Products of Q and the part of e without them
  // ---------------------------------------------------------------------------
  // Q = P + rnd(beta*P, 22), because P*2^22 has no bits below the rounding
  // point. beta*P is taken as two products of P split at bit 12.
  wire signed [BETA_OP_W-1:0] gain_beta = beta_reg[2][BETA_OP_W-1:0];
  wire signed [MODEL_HIGH_W-1:0] model_high = model_2_reg[MODEL_W-1:MODEL_LOW_W];
  wire signed [MODEL_LOW_W:0] model_low = {1'b0, model_2_reg[MODEL_LOW_W-1:0]};

  reg signed [GAIN_P_W-1:0] gain_high_3_reg;
  reg signed [GAIN_P_W-1:0] gain_low_3_reg;
  reg signed [ERR_W-1:0] slack_3_reg;

  always @(posedge clk) begin
    gain_high_3_reg <= gain_beta * model_high;
    gain_low_3_reg <= gain_beta * model_low;
    slack_3_reg <= offset_reg[2] - $signed(
        {{ERR_W - MODEL_W - 2{model_2_reg[MODEL_W-1]}}, model_2_reg, 2'b00}
    );
  end

  // ---------------------------------------------------------------------------
  // Error
  // ---------------------------------------------------------------------------
  // With slack = c*2^11 - alpha - 4*P = 4*h + l and l in 0..3, the error is
  // 4*(h - rnd(beta*P, 22)) + l, and h - rnd(beta*P, 22) is the floor of
  // (h*2^22 - beta*P + 2^21 - 1)/2^22, so one sum gives e.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ERROR_SUM_W-1:0] error_sum = $signed(
      {{ERROR_SUM_W - ERR_W - 20{slack_3_reg[ERR_W-1]}}, slack_3_reg[ERR_W-1:2], ERROR_BIAS}
  ) - $signed(
      {{ERROR_SUM_W - GAIN_P_W - MODEL_LOW_W{gain_high_3_reg[GAIN_P_W-1]}},
       gain_high_3_reg,
       {MODEL_LOW_W{1'b0}}}
  ) - $signed(
      {{ERROR_SUM_W - GAIN_P_W{gain_low_3_reg[GAIN_P_W-1]}}, gain_low_3_reg}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [ERR_W-1:0] error = {error_sum[ERR_W+19:22], slack_3_reg[1:0]};

  reg signed [ERR_SAT_W-1:0] error_4_reg;

  always @(posedge clk) begin
    if (error[ERR_W-1:ERR_SAT_W-1] == {ERR_W - ERR_SAT_W + 1{error[ERR_W-1]}}) begin
      error_4_reg <= error[ERR_SAT_W-1:0];
    end else begin
      error_4_reg <= {error[ERR_W-1], {ERR_SAT_W - 1{~error[ERR_W-1]}}};
    end
  end

  // ---------------------------------------------------------------------------
  // Products of the parameter steps
  // ---------------------------------------------------------------------------
  wire signed [ERR_HIGH_W-1:0] error_high = error_4_reg[ERR_SAT_W-1:ERR_LOW_W];
  wire signed [ERR_LOW_W:0] error_low = {1'b0, error_4_reg[ERR_LOW_W-1:0]};
  wire [PARAMS*NORM_W-1:0] norms = {s_norm_phi, s_norm_beta, s_norm_alpha};
  wire [PARAMS*PAR_W-1:0] states = {phi_reg[5], beta_reg[5], alpha_reg[5]};
  wire [PARAMS*PAR_W-1:0] limits = {
    PHI_LIMIT[PAR_W-1:0], BETA_LIMIT[PAR_W-1:0], ALPHA_LIMIT[PAR_W-1:0]
  };
  wire [PARAMS*PAR_W-1:0] updated;
  wire [PARAMS-1:0] clamped;

  // parameter + rnd(ed*n, 18) is the floor of the update sum over 2^18,
  // because parameter*2^18 has no bits below the rounding point. The two
  // limit tests are separate sums with the limit folded in, so they do not
  // wait for the first.
  genvar param;
  generate
    for (param = 0; param < PARAMS; param = param + 1) begin : g_param
      wire signed [PAR_W-1:0] state = states[param*PAR_W+:PAR_W];
      wire signed [PAR_W-1:0] limit = limits[param*PAR_W+:PAR_W];
      wire signed [NORM_W-1:0] norm = norms[param*NORM_W+:NORM_W];

      reg signed [STEP_P_W-1:0] step_high_5_reg;
      reg signed [STEP_P_W-1:0] step_low_5_reg;

      always @(posedge clk) begin
        step_high_5_reg <= error_high * norm;
        step_low_5_reg  <= error_low * norm;
      end

      // Clamped add
      wire signed [UPDATE_SUM_W-1:0] above_bias = -($signed(
          {{UPDATE_SUM_W - PAR_W - 18{1'b0}}, limit + 1'b1, 18'b0}
      ));
      wire signed [UPDATE_SUM_W-1:0] below_bias = $signed(
          {{UPDATE_SUM_W - PAR_W - 18{1'b0}}, limit, 18'b0}
      );
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [UPDATE_SUM_W-1:0] sum = update_sum(
          state, step_high_5_reg, step_low_5_reg, {UPDATE_SUM_W{1'b0}}
      );
      wire signed [UPDATE_SUM_W-1:0] above = update_sum(
          state, step_high_5_reg, step_low_5_reg, above_bias
      );
      wire signed [UPDATE_SUM_W-1:0] below = update_sum(
          state, step_high_5_reg, step_low_5_reg, below_bias
      );
      /* verilator lint_on UNUSEDSIGNAL */

      // Above the limit when the sum minus (limit+1)*2^18 is not negative,
      // below it when the sum plus limit*2^18 is negative.
      wire high_out = ~above[UPDATE_SUM_W-1];
      wire low_out = below[UPDATE_SUM_W-1];

      assign updated[param*PAR_W+:PAR_W] = high_out ? limit : (low_out ? -limit : sum[PAR_W+17:18]);
      assign clamped[param] = high_out | low_out;
    end
  endgenerate

  assign m_error   = error_4_reg;
  assign m_alpha   = updated[0*PAR_W+:PAR_W];
  assign m_beta    = updated[1*PAR_W+:PAR_W];
  assign m_phi     = updated[2*PAR_W+:PAR_W];
  assign m_clamped = |clamped;

endmodule
