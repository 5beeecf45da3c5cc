// =============================================================================
// tb_pkg.sv : top-level testbench classes
// =============================================================================

`timescale 1ns / 1ps

package tb_pkg;

  `include "mk_defs.vh"

  localparam real PI = 3.14159265358979323846;
  localparam real TWO_POW_32 = 4294967296.0;
  localparam int HISTORY = 512;  // cycles of strobe history kept by the plant

  // Reference configuration error
  localparam int STATUS_REF_ERROR_BIT = 11;
  localparam int IRQ_REF_ERROR_BIT = 8;
  localparam bit [31:0] IRQ_ENABLE_MASK = 32'h0000_01FF;
  localparam bit [31:0] REF_BAND_HIGH = 32'h6666_6666;  // largest legal positive step
  localparam bit [31:0] REF_BAND_LOW = 32'h9999_999A;  // smallest legal negative step

  // Largest legal merged words of MU and TRIM_AMP
  localparam bit [31:0] MU_WRITE_LIMIT = 32'h0001_FFFF;
  localparam bit [31:0] TRIM_AMP_WRITE_LIMIT = 32'h0001_45A2;

  // Reference terms at the 23-bit limit, counted by tb_ref_probe
  longint ref_term_high[4];
  longint ref_term_low[4];

  // Watchdog schedule and out-of-band flag seen by tb_guard_probe, in block
  // cycles from the end of the last reset
  longint gp_cycle;
  longint gp_wcnt;
  bit gp_first = 1;
  longint gp_diverge_at = -2;
  longint gp_decided_at = -10;
  longint gp_clean_at = -10;
  longint gp_candidate = -1;  // capture cycle of the candidate copy
  longint gp_good = -1;  // capture cycle of the last good copy
  int gp_capture[longint];  // 1 arming cycle, 2 clean window end
  bit [383:0] gp_capture_alpha[longint];  // alpha of the active bank in that cycle
  longint gp_flip[$];  // first cycle with the new bank active
  bit gp_flip_bank[$];
  bit [383:0] gp_flip_alpha[$];
  longint gp_load[$];  // cycle L of each rollback load
  longint gp_load_capture[$];  // capture cycle of the copy loaded
  longint gp_decisions;
  longint gp_consecutive;  // decisions in the armed cycle after a decision
  longint gp_divergences;
  longint gp_diverge_after_clean;
  longint gp_window1_divergences;
  longint gp_window1_floor_moves;
  longint gp_mult_at_decision;  // decisions in the first cycle of a new WDOG_MULT
  longint gp_window_at_decision;  // decisions in the first cycle of a new WDOG_WINDOW
  longint gp_thresh_changes;
  longint gp_thresh_while_fold;  // OOB_THRESH changes while OOB is set and P <= OOB_THRESH
  longint gp_thresh_zero_while_fold;
  longint gp_oob_toggles;
  int gp_errors;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  `include "tb_rng.svh"
  `include "tb_converter.svh"
  `include "tb_calpath.svh"
  `include "tb_apb.svh"
  `include "tb_axis.svh"
  `include "tb_recorder.svh"
  `include "tb_shadow.svh"
  `include "tb_scoreboard.svh"
  `include "tb_env.svh"

endpackage
