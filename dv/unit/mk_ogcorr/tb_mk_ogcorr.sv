// =============================================================================
// tb_mk_ogcorr.sv : offset and gain correction testbench
// =============================================================================

module tb_mk_ogcorr;

  `include "mk_defs.vh"

  localparam int MAX_CYCLES = 100000;
  localparam int RUN_CYCLES = 20000;
  localparam int LATENCY = 2;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [    191:0] s_code_data;
  logic [TAG_W-1:0] s_code_tag;
  logic [    319:0] bank_a_g;
  logic [    319:0] bank_b_g;
  logic [    479:0] bank_a_o;
  logic [    479:0] bank_b_o;
  logic [    287:0] m_x_data;
  logic [TAG_W-1:0] m_x_tag;

  always #2 clk = ~clk;

  mk_ogcorr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_code_data(s_code_data),
      .s_code_tag (s_code_tag),
      .bank_a_g   (bank_a_g),
      .bank_b_g   (bank_b_g),
      .bank_a_o   (bank_a_o),
      .bank_b_o   (bank_b_o),
      .m_x_data   (m_x_data),
      .m_x_tag    (m_x_tag)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [287:0] data;
    logic [TAG_W-1:0] tag;
  } result_t;

  result_t expected[longint];
  longint  cycle;
  int      errors;
  longint  clips;

  task automatic fail(string what);
    errors++;
    if (errors <= 12) $display("cycle %0d: %s", cycle, what);
  endtask

  function automatic result_t correct();
    result_t r;
    r.tag = s_code_tag;
    for (int k = 0; k < 16; k++) begin
      longint c, g, o, v;
      c = longint'($signed(s_code_data[12*k+:12]));
      g = s_code_tag[TAG_BANK] ? longint'($signed(bank_b_g[20*k+:20])) :
          longint'($signed(bank_a_g[20*k+:20]));
      o = s_code_tag[TAG_BANK] ? longint'($signed(bank_b_o[30*k+:30])) :
          longint'($signed(bank_a_o[30*k+:30]));
      v = (c * g + o) >>> 13;
      if (!s_code_tag[TAG_VALID] || s_code_tag[TAG_RES_LSB+k]) begin
        v = 0;
      end else if (v > 131071) begin
        clips++;
        v = 131071;
        r.tag[TAG_CLIP_LSB+k] = 1'b1;
      end else if (v < -131072) begin
        clips++;
        v = -131072;
        r.tag[TAG_CLIP_LSB+k] = 1'b1;
      end
      r.data[18*k+:18] = 18'(v);
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      cycle = 0;
    end else begin
      expected[cycle] = correct();
      if (cycle < LATENCY) begin
        if (m_x_tag !== '0) fail("tag not reset");
      end else begin
        result_t e;
        e = expected[cycle-LATENCY];
        if (m_x_tag !== e.tag) fail($sformatf("tag %h, expected %h", m_x_tag, e.tag));
        if (m_x_data !== e.data) fail("data differs");
        expected.delete(cycle - LATENCY);
      end
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Gains around one with some extreme values, so that saturation is reached.
  task automatic load_banks();
    for (int k = 0; k < 16; k++) begin
      bank_a_g[20*k+:20] = ($urandom_range(7) == 0) ? 20'($urandom()) :
          20'(262144 + $urandom_range(131071) - 65536);
      bank_b_g[20*k+:20] = ($urandom_range(7) == 0) ? 20'($urandom()) :
          20'(262144 + $urandom_range(131071) - 65536);
      bank_a_o[30*k+:30] = ($urandom_range(7) == 0) ? 30'($urandom()) :
          30'(4096 + $urandom_range(1 << 26) - (1 << 25));
      bank_b_o[30*k+:30] = ($urandom_range(7) == 0) ? 30'($urandom()) :
          30'(4096 + $urandom_range(1 << 26) - (1 << 25));
    end
  endtask

  task automatic drive_cycle();
    @(negedge clk);
    s_code_data = {6{$urandom()}};
    s_code_tag = {$urandom(), $urandom()};
    s_code_tag[TAG_VALID] = ($urandom_range(9) != 0);
    if ($urandom_range(99) == 0) load_banks();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    clips  = 0;
    load_banks();
    repeat (3) drive_cycle();
    rst_n = 1'b1;
    repeat (RUN_CYCLES) drive_cycle();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) drive_cycle();
    rst_n = 1'b1;
    repeat (200) drive_cycle();
    $display("cycles %0d, saturated lanes %0d", cycle, clips);
    if (clips == 0) fail("saturation not exercised");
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
