// =============================================================================
// mk_ram_1r1w.v : 64-word 1R1W RAM on ASAP7 register file macros
// =============================================================================

module mk_ram_1r1w #(
    parameter integer WIDTH = 64
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  localparam integer ADDR_W = 6;
  localparam integer MACRO_W = 64;
  localparam integer TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer TILED_W = TILES * MACRO_W;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  // ---------------------------------------------------------------------------
  // Width tiling
  // ---------------------------------------------------------------------------
  // The word is split over fakeregfile_64x64 macros side by side, and the
  // columns past WIDTH are written with zeros and never read. Read data
  // arrives the cycle after rd_en and is not held, and a read of the word
  // written in the same cycle returns nothing defined. Callers use the data
  // only in that cycle and never read the word being written.
  wire [TILED_W-1:0] wr_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TILED_W-1:0] rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_word[WIDTH-1:0] = wr_data;

  generate
    if (TILED_W > WIDTH) begin : g_pad
      assign wr_word[TILED_W-1:WIDTH] = {(TILED_W - WIDTH) {1'b0}};
    end
  endgenerate

  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rdata_out(rd_word[tile*MACRO_W+:MACRO_W]),
          .raddr_in (rd_addr),
          .ren_in   (rd_en),
          .wdata_in (wr_word[tile*MACRO_W+:MACRO_W]),
          .waddr_in (wr_addr),
          .wen_in   (wr_en),
          .wmask_in ({MACRO_W{1'b1}}),
          .rclk     (clk),
          .wclk     (clk)
      );
    end
  endgenerate

  assign rd_data = rd_word[WIDTH-1:0];

endmodule
