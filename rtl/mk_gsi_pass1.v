// =============================================================================
// mk_gsi_pass1.v : high-pass row at one reserved slot
// =============================================================================

module mk_gsi_pass1 #(
    parameter integer                              LANE_COUNT  = 16,
    parameter integer                              LANE_W      = 4,
    parameter integer                              LOW_LANE    = 0,
    parameter integer                              HALF        = 51,
    parameter integer                              TABLE_HALF  = 51,
    parameter integer                              TAP_W       = 24,
    parameter integer                              SAMPLE_W    = 18,
    parameter integer                              ROUND_SHIFT = 20,
    parameter         [(2*TABLE_HALF+1)*TAP_W-1:0] TAPS        = 0,
    // samples from X[n-HALF] with the slot on LOW_LANE up to X[n+HALF] with
    // the slot on the last lane
    parameter integer                              SPAN        = 2 * HALF + LANE_COUNT - LOW_LANE
) (
    input  wire                     clk,
    input  wire [SPAN*SAMPLE_W-1:0] s_window,
    input  wire [       LANE_W-1:0] s_lane,
    output wire [     SAMPLE_W-1:0] m_rg,
    output wire                     m_rg_clip,
    output reg  [     SAMPLE_W-1:0] m_centre
);

  localparam integer REACH = LANE_COUNT - 1 - LOW_LANE;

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

  localparam integer SHIFT_W = bit_length(REACH);

  // ---------------------------------------------------------------------------
  // Window select
  // ---------------------------------------------------------------------------
  reg [SPAN*SAMPLE_W-1:0] shifted;

  generate
    if (SHIFT_W > 0) begin : g_shift
      wire [LANE_W-1:0] offset = s_lane - LOW_LANE[LANE_W-1:0];
      integer stage;

      always @(*) begin
        shifted = s_window;
        for (stage = 0; stage < SHIFT_W; stage = stage + 1) begin
          if (offset[stage]) shifted = shifted >> ((1 << stage) * SAMPLE_W);
        end
      end
    end else begin : g_fixed
      always @(*) shifted = s_window;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Window register
  // ---------------------------------------------------------------------------
  reg [2*HALF*SAMPLE_W-1:0] taps_reg;
  reg [       SAMPLE_W-1:0] centre_reg;
  reg [       SAMPLE_W-1:0] centre_delay_reg;

  always @(posedge clk) begin
    taps_reg   <= {shifted[(HALF+1)*SAMPLE_W+:HALF*SAMPLE_W], shifted[0+:HALF*SAMPLE_W]};
    centre_reg <= shifted[HALF*SAMPLE_W+:SAMPLE_W];
  end

  // ---------------------------------------------------------------------------
  // Filter, two clocks
  // ---------------------------------------------------------------------------
  mk_gsi_tap_sum #(
      .HALF       (HALF),
      .TABLE_HALF (TABLE_HALF),
      .TAP_W      (TAP_W),
      .SAMPLE_W   (SAMPLE_W),
      .OUT_W      (SAMPLE_W),
      .ROUND_SHIFT(ROUND_SHIFT),
      .TAPS_0     (TAPS),
      .TAPS_1     (TAPS)
  ) filter_i (
      .clk      (clk),
      .s_samples(taps_reg),
      .s_table  (1'b0),
      .m_value  (m_rg),
      .m_clip   (m_rg_clip)
  );

  always @(posedge clk) begin
    centre_delay_reg <= centre_reg;
    m_centre         <= centre_delay_reg;
  end

endmodule
