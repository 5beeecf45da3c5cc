// =============================================================================
// mk_ogcorr.v : per-lane offset and gain correction
// =============================================================================

module mk_ogcorr (
    clk,
    rst_n,
    s_code_data,
    s_code_tag,
    bank_a_g,
    bank_b_g,
    bank_a_o,
    bank_b_o,
    m_x_data,
    m_x_tag
);

  `include "mk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [LANES*ADC_W-1:0] s_code_data;
  input wire [TAG_W-1:0] s_code_tag;
  input wire [LANES*G_W-1:0] bank_a_g;
  input wire [LANES*G_W-1:0] bank_b_g;
  input wire [LANES*O_W-1:0] bank_a_o;
  input wire [LANES*O_W-1:0] bank_b_o;
  output wire [LANES*X_W-1:0] m_x_data;
  output wire [TAG_W-1:0] m_x_tag;

  localparam integer PROD_W = ADC_W + G_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer SHIFT = ADC_FRAC + G_FRAC - X_FRAC;
  localparam integer SHIFT_W = SUM_W - SHIFT;
  localparam signed [SHIFT_W-1:0] X_MAX = (1 <<< (X_W - 1)) - 1;
  localparam signed [SHIFT_W-1:0] X_MIN = -(1 <<< (X_W - 1));

  // ---------------------------------------------------------------------------
  // Stage 1: multiply and add offset
  // ---------------------------------------------------------------------------
  reg  [LANES*SHIFT_W-1:0] scaled_reg;
  reg  [        TAG_W-1:0] tag1_reg;
  reg  [        TAG_W-1:0] tag2_reg;
  reg  [    LANES*X_W-1:0] x_reg;

  wire                     bank_sel = s_code_tag[TAG_BANK];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mult
      wire signed [ADC_W-1:0] code = s_code_data[lane*ADC_W+:ADC_W];
      wire signed [G_W-1:0] gain = bank_sel ? bank_b_g[lane*G_W+:G_W] : bank_a_g[lane*G_W+:G_W];
      wire signed [O_W-1:0] offs = bank_sel ? bank_b_o[lane*O_W+:O_W] : bank_a_o[lane*O_W+:O_W];
      wire signed [PROD_W-1:0] product = code * gain;
      // Bits below SHIFT drop out with the arithmetic shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [  SUM_W-1:0] sum = {product[PROD_W-1], product}
                                      + {{(SUM_W - O_W) {offs[O_W-1]}}, offs};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        scaled_reg[lane*SHIFT_W+:SHIFT_W] <= sum[SUM_W-1:SHIFT];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tag1_reg <= {TAG_W{1'b0}};
    end else begin
      tag1_reg <= s_code_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: scale, saturate and zero
  // ---------------------------------------------------------------------------
  wire [LANES-1:0] clip_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sat
      wire signed [SHIFT_W-1:0] scaled = scaled_reg[lane*SHIFT_W+:SHIFT_W];
      wire                      keep = tag1_reg[TAG_VALID] & ~tag1_reg[TAG_RES_LSB+lane];
      wire                      high = scaled > X_MAX;
      wire                      low = scaled < X_MIN;
      reg         [    X_W-1:0] x_next;

      always @(*) begin
        if (!keep) begin
          x_next = {X_W{1'b0}};
        end else if (high) begin
          x_next = X_MAX[X_W-1:0];
        end else if (low) begin
          x_next = X_MIN[X_W-1:0];
        end else begin
          x_next = scaled[X_W-1:0];
        end
      end

      assign clip_next[lane] = keep & (high | low);

      always @(posedge clk) begin
        x_reg[lane*X_W+:X_W] <= x_next;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tag2_reg <= {TAG_W{1'b0}};
    end else begin
      tag2_reg <= tag1_reg | {clip_next, {TAG_CLIP_LSB{1'b0}}};
    end
  end

  assign m_x_data = x_reg;
  assign m_x_tag  = tag2_reg;

endmodule
