// =============================================================================
// mk_axis_out.v : output skid FIFO and AXI4-Stream master
// =============================================================================

module mk_axis_out (
    clk,
    rst_n,
    s_out_data,
    s_out_tag,
    cmd_discard,
    m_axis_tready,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    fifo_level,
    overflow_inc
);

  `include "mk_defs.vh"

  localparam integer DATA_W = LANES * OUT_W;
  localparam integer BEAT_W = TUSER_W + DATA_W;
  localparam integer RAM_ADDR_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [DATA_W-1:0] s_out_data;
  input wire [TAG_W-1:0] s_out_tag;
  input wire cmd_discard;
  input wire m_axis_tready;
  output wire m_axis_tvalid;
  output wire [DATA_W-1:0] m_axis_tdata;
  output wire [TUSER_W-1:0] m_axis_tuser;
  output wire [FIFO_LEVEL_W-1:0] fifo_level;
  output wire [FIFO_LEVEL_W-1:0] overflow_inc;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Beats leave in the order: offered register, second register, the RAM
  // read in flight, the RAM, the arriving beat. The newest beat of the RAM
  // sits in the write register until the clock after it was accepted.
  reg                     offer_valid_reg;
  reg  [      BEAT_W-1:0] offer_beat_reg;
  reg                     second_valid_reg;
  reg  [      BEAT_W-1:0] second_beat_reg;
  reg                     read_flight_reg;
  reg  [  RAM_ADDR_W-1:0] head_reg;
  reg  [  RAM_ADDR_W-1:0] tail_reg;
  reg  [FIFO_LEVEL_W-1:0] ram_count_reg;
  reg  [FIFO_LEVEL_W-1:0] level_reg;
  reg                     overflow_flag_reg;
  reg                     write_valid_reg;
  reg  [  RAM_ADDR_W-1:0] write_addr_reg;
  reg  [      BEAT_W-1:0] write_beat_reg;

  wire [      BEAT_W-1:0] ram_beat;

  // ---------------------------------------------------------------------------
  // Arriving beat
  // ---------------------------------------------------------------------------
  wire                    in_valid = s_out_tag[TAG_VALID];
  wire [     TUSER_W-1:0] in_user;
  wire                    in_flag;

  assign in_user[TUSER_RECON_LSB+:LANES] = s_out_tag[TAG_RES_LSB+:LANES];
  assign in_user[TUSER_CLIP_LSB+:LANES] = s_out_tag[TAG_CLIP_LSB+:LANES];
  assign in_user[TUSER_OVERFLOW] = in_flag;
  assign in_user[TUSER_WINV] = s_out_tag[TAG_WINV];
  assign in_user[TUSER_EVT_LSB+:TAG_EVT_W] = s_out_tag[TAG_EVT_LSB+:TAG_EVT_W];
  assign in_user[TUSER_W-1:TUSER_EVT_LSB+TAG_EVT_W] =
      {(TUSER_W - TUSER_EVT_LSB - TAG_EVT_W) {1'b0}};

  wire [BEAT_W-1:0] in_beat = {in_user, s_out_data};

  // ---------------------------------------------------------------------------
  // Acceptance, overflow and discard
  // ---------------------------------------------------------------------------
  wire pop = offer_valid_reg && m_axis_tready;
  wire overflow = in_valid && (level_reg == FIFO_DEPTH[FIFO_LEVEL_W-1:0]) && !pop;
  wire discard = overflow || cmd_discard;
  wire write_in = in_valid && !overflow;
  wire [FIFO_LEVEL_W-1:0] held_behind = level_reg - {{(FIFO_LEVEL_W - 1) {1'b0}}, offer_valid_reg};
  wire [FIFO_LEVEL_W-1:0] discard_count = discard ? held_behind : {FIFO_LEVEL_W{1'b0}};
  wire dropped_any = discard && (held_behind != 0 || overflow);

  assign in_flag = overflow_flag_reg || dropped_any;

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  wire keep_offer = offer_valid_reg && !pop;
  wire keep_second = second_valid_reg && !discard;
  wire keep_read = read_flight_reg && !discard;
  wire ram_empty = discard || (ram_count_reg == 0);
  wire [1:0] kept = {1'b0, keep_offer} + {1'b0, keep_second} + {1'b0, keep_read};
  wire in_to_regs = write_in && ram_empty && (kept < 2'd2);
  wire in_to_ram = write_in && !in_to_regs;
  wire [1:0] regs_after = kept + {1'b0, in_to_regs};
  wire take_head = !ram_empty && (regs_after < 2'd2);

  // The RAM head written in the last clock is still on its way into the
  // macro, and a read of that word returns nothing defined, so it is taken
  // from the write register instead.
  wire head_in_write = write_valid_reg && (head_reg == write_addr_reg);
  wire forward = take_head && head_in_write;
  wire issue_read = take_head && !head_in_write;
  wire fill = in_to_regs || forward;
  wire [BEAT_W-1:0] fill_beat = forward ? write_beat_reg : in_beat;

  reg offer_valid_next;
  reg [BEAT_W-1:0] offer_beat_next;
  reg second_valid_next;
  reg [BEAT_W-1:0] second_beat_next;

  always @(*) begin
    offer_valid_next  = 1'b1;
    offer_beat_next   = offer_beat_reg;
    second_valid_next = 1'b0;
    second_beat_next  = second_beat_reg;
    if (keep_offer) begin
      if (keep_second) begin
        second_valid_next = 1'b1;
      end else if (keep_read) begin
        second_valid_next = 1'b1;
        second_beat_next  = ram_beat;
      end else if (fill) begin
        second_valid_next = 1'b1;
        second_beat_next  = fill_beat;
      end
    end else if (keep_second) begin
      // A read is issued only when at most one register stays full, so none
      // is in flight while the second register holds a beat.
      offer_beat_next = second_beat_reg;
      if (fill) begin
        second_valid_next = 1'b1;
        second_beat_next  = fill_beat;
      end
    end else if (keep_read) begin
      offer_beat_next = ram_beat;
      if (fill) begin
        second_valid_next = 1'b1;
        second_beat_next  = fill_beat;
      end
    end else if (fill) begin
      offer_beat_next = fill_beat;
    end else begin
      offer_valid_next = 1'b0;
    end
  end

  // TUSER of the offer register is reset, so the port is known from reset to
  // the first beat. TDATA and the second register need no reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_beat_reg[BEAT_W-1:DATA_W] <= {TUSER_W{1'b0}};
    end else begin
      offer_beat_reg[BEAT_W-1:DATA_W] <= offer_beat_next[BEAT_W-1:DATA_W];
    end
    offer_beat_reg[DATA_W-1:0] <= offer_beat_next[DATA_W-1:0];
    second_beat_reg            <= second_beat_next;
  end

  // ---------------------------------------------------------------------------
  // RAM pointers and counts
  // ---------------------------------------------------------------------------
  wire [FIFO_LEVEL_W-1:0] level_kept = discard ? {{(FIFO_LEVEL_W - 1) {1'b0}}, keep_offer}
                                               : level_reg - {{(FIFO_LEVEL_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg   <= 1'b0;
      second_valid_reg  <= 1'b0;
      read_flight_reg   <= 1'b0;
      head_reg          <= {RAM_ADDR_W{1'b0}};
      tail_reg          <= {RAM_ADDR_W{1'b0}};
      ram_count_reg     <= {FIFO_LEVEL_W{1'b0}};
      level_reg         <= {FIFO_LEVEL_W{1'b0}};
      overflow_flag_reg <= 1'b0;
      write_valid_reg   <= 1'b0;
    end else begin
      offer_valid_reg  <= offer_valid_next;
      second_valid_reg <= second_valid_next;
      read_flight_reg  <= issue_read;
      level_reg        <= level_kept + {{(FIFO_LEVEL_W - 1) {1'b0}}, write_in};
      write_valid_reg  <= in_to_ram;

      if (discard) begin
        head_reg      <= tail_reg;
        ram_count_reg <= {FIFO_LEVEL_W{1'b0}};
      end else begin
        if (take_head) begin
          head_reg <= head_reg + 1'b1;
        end
        if (in_to_ram) begin
          tail_reg <= tail_reg + 1'b1;
        end
        ram_count_reg <= ram_count_reg + {{(FIFO_LEVEL_W - 1) {1'b0}}, in_to_ram}
                                       - {{(FIFO_LEVEL_W - 1) {1'b0}}, take_head};
      end

      if (write_in) begin
        overflow_flag_reg <= 1'b0;
      end else if (dropped_any) begin
        overflow_flag_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM write register
  // ---------------------------------------------------------------------------
  // Every macro write pin is driven from a flop of this unit, because the
  // ports arrive too early for the 50 ps hold of the macro once the clock
  // tree delays its clock pins. A dead word may be written after a discard.
  // Keep the load enable, because its multiplexer delays the port-to-flop
  // path, and without it the hold repair of the clock tree step runs out of
  // buffers.
  always @(posedge clk) begin
    if (in_to_ram) begin
      write_addr_reg <= tail_reg;
      write_beat_reg <= in_beat;
    end
  end

  mk_ram_1r1w #(
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_valid_reg),
      .wr_addr(write_addr_reg),
      .wr_data(write_beat_reg),
      .rd_en  (issue_read),
      .rd_addr(head_reg),
      .rd_data(ram_beat)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign m_axis_tvalid = offer_valid_reg && rst_n;
  assign m_axis_tdata  = offer_beat_reg[DATA_W-1:0];
  assign m_axis_tuser  = offer_beat_reg[BEAT_W-1:DATA_W];
  assign fifo_level    = level_reg;
  assign overflow_inc  = discard_count + {{(FIFO_LEVEL_W - 1) {1'b0}}, overflow};

endmodule
