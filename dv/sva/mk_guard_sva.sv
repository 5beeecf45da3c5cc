// =============================================================================
// mk_guard_sva.sv : slot qualification, residual test and event checks
// =============================================================================

module mk_guard_sva (
    clk,
    rst_n,
    res_slot_valid,
    res_slot_ovr,
    res_slot_ovr_prev,
    res_blk_valid,
    res_ref_error,
    gd_slot_accept,
    inc_rej_ovr,
    inc_rej_invalid,
    inc_rej_outlier,
    nl_test,
    gd_outlier,
    gd_mu_shift,
    gd_rollback,
    gd_oob,
    inc_freeze,
    inc_oob,
    inc_acquire,
    guard_acquire,
    guard_last_good,
    wd_diverge,
    entry,
    guard_evt,
    cfg_mu,
    mu_scaled,
    s_x_tag,
    m_x_tag,
    s_out_tag,
    m_out_tag,
    event_count,
    event_flag,
    reject_first,
    reserved_power,
    observed_power,
    reserved_count,
    observed_count,
    bank_active,
    bank_a_alpha,
    bank_a_beta,
    bank_a_phi,
    bank_b_alpha,
    bank_b_beta,
    bank_b_phi
);

  `include "mk_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [2:0] res_slot_valid;
  input logic [2:0] res_slot_ovr;
  input logic [2:0] res_slot_ovr_prev;
  input logic res_blk_valid;
  input logic res_ref_error;
  input logic [2:0] gd_slot_accept;
  input logic [1:0] inc_rej_ovr;
  input logic [1:0] inc_rej_invalid;
  input logic [1:0] inc_rej_outlier;
  input logic [2:0] nl_test;
  input logic [2:0] gd_outlier;
  input logic [2:0] gd_mu_shift;
  input logic gd_rollback;
  input logic gd_oob;
  input logic inc_freeze;
  input logic inc_oob;
  input logic inc_acquire;
  input logic guard_acquire;
  input logic guard_last_good;
  input logic wd_diverge;
  input logic entry;
  input logic [TAG_EVT_W-1:0] guard_evt;
  input logic [17:0] cfg_mu;
  input logic [17:0] mu_scaled;
  input logic [TAG_W-1:0] s_x_tag;
  input logic [TAG_W-1:0] m_x_tag;
  input logic [TAG_W-1:0] s_out_tag;
  input logic [TAG_W-1:0] m_out_tag;
  input logic [4:0] event_count;
  input logic event_flag;
  input logic reject_first;
  input logic [26:0] reserved_power;
  input logic [26:0] observed_power;
  input logic [8:0] reserved_count;
  input logic [8:0] observed_count;
  input logic bank_active;
  input logic [LANES*PAR_W-1:0] bank_a_alpha;
  input logic [LANES*PAR_W-1:0] bank_a_beta;
  input logic [LANES*PAR_W-1:0] bank_a_phi;
  input logic [LANES*PAR_W-1:0] bank_b_alpha;
  input logic [LANES*PAR_W-1:0] bank_b_beta;
  input logic [LANES*PAR_W-1:0] bank_b_phi;

  localparam logic [TAG_W-1:0] EVENT_FIELD = TAG_W'((1 << TAG_EVT_W) - 1) << TAG_EVT_LSB;
  localparam logic [TAG_W-1:0] OOB_FLAG = TAG_W'(1) << (TAG_EVT_LSB + EVT_OOB);

  for (genvar s = 0; s < 3; s++) begin : g_slot
    // An accepted slot was valid, in a valid block and free of its own flags.
    a_accept_clean :
    assert property (@(posedge clk) disable iff (!rst_n) gd_slot_accept[s] |-> $past(
        res_slot_valid[s] && !res_ref_error && res_blk_valid && !res_slot_ovr[s] &&
        !res_slot_ovr_prev[s]
    ));

    // A flagged slot is never accepted.
    a_flag_rejects :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_slot_valid[s] && (res_slot_ovr[s] || res_slot_ovr_prev[s] || !res_blk_valid)
        |=> !gd_slot_accept[s]);

    // Only a tested slot is rejected as an outlier.
    a_outlier_tested :
    assert property (@(posedge clk) disable iff (!rst_n) gd_outlier[s] |-> $past(nl_test[s]));
  end

  // Every valid slot without a reference error is either accepted or counted
  // once.
  a_slots_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> 32'(inc_rej_ovr) + 32'(inc_rej_invalid) + 32'($countones(
      gd_slot_accept
  )) == 32'($countones(
      $past(res_slot_valid & {3{!res_ref_error}})
  )));

  // Reference error: no update request, no count and no reject flag
  a_error_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) res_ref_error |=> gd_slot_accept == 3'b000 &&
      inc_rej_ovr == 2'd0 && inc_rej_invalid == 2'd0 && !reject_first)
  else $error("slot under a reference error reached the estimator or a count");

  // Counters move only on their own events
  a_outlier_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inc_rej_outlier) == 32'($countones(
      gd_outlier
  )));

  a_freeze_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> inc_freeze == $past(
      wd_diverge
  ));

  a_oob_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> inc_oob == (gd_oob && !$past(
      gd_oob
  )));

  a_acquire_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> inc_acquire == $past(
      entry
  ));

  a_acquire_state :
  assert property (@(posedge clk) disable iff (!rst_n) inc_acquire |-> guard_acquire);

  // A rollback loads only a valid last good copy, and never in acquisition
  a_rollback_good :
  assert property (@(posedge clk) disable iff (!rst_n) gd_rollback |-> inc_freeze && $past(
      guard_last_good && !guard_acquire
  ));

  // The step backoff grows only at a divergence and shrinks by one at most
  a_backoff_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && gd_mu_shift > $past(
      gd_mu_shift
  ) |-> inc_freeze && gd_mu_shift == $past(
      gd_mu_shift
  ) + 3'd1);

  // Event flags of the block
  a_event_oob_low :
  assert property (@(posedge clk) disable iff (!rst_n) !guard_evt[EVT_OOB]);

  a_event_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) gd_rollback |-> guard_evt[EVT_ROLLBACK]);

  // The watchdog event flop mirrors its count.
  a_event_flag :
  assert property (@(posedge clk) disable iff (!rst_n) event_flag == (event_count != 5'd0));

  a_event_acquire :
  assert property (@(posedge clk) disable iff (!rst_n) guard_evt[EVT_ACQUIRE] == guard_acquire);

  a_acquire_after_reset :
  assert property (@(posedge clk) !rst_n |=> guard_acquire);

  // Step after the backoff, halved once per shift step
  a_step_backoff :
  assert property (@(posedge clk) disable iff (!rst_n) mu_scaled == cfg_mu >> gd_mu_shift);

  // The flags join the passing tags and leave every other field alone.
  a_tag_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_x_tag & ~EVENT_FIELD) == (s_x_tag & ~EVENT_FIELD) &&
      m_x_tag[TAG_EVT_LSB+:TAG_EVT_W] == (s_x_tag[TAG_EVT_LSB+:TAG_EVT_W] | guard_evt));

  // The fold accumulators of the out-of-band monitor never wrap.
  a_fold_power_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_power <= 27'((1 << 26) + 15) && observed_power <= 27'((1 << 26) + 15));

  a_fold_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_count <= 9'd271 && observed_count <= 9'd271);

  a_tag_oob :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_out_tag & ~OOB_FLAG) == (s_out_tag & ~OOB_FLAG) &&
      m_out_tag[TAG_EVT_LSB+EVT_OOB] == (s_out_tag[TAG_EVT_LSB+EVT_OOB] || gd_oob));

  // The watchdog copies read the bank that was active one clock earlier, so
  // that bank must hold its raw parameters for one more clock.
  a_bank_previous_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      bank_active
  ) ? {bank_b_alpha, bank_b_beta, bank_b_phi} == $past(
      {bank_b_alpha, bank_b_beta, bank_b_phi}
  ) : {bank_a_alpha, bank_a_beta, bank_a_phi} == $past(
      {bank_a_alpha, bank_a_beta, bank_a_phi}
  )));

endmodule

bind mk_guard mk_guard_sva u_mk_guard_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .res_slot_valid   (res_slot_valid),
    .res_slot_ovr     (res_slot_ovr),
    .res_slot_ovr_prev(res_slot_ovr_prev),
    .res_blk_valid    (res_blk_valid),
    .res_ref_error    (res_ref_error),
    .gd_slot_accept   (gd_slot_accept),
    .inc_rej_ovr      (inc_rej_ovr),
    .inc_rej_invalid  (inc_rej_invalid),
    .inc_rej_outlier  (inc_rej_outlier),
    .nl_test          (nl_test),
    .gd_outlier       (gd_outlier),
    .gd_mu_shift      (gd_mu_shift),
    .gd_rollback      (gd_rollback),
    .gd_oob           (gd_oob),
    .inc_freeze       (inc_freeze),
    .inc_oob          (inc_oob),
    .inc_acquire      (inc_acquire),
    .guard_acquire    (guard_acquire),
    .guard_last_good  (guard_last_good),
    .wd_diverge       (wd_diverge),
    .entry            (entry),
    .guard_evt        (guard_evt),
    .cfg_mu           (cfg_mu),
    .mu_scaled        (mu_scaled),
    .s_x_tag          (s_x_tag),
    .m_x_tag          (m_x_tag),
    .s_out_tag        (s_out_tag),
    .m_out_tag        (m_out_tag),
    .event_count      (u_wdog.event_count_reg),
    .event_flag       (u_wdog.event_reg),
    .reject_first     (reject_line_reg[0]),
    .reserved_power   (u_oob.reserved_power_reg),
    .observed_power   (u_oob.observed_power_reg),
    .reserved_count   (u_oob.reserved_count_reg),
    .observed_count   (u_oob.observed_count_reg),
    .bank_active      (bank_active),
    .bank_a_alpha     (bank_a_alpha),
    .bank_a_beta      (bank_a_beta),
    .bank_a_phi       (bank_a_phi),
    .bank_b_alpha     (bank_b_alpha),
    .bank_b_beta      (bank_b_beta),
    .bank_b_phi       (bank_b_phi)
);
