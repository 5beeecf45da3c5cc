// =============================================================================
// tb_mk_recip.sv : reciprocal against the estimator model
// =============================================================================

module tb_mk_recip;

  localparam integer LATENCY = 3;
  localparam integer MAX_VECTORS = 20000;
  localparam integer MIN_VECTORS = 1000;

  logic        clk = 1'b0;
  logic [35:0] s_den;
  logic [22:0] m_recip;

  always #5 clk = ~clk;

  mk_recip dut (
      .clk    (clk),
      .s_den  (s_den),
      .m_recip(m_recip)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic   [35:0] den_list    [MAX_VECTORS];
  logic   [22:0] recip_list  [MAX_VECTORS];
  integer        vectors = 0;
  integer        errors = 0;
  integer        checked = 0;
  string         build_dir;
  integer        fd;
  integer        count;

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = ".";
    fd = $fopen({build_dir, "/recip.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open recip.txt in %s", build_dir);
      $finish;
    end
    while (vectors < MAX_VECTORS) begin
      count = $fscanf(fd, "%h %h\n", den_list[vectors], recip_list[vectors]);
      if (count != 2) break;
      vectors++;
    end
    $fclose(fd);

    // One denominator a clock, each result LATENCY clocks later
    for (int cycle = 0; cycle < vectors + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) begin
        checked++;
        if (m_recip !== recip_list[cycle-LATENCY]) begin
          errors++;
          if (errors <= 10)
            $display(
                "TEST FAILED: den %h gives %h, expected %h",
                den_list[cycle-LATENCY],
                m_recip,
                recip_list[cycle-LATENCY]
            );
        end
      end
      s_den = (cycle < vectors) ? den_list[cycle] : 36'h4_0000_0000;
    end

    if (vectors < MIN_VECTORS) $display("TEST FAILED: only %0d vectors", vectors);
    else if (errors == 0) begin
      $display("%0d reciprocals checked", checked);
      $display("TEST PASSED");
    end else $display("TEST FAILED: %0d of %0d reciprocals wrong", errors, checked);
    $finish;
  end

endmodule
