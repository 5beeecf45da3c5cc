// =============================================================================
// mk_bweq.v : bandwidth equalizer and output rounding
// =============================================================================

module mk_bweq (
    clk,
    rst_n,
    s_x_data,
    s_x_tag,
    m_out_data,
    m_out_tag
);

  `include "mk_defs.vh"
  `include "mk_coeffs.vh"

  localparam integer WIN_LEN = 3 * LANES;

  // Accumulator width from the tap table. The largest sum of products plus
  // the rounding constant fits, with one spare bit.
  function integer acc_width;
    input integer taps;
    integer d, total, bits;
    reg signed [31:0] tap;
    begin
      total = 0;
      for (d = 0; d < taps; d = d + 1) begin
        tap   = {{(32 - COEF_W) {BWEQ_E[d*COEF_W+COEF_W-1]}}, BWEQ_E[d*COEF_W+:COEF_W]};
        total = total + ((tap < 0) ? -tap : tap);
      end
      bits = 0;
      for (d = 0; d < 31; d = d + 1) begin
        if ((1 << d) <= total) bits = d + 1;
      end
      acc_width = bits + X_W + 1;
    end
  endfunction

  localparam integer ACC_W = acc_width(EQ_TAPS);
  localparam integer GROUP_TAPS = 4;
  localparam integer GROUPS = (EQ_TAPS + GROUP_TAPS - 1) / GROUP_TAPS;
  localparam integer PARTS = 3;
  localparam integer GROUPS_PER_PART = (GROUPS + PARTS - 1) / PARTS;
  localparam integer OUT_SHIFT = COEF_FRAC + X_FRAC - OUT_FRAC;
  localparam integer ROUND_W = ACC_W - OUT_SHIFT;
  localparam signed [ACC_W-1:0] ROUND_HALF = 1 <<< (OUT_SHIFT - 1);
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  input wire clk;
  input wire rst_n;
  input wire [LANES*X_W-1:0] s_x_data;
  input wire [TAG_W-1:0] s_x_tag;
  output wire [LANES*OUT_W-1:0] m_out_data;
  output wire [TAG_W-1:0] m_out_tag;

  // ---------------------------------------------------------------------------
  // Block window
  // ---------------------------------------------------------------------------
  // Data registers are not reset, so every tap is masked by its block valid.
  reg [LANES*X_W-1:0] cur_data_reg;
  reg [LANES*X_W-1:0] prev_data_reg;
  reg [    TAG_W-1:0] cur_tag_reg;
  reg                 prev_valid_reg;

  always @(posedge clk) begin
    cur_data_reg  <= s_x_data;
    prev_data_reg <= cur_data_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_tag_reg    <= {TAG_W{1'b0}};
      prev_valid_reg <= 1'b0;
    end else begin
      cur_tag_reg    <= s_x_tag;
      prev_valid_reg <= cur_tag_reg[TAG_VALID];
    end
  end

  wire next_valid = s_x_tag[TAG_VALID];
  wire cur_valid = cur_tag_reg[TAG_VALID];
  wire cur_model = cur_tag_reg[TAG_MODEL];
  wire [WIN_LEN*X_W-1:0] window = {
    next_valid ? s_x_data : {LANES * X_W{1'b0}},
    cur_valid ? cur_data_reg : {LANES * X_W{1'b0}},
    prev_valid_reg ? prev_data_reg : {LANES * X_W{1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Stage A: tap groups
  // ---------------------------------------------------------------------------
  // In the timing model the taps become a unit impulse of weight 2^20, so the
  // common rounding below yields rnd(x, 1).
  reg [LANES*GROUPS*ACC_W-1:0] group_reg;
  reg [TAG_W-1:0] tag_a_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_tap
      reg signed [GROUPS*ACC_W-1:0] group_sum;
      reg signed [       ACC_W-1:0] acc;
      reg signed [         X_W-1:0] sample;
      reg signed [      COEF_W-1:0] coef;
      integer group, tap, d;

      always @(*) begin
        for (group = 0; group < GROUPS; group = group + 1) begin
          acc = {ACC_W{1'b0}};
          for (tap = 0; tap < GROUP_TAPS; tap = tap + 1) begin
            d = group * GROUP_TAPS + tap - EQ_HALF;
            if (d <= EQ_HALF) begin
              sample = window[(LANES+lane-d)*X_W+:X_W];
              coef   = BWEQ_E[(d+EQ_HALF)*COEF_W+:COEF_W];
              if (cur_model) begin
                acc = acc + sample * coef;
              end else if (d == 0) begin
                acc = acc + ($signed({{(ACC_W - X_W) {sample[X_W-1]}}, sample}) <<< COEF_FRAC);
              end
            end
          end
          group_sum[group*ACC_W+:ACC_W] = acc;
        end
      end

      always @(posedge clk) begin
        group_reg[lane*GROUPS*ACC_W+:GROUPS*ACC_W] <= group_sum;
      end
    end
  endgenerate

  wire winv_next = cur_tag_reg[TAG_WINV] | (cur_model & ~(prev_valid_reg & next_valid));

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_a_reg <= {TAG_W{1'b0}};
    end else begin
      tag_a_reg           <= cur_tag_reg;
      tag_a_reg[TAG_WINV] <= winv_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: partial sums
  // ---------------------------------------------------------------------------
  reg [LANES*PARTS*ACC_W-1:0] part_reg;
  reg [            TAG_W-1:0] tag_b_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_part
      reg signed [PARTS*ACC_W-1:0] part_sum;
      reg signed [      ACC_W-1:0] acc;
      integer part, group;

      always @(*) begin
        for (part = 0; part < PARTS; part = part + 1) begin
          acc = {ACC_W{1'b0}};
          for (
              group = part * GROUPS_PER_PART;
              group < (part + 1) * GROUPS_PER_PART;
              group = group + 1
          ) begin
            if (group < GROUPS) begin
              acc = acc + $signed(group_reg[(lane*GROUPS+group)*ACC_W+:ACC_W]);
            end
          end
          part_sum[part*ACC_W+:ACC_W] = acc;
        end
      end

      always @(posedge clk) begin
        part_reg[lane*PARTS*ACC_W+:PARTS*ACC_W] <= part_sum;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_b_reg <= {TAG_W{1'b0}};
    end else begin
      tag_b_reg <= tag_a_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: total with rounding constant
  // ---------------------------------------------------------------------------
  reg [LANES*ACC_W-1:0] total_reg;
  reg [      TAG_W-1:0] tag_c_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_total
      reg signed [ACC_W-1:0] acc;
      integer part;

      always @(*) begin
        acc = ROUND_HALF;
        for (part = 0; part < PARTS; part = part + 1) begin
          acc = acc + $signed(part_reg[(lane*PARTS+part)*ACC_W+:ACC_W]);
        end
      end

      always @(posedge clk) begin
        total_reg[lane*ACC_W+:ACC_W] <= acc;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_c_reg <= {TAG_W{1'b0}};
    end else begin
      tag_c_reg <= tag_b_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: shift and saturate
  // ---------------------------------------------------------------------------
  reg  [LANES*OUT_W-1:0] sat_reg;
  reg  [      TAG_W-1:0] tag_d_reg;
  wire [      LANES-1:0] clip_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sat
      // The rounding constant is already in the total, so the low bits drop.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [  ACC_W-1:0] total = total_reg[lane*ACC_W+:ACC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ROUND_W-1:0] rounded = total[ACC_W-1:OUT_SHIFT];
      wire                      high = rounded > OUT_MAX;
      wire                      low = rounded < OUT_MIN;

      assign clip_next[lane] = tag_c_reg[TAG_VALID] & (high | low);

      always @(posedge clk) begin
        if (high) begin
          sat_reg[lane*OUT_W+:OUT_W] <= OUT_MAX[OUT_W-1:0];
        end else if (low) begin
          sat_reg[lane*OUT_W+:OUT_W] <= OUT_MIN[OUT_W-1:0];
        end else begin
          sat_reg[lane*OUT_W+:OUT_W] <= rounded[OUT_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_d_reg <= {TAG_W{1'b0}};
    end else begin
      tag_d_reg <= tag_c_reg | {clip_next, {TAG_CLIP_LSB{1'b0}}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage E: output register
  // ---------------------------------------------------------------------------
  reg [LANES*OUT_W-1:0] out_reg;
  reg [      TAG_W-1:0] tag_e_reg;

  always @(posedge clk) begin
    out_reg <= sat_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_e_reg <= {TAG_W{1'b0}};
    end else begin
      tag_e_reg <= tag_d_reg;
    end
  end

  assign m_out_data = out_reg;
  assign m_out_tag  = tag_e_reg;

endmodule
