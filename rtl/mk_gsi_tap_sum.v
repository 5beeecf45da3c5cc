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

  localparam integer COUNT_W = 32;
  localparam integer BASE_W = 32;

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

  // Digits of one sign as a bit mask of their shifts
  function [31:0] digit_mask;
    input integer value;
    input integer negative;
    integer remaining;
    integer position;
    begin
      digit_mask = 32'd0;
      remaining  = value;
      for (position = 0; position < 32; position = position + 1) begin
        if (remaining[0]) begin
          if (remaining[1]) begin
            if (negative != 0) digit_mask[position] = 1'b1;
            remaining = remaining + 1;
          end else begin
            if (negative == 0) digit_mask[position] = 1'b1;
            remaining = remaining - 1;
          end
        end
        remaining = remaining >>> 1;
      end
    end
  endfunction

  function integer bit_count;
    input [31:0] mask;
    integer position;
    begin
      bit_count = 0;
      for (position = 0; position < 32; position = position + 1) begin
        bit_count = bit_count + mask[position];
      end
    end
  endfunction

  // Position of set bit 'number', or -1
  function integer nth_bit;
    input [31:0] mask;
    input integer number;
    integer position;
    integer found;
    begin
      nth_bit = -1;
      found   = 0;
      for (position = 0; position < 32; position = position + 1) begin
        if (mask[position]) begin
          if (found == number) nth_bit = position;
          found = found + 1;
        end
      end
    end
  endfunction

  // Tap of each sample
  function integer distance_of;
    input integer sample_index;
    begin
      distance_of = (sample_index < HALF) ? HALF - sample_index : HALF - sample_index - 1;
    end
  endfunction

  // A digit held by both tables is added without a multiplexer. The other
  // digits of the two tables are paired in shift order on shared rows.
  function [31:0] shared_mask;
    input [31:0] plus_0;
    input [31:0] minus_0;
    input [31:0] plus_1;
    input [31:0] minus_1;
    begin
      shared_mask = (plus_0 & plus_1) | (minus_0 & minus_1);
    end
  endfunction

  function integer tap_rows;
    input integer value_0;
    input integer value_1;
    reg [31:0] plus_0;
    reg [31:0] minus_0;
    reg [31:0] plus_1;
    reg [31:0] minus_1;
    reg [31:0] shared;
    integer count_0;
    integer count_1;
    begin
      plus_0   = digit_mask(value_0, 0);
      minus_0  = digit_mask(value_0, 1);
      plus_1   = digit_mask(value_1, 0);
      minus_1  = digit_mask(value_1, 1);
      shared   = shared_mask(plus_0, minus_0, plus_1, minus_1);
      count_0  = bit_count((plus_0 | minus_0) & ~shared);
      count_1  = bit_count((plus_1 | minus_1) & ~shared);
      tap_rows = bit_count(shared) + ((count_0 > count_1) ? count_0 : count_1);
    end
  endfunction

  // Rows of every tap in one field each. The row bases are running sums of
  // these fields, taken once here because a sum per tap makes elaboration
  // time grow with the square of the tap count.
  function [2*HALF*COUNT_W-1:0] row_counts;
    input integer unused;
    integer position;
    integer count;
    begin
      row_counts = {2 * HALF * COUNT_W{1'b0}};
      for (position = 0; position < 2 * HALF; position = position + 1) begin
        count =
            tap_rows(tap_of(TAPS_0, distance_of(position)), tap_of(TAPS_1, distance_of(position)));
        row_counts[position*COUNT_W+:COUNT_W] = count;
      end
    end
  endfunction

  function [2*HALF*BASE_W-1:0] row_bases;
    input [2*HALF*COUNT_W-1:0] counts;
    integer position;
    integer base;
    begin
      row_bases = {2 * HALF * BASE_W{1'b0}};
      base      = 0;
      for (position = 0; position < 2 * HALF; position = position + 1) begin
        row_bases[position*BASE_W+:BASE_W] = base;
        base = base + counts[position*COUNT_W+:COUNT_W];
      end
    end
  endfunction

  function integer max_tap_rows;
    input [2*HALF*COUNT_W-1:0] counts;
    integer position;
    begin
      max_tap_rows = 1;
      for (position = 0; position < 2 * HALF; position = position + 1) begin
        if (counts[position*COUNT_W+:COUNT_W] > max_tap_rows) begin
          max_tap_rows = counts[position*COUNT_W+:COUNT_W];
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
  localparam [2*HALF*COUNT_W-1:0] ROW_COUNTS = row_counts(0);
  localparam [2*HALF*BASE_W-1:0] ROW_BASES = row_bases(ROW_COUNTS);
  localparam integer DIGITS = max_tap_rows(ROW_COUNTS);
  localparam integer ROWS = ROW_BASES[(2*HALF-1)*BASE_W+:BASE_W] +
      ROW_COUNTS[(2*HALF-1)*COUNT_W+:COUNT_W] + 1;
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
      localparam integer VALUE_0 = tap_of(TAPS_0, distance_of(j));
      localparam integer VALUE_1 = tap_of(TAPS_1, distance_of(j));
      localparam [31:0] PLUS_0 = digit_mask(VALUE_0, 0);
      localparam [31:0] MINUS_0 = digit_mask(VALUE_0, 1);
      localparam [31:0] PLUS_1 = digit_mask(VALUE_1, 0);
      localparam [31:0] MINUS_1 = digit_mask(VALUE_1, 1);
      localparam [31:0] SHARED = shared_mask(PLUS_0, MINUS_0, PLUS_1, MINUS_1);
      localparam [31:0] SHARED_MINUS = SHARED & MINUS_0;
      localparam [31:0] OWN_0 = (PLUS_0 | MINUS_0) & ~SHARED;
      localparam [31:0] OWN_1 = (PLUS_1 | MINUS_1) & ~SHARED;
      localparam integer SHARED_ROWS = bit_count(SHARED);
      localparam integer TAP_ROWS = ROW_COUNTS[j*COUNT_W+:COUNT_W];
      localparam integer BASE = ROW_BASES[j*BASE_W+:BASE_W];
      wire [SAMPLE_W-1:0] sample = s_samples[j*SAMPLE_W+:SAMPLE_W];

      // A positive digit adds the sample with its sign bit flipped, a negative
      // digit adds it with every other bit flipped. A slot whose taps are zero
      // in both tables uses neither.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SAMPLE_W-1:0] plus = {~sample[SAMPLE_W-1], sample[SAMPLE_W-2:0]};
      wire [SAMPLE_W-1:0] minus = {sample[SAMPLE_W-1], ~sample[SAMPLE_W-2:0]};
      /* verilator lint_on UNUSEDSIGNAL */

      for (index = 0; index < DIGITS; index = index + 1) begin : g_digit
        if (index < SHARED_ROWS) begin : g_shared
          localparam integer SHIFT = nth_bit(SHARED, index);

          assign rows[(BASE+index)*SUM_W+:SUM_W] =
              {{(SUM_W - SAMPLE_W) {1'b0}}, SHARED_MINUS[SHIFT] ? minus : plus} << SHIFT;
        end else if (index < TAP_ROWS) begin : g_paired
          localparam integer SHIFT_0 = nth_bit(OWN_0, index - SHARED_ROWS);
          localparam integer SHIFT_1 = nth_bit(OWN_1, index - SHARED_ROWS);
          wire [SUM_W-1:0] row_0;
          wire [SUM_W-1:0] row_1;

          if (SHIFT_0 >= 0) begin : g_row_0
            assign row_0 = {{(SUM_W - SAMPLE_W) {1'b0}}, MINUS_0[SHIFT_0] ? minus : plus}
                << SHIFT_0;
          end else begin : g_zero_0
            assign row_0 = {SUM_W{1'b0}};
          end

          if (SHIFT_1 >= 0) begin : g_row_1
            assign row_1 = {{(SUM_W - SAMPLE_W) {1'b0}}, MINUS_1[SHIFT_1] ? minus : plus}
                << SHIFT_1;
          end else begin : g_zero_1
            assign row_1 = {SUM_W{1'b0}};
          end

          assign rows[(BASE+index)*SUM_W+:SUM_W] = s_table ? row_1 : row_0;
        end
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
