// =============================================================================
// mk_recip.v : pipelined reciprocal, seed table and Newton-Raphson
// =============================================================================

module mk_recip (
    clk,
    s_den,
    m_recip
);

  localparam integer DEN_W = 36;  // LSB 2^-30, at least 2^30
  localparam integer DEN_MSB_MIN = 30;
  localparam integer EXP_W = 3;
  localparam integer MANT_W = 21;  // D in [2^20, 2^21)
  localparam integer SEED_IDX_W = 7;
  localparam integer SEED_W = 10;  // LSB 2^-10
  localparam integer SEED_SHIFT_MAX = 5;
  localparam integer SEEDS = 1 << SEED_IDX_W;
  localparam integer PROD_W = MANT_W + SEED_W;
  localparam integer SCALED_W = SEED_W + SEED_SHIFT_MAX;
  localparam integer CORR_W = PROD_W + 1;
  localparam integer NR_W = SCALED_W + CORR_W;
  localparam integer RECIP_W = 23;  // LSB 2^-22, at most 2^22

  localparam [CORR_W-1:0] TWO = 32'h8000_0000;  // 2.0 at LSB 2^-30
  localparam [NR_W-1:0] NR_HALF = 47'h40_0000;
  localparam [EXP_W-1:0] EXP_MAX = 3'd5;

  input wire clk;
  input wire [DEN_W-1:0] s_den;
  output wire [RECIP_W-1:0] m_recip;

  // ---------------------------------------------------------------------------
  // Seed table
  // ---------------------------------------------------------------------------
  // SEED[j] = 2^18/(257 + 2j) rounded half up, computed at elaboration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SEEDS*SEED_W-1:0] seed_table;
    input integer entries;
    integer entry;
    integer value;
    begin
      seed_table = {SEEDS * SEED_W{1'b0}};
      for (entry = 0; entry < entries; entry = entry + 1) begin
        value = ((1 << 19) + 257 + 2 * entry) / (514 + 4 * entry);
        seed_table[entry*SEED_W+:SEED_W] = value[SEED_W-1:0];
      end
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam [SEEDS*SEED_W-1:0] SEED = seed_table(SEEDS);

  // ---------------------------------------------------------------------------
  // Normalize and seed
  // ---------------------------------------------------------------------------
  reg [ EXP_W-1:0] exponent;
  reg [MANT_W-1:0] mantissa;

  // Only the top six bits can lead, because 2^30 <= den < 2^36.
  always @(*) begin
    if (s_den[DEN_MSB_MIN+5]) begin
      exponent = 3'd5;
      mantissa = s_den[DEN_MSB_MIN+5-:MANT_W];
    end else if (s_den[DEN_MSB_MIN+4]) begin
      exponent = 3'd4;
      mantissa = s_den[DEN_MSB_MIN+4-:MANT_W];
    end else if (s_den[DEN_MSB_MIN+3]) begin
      exponent = 3'd3;
      mantissa = s_den[DEN_MSB_MIN+3-:MANT_W];
    end else if (s_den[DEN_MSB_MIN+2]) begin
      exponent = 3'd2;
      mantissa = s_den[DEN_MSB_MIN+2-:MANT_W];
    end else if (s_den[DEN_MSB_MIN+1]) begin
      exponent = 3'd1;
      mantissa = s_den[DEN_MSB_MIN+1-:MANT_W];
    end else begin
      exponent = 3'd0;
      mantissa = s_den[DEN_MSB_MIN-:MANT_W];
    end
  end

  reg [ EXP_W-1:0] exponent_1_reg;
  reg [MANT_W-1:0] mantissa_1_reg;
  reg [SEED_W-1:0] seed_1_reg;

  always @(posedge clk) begin
    exponent_1_reg <= exponent;
    mantissa_1_reg <= mantissa;
    seed_1_reg     <= SEED[mantissa[MANT_W-2-:SEED_IDX_W]*SEED_W+:SEED_W];
  end

  // ---------------------------------------------------------------------------
  // Newton-Raphson step
  // ---------------------------------------------------------------------------
  // 2^31 - t is formed with the product, so the next stage holds one multiply.
  wire [  PROD_W-1:0] product = mantissa_1_reg * seed_1_reg;

  reg  [  CORR_W-1:0] correction_2_reg;
  reg  [SCALED_W-1:0] scaled_2_reg;

  always @(posedge clk) begin
    correction_2_reg <= TWO - {1'b0, product};
    scaled_2_reg     <= {{SEED_SHIFT_MAX{1'b0}}, seed_1_reg} << (EXP_MAX - exponent_1_reg);
  end

  // The rounding drops the low bits, and the top bit stays clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NR_W-1:0] refined = scaled_2_reg * correction_2_reg + NR_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [RECIP_W-1:0] recip_3_reg;

  always @(posedge clk) begin
    recip_3_reg <= refined[RECIP_W+22:23];
  end

  assign m_recip = recip_3_reg;

endmodule
