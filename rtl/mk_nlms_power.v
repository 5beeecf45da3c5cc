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

  localparam [SUM_W-1:0] HALF = 42'd2097152;

  input wire clk;
  input signed [PHI_OP_W-1:0] s_phi;
  output signed [PHI2_W-1:0] m_square;
  output signed [PHI3_W-1:0] m_cube;

  // rnd(a*b, 22) with b split at bit 10, so each stage holds products of at
  // most 20 by 10 bits and the next one their sum.
  function automatic [SUM_W-1:0] part_row;
    input signed [SQUARE_P_W-1:0] value;
    input integer shift;
    begin
      part_row = {{SUM_W - SQUARE_P_W{value[SQUARE_P_W-1]}}, value} << shift;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Square
  // ---------------------------------------------------------------------------
  wire [PHI_HIGH_W-1:0] phi_high = s_phi[PHI_OP_W-1:PHI_LOW_W];
  wire [ PHI_LOW_W-1:0] phi_low = s_phi[PHI_LOW_W-1:0];
  wire [SQUARE_P_W-1:0] square_high;
  wire [SQUARE_P_W-1:0] square_low;

  mk_nlms_mul #(
      .A_W     (PHI_OP_W),
      .B_W     (PHI_HIGH_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQUARE_P_W)
  ) u_square_high (
      .s_a      (s_phi),
      .s_b      (phi_high),
      .s_add    ({SQUARE_P_W{1'b0}}),
      .m_product(square_high)
  );

  mk_nlms_mul #(
      .A_W     (PHI_OP_W),
      .B_W     (PHI_LOW_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (SQUARE_P_W)
  ) u_square_low (
      .s_a      (s_phi),
      .s_b      (phi_low),
      .s_add    ({SQUARE_P_W{1'b0}}),
      .m_product(square_low)
  );

  reg signed [SQUARE_P_W-1:0] square_high_1_reg;
  reg signed [SQUARE_P_W-1:0] square_low_1_reg;
  reg [PHI_HIGH_W-1:0] phi_high_reg[1:2];
  reg [PHI_LOW_W-1:0] phi_low_reg[1:2];

  always @(posedge clk) begin
    square_high_1_reg <= square_high;
    square_low_1_reg  <= square_low;
    phi_high_reg[1]   <= phi_high;
    phi_low_reg[1]    <= phi_low;
    phi_high_reg[2]   <= phi_high_reg[1];
    phi_low_reg[2]    <= phi_low_reg[1];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] square_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(SUM_W)
  ) u_square_sum (
      .s_rows({HALF, part_row(square_low_1_reg, 0), part_row(square_high_1_reg, PHI_LOW_W)}),
      .m_sum (square_sum)
  );

  wire [PHI2_W-1:0] square = square_sum[PHI2_W+21:22];

  // ---------------------------------------------------------------------------
  // Cube
  // ---------------------------------------------------------------------------
  reg  [PHI2_W-1:0] square_2_reg;

  always @(posedge clk) begin
    square_2_reg <= square;
  end

  wire [CUBE_P_W-1:0] cube_high;
  wire [CUBE_P_W-1:0] cube_low;

  mk_nlms_mul #(
      .A_W     (PHI2_W),
      .B_W     (PHI_HIGH_W),
      .B_SIGNED(1),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (CUBE_P_W)
  ) u_cube_high (
      .s_a      (square_2_reg),
      .s_b      (phi_high_reg[2]),
      .s_add    ({CUBE_P_W{1'b0}}),
      .m_product(cube_high)
  );

  mk_nlms_mul #(
      .A_W     (PHI2_W),
      .B_W     (PHI_LOW_W),
      .B_SIGNED(0),
      .NEGATE  (0),
      .ADDEND  (0),
      .WIDTH   (CUBE_P_W)
  ) u_cube_low (
      .s_a      (square_2_reg),
      .s_b      (phi_low_reg[2]),
      .s_add    ({CUBE_P_W{1'b0}}),
      .m_product(cube_low)
  );

  reg signed [CUBE_P_W-1:0] cube_high_3_reg;
  reg signed [CUBE_P_W-1:0] cube_low_3_reg;

  always @(posedge clk) begin
    cube_high_3_reg <= cube_high;
    cube_low_3_reg  <= cube_low;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] cube_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_nlms_sum #(
      .ROWS (3),
      .WIDTH(SUM_W)
  ) u_cube_sum (
      .s_rows({
        HALF,
        part_row({{SQUARE_P_W - CUBE_P_W{cube_low_3_reg[CUBE_P_W-1]}}, cube_low_3_reg}, 0),
        part_row({{SQUARE_P_W - CUBE_P_W{cube_high_3_reg[CUBE_P_W-1]}}, cube_high_3_reg}, PHI_LOW_W)
      }),
      .m_sum(cube_sum)
  );

  assign m_square = square;
  assign m_cube   = cube_sum[PHI3_W+21:22];

endmodule
