// =============================================================================
// mk_nlms_sva_extra.sv : update ownership and cancel assertions
// =============================================================================

module mk_nlms_sva_extra (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] fe_slot_use,
    input logic [ 11:0] fe_slot_lane,
    input logic         est_load,
    input logic [  2:0] gd_outlier,
    input logic [383:0] est_alpha,
    input logic [383:0] est_beta,
    input logic [383:0] est_phi,
    input logic [  1:0] inc_busy_skip,
    input logic [  1:0] inc_update,
    input logic [ 15:0] busy_reg,
    input logic [  2:0] slot_start,
    input logic [  2:0] slot_write
);

  localparam int SLOTS = 3;
  localparam int LANES = 16;
  localparam int PAR_W = 24;
  localparam int TEST_STAGE = 4;  // T0+9, counted from T0+5
  localparam int WRITE_STAGE = 10;  // T0+15
  localparam int LOAD_BEFORE = 18;  // loads in T0-13 to T0+4

  // ---------------------------------------------------------------------------
  // Slot model of the estimator specification, sections 5.2 and 5.3
  // ---------------------------------------------------------------------------
  logic [LOAD_BEFORE-1:0] load_history_reg;
  logic [WRITE_STAGE:1] use_reg[SLOTS];
  logic [WRITE_STAGE:1] started_reg[SLOTS];
  logic [WRITE_STAGE:1] cancel_reg[SLOTS];
  logic [3:0] lane_reg[SLOTS][WRITE_STAGE+1];

  logic [LANES-1:0] busy;
  logic [SLOTS-1:0] start;
  logic [SLOTS-1:0] skip;
  logic [SLOTS-1:0] write;
  logic [LANES-1:0] sanctioned;

  always_comb begin
    busy = '0;
    sanctioned = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int stage = TEST_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
        if (started_reg[slot][stage]) busy[lane_reg[slot][stage]] = 1'b1;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      start[slot] = use_reg[slot][TEST_STAGE] && !busy[lane_reg[slot][TEST_STAGE]];
      skip[slot] = use_reg[slot][TEST_STAGE] && busy[lane_reg[slot][TEST_STAGE]];
      write[slot] = started_reg[slot][WRITE_STAGE] && !cancel_reg[slot][WRITE_STAGE] && !est_load &&
          !gd_outlier[slot];
      if (write[slot]) sanctioned[lane_reg[slot][WRITE_STAGE]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_history_reg <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        use_reg[slot]     <= '0;
        started_reg[slot] <= '0;
      end
    end else begin
      load_history_reg <= {load_history_reg[LOAD_BEFORE-2:0], est_load};
      for (int slot = 0; slot < SLOTS; slot++) begin
        use_reg[slot]                   <= {use_reg[slot][WRITE_STAGE-1:1], fe_slot_use[slot]};
        started_reg[slot]               <= {started_reg[slot][WRITE_STAGE-1:1], 1'b0};
        started_reg[slot][TEST_STAGE+1] <= start[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      lane_reg[slot][1]   <= fe_slot_lane[slot*4+:4];
      cancel_reg[slot][1] <= load_history_reg != '0 || est_load;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        lane_reg[slot][stage]   <= lane_reg[slot][stage-1];
        cancel_reg[slot][stage] <= cancel_reg[slot][stage-1] || est_load;
      end
    end
  end

  function automatic logic [1:0] count3(input logic [SLOTS-1:0] bits);
    return 2'(bits[0]) + 2'(bits[1]) + 2'(bits[2]);
  endfunction

  // State of a sub-ADC unchanged unless a load or a sanctioned write-back
  function automatic logic state_kept(
      input logic [LANES-1:0] allowed, input logic [383:0] alpha_before,
      input logic [383:0] beta_before, input logic [383:0] phi_before);
    logic ok;
    ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!allowed[lane] && (est_alpha[lane*PAR_W+:PAR_W] != alpha_before[lane*PAR_W+:PAR_W] ||
                             est_beta[lane*PAR_W+:PAR_W] != beta_before[lane*PAR_W+:PAR_W] ||
                             est_phi[lane*PAR_W+:PAR_W] != phi_before[lane*PAR_W+:PAR_W])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic             past_run_reg;
  logic             past_load_reg;
  logic [LANES-1:0] past_sanctioned_reg;
  logic [    383:0] past_alpha_reg;
  logic [    383:0] past_beta_reg;
  logic [    383:0] past_phi_reg;
  logic [      1:0] skip_count_reg;
  logic [      1:0] write_count_reg;

  always_ff @(posedge clk) begin
    past_run_reg        <= rst_n;
    past_load_reg       <= est_load;
    past_sanctioned_reg <= sanctioned;
    past_alpha_reg      <= est_alpha;
    past_beta_reg       <= est_beta;
    past_phi_reg        <= est_phi;
    skip_count_reg      <= rst_n ? count3(skip) : 2'd0;
    write_count_reg     <= rst_n ? count3(write) : 2'd0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_model :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start == start)
  else $error("busy test start %b, expected %b", slot_start, start);

  a_write_model :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write == write)
  else $error("write-back %b, expected %b (cancelled or lost update)", slot_write, write);

  a_busy_model :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg == busy)
  else $error("busy vector %h, expected %h", busy_reg, busy);

  a_skip_count :
  assert property (@(posedge clk) disable iff (!rst_n) inc_busy_skip == skip_count_reg)
  else $error("inc_busy_skip does not count the skipped slots");

  a_update_count :
  assert property (@(posedge clk) disable iff (!rst_n) inc_update == write_count_reg)
  else $error("inc_update does not count the written updates");

  a_state_write :
  assert property (@(posedge clk) disable iff (!rst_n) past_run_reg && !past_load_reg |->
      state_kept(
      past_sanctioned_reg, past_alpha_reg, past_beta_reg, past_phi_reg
  ))
  else $error("estimator state changed without a sanctioned write-back");

endmodule

bind mk_nlms mk_nlms_sva_extra u_mk_nlms_sva_extra (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_slot_use  (fe_slot_use),
    .fe_slot_lane (fe_slot_lane),
    .est_load     (est_load),
    .gd_outlier   (gd_outlier),
    .est_alpha    (est_alpha),
    .est_beta     (est_beta),
    .est_phi      (est_phi),
    .inc_busy_skip(inc_busy_skip),
    .inc_update   (inc_update),
    .busy_reg     (busy_reg),
    .slot_start   (slot_start),
    .slot_write   (slot_write)
);
