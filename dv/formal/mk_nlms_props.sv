// =============================================================================
// mk_nlms_props.sv : formal properties of the estimator update loop
// =============================================================================

module mk_nlms_props (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] fe_read_lane,
    input logic [  2:0] fe_slot_use,
    input logic [ 11:0] fe_slot_lane,
    input logic [ 35:0] fe_slot_code,
    input logic [275:0] fe_slot_u,
    input logic [ 17:0] fe_mu,
    input logic [ 23:0] fe_zeta,
    input logic         fe_lms,
    input logic         fe_busy,
    input logic         est_load,
    input logic [383:0] est_load_alpha,
    input logic [383:0] est_load_beta,
    input logic [383:0] est_load_phi,
    input logic [  2:0] gd_outlier
);

  `include "mk_defs.vh"

  // Stages count from the cycle T0+5 in which a slot enters mk_nlms.
  localparam int TEST_STAGE = 4;  // T0+9, loop read and busy test
  localparam int WRITE_STAGE = 10;  // T0+15, write-back
  localparam int LOAD_BEFORE = 18;  // loads in T0-13 to T0+4 cancel as well
  localparam int STATE_W = LANES * PAR_W;

  logic [STATE_W-1:0] est_alpha;
  logic [STATE_W-1:0] est_beta;
  logic [STATE_W-1:0] est_phi;
  logic [        1:0] inc_busy_skip;
  logic [        1:0] inc_clamp;
  logic [        1:0] inc_update;
  logic               est_busy;
  logic [        2:0] nl_test;
  logic [       11:0] nl_test_lane;
  logic [       71:0] nl_test_error;

  mk_nlms u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_read_lane  (fe_read_lane),
      .fe_slot_use   (fe_slot_use),
      .fe_slot_lane  (fe_slot_lane),
      .fe_slot_code  (fe_slot_code),
      .fe_slot_u     (fe_slot_u),
      .fe_mu         (fe_mu),
      .fe_zeta       (fe_zeta),
      .fe_lms        (fe_lms),
      .fe_busy       (fe_busy),
      .est_load      (est_load),
      .est_load_alpha(est_load_alpha),
      .est_load_beta (est_load_beta),
      .est_load_phi  (est_load_phi),
      .gd_outlier    (gd_outlier),
      .nl_test       (nl_test),
      .nl_test_lane  (nl_test_lane),
      .nl_test_error (nl_test_error),
      .est_alpha     (est_alpha),
      .est_beta      (est_beta),
      .est_phi       (est_phi),
      .inc_busy_skip (inc_busy_skip),
      .inc_clamp     (inc_clamp),
      .inc_update    (inc_update),
      .est_busy      (est_busy)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The used slots of one block belong to different sub-ADCs.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
    for (int first = 0; first < MAX_RESERVED; first++) begin
      for (int other = first + 1; other < MAX_RESERVED; other++) begin
        if (fe_slot_use[first] && fe_slot_use[other]) begin
          assume (fe_slot_lane[first*LANE_IDX_W+:LANE_IDX_W] !=
                  fe_slot_lane[other*LANE_IDX_W+:LANE_IDX_W]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot model of the estimator specification, sections 5.2 and 5.3
  // ---------------------------------------------------------------------------
  logic [LOAD_BEFORE-1:0] load_history_reg;
  logic use_reg[MAX_RESERVED][1:WRITE_STAGE];
  logic started_reg[MAX_RESERVED][TEST_STAGE+1:WRITE_STAGE];
  logic cancel_reg[MAX_RESERVED][1:WRITE_STAGE];
  logic [3:0] lane_reg[MAX_RESERVED][1:WRITE_STAGE];

  logic [LANES-1:0] busy;
  logic [MAX_RESERVED-1:0] started_now;
  logic [MAX_RESERVED-1:0] cancel_now;
  logic [MAX_RESERVED-1:0] start;
  logic [MAX_RESERVED-1:0] skip;
  logic [MAX_RESERVED-1:0] write;

  always_comb begin
    busy = '0;
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      for (int stage = TEST_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
        if (started_reg[slot][stage]) busy[lane_reg[slot][stage]] = 1'b1;
      end
    end
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      start[slot] = use_reg[slot][TEST_STAGE] && !busy[lane_reg[slot][TEST_STAGE]];
      skip[slot] = use_reg[slot][TEST_STAGE] && busy[lane_reg[slot][TEST_STAGE]];
      started_now[slot] = started_reg[slot][WRITE_STAGE-1];
      cancel_now[slot] = cancel_reg[slot][WRITE_STAGE-1] || est_load;
      write[slot] = started_reg[slot][WRITE_STAGE] && !cancel_reg[slot][WRITE_STAGE] && !est_load &&
          !gd_outlier[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_history_reg <= '0;
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        for (int stage = 1; stage <= WRITE_STAGE; stage++) use_reg[slot][stage] <= 1'b0;
        for (int stage = TEST_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
          started_reg[slot][stage] <= 1'b0;
        end
      end
    end else begin
      load_history_reg <= {load_history_reg[LOAD_BEFORE-2:0], est_load};
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        use_reg[slot][1] <= fe_slot_use[slot];
        for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
          use_reg[slot][stage] <= use_reg[slot][stage-1];
        end
        started_reg[slot][TEST_STAGE+1] <= start[slot];
        for (int stage = TEST_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
          started_reg[slot][stage] <= started_reg[slot][stage-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      lane_reg[slot][1]   <= fe_slot_lane[slot*LANE_IDX_W+:LANE_IDX_W];
      cancel_reg[slot][1] <= (load_history_reg != '0) || est_load;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        lane_reg[slot][stage]   <= lane_reg[slot][stage-1];
        cancel_reg[slot][stage] <= cancel_reg[slot][stage-1] || est_load;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Updates in flight per sub-ADC, counted from the RTL events
  // ---------------------------------------------------------------------------
  logic [1:0] in_flight_reg[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] count;
      count = in_flight_reg[lane];
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        if (u_dut.slot_retire[slot] && u_dut.write_lane[slot*LANE_IDX_W+:LANE_IDX_W] == lane) begin
          count = count - 2'd1;
        end
      end
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        if (u_dut.slot_start[slot] && u_dut.read_lane[slot*LANE_IDX_W+:LANE_IDX_W] == lane) begin
          count = count + 2'd1;
        end
      end
      in_flight_reg[lane] <= rst_n ? count : 2'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // State changes
  // ---------------------------------------------------------------------------
  // Without a load, the state of a sub-ADC changes only at the write-back of
  // an update that was not cancelled.
  logic [LANES-1:0] sanctioned;
  logic [LANES-1:0] sanctioned_reg;
  logic [STATE_W-1:0] past_alpha_reg;
  logic [STATE_W-1:0] past_beta_reg;
  logic [STATE_W-1:0] past_phi_reg;
  logic past_run_reg = 1'b0;
  logic past_load_reg;

  always_comb begin
    sanctioned = '0;
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      if (write[slot]) sanctioned[lane_reg[slot][WRITE_STAGE]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_run_reg   <= rst_n;
    past_load_reg  <= est_load;
    sanctioned_reg <= sanctioned;
    past_alpha_reg <= est_alpha;
    past_beta_reg  <= est_beta;
    past_phi_reg   <= est_phi;
  end

  function automatic logic [1:0] count3(input logic [MAX_RESERVED-1:0] bits);
    return 2'(bits[0]) + 2'(bits[1]) + 2'(bits[2]);
  endfunction

  logic [1:0] skip_count_reg;
  logic [1:0] write_count_reg;

  always_ff @(posedge clk) begin
    skip_count_reg  <= rst_n ? count3(skip) : 2'd0;
    write_count_reg <= rst_n ? count3(write) : 2'd0;
  end

  // ---------------------------------------------------------------------------
  // Updates started by the RTL in the last six cycles
  // ---------------------------------------------------------------------------
  localparam int BUSY_SPAN = WRITE_STAGE - TEST_STAGE;

  logic [LANES-1:0] start_lanes;
  logic [LANES-1:0] start_history_reg[BUSY_SPAN];
  logic [LANES-1:0] started_recently;
  logic skip_only_busy;

  always_comb begin
    start_lanes = '0;
    started_recently = '0;
    skip_only_busy = 1'b1;
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      if (u_dut.slot_start[slot]) start_lanes[u_dut.read_lane[slot*LANE_IDX_W+:LANE_IDX_W]] = 1'b1;
    end
    for (int age = 0; age < BUSY_SPAN; age++)
    started_recently = started_recently | start_history_reg[age];
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      if (use_reg[slot][TEST_STAGE] && !u_dut.slot_start[slot] &&
          !started_recently[lane_reg[slot][TEST_STAGE]]) begin
        skip_only_busy = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 0; age < BUSY_SPAN; age++) start_history_reg[age] <= '0;
    end else begin
      start_history_reg[0] <= start_lanes;
      for (int age = 1; age < BUSY_SPAN; age++) start_history_reg[age] <= start_history_reg[age-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic one_in_flight;
  logic state_kept;

  always_comb begin
    one_in_flight = 1'b1;
    state_kept    = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_flight_reg[lane] > 2'd1) one_in_flight = 1'b0;
      if (!sanctioned_reg[lane] && (
          est_alpha[lane*PAR_W+:PAR_W] != past_alpha_reg[lane*PAR_W+:PAR_W] ||
          est_beta[lane*PAR_W+:PAR_W] != past_beta_reg[lane*PAR_W+:PAR_W] ||
          est_phi[lane*PAR_W+:PAR_W] != past_phi_reg[lane*PAR_W+:PAR_W])) begin
        state_kept = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      p_one_in_flight : assert (one_in_flight);
      p_start_model : assert (u_dut.slot_start == start);
      p_write_model : assert (u_dut.slot_write == write);
      p_busy_model : assert (u_dut.busy_reg == busy);
      p_skip_count : assert (inc_busy_skip == skip_count_reg);
      p_skip_only_busy : assert (skip_only_busy);
      p_update_count : assert (inc_update == write_count_reg);
      p_test_model : assert (nl_test == (started_now & ~cancel_now));
      // No write-back carries an epoch older than the last load.
      p_epoch_current :
      assert (
          (!u_dut.slot_write[0] || u_dut.g_slot[0].epoch_tag_reg[15] == u_dut.epoch_reg) &&
          (!u_dut.slot_write[1] || u_dut.g_slot[1].epoch_tag_reg[15] == u_dut.epoch_reg) &&
          (!u_dut.slot_write[2] || u_dut.g_slot[2].epoch_tag_reg[15] == u_dut.epoch_reg));
      p_outlier_no_write : assert ((gd_outlier & u_dut.slot_write) == 3'b000);
    end
    if (rst_n && past_run_reg && !past_load_reg) begin
      p_state_write : assert (state_kept);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_skip : cover (skip != '0);
      c_write : cover (write != '0 && past_run_reg);
      c_cancel : cover (started_reg[0][WRITE_STAGE] && cancel_reg[0][WRITE_STAGE] && !est_load);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // These tie the RTL state to the model so that k-induction closes. Each is
  // a true invariant of the design, checked like the properties above.
  localparam int RTL_ENTRY = 5;
  localparam int RTL_CANCEL_AGE = 18;

  logic pipe_match;
  logic lane_match;
  logic count_match;
  logic [4:0] load_age;

  // Age of the latest load in the history, as the RTL counts it
  always_comb begin
    load_age = 5'd31;
    for (int age = LOAD_BEFORE; age >= 1; age--) begin
      if (load_history_reg[age-1]) load_age = 5'(age);
    end
  end

  always_comb begin
    pipe_match  = 1'b1;
    lane_match  = 1'b1;
    count_match = 1'b1;
    for (int stage = 1; stage <= TEST_STAGE; stage++) begin
      if (u_dut.g_slot[0].live_reg[RTL_ENTRY+stage] != (use_reg[0][stage] && !cancel_reg[0][stage]) ||
          u_dut.g_slot[1].live_reg[RTL_ENTRY+stage] != (use_reg[1][stage] && !cancel_reg[1][stage]) ||
          u_dut.g_slot[2].live_reg[RTL_ENTRY+stage] != (use_reg[2][stage] && !cancel_reg[2][stage])) begin
        pipe_match = 1'b0;
      end
    end

    // After the loop read a slot is cancelled by the epoch, which has moved
    // by at most one for each cycle since the read.
    for (int stage = TEST_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        logic       live;
        logic [2:0] tag;
        logic [2:0] distance;
        case (slot)
          0: begin
            live = u_dut.g_slot[0].live_reg[RTL_ENTRY+stage];
            tag  = u_dut.g_slot[0].epoch_tag_reg[RTL_ENTRY+stage];
          end
          1: begin
            live = u_dut.g_slot[1].live_reg[RTL_ENTRY+stage];
            tag  = u_dut.g_slot[1].epoch_tag_reg[RTL_ENTRY+stage];
          end
          default: begin
            live = u_dut.g_slot[2].live_reg[RTL_ENTRY+stage];
            tag  = u_dut.g_slot[2].epoch_tag_reg[RTL_ENTRY+stage];
          end
        endcase
        distance = u_dut.epoch_reg - tag;
        if ((live && distance == 3'd0) != (use_reg[slot][stage] && !cancel_reg[slot][stage]) ||
            (live && 32'(distance) > stage - TEST_STAGE)) begin
          pipe_match = 1'b0;
        end
      end
    end
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
        logic [3:0] rtl_lane;
        logic       live;
        case (slot)
          0: rtl_lane = u_dut.g_slot[0].lane_reg[RTL_ENTRY+stage];
          1: rtl_lane = u_dut.g_slot[1].lane_reg[RTL_ENTRY+stage];
          default: rtl_lane = u_dut.g_slot[2].lane_reg[RTL_ENTRY+stage];
        endcase
        live = (stage <= TEST_STAGE) ? use_reg[slot][stage] : started_reg[slot][stage];
        if (live && rtl_lane != lane_reg[slot][stage]) lane_match = 1'b0;
      end
    end
    for (int stage = 1; stage <= TEST_STAGE; stage++) begin
      if (u_dut.g_slot[0].use_reg[RTL_ENTRY+stage] != use_reg[0][stage] ||
          u_dut.g_slot[1].use_reg[RTL_ENTRY+stage] != use_reg[1][stage] ||
          u_dut.g_slot[2].use_reg[RTL_ENTRY+stage] != use_reg[2][stage]) begin
        pipe_match = 1'b0;
      end
    end
    for (int stage = 1; stage <= TEST_STAGE; stage++) begin
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        for (int other = slot + 1; other < MAX_RESERVED; other++) begin
          if (use_reg[slot][stage] && use_reg[other][stage] &&
              lane_reg[slot][stage] == lane_reg[other][stage]) begin
            pipe_match = 1'b0;
          end
        end
      end
    end
    for (int stage = TEST_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        if (started_reg[slot][stage] && !use_reg[slot][stage]) pipe_match = 1'b0;
      end
      if (u_dut.g_slot[0].started_reg[RTL_ENTRY+stage] != started_reg[0][stage] ||
          u_dut.g_slot[1].started_reg[RTL_ENTRY+stage] != started_reg[1][stage] ||
          u_dut.g_slot[2].started_reg[RTL_ENTRY+stage] != started_reg[2][stage]) begin
        pipe_match = 1'b0;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [3:0] owned;
      owned = 4'd0;
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        for (int stage = TEST_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
          if (started_reg[slot][stage] && lane_reg[slot][stage] == lane) owned = owned + 4'd1;
        end
      end
      if (4'(in_flight_reg[lane]) != owned) count_match = 1'b0;
    end
  end

  // The start history is the started stages of the model.
  logic history_match;

  always_comb begin
    history_match = 1'b1;
    for (int age = 0; age < BUSY_SPAN; age++) begin
      logic [LANES-1:0] owned;
      owned = '0;
      for (int slot = 0; slot < MAX_RESERVED; slot++) begin
        if (started_reg[slot][TEST_STAGE+1+age]) owned[lane_reg[slot][TEST_STAGE+1+age]] = 1'b1;
      end
      if (start_history_reg[age] != owned) history_match = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      h_pipe : assert (pipe_match);
      h_in_flight : assert (count_match);
      h_lanes : assert (lane_match);
      h_start_history : assert (history_match);
      h_recent_load :
      assert (load_history_reg == '0 ? u_dut.load_age_reg > 5'(RTL_CANCEL_AGE) :
                              u_dut.load_age_reg == load_age);
    end
  end

endmodule
