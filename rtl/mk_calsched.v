// =============================================================================
// mk_calsched.v : reserved-instant sequencer, inject timing and NCO
// =============================================================================

module mk_calsched (
    clk,
    rst_n,
    cfg_msigma,
    cfg_lead,
    cfg_mode,
    cfg_ref_freq,
    cfg_ref_amp,
    cfg_trim_phase,
    cal_inject,
    cal_dac_word,
    sched_res_mask,
    sched_slot_valid,
    sched_slot_lane,
    sched_slot_phase,
    lead_draining
);

  `include "mk_defs.vh"
  `include "mk_cos_table.vh"

  localparam integer MSIGMA_W = 6;
  localparam integer LEAD_W = 6;
  localparam integer MAX_LEAD = 63;
  localparam integer LINE_DEPTH = 64;
  localparam integer LINE_ADDR_W = 6;
  localparam integer DIST_W = 6;
  localparam integer POS_W = 8;
  localparam integer SINCE_W = 7;
  localparam integer SINCE_MAX = 127;
  localparam integer DRAIN_W = 7;
  localparam integer DAC_SHIFT = 17;
  localparam integer AMP_W = 12;
  localparam integer DAC_PROD_W = AMP_W + 1 + COS_W;
  localparam integer QUARTER = 1024;
  localparam integer COS_AT_ZERO = 131071;
  localparam integer MSIGMA_RESET = 7;

  // Delay line entry: mask, slot valid bits, slot lanes and slot phases
  localparam integer E_MASK_LSB = 0;
  localparam integer E_VALID_LSB = E_MASK_LSB + LANES;
  localparam integer E_LANE_LSB = E_VALID_LSB + MAX_RESERVED;
  localparam integer E_PHASE_LSB = E_LANE_LSB + MAX_RESERVED * LANE_IDX_W;
  localparam integer ENTRY_W = E_PHASE_LSB + MAX_RESERVED * PHASE_W;

  input wire clk;
  input wire rst_n;
  input wire [MSIGMA_W-1:0] cfg_msigma;
  input wire [LEAD_W-1:0] cfg_lead;
  input wire [1:0] cfg_mode;
  input wire [PHASE_W-1:0] cfg_ref_freq;
  input wire [AMP_W-1:0] cfg_ref_amp;
  input wire [PHASE_W-1:0] cfg_trim_phase;
  output wire [LANES-1:0] cal_inject;
  output wire [ADC_W-1:0] cal_dac_word;
  output wire [LANES-1:0] sched_res_mask;
  output wire [MAX_RESERVED-1:0] sched_slot_valid;
  output wire [MAX_RESERVED*LANE_IDX_W-1:0] sched_slot_lane;
  output wire [MAX_RESERVED*PHASE_W-1:0] sched_slot_phase;
  output wire lead_draining;

  // ---------------------------------------------------------------------------
  // NCO and DAC word
  // ---------------------------------------------------------------------------
  // The table lookup for the next phase is done a cycle early, so only the
  // amplitude multiply sits in front of cal_dac_word.
  reg [PHASE_W-1:0] phase_reg;
  reg signed [COS_W-1:0] cos_reg;

  wire [PHASE_W-1:0] phase_next = phase_reg + {cfg_ref_freq[PHASE_W-5:0], 4'b0000};
  // Rounding adds one at the first dropped bit, which then drops as well.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COS_IDX_W:0] phase_round = phase_next[PHASE_W-1-:COS_IDX_W+1] + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COS_IDX_W-1:0] cos_index = phase_round[COS_IDX_W:1];
  wire [1:0] quadrant = cos_index[COS_IDX_W-1-:2];
  wire [COS_IDX_W-3:0] offset = cos_index[COS_IDX_W-3:0];
  wire [COS_IDX_W-2:0] mirror = QUARTER[COS_IDX_W-2:0] - {1'b0, offset};
  wire [COS_IDX_W-2:0] table_index = quadrant[0] ? mirror : {1'b0, offset};
  wire [COS_W-1:0] table_value = cos_quarter(table_index);
  wire [COS_W-1:0] cos_next = (quadrant == 2'd1 || quadrant == 2'd2) ? -table_value : table_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {PHASE_W{1'b0}};
      cos_reg   <= COS_AT_ZERO[COS_W-1:0];
    end else begin
      phase_reg <= phase_next;
      cos_reg   <= cos_next;
    end
  end

  // The word keeps the low ADC_W bits of the rounded product, which wraps for
  // REF_AMP above 2047.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DAC_PROD_W-1:0] dac_product = $signed({1'b0, cfg_ref_amp}) * cos_reg;
  wire signed [DAC_PROD_W-DAC_SHIFT:0] dac_round = dac_product[DAC_PROD_W-1:DAC_SHIFT-1] + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Reserved-instant sequence
  // ---------------------------------------------------------------------------
  // dist_reg is the offset of the pending instant from the first sample of
  // the block, since_reg the distance back to the last instant. since_reg
  // resets far back, so cycle 0 reserves sample 0 whatever MSIGMA holds.
  reg [MSIGMA_W-1:0] msigma_reg;
  reg [DIST_W-1:0] dist_reg;
  reg [SINCE_W-1:0] since_reg;

  wire [POS_W-1:0] msigma = {{(POS_W - MSIGMA_W) {1'b0}}, cfg_msigma};
  wire [POS_W-1:0] since = {{(POS_W - SINCE_W) {1'b0}}, since_reg};
  wire msigma_change = cfg_msigma != msigma_reg;
  wire [POS_W-1:0] restart = (msigma > since) ? msigma - since : {POS_W{1'b0}};
  wire [POS_W-1:0] pos0 = msigma_change ? restart : {{(POS_W - DIST_W) {1'b0}}, dist_reg};
  wire [POS_W-1:0] pos1 = pos0 + msigma;
  wire [POS_W-1:0] pos2 = pos1 + msigma;
  wire [POS_W-1:0] pos3 = pos2 + msigma;
  wire hit0 = pos0 < LANES[POS_W-1:0];
  wire hit1 = pos1 < LANES[POS_W-1:0];
  wire hit2 = pos2 < LANES[POS_W-1:0];
  wire [LANE_IDX_W-1:0] lane0 = pos0[LANE_IDX_W-1:0];
  wire [LANE_IDX_W-1:0] lane1 = pos1[LANE_IDX_W-1:0];
  wire [LANE_IDX_W-1:0] lane2 = pos2[LANE_IDX_W-1:0];
  wire [LANE_IDX_W-1:0] last_lane = hit2 ? lane2 : hit1 ? lane1 : lane0;
  wire [SINCE_W-1:0] since_gap = LANES[SINCE_W-1:0] - {{(SINCE_W - LANE_IDX_W) {1'b0}}, last_lane};
  wire [POS_W-1:0] since_grow = since + LANES[POS_W-1:0];

  // The next instant lies less than 2^DIST_W samples past the block, so the
  // high position bits drop out of the distance.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] first_after = !hit0 ? pos0 : !hit1 ? pos1 : !hit2 ? pos2 : pos3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DIST_W-1:0] dist_after = first_after[DIST_W-1:0] - LANES[DIST_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      msigma_reg <= MSIGMA_RESET[MSIGMA_W-1:0];
      dist_reg   <= {DIST_W{1'b0}};
      since_reg  <= SINCE_MAX[SINCE_W-1:0];
    end else begin
      msigma_reg <= cfg_msigma;
      dist_reg   <= dist_after;
      if (hit0) begin
        since_reg <= since_gap;
      end else if (since_grow > SINCE_MAX[POS_W-1:0]) begin
        since_reg <= SINCE_MAX[SINCE_W-1:0];
      end else begin
        since_reg <= since_grow[SINCE_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lead change and suppression
  // ---------------------------------------------------------------------------
  // drain_reg counts down to the clear cycle, which has drain_reg == 1 and
  // takes the lead held in pending_reg. LEAD is sampled again in that cycle,
  // so a write made during the drain starts the next change there. A change
  // from lead 0 clears at once. fill_reg counts the cycles since the last
  // clear, and an entry read with lead L is valid only when L <= fill.
  reg  [ LEAD_W-1:0] lead_reg;
  reg  [ LEAD_W-1:0] pending_reg;
  reg  [DRAIN_W-1:0] drain_reg;
  reg  [ LEAD_W-1:0] fill_reg;

  wire               drain_end = drain_reg == 1;
  wire               drain_busy = drain_reg > 1;
  wire [ LEAD_W-1:0] lead_base = drain_end ? pending_reg : lead_reg;
  wire               lead_change = !drain_busy && (cfg_lead != lead_base);
  wire               drain_start = lead_change && (lead_base != {LEAD_W{1'b0}});
  wire               lead_jump = lead_change && !drain_start;
  wire               line_clear = drain_end || lead_jump;
  wire               suppress = drain_start || drain_busy || (cfg_mode == MODE_OFF);
  wire [ LEAD_W-1:0] lead_now = lead_jump ? cfg_lead : lead_base;
  wire [ LEAD_W-1:0] fill_now = line_clear ? {LEAD_W{1'b0}} : fill_reg;
  wire [ LEAD_W-1:0] lead_next = lead_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_reg    <= {LEAD_W{1'b0}};
      pending_reg <= {LEAD_W{1'b0}};
      drain_reg   <= {DRAIN_W{1'b0}};
      fill_reg    <= {LEAD_W{1'b0}};
    end else begin
      lead_reg <= lead_next;
      if (drain_start) begin
        pending_reg <= cfg_lead;
        drain_reg   <= {{(DRAIN_W - LEAD_W) {1'b0}}, lead_base};
      end else if (drain_reg != {DRAIN_W{1'b0}}) begin
        drain_reg <= drain_reg - 1'b1;
      end
      if (fill_now != MAX_LEAD[LEAD_W-1:0]) begin
        fill_reg <= fill_now + 1'b1;
      end else begin
        fill_reg <= fill_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes and entry of this cycle
  // ---------------------------------------------------------------------------
  wire [MAX_RESERVED-1:0] hit = {hit2, hit1, hit0};
  wire [MAX_RESERVED*LANE_IDX_W-1:0] lane_all = {lane2, lane1, lane0};
  wire [PHASE_W-1:0] phase_base = phase_reg + cfg_trim_phase;
  wire [LANES-1:0] strobe_mask;
  wire [ENTRY_W-1:0] entry_now;

  genvar slot;
  generate
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin : g_slot
      wire [LANE_IDX_W-1:0] lane = lane_all[slot*LANE_IDX_W+:LANE_IDX_W];
      wire                  strobe = hit[slot] && !suppress;
      wire [   PHASE_W-1:0] lane_step = {{(PHASE_W - LANE_IDX_W) {1'b0}}, lane} * cfg_ref_freq;

      assign entry_now[E_VALID_LSB+slot]                       = strobe;
      assign entry_now[E_LANE_LSB+slot*LANE_IDX_W+:LANE_IDX_W] = lane;
      assign entry_now[E_PHASE_LSB+slot*PHASE_W+:PHASE_W]      = phase_base + lane_step;
    end
  endgenerate

  genvar lane_k;
  generate
    for (lane_k = 0; lane_k < LANES; lane_k = lane_k + 1) begin : g_mask
      assign strobe_mask[lane_k] = !suppress && (
          (hit0 && lane0 == lane_k) ||
          (hit1 && lane1 == lane_k) ||
          (hit2 && lane2 == lane_k));
    end
  endgenerate

  assign entry_now[E_MASK_LSB+:LANES] = strobe_mask;

  // ---------------------------------------------------------------------------
  // Lead delay line
  // ---------------------------------------------------------------------------
  // Lead 0 takes the entry of this cycle, lead 1 a register, and longer leads
  // the RAM, read one cycle ahead with the lead of the next cycle.
  reg  [    ENTRY_W-1:0] entry1_reg;
  reg  [LINE_ADDR_W-1:0] wr_ptr_reg;
  wire [LINE_ADDR_W-1:0] rd_addr = wr_ptr_reg + 1'b1 - lead_next;
  wire                   rd_en = lead_next > 1;
  wire [    ENTRY_W-1:0] ram_entry;

  always @(posedge clk) begin
    entry1_reg <= entry_now;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {LINE_ADDR_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + 1'b1;
    end
  end

  mk_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (LINE_DEPTH),
      .ADDR_W(LINE_ADDR_W)
  ) u_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(wr_ptr_reg),
      .wr_data(entry_now),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_entry)
  );

  wire [ENTRY_W-1:0] entry_read =
      (lead_now == 0) ? entry_now : (lead_now == 1) ? entry1_reg : ram_entry;
  wire entry_valid = lead_now <= fill_now;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cal_inject = rst_n ? strobe_mask : {LANES{1'b0}};
  assign cal_dac_word = dac_round[ADC_W:1];
  assign sched_res_mask = entry_valid ? entry_read[E_MASK_LSB+:LANES] : {LANES{1'b0}};
  assign sched_slot_valid =
      entry_valid ? entry_read[E_VALID_LSB+:MAX_RESERVED] : {MAX_RESERVED{1'b0}};
  assign sched_slot_lane = entry_read[E_LANE_LSB+:MAX_RESERVED*LANE_IDX_W];
  assign sched_slot_phase = entry_read[E_PHASE_LSB+:MAX_RESERVED*PHASE_W];
  assign lead_draining = drain_start || drain_busy;

endmodule
