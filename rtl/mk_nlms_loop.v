// =============================================================================
// mk_nlms_loop.v : error, step and clamped update of one slot
// =============================================================================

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

  `include "mk_defs.vh"

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam integer ORDERS = 4;
  localparam integer U_W = 23;  // LSB 2^-20
  localparam integer PHI_OP_W = 20;
  localparam integer BETA_OP_W = 22;
  localparam integer PHI2_W = 17;
  localparam integer PHI3_W = 14;
  localparam integer MODEL_W = 24;  // P, Q, LSB 2^-20
  localparam integer TERM_SUM_W = 45;
  localparam integer GAIN_W = 24;
  localparam integer GAIN_P_W = GAIN_W + MODEL_W;
  localparam integer ERR_W = 27;  // LSB 2^-22
  localparam integer ERR_SAT_W = 24;
  localparam integer NORM_W = 22;  // LSB 2^-18
  localparam integer STEP_P_W = ERR_SAT_W + NORM_W;
  localparam integer DELTA_W = 28;  // LSB 2^-22
  localparam integer SUM_W = DELTA_W + 1;

  localparam signed [TERM_SUM_W:0] TERM_HALF = 46'sd2097152;
  localparam signed [GAIN_P_W-1:0] GAIN_HALF = 48'sd2097152;
  localparam signed [STEP_P_W-1:0] STEP_HALF = 46'sd131072;
  localparam signed [SUM_W-1:0] ALPHA_MAX = ALPHA_LIMIT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] BETA_MAX = BETA_LIMIT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] PHI_MAX = PHI_LIMIT[SUM_W-1:0];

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
  // Rounding and clamping
  // ---------------------------------------------------------------------------
  // Each function drops the low bits of its argument by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [MODEL_W-1:0] term_round;
    input signed [U_W-1:0] whole;
    input signed [TERM_SUM_W-1:0] sum;
    reg signed [TERM_SUM_W:0] rounded;
    begin
      rounded    = $signed({whole, 22'b0}) + sum + TERM_HALF;
      term_round = rounded[TERM_SUM_W:22];
    end
  endfunction

  function automatic signed [MODEL_W-1:0] gain_round;
    input signed [BETA_OP_W-1:0] beta;
    input signed [MODEL_W-1:0] value;
    reg signed [GAIN_P_W-1:0] rounded;
    begin
      rounded = $signed({{GAIN_P_W - MODEL_W - 22{value[MODEL_W-1]}}, value, 22'b0}) +
          beta * value + GAIN_HALF;
      gain_round = rounded[MODEL_W+21:22];
    end
  endfunction

  function automatic signed [DELTA_W-1:0] step_round;
    input signed [STEP_P_W-1:0] product;
    reg signed [STEP_P_W-1:0] rounded;
    begin
      rounded    = product + STEP_HALF;
      step_round = rounded[STEP_P_W-1:18];
    end
  endfunction

  function automatic signed [PAR_W-1:0] clamp;
    input signed [SUM_W-1:0] value;
    input signed [SUM_W-1:0] limit;
    begin
      if (value > limit) begin
        clamp = limit[PAR_W-1:0];
      end else if (value < -limit) begin
        clamp = -limit[PAR_W-1:0];
      end else begin
        clamp = value[PAR_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic outside;
    input signed [SUM_W-1:0] value;
    input signed [SUM_W-1:0] limit;
    begin
      outside = (value > limit) || (value < -limit);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // The clamp keeps |phi| and |beta| inside the operand widths.
  wire signed [U_W-1:0] u1 = s_u[1*U_W+:U_W];
  wire signed [U_W-1:0] u2 = s_u[2*U_W+:U_W];
  wire signed [U_W-1:0] u3 = s_u[3*U_W+:U_W];

  reg signed [U_W+PHI_OP_W-1:0] p1_1_reg;
  reg signed [U_W+PHI2_W-1:0] p2_1_reg;
  reg signed [U_W+PHI3_W-1:0] p3_1_reg;
  reg signed [U_W-1:0] u0_1_reg;
  reg signed [PAR_W-1:0] alpha_reg[1:5];
  reg signed [PAR_W-1:0] beta_reg[1:5];
  reg signed [PAR_W-1:0] phi_reg[1:5];
  reg signed [ADC_W-1:0] code_reg[1:3];
  integer stage;

  always @(posedge clk) begin
    p1_1_reg     <= u1 * $signed(s_phi[PHI_OP_W-1:0]);
    p2_1_reg     <= u2 * s_phi2;
    p3_1_reg     <= u3 * s_phi3;
    u0_1_reg     <= s_u[0*U_W+:U_W];
    alpha_reg[1] <= s_alpha;
    beta_reg[1]  <= s_beta;
    phi_reg[1]   <= s_phi;
    code_reg[1]  <= s_code;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      alpha_reg[stage] <= alpha_reg[stage-1];
      beta_reg[stage]  <= beta_reg[stage-1];
      phi_reg[stage]   <= phi_reg[stage-1];
    end
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      code_reg[stage] <= code_reg[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Model sum P and product Q
  // ---------------------------------------------------------------------------
  wire signed [TERM_SUM_W-1:0] model_sum =
      {{TERM_SUM_W - U_W - PHI_OP_W{p1_1_reg[U_W+PHI_OP_W-1]}}, p1_1_reg} +
      {{TERM_SUM_W - U_W - PHI2_W{p2_1_reg[U_W+PHI2_W-1]}}, p2_1_reg} +
      {{TERM_SUM_W - U_W - PHI3_W{p3_1_reg[U_W+PHI3_W-1]}}, p3_1_reg};

  reg signed [MODEL_W-1:0] model_2_reg;
  reg signed [MODEL_W-1:0] product_3_reg;

  // u_0 is added above the rounding point, which leaves the sum exact.
  always @(posedge clk) begin
    model_2_reg <= term_round(u0_1_reg, model_sum);
  end

  // (2^22 + beta)*P is taken as P*2^22 + beta*P, so no add precedes the multiply.
  always @(posedge clk) begin
    product_3_reg <= gain_round(beta_reg[2][BETA_OP_W-1:0], model_2_reg);
  end

  // ---------------------------------------------------------------------------
  // Error
  // ---------------------------------------------------------------------------
  wire signed [ERR_W-1:0] error = $signed(
      {{ERR_W - ADC_W - 11{code_reg[3][ADC_W-1]}}, code_reg[3], 11'b0}
  ) - $signed(
      {{ERR_W - PAR_W{alpha_reg[3][PAR_W-1]}}, alpha_reg[3]}
  ) - $signed(
      {{ERR_W - MODEL_W - 2{product_3_reg[MODEL_W-1]}}, product_3_reg, 2'b00}
  );

  reg signed [ERR_SAT_W-1:0] error_4_reg;

  always @(posedge clk) begin
    if (error[ERR_W-1:ERR_SAT_W-1] == {ERR_W - ERR_SAT_W + 1{error[ERR_W-1]}}) begin
      error_4_reg <= error[ERR_SAT_W-1:0];
    end else begin
      error_4_reg <= {error[ERR_W-1], {ERR_SAT_W - 1{~error[ERR_W-1]}}};
    end
  end

  // ---------------------------------------------------------------------------
  // Parameter steps
  // ---------------------------------------------------------------------------
  reg signed [DELTA_W-1:0] delta_alpha_5_reg;
  reg signed [DELTA_W-1:0] delta_beta_5_reg;
  reg signed [DELTA_W-1:0] delta_phi_5_reg;

  always @(posedge clk) begin
    delta_alpha_5_reg <= step_round(error_4_reg * s_norm_alpha);
    delta_beta_5_reg  <= step_round(error_4_reg * s_norm_beta);
    delta_phi_5_reg   <= step_round(error_4_reg * s_norm_phi);
  end

  // ---------------------------------------------------------------------------
  // Clamped add
  // ---------------------------------------------------------------------------
  wire signed [SUM_W-1:0] alpha_sum = $signed(
      {alpha_reg[5][PAR_W-1], {DELTA_W - PAR_W{alpha_reg[5][PAR_W-1]}}, alpha_reg[5]}
  ) + $signed(
      {delta_alpha_5_reg[DELTA_W-1], delta_alpha_5_reg}
  );
  wire signed [SUM_W-1:0] beta_sum = $signed(
      {beta_reg[5][PAR_W-1], {DELTA_W - PAR_W{beta_reg[5][PAR_W-1]}}, beta_reg[5]}
  ) + $signed(
      {delta_beta_5_reg[DELTA_W-1], delta_beta_5_reg}
  );
  wire signed [SUM_W-1:0] phi_sum = $signed(
      {phi_reg[5][PAR_W-1], {DELTA_W - PAR_W{phi_reg[5][PAR_W-1]}}, phi_reg[5]}
  ) + $signed(
      {delta_phi_5_reg[DELTA_W-1], delta_phi_5_reg}
  );

  assign m_error = error_4_reg;
  assign m_alpha = clamp(alpha_sum, ALPHA_MAX);
  assign m_beta = clamp(beta_sum, BETA_MAX);
  assign m_phi = clamp(phi_sum, PHI_MAX);
  assign m_clamped = outside(
      alpha_sum, ALPHA_MAX
  ) | outside(
      beta_sum, BETA_MAX
  ) | outside(
      phi_sum, PHI_MAX
  );

endmodule
