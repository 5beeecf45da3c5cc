// =============================================================================
// mk_ram_1r1w.v : one-read one-write synchronous RAM wrapper
// =============================================================================

module mk_ram_1r1w #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Behavioural array
  // ---------------------------------------------------------------------------
  // Read data is registered. Callers use it only in the cycle after rd_en and
  // never read the address written in the same cycle, so a macro that neither
  // holds its output nor forwards a write can replace the array.
  // Verilog-2005 needs the explicit range.
  // verilog_lint: waive unpacked-dimensions-range-ordering
  reg [WIDTH-1:0] mem         [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
