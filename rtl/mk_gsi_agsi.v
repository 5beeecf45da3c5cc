// =============================================================================
// mk_gsi_agsi.v : aGSI correction of the reserved slots
// =============================================================================

module mk_gsi_agsi #(
    parameter integer                              LANE_COUNT  = 16,
    parameter integer                              LANE_W      = 4,
    parameter integer                              SLOTS       = 3,
    parameter integer                              SPACING     = 7,
    parameter integer                              BACK_BLOCKS = 4,
    parameter integer                              HALF        = 51,
    parameter integer                              TABLE_HALF  = 51,
    parameter integer                              TAP_W       = 24,
    parameter integer                              SAMPLE_W    = 18,
    parameter integer                              FRAC        = 20,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TAPS        = 0
) (
    input  wire                                        clk,
    // slots of block c and of the blocks before it, one clock ahead of s_rg
    input  wire [(BACK_BLOCKS+1)*SLOTS*(LANE_W+1)-1:0] s_slots,
    input  wire                                        s_form,
    input  wire [                  SLOTS*SAMPLE_W-1:0] s_rg,
    input  wire [                           SLOTS-1:0] s_rg_clip,
    input  wire [                  SLOTS*SAMPLE_W-1:0] s_centre,
    // two clocks after s_rg
    output reg  [                  SLOTS*SAMPLE_W-1:0] m_r,
    output reg  [                           SLOTS-1:0] m_r_clip
);

  // ---------------------------------------------------------------------------
  // Geometry and widths
  // ---------------------------------------------------------------------------
  function integer bit_length;
    input integer value;
    integer position;
    begin
      bit_length = 0;
      for (position = 0; position < 31; position = position + 1) begin
        if (value >= (1 << position)) bit_length = position + 1;
      end
    end
  endfunction

  function integer tap_of;
    input integer d;
    reg [TAP_W-1:0] raw;
    begin
      raw    = TAPS[(d+TABLE_HALF)*TAP_W+:TAP_W];
      tap_of = {{(32 - TAP_W) {raw[TAP_W-1]}}, raw};
    end
  endfunction

  function integer largest_tap;
    input integer reach;
    integer d;
    integer value;
    begin
      largest_tap = 0;
      for (d = 1; d <= reach; d = d + 1) begin
        value = tap_of(d);
        if (value < 0) value = -value;
        if (value > largest_tap) largest_tap = value;
      end
    end
  endfunction

  // A pair of slots can meet only if the closest lanes the spacing allows are
  // within reach. Slot s never sits below lane s*SPACING.
  function integer pair_possible;
    input integer later_slot;
    input integer blocks_back;
    input integer earlier_slot;
    begin
      if (blocks_back == 0) pair_possible = (earlier_slot < later_slot) ? 1 : 0;
      else
        pair_possible = (blocks_back * LANE_COUNT + later_slot * SPACING - (LANE_COUNT - 1) <= HALF)
            ? 1 : 0;
    end
  endfunction

  // The taps of one row reach every earlier sample at most once, and Rg - X
  // stays within DIFF_W bits, so the sum needs no more than these bits.
  function [63:0] sum_bound;
    input integer reach;
    integer d;
    integer value;
    begin
      sum_bound = (64'd1 << (SAMPLE_W - 1 + FRAC)) + (64'd1 << (FRAC - 1));
      for (d = 1; d <= reach; d = d + 1) begin
        value = tap_of(d);
        if (value < 0) value = -value;
        sum_bound = sum_bound + ({32'd0, value} << SAMPLE_W);
      end
    end
  endfunction

  function integer wide_bit_length;
    input [63:0] value;
    integer position;
    begin
      wide_bit_length = 0;
      for (position = 0; position < 64; position = position + 1) begin
        if (value[position]) wide_bit_length = position + 1;
      end
    end
  endfunction

  localparam integer SLOT_W = LANE_W + 1;
  localparam integer CANDIDATES = (BACK_BLOCKS + 1) * SLOTS;
  localparam integer COEF_W = bit_length(largest_tap(HALF)) + 1;
  localparam integer DIFF_W = SAMPLE_W + 1;
  localparam integer PRODUCT_W = COEF_W + DIFF_W;
  localparam integer DIST_W = bit_length((BACK_BLOCKS + 1) * LANE_COUNT);
  localparam integer ROM_SIZE = 1 << DIST_W;
  localparam integer BOUND_W = wide_bit_length(sum_bound(HALF)) + 1;
  localparam integer SUM_W = (BOUND_W > PRODUCT_W) ? BOUND_W : PRODUCT_W + 1;
  localparam integer QUOTIENT_W = SUM_W - FRAC;

  function [ROM_SIZE*TAP_W-1:0] distance_rom;
    input integer reach;
    integer d;
    begin
      distance_rom = {ROM_SIZE * TAP_W{1'b0}};
      for (d = 1; d <= reach; d = d + 1) begin
        distance_rom[d*TAP_W+:TAP_W] = TAPS[(d+TABLE_HALF)*TAP_W+:TAP_W];
      end
    end
  endfunction

  // Taps past the reach read as zero. The upper bits of every entry are sign
  // copies, so only COEF_W bits are used.
  localparam [ROM_SIZE*TAP_W-1:0] ROM = distance_rom(HALF);
  wire [                      DIST_W:0] last_distance = HALF[DIST_W:0];

  // ---------------------------------------------------------------------------
  // Taps by distance, one clock before the products
  // ---------------------------------------------------------------------------
  wire [SLOTS*CANDIDATES*PRODUCT_W-1:0] product;
  wire [SLOTS*CANDIDATES*PRODUCT_W-1:0] product_centre;
  reg  [              SLOTS*DIFF_W-1:0] diff_next;
  reg  [  BACK_BLOCKS*SLOTS*DIFF_W-1:0] diff_hist_reg;
  reg                                   form_a_reg;
  reg                                   form_b_reg;
  reg                                   form_c_reg;
  reg  [            SLOTS*SAMPLE_W-1:0] rg_reg;
  reg  [                     SLOTS-1:0] rg_clip_a_reg;
  reg  [                     SLOTS-1:0] rg_clip_b_reg;

  genvar slot;
  genvar back;
  genvar earlier;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire              slot_valid = s_slots[slot*SLOT_W+LANE_W];
      wire [LANE_W-1:0] slot_lane = s_slots[slot*SLOT_W+:LANE_W];

      for (back = 0; back <= BACK_BLOCKS; back = back + 1) begin : g_back
        for (earlier = 0; earlier < SLOTS; earlier = earlier + 1) begin : g_earlier
          localparam integer INDEX = (slot * (BACK_BLOCKS + 1) + back) * SLOTS + earlier;

          if (pair_possible(slot, back, earlier) != 0) begin : g_pair
            localparam integer ENTRY = (back * SLOTS + earlier) * SLOT_W;
            wire              earlier_valid = s_slots[ENTRY+LANE_W];
            wire [LANE_W-1:0] earlier_lane = s_slots[ENTRY+:LANE_W];
            localparam integer OFFSET = back * LANE_COUNT;
            wire [DIST_W:0] base = OFFSET[DIST_W:0];
            wire [DIST_W:0] distance = base
                + {{(DIST_W + 1 - LANE_W) {1'b0}}, slot_lane}
                - {{(DIST_W + 1 - LANE_W) {1'b0}}, earlier_lane};
            wire in_reach = (distance != {(DIST_W + 1) {1'b0}}) && (distance <= last_distance);
            reg signed [COEF_W-1:0] coef_reg;
            reg signed [PRODUCT_W-1:0] product_reg;

            always @(posedge clk) begin
              coef_reg <= (s_form && slot_valid && earlier_valid && in_reach) ?
                  ROM[distance[DIST_W-1:0]*TAP_W+:COEF_W] : {COEF_W{1'b0}};
            end

            // Same-block taps multiply Rg and X apart because their
            // difference is not ready until this clock.
            if (back == 0) begin : g_same
              reg signed [PRODUCT_W-1:0] product_centre_reg;

              always @(posedge clk) begin
                product_reg <= coef_reg * $signed(s_rg[earlier*SAMPLE_W+:SAMPLE_W]);
                product_centre_reg <= coef_reg * $signed(s_centre[earlier*SAMPLE_W+:SAMPLE_W]);
              end

              assign product_centre[INDEX*PRODUCT_W+:PRODUCT_W] = product_centre_reg;
            end else begin : g_past
              localparam integer HIST = ((back - 1) * SLOTS + earlier) * DIFF_W;

              always @(posedge clk) begin
                product_reg <= coef_reg * $signed(diff_hist_reg[HIST+:DIFF_W]);
              end

              assign product_centre[INDEX*PRODUCT_W+:PRODUCT_W] = {PRODUCT_W{1'b0}};
            end

            assign product[INDEX*PRODUCT_W+:PRODUCT_W] = product_reg;
          end else begin : g_none
            assign product[INDEX*PRODUCT_W+:PRODUCT_W] = {PRODUCT_W{1'b0}};
            assign product_centre[INDEX*PRODUCT_W+:PRODUCT_W] = {PRODUCT_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Rg - X history and pipeline
  // ---------------------------------------------------------------------------
  always @(*) begin : difference
    integer index;
    for (index = 0; index < SLOTS; index = index + 1) begin
      diff_next[index*DIFF_W+:DIFF_W] =
          {s_rg[(index+1)*SAMPLE_W-1], s_rg[index*SAMPLE_W+:SAMPLE_W]}
          - {s_centre[(index+1)*SAMPLE_W-1], s_centre[index*SAMPLE_W+:SAMPLE_W]};
    end
  end

  generate
    if (BACK_BLOCKS > 1) begin : g_diff_shift
      always @(posedge clk) begin
        diff_hist_reg <= {diff_hist_reg[(BACK_BLOCKS-1)*SLOTS*DIFF_W-1:0], diff_next};
      end
    end else begin : g_diff_single
      always @(posedge clk) diff_hist_reg <= diff_next;
    end
  endgenerate

  always @(posedge clk) begin
    form_a_reg    <= s_form;
    form_b_reg    <= form_a_reg;
    form_c_reg    <= form_b_reg;
    rg_reg        <= s_rg;
    rg_clip_a_reg <= s_rg_clip;
    rg_clip_b_reg <= rg_clip_a_reg;
  end

  // ---------------------------------------------------------------------------
  // Correction sum
  // ---------------------------------------------------------------------------
  reg signed [      SUM_W-1:0] total;
  reg        [SLOTS*SUM_W-1:0] total_next;
  reg        [SLOTS*SUM_W-1:0] total_reg;

  reg        [  PRODUCT_W-1:0] term;
  reg        [  PRODUCT_W-1:0] term_centre;
  reg        [   SAMPLE_W-1:0] rg_value;

  always @(*) begin : correction
    integer index;
    integer candidate;
    for (index = 0; index < SLOTS; index = index + 1) begin
      rg_value = rg_reg[index*SAMPLE_W+:SAMPLE_W];
      total = $signed({{(SUM_W - SAMPLE_W - FRAC) {rg_value[SAMPLE_W-1]}}, rg_value, {FRAC{1'b0}}})
          + $signed({{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}});
      for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
        term = product[(index*CANDIDATES+candidate)*PRODUCT_W+:PRODUCT_W];
        term_centre = product_centre[(index*CANDIDATES+candidate)*PRODUCT_W+:PRODUCT_W];
        total = total + $signed({{(SUM_W - PRODUCT_W) {term[PRODUCT_W-1]}}, term}) -
            $signed({{(SUM_W - PRODUCT_W) {term_centre[PRODUCT_W-1]}}, term_centre});
      end
      total_next[index*SUM_W+:SUM_W] = total;
    end
  end

  always @(posedge clk) total_reg <= total_next;

  // ---------------------------------------------------------------------------
  // Rounding shift and saturation
  // ---------------------------------------------------------------------------
  reg [QUOTIENT_W-1:0] quotient;
  reg                  clamp;

  always @(*) begin : saturate
    integer index;
    for (index = 0; index < SLOTS; index = index + 1) begin
      quotient = total_reg[index*SUM_W+FRAC+:QUOTIENT_W];
      clamp = !((&quotient[QUOTIENT_W-1:SAMPLE_W-1]) || !(|quotient[QUOTIENT_W-1:SAMPLE_W-1]));
      m_r[index*SAMPLE_W+:SAMPLE_W] = clamp ?
          {quotient[QUOTIENT_W-1], {(SAMPLE_W - 1) {~quotient[QUOTIENT_W-1]}}} :
          quotient[SAMPLE_W-1:0];
      m_r_clip[index] = form_c_reg ? clamp : rg_clip_b_reg[index];
    end
  end

endmodule
