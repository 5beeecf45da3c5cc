// =============================================================================
// tb_mk_pbank.sv : cycle-exact check of commits and bank contents
// =============================================================================

module tb_mk_pbank;

  localparam integer LANES = 16;
  localparam integer PAR_W = 24;
  localparam integer VEC_W = LANES * PAR_W;
  localparam integer RESET_CYCLES = 5;
  localparam integer IN_FLIGHT = 100;  // last bank read of a block after ingest

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [1:0] cfg_mode;
  logic cfg_model;
  logic cfg_cm_remove;
  logic [19:0] cfg_commit_interval;
  logic [VEC_W-1:0] cfg_stage_alpha, cfg_stage_beta, cfg_stage_phi;
  logic cmd_commit;
  logic [VEC_W-1:0] est_alpha, est_beta, est_phi;
  logic est_load;
  logic [VEC_W-1:0] est_load_alpha, est_load_beta, est_load_phi;
  logic gd_rollback;
  logic [VEC_W-1:0] gd_rollback_alpha, gd_rollback_beta, gd_rollback_phi;
  logic [3:0] exp_rb;
  logic bank_active, bank_model, commit_pending, inc_commit;
  logic [LANES*20-1:0] bank_a_g, bank_b_g, bank_a_hinv, bank_b_hinv, bank_a_hp1, bank_b_hp1;
  logic [LANES*30-1:0] bank_a_o, bank_b_o;
  logic [LANES*17-1:0] bank_a_hp2, bank_b_hp2;
  logic [LANES*14-1:0] bank_a_hp3, bank_b_hp3;
  logic [VEC_W-1:0] bank_a_alpha, bank_a_beta, bank_a_phi;
  logic [VEC_W-1:0] bank_b_alpha, bank_b_beta, bank_b_phi;

  mk_pbank dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_mode           (cfg_mode),
      .cfg_model          (cfg_model),
      .cfg_cm_remove      (cfg_cm_remove),
      .cfg_commit_interval(cfg_commit_interval),
      .cfg_stage_alpha    (cfg_stage_alpha),
      .cfg_stage_beta     (cfg_stage_beta),
      .cfg_stage_phi      (cfg_stage_phi),
      .cmd_commit         (cmd_commit),
      .est_alpha          (est_alpha),
      .est_beta           (est_beta),
      .est_phi            (est_phi),
      .gd_rollback        (gd_rollback),
      .gd_rollback_alpha  (gd_rollback_alpha),
      .gd_rollback_beta   (gd_rollback_beta),
      .gd_rollback_phi    (gd_rollback_phi),
      .est_load           (est_load),
      .est_load_alpha     (est_load_alpha),
      .est_load_beta      (est_load_beta),
      .est_load_phi       (est_load_phi),
      .bank_active        (bank_active),
      .bank_model         (bank_model),
      .bank_a_g           (bank_a_g),
      .bank_a_o           (bank_a_o),
      .bank_a_hinv        (bank_a_hinv),
      .bank_a_hp1         (bank_a_hp1),
      .bank_a_hp2         (bank_a_hp2),
      .bank_a_hp3         (bank_a_hp3),
      .bank_a_alpha       (bank_a_alpha),
      .bank_a_beta        (bank_a_beta),
      .bank_a_phi         (bank_a_phi),
      .bank_b_g           (bank_b_g),
      .bank_b_o           (bank_b_o),
      .bank_b_hinv        (bank_b_hinv),
      .bank_b_hp1         (bank_b_hp1),
      .bank_b_hp2         (bank_b_hp2),
      .bank_b_hp3         (bank_b_hp3),
      .bank_b_alpha       (bank_b_alpha),
      .bank_b_beta        (bank_b_beta),
      .bank_b_phi         (bank_b_phi),
      .commit_pending     (commit_pending),
      .inc_commit         (inc_commit)
  );

  // ---------------------------------------------------------------------------
  // Expected values, one line a cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LANES*24-1:0] alpha, beta, phi;
    logic [LANES*20-1:0] g;
    logic [LANES*30-1:0] o;
    logic [LANES*20-1:0] hinv,  hp1;
    logic [LANES*17-1:0] hp2;
    logic [LANES*14-1:0] hp3;
  } bank_t;

  bank_t exp_bank[2];
  logic [LANES*24-1:0] read_alpha, read_beta, read_phi;
  logic [LANES*20-1:0] read_g, read_hinv, read_hp1;
  logic [LANES*30-1:0] read_o;
  logic [LANES*17-1:0] read_hp2;
  logic [LANES*14-1:0] read_hp3;
  bank_t dut_bank[2];
  logic [3:0] exp_mode, exp_model, exp_cm, exp_cmd, exp_rst;
  logic [19:0] exp_interval;
  logic exp_active, exp_bank_model, exp_pending, exp_inc, exp_load;
  logic [VEC_W-1:0] exp_load_alpha, exp_load_beta, exp_load_phi;

  assign dut_bank[0] = '{
          bank_a_alpha,
          bank_a_beta,
          bank_a_phi,
          bank_a_g,
          bank_a_o,
          bank_a_hinv,
          bank_a_hp1,
          bank_a_hp2,
          bank_a_hp3
      };
  assign dut_bank[1] = '{
          bank_b_alpha,
          bank_b_beta,
          bank_b_phi,
          bank_b_g,
          bank_b_o,
          bank_b_hinv,
          bank_b_hp1,
          bank_b_hp2,
          bank_b_hp3
      };

  integer errors = 0;
  integer cycle = 0;
  integer flips = 0;
  integer loads = 0;
  integer rollbacks = 0;
  integer pending_cycles = 0;
  integer resets = 0;

  task automatic check(input string what, input logic [1023:0] got, input logic [1023:0] want);
    if (got !== want) begin
      errors++;
      if (errors <= 10)
        $display("TEST FAILED cycle %0d: %s got %h expected %h", cycle, what, got, want);
    end
  endtask

  task automatic check_bank(input integer index);
    check($sformatf("bank%0d alpha", index), 1024'(dut_bank[index].alpha),
          1024'(exp_bank[index].alpha));
    check($sformatf("bank%0d beta", index), 1024'(dut_bank[index].beta),
          1024'(exp_bank[index].beta));
    check($sformatf("bank%0d phi", index), 1024'(dut_bank[index].phi), 1024'(exp_bank[index].phi));
    check($sformatf("bank%0d g", index), 1024'(dut_bank[index].g), 1024'(exp_bank[index].g));
    check($sformatf("bank%0d o", index), 1024'(dut_bank[index].o), 1024'(exp_bank[index].o));
    check($sformatf("bank%0d hinv", index), 1024'(dut_bank[index].hinv),
          1024'(exp_bank[index].hinv));
    check($sformatf("bank%0d hp1", index), 1024'(dut_bank[index].hp1), 1024'(exp_bank[index].hp1));
    check($sformatf("bank%0d hp2", index), 1024'(dut_bank[index].hp2), 1024'(exp_bank[index].hp2));
    check($sformatf("bank%0d hp3", index), 1024'(dut_bank[index].hp3), 1024'(exp_bank[index].hp3));
  endtask

  // ---------------------------------------------------------------------------
  // Blocks in flight keep their bank
  // ---------------------------------------------------------------------------
  // Each cycle's block names the active bank. Its terms must be unchanged
  // IN_FLIGHT clocks later, when the last stage still reads them.
  logic  flight_bank [IN_FLIGHT];
  bank_t flight_terms[IN_FLIGHT];
  logic  flight_valid[IN_FLIGHT];

  task automatic check_flight();
    integer slot;
    bank_t  now;
    slot = cycle % IN_FLIGHT;
    if (flight_valid[slot]) begin
      now = dut_bank[flight_bank[slot]];
      if (now.g !== flight_terms[slot].g || now.o !== flight_terms[slot].o ||
          now.hinv !== flight_terms[slot].hinv || now.hp1 !== flight_terms[slot].hp1 ||
          now.hp2 !== flight_terms[slot].hp2 || now.hp3 !== flight_terms[slot].hp3) begin
        errors++;
        $display("TEST FAILED cycle %0d: bank %0d of a block in flight changed", cycle,
                 flight_bank[slot]);
      end
    end
    flight_valid[slot] = 1'b1;
    flight_bank[slot]  = bank_active;
    flight_terms[slot] = dut_bank[bank_active];
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  string build_dir;
  integer stim_file, expect_file, count, total;

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = ".";
    stim_file   = $fopen({build_dir, "/stim.txt"}, "r");
    expect_file = $fopen({build_dir, "/expect.txt"}, "r");
    if (stim_file == 0 || expect_file == 0) begin
      $display("TEST FAILED: cannot open stim.txt or expect.txt in %s", build_dir);
      $finish;
    end
    for (int i = 0; i < IN_FLIGHT; i++) flight_valid[i] = 1'b0;

    cfg_mode = 2'd0;
    cfg_model = 1'b0;
    cfg_cm_remove = 1'b1;
    cfg_commit_interval = 20'h400;
    cmd_commit = 1'b0;
    {cfg_stage_alpha, cfg_stage_beta, cfg_stage_phi} = '0;
    {est_alpha, est_beta, est_phi} = '0;
    gd_rollback = 1'b0;
    {gd_rollback_alpha, gd_rollback_beta, gd_rollback_phi} = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    total = 0;
    forever begin
      count = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          exp_mode,
          exp_model,
          exp_cm,
          exp_interval,
          exp_cmd,
          est_alpha,
          est_beta,
          est_phi,
          cfg_stage_alpha,
          cfg_stage_beta,
          cfg_stage_phi,
          exp_rst,
          exp_rb,
          gd_rollback_alpha,
          gd_rollback_beta,
          gd_rollback_phi
      );
      if (count != 16) break;
      gd_rollback = exp_rb[0];
      cfg_mode = exp_mode[1:0];
      cfg_model = exp_model[0];
      cfg_cm_remove = exp_cm[0];
      cfg_commit_interval = exp_interval;
      cmd_commit = exp_cmd[0];
      rst_n = !exp_rst[0];
      count = $fscanf(
          expect_file,
          "%h %h %h %h %h %h %h %h",
          exp_active,
          exp_bank_model,
          exp_pending,
          exp_inc,
          exp_load,
          exp_load_alpha,
          exp_load_beta,
          exp_load_phi
      );
      // Wide $fscanf results are lost in struct members under Verilator, so
      // they are read into plain variables first.
      for (int b = 0; b < 2; b++) begin
        count += $fscanf(
            expect_file,
            " %h %h %h %h %h %h %h %h %h",
            read_alpha,
            read_beta,
            read_phi,
            read_g,
            read_o,
            read_hinv,
            read_hp1,
            read_hp2,
            read_hp3
        );
        exp_bank[b] = '{
            read_alpha,
            read_beta,
            read_phi,
            read_g,
            read_o,
            read_hinv,
            read_hp1,
            read_hp2,
            read_hp3
        };
      end
      if (count != 26) begin
        $display("TEST FAILED: expect.txt short at cycle %0d", cycle);
        errors++;
        break;
      end

      // Outputs of this cycle, before its clock edge
      #1;
      check("bank_active", 1024'(bank_active), 1024'(exp_active));
      check("bank_model", 1024'(bank_model), 1024'(exp_bank_model));
      check("commit_pending", 1024'(commit_pending), 1024'(exp_pending));
      check("inc_commit", 1024'(inc_commit), 1024'(exp_inc));
      check("est_load", 1024'(est_load), 1024'(exp_load));
      if (exp_load) begin
        check("est_load_alpha", 1024'(est_load_alpha), 1024'(exp_load_alpha));
        check("est_load_beta", 1024'(est_load_beta), 1024'(exp_load_beta));
        check("est_load_phi", 1024'(est_load_phi), 1024'(exp_load_phi));
        loads++;
        if (gd_rollback) rollbacks++;
      end
      check_bank(0);
      check_bank(1);
      check_flight();
      if (inc_commit) flips++;
      if (commit_pending) pending_cycles++;

      // A reset ends every block in flight
      if (!rst_n) begin
        for (int i = 0; i < IN_FLIGHT; i++) flight_valid[i] = 1'b0;
        resets++;
      end

      @(negedge clk);
      cycle++;
      if (cycle > 200000) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $finish;
      end
    end

    if (cycle < 1000) begin
      $display("TEST FAILED: only %0d cycles of stimulus", cycle);
    end else if (flips < 10 || loads < 2 || resets < 2 || rollbacks < 5) begin
      $display("TEST FAILED: too few events, %0d flips, %0d loads, %0d rollbacks, %0d reset cycles",
               flips, loads, rollbacks, resets);
    end else if (errors == 0) begin
      $display(
          "cycles %0d, flips %0d, loads %0d, rollbacks %0d, pending cycles %0d, reset cycles %0d",
          cycle, flips, loads, rollbacks, pending_cycles, resets);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
