// =============================================================================
// mk_pbank_sva_extra.sv : bank holdoff and commit progress assertions
// =============================================================================

module mk_pbank_sva_extra (
    input logic clk,
    input logic rst_n,
    input logic cmd_commit,
    input logic bank_active,
    input logic bank_model,
    input logic commit_pending,
    input logic inc_commit,
    input logic request,
    input logic write_raw_a,
    input logic write_raw_b,
    input logic write_derived_a,
    input logic write_derived_b
);

  localparam int HOLDOFF = 128;
  localparam longint COMMIT_TIME = 61;
  localparam longint SERVE_BOUND = 2 * COMMIT_TIME + HOLDOFF;

  // ---------------------------------------------------------------------------
  // Clocks since each bank was last active
  // ---------------------------------------------------------------------------
  int quiet_reg[2];
  int quiet_now[2];

  always_comb begin
    quiet_now[0] = bank_active ? quiet_reg[0] : 0;
    quiet_now[1] = bank_active ? 0 : quiet_reg[1];
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (!rst_n) quiet_reg[bank] <= 1 << 20;
      else quiet_reg[bank] <= quiet_now[bank] + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unserved requests
  // ---------------------------------------------------------------------------
  // Cycle numbers of the requests not yet served. A flip in cycle F serves
  // every request made before its start in cycle F - 61.
  longint now_reg;
  longint waiting[$];
  logic past_active_reg;
  logic past_model_reg;
  logic past_run_reg;

  always_ff @(posedge clk) begin
    past_active_reg <= bank_active;
    past_model_reg  <= bank_model;
    past_run_reg    <= rst_n;
    if (!rst_n) begin
      now_reg <= 0;
      waiting.delete();
    end else begin
      now_reg <= now_reg + 1;
      if (inc_commit) begin
        while (waiting.size() > 0 && waiting[0] < now_reg - COMMIT_TIME) void'(waiting.pop_front());
      end
      if (request && (waiting.size() == 0 || waiting[$] != now_reg)) waiting.push_back(now_reg);
    end
  end

  longint oldest_wait;

  always_comb oldest_wait = (waiting.size() == 0) ? 0 : now_reg - waiting[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_now[0] <= HOLDOFF |-> !(write_raw_a || write_derived_a))
  else $error("bank A written %0d clocks after it was active", quiet_now[0]);

  a_hold_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_now[1] <= HOLDOFF |-> !(write_raw_b || write_derived_b))
  else $error("bank B written %0d clocks after it was active", quiet_now[1]);

  a_served :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_wait <= SERVE_BOUND)
  else $error("commit request waiting %0d clocks", oldest_wait);

  a_command_requests :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_commit |-> request)
  else $error("CMD.COMMIT did not request a commit");

  a_pending_seen :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_wait > 0 && !inc_commit |-> commit_pending)
  else $error("request waiting while COMMIT_PENDING reads 0");

  a_flip_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_run_reg |-> inc_commit == (bank_active != past_active_reg))
  else $error("inc_commit does not match the flip");

  a_model_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_run_reg && bank_active == past_active_reg |-> bank_model == past_model_reg)
  else $error("bank_model changed without a flip");

endmodule

bind mk_pbank mk_pbank_sva_extra u_mk_pbank_sva_extra (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_commit     (cmd_commit),
    .bank_active    (bank_active),
    .bank_model     (bank_model),
    .commit_pending (commit_pending),
    .inc_commit     (inc_commit),
    .request        (request),
    .write_raw_a    (g_bank[0].write_raw),
    .write_raw_b    (g_bank[1].write_raw),
    .write_derived_a(g_bank[0].write_derived),
    .write_derived_b(g_bank[1].write_derived)
);
