// =============================================================================
// mk_farrow_est_sva.sv : pass sharing and slot use checks
// =============================================================================

module mk_farrow_est_sva (
    input logic               clk,
    input logic               rst_n,
    input logic               run_b_reg,
    input logic               run_d_reg,
    input logic               g_write,
    input logic signed [17:0] pass_cos_d_reg,
    input logic signed [17:0] pass_sin_d_reg,
    input logic        [ 2:0] gd_slot_accept,
    input logic               auto_1_reg,
    input logic               held_1_reg,
    input logic        [ 2:0] use_2_reg,
    input logic        [ 2:0] fe_slot_use,
    input logic               fe_busy,
    input logic               pass_started_reg,
    input logic        [ 8:0] pass_age_reg,
    input logic               run_a_reg
);

  localparam integer HOLD_END = 272;

  // The pass borrows slot 0's table and multipliers only from held slots.
  a_table_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_b_reg |-> !(gd_slot_accept[0] && auto_1_reg && !held_1_reg));

  a_multiplier_free :
  assert property (@(posedge clk) disable iff (!rst_n) run_d_reg |-> !use_2_reg[0]);

  // Every response is written while its slots are still held.
  a_write_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) g_write |-> pass_age_reg < HOLD_END);

  // The corrected pair stays within the table amplitude.
  a_corrected_range :
  assert property (@(posedge clk) disable iff (!rst_n) run_d_reg |->
      pass_cos_d_reg != -18'sd131072 && pass_sin_d_reg != -18'sd131072);

  // Control state after a reset, also one during a pass
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> !pass_started_reg && pass_age_reg == HOLD_END &&
      !run_a_reg)
  else $error("pass state not at its reset value after a reset");

  // A slot taken while a pass held it never reaches mk_nlms.
  a_held_unused :
  assert property (@(posedge clk) disable iff (!rst_n) fe_busy |-> ##5 (fe_slot_use == 3'b000));

endmodule

bind mk_farrow_est mk_farrow_est_sva u_mk_farrow_est_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .run_b_reg       (run_b_reg),
    .run_d_reg       (run_d_reg),
    .g_write         (g_write),
    .pass_cos_d_reg  (pass_cos_d_reg),
    .pass_sin_d_reg  (pass_sin_d_reg),
    .gd_slot_accept  (gd_slot_accept),
    .auto_1_reg      (auto_1_reg),
    .held_1_reg      (held_1_reg),
    .use_2_reg       (use_2_reg),
    .fe_slot_use     (fe_slot_use),
    .fe_busy         (fe_busy),
    .pass_started_reg(pass_started_reg),
    .pass_age_reg    (pass_age_reg),
    .run_a_reg       (run_a_reg)
);
