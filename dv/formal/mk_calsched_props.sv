// =============================================================================
// mk_calsched_props.sv : formal properties of the inject sequencer
// =============================================================================

module mk_calsched_props (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] cfg_msigma,
    input logic [ 5:0] cfg_lead,
    input logic [ 1:0] cfg_mode,
    input logic [31:0] cfg_ref_freq,
    input logic [11:0] cfg_ref_amp,
    input logic [31:0] cfg_trim_phase,
    input logic        pick
);

  `include "mk_defs.vh"

  localparam int MIN_SPACING = 7;
  localparam int FAR = 127;
  localparam int E_MASK_LSB = 0;
  localparam int E_VALID_LSB = E_MASK_LSB + LANES;
  localparam int E_ERROR = E_VALID_LSB + MAX_RESERVED;
  localparam int E_LANE_LSB = E_ERROR + 1;
  localparam int E_PHASE_LSB = E_LANE_LSB + MAX_RESERVED * LANE_IDX_W;
  localparam int ENTRY_W = E_PHASE_LSB + MAX_RESERVED * PHASE_W;

  localparam logic [1:0] TRACK_IDLE = 2'd0;
  localparam logic [1:0] TRACK_PENDING = 2'd1;
  localparam logic [1:0] TRACK_DONE = 2'd2;
  localparam logic [1:0] TRACK_DEAD = 2'd3;

  logic [                  LANES-1:0] cal_inject;
  logic [                  ADC_W-1:0] cal_dac_word;
  logic [                  LANES-1:0] sched_res_mask;
  logic [           MAX_RESERVED-1:0] sched_slot_valid;
  logic [MAX_RESERVED*LANE_IDX_W-1:0] sched_slot_lane;
  logic [   MAX_RESERVED*PHASE_W-1:0] sched_slot_phase;
  logic                               sched_ref_error;
  logic                               lead_draining;
  logic                               ref_error;

  mk_calsched u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_msigma      (cfg_msigma),
      .cfg_lead        (cfg_lead),
      .cfg_mode        (cfg_mode),
      .cfg_ref_freq    (cfg_ref_freq),
      .cfg_ref_amp     (cfg_ref_amp),
      .cfg_trim_phase  (cfg_trim_phase),
      .cal_inject      (cal_inject),
      .cal_dac_word    (cal_dac_word),
      .sched_res_mask  (sched_res_mask),
      .sched_slot_valid(sched_slot_valid),
      .sched_slot_lane (sched_slot_lane),
      .sched_slot_phase(sched_slot_phase),
      .sched_ref_error (sched_ref_error),
      .lead_draining   (lead_draining),
      .ref_error       (ref_error)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // MSIGMA holds an odd value from 7 to 63, because mk_regs refuses any other.
  // Inputs are sampled a cycle ahead of the inject cycle they govern.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
    assume (cfg_msigma[0] && cfg_msigma >= 6'd7);
  end

  // Settings in force for a cycle are the inputs of the cycle before, and the
  // reset values for cycle 0.
  logic [5:0] msigma_force_reg;
  logic [5:0] lead_force_reg;
  logic       off_force_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msigma_force_reg <= 6'd7;
      lead_force_reg   <= 6'd0;
      off_force_reg    <= 1'b0;
    end else begin
      msigma_force_reg <= cfg_msigma;
      lead_force_reg   <= cfg_lead;
      off_force_reg    <= cfg_mode == MODE_OFF;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] count_ones(input logic [LANES-1:0] mask);
    logic [4:0] total;
    total = 5'd0;
    for (int lane = 0; lane < LANES; lane++) total = total + 5'(mask[lane]);
    return total;
  endfunction

  // Lane of the n-th strobe of a mask, lowest lane first
  function automatic logic [3:0] nth_lane(input logic [LANES-1:0] mask, input int n);
    int seen;
    logic [3:0] found;
    seen  = 0;
    found = 4'd0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (mask[lane]) begin
        if (seen == n) found = 4'(lane);
        seen++;
      end
    end
    return found;
  endfunction

  function automatic logic [2:0] slot_pattern(input logic [LANES-1:0] mask);
    case (count_ones(
        mask
    ))
      5'd0: return 3'b000;
      5'd1: return 3'b001;
      5'd2: return 3'b011;
      default: return 3'b111;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Spacing of strobed instants
  // ---------------------------------------------------------------------------
  // gap_reg is the distance from the first sample of the block back to the
  // last strobed instant, saturating.
  logic [6:0] gap_reg;
  logic       spacing_ok;
  logic [7:0] gap_next;

  always_comb begin
    int previous;
    int far_gap;
    previous   = -int'(gap_reg);
    spacing_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (cal_inject[lane]) begin
        if (lane - previous < MIN_SPACING) spacing_ok = 1'b0;
        previous = lane;
      end
    end
    far_gap  = LANES - previous;
    gap_next = (far_gap > FAR) ? 8'(FAR) : 8'(far_gap);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) gap_reg <= 7'(FAR);
    else gap_reg <= gap_next[6:0];
  end

  // ---------------------------------------------------------------------------
  // Lead model of the datapath contract, section 4.2
  // ---------------------------------------------------------------------------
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
  logic [5:0] pending_next;
  logic       drain_next;
  logic [5:0] remain_next;

  always_comb begin
    pending_next = pending_reg;
    drain_next   = drain_reg;
    remain_next  = remain_reg;
    if (drain_start) begin
      drain_next   = 1'b1;
      remain_next  = lead_base - 6'd1;
      pending_next = lead_force_reg;
    end else if (drain_busy) begin
      remain_next = remain_reg - 6'd1;
    end else if (drain_end) begin
      drain_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_reg    <= 6'd0;
      pending_reg <= 6'd0;
      drain_reg   <= 1'b0;
      remain_reg  <= 6'd0;
    end else begin
      lead_reg    <= lead_now;
      pending_reg <= pending_next;
      drain_reg   <= drain_next;
      remain_reg  <= remain_next;
    end
  end

  // Sequence hold. A decrease by D holds cycles c to c+D-1 of its drain.
  // held_left_reg counts the held cycles after the current one, and
  // msigma_run_reg is the Msigma of the last cycle the sequence ran on.
  logic [5:0] held_left_reg;
  logic [5:0] msigma_run_reg;
  logic [5:0] dist_past_reg;
  logic [6:0] since_past_reg;
  logic [5:0] msigma_past_reg;

  wire lead_fall = drain_start && lead_force_reg < lead_base;
  wire held = lead_fall || held_left_reg != 6'd0;
  wire  [5:0] held_left_next = lead_fall ? lead_base - lead_force_reg - 6'd1 :
      (held_left_reg != 6'd0) ? held_left_reg - 6'd1 : 6'd0;
  wire [5:0] msigma_run = held ? msigma_run_reg : msigma_force_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_left_reg  <= 6'd0;
      msigma_run_reg <= 6'd7;
    end else begin
      held_left_reg  <= held_left_next;
      msigma_run_reg <= msigma_run;
    end
    dist_past_reg   <= u_dut.dist_reg;
    since_past_reg  <= u_dut.since_reg;
    msigma_past_reg <= u_dut.msigma_reg;
  end

  // Slot lanes of this cycle, and the slot phases as pushed. The phase
  // arithmetic is checked in simulation; here only its transport is proved.
  logic [ 3:0] lane_of [MAX_RESERVED];
  logic [31:0] phase_of[MAX_RESERVED];

  always_comb begin
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      lane_of[slot]  = nth_lane(cal_inject, slot);
      phase_of[slot] = u_dut.entry_reg[E_PHASE_LSB+slot*PHASE_W+:PHASE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // One tracked entry
  // ---------------------------------------------------------------------------
  // The solver picks one strobed cycle and TRIM_PHASE marks it: bit 0 of its
  // first slot phase is 1, and 0 for every other strobed cycle. The entry
  // must reach the ingest side exactly once, lead clocks later.
  logic [1:0] track_reg;
  logic [5:0] track_remain_reg;
  logic [5:0] track_lead_reg;
  logic [6:0] track_age_reg;
  logic [LANES-1:0] track_mask_reg;
  logic [3:0] track_lane_reg[MAX_RESERVED];
  logic [31:0] track_phase_reg[MAX_RESERVED];

  // The entry of cycle 0 is a constant loaded by reset, so it is not picked.
  logic past_run_reg = 1'b0;

  always_ff @(posedge clk) past_run_reg <= rst_n;

  wire take = rst_n && past_run_reg && track_reg == TRACK_IDLE && pick && cal_inject != '0;
  wire arrive_now = take && lead_now == 6'd0;
  wire arrive_later = rst_n && track_reg == TRACK_PENDING && track_remain_reg == 6'd0;
  wire marked = sched_slot_valid[0] && sched_slot_phase[0];

  always_comb begin
    if (rst_n && cal_inject != '0) assume (phase_of[0][0] == take);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      if (track_reg == TRACK_PENDING) track_reg <= TRACK_DEAD;
    end else if (take) begin
      track_reg <= arrive_now ? TRACK_DONE : TRACK_PENDING;
    end else if (arrive_later) begin
      track_reg <= TRACK_DONE;
    end
    if (take) begin
      track_remain_reg <= lead_now - 6'd1;
      track_lead_reg   <= lead_now;
      track_age_reg    <= 7'd1;
      track_mask_reg   <= cal_inject;
      track_lane_reg   <= lane_of;
      track_phase_reg  <= phase_of;
    end else begin
      if (track_remain_reg != 6'd0) track_remain_reg <= track_remain_reg - 6'd1;
      if (track_age_reg != 7'd127) track_age_reg <= track_age_reg + 7'd1;
    end
  end

  function automatic logic slots_match(input logic [LANES-1:0] mask,
                                       input logic [3:0] lanes[MAX_RESERVED],
                                       input logic [31:0] phases[MAX_RESERVED]);
    logic ok;
    logic [2:0] pattern;
    pattern = slot_pattern(mask);
    ok = sched_res_mask == mask && sched_slot_valid == pattern;
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      if (pattern[slot]) begin
        ok = ok && sched_slot_lane[slot*LANE_IDX_W+:LANE_IDX_W] == lanes[slot] &&
            sched_slot_phase[slot*PHASE_W+:PHASE_W] == phases[slot];
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      p_spacing : assert (spacing_ok);
      p_per_block : assert (count_ones(cal_inject) <= 5'(MAX_RESERVED));
      p_suppressed : assert (!suppress || cal_inject == '0);
      p_draining : assert (lead_draining == (drain_start || drain_busy));

      // A held cycle leaves the sequence where it was
      p_held_still :
      assert (!held || (u_dut.dist_reg == dist_past_reg && u_dut.since_reg == since_past_reg &&
                        u_dut.msigma_reg == msigma_past_reg));

      // Ingest side: the slots follow the mask in ascending lane order
      p_slots_follow : assert (sched_slot_valid == slot_pattern(sched_res_mask));

      // The tracked entry arrives intact at its cycle and never again
      p_arrive_now : assert (!arrive_now || slots_match(cal_inject, lane_of, phase_of));
      p_arrive_later :
      assert (!arrive_later || slots_match(track_mask_reg, track_lane_reg, track_phase_reg));
      p_read_once : assert (!marked || arrive_now || arrive_later);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_three : cover (count_ones(cal_inject) == 5'd3);
      c_arrive : cover (arrive_later && track_lead_reg > 6'd2 && lead_draining);
      c_restart : cover (drain_end && drain_start);
      c_held : cover (held && held_left_reg == 6'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // These tie the RTL state to the model so that k-induction closes. Each is
  // a true invariant of the design, checked like the properties above.
  localparam int LINE_DEPTH = 64;

  // The entry of inject cycle c is formed in cycle c-1, written to the line
  // at the write pointer of that cycle and held in entry_reg during cycle c.
  // In cycle t the entry of cycle t+1-a therefore sits at wr_ptr - a.
  wire [5:0] wr_ptr = u_dut.wr_ptr_reg;
  wire [5:0] fill = u_dut.fill_reg;
  wire [5:0] track_addr = wr_ptr - 6'd1 - track_age_reg[5:0];

  function automatic logic entry_marked(input logic [ENTRY_W-1:0] entry);
    return entry[E_VALID_LSB] && entry[E_PHASE_LSB];
  endfunction

  function automatic logic entry_match(input logic [ENTRY_W-1:0] entry);
    logic ok;
    logic [2:0] pattern;
    pattern = slot_pattern(track_mask_reg);
    ok = entry[E_MASK_LSB+:LANES] == track_mask_reg && entry[E_VALID_LSB+:MAX_RESERVED] == pattern;
    for (int slot = 0; slot < MAX_RESERVED; slot++) begin
      if (pattern[slot]) begin
        ok = ok && entry[E_LANE_LSB+slot*LANE_IDX_W+:LANE_IDX_W] == track_lane_reg[slot] &&
            entry[E_PHASE_LSB+slot*PHASE_W+:PHASE_W] == track_phase_reg[slot];
      end
    end
    return ok;
  endfunction

  // Line entry at an address, from the two 64-bit macros of the wrapper
  function automatic logic [ENTRY_W-1:0] line_entry(input logic [5:0] addr);
    logic [127:0] tiles;
    tiles = {u_dut.u_line.g_tile[1].u_macro.mem[addr], u_dut.u_line.g_tile[0].u_macro.mem[addr]};
    return tiles[ENTRY_W-1:0];
  endfunction

  logic window_clean;
  logic [5:0] past_lead_reg;
  logic [5:0] run_age_reg;

  // run_age_reg counts the cycles since reset. The entry of cycle 0 is not
  // written to the line, and the line holds nothing older.
  always_ff @(posedge clk) begin
    past_lead_reg <= u_dut.lead_reg;
    if (!rst_n) run_age_reg <= 6'd0;
    else if (run_age_reg != 6'd63) run_age_reg <= run_age_reg + 6'd1;
  end

  // Every entry that can still be read is well formed, and only the tracked
  // one is marked.
  always_comb begin
    logic [ENTRY_W-1:0] entry;
    window_clean = 1'b1;
    for (int back = 2; back < LINE_DEPTH; back++) begin
      entry = line_entry(wr_ptr - 6'(back));
      if (back <= int'(fill) && back <= int'(run_age_reg)) begin
        if (entry[E_VALID_LSB+:MAX_RESERVED] != slot_pattern(entry[E_MASK_LSB+:LANES])) begin
          window_clean = 1'b0;
        end
        if (entry_marked(
                entry
            ) && !(track_reg != TRACK_IDLE && 7'(back) == track_age_reg + 7'd1)) begin
          window_clean = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      h_lead : assert (u_dut.lead_reg == lead_now);
      h_drain : assert (u_dut.drain_reg == (drain_next ? 7'(remain_next) + 7'd1 : 7'd0));
      h_pending : assert (!drain_next || u_dut.pending_reg == pending_next);
      h_msigma : assert (u_dut.msigma_reg == msigma_run && msigma_run[0] && msigma_run >= 6'd7);
      h_hold : assert (u_dut.hold_reg == held_left_next);
      h_hold_drain :
      assert (held_left_next == 6'd0 ||
                         (drain_next && 7'(remain_next) == 7'(held_left_next) + 7'(pending_next)));
      h_since : assert (u_dut.since_reg != 7'd0);
      h_since_bound : assert (u_dut.since_reg <= 7'd63);
      h_dist : assert (u_dut.dist_reg < u_dut.msigma_reg);
      h_spread : assert (8'(u_dut.since_reg) + 8'(u_dut.dist_reg) == 8'(u_dut.msigma_reg));
      h_gap : assert (gap_next >= 8'(u_dut.since_reg));
      h_formed :
      assert (u_dut.entry_reg[E_VALID_LSB+:MAX_RESERVED] == slot_pattern(
          u_dut.entry_reg[E_MASK_LSB+:LANES]
      ));
      h_window : assert (window_clean);
      h_fill : assert (u_dut.lead_reg == 6'd0 || fill <= run_age_reg || run_age_reg == 6'd63);
      h_track_time :
      assert (track_reg != TRACK_PENDING ||
                             (track_age_reg != 7'd0 && (track_age_reg < 7'(fill) || fill == 6'd63) &&
                              8'(track_remain_reg) + 8'(track_age_reg) == 8'(track_lead_reg) &&
                              track_lead_reg == lead_now &&
                              !(drain_reg && remain_reg <= track_remain_reg)));
      h_track_entry : assert (track_reg != TRACK_PENDING || entry_match(line_entry(track_addr)));
      h_track_done :
      assert (track_reg != TRACK_DONE || track_age_reg >= 7'(fill) ||
                             track_age_reg >= 7'(u_dut.lead_reg));
      h_track_dead : assert (track_reg != TRACK_DEAD || track_age_reg >= 7'(fill));
    end
    if (past_run_reg) begin
      h_entry1 : assert (u_dut.entry_reg == line_entry(wr_ptr - 6'd1));
      h_read :
      assert (past_lead_reg < 6'd2 || u_dut.ram_entry == line_entry(wr_ptr - past_lead_reg));
    end
  end

endmodule
