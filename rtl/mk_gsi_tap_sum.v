// =============================================================================
// mk_gsi_tap_sum.v : constant-tap filter with rounding and saturation
// =============================================================================

module mk_gsi_tap_sum #(
    parameter integer                              HALF        = 16,
    parameter integer                              TABLE_HALF  = 16,
    parameter integer                              TAP_W       = 24,
    parameter integer                              SAMPLE_W    = 18,
    parameter integer                              OUT_W       = 18,
    parameter integer                              ROUND_SHIFT = 20,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TAPS_0      = 0,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TAPS_1      = 0
) (
    input  wire                       clk,
    input  wire [2*HALF*SAMPLE_W-1:0] s_samples,
    input  wire                       s_table,
    output reg  [          OUT_W-1:0] m_value,
    output reg                        m_clip
);

  // The samples are X[n-HALF] to X[n-1] and then X[n+1] to X[n+HALF], so the
  // centre tap is left out. Every tap is split into its non-adjacent-form
  // digits, and each digit adds one shifted copy of the sample. Rows are kept
  // unsigned by flipping the sample sign bit, and the offsets this leaves are
  // summed into one constant row together with the rounding half.

  // ---------------------------------------------------------------------------
  // Tap digits
  // ---------------------------------------------------------------------------
  function integer tap_of;
    input [(2*TABLE_HALF+1)*TAP_W-1:0] taps;
    input integer d;
    reg [TAP_W-1:0] raw;
    begin
      raw    = taps[(d+TABLE_HALF)*TAP_W+:TAP_W];
      tap_of = {{(32 - TAP_W) {raw[TAP_W-1]}}, raw};
    end
  endfunction

  // Shift of digit 'number', or -1. Bit 8 marks a negative digit.
  function integer digit_of;
    input integer value;
    input integer number;
    integer remaining;
    integer position;
    integer found;
    begin
      digit_of  = -1;
      remaining = value;
      found     = 0;
      for (position = 0; position < 32; position = position + 1) begin
        if (remaining[0]) begin
          if (found == number) digit_of = position + (remaining[1] ? 256 : 0);
          found = found + 1;
          if (remaining[1]) remaining = remaining + 1;
          else remaining = remaining - 1;
        end
        remaining = remaining >>> 1;
      end
    end
  endfunction

  function integer digit_count;
    input integer value;
    integer remaining;
    integer position;
    begin
      digit_count = 0;
      remaining   = value;
      for (position = 0; position < 32; position = position + 1) begin
        if (remaining[0]) begin
          digit_count = digit_count + 1;
          if (remaining[1]) remaining = remaining + 1;
          else remaining = remaining - 1;
        end
        remaining = remaining >>> 1;
      end
    end
  endfunction

  function integer max_digits;
    input [(2*TABLE_HALF+1)*TAP_W-1:0] taps;
    integer d;
    begin
      max_digits = 1;
      for (d = -HALF; d <= HALF; d = d + 1) begin
        if (d != 0 && digit_count(tap_of(taps, d)) > max_digits) begin
          max_digits = digit_count(tap_of(taps, d));
        end
      end
    end
  endfunction

  // Constant left over by the rows of one tap
  function [63:0] tap_offset;
    input integer value;
    integer remaining;
    integer position;
    begin
      tap_offset = 64'd0;
      remaining  = value;
      for (position = 0; position < 32; position = position + 1) begin
        if (remaining[0]) begin
          tap_offset = tap_offset - (64'd1 << (SAMPLE_W - 1 + position));
          if (remaining[1]) begin
            tap_offset = tap_offset + (64'd1 << position);
            remaining  = remaining + 1;
          end else begin
            remaining = remaining - 1;
          end
        end
        remaining = remaining >>> 1;
      end
    end
  endfunction

  function [63:0] offset_row;
    input [(2*TABLE_HALF+1)*TAP_W-1:0] taps;
    integer d;
    begin
      offset_row = 64'd1 << (ROUND_SHIFT - 1);
      for (d = -HALF; d <= HALF; d = d + 1) begin
        if (d != 0) offset_row = offset_row + tap_offset(tap_of(taps, d));
      end
    end
  endfunction

  function [63:0] magnitude;
    input [(2*TABLE_HALF+1)*TAP_W-1:0] taps;
    integer d;
    integer value;
    begin
      magnitude = 64'd0;
      for (d = -HALF; d <= HALF; d = d + 1) begin
        value = tap_of(taps, d);
        if (value < 0) value = -value;
        if (d != 0) magnitude = magnitude + {32'd0, value};
      end
    end
  endfunction

  function integer bit_length;
    input [63:0] value;
    integer position;
    begin
      bit_length = 0;
      for (position = 0; position < 64; position = position + 1) begin
        if (value[position]) bit_length = position + 1;
      end
    end
  endfunction

  localparam integer SUM_W = bit_length(
      ((magnitude(
          TAPS_0
      ) > magnitude(
          TAPS_1
      ) ? magnitude(
          TAPS_0
      ) : magnitude(
          TAPS_1)) << (SAMPLE_W - 1)) + (64'd1 << (ROUND_SHIFT - 1))
  ) + 1;
  localparam integer QUOTIENT_W = SUM_W - ROUND_SHIFT;
  localparam integer DIGITS_0 = max_digits(TAPS_0);
  localparam integer DIGITS_1 = max_digits(TAPS_1);
  localparam integer DIGITS = (DIGITS_0 > DIGITS_1) ? DIGITS_0 : DIGITS_1;
  localparam integer ROWS = 2 * HALF * DIGITS + 1;
  localparam [63:0] OFFSET_0 = offset_row(TAPS_0);
  localparam [63:0] OFFSET_1 = offset_row(TAPS_1);

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  wire [ROWS*SUM_W-1:0] rows;

  assign rows[(ROWS-1)*SUM_W+:SUM_W] = s_table ? OFFSET_1[SUM_W-1:0] : OFFSET_0[SUM_W-1:0];

  genvar j;
  genvar index;
  generate
    for (j = 0; j < 2 * HALF; j = j + 1) begin : g_tap
      localparam integer D = (j < HALF) ? HALF - j : HALF - j - 1;
      localparam integer VALUE_0 = tap_of(TAPS_0, D);
      localparam integer VALUE_1 = tap_of(TAPS_1, D);
      wire [SAMPLE_W-1:0] sample = s_samples[j*SAMPLE_W+:SAMPLE_W];

      // A positive digit adds the sample with its sign bit flipped, a negative
      // digit adds it with every other bit flipped.
      wire [SAMPLE_W-1:0] plus = {~sample[SAMPLE_W-1], sample[SAMPLE_W-2:0]};
      wire [SAMPLE_W-1:0] minus = {sample[SAMPLE_W-1], ~sample[SAMPLE_W-2:0]};

      for (index = 0; index < DIGITS; index = index + 1) begin : g_digit
        localparam integer DIGIT_0 = digit_of(VALUE_0, index);
        localparam integer DIGIT_1 = digit_of(VALUE_1, index);
        wire [SUM_W-1:0] row_0;
        wire [SUM_W-1:0] row_1;

        if (DIGIT_0 >= 0) begin : g_row_0
          assign row_0 = {{(SUM_W - SAMPLE_W) {1'b0}}, (DIGIT_0 >= 256) ? minus : plus}
              << (DIGIT_0 % 256);
        end else begin : g_zero_0
          assign row_0 = {SUM_W{1'b0}};
        end

        if (DIGIT_1 >= 0) begin : g_row_1
          assign row_1 = {{(SUM_W - SAMPLE_W) {1'b0}}, (DIGIT_1 >= 256) ? minus : plus}
              << (DIGIT_1 % 256);
        end else begin : g_zero_1
          assign row_1 = {SUM_W{1'b0}};
        end

        assign rows[(j*DIGITS+index)*SUM_W+:SUM_W] = s_table ? row_1 : row_0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reduction, first clock
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] tree_sum;
  wire [SUM_W-1:0] tree_carry;
  reg  [SUM_W-1:0] sum_reg;
  reg  [SUM_W-1:0] carry_reg;

  mk_gsi_csa #(
      .ROWS (ROWS),
      .WIDTH(SUM_W)
  ) csa_i (
      .s_rows (rows),
      .m_sum  (tree_sum),
      .m_carry(tree_carry)
  );

  always @(posedge clk) begin
    sum_reg   <= tree_sum;
    carry_reg <= tree_carry;
  end

  // ---------------------------------------------------------------------------
  // Carry-propagate add, rounding shift and saturation, second clock
  // ---------------------------------------------------------------------------
  // The rounding shift drops the fraction bits of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SUM_W-1:0] total = sum_reg + carry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUOTIENT_W-1:0] quotient = total[SUM_W-1:ROUND_SHIFT];
  reg  [     OUT_W-1:0] value_next;
  reg                   clip_next;

  generate
    if (QUOTIENT_W > OUT_W) begin : g_saturate
      wire [QUOTIENT_W-OUT_W:0] upper = quotient[QUOTIENT_W-1:OUT_W-1];

      always @(*) begin
        clip_next  = !((&upper) || !(|upper));
        value_next = quotient[OUT_W-1:0];
        if (clip_next)
          value_next = {quotient[QUOTIENT_W-1], {(OUT_W - 1) {~quotient[QUOTIENT_W-1]}}};
      end
    end else if (QUOTIENT_W == OUT_W) begin : g_fit
      always @(*) begin
        clip_next  = 1'b0;
        value_next = quotient;
      end
    end else begin : g_extend
      always @(*) begin
        clip_next  = 1'b0;
        value_next = {{(OUT_W - QUOTIENT_W) {quotient[QUOTIENT_W-1]}}, quotient};
      end
    end
  endgenerate

  always @(posedge clk) begin
    m_value <= value_next;
    m_clip  <= clip_next;
  end

endmodule
