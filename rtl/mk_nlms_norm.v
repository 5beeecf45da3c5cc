// =============================================================================
// mk_nlms_norm.v : normalized gradient of one slot
// =============================================================================

// Kept as a module in synthesis, so that each slot datapath is mapped on its
// own. Mapped inside all of mk_nlms, its products came out slower.
(* keep_hierarchy *)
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

  // Not inlined by the simulator. Each slot instance then compiles apart,
  // which keeps the testbench builds short.
  /*verilator no_inline_module*/

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam integer ORDERS = 4;
  localparam integer U_W = 23;  // LSB 2^-20
  localparam integer U_LOW_W = 11;  // unsigned low part of u_l
  localparam integer U_HIGH_W = U_W - U_LOW_W;
  localparam integer PHI_OP_W = 20;  // |phi| <= PHI_LIMIT < 2^19
  localparam integer PHI_LOW_W = 10;
  localparam integer PHI_HIGH_W = PHI_OP_W - PHI_LOW_W;
  localparam integer BETA_OP_W = 22;  // |beta| <= BETA_LIMIT = 2^20
  localparam integer PHI2_W = 17;
  localparam integer PHI2_LOW_W = 8;
  localparam integer PHI2_HIGH_W = PHI2_W - PHI2_LOW_W;
  localparam integer PHI3_W = 14;
  localparam integer K2_W = 22;  // (1+beta')*2*phi', LSB 2^-22
  localparam integer K3_W = 19;  // (1+beta')*3*phi2', LSB 2^-22
  localparam integer MU_W = 18;
  localparam integer ZETA_W = 24;
  localparam integer MODEL_W = 24;  // P', g3, LSB 2^-20
  localparam integer HALF_W = 12;  // halves of P', g3 and the scaled gradient
  localparam integer DEN_W = 36;
  localparam integer EXP_W = 3;
  localparam integer SEED_W = 10;
  localparam integer CORR_W = 12;
  localparam integer SCALED_W = 24;  // Pm, Gm, LSB 2^-18
  localparam integer MU_LOW_W = 12;
  localparam integer NORM_W = 22;  // n, LSB 2^-18

  // Product and sum widths
  localparam integer BPHI_P_W = BETA_OP_W + PHI_HIGH_W;
  localparam integer BSQ_P_W = BETA_OP_W + PHI2_HIGH_W;
  localparam integer K_SUM_W = 44;
  localparam integer UP_P_W = U_HIGH_W + BETA_OP_W;  // u_l half by a coefficient
  localparam integer TERM_SUM_W = 46;
  localparam integer SQ_P_W = 2 * HALF_W + 1;
  localparam integer MP_W = HALF_W + MU_W + 1;  // half of P' or g3 by mu
  localparam integer MP_SUM_W = MODEL_W + MU_W + 1;
  localparam integer DEN_SUM_W = 48;
  localparam integer SEED_P_W = HALF_W + SEED_W + 1;  // part by x0
  localparam integer STEP_P_W = SEED_P_W + CORR_W + 7;  // W*(2^18 + z)
  localparam integer STEP_SUM_W = STEP_P_W + HALF_W + 1;

  localparam signed [K_SUM_W-1:0] K2_HALF = 44'sd1048576;
  localparam signed [K_SUM_W-1:0] K3_HALF = 44'sd2097152;
  localparam signed [TERM_SUM_W-1:0] TERM_HALF = 46'sd2097152;
  localparam signed [MP_SUM_W-1:0] MP_HALF = 43'sd131072;
  localparam [DEN_SUM_W-1:0] DEN_BASE = 48'h0100_0000_0200;  // 2^40 + 2^9
  localparam signed [STEP_SUM_W-1:0] ALPHA_HALF = 55'sd33554432;  // 2^25
  localparam signed [STEP_SUM_W-1:0] GRAD_HALF = 55'sd134217728;  // 2^27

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
  // Rounding, saturation and sums of split products
  // ---------------------------------------------------------------------------
  // Each function drops the low bits of its argument by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [NORM_W-1:0] sat_norm;
    input signed [STEP_SUM_W-1:0] value;
    begin
      if (value[STEP_SUM_W-1:NORM_W-1] == {STEP_SUM_W - NORM_W + 1{value[STEP_SUM_W-1]}}) begin
        sat_norm = value[NORM_W-1:0];
      end else begin
        sat_norm = {value[STEP_SUM_W-1], {NORM_W - 1{~value[STEP_SUM_W-1]}}};
      end
    end
  endfunction

  // rnd(value, shift) with rnd(value, 0) = value
  function automatic signed [SCALED_W-1:0] round_by;
    input signed [SCALED_W-1:0] value;
    input [EXP_W-1:0] shift;
    reg signed [SCALED_W:0] sum;
    begin
      sum = {value[SCALED_W-1], value};
      if (shift != {EXP_W{1'b0}}) begin
        sum = sum + ({{SCALED_W{1'b0}}, 1'b1} <<< (shift - 1'b1));
      end
      sum = sum >>> shift;
      round_by = sum[SCALED_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The product of the high half of an operand, shifted to its weight, plus
  // the product of the low half
  function automatic signed [TERM_SUM_W-1:0] term_pair;
    input signed [UP_P_W-1:0] high;
    input signed [UP_P_W-1:0] low;
    begin
      term_pair = $signed({{TERM_SUM_W - UP_P_W - U_LOW_W{high[UP_P_W-1]}}, high,
                           {U_LOW_W{1'b0}}}) + $signed({{TERM_SUM_W - UP_P_W{low[UP_P_W-1]}}, low});
    end
  endfunction

  // (h*2^12 + l)^2 from h*h, h*l and l*l
  function automatic signed [DEN_SUM_W:0] square_parts;
    input signed [SQ_P_W-1:0] high_high;
    input signed [SQ_P_W-1:0] high_low;
    input signed [SQ_P_W-1:0] low_low;
    begin
      square_parts = $signed({{DEN_SUM_W + 1 - SQ_P_W{high_high[SQ_P_W-1]}}, high_high}) <<<
          (2 * HALF_W);
      square_parts = square_parts +
          ($signed({{DEN_SUM_W + 1 - SQ_P_W{high_low[SQ_P_W-1]}}, high_low}) <<< (HALF_W + 1));
      square_parts = square_parts + $signed({{DEN_SUM_W + 1 - SQ_P_W{low_low[SQ_P_W-1]}}, low_low});
    end
  endfunction

  function automatic signed [MP_SUM_W-1:0] mu_parts;
    input signed [MP_W-1:0] high;
    input signed [MP_W-1:0] low;
    begin
      mu_parts = $signed({{MP_SUM_W - MP_W - HALF_W{high[MP_W-1]}}, high, {HALF_W{1'b0}}}) +
          $signed({{MP_SUM_W - MP_W{low[MP_W-1]}}, low}) + MP_HALF;
    end
  endfunction

  function automatic signed [STEP_SUM_W-1:0] step_parts;
    input signed [STEP_P_W-1:0] high;
    input signed [STEP_P_W-1:0] low;
    input integer shift;
    begin
      step_parts = $signed({{STEP_SUM_W - STEP_P_W{high[STEP_P_W-1]}}, high}) <<< shift;
      step_parts = step_parts + $signed({{STEP_SUM_W - STEP_P_W{low[STEP_P_W-1]}}, low});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Products of k2 and k3 from the state read
  // ---------------------------------------------------------------------------
  wire signed [PHI_HIGH_W-1:0] phi_high = s_phi[PHI_OP_W-1:PHI_LOW_W];
  wire signed [PHI_LOW_W:0] phi_low = {1'b0, s_phi[PHI_LOW_W-1:0]};
  wire signed [PHI2_HIGH_W-1:0] phi2_high = s_phi2[PHI2_W-1:PHI2_LOW_W];
  wire signed [PHI2_LOW_W:0] phi2_low = {1'b0, s_phi2[PHI2_LOW_W-1:0]};

  reg signed [BPHI_P_W-1:0] beta_phi_high_5_reg;
  reg signed [BPHI_P_W-1:0] beta_phi_low_5_reg;
  reg signed [BSQ_P_W-1:0] beta_square_high_5_reg;
  reg signed [BSQ_P_W-1:0] beta_square_low_5_reg;
  reg signed [BETA_OP_W-1:0] beta_reg[5:6];
  reg signed [PHI_OP_W-1:0] phi_reg[5:6];
  reg signed [PHI2_W-1:0] phi2_reg[5:6];
  reg signed [PHI3_W-1:0] phi3_reg[5:6];

  always @(posedge clk) begin
    beta_phi_high_5_reg    <= s_beta * phi_high;
    beta_phi_low_5_reg     <= s_beta * phi_low;
    beta_square_high_5_reg <= s_beta * phi2_high;
    beta_square_low_5_reg  <= s_beta * phi2_low;
    beta_reg[5]            <= s_beta;
    phi_reg[5]             <= s_phi;
    phi2_reg[5]            <= s_phi2;
    phi3_reg[5]            <= s_phi3;
    beta_reg[6]            <= beta_reg[5];
    phi_reg[6]             <= phi_reg[5];
    phi2_reg[6]            <= phi2_reg[5];
    phi3_reg[6]            <= phi3_reg[5];
  end

  // ---------------------------------------------------------------------------
  // k2 = rnd((2^22 + beta')*phi', 21), k3 = rnd(3*(2^22 + beta')*phi2', 22)
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [K_SUM_W-1:0] k2_sum = $signed(
      {{K_SUM_W - PHI_OP_W - 22{phi_reg[5][PHI_OP_W-1]}}, phi_reg[5], 22'b0}
  ) + $signed(
      {{K_SUM_W - BPHI_P_W - PHI_LOW_W{beta_phi_high_5_reg[BPHI_P_W-1]}},
       beta_phi_high_5_reg,
       {PHI_LOW_W{1'b0}}}
  ) + $signed(
      {{K_SUM_W - BPHI_P_W{beta_phi_low_5_reg[BPHI_P_W-1]}}, beta_phi_low_5_reg}
  ) + K2_HALF;
  wire signed [K_SUM_W-1:0] gain_square = $signed(
      {{K_SUM_W - PHI2_W - 22{phi2_reg[5][PHI2_W-1]}}, phi2_reg[5], 22'b0}
  ) + $signed(
      {{K_SUM_W - BSQ_P_W - PHI2_LOW_W{beta_square_high_5_reg[BSQ_P_W-1]}},
       beta_square_high_5_reg,
       {PHI2_LOW_W{1'b0}}}
  ) + $signed(
      {{K_SUM_W - BSQ_P_W{beta_square_low_5_reg[BSQ_P_W-1]}}, beta_square_low_5_reg}
  );
  wire signed [K_SUM_W-1:0] k3_sum = gain_square + (gain_square <<< 1) + K3_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [K2_W-1:0] k2_6_reg;
  reg signed [K3_W-1:0] k3_6_reg;
  reg [ORDERS*U_W-1:0] u_6_reg;
  reg [MU_W-1:0] mu_reg[6:10];
  reg [ZETA_W-1:0] zeta_reg[6:9];
  reg lms_reg[6:13];
  integer stage;

  // u_l and the configuration arrive from another unit and are registered
  // before any arithmetic.
  always @(posedge clk) begin
    k2_6_reg    <= k2_sum[K2_W+20:21];
    k3_6_reg    <= k3_sum[K3_W+21:22];
    u_6_reg     <= s_u;
    mu_reg[6]   <= s_mu;
    zeta_reg[6] <= s_zeta;
    lms_reg[6]  <= s_lms;
    for (stage = 7; stage <= 10; stage = stage + 1) begin
      mu_reg[stage] <= mu_reg[stage-1];
    end
    for (stage = 7; stage <= 9; stage = stage + 1) begin
      zeta_reg[stage] <= zeta_reg[stage-1];
    end
    for (stage = 7; stage <= 13; stage = stage + 1) begin
      lms_reg[stage] <= lms_reg[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Products of P' and g3
  // ---------------------------------------------------------------------------
  // u_l is split at bit 11. Order l multiplies phi'^l for P' and the slope
  // coefficient beta', k2, k3 for g3.
  wire signed [BETA_OP_W-1:0] model_coef[1:ORDERS-1];
  wire signed [BETA_OP_W-1:0] slope_coef[1:ORDERS-1];

  assign model_coef[1] = {{BETA_OP_W - PHI_OP_W{phi_reg[6][PHI_OP_W-1]}}, phi_reg[6]};
  assign model_coef[2] = {{BETA_OP_W - PHI2_W{phi2_reg[6][PHI2_W-1]}}, phi2_reg[6]};
  assign model_coef[3] = {{BETA_OP_W - PHI3_W{phi3_reg[6][PHI3_W-1]}}, phi3_reg[6]};
  assign slope_coef[1] = beta_reg[6];
  assign slope_coef[2] = k2_6_reg;
  assign slope_coef[3] = {{BETA_OP_W - K3_W{k3_6_reg[K3_W-1]}}, k3_6_reg};

  reg signed [UP_P_W-1:0] model_high_7_reg[1:ORDERS-1];
  reg signed [UP_P_W-1:0] model_low_7_reg[1:ORDERS-1];
  reg signed [UP_P_W-1:0] slope_high_7_reg[1:ORDERS-1];
  reg signed [UP_P_W-1:0] slope_low_7_reg[1:ORDERS-1];
  reg signed [U_W-1:0] u0_7_reg;
  reg signed [U_W-1:0] u1_7_reg;

  genvar order;
  generate
    for (order = 1; order < ORDERS; order = order + 1) begin : g_order
      wire signed [U_HIGH_W-1:0] u_high = u_6_reg[order*U_W+U_LOW_W+:U_HIGH_W];
      wire signed [U_LOW_W:0] u_low = {1'b0, u_6_reg[order*U_W+:U_LOW_W]};

      always @(posedge clk) begin
        model_high_7_reg[order] <= u_high * model_coef[order];
        model_low_7_reg[order]  <= u_low * model_coef[order];
        slope_high_7_reg[order] <= u_high * slope_coef[order];
        slope_low_7_reg[order]  <= u_low * slope_coef[order];
      end
    end
  endgenerate

  always @(posedge clk) begin
    u0_7_reg <= u_6_reg[0+:U_W];
    u1_7_reg <= u_6_reg[U_W+:U_W];
  end

  // ---------------------------------------------------------------------------
  // P' and g3
  // ---------------------------------------------------------------------------
  // u_0 and u_1 are added above the rounding point, which leaves the sums exact.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TERM_SUM_W-1:0] model_sum = $signed(
      {{TERM_SUM_W - U_W - 22{u0_7_reg[U_W-1]}}, u0_7_reg, 22'b0}
  ) + TERM_HALF + term_pair(
      model_high_7_reg[1], model_low_7_reg[1]
  ) + term_pair(
      model_high_7_reg[2], model_low_7_reg[2]
  ) + term_pair(
      model_high_7_reg[3], model_low_7_reg[3]
  );
  wire signed [TERM_SUM_W-1:0] slope_sum = $signed(
      {{TERM_SUM_W - U_W - 22{u1_7_reg[U_W-1]}}, u1_7_reg, 22'b0}
  ) + TERM_HALF + term_pair(
      slope_high_7_reg[1], slope_low_7_reg[1]
  ) + term_pair(
      slope_high_7_reg[2], slope_low_7_reg[2]
  ) + term_pair(
      slope_high_7_reg[3], slope_low_7_reg[3]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [MODEL_W-1:0] model_8_reg;
  reg signed [MODEL_W-1:0] slope_8_reg;

  always @(posedge clk) begin
    model_8_reg <= model_sum[TERM_SUM_W-1:22];
    slope_8_reg <= slope_sum[TERM_SUM_W-1:22];
  end

  // ---------------------------------------------------------------------------
  // Products of den, Pm and Gm
  // ---------------------------------------------------------------------------
  // P' and g3 are split at bit 12, so each square is three products.
  wire signed [HALF_W-1:0] model_high = model_8_reg[MODEL_W-1:HALF_W];
  wire signed [HALF_W:0] model_low = {1'b0, model_8_reg[HALF_W-1:0]};
  wire signed [HALF_W-1:0] slope_high = slope_8_reg[MODEL_W-1:HALF_W];
  wire signed [HALF_W:0] slope_low = {1'b0, slope_8_reg[HALF_W-1:0]};
  wire signed [MU_W:0] mu_operand = {1'b0, mu_reg[8]};

  reg signed [SQ_P_W-1:0] model_hh_9_reg;
  reg signed [SQ_P_W-1:0] model_hl_9_reg;
  reg signed [SQ_P_W-1:0] model_ll_9_reg;
  reg signed [SQ_P_W-1:0] slope_hh_9_reg;
  reg signed [SQ_P_W-1:0] slope_hl_9_reg;
  reg signed [SQ_P_W-1:0] slope_ll_9_reg;
  reg signed [MP_W-1:0] model_mu_high_9_reg;
  reg signed [MP_W-1:0] model_mu_low_9_reg;
  reg signed [MP_W-1:0] slope_mu_high_9_reg;
  reg signed [MP_W-1:0] slope_mu_low_9_reg;

  always @(posedge clk) begin
    model_hh_9_reg      <= model_high * model_high;
    model_hl_9_reg      <= model_high * model_low;
    model_ll_9_reg      <= model_low * model_low;
    slope_hh_9_reg      <= slope_high * slope_high;
    slope_hl_9_reg      <= slope_high * slope_low;
    slope_ll_9_reg      <= slope_low * slope_low;
    model_mu_high_9_reg <= model_high * mu_operand;
    model_mu_low_9_reg  <= model_low * mu_operand;
    slope_mu_high_9_reg <= slope_high * mu_operand;
    slope_mu_low_9_reg  <= slope_low * mu_operand;
  end

  // ---------------------------------------------------------------------------
  // den = rnd(2^40 + zeta*2^10 + P'^2 + g3^2, 10), Pm and Gm
  // ---------------------------------------------------------------------------
  // Both squares are positive and below 2^46, so the sum never wraps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DEN_SUM_W:0] den_sum = $signed(
      {1'b0, DEN_BASE}
  ) + $signed(
      {{DEN_SUM_W - ZETA_W - 9{1'b0}}, zeta_reg[9], 10'b0}
  ) + square_parts(
      model_hh_9_reg, model_hl_9_reg, model_ll_9_reg
  ) + square_parts(
      slope_hh_9_reg, slope_hl_9_reg, slope_ll_9_reg
  );
  wire signed [MP_SUM_W-1:0] model_mu_sum = mu_parts(model_mu_high_9_reg, model_mu_low_9_reg);
  wire signed [MP_SUM_W-1:0] slope_mu_sum = mu_parts(slope_mu_high_9_reg, slope_mu_low_9_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [DEN_W-1:0] den_10_reg;
  reg signed [SCALED_W-1:0] model_mu_10_reg;
  reg signed [SCALED_W-1:0] slope_mu_10_reg;

  always @(posedge clk) begin
    den_10_reg      <= den_sum[DEN_W+9:10];
    model_mu_10_reg <= model_mu_sum[SCALED_W+17:18];
    slope_mu_10_reg <= slope_mu_sum[SCALED_W+17:18];
  end

  // ---------------------------------------------------------------------------
  // Reciprocal seed, rounding by E and the LMS terms
  // ---------------------------------------------------------------------------
  wire [EXP_W-1:0] exponent;
  wire [SEED_W-1:0] seed;
  wire signed [CORR_W-1:0] correction;

  mk_recip u_recip (
      .clk         (clk),
      .s_den       (den_10_reg),
      .m_exponent  (exponent),
      .m_seed      (seed),
      .m_correction(correction)
  );

  // mu is positive, so it is rounded through the signed helper with a clear
  // sign bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] mu_rounded = round_by({{SCALED_W - MU_W{1'b0}}, mu_reg[10]}, exponent);
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [SCALED_W-1:0] model_mu_11_reg;
  reg signed [SCALED_W-1:0] slope_mu_11_reg;
  reg [MU_W-1:0] mu_11_reg;
  reg signed [NORM_W-1:0] lms_alpha_reg[11:13];
  reg signed [NORM_W-1:0] lms_beta_reg[11:13];
  reg signed [NORM_W-1:0] lms_phi_reg[11:13];
  integer lms_stage;

  always @(posedge clk) begin
    model_mu_11_reg <= round_by(model_mu_10_reg, exponent);
    slope_mu_11_reg <= round_by(slope_mu_10_reg, exponent);
    mu_11_reg <= mu_rounded[MU_W-1:0];
    lms_alpha_reg[11] <= {{NORM_W - MU_W - 2{1'b0}}, mu_reg[10], 2'b00};
    lms_beta_reg[11] <= sat_norm(
        {{STEP_SUM_W - SCALED_W{model_mu_10_reg[SCALED_W-1]}}, model_mu_10_reg}
    );
    lms_phi_reg[11] <= sat_norm(
        {{STEP_SUM_W - SCALED_W{slope_mu_10_reg[SCALED_W-1]}}, slope_mu_10_reg}
    );
    for (lms_stage = 12; lms_stage <= 13; lms_stage = lms_stage + 1) begin
      lms_alpha_reg[lms_stage] <= lms_alpha_reg[lms_stage-1];
      lms_beta_reg[lms_stage]  <= lms_beta_reg[lms_stage-1];
      lms_phi_reg[lms_stage]   <= lms_phi_reg[lms_stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Products with x0 and with 2^18 + z
  // ---------------------------------------------------------------------------
  // Parts in the order alpha high, alpha low, beta high, beta low, phi high,
  // phi low
  wire signed [SEED_W:0] seed_operand = {1'b0, seed};
  wire signed [SEED_P_W-1:0] seed_part[0:5];

  assign seed_part[0] = {{SEED_P_W - MU_W + MU_LOW_W{1'b0}}, mu_11_reg[MU_W-1:MU_LOW_W]};
  assign seed_part[1] = {{SEED_P_W - MU_LOW_W{1'b0}}, mu_11_reg[MU_LOW_W-1:0]};
  assign seed_part[2] = {
    {SEED_P_W - HALF_W{model_mu_11_reg[SCALED_W-1]}}, model_mu_11_reg[SCALED_W-1:HALF_W]
  };
  assign seed_part[3] = {{SEED_P_W - HALF_W{1'b0}}, model_mu_11_reg[HALF_W-1:0]};
  assign seed_part[4] = {
    {SEED_P_W - HALF_W{slope_mu_11_reg[SCALED_W-1]}}, slope_mu_11_reg[SCALED_W-1:HALF_W]
  };
  assign seed_part[5] = {{SEED_P_W - HALF_W{1'b0}}, slope_mu_11_reg[HALF_W-1:0]};

  reg signed [SEED_P_W-1:0] part_12_reg[0:5];
  reg signed [STEP_P_W-1:0] part_13_reg[0:5];

  // W*(2^18 + z) is taken as W*2^18 + W*z, so no add precedes the multiply.
  genvar part;
  generate
    for (part = 0; part < 6; part = part + 1) begin : g_part
      wire signed [SEED_P_W-1:0] part_value = part_12_reg[part];

      always @(posedge clk) begin
        part_12_reg[part] <= seed_part[part] * seed_operand;
        part_13_reg[part] <= $signed(
            {{STEP_P_W - SEED_P_W - 18{part_value[SEED_P_W-1]}}, part_value, 18'b0}
        ) + part_value * correction;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Normalized gradient
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_SUM_W-1:0] alpha_sum = step_parts(
      part_13_reg[0], part_13_reg[1], MU_LOW_W
  ) + ALPHA_HALF;
  wire signed [STEP_SUM_W-1:0] beta_sum = step_parts(
      part_13_reg[2], part_13_reg[3], HALF_W
  ) + GRAD_HALF;
  wire signed [STEP_SUM_W-1:0] phi_sum = step_parts(
      part_13_reg[4], part_13_reg[5], HALF_W
  ) + GRAD_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [NORM_W-1:0] norm_alpha_reg;
  reg signed [NORM_W-1:0] norm_beta_reg;
  reg signed [NORM_W-1:0] norm_phi_reg;

  always @(posedge clk) begin
    if (lms_reg[13]) begin
      norm_alpha_reg <= lms_alpha_reg[13];
      norm_beta_reg  <= lms_beta_reg[13];
      norm_phi_reg   <= lms_phi_reg[13];
    end else begin
      norm_alpha_reg <= alpha_sum[NORM_W+25:26];
      norm_beta_reg  <= sat_norm(beta_sum >>> 28);
      norm_phi_reg   <= sat_norm(phi_sum >>> 28);
    end
  end

  assign m_norm_alpha = norm_alpha_reg;
  assign m_norm_beta  = norm_beta_reg;
  assign m_norm_phi   = norm_phi_reg;

endmodule
