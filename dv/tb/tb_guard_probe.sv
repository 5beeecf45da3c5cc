// =============================================================================
// tb_guard_probe.sv : watchdog schedule seen at the mk_guard ports
// =============================================================================

// The watchdog copies, window count and decisions are not ports, so the probe
// follows the equations of the Estimator specification, section 7.6, on the
// port values of every cycle. It runs one cycle behind, because the entry
// condition and the decision of cycle c show on inc_acquire and inc_freeze in
// c+1, and checks every step against guard_floor and inc_freeze.
module tb_guard_probe (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] cfg_mode,
    input logic [ 31:0] cfg_wdog_mult,
    input logic [ 31:0] cfg_wdog_window,
    input logic [ 31:0] cfg_oob_thresh,
    input logic         bank_active,
    input logic [383:0] bank_a_alpha,
    input logic [383:0] bank_b_alpha,
    input logic         gd_rollback,
    input logic         gd_oob,
    input logic         inc_freeze,
    input logic         inc_acquire,
    input logic         guard_acquire,
    input logic [ 23:0] guard_residual,
    input logic [ 23:0] guard_floor,
    input logic [ 31:0] guard_oob_power
);

  import tb_pkg::*;

  // Sample of the cycle before
  logic         held;
  logic         acq_before;
  logic [  1:0] mode_before;
  logic [  7:0] mult_before;
  logic [ 23:0] window_before;
  logic [  7:0] mult_older;
  logic [ 23:0] window_older;
  logic [ 31:0] thresh_before;
  logic         bank_before;
  logic [383:0] snapshot_before;
  logic [ 23:0] residual_before;
  logic [ 23:0] floor_before;
  logic         oob_before;
  logic [ 31:0] power_before;

  function automatic void probe_error(string text);
    gp_errors++;
    if (gp_errors <= 10) $display("ERROR guard probe, cycle %0d: %s", gp_cycle, text);
  endfunction

  always @(posedge clk) begin
    longint c;
    longint expected_floor;
    bit entry, armed, last, decide, diverge;
    if (!rst_n) begin
      held          = 0;
      gp_cycle      = 0;
      gp_wcnt       = 0;
      gp_first      = 1;
      gp_diverge_at = -2;
      gp_candidate  = -1;
      gp_good       = -1;
      gp_decided_at = -10;
      gp_clean_at   = -10;
    end else begin
      // Cycle c = gp_cycle - 1 from the sample held, with this cycle's ports
      if (held) begin
        c = gp_cycle - 1;
        entry = c >= 1 && inc_acquire;
        armed = !acq_before && mode_before == MODE_AUTO && !entry && mult_before != 0
                && window_before != 0;
        decide = 0;
        diverge = 0;
        expected_floor = longint'(floor_before);
        if (!armed) begin
          gp_wcnt  = 0;
          gp_first = 1;
        end else if (gp_first) begin
          gp_first = 0;
          expected_floor = longint'(residual_before);
          gp_candidate = c;
          gp_capture[c] = 1;
          gp_capture_alpha[c] = snapshot_before;
        end else begin
          last = gp_wcnt >= longint'(window_before) - 1;
          gp_wcnt = last ? 0 : gp_wcnt + 1;
          if (last && c != gp_diverge_at + 1) begin
            decide = 1;
            diverge = 16 * longint'(residual_before) > longint'(mult_before) * longint'(floor_before)
                      && residual_before >= 64;
            gp_decisions++;
            if (gp_decided_at == c - 1) gp_consecutive++;
            if (mult_before != mult_older) gp_mult_at_decision++;
            if (window_before != window_older) gp_window_at_decision++;
            if (diverge) begin
              gp_diverge_at = c;
              gp_candidate  = gp_good;
              gp_divergences++;
              if (gp_clean_at == c - 1) gp_diverge_after_clean++;
              if (window_before == 1) gp_window1_divergences++;
            end else begin
              gp_good = gp_candidate;
              gp_candidate = c;
              gp_capture[c] = 2;
              gp_capture_alpha[c] = snapshot_before;
              gp_clean_at = c;
              if (residual_before <= floor_before) expected_floor = longint'(residual_before);
              else
                expected_floor = longint'(floor_before)
                    + ((longint'(residual_before) - longint'(floor_before)) >>> 3);
              if (window_before == 1 && floor_before != expected_floor) gp_window1_floor_moves++;
            end
            gp_decided_at = c;
          end
        end
        if (inc_freeze != diverge)
          probe_error($sformatf(
                      "inc_freeze %0d after cycle %0d, decision %0d divergence %0d",
                      inc_freeze,
                      c,
                      decide,
                      diverge
                      ));
        if (longint'(guard_floor) != expected_floor)
          probe_error(
              $sformatf(
              "RESIDUAL_FLOOR %0d after cycle %0d, expected %0d", guard_floor, c, expected_floor));
        if (gd_rollback) begin
          gp_load.push_back(gp_cycle);
          gp_load_capture.push_back(gp_good);
        end
        if (bank_active != bank_before) begin
          gp_flip.push_back(gp_cycle);
          gp_flip_bank.push_back(bank_active);
          gp_flip_alpha.push_back(bank_active ? bank_b_alpha : bank_a_alpha);
        end

        // OOB_THRESH written while the flag is set by the fold measure alone
        if (cfg_oob_thresh != thresh_before) begin
          gp_thresh_changes++;
          if (oob_before && power_before <= thresh_before) begin
            gp_thresh_while_fold++;
            if (cfg_oob_thresh == 0) gp_thresh_zero_while_fold++;
          end
        end
        if (gd_oob != oob_before) gp_oob_toggles++;
        if (thresh_before == 0 && gd_oob)
          probe_error($sformatf("OOB set after a cycle with OOB_THRESH 0 (cycle %0d)", c));
      end

      mult_older      = mult_before;
      window_older    = window_before;
      held            = 1;
      acq_before      = guard_acquire;
      mode_before     = cfg_mode;
      mult_before     = cfg_wdog_mult[7:0];
      window_before   = cfg_wdog_window[23:0];
      thresh_before   = cfg_oob_thresh;
      bank_before     = bank_active;
      snapshot_before = bank_active ? bank_b_alpha : bank_a_alpha;
      residual_before = guard_residual;
      floor_before    = guard_floor;
      oob_before      = gd_oob;
      power_before    = guard_oob_power;
      gp_cycle++;
    end
  end

endmodule

// Bound by module name, so that no instance path of mk_top is needed
bind mk_guard tb_guard_probe u_tb_guard_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_mode       (cfg_mode),
    .cfg_wdog_mult  (cfg_wdog_mult),
    .cfg_wdog_window(cfg_wdog_window),
    .cfg_oob_thresh (cfg_oob_thresh),
    .bank_active    (bank_active),
    .bank_a_alpha   (bank_a_alpha),
    .bank_b_alpha   (bank_b_alpha),
    .gd_rollback    (gd_rollback),
    .gd_oob         (gd_oob),
    .inc_freeze     (inc_freeze),
    .inc_acquire    (inc_acquire),
    .guard_acquire  (guard_acquire),
    .guard_residual (guard_residual),
    .guard_floor    (guard_floor),
    .guard_oob_power(guard_oob_power)
);
