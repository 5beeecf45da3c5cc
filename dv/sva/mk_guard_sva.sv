// =============================================================================
// mk_guard_sva.sv : slot qualification and event checks
// =============================================================================

module mk_guard_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] res_slot_valid,
    input logic [2:0] res_slot_ovr,
    input logic [2:0] res_slot_ovr_prev,
    input logic       res_blk_valid,
    input logic [2:0] gd_slot_accept,
    input logic [1:0] inc_rej_ovr,
    input logic [1:0] inc_rej_invalid,
    input logic [3:0] guard_evt
);

  for (genvar s = 0; s < 3; s++) begin : g_slot
    // An accepted slot was valid, in a valid block and free of its own flags.
    a_accept_clean :
    assert property (@(posedge clk) disable iff (!rst_n) gd_slot_accept[s] |-> $past(
        res_slot_valid[s] && res_blk_valid && !res_slot_ovr[s] && !res_slot_ovr_prev[s]
    ));

    // A flagged slot is never accepted.
    a_flag_rejects :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_slot_valid[s] && (res_slot_ovr[s] || res_slot_ovr_prev[s] || !res_blk_valid)
        |=> !gd_slot_accept[s]);
  end

  // Every valid slot is either accepted or counted once.
  a_slots_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> 32'(inc_rej_ovr) + 32'(inc_rej_invalid) + 32'($countones(
      gd_slot_accept
  )) == 32'($countones(
      $past(res_slot_valid)
  )));

  a_events_unbuilt_low :
  assert property (@(posedge clk) disable iff (!rst_n) guard_evt[3:1] == 3'b000);

endmodule

bind mk_guard mk_guard_sva u_mk_guard_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .res_slot_valid   (res_slot_valid),
    .res_slot_ovr     (res_slot_ovr),
    .res_slot_ovr_prev(res_slot_ovr_prev),
    .res_blk_valid    (res_blk_valid),
    .gd_slot_accept   (gd_slot_accept),
    .inc_rej_ovr      (inc_rej_ovr),
    .inc_rej_invalid  (inc_rej_invalid),
    .guard_evt        (guard_evt)
);
