// =============================================================================
// mk_pbank_props.sv : formal properties of the parameter banks
// =============================================================================

module mk_pbank_props (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] cfg_mode,
    input logic         cfg_model,
    input logic         cfg_cm_remove,
    input logic [ 19:0] cfg_commit_interval,
    input logic [383:0] cfg_stage_alpha,
    input logic [383:0] cfg_stage_beta,
    input logic [383:0] cfg_stage_phi,
    input logic         cmd_commit,
    input logic [383:0] est_alpha,
    input logic [383:0] est_beta,
    input logic [383:0] est_phi,
    input logic         gd_rollback,
    input logic [383:0] gd_rollback_alpha,
    input logic [383:0] gd_rollback_beta,
    input logic [383:0] gd_rollback_phi,
    input logic         pick
);

  `include "mk_defs.vh"

  localparam int COMMIT_TIME = 61;
  localparam int START_WAIT = COMMIT_TIME + BANK_HOLDOFF;
  // A rollback load holds a start back by one cycle.
  localparam int SERVE_BOUND = START_WAIT + COMMIT_TIME + 1;

  logic                    est_load;
  logic [           383:0] est_load_alpha;
  logic [           383:0] est_load_beta;
  logic [           383:0] est_load_phi;
  logic                    bank_active;
  logic                    bank_model;
  logic [   LANES*G_W-1:0] bank_a_g;
  logic [   LANES*O_W-1:0] bank_a_o;
  logic [LANES*HINV_W-1:0] bank_a_hinv;
  logic [ LANES*HP1_W-1:0] bank_a_hp1;
  logic [ LANES*HP2_W-1:0] bank_a_hp2;
  logic [ LANES*HP3_W-1:0] bank_a_hp3;
  logic [           383:0] bank_a_alpha;
  logic [           383:0] bank_a_beta;
  logic [           383:0] bank_a_phi;
  logic [   LANES*G_W-1:0] bank_b_g;
  logic [   LANES*O_W-1:0] bank_b_o;
  logic [LANES*HINV_W-1:0] bank_b_hinv;
  logic [ LANES*HP1_W-1:0] bank_b_hp1;
  logic [ LANES*HP2_W-1:0] bank_b_hp2;
  logic [ LANES*HP3_W-1:0] bank_b_hp3;
  logic [           383:0] bank_b_alpha;
  logic [           383:0] bank_b_beta;
  logic [           383:0] bank_b_phi;
  logic                    commit_pending;
  logic                    inc_commit;

  mk_pbank u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_mode           (cfg_mode),
      .cfg_model          (cfg_model),
      .cfg_cm_remove      (cfg_cm_remove),
      .cfg_commit_interval(cfg_commit_interval),
      .cfg_stage_alpha    (cfg_stage_alpha),
      .cfg_stage_beta     (cfg_stage_beta),
      .cfg_stage_phi      (cfg_stage_phi),
      .cmd_commit         (cmd_commit),
      .est_alpha          (est_alpha),
      .est_beta           (est_beta),
      .est_phi            (est_phi),
      .gd_rollback        (gd_rollback),
      .gd_rollback_alpha  (gd_rollback_alpha),
      .gd_rollback_beta   (gd_rollback_beta),
      .gd_rollback_phi    (gd_rollback_phi),
      .est_load           (est_load),
      .est_load_alpha     (est_load_alpha),
      .est_load_beta      (est_load_beta),
      .est_load_phi       (est_load_phi),
      .bank_active        (bank_active),
      .bank_model         (bank_model),
      .bank_a_g           (bank_a_g),
      .bank_a_o           (bank_a_o),
      .bank_a_hinv        (bank_a_hinv),
      .bank_a_hp1         (bank_a_hp1),
      .bank_a_hp2         (bank_a_hp2),
      .bank_a_hp3         (bank_a_hp3),
      .bank_a_alpha       (bank_a_alpha),
      .bank_a_beta        (bank_a_beta),
      .bank_a_phi         (bank_a_phi),
      .bank_b_g           (bank_b_g),
      .bank_b_o           (bank_b_o),
      .bank_b_hinv        (bank_b_hinv),
      .bank_b_hp1         (bank_b_hp1),
      .bank_b_hp2         (bank_b_hp2),
      .bank_b_hp3         (bank_b_hp3),
      .bank_b_alpha       (bank_b_alpha),
      .bank_b_beta        (bank_b_beta),
      .bank_b_phi         (bank_b_phi),
      .commit_pending     (commit_pending),
      .inc_commit         (inc_commit)
  );

  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // The watchdog never loads in two consecutive cycles.
  logic past_rollback_reg = 1'b0;

  always_ff @(posedge clk) past_rollback_reg <= gd_rollback;

  always_comb begin
    if (init_reg) assume (!rst_n);
    if (past_rollback_reg) assume (!gd_rollback);
  end

  // ---------------------------------------------------------------------------
  // Holdoff of the bank that was active
  // ---------------------------------------------------------------------------
  // quiet_now[b] counts the clocks since bank b was last active, 1 in the
  // first cycle after the flip and 0 while it is active. Neither the raw
  // snapshot nor a derived term of a bank is written at the end of a cycle in
  // which its count is at most the holdoff.
  logic [7:0] quiet_reg           [2];
  logic [7:0] quiet_now           [2];
  logic       written             [2];
  logic       past_run_reg = 1'b0;
  logic       past_active_reg;
  logic       past_model_reg;

  always_comb begin
    quiet_now[0] = bank_active ? quiet_reg[0] : 8'd0;
    quiet_now[1] = bank_active ? 8'd0 : quiet_reg[1];
    written[0]   = u_dut.g_bank[0].write_raw || u_dut.g_bank[0].write_derived;
    written[1]   = u_dut.g_bank[1].write_raw || u_dut.g_bank[1].write_derived;
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (!rst_n || quiet_now[bank] == 8'hff) quiet_reg[bank] <= 8'hff;
      else quiet_reg[bank] <= quiet_now[bank] + 8'd1;
    end
    past_run_reg    <= rst_n;
    past_active_reg <= bank_active;
    past_model_reg  <= bank_model;
  end

  // ---------------------------------------------------------------------------
  // Progress of one commit request
  // ---------------------------------------------------------------------------
  // The solver picks one cycle with a request. A commit starting after it
  // flips 61 clocks after its start, so a flip more than 61 clocks after the
  // request serves it.
  logic       track_reg;
  logic [8:0] wait_reg;

  wire        take = rst_n && !track_reg && pick && u_dut.request;
  wire        served = inc_commit && wait_reg > 9'(COMMIT_TIME);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_reg <= 1'b0;
    end else if (take) begin
      track_reg <= 1'b1;
      wait_reg  <= 9'd1;
    end else if (track_reg) begin
      if (served) track_reg <= 1'b0;
      wait_reg <= wait_reg + 9'd1;
    end
  end

  // Timer of the bank specification, section 2.1
  logic [19:0] timer_reg;
  wire  [19:0] interval = (cfg_commit_interval < 20'd128) ? 20'd128 : cfg_commit_interval;
  wire         timer_hit = cfg_mode == MODE_AUTO && 21'(timer_reg) + 21'd1 >= 21'(interval);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_mode != MODE_AUTO || timer_hit) timer_reg <= 20'd0;
    else timer_reg <= timer_reg + 20'd1;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && past_run_reg) begin
      p_model_flip : assert (bank_model == past_model_reg || bank_active != past_active_reg);
      p_flip_counted : assert (inc_commit == (bank_active != past_active_reg));
    end
    if (rst_n) begin
      p_hold_a : assert (quiet_now[0] > 8'(BANK_HOLDOFF) || !written[0]);
      p_hold_b : assert (quiet_now[1] > 8'(BANK_HOLDOFF) || !written[1]);
      p_request_sources : assert (!(cmd_commit || timer_hit || gd_rollback) || u_dut.request);
      p_rollback_first : assert (!gd_rollback || (!u_dut.start && est_load));
      p_pending_seen : assert (!track_reg || served || commit_pending);
      p_served : assert (!track_reg || wait_reg <= 9'(SERVE_BOUND));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_write_b : cover (written[1] && u_dut.write_valid);
      c_flip_served : cover (served);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // These tie the RTL state to the commit schedule of the bank specification,
  // section 4, so that k-induction closes. Each is a true invariant of the
  // design, checked like the properties above. since_reg counts the clocks
  // since the last commit start, saturating.
  localparam int ITEMS = 32;
  localparam int ISSUE_FIRST = 2;  // item 0 enters the pipeline in S+2
  localparam int DIV_FIRST = ISSUE_FIRST + 6;  // S+8, first divider stage
  localparam int DIV_STAGES = 20;
  localparam int WRITE_FIRST = DIV_FIRST + DIV_STAGES + 1;  // S+29
  localparam int SIDE_ITEM_LSB = 57;
  localparam int HOLD_END = COMMIT_TIME + BANK_HOLDOFF;  // S+189

  logic [7:0] since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reg <= 8'hff;
    else if (u_dut.start) since_reg <= 8'd1;
    else if (since_reg != 8'hff) since_reg <= since_reg + 8'd1;
  end

  // Valid bit and item of a pipeline stage that item 0 reaches in S+first
  function automatic logic stage_ok(input logic valid, input logic [4:0] item, input int first);
    int index;
    index = int'(since_reg) - first;
    if (since_reg != 8'hff && index >= 0 && index < ITEMS) return valid && item == 5'(index);
    return !valid;
  endfunction

  logic pipe_ok;

  always_comb begin
    pipe_ok = stage_ok(u_dut.issue_reg, u_dut.issue_item_reg, ISSUE_FIRST);
    pipe_ok = pipe_ok && stage_ok(u_dut.f1_valid_reg, u_dut.f1_item_reg, ISSUE_FIRST + 1);
    pipe_ok = pipe_ok && stage_ok(u_dut.f2_valid_reg, u_dut.f2_item_reg, ISSUE_FIRST + 2);
    pipe_ok = pipe_ok && stage_ok(u_dut.f3_valid_reg, u_dut.f3_item_reg, ISSUE_FIRST + 3);
    pipe_ok = pipe_ok && stage_ok(u_dut.f4_valid_reg, u_dut.f4_item_reg, ISSUE_FIRST + 4);
    pipe_ok = pipe_ok &&
        stage_ok(u_dut.div_valid_reg, u_dut.div_side_reg[SIDE_ITEM_LSB+:5], ISSUE_FIRST + 5);
    pipe_ok = pipe_ok && stage_ok(u_dut.r_valid_reg, u_dut.r_item_reg, WRITE_FIRST - 1);
    pipe_ok = pipe_ok && stage_ok(u_dut.b1_valid_reg, u_dut.b1_item_reg, WRITE_FIRST);
    for (int stage = 0; stage < DIV_STAGES; stage++) begin
      pipe_ok = pipe_ok && stage_ok(
        u_dut.u_div.valid_reg[stage],
        u_dut.u_div.side_reg[stage][SIDE_ITEM_LSB+:5],
        DIV_FIRST + stage
      );
    end
  end

  wire [7:0] quiet_old = bank_active ? quiet_reg[0] : quiet_reg[1];
  wire       running = since_reg != 8'hff && since_reg < 8'(COMMIT_TIME);

  always_comb begin
    if (rst_n) begin
      h_pipe : assert (pipe_ok);
      h_mean : assert (u_dut.mean_reg == (since_reg == 8'd1));
      h_mean_total : assert (u_dut.mean_total_reg == (since_reg == 8'd2));
      h_busy : assert (u_dut.busy_reg == running);
      h_target : assert (!running || u_dut.target_reg != bank_active);
      h_flip : assert (inc_commit == (since_reg == 8'(COMMIT_TIME)));
      h_holdoff :
      assert (u_dut.holdoff_reg == ((since_reg >= 8'(COMMIT_TIME) && since_reg < 8'(HOLD_END)) ?
                                                8'(HOLD_END) - since_reg : 8'd0));
      h_quiet :
      assert (since_reg == 8'hff ? quiet_old >= 8'(HOLD_END - COMMIT_TIME) :
                        running ? quiet_old > 8'(BANK_HOLDOFF) :
                        quiet_old == since_reg - 8'(COMMIT_TIME - 1));
      h_timer : assert (u_dut.timer_reg == timer_reg);
      h_wait_open :
      assert (!track_reg || since_reg < wait_reg || (u_dut.pending_reg &&
                            (wait_reg == 9'd1 || (wait_reg == 9'd2 && past_rollback_reg) ||
                             since_reg <= 8'(HOLD_END + 1))));
      // A request older than the last holdoff end waits past it only for a
      // rollback in that cycle.
      h_rollback_hold :
      assert (!(track_reg && wait_reg >= 9'd2 && since_reg == 8'(HOLD_END + 1) &&
                9'(since_reg) >= wait_reg) || past_rollback_reg);
      h_wait_served :
      assert (!track_reg || since_reg >= wait_reg ||
                              (since_reg <= 8'(COMMIT_TIME) &&
                               wait_reg - 9'(since_reg) <= 9'(START_WAIT + 1)));
    end
  end

endmodule
