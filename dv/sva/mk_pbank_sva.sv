// =============================================================================
// mk_pbank_sva.sv : bank holdoff and commit sequencing checks
// =============================================================================

module mk_pbank_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       busy_reg,
    input logic       pending_reg,
    input logic       flip,
    input logic       active_reg,
    input logic       target_reg,
    input logic       write_valid,
    input logic [7:0] holdoff_reg,
    input logic       mean_reg,
    input logic       issue_reg,
    input logic [4:0] issue_item_reg,
    input logic       inc_commit_reg,
    input logic       gd_rollback,
    input logic       est_load
);

  localparam integer HOLDOFF = 128;

  // Clocks since the last flip, saturating
  integer since_flip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_flip <= HOLDOFF;
    end else if (flip) begin
      since_flip <= 0;
    end else if (since_flip < HOLDOFF) begin
      since_flip <= since_flip + 1;
    end
  end

  // Inactive bank untouched within the holdoff
  a_raw_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> since_flip >= HOLDOFF)
  else $error("raw snapshot written %0d clocks after a flip", since_flip);

  a_derived_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> since_flip >= HOLDOFF)
  else $error("derived term written %0d clocks after a flip", since_flip);

  // Never the active bank
  a_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> target_reg != active_reg);

  // One commit at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_reg && holdoff_reg == 0);

  a_flip_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> busy_reg);

  a_writes_busy :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> busy_reg);

  // A start always follows a pending request
  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pending_reg);

  // Control state after a reset, also one that cuts a commit short
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> !pending_reg && !busy_reg && holdoff_reg == 0 &&
      !active_reg && !target_reg && !mean_reg && !issue_reg && issue_item_reg == 0 &&
      !inc_commit_reg)
  else $error("control state not at its reset value after a reset");

  // A rollback load goes first, and a commit never starts with it
  a_rollback_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) gd_rollback |-> !start && est_load);

  a_rollback_requests :
  assert property (@(posedge clk) disable iff (!rst_n) gd_rollback |=> pending_reg);

  // A commit flips within its schedule
  a_flip_bound :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy_reg [* 60] ##1 !busy_reg);

endmodule

bind mk_pbank mk_pbank_sva u_mk_pbank_sva (.*);
