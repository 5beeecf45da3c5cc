// =============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 64x64 register file
// =============================================================================

module fakeregfile_64x64 (
    rdata_out,
    raddr_in,
    ren_in,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    rclk,
    wclk
);

  localparam integer BITS = 64;
  localparam integer WORDS = 64;
  localparam integer ADDR_W = 6;

  output reg [BITS-1:0] rdata_out;
  input wire [ADDR_W-1:0] raddr_in;
  input wire ren_in;
  input wire [BITS-1:0] wdata_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire wen_in;
  input wire [BITS-1:0] wmask_in;
  input wire rclk;
  input wire wclk;

  // Verilog-2005 needs the explicit range.
  // verilog_lint: waive unpacked-dimensions-range-ordering
  reg [BITS-1:0] mem[0:WORDS-1];

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  // A set wmask_in bit writes its data bit.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The Liberty view times rdata_out from the rising rclk edge only, so the
  // word read at an edge is valid for the following cycle. The output is not
  // held: after an edge without ren_in, or a read of the word written at the
  // same edge (wclk tied to rclk), it is undefined. Simulation gives X (a
  // random value under Verilator) and the formal proofs a free value.
`ifdef FORMAL
  wire [BITS-1:0] undefined_word;
`else
  wire [BITS-1:0] undefined_word = {BITS{1'bx}};
`endif

  wire collision = wen_in && (waddr_in == raddr_in);

  always @(posedge rclk) begin
    if (ren_in && !collision) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= undefined_word;
    end
  end

endmodule
