// =============================================================================
// tb_mk_calsched.sv : sequencer, NCO and lead delay line testbench
// =============================================================================

module tb_mk_calsched;

  localparam int MAX_CYCLES = 400000;
  localparam real PI = 3.14159265358979323846;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 5:0] cfg_msigma;
  logic [ 5:0] cfg_lead;
  logic [ 1:0] cfg_mode;
  logic [31:0] cfg_ref_freq;
  logic [11:0] cfg_ref_amp;
  logic [31:0] cfg_trim_phase;
  logic [15:0] cal_inject;
  logic [11:0] cal_dac_word;
  logic [15:0] sched_res_mask;
  logic [ 2:0] sched_slot_valid;
  logic [11:0] sched_slot_lane;
  logic [95:0] sched_slot_phase;
  logic        lead_draining;

  always #2 clk = ~clk;

  mk_calsched dut (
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
      .lead_draining   (lead_draining)
  );

  // ---------------------------------------------------------------------------
  // Reference model on absolute sample indices
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [15:0] mask;
    int          count;
    int          lane[3];
    logic [31:0] phase[3];
  } entry_t;

  entry_t        line          [longint];
  longint        cycle;
  longint        next_instant;
  longint        last_instant;
  int            msigma_prev;
  logic   [31:0] phase;
  int            lead_force;
  int            lead_new;
  bit            draining;
  longint        drain_end;
  longint        clear_point;
  longint        last_strobe;
  int            min_spacing;
  int            errors;
  longint        strobes;
  longint        reserved_seen;
  longint        drains;

  function automatic int cos_quarter_ref(int r);
    return int'($floor(131071.0 * $cos(PI / 2.0 * r / 1024.0) + 0.5));
  endfunction

  function automatic int cos_ref(int i);
    int q, r;
    q = i / 1024;
    r = i % 1024;
    case (q)
      0: return cos_quarter_ref(r);
      1: return -cos_quarter_ref(1024 - r);
      2: return -cos_quarter_ref(r);
      default: return cos_quarter_ref(1024 - r);
    endcase
  endfunction

  function automatic logic [11:0] dac_ref(logic [31:0] p, logic [11:0] amp);
    logic [31:0] rounded;
    longint product;
    int index;
    rounded = p + 32'h0008_0000;
    index   = int'(rounded >> 20);
    product = longint'(amp) * longint'(cos_ref(index));
    return 12'((product + 65536) >>> 17);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 12) $display("cycle %0d: %s", cycle, what);
  endtask

  function automatic void model_reset();
    line.delete();
    cycle        = 0;
    next_instant = 0;
    last_instant = -1;
    msigma_prev  = 0;
    phase        = 32'h0;
    lead_force   = 0;
    lead_new     = 0;
    draining     = 1'b0;
    drain_end    = 0;
    clear_point  = 0;
    last_strobe  = -1000;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      longint base;
      int m;
      int hits[$];
      bit suppress;
      entry_t now;
      entry_t expect_entry;
      longint source;

      hits.delete();
      base = 16 * cycle;
      m = int'(cfg_msigma);

      // Sequence
      if (cycle > 0 && m != msigma_prev) begin
        next_instant = (last_instant < 0) ? base : last_instant + longint'(m);
        if (next_instant < base) next_instant = base;
      end
      msigma_prev = m;
      while (next_instant < base + 16) begin
        hits.push_back(int'(next_instant - base));
        last_instant = next_instant;
        next_instant += m;
      end

      // Lead change. The drain ends by taking the lead written when it began,
      // and LEAD is sampled again in that cycle.
      if (draining && cycle == drain_end) begin
        draining    = 1'b0;
        lead_force  = lead_new;
        clear_point = cycle;
      end
      if (!draining && int'(cfg_lead) != lead_force) begin
        if (lead_force == 0) begin
          lead_force  = int'(cfg_lead);
          clear_point = cycle;
        end else begin
          draining  = 1'b1;
          lead_new  = int'(cfg_lead);
          drain_end = cycle + longint'(lead_force);
          drains++;
        end
      end
      suppress  = draining || (cfg_mode == 2'd3);

      // Entry of this cycle
      now.mask  = '0;
      now.count = 0;
      if (!suppress) begin
        foreach (hits[k]) begin
          now.mask[hits[k]] = 1'b1;
          now.lane[k] = hits[k];
          now.phase[k] = phase + 32'(hits[k]) * cfg_ref_freq + cfg_trim_phase;
          now.count++;
          if (16 * cycle + hits[k] - last_strobe < min_spacing)
            min_spacing = int'(16 * cycle + hits[k] - last_strobe);
          last_strobe = 16 * cycle + hits[k];
        end
      end
      line[cycle] = now;
      strobes += now.count;

      // Entry at mk_ingest
      source = cycle - lead_force;
      expect_entry.mask = '0;
      expect_entry.count = 0;
      if (source >= clear_point && line.exists(source)) expect_entry = line[source];
      if (line.exists(cycle - 80)) line.delete(cycle - 80);
      reserved_seen += expect_entry.count;

      // Compare
      if (cal_inject !== now.mask)
        fail($sformatf("cal_inject %h, expected %h", cal_inject, now.mask));
      if (cal_dac_word !== dac_ref(phase, cfg_ref_amp))
        fail($sformatf("dac %h, expected %h", cal_dac_word, dac_ref(phase, cfg_ref_amp)));
      if (lead_draining !== draining)
        fail($sformatf("lead_draining %b, expected %b", lead_draining, draining));
      if (sched_res_mask !== expect_entry.mask)
        fail($sformatf(
             "res mask %h, expected %h (lead %0d)", sched_res_mask, expect_entry.mask, lead_force));
      for (int s = 0; s < 3; s++) begin
        if (sched_slot_valid[s] !== (s < expect_entry.count)) fail($sformatf("slot %0d valid", s));
        else if (s < expect_entry.count) begin
          if (sched_slot_lane[4*s+:4] !== 4'(expect_entry.lane[s]))
            fail($sformatf("slot %0d lane", s));
          if (sched_slot_phase[32*s+:32] !== expect_entry.phase[s])
            fail($sformatf("slot %0d phase", s));
        end
      end

      phase = phase + (cfg_ref_freq << 4);
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic step(int n = 1);
    repeat (n) begin
      @(negedge clk);
    end
  endtask

  function automatic logic [5:0] random_msigma();
    return 6'(7 + 2 * $urandom_range(28));
  endfunction

  // Msigma change from one value to another at every residue of the block
  // index modulo the old value.
  task automatic msigma_sweep(int from, int to);
    for (int residue = 0; residue < from; residue++) begin
      cfg_msigma = 6'(from);
      step($urandom_range(3, 12));
      while ((cycle + 1) % from != residue) step();
      cfg_msigma = 6'(to);
      step($urandom_range(1, 8));
    end
  endtask

  logic [5:0] lead_steps[8] = '{6'd1, 6'd2, 6'd0, 6'd3, 6'd63, 6'd1, 6'd0, 6'd17};

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    min_spacing    = 1000;
    strobes        = 0;
    reserved_seen  = 0;
    drains         = 0;
    cfg_msigma     = 6'd7;
    cfg_lead       = 6'd0;
    cfg_mode       = 2'd0;
    cfg_ref_freq   = 32'h0980_0000;
    cfg_ref_amp    = 12'h400;
    cfg_trim_phase = 32'h0;
    step(4);
    rst_n = 1'b1;

    // Msigma changes of the design review at every residue, lead 0 and 5
    msigma_sweep(7, 9);
    msigma_sweep(9, 7);
    msigma_sweep(63, 7);
    msigma_sweep(7, 7);
    cfg_lead = 6'd5;
    msigma_sweep(7, 9);
    msigma_sweep(9, 7);
    msigma_sweep(63, 7);
    msigma_sweep(7, 7);

    // Lead changes, including writes during a drain and back to 0
    foreach (lead_steps[i]) begin
      cfg_lead = lead_steps[i];
      step($urandom_range(1, 90));
    end
    cfg_lead = 6'd20;
    step(3);
    cfg_lead = 6'd4;
    step(5);
    cfg_lead = 6'd9;
    step(40);

    // Calibration off
    cfg_mode = 2'd3;
    step(50);
    cfg_mode = 2'd1;
    step(50);

    // Random mix of every input
    repeat (20000) begin
      if ($urandom_range(99) < 3) cfg_msigma = random_msigma();
      if ($urandom_range(199) < 1) cfg_lead = 6'($urandom_range(63));
      if ($urandom_range(199) < 2) cfg_lead = 6'($urandom_range(3));
      if ($urandom_range(199) < 2) cfg_mode = 2'($urandom_range(3));
      if ($urandom_range(99) < 2) cfg_ref_freq = $urandom();
      if ($urandom_range(99) < 2) cfg_ref_amp = 12'($urandom_range(2047));
      if ($urandom_range(99) < 2) cfg_trim_phase = $urandom();
      step();
    end

    // Reset under traffic with a lead in force
    cfg_mode = 2'd0;
    cfg_lead = 6'd12;
    step(100);
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(300);

    $display("cycles %0d, strobes %0d, reserved at ingest %0d, drains %0d, min spacing %0d", cycle,
             strobes, reserved_seen, drains, min_spacing);
    if (min_spacing < 7) fail("instants closer than 7 samples");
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
