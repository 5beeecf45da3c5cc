// =============================================================================
// tb_mk_ingest.sv : lane alignment, zeroing and reserved export testbench
// =============================================================================

module tb_mk_ingest;

  `include "mk_defs.vh"

  localparam int MAX_CYCLES = 200000;
  localparam int RUN_CYCLES = 30000;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [         191:0] s_adc_data;
  logic [          15:0] s_adc_ovr;
  logic                  s_adc_valid;
  logic [          31:0] cfg_lane_delay;
  logic [TAG_ITER_W-1:0] cfg_iter;
  logic                  cfg_form;
  logic                  bank_active;
  logic                  bank_model;
  logic [          15:0] sched_res_mask;
  logic [           2:0] sched_slot_valid;
  logic [          11:0] sched_slot_lane;
  logic [          95:0] sched_slot_phase;
  logic                  sched_ref_error;
  logic                  ovr_clear;
  logic [         191:0] m_code_data;
  logic [     TAG_W-1:0] m_code_tag;
  logic [           2:0] res_slot_valid;
  logic [          11:0] res_slot_lane;
  logic [          35:0] res_slot_code;
  logic [          95:0] res_slot_phase;
  logic [           2:0] res_slot_ovr;
  logic [           2:0] res_slot_ovr_prev;
  logic                  res_ref_error;
  logic                  res_blk_valid;
  logic [          15:0] res_ovr_vec;
  logic [          15:0] ovr_sticky;

  always #2 clk = ~clk;

  mk_ingest dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_adc_data       (s_adc_data),
      .s_adc_ovr        (s_adc_ovr),
      .s_adc_valid      (s_adc_valid),
      .cfg_lane_delay   (cfg_lane_delay),
      .cfg_iter         (cfg_iter),
      .cfg_form         (cfg_form),
      .bank_active      (bank_active),
      .bank_model       (bank_model),
      .sched_res_mask   (sched_res_mask),
      .sched_slot_valid (sched_slot_valid),
      .sched_slot_lane  (sched_slot_lane),
      .sched_slot_phase (sched_slot_phase),
      .sched_ref_error  (sched_ref_error),
      .ovr_clear        (ovr_clear),
      .m_code_data      (m_code_data),
      .m_code_tag       (m_code_tag),
      .res_slot_valid   (res_slot_valid),
      .res_slot_lane    (res_slot_lane),
      .res_slot_code    (res_slot_code),
      .res_slot_phase   (res_slot_phase),
      .res_slot_ovr     (res_slot_ovr),
      .res_slot_ovr_prev(res_slot_ovr_prev),
      .res_ref_error    (res_ref_error),
      .res_blk_valid    (res_blk_valid),
      .res_ovr_vec      (res_ovr_vec),
      .ovr_sticky       (ovr_sticky)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Inputs are recorded per cycle since reset. Cycles before reset count as
  // invalid with no over-range.
  typedef struct {
    logic [191:0] data;
    logic [15:0]  ovr;
    logic         valid;
  } input_t;

  typedef struct {
    logic [191:0]     code;
    logic [15:0]      ovr;
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic [2:0]       slot_valid;
    logic [11:0]      slot_lane;
    logic [95:0]      slot_phase;
    logic             ref_error;
  } aligned_t;

  input_t          inputs        [longint];
  aligned_t        aligned       [longint];
  longint          cycle;
  logic     [15:0] sticky;
  int              errors;
  longint          valid_blocks;
  longint          slots_checked;
  longint          lane0_after15;
  longint          ovr_prev_seen;
  longint          error_slots;

  task automatic fail(string what);
    errors++;
    if (errors <= 12) $display("cycle %0d: %s", cycle, what);
  endtask

  function automatic aligned_t align(longint t);
    aligned_t a;
    a.valid = 1'b1;
    for (int k = 0; k < 16; k++) begin
      longint src;
      src = t - longint'(cfg_lane_delay[2*k+:2]);
      if (src < 0) begin
        a.valid = 1'b0;
        a.ovr[k] = 1'b0;
        a.code[12*k+:12] = 12'hx;
      end else begin
        a.valid = a.valid & inputs[src].valid;
        a.ovr[k] = inputs[src].ovr[k];
        a.code[12*k+:12] = inputs[src].data[12*k+:12];
      end
    end
    a.tag = '0;
    a.tag[TAG_VALID] = a.valid;
    a.tag[TAG_BANK] = bank_active;
    a.tag[TAG_MODEL] = bank_model;
    a.tag[TAG_FORM] = cfg_form;
    a.tag[TAG_ITER_LSB+:TAG_ITER_W] = cfg_iter;
    a.tag[TAG_RES_LSB+:LANES] = sched_res_mask;
    a.tag[TAG_CLIP_LSB+:LANES] = a.ovr;
    a.slot_valid = sched_slot_valid;
    a.slot_lane = sched_slot_lane;
    a.slot_phase = sched_slot_phase;
    a.ref_error = sched_ref_error;
    return a;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      inputs.delete();
      aligned.delete();
      cycle  = 0;
      sticky = '0;
    end else begin
      aligned_t e;
      logic [191:0] expect_code;
      logic [15:0] previous_ovr;

      inputs[cycle]  = '{data: s_adc_data, ovr: s_adc_ovr, valid: s_adc_valid};
      aligned[cycle] = align(cycle);

      if (cycle < 2) begin
        if (m_code_tag !== '0 || res_slot_valid !== '0 || res_blk_valid !== 1'b0 ||
            res_ovr_vec !== '0 || res_ref_error !== 1'b0)
          fail("outputs not idle after reset");
      end else begin
        e = aligned[cycle-2];
        previous_ovr = (cycle >= 3) ? aligned[cycle-3].ovr : 16'h0;
        for (int k = 0; k < 16; k++)
        expect_code[12*k+:12] = (e.valid && !e.tag[TAG_RES_LSB+k]) ? e.code[12*k+:12] : 12'h0;
        if (m_code_tag !== e.tag) fail($sformatf("tag %h, expected %h", m_code_tag, e.tag));
        if (m_code_data !== expect_code) fail("codes differ");
        if (res_blk_valid !== e.valid) fail("block valid");
        if (res_ovr_vec !== e.ovr) fail("over-range vector");
        if (res_slot_valid !== e.slot_valid) fail("slot valid");
        if (res_ref_error !== e.ref_error) fail("reference error");
        if (e.ref_error && e.slot_valid != 3'b000) error_slots++;
        if (e.valid) valid_blocks++;
        for (int s = 0; s < 3; s++) begin
          if (e.slot_valid[s]) begin
            int   lane;
            logic prev;
            lane = int'(e.slot_lane[4*s+:4]);
            prev = (lane == 0) ? previous_ovr[15] : e.ovr[lane-1];
            if (res_slot_lane[4*s+:4] !== e.slot_lane[4*s+:4]) fail($sformatf("slot %0d lane", s));
            if (res_slot_phase[32*s+:32] !== e.slot_phase[32*s+:32])
              fail($sformatf("slot %0d phase", s));
            if (res_slot_ovr[s] !== e.ovr[lane]) fail($sformatf("slot %0d ovr", s));
            if (res_slot_ovr_prev[s] !== prev)
              fail($sformatf("slot %0d ovr_prev, lane %0d", s, lane));
            if (e.valid && res_slot_code[12*s+:12] !== e.code[12*lane+:12])
              fail($sformatf("slot %0d code", s));
            if (lane == 0 && cycle >= 3 && aligned[cycle-3].tag[TAG_RES_LSB+LANES-1])
              lane0_after15++;
            if (prev) ovr_prev_seen++;
            slots_checked++;
          end
        end
      end

      if (ovr_sticky !== sticky) fail($sformatf("sticky %h, expected %h", ovr_sticky, sticky));
      sticky = ovr_clear ? 16'h0 : sticky;
      if (cycle >= 2 && aligned[cycle-2].valid) sticky = sticky | aligned[cycle-2].ovr;

      if (inputs.exists(cycle - 8)) inputs.delete(cycle - 8);
      if (aligned.exists(cycle - 8)) aligned.delete(cycle - 8);
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int valid_gap_pct;
  int ovr_pct;

  task automatic drive_cycle();
    int lanes [$];
    int first;
    @(negedge clk);
    s_adc_data = {6{$urandom()}};
    s_adc_ovr  = '0;
    for (int k = 0; k < 16; k++) s_adc_ovr[k] = ($urandom_range(99) < ovr_pct);
    s_adc_valid = ($urandom_range(99) >= valid_gap_pct);
    cfg_iter = TAG_ITER_W'($urandom());
    cfg_form = 1'($urandom());
    bank_active = 1'($urandom());
    bank_model = 1'($urandom());
    ovr_clear = ($urandom_range(49) == 0);

    // Reserved lanes at least 7 apart, lane 0 often right after lane 15
    first = ($urandom_range(3) == 0) ? 0 : int'($urandom_range(15));
    for (int lane = first; lane < 16; lane += 7 + int'($urandom_range(3))) begin
      if ($urandom_range(3) != 0) lanes.push_back(lane);
    end
    if ($urandom_range(2) == 0) lanes = {};
    if ($urandom_range(3) == 0) lanes = {0, 15};
    sched_res_mask   = '0;
    sched_slot_valid = '0;
    sched_slot_lane  = 12'($urandom());
    sched_slot_phase = {3{$urandom()}};
    sched_ref_error  = ($urandom_range(3) == 0);
    foreach (lanes[i]) begin
      sched_res_mask[lanes[i]] = 1'b1;
      sched_slot_valid[i] = 1'b1;
      sched_slot_lane[4*i+:4] = 4'(lanes[i]);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    valid_blocks = 0;
    slots_checked = 0;
    lane0_after15 = 0;
    ovr_prev_seen = 0;
    error_slots = 0;
    valid_gap_pct = 0;
    ovr_pct = 5;
    cfg_lane_delay = '0;
    s_adc_valid = 1'b0;
    repeat (3) drive_cycle();
    rst_n = 1'b1;

    // Delays 0, then every lane pattern class, with and without gaps
    repeat (500) drive_cycle();
    for (int run = 0; run < RUN_CYCLES / 500; run++) begin
      case (run % 4)
        0: cfg_lane_delay = '0;
        1: cfg_lane_delay = 32'hFFFF_FFFF;
        default: cfg_lane_delay = $urandom();
      endcase
      valid_gap_pct = (run % 3 == 0) ? 0 : int'($urandom_range(1, 20));
      ovr_pct = int'($urandom_range(1, 20));
      repeat (500) drive_cycle();
    end

    // Reset under traffic with delays set
    cfg_lane_delay = 32'hE4E4_E4E4;
    repeat (20) drive_cycle();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) drive_cycle();
    rst_n = 1'b1;
    repeat (500) drive_cycle();

    $display("valid blocks %0d, slots checked %0d, lane 0 after lane 15 %0d, ovr_prev set %0d",
             valid_blocks, slots_checked, lane0_after15, ovr_prev_seen);
    if (lane0_after15 == 0 || ovr_prev_seen == 0) fail("lane 15 then lane 0 case not exercised");
    if (error_slots == 0) fail("no block with slots under a reference error");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d mismatches", errors);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", MAX_CYCLES);
    $finish;
  end

endmodule
