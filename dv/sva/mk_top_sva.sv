// =============================================================================
// mk_top_sva.sv : busy skips at a steady Msigma of 7
// =============================================================================

module mk_top_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] cfg_msigma,
    input logic [1:0] inc_busy_skip
);

  `include "mk_defs.vh"

  // The window runs from the register to the inject timeline, over the seven
  // blocks in which every sub-ADC gets an instant of the new sequence, and on
  // through the longest lead, mk_ingest and the ten cycles to the busy count.
  localparam int MSIGMA_STEADY = 7;
  localparam int LEAD_MAX = 63;
  localparam int SKIP_COUNTED = 10;
  localparam int STEADY_CYCLES = 1 + MSIGMA_STEADY + LEAD_MAX + LAT_INGEST + SKIP_COUNTED;

  int held;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_msigma != 6'(MSIGMA_STEADY)) begin
      held <= 0;
    end else if (held < STEADY_CYCLES) begin
      held <= held + 1;
    end
  end

  a_no_skip_at_msigma_7 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_msigma == 6'(MSIGMA_STEADY) && held >= STEADY_CYCLES |-> inc_busy_skip == 2'd0)
  else $error("%0d reserved samples skipped as busy at a steady Msigma of 7", inc_busy_skip);

endmodule

bind mk_top mk_top_sva u_mk_top_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_msigma   (cfg_msigma),
    .inc_busy_skip(inc_busy_skip)
);
