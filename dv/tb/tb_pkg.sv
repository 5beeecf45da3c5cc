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
