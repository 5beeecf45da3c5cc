// =============================================================================
// mk_gsi_pass2.v : VDF row of one lane
// =============================================================================

module mk_gsi_pass2 #(
    parameter integer                              HALF       = 16,
    parameter integer                              TABLE_HALF = 16,
    parameter integer                              TAP_W      = 24,
    parameter integer                              SAMPLE_W   = 18,
    parameter integer                              V_W        = 20,
    parameter integer                              COEF_FRAC  = 20,
    parameter integer                              HINV_W     = 20,
    parameter integer                              HP1_W      = 20,
    parameter integer                              HP2_W      = 17,
    parameter integer                              HP3_W      = 14,
    parameter integer                              HP_FRAC    = 22,
    parameter integer                              Y_SHIFT    = 4,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TIMING_C1  = 0,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TIMING_C2  = 0,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TIMING_C3  = 0,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] BAND_C1    = 0,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] BAND_C2    = 0,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] BAND_C3    = 0
) (
    input  wire                       clk,
    // model, one clock ahead of the window
    input  wire                       s_model,
    // window, X[n-HALF] to X[n+HALF] without X[n]
    input  wire [2*HALF*SAMPLE_W-1:0] s_window,
    // bank select, with the window
    input  wire                       s_bank,
    // lane terms of both banks, one clock after the window
    input  wire [         HINV_W-1:0] s_hinv_a,
    input  wire [         HINV_W-1:0] s_hinv_b,
    input  wire [          HP1_W-1:0] s_hp1_a,
    input  wire [          HP1_W-1:0] s_hp1_b,
    input  wire [          HP2_W-1:0] s_hp2_a,
    input  wire [          HP2_W-1:0] s_hp2_b,
    input  wire [          HP3_W-1:0] s_hp3_a,
    input  wire [          HP3_W-1:0] s_hp3_b,
    // sample y, two clocks after the window
    input  wire [       SAMPLE_W-1:0] s_y,
    // four clocks after the window
    output reg  [       SAMPLE_W-1:0] m_x,
    output reg                        m_clip
);

  localparam integer HY_W = HINV_W + SAMPLE_W;
  localparam integer P1_W = HP1_W + V_W;
  localparam integer P2_W = HP2_W + V_W;
  localparam integer P3_W = HP3_W + V_W;
  localparam integer T_W = ((HY_W + Y_SHIFT > P1_W) ? HY_W + Y_SHIFT : P1_W) + 2;
  localparam integer QUOTIENT_W = T_W - HP_FRAC;

  // ---------------------------------------------------------------------------
  // Lane copies of the tag selects
  // ---------------------------------------------------------------------------
  // Every lane registers its own model and bank select, because a single
  // register would drive the row multiplexers of all 48 trees. The full-size
  // synthesis keeps the lane as a module, so the copies are not merged.
  reg model_reg;
  reg bank_reg;

  always @(posedge clk) begin
    model_reg <= s_model;
    bank_reg  <= s_bank;
  end

  // ---------------------------------------------------------------------------
  // Subfilters, two clocks
  // ---------------------------------------------------------------------------
  // V saturates without a clip flag, so the flag outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  wire [V_W-1:0] v1;
  wire [V_W-1:0] v2;
  wire [V_W-1:0] v3;

  mk_gsi_tap_sum #(
      .HALF       (HALF),
      .TABLE_HALF (TABLE_HALF),
      .TAP_W      (TAP_W),
      .SAMPLE_W   (SAMPLE_W),
      .OUT_W      (V_W),
      .ROUND_SHIFT(COEF_FRAC),
      .TAPS_0     (TIMING_C1),
      .TAPS_1     (BAND_C1)
  ) filter_1_i (
      .clk      (clk),
      .s_samples(s_window),
      .s_table  (model_reg),
      .m_value  (v1),
      .m_clip   ()
  );

  mk_gsi_tap_sum #(
      .HALF       (HALF),
      .TABLE_HALF (TABLE_HALF),
      .TAP_W      (TAP_W),
      .SAMPLE_W   (SAMPLE_W),
      .OUT_W      (V_W),
      .ROUND_SHIFT(COEF_FRAC),
      .TAPS_0     (TIMING_C2),
      .TAPS_1     (BAND_C2)
  ) filter_2_i (
      .clk      (clk),
      .s_samples(s_window),
      .s_table  (model_reg),
      .m_value  (v2),
      .m_clip   ()
  );

  mk_gsi_tap_sum #(
      .HALF       (HALF),
      .TABLE_HALF (TABLE_HALF),
      .TAP_W      (TAP_W),
      .SAMPLE_W   (SAMPLE_W),
      .OUT_W      (V_W),
      .ROUND_SHIFT(COEF_FRAC),
      .TAPS_0     (TIMING_C3),
      .TAPS_1     (BAND_C3)
  ) filter_3_i (
      .clk      (clk),
      .s_samples(s_window),
      .s_table  (model_reg),
      .m_value  (v3),
      .m_clip   ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Lane terms of the selected bank
  // ---------------------------------------------------------------------------
  reg [HINV_W-1:0] hinv_reg;
  reg [ HP1_W-1:0] hp1_reg;
  reg [ HP2_W-1:0] hp2_reg;
  reg [ HP3_W-1:0] hp3_reg;

  always @(posedge clk) begin
    hinv_reg <= bank_reg ? s_hinv_b : s_hinv_a;
    hp1_reg  <= bank_reg ? s_hp1_b : s_hp1_a;
    hp2_reg  <= bank_reg ? s_hp2_b : s_hp2_a;
    hp3_reg  <= bank_reg ? s_hp3_b : s_hp3_a;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  reg signed [HY_W-1:0] hy_reg;
  reg signed [P1_W-1:0] p1_reg;
  reg signed [P2_W-1:0] p2_reg;
  reg signed [P3_W-1:0] p3_reg;

  always @(posedge clk) begin
    hy_reg <= $signed(hinv_reg) * $signed(s_y);
    p1_reg <= $signed(hp1_reg) * $signed(v1);
    p2_reg <= $signed(hp2_reg) * $signed(v2);
    p3_reg <= $signed(hp3_reg) * $signed(v3);
  end

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  wire signed [T_W-1:0] hy_wide = {
    {(T_W - HY_W - Y_SHIFT) {hy_reg[HY_W-1]}}, hy_reg, {Y_SHIFT{1'b0}}
  };
  wire signed [T_W-1:0] p1_wide = {{(T_W - P1_W) {p1_reg[P1_W-1]}}, p1_reg};
  wire signed [T_W-1:0] p2_wide = {{(T_W - P2_W) {p2_reg[P2_W-1]}}, p2_reg};
  wire signed [T_W-1:0] p3_wide = {{(T_W - P3_W) {p3_reg[P3_W-1]}}, p3_reg};
  // The rounding shift drops the fraction bits of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [T_W-1:0] t_next = hy_wide - p1_wide - p2_wide - p3_wide + $signed(
      {{(T_W - HP_FRAC) {1'b0}}, 1'b1, {(HP_FRAC - 1) {1'b0}}}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  reg [QUOTIENT_W-1:0] quotient_reg;

  always @(posedge clk) quotient_reg <= t_next[T_W-1:HP_FRAC];

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  wire [QUOTIENT_W-SAMPLE_W:0] upper = quotient_reg[QUOTIENT_W-1:SAMPLE_W-1];

  always @(*) begin
    m_clip = !((&upper) || !(|upper));
    m_x    = quotient_reg[SAMPLE_W-1:0];
    if (m_clip) m_x = {quotient_reg[QUOTIENT_W-1], {(SAMPLE_W - 1) {~quotient_reg[QUOTIENT_W-1]}}};
  end

endmodule
