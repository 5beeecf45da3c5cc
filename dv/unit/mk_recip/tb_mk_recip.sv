// =============================================================================
// tb_mk_recip.sv : reciprocal seed and correction against the estimator model
// =============================================================================

module tb_mk_recip;

  localparam integer SEED_LATENCY = 1;
  localparam integer CORRECTION_LATENCY = 2;
  localparam integer MAX_VECTORS = 20000;
  localparam integer MIN_VECTORS = 1000;

  logic        clk = 1'b0;
  logic [35:0] s_den;
  logic [ 2:0] m_exponent;
  logic [ 9:0] m_seed;
  logic [11:0] m_correction;

  always #5 clk = ~clk;

  mk_recip dut (
      .clk         (clk),
      .s_den       (s_den),
      .m_exponent  (m_exponent),
      .m_seed      (m_seed),
      .m_correction(m_correction)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic   [35:0] den_list       [MAX_VECTORS];
  logic   [ 2:0] exponent_list  [MAX_VECTORS];
  logic   [ 9:0] seed_list      [MAX_VECTORS];
  logic   [11:0] correction_list[MAX_VECTORS];
  integer        vectors = 0;
  integer        errors = 0;
  integer        checked = 0;
  string         build_dir;
  integer        fd;
  integer        count;

  task automatic check(input string name, input integer index, input logic [11:0] got,
                       input logic [11:0] expected);
    if (got !== expected) begin
      errors++;
      if (errors <= 10)
        $display(
            "TEST FAILED: den %h gives %s %h, expected %h", den_list[index], name, got, expected
        );
    end
  endtask

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = ".";
    fd = $fopen({build_dir, "/recip.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open recip.txt in %s", build_dir);
      $finish;
    end
    while (vectors < MAX_VECTORS) begin
      count = $fscanf(
          fd,
          "%h %h %h %h\n",
          den_list[vectors],
          exponent_list[vectors],
          seed_list[vectors],
          correction_list[vectors]
      );
      if (count != 4) break;
      vectors++;
    end
    $fclose(fd);

    // One denominator a clock. E follows in the same clock, x0 and z later.
    for (int cycle = 0; cycle < vectors + CORRECTION_LATENCY; cycle++) begin
      s_den = (cycle < vectors) ? den_list[cycle] : 36'h4_0000_0000;
      #1;
      if (cycle < vectors) check("E", cycle, {9'd0, m_exponent}, {9'd0, exponent_list[cycle]});
      if (cycle >= SEED_LATENCY && cycle - SEED_LATENCY < vectors)
        check("x0", cycle - SEED_LATENCY, {2'd0, m_seed}, {2'd0, seed_list[cycle-SEED_LATENCY]});
      if (cycle >= CORRECTION_LATENCY) begin
        checked++;
        check("z", cycle - CORRECTION_LATENCY, m_correction,
              correction_list[cycle-CORRECTION_LATENCY]);
      end
      @(posedge clk);
      #1;
    end

    if (vectors < MIN_VECTORS) $display("TEST FAILED: only %0d vectors", vectors);
    else if (errors == 0) begin
      $display("%0d seeds and corrections checked", checked);
      $display("TEST PASSED");
    end else $display("TEST FAILED: %0d mismatches in %0d vectors", errors, checked);
    $finish;
  end

endmodule
