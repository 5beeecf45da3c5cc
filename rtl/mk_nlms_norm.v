// =============================================================================
// mk_nlms_norm.v : normalized gradient of one slot
// =============================================================================

// Kept as a module in synthesis, so that each slot datapath is mapped on its
// own. Mapped inside all of mk_nlms, its adders came out far slower.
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
  localparam integer MU_HIGH_W = MU_W - MU_LOW_W;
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

  // Constants, each in the bits that its row leaves free
  localparam [K_SUM_W-1:0] K2_HALF = 44'd1048576;  // 2^20
  localparam [K_SUM_W-1:0] K3_HALF = 44'd2097152;  // 2^21
  localparam [MP_SUM_W-1:0] MP_HALF = 43'd131072;  // 2^17
  localparam [DEN_SUM_W-1:0] DEN_BASE = 48'h0100_0000_0200;  // 2^40 + 2^9
  localparam [STEP_SUM_W-1:0] ALPHA_HALF = 55'd33554432;  // 2^25
  localparam [STEP_SUM_W-1:0] GRAD_HALF = 55'd134217728;  // 2^27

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
  // Rounding, saturation and rows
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

  // A split product term as a sum row: sign-extended and shifted to its weight
  function automatic [TERM_SUM_W-1:0] term_row;
    input signed [UP_P_W-1:0] value;
    input integer shift;
    begin
      term_row = {{TERM_SUM_W - UP_P_W{value[UP_P_W-1]}}, value} << shift;
    end
  endfunction

  function automatic [DEN_SUM_W-1:0] square_row;
    input signed [SQ_P_W-1:0] value;
    input integer shift;
    begin
      square_row = {{DEN_SUM_W - SQ_P_W{value[SQ_P_W-1]}}, value} << shift;
    end
  endfunction

  function automatic [MP_SUM_W-1:0] mu_row;
    input signed [MP_W-1:0] value;
    input integer shift;
    begin
      mu_row = {{MP_SUM_W - MP_W{value[MP_W-1]}}, value} << shift;
    end
  endfunction

  function automatic [STEP_SUM_W-1:0] step_row;
    input signed [STEP_P_W-1:0] value;
    input integer shift;
    begin
      step_row = {{STEP_SUM_W - STEP_P_W{value[STEP_P_W-1]}}, value} << shift;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Products of k2 and k3 from the state read
  // ---------------------------------------------------------------------------
  wire [PHI_HIGH_W-1:0] phi_high = s_phi[PHI_OP_W-1:PHI_LOW_W];
  wire [PHI_LOW_W-1:0] phi_low = s_phi[PHI_LOW_W-1:0];
  wire [PHI2_HIGH_W-1:0] phi2_high = s_phi2[PHI2_W-1:PHI2_LOW_W];
  wire [PHI2_LOW_W-1:0] phi2_low = s_phi2[PHI2_LOW_W-1:0];
  wire [BPHI_P_W-1:0] beta_phi_high;
  wire [BPHI_P_W-1:0] beta_phi_low;
  wire [BSQ_P_W-1:0] beta_square_high;
  wire [BSQ_P_W-1:0] beta_square_low;

  mk_nlms_mul #(
      .A_W     (BETA_OP_W),
      .B_W     (PHI_HIGH_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (BPHI_P_W)
  ) u_beta_phi_high (
      .s_a      (s_beta),
      .s_b      (phi_high),
      .s_add    ({BPHI_P_W{1'b0}}),
      .m_product(beta_phi_high)
  );

  mk_nlms_mul #(
      .A_W     (BETA_OP_W),
      .B_W     (PHI_LOW_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (BPHI_P_W)
  ) u_beta_phi_low (
      .s_a      (s_beta),
      .s_b      (phi_low),
      .s_add    ({BPHI_P_W{1'b0}}),
      .m_product(beta_phi_low)
  );

  mk_nlms_mul #(
      .A_W     (BETA_OP_W),
      .B_W     (PHI2_HIGH_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (BSQ_P_W)
  ) u_beta_square_high (
      .s_a      (s_beta),
      .s_b      (phi2_high),
      .s_add    ({BSQ_P_W{1'b0}}),
      .m_product(beta_square_high)
  );

  mk_nlms_mul #(
      .A_W     (BETA_OP_W),
      .B_W     (PHI2_LOW_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (BSQ_P_W)
  ) u_beta_square_low (
      .s_a      (s_beta),
      .s_b      (phi2_low),
      .s_add    ({BSQ_P_W{1'b0}}),
      .m_product(beta_square_low)
  );

  reg signed [BPHI_P_W-1:0] beta_phi_high_5_reg;
  reg signed [BPHI_P_W-1:0] beta_phi_low_5_reg;
  reg signed [BSQ_P_W-1:0] beta_square_high_5_reg;
  reg signed [BSQ_P_W-1:0] beta_square_low_5_reg;
  reg signed [BETA_OP_W-1:0] beta_reg[5:6];
  reg signed [PHI_OP_W-1:0] phi_reg[5:6];
  reg signed [PHI2_W-1:0] phi2_reg[5:6];
  reg signed [PHI3_W-1:0] phi3_reg[5:6];

  always @(posedge clk) begin
    beta_phi_high_5_reg    <= beta_phi_high;
    beta_phi_low_5_reg     <= beta_phi_low;
    beta_square_high_5_reg <= beta_square_high;
    beta_square_low_5_reg  <= beta_square_low;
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
  wire [K_SUM_W-1:0] phi_row = {
    {K_SUM_W - PHI_OP_W - 22{phi_reg[5][PHI_OP_W-1]}}, phi_reg[5], 22'b0
  };
  wire [K_SUM_W-1:0] phi2_row = {
    {K_SUM_W - PHI2_W - 22{phi2_reg[5][PHI2_W-1]}}, phi2_reg[5], 22'b0
  };
  wire [K_SUM_W-1:0] bph_row = {
    {K_SUM_W - BPHI_P_W - PHI_LOW_W{beta_phi_high_5_reg[BPHI_P_W-1]}},
    beta_phi_high_5_reg,
    {PHI_LOW_W{1'b0}}
  };
  wire [K_SUM_W-1:0] bpl_row = {
    {K_SUM_W - BPHI_P_W{beta_phi_low_5_reg[BPHI_P_W-1]}}, beta_phi_low_5_reg
  };
  wire [K_SUM_W-1:0] bsh_row = {
    {K_SUM_W - BSQ_P_W - PHI2_LOW_W{beta_square_high_5_reg[BSQ_P_W-1]}},
    beta_square_high_5_reg,
    {PHI2_LOW_W{1'b0}}
  };
  wire [K_SUM_W-1:0] bsl_row = {
    {K_SUM_W - BSQ_P_W{beta_square_low_5_reg[BSQ_P_W-1]}}, beta_square_low_5_reg
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [K_SUM_W-1:0] k2_sum;
  wire [K_SUM_W-1:0] k3_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_nlms_sum #(
      .ROWS (4),
      .WIDTH(K_SUM_W)
  ) u_k2_sum (
      .s_rows({K2_HALF, bpl_row, bph_row, phi_row}),
      .m_sum (k2_sum)
  );

  // Three times the sum is taken as the rows and the rows doubled.
  mk_nlms_sum #(
      .ROWS (7),
      .WIDTH(K_SUM_W)
  ) u_k3_sum (
      .s_rows({K3_HALF, bsl_row << 1, bsl_row, bsh_row << 1, bsh_row, phi2_row << 1, phi2_row}),
      .m_sum (k3_sum)
  );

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
      wire [U_HIGH_W-1:0] u_high = u_6_reg[order*U_W+U_LOW_W+:U_HIGH_W];
      wire [ U_LOW_W-1:0] u_low = u_6_reg[order*U_W+:U_LOW_W];
      wire [  UP_P_W-1:0] model_term_high;
      wire [  UP_P_W-1:0] model_term_low;
      wire [  UP_P_W-1:0] slope_term_high;
      wire [  UP_P_W-1:0] slope_term_low;

      mk_nlms_mul #(
          .A_W     (BETA_OP_W),
          .B_W     (U_HIGH_W),
          .B_SIGNED(1),
          .NEGATE  (0),
          .ADDEND  (0),
          .WIDTH   (UP_P_W)
      ) u_model_high (
          .s_a      (model_coef[order]),
          .s_b      (u_high),
          .s_add    ({UP_P_W{1'b0}}),
          .m_product(model_term_high)
      );

      mk_nlms_mul #(
          .A_W     (BETA_OP_W),
          .B_W     (U_LOW_W),
          .B_SIGNED(0),
          .NEGATE  (0),
          .ADDEND  (0),
          .WIDTH   (UP_P_W)
      ) u_model_low (
          .s_a      (model_coef[order]),
          .s_b      (u_low),
          .s_add    ({UP_P_W{1'b0}}),
          .m_product(model_term_low)
      );

      mk_nlms_mul #(
          .A_W     (BETA_OP_W),
          .B_W     (U_HIGH_W),
          .B_SIGNED(1),
          .NEGATE  (0),
          .ADDEND  (0),
          .WIDTH   (UP_P_W)
      ) u_slope_high (
          .s_a      (slope_coef[order]),
          .s_b      (u_high),
          .s_add    ({UP_P_W{1'b0}}),
          .m_product(slope_term_high)
      );

      mk_nlms_mul #(
          .A_W     (BETA_OP_W),
          .B_W     (U_LOW_W),
          .B_SIGNED(0),
          .NEGATE  (0),
          .ADDEND  (0),
          .WIDTH   (UP_P_W)
      ) u_slope_low (
          .s_a      (slope_coef[order]),
          .s_b      (u_low),
          .s_add    ({UP_P_W{1'b0}}),
          .m_product(slope_term_low)
      );

      always @(posedge clk) begin
        model_high_7_reg[order] <= model_term_high;
        model_low_7_reg[order]  <= model_term_low;
        slope_high_7_reg[order] <= slope_term_high;
        slope_low_7_reg[order]  <= slope_term_low;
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
  // u_0 and u_1 sit above the rounding point, so the rounding half fills the
  // free bits of their row and the sums stay exact.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_SUM_W-1:0] model_sum;
  wire [TERM_SUM_W-1:0] slope_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_nlms_sum #(
      .ROWS (7),
      .WIDTH(TERM_SUM_W)
  ) u_model_sum (
      .s_rows({
        term_row(model_low_7_reg[3], 0),
        term_row(model_high_7_reg[3], U_LOW_W),
        term_row(model_low_7_reg[2], 0),
        term_row(model_high_7_reg[2], U_LOW_W),
        term_row(model_low_7_reg[1], 0),
        term_row(model_high_7_reg[1], U_LOW_W),
        {{TERM_SUM_W - U_W - 22{u0_7_reg[U_W-1]}}, u0_7_reg, 1'b1, 21'b0}
      }),
      .m_sum(model_sum)
  );

  mk_nlms_sum #(
      .ROWS (7),
      .WIDTH(TERM_SUM_W)
  ) u_slope_sum (
      .s_rows({
        term_row(slope_low_7_reg[3], 0),
        term_row(slope_high_7_reg[3], U_LOW_W),
        term_row(slope_low_7_reg[2], 0),
        term_row(slope_high_7_reg[2], U_LOW_W),
        term_row(slope_low_7_reg[1], 0),
        term_row(slope_high_7_reg[1], U_LOW_W),
        {{TERM_SUM_W - U_W - 22{u1_7_reg[U_W-1]}}, u1_7_reg, 1'b1, 21'b0}
      }),
      .m_sum(slope_sum)
  );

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
  wire [HALF_W-1:0] model_high = model_8_reg[MODEL_W-1:HALF_W];
  wire [HALF_W-1:0] model_low = model_8_reg[HALF_W-1:0];
  wire [HALF_W-1:0] slope_high = slope_8_reg[MODEL_W-1:HALF_W];
  wire [HALF_W-1:0] slope_low = slope_8_reg[HALF_W-1:0];
  wire [MU_W:0] mu_operand = {1'b0, mu_reg[8]};
  wire [SQ_P_W-1:0] model_hh;
  wire [SQ_P_W-1:0] model_hl;
  wire [SQ_P_W-1:0] model_ll;
  wire [SQ_P_W-1:0] slope_hh;
  wire [SQ_P_W-1:0] slope_hl;
  wire [SQ_P_W-1:0] slope_ll;
  wire [MP_W-1:0] model_mu_high;
  wire [MP_W-1:0] model_mu_low;
  wire [MP_W-1:0] slope_mu_high;
  wire [MP_W-1:0] slope_mu_low;

  mk_nlms_mul #(
      .A_W     (HALF_W),
      .B_W     (HALF_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQ_P_W)
  ) u_model_hh (
      .s_a      (model_high),
      .s_b      (model_high),
      .s_add    ({SQ_P_W{1'b0}}),
      .m_product(model_hh)
  );

  mk_nlms_mul #(
      .A_W     (HALF_W),
      .B_W     (HALF_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQ_P_W)
  ) u_model_hl (
      .s_a      (model_high),
      .s_b      (model_low),
      .s_add    ({SQ_P_W{1'b0}}),
      .m_product(model_hl)
  );

  mk_nlms_mul #(
      .A_W     (HALF_W + 1),
      .B_W     (HALF_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQ_P_W)
  ) u_model_ll (
      .s_a      ({1'b0, model_low}),
      .s_b      (model_low),
      .s_add    ({SQ_P_W{1'b0}}),
      .m_product(model_ll)
  );

  mk_nlms_mul #(
      .A_W     (HALF_W),
      .B_W     (HALF_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQ_P_W)
  ) u_slope_hh (
      .s_a      (slope_high),
      .s_b      (slope_high),
      .s_add    ({SQ_P_W{1'b0}}),
      .m_product(slope_hh)
  );

  mk_nlms_mul #(
      .A_W     (HALF_W),
      .B_W     (HALF_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQ_P_W)
  ) u_slope_hl (
      .s_a      (slope_high),
      .s_b      (slope_low),
      .s_add    ({SQ_P_W{1'b0}}),
      .m_product(slope_hl)
  );

  mk_nlms_mul #(
      .A_W     (HALF_W + 1),
      .B_W     (HALF_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQ_P_W)
  ) u_slope_ll (
      .s_a      ({1'b0, slope_low}),
      .s_b      (slope_low),
      .s_add    ({SQ_P_W{1'b0}}),
      .m_product(slope_ll)
  );

  mk_nlms_mul #(
      .A_W     (MU_W + 1),
      .B_W     (HALF_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (MP_W)
  ) u_model_mu_high (
      .s_a      (mu_operand),
      .s_b      (model_high),
      .s_add    ({MP_W{1'b0}}),
      .m_product(model_mu_high)
  );

  mk_nlms_mul #(
      .A_W     (MU_W + 1),
      .B_W     (HALF_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (MP_W)
  ) u_model_mu_low (
      .s_a      (mu_operand),
      .s_b      (model_low),
      .s_add    ({MP_W{1'b0}}),
      .m_product(model_mu_low)
  );

  mk_nlms_mul #(
      .A_W     (MU_W + 1),
      .B_W     (HALF_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (MP_W)
  ) u_slope_mu_high (
      .s_a      (mu_operand),
      .s_b      (slope_high),
      .s_add    ({MP_W{1'b0}}),
      .m_product(slope_mu_high)
  );

  mk_nlms_mul #(
      .A_W     (MU_W + 1),
      .B_W     (HALF_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (MP_W)
  ) u_slope_mu_low (
      .s_a      (mu_operand),
      .s_b      (slope_low),
      .s_add    ({MP_W{1'b0}}),
      .m_product(slope_mu_low)
  );

  reg signed [SQ_P_W-1:0] model_hh_9_reg;
  reg signed [SQ_P_W-1:0] model_hl_9_reg;
  reg signed [SQ_P_W-1:0] model_ll_9_reg;
  reg signed [SQ_P_W-1:0] slope_hh_9_reg;
  reg signed [SQ_P_W-1:0] slope_hl_9_reg;
  reg signed [SQ_P_W-1:0] slope_ll_9_reg;
  reg signed [  MP_W-1:0] model_mu_high_9_reg;
  reg signed [  MP_W-1:0] model_mu_low_9_reg;
  reg signed [  MP_W-1:0] slope_mu_high_9_reg;
  reg signed [  MP_W-1:0] slope_mu_low_9_reg;

  always @(posedge clk) begin
    model_hh_9_reg      <= model_hh;
    model_hl_9_reg      <= model_hl;
    model_ll_9_reg      <= model_ll;
    slope_hh_9_reg      <= slope_hh;
    slope_hl_9_reg      <= slope_hl;
    slope_ll_9_reg      <= slope_ll;
    model_mu_high_9_reg <= model_mu_high;
    model_mu_low_9_reg  <= model_mu_low;
    slope_mu_high_9_reg <= slope_mu_high;
    slope_mu_low_9_reg  <= slope_mu_low;
  end

  // ---------------------------------------------------------------------------
  // den = rnd(2^40 + zeta*2^10 + P'^2 + g3^2, 10), Pm and Gm
  // ---------------------------------------------------------------------------
  // Both squares are positive and below 2^46, so the sum never wraps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEN_SUM_W-1:0] den_sum;
  wire [ MP_SUM_W-1:0] model_mu_sum;
  wire [ MP_SUM_W-1:0] slope_mu_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_nlms_sum #(
      .ROWS (7),
      .WIDTH(DEN_SUM_W)
  ) u_den_sum (
      .s_rows({
        square_row(slope_ll_9_reg, 0),
        square_row(slope_hl_9_reg, HALF_W + 1),
        square_row(slope_hh_9_reg, 2 * HALF_W),
        square_row(model_ll_9_reg, 0),
        square_row(model_hl_9_reg, HALF_W + 1),
        square_row(model_hh_9_reg, 2 * HALF_W),
        DEN_BASE | {{DEN_SUM_W - ZETA_W - 10{1'b0}}, zeta_reg[9], 10'b0}
      }),
      .m_sum(den_sum)
  );

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(MP_SUM_W)
  ) u_model_mu_sum (
      .s_rows({MP_HALF, mu_row(model_mu_low_9_reg, 0), mu_row(model_mu_high_9_reg, HALF_W)}),
      .m_sum (model_mu_sum)
  );

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(MP_SUM_W)
  ) u_slope_mu_sum (
      .s_rows({MP_HALF, mu_row(slope_mu_low_9_reg, 0), mu_row(slope_mu_high_9_reg, HALF_W)}),
      .m_sum (slope_mu_sum)
  );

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
  // Products with x0
  // ---------------------------------------------------------------------------
  // Parts of mu, Pm and Gm are the multiplicands, so each product has the ten
  // rows of x0.
  wire [SEED_P_W*6-1:0] seed_parts = {
    {{SEED_P_W - MU_HIGH_W{1'b0}}, mu_11_reg[MU_W-1:MU_LOW_W]},
    {{SEED_P_W - MU_LOW_W{1'b0}}, mu_11_reg[MU_LOW_W-1:0]},
    {{SEED_P_W - HALF_W{model_mu_11_reg[SCALED_W-1]}}, model_mu_11_reg[SCALED_W-1:HALF_W]},
    {{SEED_P_W - HALF_W{1'b0}}, model_mu_11_reg[HALF_W-1:0]},
    {{SEED_P_W - HALF_W{slope_mu_11_reg[SCALED_W-1]}}, slope_mu_11_reg[SCALED_W-1:HALF_W]},
    {{SEED_P_W - HALF_W{1'b0}}, slope_mu_11_reg[HALF_W-1:0]}
  };

  // Parts in the order alpha high, alpha low, beta high, beta low, phi high,
  // phi low
  reg signed [SEED_P_W-1:0] part_12_reg[0:5];
  reg signed [STEP_P_W-1:0] part_13_reg[0:5];

  genvar part;
  generate
    for (part = 0; part < 6; part = part + 1) begin : g_part
      wire [SEED_P_W-1:0] seed_product;
      wire [STEP_P_W-1:0] step_product;
      wire [SEED_P_W-1:0] part_value = part_12_reg[part];

      mk_nlms_mul #(
          .A_W     (SEED_P_W),
          .B_W     (SEED_W),
          .B_SIGNED(0),
          .NEGATE  (0),
          .ADDEND  (0),
          .WIDTH   (SEED_P_W)
      ) u_seed (
          .s_a      (seed_parts[(5-part)*SEED_P_W+:SEED_P_W]),
          .s_b      (seed),
          .s_add    ({SEED_P_W{1'b0}}),
          .m_product(seed_product)
      );

      // W*(2^18 + z) is taken as W*z with W*2^18 as one more row.
      mk_nlms_mul #(
          .A_W     (SEED_P_W),
          .B_W     (CORR_W),
          .B_SIGNED(1),
          .NEGATE  (0),
          .ADDEND  (1),
          .WIDTH   (STEP_P_W)
      ) u_step (
          .s_a      (part_value),
          .s_b      (correction),
          .s_add    ({{STEP_P_W - SEED_P_W - 18{part_value[SEED_P_W-1]}}, part_value, 18'b0}),
          .m_product(step_product)
      );

      always @(posedge clk) begin
        part_12_reg[part] <= seed_product;
        part_13_reg[part] <= step_product;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Normalized gradient
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_SUM_W-1:0] alpha_sum;
  wire signed [STEP_SUM_W-1:0] beta_sum;
  wire signed [STEP_SUM_W-1:0] phi_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(STEP_SUM_W)
  ) u_alpha_sum (
      .s_rows({ALPHA_HALF, step_row(part_13_reg[1], 0), step_row(part_13_reg[0], MU_LOW_W)}),
      .m_sum (alpha_sum)
  );

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(STEP_SUM_W)
  ) u_beta_sum (
      .s_rows({GRAD_HALF, step_row(part_13_reg[3], 0), step_row(part_13_reg[2], HALF_W)}),
      .m_sum (beta_sum)
  );

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(STEP_SUM_W)
  ) u_phi_sum (
      .s_rows({GRAD_HALF, step_row(part_13_reg[5], 0), step_row(part_13_reg[4], HALF_W)}),
      .m_sum (phi_sum)
  );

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
