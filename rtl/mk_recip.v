// =============================================================================
// mk_recip.v : reciprocal seed table and Newton-Raphson correction
// =============================================================================

module mk_recip (
    clk,
    s_den,
    m_exponent,
    m_seed,
    m_correction
);

  localparam integer DEN_W = 36;  // LSB 2^-30, at least 2^30
  localparam integer DEN_MSB_MIN = 30;
  localparam integer EXP_W = 3;
  localparam integer MANT_W = 21;  // D in [2^20, 2^21)
  localparam integer SEED_IDX_W = 7;
  localparam integer SEED_W = 10;  // LSB 2^-10
  localparam integer SEEDS = 1 << SEED_IDX_W;
  localparam integer PROD_W = MANT_W + SEED_W;
  localparam integer CORR_W = 12;  // z, -1106 to 1104

  localparam signed [PROD_W:0] ONE_HALF = 32'sh4000_0800;  // 2^30 + 2^11

  input wire clk;
  input wire [DEN_W-1:0] s_den;
  output wire [EXP_W-1:0] m_exponent;
  output wire [SEED_W-1:0] m_seed;
  output signed [CORR_W-1:0] m_correction;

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

  reg [MANT_W-1:0] mantissa_1_reg;
  reg [SEED_W-1:0] seed_1_reg;

  always @(posedge clk) begin
    mantissa_1_reg <= mantissa;
    seed_1_reg     <= SEED[mantissa[MANT_W-2-:SEED_IDX_W]*SEED_W+:SEED_W];
  end

  // ---------------------------------------------------------------------------
  // Newton-Raphson correction
  // ---------------------------------------------------------------------------
  // z = rnd(2^30 - D*x0, 12). The seed keeps |2^30 - D*x0| below 2^23, so the
  // shifted sum fits twelve bits for every mantissa.
  wire [PROD_W-1:0] product = mantissa_1_reg * seed_1_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W:0] residual = ONE_HALF - $signed({1'b0, product});
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [CORR_W-1:0] correction_2_reg;

  always @(posedge clk) begin
    correction_2_reg <= residual[CORR_W+11:12];
  end

  assign m_exponent   = exponent;
  assign m_seed       = seed_1_reg;
  assign m_correction = correction_2_reg;

endmodule
