// =============================================================================
// tb_env.svh : plant, replicas and checks around mk_top, cycle by cycle
// =============================================================================

class tb_env;
  tb_rng rng;
  tb_rng plant_rng;
  tb_converter conv;
  tb_calpath path;
  tb_apb_driver apb;
  tb_axis_sink sink;
  tb_recorder rec;
  tb_shadow shadow;
  tb_scoreboard sb;

  // ---------------------------------------------------------------------------
  // Clock count and reset
  // ---------------------------------------------------------------------------
  longint cycle;  // testbench clock count, continuous through resets
  longint reset_until;  // rst_n low while cycle < reset_until
  longint reset_end;  // testbench cycle of the block's cycle 0
  bit in_reset;
  bit prev_reset;

  // ---------------------------------------------------------------------------
  // Stimulus of the current cycle
  // ---------------------------------------------------------------------------
  bit rst_n;
  bit adc_valid;
  bit [LANES*ADC_W-1:0] adc_data;
  bit [LANES-1:0] adc_ovr;
  bit tready;

  // valid gaps over testbench cycles [start, end)
  longint gap_start[$];
  longint gap_end[$];

  // plant events
  int ovr_on_next_cal;  // lane whose next calibration sample clips, -1 none
  longint ovr_cal_sample;  // sample index where it was applied
  real outlier_rate;  // share of calibration samples replaced by random codes
  bit random_codes;  // every lane a random code, over-range clear
  longint outlier_from;  // replacement span [outlier_from, outlier_to), all when negative
  longint outlier_to;
  longint outlier_draws;  // reserved samples drawn for replacement
  longint outliers;
  longint event_samples[$];  // samples outside normal operation
  longint reject_samples[$];  // reserved samples the guard must reject
  longint invalid_reserved;  // strobed lanes of invalid blocks since reset
  longint beats_seen;  // accepted beats, and those with the out-of-band flag
  longint beats_oob;

  // ---------------------------------------------------------------------------
  // Histories, indexed by testbench cycle modulo HISTORY
  // ---------------------------------------------------------------------------
  bit [LANES-1:0] strobe_ring[HISTORY];
  longint strobe_cycle[HISTORY];
  bit [31:0] nco_phase_ring[HISTORY];
  bit [31:0] nco_freq_ring[HISTORY];
  int nco_amp_ring[HISTORY];
  bit valid_ring[HISTORY];
  bit [LANES-1:0] ovr_ring[HISTORY];
  tb_block blocks[longint];

  // ---------------------------------------------------------------------------
  // Replicas of the inject timeline (interface specification, section 3)
  // ---------------------------------------------------------------------------
  bit [31:0] nco_phase;
  longint seq_next;  // next instant, samples from cycle 0
  longint seq_last;
  int seq_msigma;
  int lead_force;
  int lead_pending;
  longint drain_until;  // block cycles, exclusive
  longint hold_until;  // sequence held before this cycle by a lead decrease
  longint line_clear;  // first inject cycle whose entries survive
  longint last_strobe;  // sample index of the last observed strobe
  bit check_inject;

  // CMD pulses in the next cycle
  bit discard_next;
  bit discard_now;
  bit clear_next;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  int errors;
  string issues[$];
  int cover_count[string];
  bit [LANES-1:0] last_reserved;
  longint last_commit;
  bit finished;
  longint budget;

  // ---------------------------------------------------------------------------
  // Reconstructed-flag monitor, on while recon_msigma is not zero
  // ---------------------------------------------------------------------------
  int recon_msigma;  // least distance of two flagged samples
  longint recon_last;  // stream sample of the last flagged lane
  longint recon_lane_block[LANES];  // block of the last flagged sample of each lane
  longint recon_sample[$];  // flagged stream samples, in order
  real recon_error[$];  // |output - ideal| of each, full scale

  function new(longint seed, string dir, string test);
    rng             = new(seed);
    plant_rng       = new(seed + 1000);
    conv            = new();
    path            = new();
    apb             = new(rng);
    sink            = new(rng);
    rec             = new(dir, test);
    shadow          = new();
    sb              = new();
    cycle           = 0;
    reset_until     = 4;
    reset_end       = 4;
    errors          = 0;
    finished        = 0;
    budget          = 20000;
    check_inject    = 1;
    ovr_on_next_cal = -1;
    ovr_cal_sample  = -1;
    outlier_rate    = 0.0;
    outlier_from    = 0;
    outlier_to      = -1;
    outlier_draws   = 0;
    outliers        = 0;
    beats_seen      = 0;
    beats_oob       = 0;
    last_commit     = -1000;
    random_codes    = 0;
    recon_msigma    = 0;
    recon_last      = -1000;
    foreach (recon_lane_block[k]) recon_lane_block[k] = -1000;
    foreach (strobe_cycle[i]) strobe_cycle[i] = -1;
    restart();
  endfunction

  function void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
    if (errors == 30) $display("ERROR further errors are counted, not printed");
  endfunction

  // A missed figure of the requirements also goes to meta.txt, so that
  // check.py can tell it from a fault of the run.
  function void miss_target(string text);
    rec.note($sformatf("missed %s", text));
    $display("TARGET MISSED cycle %0d: %s", cycle, text);
    error(text);
  endfunction

  function void flush_issues();
    while (issues.size() != 0) error(issues.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Reset control
  // ---------------------------------------------------------------------------
  function void assert_reset(int length);
    reset_until = cycle + length;
    reset_end   = reset_until;
  endfunction

  function longint model_cycle();
    return cycle - reset_end;
  endfunction

  function void restart();
    shadow.reset();
    nco_phase        = 0;
    seq_next         = 0;
    seq_last         = -1000;
    seq_msigma       = 7;
    lead_force       = 0;
    lead_pending     = -1;
    drain_until      = 0;
    hold_until       = 0;
    line_clear       = 0;
    last_strobe      = -1000;
    discard_next     = 0;
    discard_now      = 0;
    clear_next       = 0;
    invalid_reserved = 0;
  endfunction

  function bit valid_at(longint c);
    foreach (gap_start[i]) if (c >= gap_start[i] && c < gap_end[i]) return 0;
    return 1;
  endfunction

  function void add_gap(longint start, int length);
    gap_start.push_back(start);
    gap_end.push_back(start + length);
  endfunction

  // ---------------------------------------------------------------------------
  // Start of a cycle: reset, APB and TREADY
  // ---------------------------------------------------------------------------
  function void begin_cycle();
    in_reset = cycle < reset_until;
    rst_n    = !in_reset;
    apb.drive(cycle, in_reset, cycle + 1 == reset_until);
    tready    = sink.ready(cycle);
    adc_valid = valid_at(cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Plant: strobes of this cycle are known, the ADC lanes are produced
  // ---------------------------------------------------------------------------
  function void plant_cycle(bit [LANES-1:0] strobes);
    int slot = int'(cycle % HISTORY);
    strobe_ring[slot]    = in_reset ? '0 : strobes;
    strobe_cycle[slot]   = cycle;
    nco_phase_ring[slot] = nco_phase;
    nco_freq_ring[slot]  = shadow.get_inject(REG_REF_FREQ);
    nco_amp_ring[slot]   = int'(shadow.get_inject(REG_REF_AMP) & 32'hFFF);
    valid_ring[slot]     = adc_valid && !in_reset;

    for (int k = 0; k < LANES; k++) begin
      longint b = cycle + conv.lane_early[k];
      longint n = 16 * b + k;
      longint source = b - path.lead;
      int source_slot = int'(((source % HISTORY) + HISTORY) % HISTORY);
      bit cal = 0;
      real a, g, p, v, amp, w, ph;
      logic [ADC_W-1:0] code;
      logic ovr;
      tb_block block;

      if (source > cycle) begin
        error($sformatf(
              "plant: lane %0d needs a strobe %0d cycles ahead; raise the lead", k, source - cycle
              ));
        source = cycle;
      end
      cal = strobe_cycle[source_slot] == source && strobe_ring[source_slot][k];
      conv.lane_params(k, n, a, g, p);
      if (cal) begin
        path.tone(n, nco_phase_ring[source_slot] + 32'(k) * nco_freq_ring[source_slot],
                  nco_freq_ring[source_slot], nco_amp_ring[source_slot], amp, w, ph);
        v = conv.tone_response(n, p, amp, w, ph) +
            path.transient(conv.input_at(real'(n) - path.settle, n), n, amp, w, ph);
      end else v = conv.input_response(n, p);
      conv.quantize(a + (1.0 + g) * v, code, ovr);
      if (random_codes) begin
        code = 12'(plant_rng.next());
        ovr  = 0;
      end

      if (cal && ovr_on_next_cal == k) begin
        cover_hit("over-range on a reserved sample");
        code = 12'h7FF;
        ovr = 1;
        ovr_on_next_cal = -1;
        ovr_cal_sample = n;
        rec.note($sformatf("spoiled %0h", n));
        event_samples.push_back(n);
        // A sample strobed under a reference configuration error is dropped
        // without a reject flag
        if (nco_freq_ring[source_slot] <= REF_BAND_HIGH || nco_freq_ring[source_slot] >= REF_BAND_LOW)
          reject_samples.push_back(n);
      end else if (cal && outlier_rate > 0.0 &&
                   (outlier_to < 0 || (n >= outlier_from && n < outlier_to))) begin
        outlier_draws++;
        if (plant_rng.uniform() < outlier_rate) begin
          code = 12'(plant_rng.next());
          ovr  = 0;
          outliers++;
          rec.note($sformatf("spoiled %0h", n));
          event_samples.push_back(n);
        end
      end
      adc_data[ADC_W*k+:ADC_W] = code;
      adc_ovr[k] = ovr;
      ovr_ring[slot][k] = ovr;

      if (!blocks.exists(b)) begin
        block = new();
        block.cycle = b;
        blocks[b] = block;
      end
      if (conv.in_burst(n)) blocks[b].event_hit = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of a cycle: record, check and advance the replicas
  // ---------------------------------------------------------------------------
  function void end_cycle(bit [LANES-1:0] strobes, bit [ADC_W-1:0] dac, bit tvalid,
                          bit [255:0] tdata, bit [39:0] tuser, bit pready, bit [31:0] prdata,
                          bit pslverr, bit irq);
    tb_apb_request req;
    tb_entry entry;
    longint c = model_cycle();

    // timeline
    if (in_reset) rec.reset_cycle(cycle);
    rec.inputs(cycle, adc_valid, adc_ovr, adc_data, tready);

    // APB
    if (apb.psel && apb.penable && !pready && !in_reset)
      error("PREADY low in an access phase outside reset");
    req = apb.finish(cycle, pready && !in_reset, prdata, pslverr);
    if (req != null) apb_completed(req);

    // ports in reset
    if (in_reset && !prev_reset && sb.held.size() != 0) cover_hit("reset with beats held");
    if (in_reset && apb.phase != 0) cover_hit("reset with an APB transfer started");
    if (in_reset) begin
      if (pready) error("PREADY high while rst_n is low");
      if (tvalid) error("TVALID high while rst_n is low");
      if (strobes != 0) error("cal_inject high while rst_n is low");
      if (irq) error("irq high while rst_n is low");
    end

    if (!in_reset) begin
      if (tvalid && tready) begin
        rec.beat(cycle, tdata, tuser);
        if (tuser[TUSER_EVT_LSB+EVT_REJECT]) cover_hit("guard event reject on a beat");
        beats_seen++;
        if (tuser[TUSER_EVT_LSB+EVT_OOB]) begin
          beats_oob++;
          cover_hit("guard event out of band on a beat");
        end
        if (tuser[TUSER_EVT_LSB+EVT_ROLLBACK]) cover_hit("guard event rollback on a beat");
        if (tuser[TUSER_EVT_LSB+EVT_ACQUIRE]) cover_hit("guard event acquisition on a beat");
      end
      rec.inject(cycle, strobes, dac, irq);
      check_timeline(c, strobes, dac);
      finish_block(c);
      if (discard_now && sb.held.size() > 1)
        cover_hit(tready ? "discard with a backlog, running" : "discard with a backlog, stalled");
      if (!tready && sb.held.size() >= FIFO_DEPTH && sb.pending.size() != 0
          && sb.pending[0].cycle + LAT_TOTAL - 1 == cycle)
        cover_hit("overflow, FIFO full with no acceptance");
      if (tvalid && tready && sb.held.size() != 0 && sb.held[0].block.cycle + LAT_TOTAL == cycle)
        cover_hit("beat accepted at the fixed latency");
      entry = sb.step(cycle, discard_now, tvalid, tready, tdata, tuser, issues);
      if (entry != null) sb.check_beat(entry, tdata, tuser, issues);
      if (entry != null && recon_msigma != 0) check_recon(entry.block, tdata, tuser);
      flush_issues();
      advance(c);
    end

    // register writes hold from the next cycle
    shadow.hold();
    if (req != null && req.write && !req.aborted && req.slverr == 0) begin
      bit [11:0] a = {req.addr[11:2], 2'b00};
      shadow.write(a, req.data, req.strb);
      if (a == REG_CMD && req.strb[0]) begin
        discard_next = req.data[CMD_DISCARD];
        clear_next   = req.data[CMD_CNT_CLEAR];
      end
    end

    if (in_reset) begin
      restart();
      sb.clear(reset_end);
      blocks.delete();
    end

    prev_reset   = in_reset;
    discard_now  = discard_next;
    discard_next = 0;
    if (clear_next) sb.counters_cleared();
    clear_next = 0;
    if (cycle >= budget) begin
      error($sformatf("watchdog: test still running after %0d cycles", budget));
      finished = 1;
    end
    cycle++;
  endfunction

  // ---------------------------------------------------------------------------
  // APB completion
  // ---------------------------------------------------------------------------
  function void apb_completed(tb_apb_request req);
    int expected = shadow.expected_slverr(req.write, req.addr, req.data, req.strb);
    if (cycle == reset_end) cover_hit("APB access phase in cycle 0 after reset");
    if (req.write && {req.addr[11:2], 2'b00} == REG_CMD && req.data[CMD_COMMIT]) begin
      if (sb.pending.size() != 0) cover_hit("commit with blocks in flight");
      if (cycle - last_commit < BANK_HOLDOFF) cover_hit("commit request inside the hold-off");
      last_commit = cycle;
    end
    if (req.write) rec.apb_write(cycle, req.addr, req.data, req.strb, req.slverr);
    else rec.apb_read(cycle, req.addr, req.rdata, req.slverr);
    if (req.slverr != expected[0])
      error($sformatf(
            "%s of 0x%03h: PSLVERR %0d, expected %0d",
            req.write ? "write" : "read",
            req.addr,
            req.slverr,
            expected
            ));
    if (!req.write && {req.addr[11:2], 2'b00} == REG_CMD && req.rdata != 0)
      error($sformatf("CMD reads %h, expected zero", req.rdata));
    if (!req.write) check_readback(req);
  endfunction

  // Property 2: readback never outside the clamp range
  function void check_readback(tb_apb_request req);
    bit [11:0] a = {req.addr[11:2], 2'b00};
    int field = a[3:2];
    int limit;
    longint v;
    if (req.slverr) return;
    if (req.write || a < REG_LIVE_BASE || a >= REG_BANK_DERIVED || field == 3) return;
    limit = field == 0 ? ALPHA_LIMIT : (field == 1 ? BETA_LIMIT : PHI_LIMIT);
    v = longint'($signed(req.rdata));
    if (req.rdata[31:23] != {9{req.rdata[23]}})
      error($sformatf("readback 0x%03h = %h is not a sign-extended 24-bit value", a, req.rdata));
    if (v > limit || v < -limit)
      error($sformatf("readback 0x%03h = %0d outside the clamp range %0d", a, v, limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Inject timeline replica: sequence, strobes and DAC word
  // ---------------------------------------------------------------------------
  function bit [LANES-1:0] expected_strobes(longint c);
    bit [LANES-1:0] mask = 0;
    int msigma = int'(shadow.get_inject(REG_MSIGMA) & 32'h3F);
    bit off = shadow.get_inject(REG_CTRL) [1:0] == MODE_OFF;
    bit draining = c < drain_until;

    // A held cycle moves both indices one block on and leaves the Msigma of
    // the last cycle the sequence ran on for comparison
    if (c < hold_until) begin
      cover_hit("sequence held by a lead decrease");
      seq_next = seq_next + 16;
      seq_last = seq_last + 16;
      return mask;
    end
    if (c > 0 && msigma != seq_msigma) begin
      cover_hit($sformatf("Msigma change from %0d, block residue %0d", seq_msigma, c % seq_msigma));
      seq_next = 16 * c;
      if (seq_last + msigma > seq_next) seq_next = seq_last + msigma;
    end
    seq_msigma = msigma;
    while (seq_next < 16 * c + 16) begin
      if (!off && !draining) mask[seq_next-16*c] = 1;
      seq_last = seq_next;
      seq_next = seq_next + msigma;
    end
    return mask;
  endfunction

  // A lead change drains for the old lead's number of cycles, reading the
  // line with the old lead, then clears the line and reads with the new lead.
  // A LEAD that differs from the lead just taken starts the next drain at once.
  // A decrease holds the sequence for its first L_old - L_new cycles.
  function void update_lead(longint c);
    int lead_reg = int'(shadow.get_inject(REG_LEAD) & 32'h3F);
    if (lead_pending >= 0 && c == drain_until) begin
      lead_force   = lead_pending;
      lead_pending = -1;
      line_clear   = c;
    end
    if (c >= drain_until && lead_reg != lead_force) begin
      if (lead_force == 0) begin
        lead_force = lead_reg;
        line_clear = c;
      end else begin
        lead_pending = lead_reg;
        drain_until  = c + lead_force;
        hold_until   = c + (lead_force > lead_reg ? lead_force - lead_reg : 0);
      end
    end
  endfunction

  function int cos_table(int index);
    int q = index >> 10;
    int r = index & 1023;
    int value;
    case (q)
      0: value = cos_quarter(r);
      1: value = -cos_quarter(1024 - r);
      2: value = -cos_quarter(r);
      default: value = cos_quarter(1024 - r);
    endcase
    return value;
  endfunction

  function int cos_quarter(int r);
    return int'($floor(131071.0 * $cos(PI / 2.0 * real'(r) / 1024.0) + 0.5));
  endfunction

  function bit [ADC_W-1:0] expected_dac();
    longint amp = longint'(shadow.get_inject(REG_REF_AMP) & 32'hFFF);
    int index = int'(((longint'(nco_phase) + (longint'(1) << 19)) >> 20) % 4096);
    longint product = amp * longint'(cos_table(index));
    return ADC_W'((product + (longint'(1) << 16)) >>> 17);
  endfunction

  function void check_timeline(longint c, bit [LANES-1:0] strobes, bit [ADC_W-1:0] dac);
    bit [LANES-1:0] expected;
    update_lead(c);
    expected = expected_strobes(c);
    if (check_inject && strobes != expected)
      error($sformatf("cal_inject %h, expected %h (Msigma %0d)", strobes, expected, seq_msigma));
    if (dac != expected_dac())
      error($sformatf("cal_dac_word %h, expected %h", dac, expected_dac()));
    for (int l = 0; l < LANES; l++)
    if (strobes[l]) begin
      if (16 * c + l - last_strobe < 7)
        error($sformatf("strobes %0d samples apart", 16 * c + l - last_strobe));
      last_strobe = 16 * c + l;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Aligned block of this cycle: valid, reserved lanes, ideal samples
  // ---------------------------------------------------------------------------
  function void finish_block(longint c);
    tb_block block;
    longint source;
    int source_slot;
    if (!blocks.exists(cycle)) begin
      block = new();
      block.cycle = cycle;
      blocks[cycle] = block;
    end
    block = blocks[cycle];
    void'(blocks.delete(cycle));

    // Lane k of the aligned block comes from input cycle t - D_k, with D_k
    // from LANE_DELAY. An input cycle before the end of reset counts as invalid.
    block.valid = 1;
    for (int k = 0; k < LANES; k++) begin
      int delay = int'((shadow.get(REG_LANE_DELAY) >> (2 * k)) & 3);
      longint delayed = cycle - delay;
      int delayed_slot = int'(delayed % HISTORY);
      if (delayed < reset_end || !valid_ring[delayed_slot]) block.valid = 0;
      else block.ovr[k] = ovr_ring[delayed_slot][k];
    end
    source = cycle - lead_force;
    source_slot = int'(((source % HISTORY) + HISTORY) % HISTORY);
    block.reserved = 0;
    if (block.valid && c - lead_force >= line_clear && strobe_cycle[source_slot] == source)
      block.reserved = strobe_ring[source_slot];
    block.iter  = int'(shadow.get(REG_CTRL) [6:4]);
    block.model = shadow.get(REG_CTRL) [CTRL_MODEL];
    if (!block.valid && strobe_cycle[source_slot] == source && c - lead_force >= line_clear
        && strobe_ring[source_slot] != 0) begin
      invalid_reserved += $countones(strobe_ring[source_slot]);
      cover_hit("reserved sample in an invalid block");
    end
    if ($countones(block.reserved) == 3) cover_hit("three reserved lanes in one block");
    if (last_reserved[LANES-1] && block.reserved != 0)
      cover_hit("reserved lane 15 and a reserved lane in the next block");
    last_reserved = block.reserved;
    if (block.valid)
      cover_hit($sformatf(
                "iterations %0d, form %0d, model %0d",
                block.iter,
                shadow.get(
                    REG_CTRL
                ) [CTRL_FORM],
                block.model
                ));
    for (int k = 0; k < LANES; k++) begin
      longint n = 16 * cycle + k;
      block.ideal[k] = conv.ideal(n);
      if (conv.out_of_band(n)) block.event_hit = 1;
      foreach (event_samples[i]) if (event_samples[i] == n) block.event_hit = 1;
      foreach (reject_samples[i]) if (reject_samples[i] == n) block.expect_reject = 1;
    end
    if (block.valid) rec.ideal_block(cycle, block.ideal);
    sb.ingest(block);
  endfunction

  // A sub-ADC flagged again within six blocks has its update still in flight
  function void check_recon(tb_block block, bit [255:0] tdata, bit [39:0] tuser);
    for (int k = 0; k < LANES; k++) begin
      longint n = 16 * block.cycle + k;
      real out = real'($signed(tdata[16*k+:16])) / 32768.0;
      if (!tuser[TUSER_RECON_LSB+k]) continue;
      if (n - recon_last < recon_msigma)
        error($sformatf(
              "reconstructed flags %0d samples apart at block %0d lane %0d (Msigma %0d)",
              n - recon_last,
              block.cycle,
              k,
              recon_msigma
              ));
      if (block.cycle - recon_lane_block[k] < 7)
        error($sformatf(
              "lane %0d flagged again %0d blocks after block %0d",
              k,
              block.cycle - recon_lane_block[k],
              recon_lane_block[k]
              ));
      recon_last = n;
      recon_lane_block[k] = block.cycle;
      recon_sample.push_back(n);
      recon_error.push_back(magnitude(out - block.ideal[k]));
    end
  endfunction

  function void advance(longint c);
    nco_phase = nco_phase + 32'(16) * shadow.get_inject(REG_REF_FREQ);
    while (event_samples.size() != 0 && event_samples[0] < 16 * (cycle - 64))
    void'(event_samples.pop_front());
    while (reject_samples.size() != 0 && reject_samples[0] < 16 * (cycle - 64))
    void'(reject_samples.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Final report
  // ---------------------------------------------------------------------------
  function void summary(string test);
    $display(
        "beats: %0d blocks ingested, %0d beats accepted, %0d dropped or discarded, %0d at fixed latency checked",
        sb.ingested, sb.accepted, sb.dropped_total, sb.latency_checked);
    if (sb.sndr_samples != 0)
      $display(
          "accuracy: SNDR %.2f dB over %0d samples, worst error %.3e FS",
          sb.sndr_db(),
          sb.sndr_samples,
          sb.worst_error
      );
    foreach (cover_count[name]) begin
      $display("cover %6d  %s", cover_count[name], name);
      rec.note($sformatf("cover %0d %s", cover_count[name], name));
    end
    rec.note($sformatf("cycles %0d", cycle));
    rec.note($sformatf("errors %0d", errors));
    rec.close();
    if (errors == 0) $display("TEST PASSED %s", test);
    else $display("TEST FAILED %s: %0d errors", test, errors);
  endfunction
endclass
