// =============================================================================
// mk_pbank_div.v : pipelined restoring divider for bank commits
// =============================================================================

module mk_pbank_div (
    clk,
    rst_n,
    s_valid,
    s_num,
    s_den,
    s_side,
    m_valid,
    m_quo,
    m_side
);

  parameter integer NUM_W = 23;
  parameter integer QUO_W = 20;
  parameter integer SIDE_W = 8;

  localparam integer REM_W = NUM_W + 1;

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  input wire [NUM_W-1:0] s_num;
  input wire [NUM_W-1:0] s_den;
  input wire [SIDE_W-1:0] s_side;
  output wire m_valid;
  output wire [QUO_W-1:0] m_quo;
  output wire [SIDE_W-1:0] m_side;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // Stage i holds the remainder after quotient bit QUO_W-1-i. The numerator
  // must stay below twice the denominator, so the first stage yields the
  // integer bit and every later stage one fraction bit.
  reg              valid_reg[0:QUO_W-1];
  reg [ NUM_W-1:0] rem_reg  [0:QUO_W-1];
  reg [ NUM_W-1:0] den_reg  [0:QUO_W-1];
  reg [ QUO_W-1:0] quo_reg  [0:QUO_W-1];
  reg [SIDE_W-1:0] side_reg [0:QUO_W-1];

  genvar stage;
  generate
    for (stage = 0; stage < QUO_W; stage = stage + 1) begin : g_stage
      wire [REM_W-1:0] trial;
      wire [REM_W-1:0] den;
      // verilator lint_off UNUSEDSIGNAL
      wire [REM_W-1:0] diff;
      // verilator lint_on UNUSEDSIGNAL
      wire             take;
      wire [QUO_W-1:0] quo_in;

      if (stage == 0) begin : g_first
        assign trial  = {1'b0, s_num};
        assign den    = {1'b0, s_den};
        assign quo_in = {QUO_W{1'b0}};
      end else begin : g_next
        assign trial  = {rem_reg[stage-1], 1'b0};
        assign den    = {1'b0, den_reg[stage-1]};
        assign quo_in = quo_reg[stage-1];
      end

      assign diff = trial - den;
      assign take = (trial >= den);

      // Control
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[stage] <= 1'b0;
        end else if (stage == 0) begin
          valid_reg[stage] <= s_valid;
        end else begin
          valid_reg[stage] <= valid_reg[stage-1];
        end
      end

      // Data
      always @(posedge clk) begin
        rem_reg[stage] <= take ? diff[NUM_W-1:0] : trial[NUM_W-1:0];
        den_reg[stage] <= den[NUM_W-1:0];
        quo_reg[stage] <= quo_in | ({{(QUO_W - 1) {1'b0}}, take} << (QUO_W - 1 - stage));
        if (stage == 0) begin
          side_reg[stage] <= s_side;
        end else begin
          side_reg[stage] <= side_reg[stage-1];
        end
      end
    end
  endgenerate

  assign m_valid = valid_reg[QUO_W-1];
  assign m_quo   = quo_reg[QUO_W-1];
  assign m_side  = side_reg[QUO_W-1];

endmodule
