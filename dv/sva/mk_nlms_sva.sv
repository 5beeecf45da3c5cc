// =============================================================================
// mk_nlms_sva.sv : estimator state range and in-flight checks
// =============================================================================

module mk_nlms_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] busy_reg,
    input logic [  2:0] slot_start,
    input logic [  2:0] slot_retire,
    input logic [  2:0] slot_write,
    input logic [  2:0] slot_test,
    input logic [  2:0] gd_outlier,
    input logic         est_load,
    input logic [ 11:0] read_lane,
    input logic [ 11:0] write_lane,
    input logic [383:0] est_alpha,
    input logic [383:0] est_beta,
    input logic [383:0] est_phi
);

  `include "mk_defs.vh"

  // ---------------------------------------------------------------------------
  // Updates in flight per sub-ADC
  // ---------------------------------------------------------------------------
  int inflight[LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (inflight[k]) inflight[k] <= 0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        int delta;
        delta = 0;
        for (int s = 0; s < MAX_RESERVED; s++) begin
          if (slot_start[s] && read_lane[s*4+:4] == k) delta++;
          if (slot_retire[s] && write_lane[s*4+:4] == k) delta--;
        end
        inflight[k] <= inflight[k] + delta;
      end
    end
  end

  generate
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      a_one_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n) inflight[k] <= 1 && inflight[k] >= 0);

      a_busy_matches :
      assert property (@(posedge clk) disable iff (!rst_n) busy_reg[k] == (inflight[k] == 1));

      a_alpha_range :
      assert property (@(posedge clk) disable iff (!rst_n) $signed(
          est_alpha[k*PAR_W+:PAR_W]
      ) <= ALPHA_LIMIT && $signed(
          est_alpha[k*PAR_W+:PAR_W]
      ) >= -ALPHA_LIMIT);

      a_beta_range :
      assert property (@(posedge clk) disable iff (!rst_n) $signed(
          est_beta[k*PAR_W+:PAR_W]
      ) <= BETA_LIMIT && $signed(
          est_beta[k*PAR_W+:PAR_W]
      ) >= -BETA_LIMIT);

      a_phi_range :
      assert property (@(posedge clk) disable iff (!rst_n) $signed(
          est_phi[k*PAR_W+:PAR_W]
      ) <= PHI_LIMIT && $signed(
          est_phi[k*PAR_W+:PAR_W]
      ) >= -PHI_LIMIT);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Loads and write-backs
  // ---------------------------------------------------------------------------
  // A write-back belongs to a slot whose T0 is 15 cycles back, and a load in
  // T0-13 to T0+15 cancels it, so none lands within 28 cycles of a load.
  localparam int CANCEL_SPAN = 28;

  int since_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_load <= CANCEL_SPAN + 1;
    end else if (est_load) begin
      since_load <= 0;
    end else if (since_load <= CANCEL_SPAN) begin
      since_load <= since_load + 1;
    end
  end

  a_no_stale_write :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write != '0 |-> !est_load &&
      since_load >= CANCEL_SPAN)
  else $error("write-back %0d cycles after a load", since_load);

  // ---------------------------------------------------------------------------
  // Slots of one cycle
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < MAX_RESERVED; s++) begin : g_slot
    for (genvar t = s + 1; t < MAX_RESERVED; t++) begin : g_other
      a_distinct_start :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot_start[s] && slot_start[t] && read_lane[s*4+:4] == read_lane[t*4+:4]));
    end

    a_write_retires :
    assert property (@(posedge clk) disable iff (!rst_n) slot_write[s] |-> slot_retire[s]);

    // A rejected outlier writes nothing, and every write-back was tested.
    a_outlier_no_write :
    assert property (@(posedge clk) disable iff (!rst_n) gd_outlier[s] |-> !slot_write[s]);

    a_write_tested :
    assert property (@(posedge clk) disable iff (!rst_n) slot_write[s] |-> $past(slot_test[s]));
  end

endmodule

bind mk_nlms mk_nlms_sva u_mk_nlms_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy_reg   (busy_reg),
    .slot_start (slot_start),
    .slot_retire(slot_retire),
    .slot_write (slot_write),
    .slot_test  (slot_test),
    .gd_outlier (gd_outlier),
    .est_load   (est_load),
    .read_lane  (read_lane),
    .write_lane (write_lane),
    .est_alpha  (est_alpha),
    .est_beta   (est_beta),
    .est_phi    (est_phi)
);
