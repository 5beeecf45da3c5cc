// =============================================================================
// mk_gsi_stage.v : one block-parallel Gauss-Seidel iteration
// =============================================================================

module mk_gsi_stage #(
    parameter integer STAGE           = 1,
    parameter integer LANE_COUNT      = 16,
    parameter integer LPF_HALF_LENGTH = 51,
    parameter integer VDF_HALF_LENGTH = 16
) (
    clk,
    rst_n,
    s_x_data,
    s_y_data,
    s_x_tag,
    bank_a_hinv,
    bank_b_hinv,
    bank_a_hp1,
    bank_b_hp1,
    bank_a_hp2,
    bank_b_hp2,
    bank_a_hp3,
    bank_b_hp3,
    m_x_data,
    m_y_data,
    m_x_tag
);

  `include "mk_defs.vh"
  `include "mk_coeffs.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [LANE_COUNT*X_W-1:0] s_x_data;
  input wire [LANE_COUNT*X_W-1:0] s_y_data;
  input wire [TAG_W-1:0] s_x_tag;
  input wire [LANE_COUNT*HINV_W-1:0] bank_a_hinv;
  input wire [LANE_COUNT*HINV_W-1:0] bank_b_hinv;
  input wire [LANE_COUNT*HP1_W-1:0] bank_a_hp1;
  input wire [LANE_COUNT*HP1_W-1:0] bank_b_hp1;
  input wire [LANE_COUNT*HP2_W-1:0] bank_a_hp2;
  input wire [LANE_COUNT*HP2_W-1:0] bank_b_hp2;
  input wire [LANE_COUNT*HP3_W-1:0] bank_a_hp3;
  input wire [LANE_COUNT*HP3_W-1:0] bank_b_hp3;
  output reg [LANE_COUNT*X_W-1:0] m_x_data;
  output reg [LANE_COUNT*X_W-1:0] m_y_data;
  output reg [TAG_W-1:0] m_x_tag;

  // ---------------------------------------------------------------------------
  // Geometry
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

  // Reserved samples are never closer than the smallest Msigma, so a block
  // holds at most SLOTS of them and slot s never sits below lane s*SPACING.
  localparam integer SPACING = 7;
  localparam integer SLOTS = (LANE_COUNT + SPACING - 1) / SPACING;
  localparam integer LANE_W = (bit_length(LANE_COUNT - 1) > 0) ? bit_length(LANE_COUNT - 1) : 1;
  localparam integer SLOT_W = LANE_W + 1;
  localparam integer BLOCK_W = LANE_COUNT * X_W;
  localparam integer V_W = 20;
  localparam integer Y_SHIFT = 4;

  // Blocks reached before and after the block in work
  localparam integer Q_BACK = (LPF_HALF_LENGTH + LANE_COUNT - 1) / LANE_COUNT;
  localparam integer Q_AHEAD = (LPF_HALF_LENGTH + LANE_COUNT - 1) / LANE_COUNT;
  localparam integer V_BACK = (VDF_HALF_LENGTH + LANE_COUNT - 1) / LANE_COUNT;
  localparam integer V_AHEAD = (VDF_HALF_LENGTH + LANE_COUNT - 1) / LANE_COUNT;
  localparam integer WINV_BACK = (VDF_HALF_LENGTH + 2 * LPF_HALF_LENGTH + LANE_COUNT - 1)
      / LANE_COUNT;
  localparam integer WINV_AHEAD = (VDF_HALF_LENGTH + LPF_HALF_LENGTH + LANE_COUNT - 1) / LANE_COUNT;

  // The arithmetic after the last block of the reach takes eleven clocks, and
  // a shorter reach is made up by an input delay.
  localparam integer PAD = LAT_STAGE - (V_AHEAD + Q_AHEAD + 11);

  // History positions: in a clock, entry k holds the block that entered k + 1
  // clocks before. Pass 1 works on block c = b + V_AHEAD and Pass 2 on block b.
  localparam integer AT_P1A = Q_AHEAD;
  localparam integer AT_P1B = Q_AHEAD + 1;
  localparam integer AT_XR = Q_AHEAD + 4;
  localparam integer AT_P2A = V_AHEAD + Q_AHEAD + 5;
  localparam integer AT_P2C = AT_P2A + 2;
  localparam integer AT_OUT = AT_P2A + 4;
  localparam integer HISTORY = AT_OUT + 1;
  localparam integer VALID_DEPTH = AT_OUT + WINV_BACK + 1;
  localparam integer XR_DEPTH = V_AHEAD + 5;
  localparam integer XR_TAG = AT_XR + 1;

  // Pass 1 window, first sample relative to block c - Q_BACK
  localparam integer P1_FIRST = Q_BACK * LANE_COUNT - LPF_HALF_LENGTH;
  localparam integer P1_SPAN = 2 * LPF_HALF_LENGTH + LANE_COUNT;

  // ---------------------------------------------------------------------------
  // Input delay
  // ---------------------------------------------------------------------------
  // A reach that does not fit the latency names a module that does not exist,
  // so such a configuration stops at elaboration.
  generate
    if (PAD < 0) begin : g_reach_check
      mk_gsi_stage_reach_exceeds_latency reach_check_i ();
    end
  endgenerate

  wire [BLOCK_W-1:0] x_in;
  wire [BLOCK_W-1:0] y_in;
  wire [  TAG_W-1:0] tag_in;

  generate
    if (PAD > 0) begin : g_pad
      reg [PAD*BLOCK_W-1:0] x_pad_reg;
      reg [PAD*BLOCK_W-1:0] y_pad_reg;
      reg [  PAD*TAG_W-1:0] tag_pad_reg;

      if (PAD > 1) begin : g_long
        always @(posedge clk) begin
          x_pad_reg <= {x_pad_reg[(PAD-1)*BLOCK_W-1:0], s_x_data};
          y_pad_reg <= {y_pad_reg[(PAD-1)*BLOCK_W-1:0], s_y_data};
        end

        always @(posedge clk) begin
          if (!rst_n) tag_pad_reg <= {PAD * TAG_W{1'b0}};
          else tag_pad_reg <= {tag_pad_reg[(PAD-1)*TAG_W-1:0], s_x_tag};
        end
      end else begin : g_short
        always @(posedge clk) begin
          x_pad_reg <= s_x_data;
          y_pad_reg <= s_y_data;
        end

        always @(posedge clk) begin
          if (!rst_n) tag_pad_reg <= {TAG_W{1'b0}};
          else tag_pad_reg <= s_x_tag;
        end
      end

      assign x_in   = x_pad_reg[(PAD-1)*BLOCK_W+:BLOCK_W];
      assign y_in   = y_pad_reg[(PAD-1)*BLOCK_W+:BLOCK_W];
      assign tag_in = tag_pad_reg[(PAD-1)*TAG_W+:TAG_W];
    end else begin : g_direct
      assign x_in   = s_x_data;
      assign y_in   = s_y_data;
      assign tag_in = s_x_tag;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Slot encoder
  // ---------------------------------------------------------------------------
  // Slots take the reserved lanes of a valid block in ascending order.
  reg [SLOTS*SLOT_W-1:0] slots_next;

  always @(*) begin : slot_encode
    integer lane;
    integer slot;
    integer found;
    slots_next = {SLOTS * SLOT_W{1'b0}};
    found      = 0;
    for (lane = 0; lane < LANE_COUNT; lane = lane + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (tag_in[TAG_VALID] && tag_in[TAG_RES_LSB+lane] && found == slot) begin
          slots_next[slot*SLOT_W+:SLOT_W] = {1'b1, lane[LANE_W-1:0]};
        end
      end
      if (tag_in[TAG_VALID] && tag_in[TAG_RES_LSB+lane]) found = found + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Block histories
  // ---------------------------------------------------------------------------
  reg [     HISTORY*BLOCK_W-1:0] x_hist_reg;
  reg [     HISTORY*BLOCK_W-1:0] y_hist_reg;
  reg [       HISTORY*TAG_W-1:0] tag_hist_reg;
  reg [HISTORY*SLOTS*SLOT_W-1:0] slot_hist_reg;
  reg [         VALID_DEPTH-1:0] valid_hist_reg;

  always @(posedge clk) begin
    x_hist_reg <= {x_hist_reg[(HISTORY-1)*BLOCK_W-1:0], x_in};
    y_hist_reg <= {y_hist_reg[(HISTORY-1)*BLOCK_W-1:0], y_in};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_hist_reg   <= {HISTORY * TAG_W{1'b0}};
      slot_hist_reg  <= {HISTORY * SLOTS * SLOT_W{1'b0}};
      valid_hist_reg <= {VALID_DEPTH{1'b0}};
    end else begin
      tag_hist_reg   <= {tag_hist_reg[(HISTORY-1)*TAG_W-1:0], tag_in};
      slot_hist_reg  <= {slot_hist_reg[(HISTORY-1)*SLOTS*SLOT_W-1:0], slots_next};
      valid_hist_reg <= {valid_hist_reg[VALID_DEPTH-2:0], tag_in[TAG_VALID]};
    end
  end

  // Data is masked by the valid bit of its own history entry wherever it is
  // read, because data registers keep their contents through reset.
  function [BLOCK_W-1:0] entry_data;
    input [HISTORY*BLOCK_W-1:0] data;
    input [HISTORY*TAG_W-1:0] tags;
    input integer entry;
    begin
      entry_data = data[entry*BLOCK_W+:BLOCK_W] & {BLOCK_W{tags[entry*TAG_W+TAG_VALID]}};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pass 1, from block c + Q_AHEAD in entry 0
  // ---------------------------------------------------------------------------
  wire [P1_SPAN*X_W-1:0] p1_window;
  wire [SLOTS*X_W-1:0] rg;
  wire [SLOTS-1:0] rg_clip;
  wire [SLOTS*X_W-1:0] centre;

  // The window is taken one clock early from the entries below its own, with
  // rst_n in the valid bits, and registered in Pass 1 so that the lane select
  // and the filter sum get a clock each.
  localparam integer P1_ENTRIES = AT_P1A + Q_BACK + 1;

  wire [P1_ENTRIES-1:0] p1_valid;

  genvar valid_entry;
  generate
    for (valid_entry = 0; valid_entry < P1_ENTRIES; valid_entry = valid_entry + 1) begin : g_valid
      if (valid_entry == 0) begin : g_input
        assign p1_valid[valid_entry] = rst_n && tag_in[TAG_VALID];
      end else begin : g_history
        assign p1_valid[valid_entry] = rst_n && tag_hist_reg[(valid_entry-1)*TAG_W+TAG_VALID];
      end
    end
  endgenerate

  genvar sample;
  generate
    for (sample = 0; sample < P1_SPAN; sample = sample + 1) begin : g_p1_window
      localparam integer POSITION = P1_FIRST + sample;
      localparam integer ENTRY = AT_P1A + Q_BACK - POSITION / LANE_COUNT;
      localparam integer LANE = POSITION % LANE_COUNT;

      if (ENTRY == 0) begin : g_input
        assign p1_window[sample*X_W+:X_W] = x_in[LANE*X_W+:X_W] & {X_W{p1_valid[ENTRY]}};
      end else begin : g_history
        assign p1_window[sample*X_W+:X_W] =
            x_hist_reg[(ENTRY-1)*BLOCK_W+LANE*X_W+:X_W] & {X_W{p1_valid[ENTRY]}};
      end
    end
  endgenerate

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_pass1
      localparam integer LOW_LANE = slot_index * SPACING;
      localparam integer SPAN = 2 * LPF_HALF_LENGTH + LANE_COUNT - LOW_LANE;

      mk_gsi_pass1 #(
          .LANE_COUNT (LANE_COUNT),
          .LANE_W     (LANE_W),
          .LOW_LANE   (LOW_LANE),
          .HALF       (LPF_HALF_LENGTH),
          .TABLE_HALF (LPF_HALF),
          .TAP_W      (COEF_W),
          .SAMPLE_W   (X_W),
          .ROUND_SHIFT(COEF_FRAC),
          .TAPS       (LPF_Q),
          .SPAN       (SPAN)
      ) pass1_i (
          .clk      (clk),
          .s_window (p1_window[LOW_LANE*X_W+:SPAN*X_W]),
          .s_lane   (slot_hist_reg[((AT_P1A-1)*SLOTS+slot_index)*SLOT_W+:LANE_W]),
          .m_rg     (rg[slot_index*X_W+:X_W]),
          .m_rg_clip(rg_clip[slot_index]),
          .m_centre (centre[slot_index*X_W+:X_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // aGSI correction
  // ---------------------------------------------------------------------------
  wire [SLOTS*X_W-1:0] r_value;
  wire [    SLOTS-1:0] r_clip;

  mk_gsi_agsi #(
      .LANE_COUNT (LANE_COUNT),
      .LANE_W     (LANE_W),
      .SLOTS      (SLOTS),
      .SPACING    (SPACING),
      .BACK_BLOCKS(Q_BACK),
      .HALF       (LPF_HALF_LENGTH),
      .TABLE_HALF (LPF_HALF),
      .TAP_W      (COEF_W),
      .SAMPLE_W   (X_W),
      .FRAC       (COEF_FRAC),
      .TAPS       (LPF_Q)
  ) agsi_i (
      .clk      (clk),
      .s_slots  (slot_hist_reg[AT_P1B*SLOTS*SLOT_W+:(Q_BACK+1)*SLOTS*SLOT_W]),
      .s_form   (tag_hist_reg[AT_P1B*TAG_W+TAG_FORM]),
      .s_rg     (rg),
      .s_rg_clip(rg_clip),
      .s_centre (centre),
      .m_r      (r_value),
      .m_r_clip (r_clip)
  );

  // ---------------------------------------------------------------------------
  // Pass 1 results into block c
  // ---------------------------------------------------------------------------
  reg [   XR_DEPTH*BLOCK_W-1:0] xr_hist_reg;
  reg [XR_DEPTH*LANE_COUNT-1:0] xr_clip_hist_reg;
  reg [            BLOCK_W-1:0] xr_next;
  reg [         LANE_COUNT-1:0] xr_clip_next;
  reg [             SLOT_W-1:0] xr_slot;

  always @(*) begin : xr_build
    integer lane;
    integer slot;
    xr_next      = entry_data(x_hist_reg, tag_hist_reg, AT_XR);
    xr_clip_next = {LANE_COUNT{1'b0}};
    for (lane = 0; lane < LANE_COUNT; lane = lane + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        xr_slot = slot_hist_reg[(AT_XR*SLOTS+slot)*SLOT_W+:SLOT_W];
        if (xr_slot[LANE_W] && xr_slot[LANE_W-1:0] == lane[LANE_W-1:0]) begin
          xr_next[lane*X_W+:X_W] = r_value[slot*X_W+:X_W];
          xr_clip_next[lane]     = r_clip[slot];
        end
      end
    end
  end

  always @(posedge clk) begin
    xr_hist_reg      <= {xr_hist_reg[(XR_DEPTH-1)*BLOCK_W-1:0], xr_next};
    xr_clip_hist_reg <= {xr_clip_hist_reg[(XR_DEPTH-1)*LANE_COUNT-1:0], xr_clip_next};
  end

  // ---------------------------------------------------------------------------
  // Pass 2 on block b
  // ---------------------------------------------------------------------------
  localparam integer P2_BLOCKS = V_BACK + V_AHEAD + 1;

  wire [P2_BLOCKS*BLOCK_W-1:0] p2_window;
  wire [BLOCK_W-1:0] x_prime;
  wire [LANE_COUNT-1:0] x_prime_clip;
  wire p2_model = tag_hist_reg[(AT_P2A-1)*TAG_W+TAG_MODEL];
  wire p2_bank = tag_hist_reg[AT_P2A*TAG_W+TAG_BANK];

  genvar block;
  generate
    for (block = 0; block < P2_BLOCKS; block = block + 1) begin : g_p2_window
      localparam integer SOURCE = P2_BLOCKS - 1 - block;
      assign p2_window[block*BLOCK_W+:BLOCK_W] = xr_hist_reg[SOURCE*BLOCK_W+:BLOCK_W]
          & {BLOCK_W{tag_hist_reg[(XR_TAG+SOURCE)*TAG_W+TAG_VALID]}};
    end
  endgenerate

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANE_COUNT; lane_index = lane_index + 1) begin : g_pass2
      localparam integer FIRST = V_BACK * LANE_COUNT + lane_index - VDF_HALF_LENGTH;
      wire [2*VDF_HALF_LENGTH*X_W-1:0] window = {
        p2_window[(FIRST+VDF_HALF_LENGTH+1)*X_W+:VDF_HALF_LENGTH*X_W],
        p2_window[FIRST*X_W+:VDF_HALF_LENGTH*X_W]
      };

      mk_gsi_pass2 #(
          .HALF      (VDF_HALF_LENGTH),
          .TABLE_HALF(VDF_HALF),
          .TAP_W     (COEF_W),
          .SAMPLE_W  (X_W),
          .V_W       (V_W),
          .COEF_FRAC (COEF_FRAC),
          .HINV_W    (HINV_W),
          .HP1_W     (HP1_W),
          .HP2_W     (HP2_W),
          .HP3_W     (HP3_W),
          .HP_FRAC   (HP_FRAC),
          .Y_SHIFT   (Y_SHIFT),
          .TIMING_C1 (VDF_T_C1),
          .TIMING_C2 (VDF_T_C2),
          .TIMING_C3 (VDF_T_C3),
          .BAND_C1   (VDF_B_C1),
          .BAND_C2   (VDF_B_C2),
          .BAND_C3   (VDF_B_C3)
      ) pass2_i (
          .clk     (clk),
          .s_model (p2_model),
          .s_window(window),
          .s_bank  (p2_bank),
          .s_hinv_a(bank_a_hinv[lane_index*HINV_W+:HINV_W]),
          .s_hinv_b(bank_b_hinv[lane_index*HINV_W+:HINV_W]),
          .s_hp1_a (bank_a_hp1[lane_index*HP1_W+:HP1_W]),
          .s_hp1_b (bank_b_hp1[lane_index*HP1_W+:HP1_W]),
          .s_hp2_a (bank_a_hp2[lane_index*HP2_W+:HP2_W]),
          .s_hp2_b (bank_b_hp2[lane_index*HP2_W+:HP2_W]),
          .s_hp3_a (bank_a_hp3[lane_index*HP3_W+:HP3_W]),
          .s_hp3_b (bank_b_hp3[lane_index*HP3_W+:HP3_W]),
          .s_y     (y_hist_reg[AT_P2C*BLOCK_W+lane_index*X_W+:X_W]),
          .m_x     (x_prime[lane_index*X_W+:X_W]),
          .m_clip  (x_prime_clip[lane_index])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output select
  // ---------------------------------------------------------------------------
  wire [TAG_W-1:0] out_tag = tag_hist_reg[AT_OUT*TAG_W+:TAG_W];
  wire [TAG_ITER_W-1:0] out_iter = out_tag[TAG_ITER_LSB+:TAG_ITER_W];
  wire [TAG_ITER_W-1:0] out_count = (&out_iter) ? out_iter - 1'b1 : out_iter;
  wire out_valid = rst_n && out_tag[TAG_VALID];
  wire [TAG_ITER_W-1:0] stage_count = STAGE[TAG_ITER_W-1:0];
  wire out_active = out_valid && (out_count >= stage_count);
  wire window_invalid = !(&valid_hist_reg[AT_OUT+WINV_BACK:AT_OUT-WINV_AHEAD]);
  wire [BLOCK_W-1:0] out_x = entry_data(x_hist_reg, tag_hist_reg, AT_OUT);
  wire [BLOCK_W-1:0] out_r = xr_hist_reg[(XR_DEPTH-1)*BLOCK_W+:BLOCK_W];
  wire [LANE_COUNT-1:0] out_r_clip = xr_clip_hist_reg[(XR_DEPTH-1)*LANE_COUNT+:LANE_COUNT];

  reg [BLOCK_W-1:0] x_out_next;
  reg [LANE_COUNT-1:0] clip_next;
  reg [TAG_W-1:0] tag_out_next;
  reg reserved;
  reg [SLOT_W-1:0] out_slot;

  always @(*) begin : output_select
    integer lane;
    integer slot;
    x_out_next = out_x;
    clip_next  = {LANE_COUNT{1'b0}};
    for (lane = 0; lane < LANE_COUNT; lane = lane + 1) begin
      reserved = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        out_slot = slot_hist_reg[(AT_OUT*SLOTS+slot)*SLOT_W+:SLOT_W];
        if (out_slot[LANE_W] && out_slot[LANE_W-1:0] == lane[LANE_W-1:0]) reserved = 1'b1;
      end
      if (out_active) begin
        x_out_next[lane*X_W+:X_W] = reserved ? out_r[lane*X_W+:X_W] : x_prime[lane*X_W+:X_W];
        clip_next[lane]           = reserved ? out_r_clip[lane] : x_prime_clip[lane];
      end
    end
    if (!out_valid) x_out_next = {BLOCK_W{1'b0}};

    tag_out_next = out_tag;
    tag_out_next[TAG_CLIP_LSB+:LANE_COUNT] = out_tag[TAG_CLIP_LSB+:LANE_COUNT] | clip_next;
    tag_out_next[TAG_WINV] = out_tag[TAG_WINV] | (out_active && window_invalid);
  end

  always @(posedge clk) begin
    m_x_data <= x_out_next;
    m_y_data <= out_valid ? y_hist_reg[AT_OUT*BLOCK_W+:BLOCK_W] : {BLOCK_W{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) m_x_tag <= {TAG_W{1'b0}};
    else m_x_tag <= tag_out_next;
  end

endmodule
