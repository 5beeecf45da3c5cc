// =============================================================================
// mk_axis_out_sva.sv : AXI4-Stream and skid FIFO assertions
// =============================================================================

module mk_axis_out_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [255:0] m_axis_tdata,
    input logic [ 39:0] m_axis_tuser,
    input logic [  6:0] fifo_level,
    input logic [  6:0] ram_count_reg,
    input logic         offer_valid_reg,
    input logic         second_valid_reg,
    input logic         read_flight_reg,
    input logic         in_to_ram,
    input logic         issue_read,
    input logic         take_head,
    input logic         forward,
    input logic         write_valid_reg,
    input logic [  5:0] write_addr_reg,
    input logic         write_in,
    input logic         pop,
    input logic         discard,
    input logic [  5:0] head_reg,
    input logic [  5:0] tail_reg
);

  localparam logic [6:0] FIFO_DEPTH = 7'd64;
  localparam logic [6:0] RAM_DEPTH = 7'd64;

  // ---------------------------------------------------------------------------
  // AXI4-Stream master rules
  // ---------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("tvalid withdrawn before tready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ))
  else $error("payload changed while stalled");

  a_tuser_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser[39:38] == 2'b00)
  else $error("reserved TUSER bits set");

  // ---------------------------------------------------------------------------
  // FIFO bookkeeping
  // ---------------------------------------------------------------------------
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= FIFO_DEPTH)
  else $error("level %0d above depth", fifo_level);

  a_level_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_level == 7'(offer_valid_reg) + 7'(second_valid_reg) + 7'(read_flight_reg) + ram_count_reg)
  else $error("level does not match the held beats");

  a_offer_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_level != 0) |-> m_axis_tvalid)
  else $error("beats held but none offered");

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) take_head |-> ram_count_reg != 0)
  else $error("RAM head taken while empty");

  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_to_ram |-> ram_count_reg < RAM_DEPTH)
  else $error("RAM write while full");

  a_no_write_over_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_in && (fifo_level == FIFO_DEPTH) |-> pop || discard)
  else $error("beat written into a full FIFO");

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_flight_reg |-> !second_valid_reg)
  else $error("RAM read lands while the second register is full");

  // ---------------------------------------------------------------------------
  // Registered RAM write
  // ---------------------------------------------------------------------------
  a_write_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_to_ram |=> write_valid_reg)
  else $error("beat taken into the RAM but not written");

  a_write_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_reg |-> write_addr_reg + 6'd1 == tail_reg)
  else $error("RAM write address is not the word behind the tail");

  // The macro returns nothing defined for a read of the word being written.
  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_read && write_valid_reg |-> head_reg != write_addr_reg)
  else $error("RAM read of the word being written");

  a_forward_last :
  assert property (@(posedge clk) disable iff (!rst_n) forward |-> ram_count_reg == 7'd1)
  else $error("beat forwarded from the write register with older beats in the RAM");

endmodule

bind mk_axis_out mk_axis_out_sva u_mk_axis_out_sva (.*);
