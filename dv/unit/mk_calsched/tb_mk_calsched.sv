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
  logic        sched_ref_error;
  logic        lead_draining;
  logic        ref_error;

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
      .sched_ref_error (sched_ref_error),
      .lead_draining   (lead_draining),
      .ref_error       (ref_error)
  );

  // ---------------------------------------------------------------------------
  // Reference model on absolute sample indices
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [15:0] mask;
    int          count;
    int          lane[3];
    logic [31:0] phase[3];
    logic        error;
    int          msigma;
  } entry_t;

  // Register values after reset
  localparam logic [5:0] MSIGMA_RESET = 6'd7;
  localparam logic [5:0] LEAD_RESET = 6'd0;
  localparam logic [1:0] MODE_RESET = 2'd0;
  localparam logic [31:0] REF_FREQ_RESET = 32'h0980_0000;
  localparam logic [11:0] REF_AMP_RESET = 12'h400;
  localparam logic [31:0] TRIM_PHASE_RESET = 32'h0;

  entry_t        line             [longint];
  longint        cycle;
  logic   [ 5:0] force_msigma;
  logic   [ 5:0] force_lead;
  logic   [ 1:0] force_mode;
  logic   [31:0] force_freq;
  logic   [11:0] force_amp;
  logic   [31:0] force_trim;
  longint        next_instant;
  longint        last_instant;
  int            msigma_prev;
  logic   [31:0] phase;
  int            lead_force;
  int            lead_new;
  int            hold_left;
  bit            draining;
  longint        drain_end;
  longint        clear_point;
  longint        last_strobe;
  int            min_spacing;
  int            errors;
  longint        strobes;
  longint        reserved_seen;
  longint        drains;
  longint        held_cycles;
  longint        second_drains;
  longint        jumps;
  longint        restarts;
  longint        reads_by_lead    [ 3];
  longint        off_instants;
  longint        drain_instants;
  longint        reset_cycles;
  longint        longest_wait;
  int            changes_seen     [int];
  longint        edge_cycles      [logic     [31:0]];
  longint        error_slots      [ 3];
  longint        error_in_flight  [ 3];
  longint        error_rises;
  longint        error_falls;
  logic          error_prev;

  // Reserved instants at mk_ingest as stream sample indices. In a steady
  // window the stream keeps one lattice of the window's Msigma, and a lane
  // returns no sooner than seven blocks.
  longint        last_port;
  longint        lane_port        [16];
  int            min_port_spacing;
  bit            steady_on;
  int            steady_msigma;
  longint        steady_anchor;
  longint        steady_seen;

  // Reference band of the estimator specification, section 10.2, on the
  // signed step: |F| <= 0.4 turn
  function automatic logic band_error(logic [31:0] ref_freq);
    longint step;
    step = longint'($signed(ref_freq));
    return step > 64'sd1717986918 || step < -64'sd1717986918;
  endfunction

  function automatic int lead_class(int lead);
    return (lead == 0) ? 0 : (lead == 63) ? 2 : 1;
  endfunction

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
    hold_left    = 0;
    draining     = 1'b0;
    drain_end    = 0;
    clear_point  = 0;
    last_strobe  = -1000;
    error_prev   = 1'b0;
    last_port    = -1000;
    foreach (lane_port[k]) lane_port[k] = -1000;
    force_msigma = MSIGMA_RESET;
    force_lead   = LEAD_RESET;
    force_mode   = MODE_RESET;
    force_freq   = REF_FREQ_RESET;
    force_amp    = REF_AMP_RESET;
    force_trim   = TRIM_PHASE_RESET;
  endfunction

  // Key of a Msigma change: lead in force, old and new value, and the offset
  // of the pending instant from the first sample of the block
  function automatic int change_key(int lead, int from, int to, int offset);
    return ((lead * 64 + from) * 64 + to) * 64 + offset;
  endfunction

  // The settings in force for a cycle are the inputs of the cycle before, so
  // the model takes them at the end of every cycle it evaluates.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      reset_cycles++;
      if (cal_inject !== 16'h0) fail($sformatf("cal_inject %h while rst_n is low", cal_inject));
    end else begin
      longint base;
      int m;
      int hits[$];
      bit suppress;
      bit drain_ended;
      bit held;
      entry_t now;
      entry_t expect_entry;
      longint source;

      hits.delete();
      base = 16 * cycle;
      m = int'(force_msigma);

      // Lead change. The drain ends by taking the lead written when it began,
      // and LEAD is sampled again in that cycle. A decrease by D holds the
      // sequence in the first D cycles of its drain.
      drain_ended = 1'b0;
      if (draining && cycle == drain_end) begin
        draining    = 1'b0;
        lead_force  = lead_new;
        clear_point = cycle;
        drain_ended = 1'b1;
      end
      if (!draining && int'(force_lead) != lead_force) begin
        if (lead_force == 0) begin
          lead_force  = int'(force_lead);
          clear_point = cycle;
          jumps++;
        end else begin
          draining  = 1'b1;
          lead_new  = int'(force_lead);
          drain_end = cycle + longint'(lead_force);
          if (lead_new < lead_force) hold_left = lead_force - lead_new;
          drains++;
          if (drain_ended) second_drains++;
        end
      end
      held = hold_left > 0;
      if (held) hold_left--;

      // Sequence. A held cycle is left out, so every later instant moves one
      // block on and the Msigma in force is not taken.
      if (held) begin
        next_instant += 16;
        last_instant += 16;
        held_cycles++;
      end else begin
        if (cycle > 0 && m != msigma_prev) begin
          changes_seen[change_key(lead_force, msigma_prev, m, int'(next_instant-base))] = 1;
          restarts++;
          next_instant = (last_instant < 0) ? base : last_instant + longint'(m);
          if (next_instant < base) next_instant = base;
        end
        msigma_prev = m;
        while (next_instant < base + 16) begin
          hits.push_back(int'(next_instant - base));
          last_instant = next_instant;
          next_instant += m;
        end
        if (last_instant >= 0 && base + 16 - last_instant > longest_wait)
          longest_wait = base + 16 - last_instant;
      end
      suppress = draining || (force_mode == 2'd3);
      if (draining) drain_instants += hits.size();
      else if (force_mode == 2'd3) off_instants += hits.size();

      // Entry of this cycle
      now.mask   = '0;
      now.count  = 0;
      now.error  = band_error(force_freq);
      now.msigma = msigma_prev;
      if (edge_cycles.exists(force_freq)) edge_cycles[force_freq]++;
      if (now.error && !error_prev) error_rises++;
      if (!now.error && error_prev) error_falls++;
      error_prev = now.error;
      if (!suppress) begin
        foreach (hits[k]) begin
          now.mask[hits[k]] = 1'b1;
          now.lane[k] = hits[k];
          now.phase[k] = phase + 32'(hits[k]) * force_freq + force_trim;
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
      expect_entry.error = 1'b0;
      if (source >= clear_point && line.exists(source)) expect_entry = line[source];
      if (expect_entry.error && expect_entry.count > 0) error_slots[lead_class(lead_force)]++;
      if (expect_entry.count > 0 && expect_entry.error != now.error)
        error_in_flight[lead_class(lead_force)]++;
      if (line.exists(cycle - 80)) line.delete(cycle - 80);
      reserved_seen += expect_entry.count;
      if (expect_entry.count > 0) reads_by_lead[(lead_force>2)?2 : lead_force]++;

      // Compare
      if (cal_inject !== now.mask)
        fail($sformatf("cal_inject %h, expected %h", cal_inject, now.mask));
      if (cal_dac_word !== dac_ref(phase, force_amp))
        fail($sformatf("dac %h, expected %h", cal_dac_word, dac_ref(phase, force_amp)));
      if (lead_draining !== draining)
        fail($sformatf("lead_draining %b, expected %b", lead_draining, draining));
      if (ref_error !== now.error)
        fail($sformatf("ref_error %b, expected %b (REF_FREQ %h)", ref_error, now.error, force_freq
             ));
      if (sched_ref_error !== expect_entry.error)
        fail($sformatf(
             "sched_ref_error %b, expected %b (lead %0d)",
             sched_ref_error,
             expect_entry.error,
             lead_force
             ));
      if (sched_res_mask !== expect_entry.mask)
        fail($sformatf(
             "res mask %h, expected %h (lead %0d)", sched_res_mask, expect_entry.mask, lead_force));

      // Stream spacing at mk_ingest, no closer than the Msigma that placed
      // the later instant
      for (int l = 0; l < 16; l++) begin
        if (sched_res_mask[l]) begin
          longint port;
          int bound;
          port  = base + l;
          bound = (expect_entry.count > 0) ? expect_entry.msigma : 7;
          if (port - last_port < bound)
            fail($sformatf("stream instants %0d and %0d closer than %0d", last_port, port, bound));
          if (port - last_port < min_port_spacing) min_port_spacing = int'(port - last_port);
          if (steady_on) begin
            if (port - lane_port[l] < 7 * 16)
              fail($sformatf("lane %0d back after %0d samples", l, port - lane_port[l]));
            if (steady_anchor < 0) steady_anchor = port;
            else if ((port - steady_anchor) % steady_msigma != 0)
              fail($sformatf(
                   "stream instant %0d off the lattice of %0d at Msigma %0d",
                   port,
                   steady_anchor,
                   steady_msigma
                   ));
            steady_seen++;
          end
          last_port    = port;
          lane_port[l] = port;
        end
      end
      for (int s = 0; s < 3; s++) begin
        if (sched_slot_valid[s] !== (s < expect_entry.count)) fail($sformatf("slot %0d valid", s));
        else if (s < expect_entry.count) begin
          if (sched_slot_lane[4*s+:4] !== 4'(expect_entry.lane[s]))
            fail($sformatf("slot %0d lane", s));
          if (sched_slot_phase[32*s+:32] !== expect_entry.phase[s])
            fail($sformatf("slot %0d phase", s));
        end
      end

      phase = phase + (force_freq << 4);
      cycle++;

      // Settings in force for the next cycle
      force_msigma = cfg_msigma;
      force_lead   = cfg_lead;
      force_mode   = cfg_mode;
      force_freq   = cfg_ref_freq;
      force_amp    = cfg_ref_amp;
      force_trim   = cfg_trim_phase;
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

  // Offset of the pending instant of the next cycle from its first sample,
  // while the Msigma in force stays at m. A write made now is in force from
  // that cycle.
  function automatic int pending_offset(int m);
    return int'(((next_instant - 16 * (cycle + 1)) % m + m) % m);
  endfunction

  // Msigma change from one value to another at every offset of the pending
  // instant, which covers every residue of the block index modulo the old value
  task automatic msigma_sweep(int from, int to);
    for (int residue = 0; residue < from; residue++) begin
      cfg_msigma = 6'(from);
      step($urandom_range(3, 12));
      while (pending_offset(from) != residue) step();
      cfg_msigma = 6'(to);
      step($urandom_range(2, 8));
    end
  endtask

  // Every offset of a Msigma change seen by the model at the given lead
  function automatic bit sweep_covered(int lead, int from, int to);
    for (int offset = 0; offset < from; offset++) begin
      if (!changes_seen.exists(change_key(lead, from, to, offset))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Lead decrease at a steady Msigma. The first lead is taken from lead 0,
  // and the second is written after hold_cycles, or when hold_cycles is 0, so
  // that it is in force from a cycle whose previous block ends on an instant.
  // The stream at mk_ingest must keep its lattice from the first instant
  // delivered under the first lead.
  task automatic lead_decrease(int msigma, int from, int to, int hold_cycles);
    longint seen_before;
    cfg_msigma = 6'(msigma);
    cfg_lead   = 6'd0;
    step(80);
    cfg_lead = 6'(from);
    step(2);
    steady_msigma = msigma;
    steady_anchor = -1;
    steady_seen   = 0;
    steady_on     = 1'b1;
    if (hold_cycles > 0) begin
      step(hold_cycles);
    end else begin
      step(from);
      while (pending_offset(msigma) != msigma - 1) step();
    end
    cfg_lead = 6'(to);
    step(from + 1);
    seen_before = steady_seen;
    step(to + 80);
    steady_on = 1'b0;
    if (seen_before == 0 || steady_seen == seen_before)
      fail($sformatf("lead %0d to %0d at Msigma %0d: no instant on both sides", from, to, msigma));
  endtask

  task automatic check_coverage();
    int pairs[4][2] = '{'{7, 9}, '{9, 7}, '{63, 7}, '{7, 7}};
    foreach (pairs[i]) begin
      if (pairs[i][0] == pairs[i][1]) continue;
      foreach (sweep_leads[k]) begin
        if (!sweep_covered(sweep_leads[k], pairs[i][0], pairs[i][1]))
          fail($sformatf(
               "Msigma %0d to %0d at lead %0d not seen at every offset",
               pairs[i][0],
               pairs[i][1],
               sweep_leads[k]
               ));
      end
    end
    if (second_drains == 0) fail("no drain started as another ended");
    if (jumps == 0) fail("no lead change from lead 0");
    if (off_instants == 0) fail("no instant suppressed by the off mode");
    if (drain_instants == 0) fail("no instant suppressed by a drain");
    if (held_cycles == 0) fail("no cycle held by a lead decrease");
    foreach (reads_by_lead[k]) begin
      if (reads_by_lead[k] == 0) fail($sformatf("no entry read at lead class %0d", k));
    end
    if (reset_cycles < 6) fail("reset checks not run");
    foreach (band_edges[k]) begin
      if (edge_cycles[band_edges[k]] == 0)
        fail($sformatf("REF_FREQ %h never in force", band_edges[k]));
    end
    foreach (error_slots[k]) begin
      if (error_slots[k] == 0)
        fail($sformatf("no slot under a reference error at lead class %0d", k));
    end
    if (error_in_flight[1] == 0 || error_in_flight[2] == 0)
      fail("no slot whose error differs from the one in force at a lead above 0");
    if (error_rises < 4 || error_falls < 4) fail("too few changes of the reference error");
    if (longest_wait != 63)
      fail($sformatf("longest distance back to an instant %0d, expected 63", longest_wait));
  endtask

  int sweep_leads[2] = '{0, 5};
  logic [31:0] band_edges[8] = '{
      32'h6666_6666,
      32'h6666_6667,
      32'h9999_9999,
      32'h9999_999A,
      32'h6666_6667,
      32'h7D00_0000,
      32'h8000_0000,
      32'h9999_999A
  };
  logic [5:0] edge_leads[3] = '{6'd0, 6'd63, 6'd9};
  int edge_holds[4] = '{1, 3, 90, 20};
  logic [5:0] lead_steps[8] = '{6'd1, 6'd2, 6'd0, 6'd3, 6'd63, 6'd1, 6'd0, 6'd17};
  longint total_cycles;

  always @(posedge clk) if (rst_n) total_cycles++;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (band_edges[k]) edge_cycles[band_edges[k]] = 0;
    errors           = 0;
    min_spacing      = 1000;
    min_port_spacing = 1000;
    steady_on        = 1'b0;
    strobes          = 0;
    reserved_seen    = 0;
    drains           = 0;

    // Inputs away from the reset values, so cycle 0 runs on the reset values
    // and cycle 1 on these
    cfg_msigma       = 6'd9;
    cfg_lead         = 6'd0;
    cfg_mode         = 2'd3;
    cfg_ref_freq     = 32'h3400_0000;
    cfg_ref_amp      = 12'h7FF;
    cfg_trim_phase   = 32'h1234_5678;
    step(4);
    rst_n = 1'b1;
    step(2);
    cfg_mode       = 2'd0;
    cfg_ref_freq   = 32'h0980_0000;
    cfg_ref_amp    = 12'h400;
    cfg_trim_phase = 32'h0;

    // Lead decreases, 5 to 0 after an instant on lane 15 and 40 to 3
    lead_decrease(9, 5, 0, 0);
    lead_decrease(7, 40, 3, 4);
    cfg_lead = 6'd0;

    // Msigma changes at every residue, lead 0 and 5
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

    // A write in the last cycle of a drain, and one in the cycle it ends
    cfg_lead = 6'd6;
    step(2);
    cfg_lead = 6'd2;
    step(8);
    cfg_lead = 6'd3;
    step(1);
    cfg_lead = 6'd1;
    step(20);

    // Msigma 63 held until an instant falls on lane 1, so the next one is on
    // lane 0 four blocks later, at the longest distance the sequence allows
    cfg_msigma = 6'd63;
    step(70);

    // Calibration off
    cfg_mode = 2'd3;
    step(50);
    cfg_mode = 2'd1;
    step(50);

    // Reference band edges at leads 0, 63 and 9. Each value is held for a few
    // cycles or for longer than the lead, so that errors change in the line.
    cfg_mode = 2'd0;
    foreach (edge_leads[i]) begin
      cfg_lead = edge_leads[i];
      step(140);
      foreach (band_edges[k]) begin
        cfg_ref_freq = band_edges[k];
        step(edge_holds[k%4]);
      end
      cfg_msigma = 6'd9;
      foreach (band_edges[k]) begin
        cfg_ref_freq = band_edges[$size(band_edges)-1-k];
        step(edge_holds[(k+1)%4]);
      end
      cfg_msigma   = 6'd7;
      cfg_ref_freq = 32'h3400_0000;
      step(70);
    end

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

    // One-cycle reset in the middle of a drain, other settings held away
    // from their reset values
    cfg_msigma = 6'd11;
    cfg_ref_freq = 32'h3400_0000;
    cfg_trim_phase = 32'h8000_0001;
    cfg_lead = 6'd30;
    step(45);
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    step(200);

    check_coverage();
    $display("cycles %0d, strobes %0d, reserved at ingest %0d, Msigma changes %0d", total_cycles,
             strobes, reserved_seen, restarts);
    $display("drains %0d (%0d started as one ended), jumps from lead 0 %0d, min spacing %0d",
             drains, second_drains, jumps, min_spacing);
    $display("held cycles %0d, min spacing at mk_ingest %0d", held_cycles, min_port_spacing);
    $display("entries read at lead 0, 1, 2+: %0d %0d %0d, suppressed off %0d, by drain %0d",
             reads_by_lead[0], reads_by_lead[1], reads_by_lead[2], off_instants, drain_instants);
    $display("reference error: %0d rises, %0d falls, slots at lead 0, 1-62, 63: %0d %0d %0d",
             error_rises, error_falls, error_slots[0], error_slots[1], error_slots[2]);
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
