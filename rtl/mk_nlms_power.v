// =============================================================================
// mk_nlms_power.v : phi squared and cubed from split products
// =============================================================================

module mk_nlms_power (
    clk,
    s_phi,
    m_square,
    m_cube
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam integer PHI_OP_W = 20;  // |phi| <= PHI_LIMIT < 2^19, LSB 2^-22
  localparam integer PHI_LOW_W = 10;  // unsigned low part of phi
  localparam integer PHI_HIGH_W = PHI_OP_W - PHI_LOW_W;
  localparam integer PHI2_W = 17;
  localparam integer PHI3_W = 14;
  localparam integer SQUARE_P_W = PHI_OP_W + PHI_HIGH_W;
  localparam integer CUBE_P_W = PHI2_W + PHI_HIGH_W;
  localparam integer SUM_W = 42;

  localparam signed [SUM_W-1:0] HALF = 42'sd2097152;

  input wire clk;
  input signed [PHI_OP_W-1:0] s_phi;
  output signed [PHI2_W-1:0] m_square;
  output signed [PHI3_W-1:0] m_cube;

  // rnd(a*b, 22) with b split at bit 10, so each stage holds products of at
  // most 20 by 10 bits and the next one their sum.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [SUM_W-1:0] pair_sum;
    input signed [SQUARE_P_W-1:0] high;
    input signed [SQUARE_P_W-1:0] low;
    begin
      pair_sum =
          $signed({{SUM_W - SQUARE_P_W - PHI_LOW_W{high[SQUARE_P_W-1]}}, high, {PHI_LOW_W{1'b0}}}) +
          $signed({{SUM_W - SQUARE_P_W{low[SQUARE_P_W-1]}}, low}) + HALF;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Square
  // ---------------------------------------------------------------------------
  wire signed [PHI_HIGH_W-1:0] phi_high = s_phi[PHI_OP_W-1:PHI_LOW_W];
  wire signed [PHI_LOW_W:0] phi_low = {1'b0, s_phi[PHI_LOW_W-1:0]};

  reg signed [SQUARE_P_W-1:0] square_high_1_reg;
  reg signed [SQUARE_P_W-1:0] square_low_1_reg;
  reg signed [PHI_HIGH_W-1:0] phi_high_reg[1:2];
  reg signed [PHI_LOW_W:0] phi_low_reg[1:2];

  always @(posedge clk) begin
    square_high_1_reg <= s_phi * phi_high;
    square_low_1_reg  <= s_phi * phi_low;
    phi_high_reg[1]   <= phi_high;
    phi_low_reg[1]    <= phi_low;
    phi_high_reg[2]   <= phi_high_reg[1];
    phi_low_reg[2]    <= phi_low_reg[1];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] square_sum = pair_sum(square_high_1_reg, square_low_1_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PHI2_W-1:0] square = square_sum[PHI2_W+21:22];

  // ---------------------------------------------------------------------------
  // Cube
  // ---------------------------------------------------------------------------
  reg signed [PHI2_W-1:0] square_2_reg;
  reg signed [CUBE_P_W-1:0] cube_high_3_reg;
  reg signed [CUBE_P_W-1:0] cube_low_3_reg;

  always @(posedge clk) begin
    square_2_reg    <= square;
    cube_high_3_reg <= square_2_reg * phi_high_reg[2];
    cube_low_3_reg  <= square_2_reg * phi_low_reg[2];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] cube_sum = pair_sum(
      {
        {SQUARE_P_W - CUBE_P_W{cube_high_3_reg[CUBE_P_W-1]}}, cube_high_3_reg
      },
      {
        {SQUARE_P_W - CUBE_P_W{cube_low_3_reg[CUBE_P_W-1]}}, cube_low_3_reg
      }
  );
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_square = square;
  assign m_cube   = cube_sum[PHI3_W+21:22];

endmodule
