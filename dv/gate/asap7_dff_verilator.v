// =============================================================================
// asap7_dff_verilator.v : ASAP7 flop model for Verilator gate runs
// =============================================================================

`timescale 1ns / 10ps

// The flop primitive of the PDK is mis-scheduled under Verilator 5.052: with
// the mk_pbank netlist some flops take the value their input gets at the same
// clock edge, which Icarus does not do with the same netlist. Gate runs in
// that simulator therefore use this model of the one flop cell of the
// netlists, and Icarus keeps the PDK file.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
