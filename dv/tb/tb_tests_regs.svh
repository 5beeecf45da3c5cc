// =============================================================================
// tb_tests_regs.svh : read sampling and reference configuration error
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
task automatic expect_ref_error(bit expected, string what);
  bit [31:0] status;
  apb_read(REG_STATUS, status);
  if (status[STATUS_REF_ERROR_BIT] != expected)
    env.error($sformatf("%s: STATUS %h, REF_ERROR expected %0d", what, status, expected));
endtask

task automatic expect_irq_bit(int bit_index, bit expected, string what);
  bit [31:0] data;
  apb_read(REG_IRQ_STATUS, data);
  if (data[bit_index] != expected)
    env.error($sformatf("%s: IRQ_STATUS %h, bit %0d expected %0d", what, data, bit_index,
                        expected));
endtask

// Sampled late in the cycle, as the environment samples every port
task automatic expect_irq_port(bit expected, string what);
  #7;
  if (irq !== expected) env.error($sformatf("%s: irq %0d, expected %0d", what, irq, expected));
  @(posedge clk);
endtask

// Live state as raw words, so that equality is exact
task automatic read_live_words(output bit [31:0] words[48]);
  for (int k = 0; k < LANES; k++)
    for (int f = 0; f < 3; f++) apb_read(REG_LIVE_BASE + 12'(16 * k + 4 * f), words[3*k+f]);
endtask

task automatic read_reject_counts(output longint counts[3]);
  read_counter(REG_CNT_REJ_OVR, counts[0]);
  read_counter(REG_CNT_REJ_INVALID, counts[1]);
  read_counter(REG_CNT_REJ_OUTLIER, counts[2]);
endtask

task automatic expect_state_held(bit [31:0] reference[48], longint updates,
                                 longint rejects[3], string what);
  bit [31:0] words[48];
  longint now, counts[3];
  int moved = 0;
  read_live_words(words);
  foreach (words[i]) if (words[i] != reference[i]) moved++;
  if (moved != 0) env.error($sformatf("%s: %0d live parameters moved", what, moved));
  read_counter(REG_CNT_UPDATE, now);
  if (now != updates)
    env.error($sformatf("%s: CNT_UPDATE %0d, expected %0d", what, now, updates));
  read_reject_counts(counts);
  foreach (counts[i])
  if (counts[i] != rejects[i])
    env.error($sformatf("%s: reject counter %0d reads %0d, expected %0d", what, i, counts[i],
                        rejects[i]));
endtask

// -----------------------------------------------------------------------------
// Read data sampled in the setup phase
// -----------------------------------------------------------------------------
// Each read follows the access before it at once, so its setup phase is the
// cycle after that access, where CMD pulses act and IRQ_STATUS bits set.
task automatic test_apb_read_timing();
  bit [31:0] data;
  longint dropped, count, last;
  env.budget = 4500;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  apb_write(REG_IRQ_ENABLE, IRQ_ENABLE_MASK);
  tick(150);
  apb_write(REG_IRQ_STATUS, IRQ_ENABLE_MASK);

  // Written value seen by the next read
  apb_write(REG_OUTLIER_MULT, 32'h0000_00A5);
  expect_read(REG_OUTLIER_MULT, 32'h0000_00A5, "OUTLIER_MULT read right after its write");
  apb_write(REG_IRQ_ENABLE, 32'h0000_0155);
  expect_read(REG_IRQ_ENABLE, 32'h0000_0155, "IRQ_ENABLE read right after its write");
  apb_write(REG_IRQ_ENABLE, IRQ_ENABLE_MASK);

  // CMD.DISCARD with a backlog: the count and the overflow bit change in the
  // setup cycle of the next read, which must not see them
  for (int round = 0; round < 2; round++) begin
    env.sink.hold(env.cycle + 2, 40);
    tick(24);
    read_counter(REG_CNT_OVERFLOW, count);
    expect_irq_bit(IRQ_OVERFLOW, 0, "overflow bit before CMD.DISCARD");
    dropped = env.sb.dropped;
    apb_write(REG_CMD, 1 << CMD_DISCARD);
    if (round == 0) begin
      expect_counter(REG_CNT_OVERFLOW, count, "CNT_OVERFLOW read in the discard cycle");
      expect_irq_bit(IRQ_OVERFLOW, 1, "overflow bit after the discard");
    end else begin
      expect_irq_bit(IRQ_OVERFLOW, 0, "overflow bit read in the discard cycle");
      expect_irq_bit(IRQ_OVERFLOW, 1, "overflow bit after the discard");
    end
    if (env.sb.dropped == dropped) env.error("CMD.DISCARD discarded no beat");
    expect_counter(REG_CNT_OVERFLOW, env.sb.dropped, "CNT_OVERFLOW after the discard");
    expect_irq_port(1, "overflow bit set and enabled");
    tick(30);
    apb_write(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW);
    expect_irq_bit(IRQ_OVERFLOW, 0, "overflow bit read right after its clear");
  end

  // CMD.CNT_CLEAR clears in the setup cycle of the next read
  read_counter(REG_CNT_OVERFLOW, count);
  if (count == 0) env.error("CNT_OVERFLOW is zero before CMD.CNT_CLEAR");
  apb_write(REG_CMD, 1 << CMD_CNT_CLEAR);
  expect_counter(REG_CNT_OVERFLOW, count, "CNT_OVERFLOW read in the cycle of CMD.CNT_CLEAR");
  expect_counter(REG_CNT_OVERFLOW, 0, "CNT_OVERFLOW after CMD.CNT_CLEAR");

  // Commit flips read at both parities of the setup cycle, CNT_COMMIT in the
  // first two rounds and IRQ_STATUS in the last two
  for (int round = 0; round < 4; round++) begin
    bit counter;
    counter = round < 2;
    read_counter(REG_CNT_COMMIT, count);
    apb_write(REG_IRQ_STATUS, IRQ_ENABLE_MASK);
    apb_write(REG_CMD, 1 << CMD_COMMIT);
    if (round % 2 == 1) tick();
    last = count;
    for (int i = 0; i < 100; i++) begin
      apb_read(counter ? REG_CNT_COMMIT : REG_IRQ_STATUS, data);
      if (counter) begin
        if (longint'(data) < last || longint'(data) > count + 1)
          env.error($sformatf("CNT_COMMIT reads %0d after %0d", data, last));
        last = longint'(data);
      end else begin
        if (i == 0 && data[IRQ_COMMIT]) env.error("commit bit set before the commit");
        if (last > count && !data[IRQ_COMMIT]) env.error("commit bit cleared without a write");
        if (data[IRQ_COMMIT]) last = count + 1;
      end
    end
    if (last != count + 1) env.error($sformatf("commit of round %0d not seen", round));
    tick(200);
  end

  // Auto mode: CNT_UPDATE read in every other cycle at both parities
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(60);
  last = 0;
  for (int i = 0; i < 160; i++) begin
    if (i == 80) tick();
    apb_read(REG_CNT_UPDATE, data);
    if (longint'(data) < last) env.error($sformatf("CNT_UPDATE reads %0d after %0d", data, last));
    last = longint'(data);
  end
  if (last == 0) env.error("no estimator update in auto mode");
  finish();
endtask

// -----------------------------------------------------------------------------
// Reference configuration error
// -----------------------------------------------------------------------------
// A REF_FREQ outside the band of the subfilter responses stops every update
// and reject count and raises STATUS.REF_ERROR and IRQ_STATUS bit 8. Over-range
// and invalid blocks during the error must leave the reject counters still.
task automatic test_ref_band();
  localparam int PASS_HOLD = 272;
  bit [31:0] edges[4] = '{32'h9999_9999, 32'h9999_999A, 32'h6666_6666, 32'h6666_6667};
  bit edge_error[4] = '{1, 0, 0, 1};
  bit [31:0] reference[48];
  bit [31:0] legal_freq = ref_freq_for(7);
  longint updates, after, rejects[3], counts[3];
  env.budget = 9500;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  start();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 256);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(3500);
  expect_converged(1.0e-6, "legal reference");
  expect_ref_error(0, "legal reference");
  apb_write(REG_IRQ_STATUS, IRQ_ENABLE_MASK);
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_REF_ERROR_BIT);
  expect_irq_port(0, "legal reference");

  // Just above the band
  apb_write(REG_REF_FREQ, REF_BAND_HIGH + 1);
  tick(20);
  expect_ref_error(1, "REF_FREQ 0x6666_6667");
  expect_irq_bit(IRQ_REF_ERROR_BIT, 1, "REF_FREQ 0x6666_6667");
  expect_irq_port(1, "REF_FREQ 0x6666_6667 with bit 8 enabled");
  tick(40);
  read_live_words(reference);
  read_counter(REG_CNT_UPDATE, updates);
  read_reject_counts(rejects);

  // Over-range and invalid blocks while the error holds
  env.conv.add_burst(16 * (env.cycle + 40), 16 * 30, 3.0);
  env.add_gap(env.cycle + 120, 25);
  tick(PASS_HOLD + 100);
  expect_state_held(reference, updates, rejects, "REF_FREQ 0x6666_6667");
  expect_ref_error(1, "REF_FREQ 0x6666_6667 after the hold");

  // Near Nyquist: the error stays, so bit 8 does not set again
  apb_write(REG_IRQ_STATUS, 1 << IRQ_REF_ERROR_BIT);
  expect_irq_port(0, "bit 8 cleared");
  apb_write(REG_REF_FREQ, 32'h7D00_0000);
  tick(PASS_HOLD + 60);
  expect_ref_error(1, "REF_FREQ 0x7D00_0000");
  expect_irq_bit(IRQ_REF_ERROR_BIT, 0, "REF_FREQ 0x7D00_0000 after 0x6666_6667");
  expect_state_held(reference, updates, rejects, "REF_FREQ 0x7D00_0000");

  // Band edges, each held for less than the pass hold. Slots of a legal
  // value are qualified again, so the reject counters restart from the last
  // edge.
  foreach (edges[i]) begin
    apb_write(REG_REF_FREQ, edges[i]);
    tick(10);
    expect_ref_error(edge_error[i], $sformatf("REF_FREQ %h", edges[i]));
  end
  expect_irq_bit(IRQ_REF_ERROR_BIT, 1, "error raised again at 0x6666_6667");
  tick(20);
  read_reject_counts(rejects);
  tick(PASS_HOLD);
  expect_state_held(reference, updates, rejects, "after the band edges");

  // Legal again: the error clears and updates resume from the held state
  apb_write(REG_REF_FREQ, legal_freq);
  tick(10);
  expect_ref_error(0, "legal reference again");
  apb_write(REG_IRQ_STATUS, 1 << IRQ_REF_ERROR_BIT);
  expect_irq_port(0, "legal reference again");
  tick(PASS_HOLD + 1200);
  read_counter(REG_CNT_UPDATE, after);
  if (after - updates < 1000)
    env.error($sformatf("%0d updates after the error cleared", after - updates));
  expect_converged(1.0e-6, "legal reference again");
  expect_irq_bit(IRQ_REF_ERROR_BIT, 0, "legal reference again");

  // The same over-range and gap are counted without the error
  env.conv.add_burst(16 * (env.cycle + 40), 16 * 30, 3.0);
  env.add_gap(env.cycle + 120, 25);
  tick(200);
  read_reject_counts(counts);
  if (counts[0] == rejects[0] || counts[1] == rejects[1])
    env.error($sformatf("rejects not counted with a legal reference: %0d %0d",
                        counts[0] - rejects[0], counts[1] - rejects[1]));
  finish();
endtask

// -----------------------------------------------------------------------------
// Register write limits
// -----------------------------------------------------------------------------
task automatic expect_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit error,
                            string what);
  tb_apb_request req = env.apb.post(1, addr, data, strb, env.cycle);
  while (!req.done) @(posedge clk);
  if (req.aborted) env.error($sformatf("%s: write aborted", what));
  else if (req.slverr != error)
    env.error($sformatf("%s: write of %h, strobes %h, to 0x%03h: PSLVERR %0d, expected %0d", what,
                        data, strb, addr, req.slverr, error));
endtask

// One write and the value read right after it
task automatic limit_case(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit error,
                          bit [31:0] held, string what);
  expect_write(addr, data, strb, error, what);
  expect_read(addr, held, what);
endtask

// Each limit, one LSB beyond it, bits above the field and merged strobes,
// the limit taken on the whole merged word,
// then the estimator at Msigma 7 with the largest legal TRIM_AMP at the band
// edge. Refused writes change no setting, so they start no acquisition.
task automatic test_reg_limits();
  localparam int REF_AMP = 2047;
  bit [31:0] status;
  longint high[4], low[4], start_count, end_count;
  env.budget = 7500;
  band_edge_plant();
  start();
  count_ref_terms(high, low);

  // MU, 17:0, largest legal value 0x1FFFF
  expect_read(REG_MU, 32'h0001_0000, "MU reset value");
  limit_case(REG_MU, 32'h0001_FFFF, 4'hF, 0, 32'h0001_FFFF, "MU at its limit");
  limit_case(REG_MU, 32'h0002_0000, 4'hF, 1, 32'h0001_FFFF, "MU one LSB beyond its limit");
  limit_case(REG_MU, 32'h0003_FFFF, 4'hF, 1, 32'h0001_FFFF, "MU at the top of its field");
  limit_case(REG_MU, 32'h0002_2000, 4'hF, 1, 32'h0001_FFFF, "MU 2.125");
  limit_case(REG_MU, 32'hFFFD_FFFF, 4'hF, 1, 32'h0001_FFFF, "MU limit with upper bits set");
  limit_case(REG_MU, 32'h0004_0000, 4'hF, 1, 32'h0001_FFFF, "MU 4.0 not taken as 0");
  limit_case(REG_MU, 32'hFFFE_0000, 4'hF, 1, 32'h0001_FFFF, "MU beyond with upper bits set");
  limit_case(REG_MU, 32'h0000_0000, 4'h4, 0, 32'h0000_FFFF, "MU byte 2 cleared");
  limit_case(REG_MU, 32'h0001_0000, 4'h4, 0, 32'h0001_FFFF, "MU byte 2 merged to the limit");
  limit_case(REG_MU, 32'h0002_0000, 4'h4, 1, 32'h0001_FFFF, "MU byte 2 merged beyond");
  limit_case(REG_MU, 32'h00FD_0000, 4'h4, 1, 32'h0001_FFFF, "MU byte 2 with upper bits set");
  limit_case(REG_MU, 32'h0002_0000, 4'h3, 0, 32'h0001_0000, "MU bytes 0 and 1");
  limit_case(REG_MU, 32'hFFFF_FFFF, 4'h0, 0, 32'h0001_0000, "MU without strobes");
  limit_case(REG_MU, 32'hFF02_0000, 4'h8, 1, 32'h0001_0000, "MU byte 3 alone");
  limit_case(REG_MU, 32'hFF00_0000, 4'h7, 0, 32'h0000_0000, "MU byte 3 without strobe");
  limit_case(REG_MU, 32'h0001_0000, 4'hF, 0, 32'h0001_0000, "MU back to 1.0");

  // TRIM_AMP, 17:0, largest legal value 0x145A2
  expect_read(REG_TRIM_AMP, 32'h0000_8000, "TRIM_AMP reset value");
  limit_case(REG_TRIM_AMP, 32'h0001_45A2, 4'hF, 0, 32'h0001_45A2, "TRIM_AMP at its limit");
  limit_case(REG_TRIM_AMP, 32'h0001_45A3, 4'hF, 1, 32'h0001_45A2, "TRIM_AMP one LSB beyond");
  limit_case(REG_TRIM_AMP, 32'h0003_FFFF, 4'hF, 1, 32'h0001_45A2, "TRIM_AMP at the top");
  limit_case(REG_TRIM_AMP, 32'hFFFD_45A2, 4'hF, 1, 32'h0001_45A2,
             "TRIM_AMP limit with upper bits set");
  limit_case(REG_TRIM_AMP, 32'hFFFD_45A3, 4'hF, 1, 32'h0001_45A2,
             "TRIM_AMP beyond with upper bits set");
  limit_case(REG_TRIM_AMP, 32'h0000_00A3, 4'h1, 1, 32'h0001_45A2, "TRIM_AMP byte 0 merged beyond");
  limit_case(REG_TRIM_AMP, 32'h0000_00A1, 4'h1, 0, 32'h0001_45A1, "TRIM_AMP byte 0 below");
  limit_case(REG_TRIM_AMP, 32'h0000_4600, 4'h2, 1, 32'h0001_45A1, "TRIM_AMP byte 1 merged beyond");
  limit_case(REG_TRIM_AMP, 32'h0000_0000, 4'h4, 0, 32'h0000_45A1, "TRIM_AMP byte 2 cleared");
  limit_case(REG_TRIM_AMP, 32'h0002_0000, 4'h4, 1, 32'h0000_45A1, "TRIM_AMP byte 2 merged beyond");
  limit_case(REG_TRIM_AMP, 32'h00FD_0000, 4'h4, 1, 32'h0000_45A1,
             "TRIM_AMP byte 2 with upper bits set");
  limit_case(REG_TRIM_AMP, 32'h0001_0000, 4'h4, 0, 32'h0001_45A1, "TRIM_AMP byte 2 merged below");
  limit_case(REG_TRIM_AMP, 32'h0000_00A2, 4'h1, 0, 32'h0001_45A2, "TRIM_AMP byte 0 to the limit");
  limit_case(REG_TRIM_AMP, 32'hFF00_0000, 4'h8, 1, 32'h0001_45A2, "TRIM_AMP byte 3 alone");

  // MSIGMA, 5:0, a bit above the field makes the word illegal
  limit_case(REG_MSIGMA, 32'hFFFF_FFC9, 4'hF, 1, 32'h0000_0007, "MSIGMA 9 with upper bits set");
  limit_case(REG_MSIGMA, 32'h0000_0047, 4'hF, 1, 32'h0000_0007, "MSIGMA 71");
  limit_case(REG_MSIGMA, 32'hFFFF_FF09, 4'h1, 0, 32'h0000_0009, "MSIGMA byte 0 alone");
  limit_case(REG_MSIGMA, 32'h0000_0B00, 4'h2, 1, 32'h0000_0009, "MSIGMA byte 1 alone");
  limit_case(REG_MSIGMA, 32'h0000_0007, 4'hF, 0, 32'h0000_0007, "MSIGMA back to 7");

  // Largest legal TRIM_AMP at the band edge, recommended guard settings
  guard_settings();
  apb_write(REG_COMMIT_INTERVAL, 128);
  setup_reference_at(7, REF_BAND_HIGH, REF_AMP);
  if (env.path.trim_amp(REF_BAND_HIGH, REF_AMP) != 32'(TRIM_AMP_WRITE_LIMIT))
    env.error($sformatf("band edge plant: matched TRIM_AMP %h",
                        env.path.trim_amp(REF_BAND_HIGH, REF_AMP)));
  expect_read(REG_TRIM_AMP, 32'(TRIM_AMP_WRITE_LIMIT), "TRIM_AMP in force");
  apb_write(REG_MU, 32'h0001_0000);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  expect_ref_error(0, "band edge");
  tick(2800);
  expect_acquisition(0, "band edge, TRIM_AMP at its limit");

  // Refused words leave the settings and the guard state alone
  apb_write(REG_IRQ_STATUS, IRQ_ENABLE_MASK);
  read_counter(REG_CNT_UPDATE, start_count);
  limit_case(REG_TRIM_AMP, 32'h0001_45A3, 4'hF, 1, 32'(TRIM_AMP_WRITE_LIMIT),
             "running, TRIM_AMP one LSB beyond");
  limit_case(REG_TRIM_AMP, 32'h0000_00A6, 4'h1, 1, 32'(TRIM_AMP_WRITE_LIMIT),
             "running, TRIM_AMP byte 0 merged to 0x145A6");
  limit_case(REG_TRIM_AMP, 32'h0003_FFFF, 4'hF, 1, 32'(TRIM_AMP_WRITE_LIMIT),
             "running, TRIM_AMP at the top");
  limit_case(REG_MU, 32'h0002_0000, 4'hF, 1, 32'h0001_0000, "running, MU one LSB beyond");
  tick(200);
  expect_acquisition(0, "after the refused writes");
  expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS.ACQUIRE after the refused writes", 1 << IRQ_ACQUIRE);
  apb_read(REG_STATUS, status);
  if (status[9:7] != 0) env.error($sformatf("refused writes: backoff %0d", status[9:7]));

  // MU at its limit is taken
  limit_case(REG_MU, 32'h0001_FFFF, 4'hF, 0, 32'h0001_FFFF, "running, MU at its limit");
  tick(600);
  read_counter(REG_CNT_UPDATE, end_count);
  $display("band edge: %0d updates after the refused writes", end_count - start_count);
  if (end_count - start_count < 100)
    env.error($sformatf("band edge: only %0d updates after the refused writes",
                        end_count - start_count));
  expect_ref_terms("TRIM_AMP at its limit", high, low, 4'b0000);
  expect_ref_error(0, "band edge, at the end");
  apb_write(REG_CTRL, ctrl_word(MODE_FREEZE));
  tick(40);
  finish();
endtask
