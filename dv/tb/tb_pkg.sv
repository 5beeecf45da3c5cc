// =============================================================================
// tb_pkg.sv : top-level testbench classes
// =============================================================================

`timescale 1ns / 1ps

package tb_pkg;

  `include "mk_defs.vh"

  localparam real PI = 3.14159265358979323846;
  localparam real TWO_POW_32 = 4294967296.0;
  localparam int HISTORY = 512;  // cycles of strobe history kept by the plant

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
