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
    input logic [  2:0] fe_slot_use,
    input logic [ 11:0] fe_slot_lane,
    input logic [  1:0] inc_busy_skip,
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

  // ---------------------------------------------------------------------------
  // Busy skips
  // ---------------------------------------------------------------------------
  // A used slot is tested four cycles after fe_slot_use, and an update keeps
  // its sub-ADC busy for the six cycles after its own test. A skip therefore
  // needs an update of the same sub-ADC started fewer than seven cycles before.
  localparam int USE_TO_TEST = 4;
  localparam int BUSY_SPAN = 6;

  logic [MAX_RESERVED-1:0] use_pipe[USE_TO_TEST];
  logic [MAX_RESERVED*LANE_IDX_W-1:0] lane_pipe[USE_TO_TEST];
  logic [LANES-1:0] started_pipe[BUSY_SPAN];

  logic [MAX_RESERVED-1:0] tested;
  logic [MAX_RESERVED-1:0] skipped;
  logic [MAX_RESERVED-1:0] lane_busy;
  logic [LANES-1:0] started_now;
  logic [LANES-1:0] started_recently;
  logic [1:0] skip_count_reg;

  always_comb begin
    started_now = '0;
    started_recently = '0;
    for (int s = 0; s < MAX_RESERVED; s++) begin
      if (slot_start[s]) started_now[read_lane[s*4+:4]] = 1'b1;
    end
    for (int age = 0; age < BUSY_SPAN; age++) started_recently |= started_pipe[age];
    for (int s = 0; s < MAX_RESERVED; s++) begin
      tested[s]    = use_pipe[USE_TO_TEST-1][s];
      skipped[s]   = tested[s] && !slot_start[s];
      lane_busy[s] = started_recently[lane_pipe[USE_TO_TEST-1][s*4+:4]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (use_pipe[stage]) use_pipe[stage] <= '0;
      foreach (started_pipe[age]) started_pipe[age] <= '0;
      skip_count_reg <= 2'd0;
    end else begin
      use_pipe[0]     <= fe_slot_use;
      started_pipe[0] <= started_now;
      for (int stage = 1; stage < USE_TO_TEST; stage++) use_pipe[stage] <= use_pipe[stage-1];
      for (int age = 1; age < BUSY_SPAN; age++) started_pipe[age] <= started_pipe[age-1];
      skip_count_reg <= 2'(skipped[0]) + 2'(skipped[1]) + 2'(skipped[2]);
    end
  end

  always_ff @(posedge clk) begin
    lane_pipe[0] <= fe_slot_lane;
    for (int stage = 1; stage < USE_TO_TEST; stage++) lane_pipe[stage] <= lane_pipe[stage-1];
  end

  for (genvar s = 0; s < MAX_RESERVED; s++) begin : g_busy_test
    a_start_used :
    assert property (@(posedge clk) disable iff (!rst_n) slot_start[s] |-> tested[s] &&
        read_lane[s*4+:4] == lane_pipe[USE_TO_TEST-1][s*4+:4])
    else $error("slot %0d started an update it was not given", s);

    a_skip_only_busy :
    assert property (@(posedge clk) disable iff (!rst_n) skipped[s] |-> lane_busy[s])
    else
      $error(
          "slot %0d of sub-ADC %0d skipped as busy with no update started in the last %0d cycles",
          s,
          lane_pipe[USE_TO_TEST-1][s*4+:4],
          BUSY_SPAN
      );

    a_start_only_free :
    assert property (@(posedge clk) disable iff (!rst_n) tested[s] && lane_busy[s] |-> !slot_start[s])
    else $error("slot %0d started while its sub-ADC was busy", s);
  end

  a_skips_counted :
  assert property (@(posedge clk) disable iff (!rst_n) inc_busy_skip == skip_count_reg)
  else $error("inc_busy_skip %0d for %0d skipped slots", inc_busy_skip, skip_count_reg);

endmodule

bind mk_nlms mk_nlms_sva u_mk_nlms_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy_reg     (busy_reg),
    .slot_start   (slot_start),
    .slot_retire  (slot_retire),
    .slot_write   (slot_write),
    .slot_test    (slot_test),
    .gd_outlier   (gd_outlier),
    .est_load     (est_load),
    .read_lane    (read_lane),
    .write_lane   (write_lane),
    .fe_slot_use  (fe_slot_use),
    .fe_slot_lane (fe_slot_lane),
    .inc_busy_skip(inc_busy_skip),
    .est_alpha    (est_alpha),
    .est_beta     (est_beta),
    .est_phi      (est_phi)
);
