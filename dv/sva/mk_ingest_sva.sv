// =============================================================================
// mk_ingest_sva.sv : zeroing and reserved export assertions
// =============================================================================

module mk_ingest_sva (
    clk,
    rst_n,
    m_code_data,
    m_code_tag,
    res_slot_valid,
    res_slot_lane,
    res_blk_valid
);

  `include "mk_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [191:0] m_code_data;
  input logic [TAG_W-1:0] m_code_tag;
  input logic [2:0] res_slot_valid;
  input logic [11:0] res_slot_lane;
  input logic res_blk_valid;

  // ---------------------------------------------------------------------------
  // Zeroed lanes
  // ---------------------------------------------------------------------------
  logic zero_ok;

  always_comb begin
    zero_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if ((!m_code_tag[TAG_VALID] || m_code_tag[TAG_RES_LSB+lane]) && m_code_data[12*lane+:12] != 12'h0)
        zero_ok = 1'b0;
    end
  end

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) zero_ok)
  else $error("reserved lane or invalid block not zero");

  // ---------------------------------------------------------------------------
  // Reserved export
  // ---------------------------------------------------------------------------
  logic slots_ok;

  always_comb begin
    slots_ok = 1'b1;
    for (int slot = 0; slot < 3; slot++) begin
      if (res_slot_valid[slot] && !m_code_tag[TAG_RES_LSB+res_slot_lane[4*slot+:4]])
        slots_ok = 1'b0;
    end
    if (res_slot_valid[1] && res_slot_lane[7:4] <= res_slot_lane[3:0]) slots_ok = 1'b0;
    if (res_slot_valid[2] && res_slot_lane[11:8] <= res_slot_lane[7:4]) slots_ok = 1'b0;
  end

  a_slots_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) slots_ok)
  else $error("exported slot is not a reserved lane of the block, or out of order");

  a_blk_valid_tag :
  assert property (@(posedge clk) disable iff (!rst_n) res_blk_valid == m_code_tag[TAG_VALID])
  else $error("export block valid differs from the tag");

endmodule

bind mk_ingest mk_ingest_sva u_mk_ingest_sva (.*);
