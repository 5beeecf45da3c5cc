// =============================================================================
// tb_mk_gsi_stage.sv : mk_gsi_stage against the gen.py expected stream
// =============================================================================

// -----------------------------------------------------------------------------
// Bench of one configuration
// -----------------------------------------------------------------------------
module tb_mk_gsi_stage_bench #(
    parameter int    STAGE           = 3,
    parameter int    LANE_COUNT      = 16,
    parameter int    LPF_HALF_LENGTH = 51,
    parameter int    VDF_HALF_LENGTH = 16,
    parameter string CONFIG          = "full"
) (
    input  logic clk,
    output logic done,
    output logic passed
);

  `include "mk_defs.vh"

  localparam int MAX_CYCLES = 8192;
  localparam int BLOCK_W = LANE_COUNT * X_W;
  localparam int BANK_W = LANE_COUNT * (HINV_W + HP1_W + HP2_W + HP3_W);
  localparam int MAX_REPORTS = 10;

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic [        0:0] stim_rst   [MAX_CYCLES];
  logic [  TAG_W-1:0] stim_tag   [MAX_CYCLES];
  logic [BLOCK_W-1:0] stim_x     [MAX_CYCLES];
  logic [BLOCK_W-1:0] stim_y     [MAX_CYCLES];
  logic [ BANK_W-1:0] stim_bank_a[MAX_CYCLES];
  logic [ BANK_W-1:0] stim_bank_b[MAX_CYCLES];
  logic [        0:0] exp_check  [MAX_CYCLES];
  logic [  TAG_W-1:0] exp_tag    [MAX_CYCLES];
  logic [BLOCK_W-1:0] exp_x      [MAX_CYCLES];
  logic [BLOCK_W-1:0] exp_y      [MAX_CYCLES];

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic               rst_n;
  logic [BLOCK_W-1:0] s_x_data;
  logic [BLOCK_W-1:0] s_y_data;
  logic [  TAG_W-1:0] s_x_tag;
  logic [ BANK_W-1:0] bank_a;
  logic [ BANK_W-1:0] bank_b;
  logic [BLOCK_W-1:0] m_x_data;
  logic [BLOCK_W-1:0] m_y_data;
  logic [  TAG_W-1:0] m_x_tag;

  localparam int HP1_AT = LANE_COUNT * HINV_W;
  localparam int HP2_AT = HP1_AT + LANE_COUNT * HP1_W;
  localparam int HP3_AT = HP2_AT + LANE_COUNT * HP2_W;

  mk_gsi_stage #(
      .STAGE          (STAGE),
      .LANE_COUNT     (LANE_COUNT),
      .LPF_HALF_LENGTH(LPF_HALF_LENGTH),
      .VDF_HALF_LENGTH(VDF_HALF_LENGTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_x_data   (s_x_data),
      .s_y_data   (s_y_data),
      .s_x_tag    (s_x_tag),
      .bank_a_hinv(bank_a[0+:LANE_COUNT*HINV_W]),
      .bank_b_hinv(bank_b[0+:LANE_COUNT*HINV_W]),
      .bank_a_hp1 (bank_a[HP1_AT+:LANE_COUNT*HP1_W]),
      .bank_b_hp1 (bank_b[HP1_AT+:LANE_COUNT*HP1_W]),
      .bank_a_hp2 (bank_a[HP2_AT+:LANE_COUNT*HP2_W]),
      .bank_b_hp2 (bank_b[HP2_AT+:LANE_COUNT*HP2_W]),
      .bank_a_hp3 (bank_a[HP3_AT+:LANE_COUNT*HP3_W]),
      .bank_b_hp3 (bank_b[HP3_AT+:LANE_COUNT*HP3_W]),
      .m_x_data   (m_x_data),
      .m_y_data   (m_y_data),
      .m_x_tag    (m_x_tag)
  );

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int cycles;
  int errors = 0;
  int checked = 0;
  int active_checked = 0;
  int edge_checked = 0;
  int reserved_checked = 0;

  function automatic void report(int cycle, string field, int lane, logic [63:0] expected,
                                 logic [63:0] observed);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("MISMATCH %s cycle %0d %s lane %0d expected %h observed %h", CONFIG, cycle, field,
               lane, expected, observed);
    end
  endfunction

  function automatic logic active(logic [TAG_W-1:0] tag);
    logic [TAG_ITER_W-1:0] count;
    count = tag[TAG_ITER_LSB+:TAG_ITER_W];
    if (count == 3'd7) count = 3'd6;
    return tag[TAG_VALID] && (int'(count) >= STAGE);
  endfunction

  task automatic check(int cycle);
    if (!exp_check[cycle][0]) return;
    checked++;
    if (active(exp_tag[cycle])) begin
      active_checked++;
      if (exp_tag[cycle][TAG_WINV]) edge_checked++;
      reserved_checked += $countones(exp_tag[cycle][TAG_RES_LSB+:LANE_COUNT]);
    end
    if (m_x_tag !== exp_tag[cycle]) report(cycle, "tag", -1, 64'(exp_tag[cycle]), 64'(m_x_tag));
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      if (m_x_data[lane*X_W+:X_W] !== exp_x[cycle][lane*X_W+:X_W]) begin
        report(cycle, "x", lane, 64'(exp_x[cycle][lane*X_W+:X_W]), 64'(m_x_data[lane*X_W+:X_W]));
      end
      if (m_y_data[lane*X_W+:X_W] !== exp_y[cycle][lane*X_W+:X_W]) begin
        report(cycle, "y", lane, 64'(exp_y[cycle][lane*X_W+:X_W]), 64'(m_y_data[lane*X_W+:X_W]));
      end
    end
  endtask

  task automatic apply(int cycle);
    rst_n    = stim_rst[cycle][0];
    s_x_tag  = stim_tag[cycle];
    s_x_data = stim_x[cycle];
    s_y_data = stim_y[cycle];
    bank_a   = stim_bank_a[cycle];
    bank_b   = stim_bank_b[cycle];
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string build_dir;
    string vectors;
    string prefix;
    int    meta;
    int    stage;
    int    fields;

    if (!$value$plusargs("build_dir=%s", build_dir)) begin
      $display("TEST FAILED no +build_dir");
      $finish;
    end
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "mixed";
    prefix = {build_dir, "/", vectors, "_", CONFIG};
    done   = 1'b0;
    passed = 1'b0;

    meta   = $fopen({prefix, "_meta.txt"}, "r");
    if (meta == 0) begin
      $display("TEST FAILED cannot open %s_meta.txt", prefix);
      $finish;
    end
    fields = $fscanf(meta, "%d %d", cycles, stage);
    $fclose(meta);
    if (fields != 2 || stage != STAGE || cycles < 64 || cycles > MAX_CYCLES) begin
      $display("TEST FAILED bad meta: %0d fields, %0d cycles, stage %0d", fields, cycles, stage);
      $finish;
    end

    $readmemh({prefix, "_rst.hex"}, stim_rst, 0, cycles - 1);
    $readmemh({prefix, "_tag.hex"}, stim_tag, 0, cycles - 1);
    $readmemh({prefix, "_x.hex"}, stim_x, 0, cycles - 1);
    $readmemh({prefix, "_y.hex"}, stim_y, 0, cycles - 1);
    $readmemh({prefix, "_bank_a.hex"}, stim_bank_a, 0, cycles - 1);
    $readmemh({prefix, "_bank_b.hex"}, stim_bank_b, 0, cycles - 1);
    $readmemh({prefix, "_check.hex"}, exp_check, 0, cycles - 1);
    $readmemh({prefix, "_exp_tag.hex"}, exp_tag, 0, cycles - 1);
    $readmemh({prefix, "_exp_x.hex"}, exp_x, 0, cycles - 1);
    $readmemh({prefix, "_exp_y.hex"}, exp_y, 0, cycles - 1);

    // Cycle c ends at posedge c, and the first posedge closes cycle 0.
    apply(0);
    @(posedge clk);
    #1;
    for (int cycle = 1; cycle < cycles; cycle++) begin
      apply(cycle);
      @(negedge clk);
      check(cycle);
      @(posedge clk);
      #1;
    end

    passed = (errors == 0 && checked == cycles - 1);
    $display("%s: %0d mismatches in %0d checked cycles of %0d, vectors %s", CONFIG, errors,
             checked, cycles, prefix);
    $display("%s: %0d active blocks checked, %0d with TAG_WINV, %0d reserved lanes", CONFIG,
             active_checked, edge_checked, reserved_checked);
    done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top with the full and the reduced configuration
// -----------------------------------------------------------------------------
module tb_mk_gsi_stage;

  localparam int WATCHDOG = 9000;

  logic clk = 1'b0;
  logic full_done;
  logic full_passed;
  logic reduced_done;
  logic reduced_passed;
  int   clock_count = 0;

  always #5 clk = ~clk;

  tb_mk_gsi_stage_bench #(
      .CONFIG("full")
  ) full_i (
      .clk   (clk),
      .done  (full_done),
      .passed(full_passed)
  );

  tb_mk_gsi_stage_bench #(
      .LANE_COUNT     (4),
      .LPF_HALF_LENGTH(12),
      .VDF_HALF_LENGTH(4),
      .CONFIG         ("reduced")
  ) reduced_i (
      .clk   (clk),
      .done  (reduced_done),
      .passed(reduced_passed)
  );

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > WATCHDOG) begin
      $display("TEST FAILED watchdog after %0d clocks", clock_count);
      $finish;
    end
  end

  initial begin
    wait (full_done === 1'b1 && reduced_done === 1'b1);
    if (full_passed && reduced_passed) $display("TEST PASSED");
    else $display("TEST FAILED full %0d reduced %0d", full_passed, reduced_passed);
    $finish;
  end

endmodule
