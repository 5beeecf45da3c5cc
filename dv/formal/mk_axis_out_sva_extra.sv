// =============================================================================
// mk_axis_out_sva_extra.sv : FIFO order and integrity assertions
// =============================================================================

module mk_axis_out_sva_extra (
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

  input logic clk;
  input logic rst_n;
  input logic [255:0] s_out_data;
  input logic [TAG_W-1:0] s_out_tag;
  input logic cmd_discard;
  input logic m_axis_tready;
  input logic m_axis_tvalid;
  input logic [255:0] m_axis_tdata;
  input logic [39:0] m_axis_tuser;
  input logic [6:0] fifo_level;
  input logic [6:0] overflow_inc;

  localparam int DEPTH = 64;
  localparam int BEAT_W = 296;

  // ---------------------------------------------------------------------------
  // Reference queue of the interface specification, section 5.1
  // ---------------------------------------------------------------------------
  // Every written beat is tracked here, which is the simulation form of the
  // two tracked beats of the formal proof.
  logic [BEAT_W-1:0] queue[$];
  logic flag_reg;

  wire in_valid = s_out_tag[TAG_VALID];
  wire pop = m_axis_tvalid && m_axis_tready;
  wire offered = queue.size() != 0;
  wire overflow = in_valid && queue.size() == DEPTH && !pop;
  wire discard = overflow || cmd_discard;
  wire write = in_valid && !overflow;
  wire [6:0] behind = offered ? 7'(queue.size() - 1) : 7'd0;
  wire [6:0] dropped = (discard ? behind : 7'd0) + 7'(overflow);
  wire [6:0] kept = discard ? 7'(offered && !pop) : 7'(queue.size()) - 7'(pop);
  wire in_flag = flag_reg || dropped != 7'd0;
  wire [BEAT_W-1:0] in_beat = {
    2'b00,
    s_out_tag[TAG_EVT_LSB+:TAG_EVT_W],
    s_out_tag[TAG_WINV],
    in_flag,
    s_out_tag[TAG_CLIP_LSB+:LANES],
    s_out_tag[TAG_RES_LSB+:LANES],
    s_out_data
  };
  wire [BEAT_W-1:0] out_beat = {m_axis_tuser, m_axis_tdata};
  wire [BEAT_W-1:0] head = offered ? queue[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      flag_reg <= 1'b0;
    end else begin
      if (pop && offered) void'(queue.pop_front());
      if (discard) begin
        while (queue.size() > 0 && (pop || queue.size() > 1)) void'(queue.pop_back());
      end
      if (write) queue.push_back(in_beat);
      flag_reg <= !write && in_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_level_model :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level == 7'(queue.size()))
  else $error("level %0d, model holds %0d", fifo_level, queue.size());

  a_valid_model :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == offered)
  else $error("tvalid does not match the held beats");

  a_head_intact :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> out_beat == head)
  else $error("offered beat is not the oldest held beat");

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_inc == dropped)
  else $error("overflow_inc %0d, expected %0d", overflow_inc, dropped);

  a_empty_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && kept == 7'd0 |=> m_axis_tvalid && out_beat == $past(
      in_beat
  ))
  else $error("beat into an empty FIFO not offered the next cycle");

endmodule

bind mk_axis_out mk_axis_out_sva_extra u_mk_axis_out_sva_extra (.*);
