// =============================================================================
// mk_nlms_norm.v : normalized gradient of one slot
// =============================================================================

module mk_nlms_norm (
    clk,
    s_u,
    s_beta,
    s_phi,
    s_phi2,
    s_phi3,
    s_mu,
    s_zeta,
    s_lms,
    m_norm_alpha,
    m_norm_beta,
    m_norm_phi
);

  `include "mk_defs.vh"

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam integer ORDERS = 4;
  localparam integer U_W = 23;  // LSB 2^-20
  localparam integer PHI_OP_W = 20;  // |phi| <= PHI_LIMIT < 2^19
  localparam integer BETA_OP_W = 22;  // |beta| <= BETA_LIMIT = 2^20
  localparam integer PHI2_W = 17;
  localparam integer PHI3_W = 14;
  localparam integer MU_W = 18;
  localparam integer ZETA_W = 24;
  localparam integer MODEL_W = 24;  // P, dP, g3, LSB 2^-20
  localparam integer TERM_SUM_W = 45;
  localparam integer GAIN_W = 24;  // 2^22 + beta
  localparam integer GAIN_P_W = GAIN_W + MODEL_W;
  localparam integer SQUARE_W = 2 * MODEL_W;
  localparam integer DEN_W = 36;
  localparam integer DEN_SUM_W = 48;
  localparam integer RECIP_W = 23;
  localparam integer STEP_W = 21;  // m, LSB 2^-18
  localparam integer STEP_P_W = MU_W + RECIP_W;
  localparam integer NORM_W = 22;  // n, LSB 2^-18
  localparam integer NORM_P_W = MODEL_W + STEP_W + 1;

  localparam signed [TERM_SUM_W:0] TERM_HALF = 46'sd2097152;
  localparam signed [GAIN_P_W-1:0] GAIN_HALF = 48'sd2097152;
  localparam [DEN_SUM_W-1:0] DEN_BASE = 48'h0100_0000_0200;  // 2^40 + 2^9
  localparam [STEP_P_W-1:0] STEP_HALF = 41'h8_0000;
  localparam signed [NORM_P_W-1:0] NORM_HALF = 46'sd524288;

  input wire clk;
  input wire [ORDERS*U_W-1:0] s_u;
  input signed [BETA_OP_W-1:0] s_beta;
  input signed [PHI_OP_W-1:0] s_phi;
  input signed [PHI2_W-1:0] s_phi2;
  input signed [PHI3_W-1:0] s_phi3;
  input wire [MU_W-1:0] s_mu;
  input wire [ZETA_W-1:0] s_zeta;
  input wire s_lms;
  output signed [NORM_W-1:0] m_norm_alpha;
  output signed [NORM_W-1:0] m_norm_beta;
  output signed [NORM_W-1:0] m_norm_phi;

  // ---------------------------------------------------------------------------
  // Rounding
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

  function automatic [SQUARE_W-2:0] square;
    input signed [MODEL_W-1:0] value;
    reg signed [SQUARE_W-1:0] product;
    begin
      product = value * value;
      square  = product[SQUARE_W-2:0];
    end
  endfunction

  function automatic signed [NORM_W-1:0] norm_round;
    input signed [NORM_P_W-1:0] product;
    reg signed [NORM_P_W-1:0] rounded;
    begin
      rounded = product + NORM_HALF;
      if (rounded[NORM_P_W-1:NORM_W+19] == {NORM_P_W - NORM_W - 19{rounded[NORM_P_W-1]}}) begin
        norm_round = rounded[NORM_W+19:20];
      end else begin
        norm_round = {rounded[NORM_P_W-1], {NORM_W - 1{~rounded[NORM_P_W-1]}}};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [U_W-1:0] u0 = s_u[0*U_W+:U_W];
  wire signed [U_W-1:0] u1 = s_u[1*U_W+:U_W];
  wire signed [U_W-1:0] u2 = s_u[2*U_W+:U_W];
  wire signed [U_W-1:0] u3 = s_u[3*U_W+:U_W];

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  reg signed [U_W+PHI_OP_W-1:0] a1_1_reg;
  reg signed [U_W+PHI2_W-1:0] a2_1_reg;
  reg signed [U_W+PHI3_W-1:0] a3_1_reg;
  reg signed [U_W+PHI_OP_W-1:0] b2_1_reg;
  reg signed [U_W+PHI2_W-1:0] b3_1_reg;
  reg signed [U_W-1:0] u0_1_reg;
  reg signed [U_W-1:0] u1_1_reg;
  reg signed [BETA_OP_W-1:0] beta_reg[1:2];
  reg [ZETA_W-1:0] zeta_reg[1:3];
  reg [MU_W-1:0] mu_reg[1:7];
  reg lms_reg[1:7];
  integer stage;
  integer model_stage;
  integer gain_stage;

  always @(posedge clk) begin
    a1_1_reg    <= u1 * s_phi;
    a2_1_reg    <= u2 * s_phi2;
    a3_1_reg    <= u3 * s_phi3;
    b2_1_reg    <= u2 * s_phi;
    b3_1_reg    <= u3 * s_phi2;
    u0_1_reg    <= u0;
    u1_1_reg    <= u1;
    beta_reg[1] <= s_beta;
    beta_reg[2] <= beta_reg[1];
    zeta_reg[1] <= s_zeta;
    mu_reg[1]   <= s_mu;
    lms_reg[1]  <= s_lms;
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      zeta_reg[stage] <= zeta_reg[stage-1];
    end
    for (stage = 2; stage <= 7; stage = stage + 1) begin
      mu_reg[stage]  <= mu_reg[stage-1];
      lms_reg[stage] <= lms_reg[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Model sum P' and slope dP'
  // ---------------------------------------------------------------------------
  wire signed [TERM_SUM_W-1:0] model_sum =
      {{TERM_SUM_W - U_W - PHI_OP_W{a1_1_reg[U_W+PHI_OP_W-1]}}, a1_1_reg} +
      {{TERM_SUM_W - U_W - PHI2_W{a2_1_reg[U_W+PHI2_W-1]}}, a2_1_reg} +
      {{TERM_SUM_W - U_W - PHI3_W{a3_1_reg[U_W+PHI3_W-1]}}, a3_1_reg};
  wire signed [TERM_SUM_W-1:0] slope_sum =
      {{TERM_SUM_W - U_W - PHI_OP_W - 1{b2_1_reg[U_W+PHI_OP_W-1]}}, b2_1_reg, 1'b0} +
      {{TERM_SUM_W - U_W - PHI2_W{b3_1_reg[U_W+PHI2_W-1]}}, b3_1_reg} +
      {{TERM_SUM_W - U_W - PHI2_W - 1{b3_1_reg[U_W+PHI2_W-1]}}, b3_1_reg, 1'b0};

  reg signed [MODEL_W-1:0] model_reg[2:8];
  reg signed [MODEL_W-1:0] slope_2_reg;

  // u_0 and u_1 are added above the rounding point, which leaves the sum exact.
  always @(posedge clk) begin
    model_reg[2] <= term_round(u0_1_reg, model_sum);
    slope_2_reg  <= term_round(u1_1_reg, slope_sum);
    for (model_stage = 3; model_stage <= 8; model_stage = model_stage + 1) begin
      model_reg[model_stage] <= model_reg[model_stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Gradient phi term g3
  // ---------------------------------------------------------------------------
  // (2^22 + beta)*dP is taken as dP*2^22 + beta*dP, so no add precedes the multiply.
  reg signed [MODEL_W-1:0] slope_gain_reg[3:8];
  reg [SQUARE_W-2:0] model_square_3_reg;

  always @(posedge clk) begin
    slope_gain_reg[3]  <= gain_round(beta_reg[2], slope_2_reg);
    model_square_3_reg <= square(model_reg[2]);
    for (gain_stage = 4; gain_stage <= 8; gain_stage = gain_stage + 1) begin
      slope_gain_reg[gain_stage] <= slope_gain_reg[gain_stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Denominator zeta + 1 + P'^2 + g3^2
  // ---------------------------------------------------------------------------
  // P'^2 is formed a clock ahead, in parallel with g3.
  wire [SQUARE_W-2:0] slope_square = square(slope_gain_reg[3]);

  // Both squares are positive and below 2^46, so the sum is unsigned.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEN_SUM_W-1:0] den_sum = DEN_BASE +
      {{DEN_SUM_W - ZETA_W - 10{1'b0}}, zeta_reg[3], 10'b0} +
      {1'b0, model_square_3_reg} + {1'b0, slope_square};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [DEN_W-1:0] den_4_reg;

  always @(posedge clk) begin
    den_4_reg <= den_sum[DEN_W+9:10];
  end

  // ---------------------------------------------------------------------------
  // Reciprocal, three clocks
  // ---------------------------------------------------------------------------
  wire [RECIP_W-1:0] recip;

  mk_recip u_recip (
      .clk    (clk),
      .s_den  (den_4_reg),
      .m_recip(recip)
  );

  // ---------------------------------------------------------------------------
  // Step factor and normalized gradient
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STEP_P_W-1:0] step_product = mu_reg[7] * recip + STEP_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [  STEP_W-1:0] step_8_reg;

  always @(posedge clk) begin
    if (lms_reg[7]) begin
      step_8_reg <= {1'b0, mu_reg[7], 2'b00};
    end else begin
      step_8_reg <= step_product[STEP_W+19:20];
    end
  end

  wire signed [  STEP_W:0] step_signed = {1'b0, step_8_reg};

  reg signed  [NORM_W-1:0] norm_alpha_reg;
  reg signed  [NORM_W-1:0] norm_beta_reg;
  reg signed  [NORM_W-1:0] norm_phi_reg;

  always @(posedge clk) begin
    norm_alpha_reg <= step_signed;
    norm_beta_reg  <= norm_round(model_reg[8] * step_signed);
    norm_phi_reg   <= norm_round(slope_gain_reg[8] * step_signed);
  end

  assign m_norm_alpha = norm_alpha_reg;
  assign m_norm_beta  = norm_beta_reg;
  assign m_norm_phi   = norm_phi_reg;

endmodule
