// =============================================================================
// tb_mk_nlms_norm.sv : normalized gradient against the estimator model
// =============================================================================

module tb_mk_nlms_norm;

  localparam integer U_W = 23;
  localparam integer ORDERS = 4;
  localparam integer U_DELAY = 1;  // u_l one cycle after the state read
  localparam integer LATENCY = 10;  // state read in T0+3, n in T0+14
  localparam integer MAX_VECTORS = 20000;
  localparam integer MIN_VECTORS = 1000;

  logic                         clk = 1'b0;
  logic        [ORDERS*U_W-1:0] s_u;
  logic signed [          21:0] s_beta;
  logic signed [          19:0] s_phi;
  logic signed [          16:0] s_phi2;
  logic signed [          13:0] s_phi3;
  logic        [          17:0] s_mu;
  logic        [          23:0] s_zeta;
  logic                         s_lms;
  logic signed [          21:0] m_norm_alpha;
  logic signed [          21:0] m_norm_beta;
  logic signed [          21:0] m_norm_phi;

  always #5 clk = ~clk;

  mk_nlms_norm dut (
      .clk         (clk),
      .s_u         (s_u),
      .s_beta      (s_beta),
      .s_phi       (s_phi),
      .s_phi2      (s_phi2),
      .s_phi3      (s_phi3),
      .s_mu        (s_mu),
      .s_zeta      (s_zeta),
      .s_lms       (s_lms),
      .m_norm_alpha(m_norm_alpha),
      .m_norm_beta (m_norm_beta),
      .m_norm_phi  (m_norm_phi)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic   [ORDERS*U_W-1:0] u_list      [MAX_VECTORS];
  logic   [          21:0] beta_list   [MAX_VECTORS];
  logic   [          19:0] phi_list    [MAX_VECTORS];
  logic   [          16:0] phi2_list   [MAX_VECTORS];
  logic   [          13:0] phi3_list   [MAX_VECTORS];
  logic   [          17:0] mu_list     [MAX_VECTORS];
  logic   [          23:0] zeta_list   [MAX_VECTORS];
  logic                    lms_list    [MAX_VECTORS];
  logic   [          21:0] norm_list   [MAX_VECTORS] [3];
  integer                  vectors = 0;
  integer                  errors = 0;
  integer                  checked = 0;
  string                   build_dir;
  integer                  fd;
  integer                  count;
  logic   [          31:0] field       [         14];

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = ".";
    fd = $fopen({build_dir, "/norm.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open norm.txt in %s", build_dir);
      $finish;
    end
    while (vectors < MAX_VECTORS) begin
      count = 0;
      for (int i = 0; i < 14; i++) count += $fscanf(fd, " %h", field[i]);
      if (count != 14) break;
      for (int l = 0; l < ORDERS; l++) u_list[vectors][l*U_W+:U_W] = field[l][U_W-1:0];
      beta_list[vectors] = field[4][21:0];
      phi_list[vectors]  = field[5][19:0];
      phi2_list[vectors] = field[6][16:0];
      phi3_list[vectors] = field[7][13:0];
      mu_list[vectors]   = field[8][17:0];
      zeta_list[vectors] = field[9][23:0];
      lms_list[vectors]  = field[10][0];
      for (int n = 0; n < 3; n++) norm_list[vectors][n] = field[11+n][21:0];
      vectors++;
    end
    $fclose(fd);

    // One slot a clock, its state in one cycle and u_l with the configuration
    // in the next
    for (int cycle = 0; cycle < vectors + LATENCY; cycle++) begin
      if (cycle < vectors) begin
        s_beta = beta_list[cycle];
        s_phi  = phi_list[cycle];
        s_phi2 = phi2_list[cycle];
        s_phi3 = phi3_list[cycle];
      end
      if (cycle >= U_DELAY && cycle - U_DELAY < vectors) begin
        s_u    = u_list[cycle-U_DELAY];
        s_mu   = mu_list[cycle-U_DELAY];
        s_zeta = zeta_list[cycle-U_DELAY];
        s_lms  = lms_list[cycle-U_DELAY];
      end
      #1;
      if (cycle >= LATENCY) begin
        checked++;
        if (m_norm_alpha !== norm_list[cycle-LATENCY][0] ||
            m_norm_beta !== norm_list[cycle-LATENCY][1] ||
            m_norm_phi !== norm_list[cycle-LATENCY][2]) begin
          errors++;
          if (errors <= 10)
            $display(
                "TEST FAILED: vector %0d gives %h %h %h, expected %h %h %h",
                cycle - LATENCY,
                m_norm_alpha,
                m_norm_beta,
                m_norm_phi,
                norm_list[cycle-LATENCY][0],
                norm_list[cycle-LATENCY][1],
                norm_list[cycle-LATENCY][2]
            );
        end
      end
      @(posedge clk);
      #1;
    end

    if (vectors < MIN_VECTORS) $display("TEST FAILED: only %0d vectors", vectors);
    else if (errors == 0) begin
      $display("%0d normalized gradients checked", checked);
      $display("TEST PASSED");
    end else $display("TEST FAILED: %0d of %0d normalized gradients wrong", errors, checked);
    $finish;
  end

endmodule
