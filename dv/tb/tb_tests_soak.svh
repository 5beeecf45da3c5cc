// =============================================================================
// tb_tests_soak.svh : constrained-random soak of the whole block
// =============================================================================

// -----------------------------------------------------------------------------
// Soak state
// -----------------------------------------------------------------------------
tb_rng soak_rng;
bit soak_irq_seen[HISTORY];  // irq port of each cycle, by cycle modulo HISTORY
longint soak_irq_cycle[HISTORY];
longint soak_align_write;  // cycle of the last LEAD or LANE_DELAY write
longint soak_spoil_armed;  // cycle the forced over-range was armed
int soak_actions[string];
int soak_irq_checked;
int soak_progress_checked;
int soak_rollbacks;

function automatic int soak_pick(int count);
  return int'(soak_rng.below(count));
endfunction

function automatic bit soak_chance(int percent);
  return soak_rng.below(100) < percent;
endfunction

function automatic bit [31:0] soak_word();
  return 32'(soak_rng.next());
endfunction

function automatic void soak_count(string action);
  if (soak_actions.exists(action)) soak_actions[action]++;
  else soak_actions[action] = 1;
endfunction

// The plant takes each strobe with the lead in force, so that an injected
// sample meets its reserved slot after a lead change. The irq port is kept
// for the check at every IRQ_STATUS read.
task automatic soak_monitor();
  forever begin
    @(posedge clk);
    env.path.lead = env.lead_force;
    #7;
    soak_irq_seen[int'(env.cycle%HISTORY)]  = irq;
    soak_irq_cycle[int'(env.cycle%HISTORY)] = env.cycle;
  end
endtask

// -----------------------------------------------------------------------------
// APB with checks outside the model
// -----------------------------------------------------------------------------
// irq in the setup cycle of an IRQ_STATUS read must equal the OR of the bits
// read under IRQ_ENABLE, because the read data is taken in that cycle
task automatic soak_read(bit [11:0] addr);
  tb_apb_request req = env.apb.post(0, addr, 0, 0, env.cycle);
  longint setup_cycle;
  int slot;
  bit expected;
  while (!req.done) @(posedge clk);
  if (req.aborted || {addr[11:2], 2'b00} != REG_IRQ_STATUS) return;
  setup_cycle = req.access_cycle - 1;
  slot = int'(setup_cycle % HISTORY);
  expected = (req.rdata & env.shadow.get(REG_IRQ_ENABLE) & IRQ_ENABLE_MASK) != 0;
  if (soak_irq_cycle[slot] != setup_cycle)
    env.error($sformatf("soak: no irq sample for cycle %0d", setup_cycle));
  else if (soak_irq_seen[slot] != expected)
    env.error($sformatf(
              "irq %0d in the cycle IRQ_STATUS reads %h with IRQ_ENABLE %h",
              soak_irq_seen[slot],
              req.rdata,
              env.shadow.get(
                  REG_IRQ_ENABLE
              )
              ));
  else soak_irq_checked++;
endtask

task automatic soak_write(bit [11:0] addr, bit [31:0] data);
  bit [3:0] strb = 4'hF;
  if (soak_chance(8)) strb = 4'(soak_rng.next());
  apb_write(addr, data, strb);
endtask

// -----------------------------------------------------------------------------
// Random values
// -----------------------------------------------------------------------------
function automatic bit [11:0] soak_read_address();
  bit [11:0] status[6] = '{
      REG_STATUS,
      REG_FIFO_LEVEL,
      REG_IRQ_STATUS,
      REG_OVR_STATUS,
      REG_RESIDUAL,
      REG_RESIDUAL_FLOOR
  };
  int choice = soak_pick(100);
  int k = soak_pick(LANES);
  if (choice < 30) return status[soak_pick(6)];
  if (choice < 45) return REG_CNT_REJ_OVR + 12'(4 * soak_pick(10));
  if (choice < 55) return REG_LIVE_BASE + 12'(16 * k + 4 * soak_pick(3));
  if (choice < 65)
    return (soak_chance(50) ? REG_BANK_A_BASE : REG_BANK_B_BASE) + 12'(16 * k + 4 * soak_pick(4));
  if (choice < 72) return REG_BANK_DERIVED + 12'(16 * k + 4 * soak_pick(4));
  if (choice < 78) return REG_STAGE_BASE + 12'(16 * k + 4 * soak_pick(3));
  if (choice < 90) return REG_CTRL + 12'(4 * soak_pick(27));
  if (choice < 93) return REG_OOB_POWER;
  if (choice < 96) return soak_chance(50) ? REG_ID : REG_LATENCY;
  return 12'(soak_rng.next());
endfunction

function automatic bit [31:0] soak_ctrl();
  int mode_draw = soak_pick(100);
  int mode = mode_draw < 55 ? MODE_AUTO : (mode_draw < 70 ? MODE_FREEZE :
                                           (mode_draw < 85 ? MODE_MANUAL : MODE_OFF));
  bit [31:0] word = ctrl_word(mode, soak_chance(25), soak_chance(60), soak_pick(8),
                              soak_chance(15), soak_chance(40));
  if (soak_chance(10)) word[31:9] = 23'(soak_rng.next());
  return word;
endfunction

function automatic int soak_msigma();
  int common[5] = '{7, 7, 9, 11, 63};
  if (soak_chance(50)) return common[soak_pick(5)];
  return 7 + 2 * soak_pick(29);
endfunction

function automatic bit [31:0] soak_invalid_msigma();
  int values[6] = '{0, 5, 8, 64, 65, 62};
  if (soak_chance(30)) return soak_word();
  return values[soak_pick(6)];
endfunction

function automatic bit [31:0] soak_stage_value(int field);
  real limit = real'(field == 0 ? ALPHA_LIMIT : (field == 1 ? BETA_LIMIT : PHI_LIMIT)) /
      4194304.0;
  if (soak_chance(10)) return soak_word();
  return q22(soak_rng.range(-1.3 * limit, 1.3 * limit));
endfunction

// -----------------------------------------------------------------------------
// Actions
// -----------------------------------------------------------------------------
task automatic soak_reference();
  bit [31:0] freq;
  int amp = 256 + soak_pick(1792);
  int draw = soak_pick(100);
  if (draw < 45) freq = ref_freq_for(int'(env.shadow.get(REG_MSIGMA) & 32'h3F));
  else if (draw < 60) freq = 32'h3400_0000;
  else if (draw < 70) freq = 32'h0980_0000;
  else freq = soak_word();
  if (soak_chance(70)) begin
    soak_write(REG_REF_AMP, amp);
    soak_write(REG_TRIM_AMP, env.path.trim_amp(freq, amp));
  end
  if (soak_chance(15)) soak_write(REG_TRIM_PHASE, soak_word());
  else soak_write(REG_TRIM_PHASE, env.path.trim_phase(freq));
  if (soak_chance(10)) soak_write(REG_TRIM_AMP, soak_word());
  soak_write(REG_REF_FREQ, freq);
endtask

task automatic soak_step_size();
  bit [31:0] steps[5] = '{32'h1_0000, 32'h0_8000, 32'h0_C000, 32'h0_4000, 32'h0_3333};
  if (soak_chance(70)) begin
    if (soak_chance(12)) soak_write(REG_MU, soak_word());
    else soak_write(REG_MU, steps[soak_pick(5)]);
  end else if (soak_chance(60)) soak_write(REG_ZETA, soak_chance(50) ? 32'h432 : 32'(soak_pick(4096)));
  else soak_write(REG_ZETA, soak_word());
endtask

task automatic soak_commit_interval();
  int draw = soak_pick(100);
  if (draw < 25) soak_write(REG_COMMIT_INTERVAL, soak_pick(128));
  else if (draw < 85) soak_write(REG_COMMIT_INTERVAL, 128 + soak_pick(900));
  else soak_write(REG_COMMIT_INTERVAL, soak_word());
endtask

// Recommended settings, everything off, or single registers at random
task automatic soak_guard();
  bit [11:0] regs[9] = '{
      REG_GUARD_CTRL,
      REG_OUTLIER_MULT,
      REG_OUTLIER_FLOOR,
      REG_OUTLIER_CEIL,
      REG_ACQ_EXIT,
      REG_OOB_THRESH,
      REG_WDOG_MULT,
      REG_WDOG_WINDOW,
      REG_REJECT_RESTART
  };
  int draw = soak_pick(100);
  if (draw < 30) guard_settings(64 + soak_pick(1024));
  else if (draw < 40) for (int i = 1; i < 9; i++) soak_write(regs[i], 0);
  else
    repeat (1 + soak_pick(3)) begin
      int i = soak_pick(9);
      bit [31:0] value;
      case (soak_pick(4))
        0: value = 0;
        1: value = soak_word();
        2: value = 32'(soak_pick(256));
        default: value = 32'(soak_pick(1 << 14));
      endcase
      if (regs[i] == REG_WDOG_WINDOW && value != 0 && soak_chance(70))
        value = 16 + 32'(soak_pick(2048));
      soak_write(regs[i], value);
    end
endtask

task automatic soak_stage();
  repeat (1 + soak_pick(6)) begin
    int k = soak_pick(LANES);
    int field = soak_pick(3);
    soak_write(REG_STAGE_BASE + 12'(16 * k + 4 * field), soak_stage_value(field));
  end
  if (soak_chance(40)) soak_write(REG_CMD, 1 << CMD_COMMIT);
endtask

task automatic soak_command();
  int draw = soak_pick(100);
  bit [31:0] bits;
  if (draw < 35) bits = 1 << CMD_COMMIT;
  else if (draw < 55) bits = 1 << CMD_DISCARD;
  else if (draw < 65) bits = 1 << CMD_CNT_CLEAR;
  else if (draw < 75) bits = 1 << CMD_OVR_CLEAR;
  else bits = 32'(1 + soak_pick(15));
  if (soak_chance(5)) bits = soak_word();
  soak_write(REG_CMD, bits);
endtask

task automatic soak_irq();
  bit [31:0] data;
  if (soak_chance(40)) soak_write(REG_IRQ_ENABLE, soak_chance(20) ? soak_word() : 32'(soak_pick(256)));
  else begin
    apb_read(REG_IRQ_STATUS, data);
    soak_write(REG_IRQ_STATUS, soak_chance(50) ? data : 32'(soak_pick(256)));
  end
  soak_read(REG_IRQ_STATUS);
endtask

// TREADY holds from one clock to past the FIFO depth, or a new pattern
task automatic soak_ready();
  int draw = soak_pick(100);
  int length;
  if (draw < 65) begin
    if (draw < 25) length = 1 + soak_pick(8);
    else if (draw < 40) length = 20 + soak_pick(44);
    else if (draw < 48) length = 63 + soak_pick(2);
    else length = 65 + soak_pick(80);
    env.sink.hold(env.cycle + 1 + soak_pick(8), length);
  end else if (draw < 75) begin
    env.sink.pattern = tb_axis_sink::READY_RANDOM;
    env.sink.percent = 60 + soak_pick(40);
  end else if (draw < 82) begin
    env.sink.pattern    = tb_axis_sink::READY_DIPS;
    env.sink.dip_period = 3 + soak_pick(40);
  end else env.sink.pattern = tb_axis_sink::READY_ALWAYS;
endtask

// A forced over-range is armed only while the plant and the block agree on
// the sample a strobe spoils: lanes undelayed, no lead change in flight.
task automatic soak_plant_event();
  int draw = soak_pick(100);
  longint now = env.cycle;
  if (draw < 45) begin
    if (env.ovr_on_next_cal < 0 && env.shadow.get(REG_LANE_DELAY) == 0
        && now - soak_align_write > 200 && env.lead_pending < 0 && now >= env.drain_until
        && (env.shadow.get(REG_LEAD) & 32'h3F) == env.lead_force) begin
      env.ovr_on_next_cal = soak_pick(LANES);
      soak_spoil_armed = now;
      soak_count("over-range on the next reserved sample");
    end
  end else if (draw < 65) begin
    env.conv.add_burst(16 * (now + 4 + soak_pick(20)), 16 + soak_pick(600),
                       soak_rng.range(1.2, 3.0));
    soak_count("clipping burst");
  end else if (draw < 82) begin
    env.outlier_rate = env.outlier_rate > 0.0 ? 0.0 : soak_rng.range(0.01, 0.1);
    soak_count("outlier rate change");
  end else begin
    longint from = 16 * (now + 4);
    env.conv.add_tone(0.1, 0.85 * PI, soak_rng.range(0.0, 2.0 * PI), from,
                      from + 16 * (40 + soak_pick(400)));
    soak_count("out-of-band tone");
  end
endtask

task automatic soak_alignment();
  if (env.ovr_on_next_cal >= 0) return;
  if (soak_chance(70)) begin
    soak_write(REG_LEAD, soak_chance(70) ? 32'(soak_pick(12)) : soak_word());
    soak_count("LEAD write");
  end else begin
    soak_write(REG_LANE_DELAY, soak_word());
    soak_count("LANE_DELAY write");
  end
  soak_align_write = env.cycle;
endtask

// Two writes to one register before a block boundary: the last one applies
task automatic soak_double_write();
  tb_apb_request first, second;
  bit [11:0] addr;
  bit [31:0] a, b;
  int draw = soak_pick(3);
  if (draw == 0 || env.ovr_on_next_cal >= 0) begin
    addr = REG_MSIGMA;
    a = soak_msigma();
    b = soak_chance(15) ? soak_invalid_msigma() : soak_msigma();
  end else if (draw == 1) begin
    addr = REG_LEAD;
    a = soak_pick(10);
    b = soak_pick(10);
    soak_align_write = env.cycle;
  end else begin
    addr = REG_CTRL;
    a = soak_ctrl();
    b = soak_ctrl();
  end
  first  = env.apb.post(1, addr, a, 4'hF, env.cycle);
  second = env.apb.post(1, addr, b, 4'hF, env.cycle);
  while (!first.done || !second.done) @(posedge clk);
endtask

// Reset in mid-traffic. Sometimes a write is cut by it, and the first access
// has its access phase in cycle 0 after it.
task automatic soak_reset();
  tb_apb_request cut, first;
  int length = soak_chance(40) ? 1 + soak_pick(2) : 3 + soak_pick(6);
  if (soak_chance(50)) begin
    cut = env.apb.post(1, REG_MSIGMA, 11, 4'hF, env.cycle);
    tick();
  end
  env.assert_reset(length);
  $display("soak: reset for %0d cycles from cycle %0d, %0d beats held", length, env.cycle,
           env.sb.held.size());
  first = env.apb.post(soak_chance(50), soak_chance(50) ? REG_CTRL : REG_STATUS, soak_ctrl(), 4'hF,
                       env.cycle);
  first.setup_in_reset = 1;
  while (!first.done) @(posedge clk);
  if (cut != null && !cut.aborted) env.error("soak: the write cut by reset completed");
  if (first.aborted) env.error("soak: the access after reset did not complete");
  else if (first.access_cycle != env.reset_end)
    env.error($sformatf("soak: first access after reset in cycle %0d, expected %0d",
                        first.access_cycle, env.reset_end));
  env.ovr_on_next_cal = -1;
  soak_count("reset");
  if (soak_chance(70)) begin
    guard_settings(64 + soak_pick(1024));
    setup_reference(soak_msigma());
    apb_write(REG_COMMIT_INTERVAL, 128 + soak_pick(400));
    apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  end
endtask

// A commit request must flip a bank within the hold-off and one commit
// (Parameter Bank specification, section 2.2)
task automatic soak_commit_progress();
  bit [31:0] earlier, now;
  longint asked;
  apb_read(REG_CNT_COMMIT, earlier);
  apb_write(REG_CMD, 1 << CMD_COMMIT);
  asked = env.cycle;
  do begin
    tick(6);
    apb_read(REG_CNT_COMMIT, now);
  end while (now == earlier && env.cycle < asked + 700);
  if (now == earlier)
    env.error($sformatf("soak: commit requested in cycle %0d has flipped no bank by cycle %0d",
                        asked, env.cycle));
  soak_progress_checked++;
endtask

task automatic soak_action();
  int draw = soak_pick(100);
  if (draw < 24) begin
    soak_read(soak_read_address());
    soak_count("read");
  end else if (draw < 35) begin
    soak_write(REG_CTRL, soak_ctrl());
    soak_count("CTRL write");
  end else if (draw < 41) begin
    if (env.ovr_on_next_cal < 0 && soak_chance(10)) soak_write(REG_MSIGMA, soak_invalid_msigma());
    else soak_write(REG_MSIGMA, soak_msigma());
    soak_count("MSIGMA write");
  end else if (draw < 46) begin
    soak_reference();
    soak_count("reference write");
  end else if (draw < 51) begin
    soak_step_size();
    soak_count("MU or ZETA write");
  end else if (draw < 54) begin
    soak_commit_interval();
    soak_count("COMMIT_INTERVAL write");
  end else if (draw < 59) begin
    soak_guard();
    soak_count("guard write");
  end else if (draw < 64) begin
    soak_stage();
    soak_count("STAGE writes");
  end else if (draw < 74) begin
    soak_command();
    soak_count("CMD write");
  end else if (draw < 78) begin
    soak_irq();
    soak_count("IRQ write");
  end else if (draw < 86) begin
    soak_ready();
    soak_count("TREADY change");
  end else if (draw < 88) begin
    env.add_gap(env.cycle + 2 + soak_pick(6), soak_chance(80) ? 1 + soak_pick(12) : 13 + soak_pick(40));
    soak_count("valid gap");
  end else if (draw < 95) soak_plant_event();
  else if (draw < 97) soak_alignment();
  else begin
    soak_double_write();
    soak_count("double write");
  end
endtask

// Actions that leave the estimator in auto mode and out of acquisition
task automatic soak_quiet_action();
  int draw = soak_pick(100);
  if (draw < 45) begin
    soak_read(soak_read_address());
    soak_count("read");
  end else if (draw < 65) begin
    soak_ready();
    soak_count("TREADY change");
  end else if (draw < 80) begin
    soak_write(REG_CMD, soak_chance(40) ? 1 << CMD_COMMIT : 32'(soak_pick(16)) & 32'hB);
    soak_count("CMD write");
  end else if (draw < 88) begin
    soak_irq();
    soak_count("IRQ write");
  end else if (draw < 94) begin
    int k = soak_pick(LANES);
    int field = soak_pick(3);
    soak_write(REG_STAGE_BASE + 12'(16 * k + 4 * field), soak_stage_value(field));
    soak_count("STAGE writes");
  end else begin
    env.add_gap(env.cycle + 2 + soak_pick(6), 1 + soak_pick(4));
    soak_count("valid gap");
  end
endtask

// Auto mode with the watchdog armed, then the largest legal step size, whose
// residual grows until the watchdog rolls back (rollback_case). Commits and
// manual loads keep coming while it does.
task automatic soak_steady();
  longint deadline;
  bit [31:0] freeze_before, freeze_now;
  env.ovr_on_next_cal = -1;
  env.outlier_rate = 0.0;
  apb_write(REG_LANE_DELAY, 0);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  rollback_settings();
  setup_reference(7);
  apb_write(REG_MU, 32'h1_0000);
  apb_write(REG_COMMIT_INTERVAL, 128 + soak_pick(256));
  soak_count("steady episode");
  deadline = env.cycle + 1800 + soak_pick(800);
  while (env.cycle < deadline) begin
    soak_quiet_action();
    tick(soak_pick(12));
  end

  // Commit requests race the rollback. A return to auto mode would restart
  // acquisition and disarm the watchdog, so the manual load comes after it.
  apb_read(REG_CNT_FREEZE, freeze_before);
  apb_write(REG_MU, 32'h1_FFFF);
  deadline = env.cycle + 3000;
  do begin
    if (soak_chance(40)) soak_write(REG_CMD, 1 << CMD_COMMIT);
    else soak_quiet_action();
    tick(soak_pick(10));
    apb_read(REG_CNT_FREEZE, freeze_now);
  end while (freeze_now == freeze_before && env.cycle < deadline);
  if (freeze_now != freeze_before) begin
    soak_rollbacks++;
    soak_count("watchdog rollback");
  end
  tick(soak_pick(20));
  apb_write(REG_CTRL, ctrl_word(MODE_MANUAL));
  soak_write(REG_CMD, 1 << CMD_COMMIT);
  apb_write(REG_MU, 32'h1_0000);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
// +soak_cycles= sets the length of the random part
task automatic test_soak();
  longint unsigned seed = 1;
  longint cycles = 12000;
  longint stop, next_reset, next_progress, next_steady;
  int calm;
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("soak_cycles=%d", cycles));
  soak_rng = new(seed + 7000);
  env.budget = cycles + 9000;
  soak_align_write = -1000;
  soak_spoil_armed = -1000;
  soak_irq_checked = 0;
  soak_progress_checked = 0;
  soak_rollbacks = 0;
  env.conv.paper_vectors();
  env.conv.multitone(0.95);
  plant_noise("soak");
  fork
    soak_monitor();
  join_none

  start();
  guard_settings();
  setup_reference(7);
  apb_write(REG_COMMIT_INTERVAL, 128);
  apb_write(REG_IRQ_ENABLE, 32'hFF);
  apb_write(REG_CTRL, ctrl_word(MODE_AUTO));
  tick(400);

  stop = env.cycle + cycles;
  next_reset = env.cycle + 2000 + soak_pick(2500);
  next_progress = env.cycle + 1500;
  next_steady = env.cycle + 1000 + soak_pick(2000);
  calm = 1;
  while (env.cycle < stop) begin
    soak_action();
    if (soak_chance(3)) calm = soak_chance(30) ? 40 : 8;
    if (soak_chance(60)) tick(soak_pick(calm));

    // a forced over-range that finds no strobe is dropped, so alignment can change again
    if (env.ovr_on_next_cal >= 0 && env.cycle - soak_spoil_armed > 400) env.ovr_on_next_cal = -1;

    // lanes return to alignment after a while
    if (env.shadow.get(REG_LANE_DELAY) != 0 && env.cycle - soak_align_write > 300) begin
      apb_write(REG_LANE_DELAY, 0);
      soak_align_write = env.cycle;
    end

    if (env.cycle >= next_reset) begin
      // every second reset falls into a TREADY hold with beats held
      if (soak_chance(50)) begin
        env.sink.hold(env.cycle + 1, 70 + soak_pick(40));
        tick(20 + soak_pick(40));
      end
      soak_reset();
      next_reset = env.cycle + 2500 + soak_pick(2500);
    end
    if (env.cycle >= next_steady) begin
      soak_steady();
      next_steady = env.cycle + 2000 + soak_pick(3000);
    end
    if (env.cycle >= next_progress) begin
      soak_commit_progress();
      next_progress = env.cycle + 1500;
    end
  end

  // Wind down: full rate, a gap to empty the FIFO, counts and a last commit
  env.sink.pattern = tb_axis_sink::READY_ALWAYS;
  env.outlier_rate = 0.0;
  tick(160);
  env.add_gap(env.cycle + 2, 90);
  tick(LAT_TOTAL + 100);
  check_overflow_count();
  soak_read(REG_IRQ_STATUS);
  soak_read(REG_FIFO_LEVEL);
  soak_commit_progress();

  foreach (soak_actions[name]) $display("soak: %6d  %s", soak_actions[name], name);
  $display("soak: %0d irq checks at IRQ_STATUS reads, %0d commit progress checks, %0d rollbacks",
           soak_irq_checked, soak_progress_checked, soak_rollbacks);
  if (soak_irq_checked == 0) env.error("soak: irq was never checked");
  finish();
endtask
