// =============================================================================
// mk_calsched_sva_extra.sv : lead delay line and drain assertions
// =============================================================================

module mk_calsched_sva_extra (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] cfg_lead,
    input logic [ 1:0] cfg_mode,
    input logic [15:0] cal_inject,
    input logic [15:0] sched_res_mask,
    input logic [ 2:0] sched_slot_valid,
    input logic [11:0] sched_slot_lane,
    input logic        lead_draining,
    input logic [ 5:0] msigma_reg,
    input logic [ 5:0] dist_reg,
    input logic [ 6:0] since_reg
);

  // ---------------------------------------------------------------------------
  // Lead model of the datapath contract, section 4.2
  // ---------------------------------------------------------------------------
  // Settings in force for a cycle are the inputs of the cycle before.
  logic [5:0] lead_force_reg;
  logic       off_force_reg;
  logic [5:0] lead_reg;
  logic [5:0] pending_reg;
  logic       drain_reg;
  logic [5:0] remain_reg;

  wire        drain_end = drain_reg && remain_reg == 6'd0;
  wire        drain_busy = drain_reg && remain_reg != 6'd0;
  wire  [5:0] lead_base = drain_end ? pending_reg : lead_reg;
  wire        lead_change = !drain_busy && lead_force_reg != lead_base;
  wire        drain_start = lead_change && lead_base != 6'd0;
  wire        lead_jump = lead_change && lead_base == 6'd0;
  wire        suppress = drain_start || drain_busy || off_force_reg;
  wire  [5:0] lead_now = lead_jump ? lead_force_reg : lead_base;

  // A decrease by D holds the sequence in cycles c to c+D-1 of its drain.
  // held_left_reg counts the held cycles after the current one.
  logic [5:0] held_left_reg;

  wire        lead_fall = drain_start && lead_force_reg < lead_base;
  wire        held = lead_fall || held_left_reg != 6'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_force_reg <= 6'd0;
      off_force_reg  <= 1'b0;
      lead_reg    <= 6'd0;
      pending_reg <= 6'd0;
      drain_reg   <= 1'b0;
      remain_reg  <= 6'd0;
      held_left_reg <= 6'd0;
    end else begin
      lead_force_reg <= cfg_lead;
      off_force_reg <= cfg_mode == 2'd3;
      lead_reg <= lead_now;
      if (drain_start) begin
        drain_reg   <= 1'b1;
        remain_reg  <= lead_base - 6'd1;
        pending_reg <= lead_force_reg;
      end else if (drain_busy) begin
        remain_reg <= remain_reg - 6'd1;
      end else if (drain_end) begin
        drain_reg <= 1'b0;
      end
      if (lead_fall) held_left_reg <= lead_base - lead_force_reg - 6'd1;
      else if (held_left_reg != 6'd0) held_left_reg <= held_left_reg - 6'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected ingest-side mask
  // ---------------------------------------------------------------------------
  // Each strobed cycle is due at the ingest side lead clocks later. Every
  // strobed cycle is tracked, the simulation form of the tracked entry of the
  // formal proof, so a missed entry or one read twice shows as a mismatch.
  logic [15:0] due_mask[64];
  logic [63:0] due_valid;
  logic [5:0] now_reg;

  wire [5:0] due_slot = now_reg + lead_now;
  wire  [15:0] expected = (lead_now == 6'd0 && cal_inject != '0) ? cal_inject :
      due_valid[now_reg] ? due_mask[now_reg] : 16'h0000;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_valid <= '0;
      now_reg   <= 6'd0;
    end else begin
      now_reg            <= now_reg + 6'd1;
      due_valid[now_reg] <= 1'b0;
      if (cal_inject != '0 && lead_now != 6'd0) begin
        due_valid[due_slot] <= 1'b1;
        due_mask[due_slot]  <= cal_inject;
      end
    end
  end

  function automatic logic [2:0] pattern_of(input logic [15:0] mask);
    case ($countones(
        mask
    ))
      0: return 3'b000;
      1: return 3'b001;
      2: return 3'b011;
      default: return 3'b111;
    endcase
  endfunction

  function automatic logic lanes_follow(input logic [15:0] mask, input logic [11:0] lanes);
    int   slot;
    logic ok;
    slot = 0;
    ok   = 1'b1;
    for (int lane = 0; lane < 16; lane++) begin
      if (mask[lane] && slot < 3) begin
        if (lanes[slot*4+:4] != 4'(lane)) ok = 1'b0;
        slot++;
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_mask_due :
  assert property (@(posedge clk) disable iff (!rst_n) sched_res_mask == expected)
  else $error("ingest mask %h, expected %h", sched_res_mask, expected);

  a_slots_follow :
  assert property (@(posedge clk) disable iff (!rst_n) sched_slot_valid == pattern_of(
      sched_res_mask
  ) && lanes_follow(
      sched_res_mask, sched_slot_lane
  ))
  else $error("slots do not follow the ingest mask");

  a_suppressed :
  assert property (@(posedge clk) disable iff (!rst_n) suppress |-> cal_inject == 16'h0000)
  else $error("strobe while suppressed");

  a_held_still :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> $stable(
      msigma_reg
  ) && $stable(
      dist_reg
  ) && $stable(
      since_reg
  ))
  else $error("sequence moved in a held cycle");

  a_draining :
  assert property (@(posedge clk) disable iff (!rst_n) lead_draining == (drain_start || drain_busy))
  else $error("lead_draining does not match the drain");

endmodule

bind mk_calsched mk_calsched_sva_extra u_mk_calsched_sva_extra (.*);
