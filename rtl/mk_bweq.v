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

  localparam integer BLOCK_W = LANES * X_W;
  localparam integer WINDOW_BLOCKS = 4;
  localparam integer ROUND_SHIFT = COEF_FRAC + X_FRAC - OUT_FRAC;

  // Taps d = BWEQ_E_FIRST .. BWEQ_E_LAST on X[n-d]. The window reaches from
  // block b-2 to block b+1, so block b waits one clock for its lookahead.
  // Samples are numbered from lane 0 of block b-2.
  localparam integer EQ_FIRST = BWEQ_E_FIRST;
  localparam integer EQ_LAST = BWEQ_E_LAST;
  localparam integer EQ_TAP_COUNT = EQ_LAST - EQ_FIRST + 1;
  localparam integer WINDOW_LOW = 2 * LANES - EQ_LAST;
  localparam integer WINDOW_HIGH = 3 * LANES - 1 - EQ_FIRST;
  localparam integer WINDOW_W = (WINDOW_HIGH - WINDOW_LOW + 1) * X_W;
  localparam integer HELD_W = (WINDOW_BLOCKS * LANES - WINDOW_LOW) * X_W;
  localparam integer WORK_LAT = 5;
  localparam integer PAD = LAT_BWEQ - WORK_LAT;

  // mk_gsi_tap_sum leaves out the centre of its window, so the window is
  // centred on X[n-CENTRE] and the tap at d = CENTRE takes the spare slot at
  // distance SLOT_HALF. The slot at -SLOT_HALF stays empty.
  localparam integer CENTRE = EQ_FIRST + (EQ_LAST - EQ_FIRST) / 2;
  localparam integer SLOT_HALF = EQ_LAST - CENTRE + 1;
  localparam integer SLOTS = 2 * SLOT_HALF;
  localparam integer SLOT_TABLE_W = (2 * SLOT_HALF + 1) * COEF_W;
  localparam integer NO_TAP = EQ_FIRST - 1;

  input wire clk;
  input wire rst_n;
  input wire [LANES*X_W-1:0] s_x_data;
  input wire [TAG_W-1:0] s_x_tag;
  output wire [LANES*OUT_W-1:0] m_out_data;
  output wire [TAG_W-1:0] m_out_tag;

  // ---------------------------------------------------------------------------
  // Slot tables
  // ---------------------------------------------------------------------------
  // Tap d fed to slot s of the tree, or NO_TAP
  function integer slot_tap;
    input integer slot;
    begin
      if (slot == SLOT_HALF) slot_tap = CENTRE;
      else if (slot == -SLOT_HALF || slot == 0) slot_tap = NO_TAP;
      else slot_tap = CENTRE + slot;
    end
  endfunction

  // Slot distance of tap-sum sample j
  function integer slot_of;
    input integer sample_index;
    begin
      slot_of = (sample_index < SLOT_HALF) ? SLOT_HALF - sample_index :
          SLOT_HALF - sample_index - 1;
    end
  endfunction

  function [SLOT_TABLE_W-1:0] slot_table;
    input [EQ_TAP_COUNT*COEF_W-1:0] taps;
    integer slot, d;
    begin
      slot_table = {SLOT_TABLE_W{1'b0}};
      for (slot = -SLOT_HALF; slot <= SLOT_HALF; slot = slot + 1) begin
        d = slot_tap(slot);
        if (d != NO_TAP) begin
          slot_table[(slot+SLOT_HALF)*COEF_W+:COEF_W] = taps[(d-EQ_FIRST)*COEF_W+:COEF_W];
        end
      end
    end
  endfunction

  function [EQ_TAP_COUNT*COEF_W-1:0] impulse;
    input integer d;
    begin
      impulse = {EQ_TAP_COUNT * COEF_W{1'b0}};
      impulse[(d-EQ_FIRST)*COEF_W+:COEF_W] = 1 << COEF_FRAC;
    end
  endfunction

  // In the timing model the taps are a unit impulse of weight 2^COEF_FRAC,
  // so the common rounding yields rnd(x, 1).
  localparam [SLOT_TABLE_W-1:0] TIMING_SLOTS = slot_table(impulse(0));
  localparam [SLOT_TABLE_W-1:0] BAND_SLOTS = slot_table(BWEQ_E);

  // A window that does not end in blocks b-2 and b+1, or a latency below
  // the work, names a module that does not exist, so such a configuration
  // stops at elaboration.
  generate
    if (EQ_FIRST < -LANES || EQ_FIRST > 0 || EQ_LAST <= LANES || EQ_LAST > 2 * LANES || PAD < 0)
    begin : g_reach_check
      mk_bweq_reach_exceeds_window reach_check_i ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Input delay
  // ---------------------------------------------------------------------------
  wire [BLOCK_W-1:0] x_in;
  wire [  TAG_W-1:0] tag_in;

  generate
    if (PAD > 0) begin : g_pad
      reg [PAD*BLOCK_W-1:0] x_pad_reg;
      reg [  PAD*TAG_W-1:0] tag_pad_reg;

      if (PAD > 1) begin : g_long
        always @(posedge clk) begin
          x_pad_reg <= {x_pad_reg[(PAD-1)*BLOCK_W-1:0], s_x_data};
        end

        always @(posedge clk) begin
          if (!rst_n) tag_pad_reg <= {PAD * TAG_W{1'b0}};
          else tag_pad_reg <= {tag_pad_reg[(PAD-1)*TAG_W-1:0], s_x_tag};
        end
      end else begin : g_short
        always @(posedge clk) begin
          x_pad_reg <= s_x_data;
        end

        always @(posedge clk) begin
          if (!rst_n) tag_pad_reg <= {TAG_W{1'b0}};
          else tag_pad_reg <= s_x_tag;
        end
      end

      assign x_in   = x_pad_reg[(PAD-1)*BLOCK_W+:BLOCK_W];
      assign tag_in = tag_pad_reg[(PAD-1)*TAG_W+:TAG_W];
    end else begin : g_direct
      assign x_in   = s_x_data;
      assign tag_in = s_x_tag;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Block window
  // ---------------------------------------------------------------------------
  // Samples WINDOW_LOW to the last lane of block b+1, lowest first. Data
  // registers are not reset, so every sample is masked by its block valid.
  reg  [       HELD_W-1:0] held_reg;
  reg  [WINDOW_BLOCKS-1:0] valid_reg;
  reg  [        TAG_W-1:0] ahead_tag_reg;
  reg  [        TAG_W-1:0] cur_tag_reg;
  wire [     WINDOW_W-1:0] window;

  always @(posedge clk) begin
    held_reg <= {x_in, held_reg[HELD_W-1:BLOCK_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {WINDOW_BLOCKS{1'b0}};
      ahead_tag_reg <= {TAG_W{1'b0}};
      cur_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      valid_reg     <= {tag_in[TAG_VALID], valid_reg[WINDOW_BLOCKS-1:1]};
      ahead_tag_reg <= tag_in;
      cur_tag_reg   <= ahead_tag_reg;
    end
  end

  genvar i;
  generate
    for (i = WINDOW_LOW; i <= WINDOW_HIGH; i = i + 1) begin : g_mask
      assign window[(i-WINDOW_LOW)*X_W+:X_W] =
          valid_reg[i/LANES] ? held_reg[(i-WINDOW_LOW)*X_W+:X_W] : {X_W{1'b0}};
    end
  endgenerate

  wire                   cur_model = cur_tag_reg[TAG_MODEL];
  wire                   window_valid = valid_reg[0] & valid_reg[1] & valid_reg[3];

  // ---------------------------------------------------------------------------
  // Lane filters, two clocks
  // ---------------------------------------------------------------------------
  wire [LANES*OUT_W-1:0] value;
  wire [      LANES-1:0] clip;

  genvar lane;
  genvar j;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SLOTS*X_W-1:0] samples;

      for (j = 0; j < SLOTS; j = j + 1) begin : g_slot
        localparam integer D = slot_tap(slot_of(j));

        if (D == NO_TAP) begin : g_empty
          assign samples[j*X_W+:X_W] = {X_W{1'b0}};
        end else begin : g_tap
          assign samples[j*X_W+:X_W] = window[(2*LANES+lane-D-WINDOW_LOW)*X_W+:X_W];
        end
      end

      mk_gsi_tap_sum #(
          .HALF       (SLOT_HALF),
          .TABLE_HALF (SLOT_HALF),
          .TAP_W      (COEF_W),
          .SAMPLE_W   (X_W),
          .OUT_W      (OUT_W),
          .ROUND_SHIFT(ROUND_SHIFT),
          .TAPS_0     (TIMING_SLOTS),
          .TAPS_1     (BAND_SLOTS)
      ) filter_i (
          .clk      (clk),
          .s_samples(samples),
          .s_table  (cur_model),
          .m_value  (value[lane*OUT_W+:OUT_W]),
          .m_clip   (clip[lane])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Tags alongside the filters
  // ---------------------------------------------------------------------------
  reg [TAG_W-1:0] tag_a_reg;
  reg [TAG_W-1:0] tag_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_a_reg <= {TAG_W{1'b0}};
      tag_b_reg <= {TAG_W{1'b0}};
    end else begin
      tag_a_reg           <= cur_tag_reg;
      tag_a_reg[TAG_WINV] <= cur_tag_reg[TAG_WINV] | (cur_model & ~window_valid);
      tag_b_reg           <= tag_a_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  reg [LANES*OUT_W-1:0] out_reg;
  reg [      TAG_W-1:0] out_tag_reg;

  always @(posedge clk) begin
    out_reg <= value;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tag_reg <= {TAG_W{1'b0}};
    end else begin
      out_tag_reg <= tag_b_reg;
      out_tag_reg[TAG_CLIP_LSB+:LANES] <=
          tag_b_reg[TAG_CLIP_LSB+:LANES] | (clip & {LANES{tag_b_reg[TAG_VALID]}});
    end
  end

  assign m_out_data = out_reg;
  assign m_out_tag  = out_tag_reg;

endmodule
