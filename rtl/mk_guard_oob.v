// =============================================================================
// mk_guard_oob.v : out-of-band power monitor on the compensated output
// =============================================================================

module mk_guard_oob (
    clk,
    rst_n,
    oob_data,
    oob_tag,
    cfg_oob_thresh,
    gd_oob,
    oob_power,
    inc_oob
);

  `include "mk_defs.vh"
  `include "mk_coeffs.vh"

  localparam integer HISTORY = 7;
  localparam integer CENTRE_BLOCK = 3;
  localparam integer CENTRE_LANE = 8;
  localparam integer PAIRS = LPF_HALF;
  localparam integer GROUPS = 7;
  localparam integer GROUP_SIZE = 8;  // GROUPS * GROUP_SIZE covers PAIRS + 1 terms
  localparam integer PAIR_W = X_W + 1;
  localparam integer PRODUCT_W = PAIR_W + COEF_W;
  localparam integer GROUP_W = PRODUCT_W + 3;
  localparam integer SUM_W = GROUP_W + 3;
  localparam integer HP_FRAC_SHIFT = COEF_FRAC;
  localparam integer HP_W = X_W;
  localparam integer SQUARE_W = 2 * HP_W;
  localparam integer POWER_W = 32;
  localparam integer POWER_SHIFT = 4;
  localparam integer PIPE = 5;
  localparam integer FOLD_SHIFT = 8;
  localparam integer FOLD_Q_W = X_W - FOLD_SHIFT;
  localparam integer FOLD_ROOT_W = FOLD_Q_W - 1;
  localparam integer LANE_SQUARE_W = 2 * FOLD_Q_W - 1;
  localparam integer FOLD_POWER_W = 27;
  localparam integer FOLD_COUNT_W = 9;
  localparam integer FOLD_DECAY = 4;
  localparam integer RATIO_W = FOLD_POWER_W + FOLD_COUNT_W + 3;
  localparam integer LEVEL_W = POWER_W + FOLD_COUNT_W + 1;
  localparam integer LEVEL_SHIFT = 12;
  localparam integer DIGITS = COEF_W + 1;
  localparam integer LANE_COUNT_W = 5;
  localparam integer FLAG_W = POWER_W + 2;

  localparam signed [SUM_W-1:0] HP_HALF = 1 <<< (HP_FRAC_SHIFT - 1);
  localparam signed [HP_W-1:0] HP_MAX = {1'b0, {HP_W - 1{1'b1}}};
  localparam signed [HP_W-1:0] HP_MIN = {1'b1, {HP_W - 1{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [LANES*X_W-1:0] oob_data;
  input wire [TAG_W-1:0] oob_tag;
  input wire [POWER_W-1:0] cfg_oob_thresh;
  output wire gd_oob;
  output wire [POWER_W-1:0] oob_power;
  output wire inc_oob;

  // High-pass tap d, taken from the symmetric low-pass table
  function signed [COEF_W-1:0] high_tap;
    input integer distance;
    reg signed [COEF_W-1:0] low;
    begin
      low = LPF_W[(distance+LPF_HALF)*COEF_W+:COEF_W];
      if (distance == 0) begin
        high_tap = (1 <<< COEF_FRAC) - low;
      end else begin
        high_tap = -low;
      end
    end
  endfunction

  // Non-adjacent-form digit of a tap at one shift: +1, -1 or 0
  function integer tap_digit;
    input integer value;
    input integer position;
    integer remaining;
    integer shift;
    begin
      tap_digit = 0;
      remaining = value;
      for (shift = 0; shift <= position; shift = shift + 1) begin
        tap_digit = 0;
        if (remaining[0]) begin
          if (remaining[1]) begin
            tap_digit = -1;
            remaining = remaining + 1;
          end else begin
            tap_digit = 1;
            remaining = remaining - 1;
          end
        end
        remaining = remaining >>> 1;
      end
    end
  endfunction

  function integer digit_count;
    input integer value;
    input integer negative;
    integer position;
    integer sign;
    begin
      digit_count = 0;
      for (position = 0; position < DIGITS; position = position + 1) begin
        sign = tap_digit(value, position);
        if ((sign > 0 && negative == 0) || (sign < 0 && negative != 0)) begin
          digit_count = digit_count + 1;
        end
      end
    end
  endfunction

  // Shift of nonzero digit 'number', lowest first
  function integer digit_shift;
    input integer value;
    input integer number;
    integer position;
    integer seen;
    begin
      digit_shift = 0;
      seen = 0;
      for (position = 0; position < DIGITS; position = position + 1) begin
        if (tap_digit(value, position) != 0) begin
          if (seen == number) digit_shift = position;
          seen = seen + 1;
        end
      end
    end
  endfunction

  // Square of a 10-bit sample as a folded sum of partial products. A negative
  // q is squared through its ones' complement root, plus 2*root + 1.
  function [LANE_SQUARE_W-1:0] fold_square;
    input [FOLD_Q_W-1:0] q;
    reg [FOLD_ROOT_W-1:0] root;
    reg [LANE_SQUARE_W-1:0] row;
    reg [LANE_SQUARE_W-1:0] sum;
    integer bit_index;
    begin
      root = q[FOLD_ROOT_W-1:0] ^ {FOLD_ROOT_W{q[FOLD_Q_W-1]}};
      sum  = {LANE_SQUARE_W{1'b0}};
      for (bit_index = 0; bit_index < FOLD_ROOT_W; bit_index = bit_index + 1) begin
        row = {{LANE_SQUARE_W - FOLD_ROOT_W{1'b0}}, root} >> (bit_index + 1);
        row = (row << (2 * bit_index + 2)) | ({{LANE_SQUARE_W - 1{1'b0}}, 1'b1} << (2 * bit_index));
        sum = sum + (root[bit_index] ? row : {LANE_SQUARE_W{1'b0}});
      end
      row = {{LANE_SQUARE_W - FOLD_ROOT_W - 1{1'b0}}, root, 1'b1};
      fold_square = sum + (q[FOLD_Q_W-1] ? row : {LANE_SQUARE_W{1'b0}});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block history
  // ---------------------------------------------------------------------------
  // Entry h holds the block h cycles back, entry 0 is the input.
  reg     [LANES*X_W-1:0] data_reg  [1:HISTORY-1];
  reg     [  HISTORY-1:1] valid_reg;
  wire    [LANES*X_W-1:0] block     [0:HISTORY-1];
  integer                 age;

  assign block[0] = oob_data;

  genvar hist;
  generate
    for (hist = 1; hist < HISTORY; hist = hist + 1) begin : g_hist
      assign block[hist] = data_reg[hist];
    end
  endgenerate

  always @(posedge clk) begin
    data_reg[1] <= oob_data;
    for (age = 2; age < HISTORY; age = age + 1) begin
      data_reg[age] <= data_reg[age-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {HISTORY - 1{1'b0}};
    end else begin
      valid_reg <= {valid_reg[HISTORY-2:1], oob_tag[TAG_VALID]};
    end
  end

  wire window_valid = oob_tag[TAG_VALID] & (&valid_reg);

  // ---------------------------------------------------------------------------
  // Symmetric pairs around lane 8 of the centre block
  // ---------------------------------------------------------------------------
  // Sample at offset j from the centre sits in block CENTRE_BLOCK - q, lane r,
  // with q and r the floor quotient and remainder of CENTRE_LANE + j by 16.
  wire [(PAIRS+1)*PAIR_W-1:0] pairs;

  genvar pair;
  generate
    for (pair = 0; pair <= PAIRS; pair = pair + 1) begin : g_pair
      localparam integer AHEAD = CENTRE_LANE + pair;
      localparam integer BEHIND = CENTRE_LANE - pair + 4 * LANES;
      localparam integer AHEAD_BLOCK = CENTRE_BLOCK - AHEAD / LANES;
      localparam integer AHEAD_LANE = AHEAD % LANES;
      localparam integer BEHIND_BLOCK = CENTRE_BLOCK + 4 - BEHIND / LANES;
      localparam integer BEHIND_LANE = BEHIND % LANES;

      wire signed [X_W-1:0] ahead = block[AHEAD_BLOCK][AHEAD_LANE*X_W+:X_W];
      wire signed [X_W-1:0] behind = block[BEHIND_BLOCK][BEHIND_LANE*X_W+:X_W];
      reg signed [PAIR_W-1:0] pair_reg;

      always @(posedge clk) begin
        if (pair == 0) begin
          pair_reg <= {ahead[X_W-1], ahead};
        end else begin
          pair_reg <= {ahead[X_W-1], ahead} + {behind[X_W-1], behind};
        end
      end

      assign pairs[pair*PAIR_W+:PAIR_W] = pair_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Products, group sums and the rounded output
  // ---------------------------------------------------------------------------
  // Each constant product is a carry-save sum of shifted operands, one for
  // every nonzero digit of the tap. A negative digit adds the complement, and
  // the ones this leaves out are summed into one constant row.
  wire [GROUPS*GROUP_SIZE*PRODUCT_W-1:0] products;
  reg signed [GROUP_W-1:0] group_reg[0:GROUPS-1];
  reg signed [HP_W-1:0] hp_reg;
  // The low bits of the square fall below the power LSB.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SQUARE_W-1:0] square_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar product;
  genvar digit;
  generate
    for (product = 0; product < GROUPS * GROUP_SIZE; product = product + 1) begin : g_product
      if (product <= PAIRS) begin : g_tap
        localparam signed [COEF_W-1:0] TAP = high_tap(product);
        localparam integer TAP_VALUE = {{32 - COEF_W{TAP[COEF_W-1]}}, TAP};
        localparam integer PLUS = digit_count(TAP_VALUE, 0);
        localparam integer MINUS = digit_count(TAP_VALUE, 1);
        localparam integer ROWS = PLUS + MINUS + (MINUS > 0 ? 1 : 0);
        localparam [PRODUCT_W-1:0] OFFSET = {{PRODUCT_W - 32{1'b0}}, MINUS};
        wire signed [PAIR_W-1:0] operand = pairs[product*PAIR_W+:PAIR_W];
        wire [PRODUCT_W-1:0] operand_wide = {{PRODUCT_W - PAIR_W{operand[PAIR_W-1]}}, operand};
        reg signed [PRODUCT_W-1:0] product_reg;

        if (ROWS == 0) begin : g_zero
          always @(posedge clk) begin
            product_reg <= {PRODUCT_W{1'b0}};
          end
        end else begin : g_rows
          wire [ROWS*PRODUCT_W-1:0] rows;
          wire [PRODUCT_W-1:0] tree_sum;
          wire [PRODUCT_W-1:0] tree_carry;

          for (digit = 0; digit < PLUS + MINUS; digit = digit + 1) begin : g_digit
            localparam integer SHIFT = digit_shift(TAP_VALUE, digit);
            if (tap_digit(TAP_VALUE, SHIFT) > 0) begin : g_plus
              assign rows[digit*PRODUCT_W+:PRODUCT_W] = operand_wide << SHIFT;
            end else begin : g_minus
              assign rows[digit*PRODUCT_W+:PRODUCT_W] = ~(operand_wide << SHIFT);
            end
          end

          if (MINUS > 0) begin : g_offset
            assign rows[(ROWS-1)*PRODUCT_W+:PRODUCT_W] = OFFSET;
          end

          mk_gsi_csa #(
              .ROWS (ROWS),
              .WIDTH(PRODUCT_W)
          ) u_csa (
              .s_rows (rows),
              .m_sum  (tree_sum),
              .m_carry(tree_carry)
          );

          always @(posedge clk) begin
            product_reg <= tree_sum + tree_carry;
          end
        end

        assign products[product*PRODUCT_W+:PRODUCT_W] = product_reg;
      end else begin : g_pad
        assign products[product*PRODUCT_W+:PRODUCT_W] = {PRODUCT_W{1'b0}};
      end
    end
  endgenerate

  // Eight terms in carry-save form and one final adder
  genvar group;
  genvar term;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_SIZE*GROUP_W-1:0] rows;
      wire [GROUP_W-1:0] tree_sum;
      wire [GROUP_W-1:0] tree_carry;

      for (term = 0; term < GROUP_SIZE; term = term + 1) begin : g_term
        localparam integer BASE = (group * GROUP_SIZE + term) * PRODUCT_W;
        assign rows[term*GROUP_W+:GROUP_W] = {
          {GROUP_W - PRODUCT_W{products[BASE+PRODUCT_W-1]}}, products[BASE+:PRODUCT_W]
        };
      end

      mk_gsi_csa #(
          .ROWS (GROUP_SIZE),
          .WIDTH(GROUP_W)
      ) u_csa (
          .s_rows (rows),
          .m_sum  (tree_sum),
          .m_carry(tree_carry)
      );

      always @(posedge clk) begin
        group_reg[group] <= tree_sum + tree_carry;
      end
    end
  endgenerate

  // Seven groups and the rounding half
  wire [(GROUPS+1)*SUM_W-1:0] total_rows;
  wire [SUM_W-1:0] total_sum;
  wire [SUM_W-1:0] total_carry;

  genvar widen;
  generate
    for (widen = 0; widen < GROUPS; widen = widen + 1) begin : g_widen
      assign total_rows[widen*SUM_W+:SUM_W] = {
        {SUM_W - GROUP_W{group_reg[widen][GROUP_W-1]}}, group_reg[widen]
      };
    end
  endgenerate

  assign total_rows[GROUPS*SUM_W+:SUM_W] = HP_HALF;

  mk_gsi_csa #(
      .ROWS (GROUPS + 1),
      .WIDTH(SUM_W)
  ) u_total_csa (
      .s_rows (total_rows),
      .m_sum  (total_sum),
      .m_carry(total_carry)
  );

  // Only the bits above the rounding point are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] total = total_sum + total_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturation where the bits above the output do not all equal its sign
  wire [SUM_W-HP_FRAC_SHIFT-HP_W:0] total_top = total[SUM_W-1:HP_FRAC_SHIFT+HP_W-1];
  wire total_over = !total_top[SUM_W-HP_FRAC_SHIFT-HP_W] && (|total_top);
  wire total_under = total_top[SUM_W-HP_FRAC_SHIFT-HP_W] && !(&total_top);

  always @(posedge clk) begin
    if (total_over) begin
      hp_reg <= HP_MAX;
    end else if (total_under) begin
      hp_reg <= HP_MIN;
    end else begin
      hp_reg <= total[HP_FRAC_SHIFT+:HP_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Fold measure
  // ---------------------------------------------------------------------------
  // The squares are taken from the history one cycle after the block, so the
  // accumulators see block b at the end of cycle c+2.
  reg [LANES-1:0] reserved_reg;
  wire [LANES*LANE_SQUARE_W-1:0] lane_squares;

  always @(posedge clk) begin
    reserved_reg <= oob_tag[TAG_RES_LSB+:LANES];
  end

  genvar square_lane;
  generate
    for (square_lane = 0; square_lane < LANES; square_lane = square_lane + 1) begin : g_square
      // Bit 1 of a square is always 0.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LANE_SQUARE_W-1:0] lane_square = fold_square(
          block[1][square_lane*X_W+FOLD_SHIFT+:FOLD_Q_W]
      );
      /* verilator lint_on UNUSEDSIGNAL */

      reg [LANE_SQUARE_W-1:2] high_reg;
      reg low_reg;

      always @(posedge clk) begin
        high_reg <= lane_square[LANE_SQUARE_W-1:2];
        low_reg  <= lane_square[0];
      end

      assign lane_squares[square_lane*LANE_SQUARE_W+:LANE_SQUARE_W] = {high_reg, 1'b0, low_reg};
    end
  endgenerate

  // Lane masks and counts, registered beside the squares
  wire [LANES-1:0] reserved_lanes = reserved_reg & {LANES{valid_reg[1]}};
  wire [LANES-1:0] observed_lanes = ~reserved_reg & {LANES{valid_reg[1]}};
  reg [LANE_COUNT_W-1:0] reserved_lane_count;
  reg [LANE_COUNT_W-1:0] observed_lane_count;
  integer count_lane;

  always @(*) begin
    reserved_lane_count = {LANE_COUNT_W{1'b0}};
    observed_lane_count = {LANE_COUNT_W{1'b0}};
    for (count_lane = 0; count_lane < LANES; count_lane = count_lane + 1) begin
      reserved_lane_count = reserved_lane_count +
          {{LANE_COUNT_W - 1{1'b0}}, reserved_lanes[count_lane]};
      observed_lane_count = observed_lane_count +
          {{LANE_COUNT_W - 1{1'b0}}, observed_lanes[count_lane]};
    end
  end

  // Sums of an invalid block are forced to 0, so an unknown square never
  // reaches an accumulator through a hold folded into its adder.
  reg [LANES-1:0] reserved_mask_reg;
  reg [LANES-1:0] observed_mask_reg;
  reg [LANE_COUNT_W-1:0] reserved_lanes_reg;
  reg [LANE_COUNT_W-1:0] observed_lanes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_mask_reg  <= {LANES{1'b0}};
      observed_mask_reg  <= {LANES{1'b0}};
      reserved_lanes_reg <= {LANE_COUNT_W{1'b0}};
      observed_lanes_reg <= {LANE_COUNT_W{1'b0}};
    end else begin
      reserved_mask_reg  <= reserved_lanes;
      observed_mask_reg  <= observed_lanes;
      reserved_lanes_reg <= reserved_lane_count;
      observed_lanes_reg <= observed_lane_count;
    end
  end

  // Leaky sums, each as one carry-save tree and one final adder
  localparam integer POWER_ROWS = LANES + 3;
  localparam [FOLD_POWER_W-1:0] POWER_ONE = 1;

  reg [FOLD_POWER_W-1:0] reserved_power_reg;
  reg [FOLD_POWER_W-1:0] observed_power_reg;
  reg [FOLD_COUNT_W-1:0] reserved_count_reg;
  reg [FOLD_COUNT_W-1:0] observed_count_reg;
  wire [POWER_ROWS*FOLD_POWER_W-1:0] reserved_rows;
  wire [POWER_ROWS*FOLD_POWER_W-1:0] observed_rows;
  wire [FOLD_POWER_W-1:0] reserved_tree_sum;
  wire [FOLD_POWER_W-1:0] reserved_tree_carry;
  wire [FOLD_POWER_W-1:0] observed_tree_sum;
  wire [FOLD_POWER_W-1:0] observed_tree_carry;

  genvar row_lane;
  generate
    for (row_lane = 0; row_lane < LANES; row_lane = row_lane + 1) begin : g_power_row
      wire [FOLD_POWER_W-1:0] square_wide = {
        {FOLD_POWER_W - LANE_SQUARE_W{1'b0}}, lane_squares[row_lane*LANE_SQUARE_W+:LANE_SQUARE_W]
      };
      assign reserved_rows[row_lane*FOLD_POWER_W+:FOLD_POWER_W] =
          reserved_mask_reg[row_lane] ? square_wide : {FOLD_POWER_W{1'b0}};
      assign observed_rows[row_lane*FOLD_POWER_W+:FOLD_POWER_W] =
          observed_mask_reg[row_lane] ? square_wide : {FOLD_POWER_W{1'b0}};
    end
  endgenerate

  assign reserved_rows[LANES*FOLD_POWER_W+:3*FOLD_POWER_W] = {
    POWER_ONE, ~(reserved_power_reg >> FOLD_DECAY), reserved_power_reg
  };
  assign observed_rows[LANES*FOLD_POWER_W+:3*FOLD_POWER_W] = {
    POWER_ONE, ~(observed_power_reg >> FOLD_DECAY), observed_power_reg
  };

  mk_gsi_csa #(
      .ROWS (POWER_ROWS),
      .WIDTH(FOLD_POWER_W)
  ) u_reserved_csa (
      .s_rows (reserved_rows),
      .m_sum  (reserved_tree_sum),
      .m_carry(reserved_tree_carry)
  );

  mk_gsi_csa #(
      .ROWS (POWER_ROWS),
      .WIDTH(FOLD_POWER_W)
  ) u_observed_csa (
      .s_rows (observed_rows),
      .m_sum  (observed_tree_sum),
      .m_carry(observed_tree_carry)
  );

  wire [FOLD_COUNT_W-1:0] reserved_lanes_wide = {
    {FOLD_COUNT_W - LANE_COUNT_W{1'b0}}, reserved_lanes_reg
  };
  wire [FOLD_COUNT_W-1:0] observed_lanes_wide = {
    {FOLD_COUNT_W - LANE_COUNT_W{1'b0}}, observed_lanes_reg
  };
  wire [FOLD_COUNT_W-1:0] reserved_count_next = reserved_count_reg -
      (reserved_count_reg >> FOLD_DECAY) + reserved_lanes_wide;
  wire [FOLD_COUNT_W-1:0] observed_count_next = observed_count_reg -
      (observed_count_reg >> FOLD_DECAY) + observed_lanes_wide;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_power_reg <= {FOLD_POWER_W{1'b0}};
      observed_power_reg <= {FOLD_POWER_W{1'b0}};
      reserved_count_reg <= {FOLD_COUNT_W{1'b0}};
      observed_count_reg <= {FOLD_COUNT_W{1'b0}};
    end else if (valid_reg[2]) begin
      reserved_power_reg <= reserved_tree_sum + reserved_tree_carry;
      observed_power_reg <= observed_tree_sum + observed_tree_carry;
      reserved_count_reg <= reserved_count_next;
      observed_count_reg <= observed_count_next;
    end
  end

  // The ratio compare takes two cycles: its products are registered, and the
  // sign of their difference is formed with the AND of the fold. The level
  // compare stays one product tree and the sign of its final adder. Both take
  // x > y as x - y - 1 >= 0.
  reg [FOLD_POWER_W+FOLD_COUNT_W-1:0] ratio_reserved_reg;
  reg [FOLD_POWER_W+FOLD_COUNT_W-1:0] ratio_observed_reg;

  always @(posedge clk) begin
    ratio_reserved_reg <= reserved_power_reg * observed_count_reg;
    ratio_observed_reg <= observed_power_reg * reserved_count_reg;
  end

  wire [RATIO_W-1:0] ratio_margin =
      {{RATIO_W - FOLD_POWER_W - FOLD_COUNT_W{1'b0}}, ratio_reserved_reg} -
      ({{RATIO_W - FOLD_POWER_W - FOLD_COUNT_W{1'b0}}, ratio_observed_reg} << 2) -
      {{RATIO_W - 1{1'b0}}, 1'b1};
  wire [LEVEL_W-1:0] level_margin =
      ({{LEVEL_W - FOLD_POWER_W{1'b0}}, reserved_power_reg} << LEVEL_SHIFT) -
      {{LEVEL_W - POWER_W{1'b0}}, cfg_oob_thresh} *
      {{LEVEL_W - FOLD_COUNT_W{1'b0}}, reserved_count_reg} -
      {{LEVEL_W - 1{1'b0}}, 1'b1};

  // A reset clears the level, so the fold after it is 0 like the ratio.
  reg level_reg;
  reg fold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= 1'b0;
      fold_reg  <= 1'b0;
    end else begin
      level_reg <= !level_margin[LEVEL_W-1];
      fold_reg  <= !ratio_margin[RATIO_W-1] && level_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Power and flag
  // ---------------------------------------------------------------------------
  reg [PIPE-1:0] window_line_reg;
  reg [POWER_W-1:0] power_reg;
  reg flag_reg;
  reg rise_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_line_reg <= {PIPE{1'b0}};
    end else begin
      window_line_reg <= {window_line_reg[PIPE-2:0], window_valid};
    end
  end

  // The square is reset and loads only for a valid window, so the unreset
  // filter pipeline never puts X on it. Synthesis folds the hold of the power
  // into its adder, where an X square would reach the power in gate-level
  // simulation although the update is not taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      square_reg <= {SQUARE_W{1'b0}};
    end else if (window_line_reg[PIPE-2]) begin
      square_reg <= hp_reg * hp_reg;
    end
  end

  wire [POWER_W-1:0] square_term = square_reg[POWER_SHIFT+:POWER_W] >> POWER_SHIFT;
  wire [POWER_W-1:0] power_next = window_line_reg[PIPE-1] ?
      power_reg - (power_reg >> POWER_SHIFT) + square_term : power_reg;

  // Both outcomes of the update are compared with the threshold in parallel,
  // each as the sign of one carry-save sum. The updated power never exceeds
  // 2^30 (square term below 2^26 and decay 1/16), so the wide sum equals the
  // 32-bit one.
  localparam [FLAG_W-1:0] FLAG_ONE = 1;

  wire [FLAG_W-1:0] power_wide = {{FLAG_W - POWER_W{1'b0}}, power_reg};
  wire [FLAG_W-1:0] thresh_wide = {{FLAG_W - POWER_W{1'b0}}, cfg_oob_thresh};
  wire [FLAG_W-1:0] decay_wide = {{FLAG_W - POWER_W{1'b0}}, power_reg >> POWER_SHIFT};
  wire [FLAG_W-1:0] square_term_wide = {{FLAG_W - POWER_W{1'b0}}, square_term};
  wire [FLAG_W-1:0] update_sum;
  wire [FLAG_W-1:0] update_carry;

  mk_gsi_csa #(
      .ROWS (5),
      .WIDTH(FLAG_W)
  ) u_flag_csa (
      .s_rows ({FLAG_ONE, ~thresh_wide, square_term_wide, ~decay_wide, power_wide}),
      .m_sum  (update_sum),
      .m_carry(update_carry)
  );

  wire [FLAG_W-1:0] update_margin = update_sum + update_carry;
  wire [FLAG_W-1:0] hold_margin = power_wide + ~thresh_wide;
  wire above_next = window_line_reg[PIPE-1] ? !update_margin[FLAG_W-1] : !hold_margin[FLAG_W-1];
  wire flag_next = (cfg_oob_thresh != {POWER_W{1'b0}}) && (above_next || fold_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      power_reg <= {POWER_W{1'b0}};
      flag_reg  <= 1'b0;
      rise_reg  <= 1'b0;
    end else begin
      power_reg <= power_next;
      flag_reg  <= flag_next;
      rise_reg  <= flag_next && !flag_reg;
    end
  end

  assign gd_oob    = flag_reg;
  assign oob_power = power_reg;
  assign inc_oob   = rise_reg;

endmodule
