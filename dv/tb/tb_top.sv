// =============================================================================
// tb_top.sv : top-level testbench of mk_top
// =============================================================================

`timescale 1ns / 1ps

module tb_top;
  import tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Ports of mk_top
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [LANES*ADC_W-1:0] s_adc_data;
  logic [      LANES-1:0] s_adc_ovr;
  logic                   s_adc_valid;
  logic [      LANES-1:0] cal_inject;
  logic [      ADC_W-1:0] cal_dac_word;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [LANES*OUT_W-1:0] m_axis_tdata;
  logic [    TUSER_W-1:0] m_axis_tuser;
  logic                   s_apb_psel;
  logic                   s_apb_penable;
  logic                   s_apb_pwrite;
  logic [     ADDR_W-1:0] s_apb_paddr;
  logic [           31:0] s_apb_pwdata;
  logic [            3:0] s_apb_pstrb;
  logic [            2:0] s_apb_pprot;
  logic                   s_apb_pready;
  logic [           31:0] s_apb_prdata;
  logic                   s_apb_pslverr;
  logic                   irq;

  mk_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_adc_data   (s_adc_data),
      .s_adc_ovr    (s_adc_ovr),
      .s_adc_valid  (s_adc_valid),
      .cal_inject   (cal_inject),
      .cal_dac_word (cal_dac_word),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  always #5 clk = ~clk;

  tb_env env;
  string test_name;
  string out_dir;

  // ---------------------------------------------------------------------------
  // Cycle loop: stimulus 1 ns after the edge, the plant 1 ns later once the
  // strobes have settled, sampling 2 ns before the next edge
  // ---------------------------------------------------------------------------
  initial begin : main
    longint unsigned seed;
    string build_dir;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", out_dir)) begin
      if ($value$plusargs("build_dir=%s", build_dir)) out_dir = {build_dir, "/", test_name};
      else out_dir = ".";
    end
    void'($system({"mkdir -p ", out_dir}));
    env = new(seed, out_dir, test_name);
    $display("test %s, seed %0d, output in %s", test_name, seed, out_dir);

    rst_n         = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    m_axis_tready = 1'b0;
    s_adc_valid   = 1'b0;

    fork
      run_test();
    join_none

    forever begin
      @(posedge clk);
      #1;
      env.begin_cycle();
      rst_n         = env.rst_n;
      m_axis_tready = env.tready;
      s_adc_valid   = env.adc_valid;
      s_apb_psel    = env.apb.psel;
      s_apb_penable = env.apb.penable;
      s_apb_pwrite  = env.apb.pwrite;
      s_apb_paddr   = env.apb.paddr;
      s_apb_pwdata  = env.apb.pwdata;
      s_apb_pstrb   = env.apb.pstrb;
      s_apb_pprot   = env.apb.pprot;
      #1;
      env.plant_cycle(cal_inject);
      s_adc_data = env.adc_data;
      s_adc_ovr  = env.adc_ovr;
      #6;
      env.end_cycle(cal_inject, cal_dac_word, m_axis_tvalid, m_axis_tdata, m_axis_tuser,
                    s_apb_pready, s_apb_prdata, s_apb_pslverr, irq);
      if (env.finished) begin
        env.summary(test_name);
        $finish;
      end
    end
  end

  `include "tb_tests.svh"

endmodule
