// =============================================================================
// mk_gsi_stage_sva.sv : latency, tag and pass-through checks
// =============================================================================

module mk_gsi_stage_sva #(
    parameter int STAGE      = 1,
    parameter int LANE_COUNT = 16,
    parameter int SAMPLE_W   = 18
) (
    clk,
    rst_n,
    s_x_data,
    s_y_data,
    s_x_tag,
    m_x_data,
    m_y_data,
    m_x_tag
);

  `include "mk_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [LANE_COUNT*SAMPLE_W-1:0] s_x_data;
  input logic [LANE_COUNT*SAMPLE_W-1:0] s_y_data;
  input logic [TAG_W-1:0] s_x_tag;
  input logic [LANE_COUNT*SAMPLE_W-1:0] m_x_data;
  input logic [LANE_COUNT*SAMPLE_W-1:0] m_y_data;
  input logic [TAG_W-1:0] m_x_tag;

  localparam int SPACING = 7;
  localparam int SLOTS = (LANE_COUNT + SPACING - 1) / SPACING;

  // CLIP and WINV may only be set by the stage
  localparam logic [TAG_W-1:0] SET_ONLY =
      (TAG_W'((1 << LANE_COUNT) - 1) << TAG_CLIP_LSB) | (TAG_W'(1) << TAG_WINV);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Clocks since rst_n last was low, saturating
  logic [5:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else if (settled != '1) settled <= settled + 1'b1;
  end

  function automatic logic active(logic [TAG_W-1:0] tag);
    logic [TAG_ITER_W-1:0] count;
    count = tag[TAG_ITER_LSB+:TAG_ITER_W];
    if (count == 3'd7) count = 3'd6;
    return tag[TAG_VALID] && (int'(count) >= STAGE);
  endfunction

  function automatic logic well_spaced(logic [TAG_W-1:0] tag);
    int last;
    int count;
    last  = -SPACING;
    count = 0;
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      if (tag[TAG_RES_LSB+lane]) begin
        if (lane - last < SPACING) return 1'b0;
        last = lane;
        count++;
      end
    end
    return count <= SLOTS;
  endfunction

  // Inputs of LAT_STAGE clocks back
  localparam int BLOCK_W = LANE_COUNT * SAMPLE_W;

  logic [LAT_STAGE-1:0][  TAG_W-1:0] tag_hist;
  logic [LAT_STAGE-1:0][BLOCK_W-1:0] x_hist;
  logic [LAT_STAGE-1:0][BLOCK_W-1:0] y_hist;

  always_ff @(posedge clk) begin
    tag_hist <= {tag_hist[LAT_STAGE-2:0], s_x_tag};
    x_hist   <= {x_hist[LAT_STAGE-2:0], s_x_data};
    y_hist   <= {y_hist[LAT_STAGE-2:0], s_y_data};
  end

  // rst_n is part of the condition so that the unknown count of the very first
  // clock never enables a check.
  wire               in_flight = rst_n && (settled >= 6'(LAT_STAGE));
  wire [  TAG_W-1:0] tag_then = tag_hist[LAT_STAGE-1];
  wire [BLOCK_W-1:0] x_then = x_hist[LAT_STAGE-1];
  wire [BLOCK_W-1:0] y_then = y_hist[LAT_STAGE-1];

  // ---------------------------------------------------------------------------
  // Latency and tag
  // ---------------------------------------------------------------------------
  tag_passes :
  assert property (@(posedge clk) in_flight |-> ((m_x_tag & ~SET_ONLY) == (tag_then & ~SET_ONLY)))
  else
    $error(
        "tag %h of the block 16 clocks back (%h) changed outside CLIP and WINV", m_x_tag, tag_then
    );

  tag_set_only :
  assert property (@(posedge clk) in_flight |-> ((m_x_tag & tag_then & SET_ONLY) == (tag_then & SET_ONLY)))
  else $error("CLIP or WINV bit cleared by the stage");

  tag_inactive_unchanged :
  assert property (@(posedge clk) in_flight && !active(tag_then) |-> (m_x_tag == tag_then))
  else $error("inactive block tag changed");

  tag_empty_after_reset :
  assert property (@(posedge clk) rst_n && !in_flight |-> (m_x_tag == '0))
  else $error("block from before reset left the stage");

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  invalid_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_x_tag[TAG_VALID] |-> (m_x_data == '0) && (m_y_data == '0))
  else $error("invalid block output is not zero");

  inactive_passes :
  assert property (@(posedge clk) in_flight && tag_then[TAG_VALID] && !active(
      tag_then
  ) |-> (m_x_data == x_then) && (m_y_data == y_then))
  else $error("inactive block data changed");

  y_passes :
  assert property (@(posedge clk) in_flight && tag_then[TAG_VALID] |-> (m_y_data == y_then))
  else $error("y of a valid block changed");

  // ---------------------------------------------------------------------------
  // Input rule the slot assignment depends on
  // ---------------------------------------------------------------------------
  reserved_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s_x_tag[TAG_VALID] |-> well_spaced(s_x_tag))
  else $error("reserved lanes closer than the smallest Msigma");

endmodule

bind mk_gsi_stage mk_gsi_stage_sva #(
    .STAGE     (STAGE),
    .LANE_COUNT(LANE_COUNT),
    .SAMPLE_W  (X_W)
) sva_i (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_x_data(s_x_data),
    .s_y_data(s_y_data),
    .s_x_tag (s_x_tag),
    .m_x_data(m_x_data),
    .m_y_data(m_y_data),
    .m_x_tag (m_x_tag)
);
