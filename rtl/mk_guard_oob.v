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
  wire [GROUPS*GROUP_SIZE*PRODUCT_W-1:0] products;
  reg signed [GROUP_W-1:0] group_reg[0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_sum[0:GROUPS-1];
  reg signed [HP_W-1:0] hp_reg;
  // The low bits of the square fall below the power LSB.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SQUARE_W-1:0] square_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  integer term;
  integer group;
  integer group_index;

  genvar product;
  generate
    for (product = 0; product < GROUPS * GROUP_SIZE; product = product + 1) begin : g_product
      if (product <= PAIRS) begin : g_tap
        localparam signed [COEF_W-1:0] TAP = high_tap(product);
        wire signed [PAIR_W-1:0] operand = pairs[product*PAIR_W+:PAIR_W];
        reg signed [PRODUCT_W-1:0] product_reg;

        always @(posedge clk) begin
          product_reg <= operand * TAP;
        end

        assign products[product*PRODUCT_W+:PRODUCT_W] = product_reg;
      end else begin : g_pad
        assign products[product*PRODUCT_W+:PRODUCT_W] = {PRODUCT_W{1'b0}};
      end
    end
  endgenerate

  // Eight terms as a balanced tree of three adder levels
  reg signed [PRODUCT_W-1:0] term_value;
  reg signed [  GROUP_W-1:0] term_wide  [0:GROUP_SIZE-1];

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (term = 0; term < GROUP_SIZE; term = term + 1) begin
        term_value = products[(group*GROUP_SIZE+term)*PRODUCT_W+:PRODUCT_W];
        term_wide[term] = {{GROUP_W - PRODUCT_W{term_value[PRODUCT_W-1]}}, term_value};
      end
      group_sum[group] = ((term_wide[0] + term_wide[1]) + (term_wide[2] + term_wide[3])) +
          ((term_wide[4] + term_wide[5]) + (term_wide[6] + term_wide[7]));
    end
  end

  always @(posedge clk) begin
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      group_reg[group_index] <= group_sum[group_index];
    end
  end

  wire signed [SUM_W-1:0] group_wide[0:GROUPS-1];

  genvar widen;
  generate
    for (widen = 0; widen < GROUPS; widen = widen + 1) begin : g_widen
      assign group_wide[widen] = {{SUM_W - GROUP_W{group_reg[widen][GROUP_W-1]}}, group_reg[widen]};
    end
  endgenerate

  wire signed [SUM_W-1:0] low_half = (group_wide[0] + group_wide[1]) +
      (group_wide[2] + group_wide[3]);
  wire signed [SUM_W-1:0] high_half = (group_wide[4] + group_wide[5]) + (group_wide[6] + HP_HALF);
  wire signed [SUM_W-1:0] total = low_half + high_half;

  // Only the bits above the rounding point are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rounded = total >>> HP_FRAC_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rounded > $signed({{SUM_W - HP_W{1'b0}}, HP_MAX})) begin
      hp_reg <= HP_MAX;
    end else if (rounded < $signed({{SUM_W - HP_W{1'b1}}, HP_MIN})) begin
      hp_reg <= HP_MIN;
    end else begin
      hp_reg <= rounded[HP_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Fold measure
  // ---------------------------------------------------------------------------
  // The squares are taken from the history one cycle after the block, so the
  // accumulators see block b at the end of cycle c+2.
  reg [LANES-1:0] reserved_reg;
  reg [LANES-1:0] square_reserved_reg;
  wire [LANES*LANE_SQUARE_W-1:0] lane_squares;

  always @(posedge clk) begin
    reserved_reg        <= oob_tag[TAG_RES_LSB+:LANES];
    square_reserved_reg <= reserved_reg;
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

  // Sums of an invalid block are forced to 0, so an unknown square never
  // reaches an accumulator through a hold folded into its adder.
  wire [LANES-1:0] reserved_mask = square_reserved_reg & {LANES{valid_reg[2]}};
  wire [LANES-1:0] observed_mask = ~square_reserved_reg & {LANES{valid_reg[2]}};

  reg [FOLD_POWER_W-1:0] reserved_power_reg;
  reg [FOLD_POWER_W-1:0] observed_power_reg;
  reg [FOLD_COUNT_W-1:0] reserved_count_reg;
  reg [FOLD_COUNT_W-1:0] observed_count_reg;
  reg [FOLD_POWER_W-1:0] reserved_power_next;
  reg [FOLD_POWER_W-1:0] observed_power_next;
  reg [FOLD_COUNT_W-1:0] reserved_count_next;
  reg [FOLD_COUNT_W-1:0] observed_count_next;
  reg [FOLD_POWER_W-1:0] square_wide;
  integer sum_lane;

  always @(*) begin
    reserved_power_next = reserved_power_reg - (reserved_power_reg >> FOLD_DECAY);
    observed_power_next = observed_power_reg - (observed_power_reg >> FOLD_DECAY);
    reserved_count_next = reserved_count_reg - (reserved_count_reg >> FOLD_DECAY);
    observed_count_next = observed_count_reg - (observed_count_reg >> FOLD_DECAY);
    for (sum_lane = 0; sum_lane < LANES; sum_lane = sum_lane + 1) begin
      square_wide = {
        {FOLD_POWER_W - LANE_SQUARE_W{1'b0}}, lane_squares[sum_lane*LANE_SQUARE_W+:LANE_SQUARE_W]
      };
      reserved_power_next = reserved_power_next +
          (reserved_mask[sum_lane] ? square_wide : {FOLD_POWER_W{1'b0}});
      observed_power_next = observed_power_next +
          (observed_mask[sum_lane] ? square_wide : {FOLD_POWER_W{1'b0}});
      reserved_count_next = reserved_count_next +
          {{FOLD_COUNT_W - 1{1'b0}}, reserved_mask[sum_lane]};
      observed_count_next = observed_count_next +
          {{FOLD_COUNT_W - 1{1'b0}}, observed_mask[sum_lane]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_power_reg <= {FOLD_POWER_W{1'b0}};
      observed_power_reg <= {FOLD_POWER_W{1'b0}};
      reserved_count_reg <= {FOLD_COUNT_W{1'b0}};
      observed_count_reg <= {FOLD_COUNT_W{1'b0}};
    end else if (valid_reg[2]) begin
      reserved_power_reg <= reserved_power_next;
      observed_power_reg <= observed_power_next;
      reserved_count_reg <= reserved_count_next;
      observed_count_reg <= observed_count_next;
    end
  end

  // Each comparison is one product tree and the sign of its final adder:
  // x > y is taken as x - y - 1 >= 0.
  wire [RATIO_W-1:0] ratio_margin =
      {{RATIO_W - FOLD_POWER_W{1'b0}}, reserved_power_reg} *
      {{RATIO_W - FOLD_COUNT_W{1'b0}}, observed_count_reg} -
      (({{RATIO_W - FOLD_POWER_W{1'b0}}, observed_power_reg} *
      {{RATIO_W - FOLD_COUNT_W{1'b0}}, reserved_count_reg}) << 2) -
      {{RATIO_W - 1{1'b0}}, 1'b1};
  wire [LEVEL_W-1:0] level_margin =
      ({{LEVEL_W - FOLD_POWER_W{1'b0}}, reserved_power_reg} << LEVEL_SHIFT) -
      {{LEVEL_W - POWER_W{1'b0}}, cfg_oob_thresh} *
      {{LEVEL_W - FOLD_COUNT_W{1'b0}}, reserved_count_reg} -
      {{LEVEL_W - 1{1'b0}}, 1'b1};

  reg ratio_reg;
  reg level_reg;
  reg fold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ratio_reg <= 1'b0;
      level_reg <= 1'b0;
      fold_reg  <= 1'b0;
    end else begin
      ratio_reg <= !ratio_margin[RATIO_W-1];
      level_reg <= !level_margin[LEVEL_W-1];
      fold_reg  <= ratio_reg && level_reg;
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
  wire flag_next = (cfg_oob_thresh != {POWER_W{1'b0}}) &&
      ((power_next > cfg_oob_thresh) || fold_reg);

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
