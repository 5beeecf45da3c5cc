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
    sched_ref_error,
    lead_draining,
    ref_error
);

  `include "mk_defs.vh"
  `include "mk_cos_table.vh"

  localparam integer MSIGMA_W = 6;
  localparam integer LEAD_W = 6;
  localparam integer MAX_LEAD = 63;
  localparam integer LINE_ADDR_W = 6;
  localparam integer DIST_W = 6;
  localparam integer POS_W = 8;
  localparam integer SINCE_W = 7;
  localparam integer DRAIN_W = 7;
  localparam integer AMP_W = 12;
  localparam integer DAC_SHIFT = 17;
  localparam integer DAC_PROD_W = AMP_W + 1 + COS_W;
  localparam integer INDEX_SHIFT = PHASE_W - COS_IDX_W;
  localparam integer QUARTER_W = COS_IDX_W - 2;
  localparam integer QUARTER = 1 << QUARTER_W;
  localparam integer COS_AT_ZERO = 131071;

  // Delay line entry: mask, slot valid bits, reference error, slot lanes and
  // slot phases
  localparam integer E_MASK_LSB = 0;
  localparam integer E_VALID_LSB = E_MASK_LSB + LANES;
  localparam integer E_ERROR = E_VALID_LSB + MAX_RESERVED;
  localparam integer E_LANE_LSB = E_ERROR + 1;
  localparam integer E_PHASE_LSB = E_LANE_LSB + MAX_RESERVED * LANE_IDX_W;
  localparam integer ENTRY_W = E_PHASE_LSB + MAX_RESERVED * PHASE_W;
  localparam integer CTRL_W = E_LANE_LSB;
  localparam integer DATA_W = ENTRY_W - CTRL_W;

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
  output wire sched_ref_error;
  output wire lead_draining;
  output wire ref_error;

  // ---------------------------------------------------------------------------
  // Full-turn cosine from the quarter table
  // ---------------------------------------------------------------------------
  function [COS_W-1:0] cos_turn;
    input [COS_IDX_W-1:0] turn_index;
    reg [QUARTER_W:0] remainder;
    reg [QUARTER_W:0] argument;
    reg [  COS_W-1:0] magnitude;
    begin
      remainder = {1'b0, turn_index[QUARTER_W-1:0]};
      argument  = turn_index[QUARTER_W] ? QUARTER[QUARTER_W:0] - remainder : remainder;
      magnitude = cos_quarter(argument);
      if (turn_index[COS_IDX_W-1] ^ turn_index[COS_IDX_W-2]) begin
        cos_turn = -magnitude;
      end else begin
        cos_turn = magnitude;
      end
    end
  endfunction

  // Entry of cycle 0 under the reset values
  function [ENTRY_W-1:0] start_entry;
    input integer spacing;
    input strobed;
    input error;
    integer position;
    integer count;
    begin
      start_entry = {ENTRY_W{1'b0}};
      start_entry[E_ERROR] = error;
      count = 0;
      for (position = 0; position < LANES; position = position + spacing) begin
        start_entry[E_MASK_LSB+position] = strobed;
        start_entry[E_VALID_LSB+count] = strobed;
        start_entry[E_LANE_LSB+count*LANE_IDX_W+:LANE_IDX_W] = position[LANE_IDX_W-1:0];
        start_entry[E_PHASE_LSB+count*PHASE_W+:PHASE_W] =
            TRIM_PHASE_RESET + position * REF_FREQ_RESET;
        count = count + 1;
      end
    end
  endfunction

  // Reference configuration rules, one bit each
  localparam integer RULES = 1;
  localparam integer RULE_BAND = 0;
  localparam [PHASE_W-1:0] BAND_TOP = 32'h6666_6666;
  localparam [PHASE_W-1:0] BAND_BOTTOM = 32'h9999_999A;

  function [RULES-1:0] rules_broken;
    input [PHASE_W-1:0] ref_freq;
    begin
      rules_broken = {RULES{1'b0}};
      rules_broken[RULE_BAND] = (ref_freq > BAND_TOP) && (ref_freq < BAND_BOTTOM);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State after cycle 0
  // ---------------------------------------------------------------------------
  // Cycle 0 runs on the reset values, so its outputs and the state it leaves
  // are constants, loaded by reset. Every register below then holds the state
  // after the cycle in progress, and the outputs of the next cycle are formed
  // from it and the settings in force for that cycle.
  localparam integer START_HITS = (LANES + MSIGMA_RESET - 1) / MSIGMA_RESET;
  localparam integer DIST_START = START_HITS * MSIGMA_RESET - LANES;
  localparam integer SINCE_START = LANES - (START_HITS - 1) * MSIGMA_RESET;
  localparam [PHASE_W-1:0] HALF_INDEX = 1 << (INDEX_SHIFT - 1);
  localparam [PHASE_W-1:0] PHASE_START = {REF_FREQ_RESET[PHASE_W-5:0], 4'b0000};
  localparam [PHASE_W-1:0] ROUND_START = PHASE_START + HALF_INDEX;
  localparam [COS_W-1:0] COS_START = cos_turn(ROUND_START[PHASE_W-1-:COS_IDX_W]);
  localparam [DAC_PROD_W-1:0] DAC_HALF = 1 << (DAC_SHIFT - 1);
  localparam integer DAC_START = (REF_AMP_RESET * COS_AT_ZERO + DAC_HALF) >> DAC_SHIFT;
  localparam [0:0] START_STROBED = CTRL_RESET[CTRL_MODE_LSB+:2] != MODE_OFF;
  localparam [0:0] ERROR_START = |rules_broken(REF_FREQ_RESET);
  localparam [ENTRY_W-1:0] ENTRY_START = start_entry(MSIGMA_RESET, START_STROBED, ERROR_START);

  // ---------------------------------------------------------------------------
  // NCO and DAC word
  // ---------------------------------------------------------------------------
  // phase_reg holds P of the next cycle, the earliest it can be known because
  // REF_FREQ in force for that cycle is the input of this one. round_reg holds
  // the same phase plus half a table step, so the table index is its top bits
  // with no rounding adder. The lookup follows the accumulator add in the same
  // stage and leaves only the amplitude multiply in front of cal_dac_word.
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] round_reg;
  reg [COS_W-1:0] cos_reg;
  reg [ADC_W-1:0] dac_reg;

  wire [PHASE_W-1:0] phase_step = {cfg_ref_freq[PHASE_W-5:0], 4'b0000};
  wire [PHASE_W-1:0] phase_next = phase_reg + phase_step;
  wire [PHASE_W-1:0] round_next = round_reg + phase_step;
  wire [COS_W-1:0] cos_next = cos_turn(round_next[PHASE_W-1-:COS_IDX_W]);

  wire signed [AMP_W:0] amp_signed = {1'b0, cfg_ref_amp};
  wire signed [COS_W-1:0] cos_signed = cos_reg;
  wire signed [DAC_PROD_W-1:0] half_signed = DAC_HALF;

  // The word keeps the low ADC_W bits of the rounded product, which wraps for
  // REF_AMP above 2047.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DAC_PROD_W-1:0] dac_product = amp_signed * cos_signed + half_signed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADC_W-1:0] dac_next = dac_product[DAC_SHIFT+:ADC_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_START;
      round_reg <= ROUND_START;
      cos_reg   <= COS_START;
      dac_reg   <= DAC_START[ADC_W-1:0];
    end else begin
      phase_reg <= phase_next;
      round_reg <= round_next;
      cos_reg   <= cos_next;
      dac_reg   <= dac_next;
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
  //
  // A decrease by D holds the sequence in the first D cycles of its drain, so
  // at the port the instants after the drain keep the spacing of those
  // before it. hold_reg counts the held cycles left after the first.
  reg  [ LEAD_W-1:0] lead_reg;
  reg  [ LEAD_W-1:0] pending_reg;
  reg  [DRAIN_W-1:0] drain_reg;
  reg  [ LEAD_W-1:0] fill_reg;
  reg                draining_reg;
  reg  [ LEAD_W-1:0] hold_reg;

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
  wire               lead_fall = !drain_busy && (cfg_lead < lead_base);
  wire [ LEAD_W-1:0] hold_rest = lead_base - cfg_lead - 1'b1;
  wire               hold_busy = hold_reg != {LEAD_W{1'b0}};
  wire               sequence_hold = lead_fall || hold_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_reg     <= LEAD_RESET[LEAD_W-1:0];
      pending_reg  <= {LEAD_W{1'b0}};
      drain_reg    <= {DRAIN_W{1'b0}};
      fill_reg     <= {{(LEAD_W - 1) {1'b0}}, 1'b1};
      draining_reg <= 1'b0;
      hold_reg     <= {LEAD_W{1'b0}};
    end else begin
      lead_reg     <= lead_now;
      draining_reg <= drain_start || drain_busy;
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
      if (lead_fall) begin
        hold_reg <= hold_rest;
      end else if (hold_busy) begin
        hold_reg <= hold_reg - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reserved-instant sequence
  // ---------------------------------------------------------------------------
  // dist_reg is the offset of the pending instant from the first sample of
  // the next block, since_reg the distance from there back to the last
  // instant, and msigma_reg the Msigma of the last cycle the sequence ran on.
  // A held cycle leaves all three as they are. Instants are never more than
  // 63 samples apart, so a block without one starts at most 47 samples after
  // the last instant and since_reg stays below 64 with no clamp.
  reg [MSIGMA_W-1:0] msigma_reg;
  reg [DIST_W-1:0] dist_reg;
  reg [SINCE_W-1:0] since_reg;

  wire [POS_W-1:0] msigma = {{(POS_W - MSIGMA_W) {1'b0}}, cfg_msigma};
  wire [POS_W-1:0] held = {{(POS_W - MSIGMA_W) {1'b0}}, msigma_reg};
  wire [POS_W-1:0] since = {{(POS_W - SINCE_W) {1'b0}}, since_reg};
  wire [POS_W-1:0] pending = {{(POS_W - DIST_W) {1'b0}}, dist_reg};
  wire msigma_change = cfg_msigma != msigma_reg;

  // Instant positions in the next block, for an unchanged Msigma from
  // registers and after a change from the new value. Each is one short add,
  // and the choice is made last, so the lanes reach the phase adders early.
  wire late = msigma > since;
  wire [POS_W-1:0] keep0 = pending;
  wire [POS_W-1:0] keep1 = pending + held;
  wire [POS_W-1:0] keep2 = pending + 2 * held;
  wire [POS_W-1:0] keep3 = pending + 3 * held;
  wire [POS_W-1:0] move0 = late ? msigma - since : {POS_W{1'b0}};
  wire [POS_W-1:0] move1 = late ? 2 * msigma - since : msigma;
  wire [POS_W-1:0] move2 = late ? 3 * msigma - since : 2 * msigma;
  wire [POS_W-1:0] move3 = late ? 4 * msigma - since : 3 * msigma;
  wire [POS_W-1:0] pos0 = msigma_change ? move0 : keep0;
  wire [POS_W-1:0] pos1 = msigma_change ? move1 : keep1;
  wire [POS_W-1:0] pos2 = msigma_change ? move2 : keep2;
  wire [POS_W-1:0] pos3 = msigma_change ? move3 : keep3;
  wire hit0 = pos0 < LANES[POS_W-1:0];
  wire hit1 = pos1 < LANES[POS_W-1:0];
  wire hit2 = pos2 < LANES[POS_W-1:0];
  wire [LANE_IDX_W-1:0] lane0 = pos0[LANE_IDX_W-1:0];
  wire [LANE_IDX_W-1:0] lane1 = pos1[LANE_IDX_W-1:0];
  wire [LANE_IDX_W-1:0] lane2 = pos2[LANE_IDX_W-1:0];
  wire [LANE_IDX_W-1:0] last_lane = hit2 ? lane2 : hit1 ? lane1 : lane0;
  wire [SINCE_W-1:0] since_gap = LANES[SINCE_W-1:0] - {{(SINCE_W - LANE_IDX_W) {1'b0}}, last_lane};
  wire [SINCE_W-1:0] since_grow = since_reg + LANES[SINCE_W-1:0];

  // The next instant lies less than 2^DIST_W samples past the block, so the
  // high position bits drop out of the distance.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] first_after = !hit0 ? pos0 : !hit1 ? pos1 : !hit2 ? pos2 : pos3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DIST_W-1:0] dist_after = first_after[DIST_W-1:0] - LANES[DIST_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      msigma_reg <= MSIGMA_RESET[MSIGMA_W-1:0];
      dist_reg   <= DIST_START[DIST_W-1:0];
      since_reg  <= SINCE_START[SINCE_W-1:0];
    end else if (!sequence_hold) begin
      msigma_reg <= cfg_msigma;
      dist_reg   <= dist_after;
      if (hit0) begin
        since_reg <= since_gap;
      end else begin
        since_reg <= since_grow;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference configuration check
  // ---------------------------------------------------------------------------
  // The settings at the inputs are those in force for the next cycle, so the
  // error is formed beside the entry and the entry register holds the error
  // of the cycle in progress.
  wire error_next;

  assign error_next = |rules_broken(cfg_ref_freq);

  // ---------------------------------------------------------------------------
  // Entry of the next cycle
  // ---------------------------------------------------------------------------
  wire [           MAX_RESERVED-1:0] hit = {hit2, hit1, hit0};
  wire [MAX_RESERVED*LANE_IDX_W-1:0] lane_all = {lane2, lane1, lane0};
  wire [                  LANES-1:0] strobe_mask;
  wire [                ENTRY_W-1:0] entry_next;

  genvar slot;
  generate
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin : g_slot
      wire [LANE_IDX_W-1:0] lane = lane_all[slot*LANE_IDX_W+:LANE_IDX_W];

      assign entry_next[E_VALID_LSB+slot] = hit[slot] && !suppress;
      assign entry_next[E_LANE_LSB+slot*LANE_IDX_W+:LANE_IDX_W] = lane;
      assign entry_next[E_PHASE_LSB+slot*PHASE_W+:PHASE_W] =
          phase_reg + cfg_trim_phase + lane * cfg_ref_freq;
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

  assign entry_next[E_MASK_LSB+:LANES] = strobe_mask;
  assign entry_next[E_ERROR] = error_next;

  // ---------------------------------------------------------------------------
  // Lead delay line
  // ---------------------------------------------------------------------------
  // Entries are written as they are formed, a cycle ahead of their own
  // cycle. Lead 0 takes the entry being formed, lead 1 the entry register and
  // longer leads the RAM, read two cycles ahead with the lead in force. When
  // the lead changes between that read and its use, the line has just been
  // cleared and the data is not used.
  reg  [     CTRL_W-1:0] entry_ctrl_reg;
  reg  [     DATA_W-1:0] entry_data_reg;
  reg  [LINE_ADDR_W-1:0] wr_ptr_reg;
  reg  [     CTRL_W-1:0] sched_ctrl_reg;
  reg  [     DATA_W-1:0] sched_data_reg;

  wire [LINE_ADDR_W-1:0] rd_addr = wr_ptr_reg + 1'b1 - lead_reg;
  wire                   rd_en = lead_reg > 1;
  wire [    ENTRY_W-1:0] ram_entry;
  wire [    ENTRY_W-1:0] entry_reg = {entry_data_reg, entry_ctrl_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_ctrl_reg <= ENTRY_START[CTRL_W-1:0];
      wr_ptr_reg     <= {{(LINE_ADDR_W - 1) {1'b0}}, 1'b1};
    end else begin
      entry_ctrl_reg <= entry_next[CTRL_W-1:0];
      wr_ptr_reg     <= wr_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    entry_data_reg <= entry_next[ENTRY_W-1:CTRL_W];
  end

  mk_ram_1r1w #(
      .WIDTH(ENTRY_W)
  ) u_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(wr_ptr_reg),
      .wr_data(entry_next),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_entry)
  );

  wire [ENTRY_W-1:0] entry_read =
      (lead_now == 0) ? entry_next : (lead_now == 1) ? entry_reg : ram_entry;
  wire entry_valid = lead_now <= fill_now;

  // The slot lanes and phases are loaded by reset as well, because lead 0 is
  // in force in cycle 0 and its entry must reach mk_ingest intact.
  always @(posedge clk) begin
    if (!rst_n) begin
      sched_ctrl_reg <= ENTRY_START[CTRL_W-1:0];
      sched_data_reg <= ENTRY_START[ENTRY_W-1:CTRL_W];
    end else begin
      sched_ctrl_reg <= entry_valid ? entry_read[CTRL_W-1:0] : {CTRL_W{1'b0}};
      sched_data_reg <= entry_read[ENTRY_W-1:CTRL_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The strobes of cycle 0 are loaded by reset, so cal_inject alone is gated
  // by rst_n to stay low through the reset.
  assign cal_inject = entry_ctrl_reg[E_MASK_LSB+:LANES] & {LANES{rst_n}};
  assign cal_dac_word = dac_reg;
  assign sched_res_mask = sched_ctrl_reg[E_MASK_LSB+:LANES];
  assign sched_slot_valid = sched_ctrl_reg[E_VALID_LSB+:MAX_RESERVED];
  assign sched_slot_lane = sched_data_reg[E_LANE_LSB-CTRL_W+:MAX_RESERVED*LANE_IDX_W];
  assign sched_slot_phase = sched_data_reg[E_PHASE_LSB-CTRL_W+:MAX_RESERVED*PHASE_W];
  assign sched_ref_error = sched_ctrl_reg[E_ERROR];
  assign lead_draining = draining_reg;
  assign ref_error = entry_ctrl_reg[E_ERROR];

endmodule
