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
    // window and model, X[n-HALF] to X[n+HALF] without X[n]
    input  wire [2*HALF*SAMPLE_W-1:0] s_window,
    input  wire                       s_model,
    // lane terms, two clocks later
    input  wire [         HINV_W-1:0] s_hinv,
    input  wire [          HP1_W-1:0] s_hp1,
    input  wire [          HP2_W-1:0] s_hp2,
    input  wire [          HP3_W-1:0] s_hp3,
    input  wire [       SAMPLE_W-1:0] s_y,
    // two clocks after the lane terms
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
      .s_table  (s_model),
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
      .s_table  (s_model),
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
      .s_table  (s_model),
      .m_value  (v3),
      .m_clip   ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  reg signed [HY_W-1:0] hy_reg;
  reg signed [P1_W-1:0] p1_reg;
  reg signed [P2_W-1:0] p2_reg;
  reg signed [P3_W-1:0] p3_reg;

  always @(posedge clk) begin
    hy_reg <= $signed(s_hinv) * $signed(s_y);
    p1_reg <= $signed(s_hp1) * $signed(v1);
    p2_reg <= $signed(s_hp2) * $signed(v2);
    p3_reg <= $signed(s_hp3) * $signed(v3);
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
