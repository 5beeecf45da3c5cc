// =============================================================================
// mk_calsched_sva.sv : reserved-instant spacing and strobe assertions
// =============================================================================

module mk_calsched_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] cfg_mode,
    input logic [31:0] cfg_ref_freq,
    input logic [15:0] cal_inject,
    input logic [15:0] sched_res_mask,
    input logic [ 2:0] sched_slot_valid,
    input logic [11:0] sched_slot_lane,
    input logic        lead_draining,
    input logic        sequence_hold,
    input logic        ref_error,
    input logic        sched_ref_error,
    input logic        rd_en,
    input logic [ 5:0] rd_addr,
    input logic [ 5:0] wr_ptr_reg,
    input logic [ 5:0] lead_now,
    input logic        entry_valid
);

  localparam int MIN_SPACING = 7;
  localparam int MAX_PER_BLOCK = 3;
  localparam int FAR = 1000;
  localparam logic [1:0] MODE_OFF = 2'd3;
  localparam logic [1:0] MODE_RESET = 2'd0;

  // ---------------------------------------------------------------------------
  // Spacing across blocks
  // ---------------------------------------------------------------------------
  // last_reg is the distance from the first sample of the block back to the
  // last strobed instant, ingest_last_reg the same at mk_ingest, where the
  // blocks are those at the port.
  int   last_reg;
  int   last_next;
  logic spacing_ok;
  int   ingest_last_reg;
  int   ingest_last_next;
  logic ingest_spacing_ok;

  function automatic void mask_spacing(input logic [15:0] mask, input int last, output logic ok,
                                       output int last_next);
    int previous;
    previous = -last;
    ok = 1'b1;
    for (int lane = 0; lane < 16; lane++) begin
      if (mask[lane]) begin
        if (lane - previous < MIN_SPACING) ok = 1'b0;
        previous = lane;
      end
    end
    last_next = (16 - previous > FAR) ? FAR : 16 - previous;
  endfunction

  always_comb begin
    mask_spacing(cal_inject, last_reg, spacing_ok, last_next);
    mask_spacing(sched_res_mask, ingest_last_reg, ingest_spacing_ok, ingest_last_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_reg        <= FAR;
      ingest_last_reg <= FAR;
    end else begin
      last_reg        <= last_next;
      ingest_last_reg <= ingest_last_next;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) spacing_ok)
  else $error("strobed instants closer than %0d samples", MIN_SPACING);

  // A lead decrease holds the sequence, so the stream keeps the spacing too
  a_ingest_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_spacing_ok)
  else $error("reserved instants at mk_ingest closer than %0d samples", MIN_SPACING);

  a_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(cal_inject) <= MAX_PER_BLOCK)
  else $error("more than %0d strobes in one block", MAX_PER_BLOCK);

  // ---------------------------------------------------------------------------
  // Suppression
  // ---------------------------------------------------------------------------
  // The mode in force is the register value of the cycle before, and the
  // reset value in the first cycle after reset.
  logic [1:0] mode_force_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) mode_force_reg <= MODE_RESET;
    else mode_force_reg <= cfg_mode;
  end

  a_off_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mode_force_reg == MODE_OFF |-> cal_inject == 16'h0)
  else $error("strobe while calibration is off");

  a_drain_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) lead_draining |-> cal_inject == 16'h0)
  else $error("strobe while a lead change drains");

  // sequence_hold is formed a cycle ahead, for the cycle it holds
  a_hold_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) sequence_hold |=> lead_draining)
  else $error("sequence held outside a drain");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> cal_inject == 16'h0)
  else $error("strobe while rst_n is low");

  // ---------------------------------------------------------------------------
  // Entries at mk_ingest
  // ---------------------------------------------------------------------------
  // Valid slots name reserved lanes in ascending order, so together with the
  // count they name exactly the reserved lanes.
  logic slots_on_mask;

  always_comb begin
    int previous;
    previous = -1;
    slots_on_mask = 1'b1;
    for (int slot = 0; slot < 3; slot++) begin
      if (sched_slot_valid[slot]) begin
        if (!sched_res_mask[sched_slot_lane[4*slot+:4]]) slots_on_mask = 1'b0;
        if (int'(sched_slot_lane[4*slot+:4]) <= previous) slots_on_mask = 1'b0;
        previous = int'(sched_slot_lane[4*slot+:4]);
      end
    end
  end

  a_slots_match_mask :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      sched_res_mask
  ) == $countones(
      sched_slot_valid
  ))
  else $error("reserved mask and slot count disagree");

  a_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid == 3'b000 || sched_slot_valid == 3'b001 ||
      sched_slot_valid == 3'b011 || sched_slot_valid == 3'b111)
  else $error("slots not filled from slot 0");

  a_slots_on_mask :
  assert property (@(posedge clk) disable iff (!rst_n) slots_on_mask)
  else $error("slot lanes not the reserved lanes in ascending order");

  // ---------------------------------------------------------------------------
  // Delay line RAM
  // ---------------------------------------------------------------------------
  // The macro returns nothing defined for a read of the word being written,
  // and holds no read data past the next clock.
  a_line_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_addr != wr_ptr_reg)
  else $error("delay line read of the word being written");

  a_line_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) lead_now > 6'd1 && entry_valid |-> $past(
      rd_en
  ))
  else $error("delay line entry used without a read in the clock before");

  // ---------------------------------------------------------------------------
  // Reference error
  // ---------------------------------------------------------------------------
  // The band is checked here on the signed step, apart from the unsigned
  // compare of the design. The reset value of REF_FREQ is legal.
  localparam longint BAND_LIMIT = 64'd1717986918;
  localparam int HISTORY = 64;

  function automatic logic outside_band(logic [31:0] ref_freq);
    longint step;
    step = longint'($signed(ref_freq));
    return step > BAND_LIMIT || step < -BAND_LIMIT;
  endfunction

  logic               error_force_reg;
  logic [HISTORY-1:0] error_history_reg;
  logic [  HISTORY:0] error_history;
  logic [        5:0] lead_used_reg;
  logic               entry_used_reg;

  assign error_history = {error_history_reg, ref_error};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_force_reg   <= 1'b0;
      error_history_reg <= '0;
      lead_used_reg     <= 6'd0;
      entry_used_reg    <= 1'b0;
    end else begin
      error_force_reg   <= outside_band(cfg_ref_freq);
      error_history_reg <= error_history[HISTORY-1:0];
      lead_used_reg     <= lead_now;
      entry_used_reg    <= entry_valid;
    end
  end

  a_ref_error_level :
  assert property (@(posedge clk) disable iff (!rst_n) ref_error == error_force_reg)
  else $error("ref_error is not the band check of the REF_FREQ value in force");

  // The entry at mk_ingest carries the error of the inject cycle it was formed
  // for, lead clocks back, and a cleared entry carries none.
  a_error_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ref_error == (entry_used_reg && error_history[{1'b0, lead_used_reg}]))
  else $error("sched_ref_error differs from the error of its inject cycle");

endmodule

bind mk_calsched mk_calsched_sva u_mk_calsched_sva (.*);
