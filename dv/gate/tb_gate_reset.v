// =============================================================================
// tb_gate_reset.v : X-start reset check of one unit netlist
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam integer PERIOD = 10;
  localparam integer MAX_REPORTS = 40;

  // Input phases
  localparam integer PHASE_START = 0;
  localparam integer PHASE_RESET = 1;
  localparam integer PHASE_RUN = 2;

  // Strobes stay low for this many cycles after reset, so that a sticky bit
  // left unknown is read before an event sets it.
  localparam integer QUIET_CYCLES = 256;

  reg     clk;
  reg     rst_n;
  reg     first_drive;
  integer seed;
  integer errors;
  integer reports;
  integer unknown_probes;
  integer hold_samples;
  integer cycle;

  // ---------------------------------------------------------------------------
  // Probe of one output
  // ---------------------------------------------------------------------------
  // Each probe passes the XOR reduction of its port or bit group, which is X
  // when any bit is X or Z.
  task probe;
    input [8*160-1:0] name;
    input parity;
    begin
      if (parity === 1'bx) begin
        unknown_probes = unknown_probes + 1;
        if (cycle >= 0) begin
          errors = errors + 1;
          if (reports < MAX_REPORTS) begin
            $display("ERROR: %0s unknown in cycle %0d after reset", name, cycle);
            reports = reports + 1;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Hold of an output that another unit takes as a late valid
  // ---------------------------------------------------------------------------
  // The consumer's row holds its valid input low through reset and the first
  // cycles after it, so the output must be exactly 0 there, neither high nor
  // unknown.
  task hold_probe;
    input [8*160-1:0] name;
    input [8*160-1:0] consumer;
    input integer cycles;
    input any_high;
    begin
      hold_samples = hold_samples + 1;
      if (any_high !== 1'b0) begin
        errors = errors + 1;
        if (reports < MAX_REPORTS && cycle < 0) begin
          $display("ERROR: %0s %0s during reset, but %0s is held low for %0d cycles after it",
                   name, any_high === 1'b1 ? "high" : "not low", consumer, cycles);
        end else if (reports < MAX_REPORTS) begin
          $display("ERROR: %0s %0s in cycle %0d after reset, but %0s is held low for %0d cycles",
                   name, any_high === 1'b1 ? "high" : "not low", cycle, consumer, cycles);
        end
        reports = reports + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  // gate_unit.vh is written by dv/gate/gate.py from dv/gate/reset_ports.txt
  // and the netlist.
  `include "gate_unit.vh"

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  integer reset_cycles;
  integer check_cycles;
  integer edge_count;
  integer total_edges;
  integer start_unknown;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    reports = 0;
    hold_samples = 0;
    cycle = -1;
    first_drive = 1'b1;
    init_unit;
    if (check_cycles < 1 || reset_cycles < 1) begin
      $display("ERROR: reset_cycles %0d and check_cycles %0d must both be set", reset_cycles,
               check_cycles);
      errors = errors + 1;
    end
    if (check_cycles < HOLD_CYCLES) begin
      $display("ERROR: %0d cycles checked, fewer than the hold of %0d cycles", check_cycles,
               HOLD_CYCLES);
      errors = errors + 1;
    end

    clk   = 1'b0;
    rst_n = 1'b0;
    drive_inputs(PHASE_START);

    // The flops of the cell models and the macro words start unknown. A run
    // in which no output or some reset flop is known before the first edge
    // proves nothing.
    #(PERIOD / 2 - 2);
    unknown_probes = 0;
    probe_all;
    start_unknown = unknown_probes;
    if (start_unknown == 0) begin
      $display("ERROR: no probe is unknown before the first clock edge, so the start is not X");
      errors = errors + 1;
    end
    unknown_probes = 0;
    probe_state;
    if (unknown_probes != STATE_PROBES) begin
      $display("ERROR: %0d of %0d reset flops are known before the first clock edge",
               STATE_PROBES - unknown_probes, STATE_PROBES);
      errors = errors + 1;
    end

    // Inputs from other units are unknown until the first edge resets their
    // sources. Top-level inputs stay unknown through the reset, because the
    // block ignores them there.
    total_edges = reset_cycles + check_cycles;
    for (edge_count = 0; edge_count < total_edges; edge_count = edge_count + 1) begin
      #2 clk = 1'b1;
      #1;
      if (edge_count == reset_cycles - 1) rst_n = 1'b1;
      if (edge_count >= reset_cycles - 1) cycle = edge_count - reset_cycles + 1;
      drive_inputs(rst_n ? PHASE_RUN : PHASE_RESET);
      first_drive = 1'b0;
      #(PERIOD / 2 - 1) clk = 1'b0;
      #(PERIOD / 2 - 2);
      probe_holds;
      if (edge_count >= reset_cycles - 1) begin
        unknown_probes = 0;
        probe_all;

        // Reset flops are checked only as reset ends, because some of them
        // load data registers, which are not reset, in the next cycles.
        if (cycle == 0) probe_state;
      end
    end

    if (USES_APB && apb_reads == 0) begin
      $display("ERROR: no APB read completed");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $write("TEST PASSED: %0d cycles, %0d of %0d probes X at the start, %0d reset flops, ",
             check_cycles, start_unknown, PROBES, STATE_PROBES);
      $display("%0d reads, %0d hold samples", apb_reads, hold_samples);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
