// =============================================================================
// mk_cos_lookup.v : registered cosine and sine table lookup
// =============================================================================

module mk_cos_lookup (
    clk,
    table_index,
    cos_value,
    sin_value
);

  `include "mk_defs.vh"
  `include "mk_cos_table.vh"

  localparam integer QUARTER_W = COS_IDX_W - 2;
  localparam [COS_IDX_W-1:0] QUARTER_TURN = 1 << QUARTER_W;

  input wire clk;
  input wire [COS_IDX_W-1:0] table_index;
  output signed [COS_W-1:0] cos_value;
  output signed [COS_W-1:0] sin_value;

  reg signed [COS_W-1:0] cos_reg;
  reg signed [COS_W-1:0] sin_reg;

  // ---------------------------------------------------------------------------
  // cos_t of a full-turn index from the quarter table
  // ---------------------------------------------------------------------------
  function automatic signed [COS_W-1:0] cos_full;
    input [COS_IDX_W-1:0] turn_index;
    reg [QUARTER_W:0] remainder;
    reg [QUARTER_W:0] argument;
    reg [  COS_W-1:0] magnitude;
    begin
      remainder = {1'b0, turn_index[QUARTER_W-1:0]};
      argument  = turn_index[QUARTER_W] ? (QUARTER_TURN[QUARTER_W:0] - remainder) : remainder;
      magnitude = cos_quarter(argument);
      if (turn_index[COS_IDX_W-1] ^ turn_index[COS_IDX_W-2]) begin
        cos_full = -$signed(magnitude);
      end else begin
        cos_full = $signed(magnitude);
      end
    end
  endfunction

  wire [COS_IDX_W-1:0] sin_index = table_index - QUARTER_TURN;

  always @(posedge clk) begin
    cos_reg <= cos_full(table_index);
    sin_reg <= cos_full(sin_index);
  end

  assign cos_value = cos_reg;
  assign sin_value = sin_reg;

endmodule
