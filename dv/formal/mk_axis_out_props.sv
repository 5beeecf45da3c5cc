// =============================================================================
// mk_axis_out_props.sv : formal properties of the output FIFO
// =============================================================================

module mk_axis_out_props (
    clk,
    rst_n,
    s_out_data,
    s_out_tag,
    cmd_discard,
    m_axis_tready,
    pick_first,
    pick_second
);

  `include "mk_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [255:0] s_out_data;
  input logic [TAG_W-1:0] s_out_tag;
  input logic cmd_discard;
  input logic m_axis_tready;
  input logic pick_first;
  input logic pick_second;

  localparam int DATA_W = LANES * OUT_W;
  localparam int BEAT_W = TUSER_W + DATA_W;
  localparam logic [6:0] DEPTH = 7'(FIFO_DEPTH);

  localparam logic [1:0] TRACK_IDLE = 2'd0;
  localparam logic [1:0] TRACK_HELD = 2'd1;
  localparam logic [1:0] TRACK_LEFT = 2'd2;
  localparam logic [1:0] TRACK_DROPPED = 2'd3;

  logic               m_axis_tvalid;
  logic [ DATA_W-1:0] m_axis_tdata;
  logic [TUSER_W-1:0] m_axis_tuser;
  logic [        6:0] fifo_level;
  logic [        6:0] overflow_inc;

  mk_axis_out u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_out_data   (s_out_data),
      .s_out_tag    (s_out_tag),
      .cmd_discard  (cmd_discard),
      .m_axis_tready(m_axis_tready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .fifo_level   (fifo_level),
      .overflow_inc (overflow_inc)
  );

  // Reset in the first cycle, then anywhere
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Reference model of the interface specification, section 5.1
  // ---------------------------------------------------------------------------
  logic [6:0] model_level_reg;
  logic model_flag_reg;

  wire in_valid = s_out_tag[TAG_VALID];
  wire pop = m_axis_tvalid && m_axis_tready;
  wire offered = model_level_reg != 7'd0;
  wire overflow = in_valid && (model_level_reg == DEPTH) && !pop;
  wire discard = overflow || cmd_discard;
  wire write = in_valid && !overflow;
  wire [6:0] behind = model_level_reg - 7'(offered);
  wire [6:0] dropped = (discard ? behind : 7'd0) + 7'(overflow);
  wire [6:0] kept = discard ? 7'(offered && !pop) : model_level_reg - 7'(pop);
  wire in_flag = model_flag_reg || (dropped != 7'd0);

  wire [TUSER_W-1:0] in_user = {
    2'b00,
    s_out_tag[TAG_EVT_LSB+:TAG_EVT_W],
    s_out_tag[TAG_WINV],
    in_flag,
    s_out_tag[TAG_CLIP_LSB+:LANES],
    s_out_tag[TAG_RES_LSB+:LANES]
  };
  wire [BEAT_W-1:0] in_beat = {in_user, s_out_data};
  wire [BEAT_W-1:0] out_beat = {m_axis_tuser, m_axis_tdata};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_level_reg <= 7'd0;
      model_flag_reg  <= 1'b0;
    end else begin
      model_level_reg <= kept + 7'(write);
      model_flag_reg  <= !write && in_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Two tracked beats
  // ---------------------------------------------------------------------------
  // The solver picks any two written beats. The position of a tracked beat is
  // the number of beats ahead of it, so it must be offered at position 0.
  logic [1:0] first_state_reg;
  logic [6:0] first_pos_reg;
  logic [BEAT_W-1:0] first_beat_reg;
  logic [1:0] second_state_reg;
  logic [6:0] second_pos_reg;
  logic [BEAT_W-1:0] second_beat_reg;

  wire first_take = (first_state_reg == TRACK_IDLE) && pick_first && write;
  wire second_take = (second_state_reg == TRACK_IDLE) && (first_state_reg != TRACK_IDLE) &&
      !first_take && pick_second && write;

  function automatic logic [1:0] track_state(input logic [1:0] state, input logic [6:0] pos);
    if (state != TRACK_HELD) return state;
    if (pop && pos == 7'd0) return TRACK_LEFT;
    if (discard && !(pos == 7'd0 && !pop)) return TRACK_DROPPED;
    return TRACK_HELD;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_state_reg  <= TRACK_IDLE;
      second_state_reg <= TRACK_IDLE;
    end else begin
      first_state_reg  <= first_take ? TRACK_HELD : track_state(first_state_reg, first_pos_reg);
      second_state_reg <= second_take ? TRACK_HELD : track_state(second_state_reg, second_pos_reg);
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      first_pos_reg  <= kept;
      first_beat_reg <= in_beat;
    end else if (pop && first_pos_reg != 7'd0) begin
      first_pos_reg <= first_pos_reg - 7'd1;
    end
    if (second_take) begin
      second_pos_reg  <= kept;
      second_beat_reg <= in_beat;
    end else if (pop && second_pos_reg != 7'd0) begin
      second_pos_reg <= second_pos_reg - 7'd1;
    end
  end

  wire first_held = first_state_reg == TRACK_HELD;
  wire second_held = second_state_reg == TRACK_HELD;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic past_valid_reg = 1'b0;
  logic past_stall_reg;
  logic past_empty_write_reg;
  logic [BEAT_W-1:0] past_out_reg;
  logic [BEAT_W-1:0] past_in_reg;

  always_ff @(posedge clk) begin
    past_valid_reg       <= rst_n;
    past_stall_reg       <= m_axis_tvalid && !m_axis_tready;
    past_empty_write_reg <= write && (kept == 7'd0);
    past_out_reg         <= out_beat;
    past_in_reg          <= in_beat;
  end

  wire checking = rst_n && past_valid_reg;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      // AXI4-Stream: valid held and payload stable until accepted
      p_valid_held : assert (!past_stall_reg || m_axis_tvalid);
      p_payload_stable : assert (!past_stall_reg || out_beat == past_out_reg);

      // Fixed one-clock latency through an empty FIFO
      p_empty_latency :
      assert (!past_empty_write_reg || (m_axis_tvalid && out_beat == past_in_reg));
    end

    if (rst_n) begin
      p_level_bound : assert (fifo_level <= DEPTH);
      p_level_model : assert (fifo_level == model_level_reg);
      p_valid_model : assert (m_axis_tvalid == offered);
      p_drop_count : assert (overflow_inc == dropped);

      // A tracked beat leaves at position 0 with its data intact
      p_first_intact :
      assert (!(first_held && first_pos_reg == 7'd0) ||
                               (m_axis_tvalid && out_beat == first_beat_reg));
      p_second_intact :
      assert (!(second_held && second_pos_reg == 7'd0) ||
                                (m_axis_tvalid && out_beat == second_beat_reg));

      // Order: the earlier beat leaves first
      p_order : assert (!(second_held && second_pos_reg == 7'd0 && pop) || !first_held);
      p_order_pos : assert (!(first_held && second_held) || first_pos_reg < second_pos_reg);
      p_first_inside : assert (!first_held || first_pos_reg < model_level_reg);
      p_second_inside : assert (!second_held || second_pos_reg < model_level_reg);

      // No macro read of the word being written, whose data is undefined
      p_no_collision :
      assert (!(u_dut.issue_read && u_dut.write_valid_reg &&
                u_dut.head_reg == u_dut.write_addr_reg));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_order :
      cover (second_held && second_pos_reg == 7'd0 && pop && first_state_reg == TRACK_LEFT);
      c_kept_over_discard :
      cover (first_held && first_pos_reg == 7'd0 && !pop && cmd_discard && model_level_reg > 7'd2);
      c_dropped : cover (first_state_reg == TRACK_DROPPED && second_held);
      c_forward : cover (u_dut.forward && first_held && first_pos_reg == 7'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // These tie the RTL state to the model so that k-induction closes. Each is
  // a true invariant of the design, checked like the properties above.
  wire [6:0] regs_held = 7'(u_dut.offer_valid_reg) + 7'(u_dut.second_valid_reg) +
      7'(u_dut.read_flight_reg);
  wire [5:0] ram_span = u_dut.tail_reg - u_dut.head_reg;

  // RAM word at an address, from the five 64-bit macros of the wrapper
  function automatic logic [BEAT_W-1:0] ram_word(input logic [5:0] addr);
    logic [319:0] tiles;
    tiles = {
      u_dut.u_ram.g_tile[4].u_macro.mem[addr],
      u_dut.u_ram.g_tile[3].u_macro.mem[addr],
      u_dut.u_ram.g_tile[2].u_macro.mem[addr],
      u_dut.u_ram.g_tile[1].u_macro.mem[addr],
      u_dut.u_ram.g_tile[0].u_macro.mem[addr]
    };
    return tiles[BEAT_W-1:0];
  endfunction

  function automatic logic beat_at(input logic [6:0] pos, input logic [BEAT_W-1:0] beat);
    logic [6:0] ram_pos;
    logic [5:0] addr;
    ram_pos = pos - regs_held;
    addr    = u_dut.head_reg + ram_pos[5:0];
    if (pos == 7'd0) return u_dut.offer_valid_reg && u_dut.offer_beat_reg == beat;
    if (pos == 7'd1 && u_dut.second_valid_reg) return u_dut.second_beat_reg == beat;
    if (pos < regs_held) return u_dut.ram_beat == beat;
    if (u_dut.write_valid_reg && addr == u_dut.write_addr_reg) return u_dut.write_beat_reg == beat;
    return ram_word(addr) == beat;
  endfunction

  always_comb begin
    if (rst_n) begin
      h_level_sum : assert (model_level_reg == regs_held + u_dut.ram_count_reg);
      h_ram_count : assert (u_dut.ram_count_reg <= DEPTH);
      h_ram_span : assert (ram_span == u_dut.ram_count_reg[5:0]);
      h_offer_first : assert (u_dut.offer_valid_reg || regs_held == 7'd0);
      h_flight_room : assert (!u_dut.read_flight_reg || !u_dut.second_valid_reg);
      h_ram_behind : assert (u_dut.ram_count_reg == 7'd0 || regs_held == 7'd2);
      h_write_tail :
      assert (!u_dut.write_valid_reg || u_dut.write_addr_reg + 6'd1 == u_dut.tail_reg);
      h_write_live : assert (!u_dut.write_valid_reg || u_dut.ram_count_reg != 7'd0);
      h_flag : assert (u_dut.overflow_flag_reg == model_flag_reg);
      h_first_where : assert (!first_held || beat_at(first_pos_reg, first_beat_reg));
      h_second_where : assert (!second_held || beat_at(second_pos_reg, second_beat_reg));
      h_second_after : assert (!second_held || first_state_reg != TRACK_IDLE);
    end
  end

endmodule
