// =============================================================================
// tb_mk_axis_out.sv : skid FIFO, backpressure and overflow testbench
// =============================================================================

module tb_mk_axis_out;

  `include "mk_defs.vh"

  localparam int DATA_W = 256;
  localparam int USER_W = 40;
  localparam int DEPTH = 64;
  localparam int MAX_CYCLES = 200000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [DATA_W-1:0] s_out_data;
  logic [ TAG_W-1:0] s_out_tag;
  logic              cmd_discard;
  logic              m_axis_tready;
  logic              m_axis_tvalid;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [USER_W-1:0] m_axis_tuser;
  logic [       6:0] fifo_level;
  logic [       6:0] overflow_inc;

  always #2 clk = ~clk;

  mk_axis_out dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_out_data   (s_out_data),
      .s_out_tag    (s_out_tag),
      .cmd_discard  (cmd_discard),
      .m_axis_tready(m_axis_tready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .fifo_level   (fifo_level),
      .overflow_inc (overflow_inc)
  );

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [USER_W-1:0] user;
    logic [DATA_W-1:0] data;
  } beat_t;

  beat_t  held            [$];
  logic   flag_pending;
  int     errors;
  longint cycle;
  longint beats_in;
  longint beats_out;
  longint beats_dropped;
  longint overflow_events;
  longint flagged_beats;
  longint held_cycles;
  longint forwarded;
  int     phase_hold;

  function automatic beat_t make_beat(logic [DATA_W-1:0] data, logic [TAG_W-1:0] tag, logic flag);
    beat_t b;
    b.data        = data;
    b.user        = '0;
    b.user[15:0]  = tag[TAG_RES_LSB+:LANES];
    b.user[31:16] = tag[TAG_CLIP_LSB+:LANES];
    b.user[32]    = flag;
    b.user[33]    = tag[TAG_WINV];
    b.user[37:34] = tag[TAG_EVT_LSB+:TAG_EVT_W];
    return b;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("cycle %0d: %s", cycle, what);
  endtask

  // Checks use the values just before the edge, then advance the queue.
  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      flag_pending = 1'b0;
    end else begin
      logic  pop;
      logic  overflow;
      logic  discard;
      int    count;
      beat_t expect_beat;

      cycle++;
      if (m_axis_tvalid !== (held.size() != 0))
        fail($sformatf("tvalid %b, held %0d", m_axis_tvalid, held.size()));
      if (fifo_level !== 7'(held.size()))
        fail($sformatf("level %0d, expected %0d", fifo_level, held.size()));
      if (held.size() != 0) begin
        expect_beat = held[0];
        if (m_axis_tdata !== expect_beat.data) fail("tdata differs from the expected beat");
        if (m_axis_tuser !== expect_beat.user)
          fail($sformatf("tuser %h, expected %h", m_axis_tuser, expect_beat.user));
      end

      pop      = (held.size() != 0) && m_axis_tready;
      overflow = s_out_tag[TAG_VALID] && (held.size() == DEPTH) && !pop;
      discard  = overflow || cmd_discard;
      count    = 0;
      if (discard) begin
        count = (held.size() != 0) ? held.size() - 1 : 0;
        if (pop || held.size() == 0) held.delete();
        else held = held[0:0];
      end else if (pop) begin
        void'(held.pop_front());
      end
      if (overflow) count++;
      if (pop) beats_out++;
      if (overflow_inc !== 7'(count))
        fail($sformatf("overflow_inc %0d, expected %0d", overflow_inc, count));
      beats_dropped += longint'(count);
      if (overflow) overflow_events++;
      if (count != 0) flag_pending = 1'b1;
      if (s_out_tag[TAG_VALID] && !overflow) begin
        held.push_back(make_beat(s_out_data, s_out_tag, flag_pending));
        if (flag_pending) flagged_beats++;
        flag_pending = 1'b0;
        beats_in++;
      end
      if (held.size() > 1) held_cycles++;
      if (dut.forward) forwarded++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned valid_pct;

  task automatic drive_cycle(logic ready, logic discard_cmd = 1'b0);
    @(negedge clk);
    s_out_data           = {8{$urandom()}};
    s_out_tag            = TAG_W'({$urandom(), $urandom()});
    s_out_tag[TAG_VALID] = ($urandom_range(99) < valid_pct);
    m_axis_tready        = ready;
    cmd_discard          = discard_cmd;
    @(posedge clk);
    #1;
  endtask

  task automatic run_random(int cycles, int ready_pct);
    repeat (cycles) drive_cycle($urandom_range(99) < ready_pct);
  endtask

  task automatic hold_low(int cycles);
    repeat (cycles) drive_cycle(1'b0);
  endtask

  // With full input rate and TREADY high, a level of one means every beat is
  // offered in the clock after it arrives.
  task automatic check_fixed_latency(string label);
    valid_pct = 100;
    repeat (8) begin
      drive_cycle(1'b1);
      if (held.size() != 1 || fifo_level != 1)
        fail($sformatf("%s: level %0d, expected 1 (fixed latency)", label, fifo_level));
    end
  endtask

  initial begin
    int seed;
    longint prev_dropped;
    longint prev_forwarded;
    longint prev_flagged;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    forwarded = 0;
    valid_pct = 100;
    s_out_data = '0;
    s_out_tag = '0;
    cmd_discard = 1'b0;
    m_axis_tready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Steady flow, then random ready
    valid_pct = 100;
    run_random(200, 100);
    run_random(2000, 70);
    valid_pct = 80;
    run_random(2000, 90);

    // Single dips: each adds one held beat, which then stays
    drive_cycle(1'b1, 1'b1);
    check_fixed_latency("start");
    repeat (20) begin
      drive_cycle(1'b0);
      run_random(5, 100);
    end
    if (held.size() != 21) fail($sformatf("after 20 dips level %0d, expected 21", held.size()));
    run_random(50, 100);
    if (held.size() != 21) fail("backlog drained by itself");
    drive_cycle(1'b1, 1'b1);
    check_fixed_latency("dips");

    // 64-clock hold fills the FIFO without overflow
    prev_dropped = beats_dropped;
    valid_pct = 100;
    hold_low(63);
    if (beats_dropped != prev_dropped) fail("64-clock hold dropped beats");
    if (held.size() != 64) fail($sformatf("after 64-clock hold level %0d", held.size()));
    hold_low(1);
    if (beats_dropped != prev_dropped + 64) fail("65th beat did not overflow with 64 discarded");
    run_random(3, 100);
    check_fixed_latency("64 hold");

    // 100-clock hold overflows once, then refills
    prev_dropped = beats_dropped;
    prev_flagged = flagged_beats;
    hold_low(100);
    if (beats_dropped != prev_dropped + 64) fail("100-clock hold did not drop 64 beats");
    if (held.size() != 37)
      fail($sformatf("after 100-clock hold level %0d, expected 37", held.size()));
    if (flagged_beats != prev_flagged + 1) fail("overflow flag not on exactly one beat");
    run_random(20, 100);
    drive_cycle(1'b1, 1'b1);
    check_fixed_latency("100 hold");

    // Discard command while stalled
    prev_dropped = beats_dropped;
    hold_low(30);
    drive_cycle(1'b0, 1'b1);
    if (beats_dropped != prev_dropped + 30) fail("discard while stalled did not drop 30 beats");
    hold_low(10);
    drive_cycle(1'b1, 1'b1);
    check_fixed_latency("discard");

    // Backlog drained with no arrivals, so every pop with two or more beats
    // held is refilled from the RAM
    valid_pct = 100;
    hold_low(40);
    valid_pct = 0;
    run_random(20, 50);
    run_random(40, 100);
    if (held.size() != 0) fail($sformatf("backlog not drained, level %0d", held.size()));
    valid_pct = 100;
    run_random(5, 100);
    drive_cycle(1'b1, 1'b1);
    check_fixed_latency("drain");

    // Read-after-write at one entry. With three beats held and one in and one
    // out every clock, each beat is read the clock after it is written; with
    // four, the clock after it reaches the macro.
    for (int backlog = 3; backlog <= 5; backlog++) begin
      prev_forwarded = forwarded;
      valid_pct = 100;
      drive_cycle(1'b1, 1'b1);
      check_fixed_latency($sformatf("before backlog %0d", backlog));
      hold_low(backlog - 1);
      run_random(40, 100);
      if (held.size() != backlog)
        fail($sformatf("steady flow at backlog %0d left level %0d", backlog, held.size()));
      if (backlog == 3 && forwarded < prev_forwarded + 40)
        fail($sformatf("backlog 3 forwarded %0d beats of 40", forwarded - prev_forwarded));
      if (backlog > 3 && forwarded != prev_forwarded)
        fail($sformatf("backlog %0d took beats from the write register", backlog));
    end

    // Stop and go near one RAM entry, with gaps in the input
    prev_forwarded = forwarded;
    drive_cycle(1'b1, 1'b1);
    valid_pct = 50;
    run_random(4000, 55);
    if (forwarded == prev_forwarded) fail("no beat taken from the write register in stop and go");

    // Random mix with holds and discards
    repeat (300) begin
      int pick;
      pick = $urandom_range(9);
      valid_pct = $urandom_range(60, 100);
      case (pick)
        0: hold_low($urandom_range(50, 120));
        1: drive_cycle(1'($urandom_range(1)), 1'b1);
        2: run_random($urandom_range(10, 100), 50);
        default: run_random($urandom_range(5, 40), 95);
      endcase
    end

    // Reset under traffic, then an immediate beat
    valid_pct = 100;
    hold_low(40);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run_random(500, 75);

    @(negedge clk);
    $display(
        "beats in %0d, out %0d, dropped %0d, overflows %0d, flagged %0d, cycles with backlog %0d",
        beats_in, beats_out, beats_dropped, overflow_events, flagged_beats, held_cycles);
    $display("beats taken from the RAM write register %0d", forwarded);
    if (overflow_events == 0 || flagged_beats == 0) fail("overflow path not exercised");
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
