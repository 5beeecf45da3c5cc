// =============================================================================
// tb_mk_bweq.sv : bandwidth equalizer and output rounding testbench
// =============================================================================

module tb_mk_bweq;

  `include "mk_defs.vh"
  `include "mk_coeffs.vh"

  localparam int MAX_CYCLES = 100000;
  localparam int RUN_CYCLES = 20000;
  localparam int LATENCY = 6;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [    287:0] s_x_data;
  logic [TAG_W-1:0] s_x_tag;
  logic [    255:0] m_out_data;
  logic [TAG_W-1:0] m_out_tag;

  always #2 clk = ~clk;

  mk_bweq dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_x_data  (s_x_data),
      .s_x_tag   (s_x_tag),
      .m_out_data(m_out_data),
      .m_out_tag (m_out_tag)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [287:0] data;
    logic [TAG_W-1:0] tag;
  } block_t;

  block_t blocks     [longint];
  longint cycle;
  int     errors;
  longint clips;
  longint winv_set;
  longint winv_back2;
  int     taps       [BWEQ_E_LAST-BWEQ_E_FIRST+1];

  task automatic fail(string what);
    errors++;
    if (errors <= 12) $display("cycle %0d: %s", cycle, what);
  endtask

  // Sample n of the stream, zero for invalid blocks and cycles before reset
  function automatic longint sample (longint n);
    longint b;
    b = (n >= 0) ? n / 16 : -1;
    if (b < 0 || !blocks.exists(b) || !blocks[b].tag[TAG_VALID]) return 0;
    return longint'($signed(blocks[b].data[18*(n%16)+:18]));
  endfunction

  // Blocks b-1 and b+1 both valid, so a window-invalid flag came from b-2
  function automatic bit neighbours_valid(longint b);
    return blocks.exists(b - 1) && blocks[b-1].tag[TAG_VALID] && blocks[b+1].tag[TAG_VALID];
  endfunction

  function automatic void expect_block(longint b, output logic [255:0] data,
                                       output logic [TAG_W-1:0] tag);
    tag = blocks[b].tag;
    if (tag[TAG_MODEL]) begin
      if (!(b >= 2 && blocks[b-2].tag[TAG_VALID]) || !(b >= 1 && blocks[b-1].tag[TAG_VALID]) ||
          !blocks[b+1].tag[TAG_VALID])
        tag[TAG_WINV] = 1'b1;
    end
    for (int k = 0; k < 16; k++) begin
      longint acc, v;
      if (tag[TAG_MODEL]) begin
        acc = 0;
        for (int d = BWEQ_E_FIRST; d <= BWEQ_E_LAST; d++)
        acc += longint'(taps[d-BWEQ_E_FIRST]) * sample (16 * b + k - d);
        v = (acc + (1 << 20)) >>> 21;
      end else begin
        v = (longint'($signed(blocks[b].data[18*k+:18])) * longint'(tag[TAG_VALID]) + 1) >>> 1;
      end
      if (v > 32767) begin
        v = 32767;
        tag[TAG_CLIP_LSB+k] = tag[TAG_CLIP_LSB+k] | tag[TAG_VALID];
      end else if (v < -32768) begin
        v = -32768;
        tag[TAG_CLIP_LSB+k] = tag[TAG_CLIP_LSB+k] | tag[TAG_VALID];
      end
      data[16*k+:16] = 16'(v);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      blocks.delete();
      cycle = 0;
    end else begin
      blocks[cycle] = '{data: s_x_data, tag: s_x_tag};
      if (cycle < LATENCY) begin
        if (m_out_tag !== '0) fail("tag not reset");
      end else begin
        logic [255:0] data;
        logic [TAG_W-1:0] tag;
        logic [TAG_W-1:0] input_tag;
        expect_block(cycle - LATENCY, data, tag);
        input_tag = blocks[cycle-LATENCY].tag;
        if (m_out_tag !== tag) fail($sformatf("tag %h, expected %h", m_out_tag, tag));
        if (m_out_data !== data) fail($sformatf("data differs, model %0d", tag[TAG_MODEL]));
        clips += $countones(tag[TAG_CLIP_LSB+:LANES] & ~input_tag[TAG_CLIP_LSB+:LANES]);
        if (tag[TAG_WINV] && !input_tag[TAG_WINV]) winv_set++;
        if (tag[TAG_WINV] && !input_tag[TAG_WINV] && neighbours_valid(cycle - LATENCY))
          winv_back2++;
        if (blocks.exists(cycle - LATENCY - 2)) blocks.delete(cycle - LATENCY - 2);
      end
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int valid_gap_pct;
  int big_pct;

  task automatic drive_cycle();
    @(negedge clk);
    for (int k = 0; k < 16; k++) begin
      s_x_data[18*k+:18] = ($urandom_range(99) < big_pct) ? 18'($urandom()) :
          18'($signed(16'($urandom())));
    end
    s_x_tag = {$urandom(), $urandom()};
    s_x_tag[TAG_VALID] = ($urandom_range(99) >= valid_gap_pct);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int d = BWEQ_E_FIRST; d <= BWEQ_E_LAST; d++)
    taps[d-BWEQ_E_FIRST] = int'($signed(BWEQ_E[(d-BWEQ_E_FIRST)*COEF_W+:COEF_W]));
    errors = 0;
    clips = 0;
    winv_set = 0;
    winv_back2 = 0;
    valid_gap_pct = 5;
    big_pct = 10;
    repeat (3) drive_cycle();
    rst_n = 1'b1;
    for (int run = 0; run < RUN_CYCLES / 1000; run++) begin
      valid_gap_pct = (run % 2 == 0) ? 0 : int'($urandom_range(1, 30));
      big_pct = int'($urandom_range(0, 60));
      repeat (1000) drive_cycle();
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) drive_cycle();
    rst_n = 1'b1;
    repeat (200) drive_cycle();
    $display("cycles %0d, saturated lanes %0d, window-invalid flags set %0d (%0d by block b-2)",
             cycle, clips, winv_set, winv_back2);
    if (clips == 0 || winv_set == 0 || winv_back2 == 0)
      fail("saturation or window-invalid flag not exercised");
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
