// =============================================================================
// tb_mk_regs.sv : register map, APB responses, counters and interrupt
// =============================================================================

module tb_mk_regs;

  localparam integer LANES = 16;
  localparam integer VEC_W = LANES * 24;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic pready, pslverr, irq;
  logic [31:0] prdata;

  logic [ 1:0] cfg_mode;
  logic cfg_model, cfg_form, cfg_est_lms, cfg_cm_remove;
  logic [2:0] cfg_iter;
  logic [5:0] cfg_msigma, cfg_lead;
  logic [31:0] cfg_lane_delay, cfg_ref_freq, cfg_trim_phase, cfg_guard_ctrl;
  logic [17:0] cfg_mu, cfg_trim_amp;
  logic [23:0] cfg_zeta;
  logic [11:0] cfg_ref_amp;
  logic [19:0] cfg_commit_interval;
  logic [31:0] cfg_outlier_mult, cfg_outlier_floor, cfg_outlier_ceil, cfg_acq_exit;
  logic [31:0] cfg_oob_thresh, cfg_wdog_mult, cfg_wdog_window, cfg_reject_restart;
  logic [VEC_W-1:0] cfg_stage_alpha, cfg_stage_beta, cfg_stage_phi;
  logic cmd_commit, cmd_discard, cmd_ovr_clear;

  logic bank_active = 0, bank_model = 0, commit_pending = 0, est_busy = 0;
  logic guard_acquire = 1, lead_draining = 0;
  logic guard_last_good = 0, guard_oob = 0, inc_acquire = 0, ref_error = 0;
  logic [2:0] guard_mu_shift = '0;
  logic [23:0] guard_residual = 24'h800000, guard_floor = '0;
  logic [31:0] guard_oob_power = '0;
  logic [6:0] fifo_level = '0, overflow_inc = '0;
  logic [15:0] ovr_sticky = '0;
  logic [1:0] inc_rej_ovr = 0, inc_rej_invalid = 0, inc_rej_outlier = 0, inc_busy_skip = 0;
  logic [1:0] inc_clamp = 0, inc_update = 0;
  logic inc_freeze = 0, inc_oob = 0, inc_commit = 0;
  logic [VEC_W-1:0] est_alpha = '0, est_beta = '0, est_phi = '0;
  logic [VEC_W-1:0] bank_a_alpha = '0, bank_a_beta = '0, bank_a_phi = '0;
  logic [VEC_W-1:0] bank_b_alpha = '0, bank_b_beta = '0, bank_b_phi = '0;
  logic [LANES*20-1:0] bank_a_g = '0, bank_b_g = '0, bank_a_hinv = '0, bank_b_hinv = '0;
  logic [LANES*20-1:0] bank_a_hp1 = '0, bank_b_hp1 = '0;
  logic [LANES*30-1:0] bank_a_o = '0, bank_b_o = '0;
  logic [LANES*17-1:0] bank_a_hp2 = '0, bank_b_hp2 = '0;
  logic [LANES*14-1:0] bank_a_hp3 = '0, bank_b_hp3 = '0;

  mk_regs dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (3'b000),
      .s_apb_pready       (pready),
      .s_apb_prdata       (prdata),
      .s_apb_pslverr      (pslverr),
      .irq                (irq),
      .cfg_mode           (cfg_mode),
      .cfg_model          (cfg_model),
      .cfg_form           (cfg_form),
      .cfg_iter           (cfg_iter),
      .cfg_est_lms        (cfg_est_lms),
      .cfg_cm_remove      (cfg_cm_remove),
      .cfg_msigma         (cfg_msigma),
      .cfg_lead           (cfg_lead),
      .cfg_lane_delay     (cfg_lane_delay),
      .cfg_mu             (cfg_mu),
      .cfg_zeta           (cfg_zeta),
      .cfg_ref_freq       (cfg_ref_freq),
      .cfg_ref_amp        (cfg_ref_amp),
      .cfg_trim_phase     (cfg_trim_phase),
      .cfg_trim_amp       (cfg_trim_amp),
      .cfg_commit_interval(cfg_commit_interval),
      .cfg_guard_ctrl     (cfg_guard_ctrl),
      .cfg_outlier_mult   (cfg_outlier_mult),
      .cfg_outlier_floor  (cfg_outlier_floor),
      .cfg_outlier_ceil   (cfg_outlier_ceil),
      .cfg_acq_exit       (cfg_acq_exit),
      .cfg_oob_thresh     (cfg_oob_thresh),
      .cfg_wdog_mult      (cfg_wdog_mult),
      .cfg_wdog_window    (cfg_wdog_window),
      .cfg_reject_restart (cfg_reject_restart),
      .cfg_stage_alpha    (cfg_stage_alpha),
      .cfg_stage_beta     (cfg_stage_beta),
      .cfg_stage_phi      (cfg_stage_phi),
      .cmd_commit         (cmd_commit),
      .cmd_discard        (cmd_discard),
      .cmd_ovr_clear      (cmd_ovr_clear),
      .bank_active        (bank_active),
      .bank_model         (bank_model),
      .commit_pending     (commit_pending),
      .est_busy           (est_busy),
      .guard_acquire      (guard_acquire),
      .guard_last_good    (guard_last_good),
      .guard_mu_shift     (guard_mu_shift),
      .guard_oob          (guard_oob),
      .guard_residual     (guard_residual),
      .guard_floor        (guard_floor),
      .guard_oob_power    (guard_oob_power),
      .lead_draining      (lead_draining),
      .fifo_level         (fifo_level),
      .ovr_sticky         (ovr_sticky),
      .ref_error          (ref_error),
      .inc_rej_ovr        (inc_rej_ovr),
      .inc_rej_invalid    (inc_rej_invalid),
      .inc_rej_outlier    (inc_rej_outlier),
      .inc_busy_skip      (inc_busy_skip),
      .inc_clamp          (inc_clamp),
      .inc_update         (inc_update),
      .inc_freeze         (inc_freeze),
      .inc_oob            (inc_oob),
      .inc_acquire        (inc_acquire),
      .inc_commit         (inc_commit),
      .overflow_inc       (overflow_inc),
      .est_alpha          (est_alpha),
      .est_beta           (est_beta),
      .est_phi            (est_phi),
      .bank_a_alpha       (bank_a_alpha),
      .bank_a_beta        (bank_a_beta),
      .bank_a_phi         (bank_a_phi),
      .bank_a_g           (bank_a_g),
      .bank_a_o           (bank_a_o),
      .bank_a_hinv        (bank_a_hinv),
      .bank_a_hp1         (bank_a_hp1),
      .bank_a_hp2         (bank_a_hp2),
      .bank_a_hp3         (bank_a_hp3),
      .bank_b_alpha       (bank_b_alpha),
      .bank_b_beta        (bank_b_beta),
      .bank_b_phi         (bank_b_phi),
      .bank_b_g           (bank_b_g),
      .bank_b_o           (bank_b_o),
      .bank_b_hinv        (bank_b_hinv),
      .bank_b_hp1         (bank_b_hp1),
      .bank_b_hp2         (bank_b_hp2),
      .bank_b_hp3         (bank_b_hp3)
  );

  // ---------------------------------------------------------------------------
  // Register map of Merak-TIADC Interface Specification, section 6.2
  // ---------------------------------------------------------------------------
  typedef enum {
    RW,
    RO,
    WO,
    W1C
  } access_t;
  typedef struct {
    logic [11:0]     offset;
    access_t access;
    logic [31:0]     reset;
    logic [31:0]     mask;    // stored bits of a RW register
  } reg_t;

  reg_t map[$];

  function automatic void add(logic [11:0] offset, access_t access, logic [31:0] reset,
                              logic [31:0] mask);
    map.push_back('{offset, access, reset, mask});
  endfunction

  function automatic void build_map();
    add(12'h000, RO, 32'h4D4B5401, 0);
    add(12'h004, RW, 32'h00000168, 32'h1FF);
    add(12'h008, RW, 32'h00000007, 32'h3F);
    add(12'h00C, RW, 32'h00000000, 32'h3F);
    add(12'h010, RW, 32'h00000000, 32'hFFFFFFFF);
    add(12'h014, RW, 32'h00010000, 32'h3FFFF);
    add(12'h018, RW, 32'h00000432, 32'hFFFFFF);
    add(12'h01C, RW, 32'h09800000, 32'hFFFFFFFF);
    add(12'h020, RW, 32'h00000400, 32'hFFF);
    add(12'h024, RW, 32'h00000000, 32'hFFFFFFFF);
    add(12'h028, RW, 32'h00008000, 32'h3FFFF);
    add(12'h02C, RW, 32'h00000400, 32'hFFFFF);
    add(12'h030, WO, 32'h00000000, 0);
    add(12'h034, RO, 32'h00000008, 0);
    add(12'h038, RO, 32'h00000000, 0);
    add(12'h03C, RO, 32'h0000006B, 0);
    add(12'h040, W1C, 32'h00000000, 0);
    add(12'h044, RW, 32'h00000000, 32'h1FF);
    add(12'h048, RO, 32'h00000000, 0);
    add(12'h04C, RW, 32'h00000002, 32'hF);
    for (int offset = 12'h050; offset <= 12'h06C; offset += 4) begin
      add(12'(offset), RW, 32'h0, 32'hFFFFFFFF);
    end
    add(12'h074, RO, 32'h00800000, 0);
    add(12'h078, RO, 32'h00000000, 0);
    add(12'h07C, RO, 32'h00000000, 0);
    for (int offset = 12'h080; offset <= 12'h0A4; offset += 4) begin
      add(12'(offset), RO, 32'h0, 0);
    end
    for (int k = 0; k < LANES; k++) begin
      for (int f = 0; f < 3; f++) add(12'(12'h100 + 16 * k + 4 * f), RW, 32'h0, 32'hFFFFFF);
      for (int f = 0; f < 3; f++) add(12'(12'h200 + 16 * k + 4 * f), RO, 32'h0, 0);
    end
  endfunction

  // Largest legal MU and TRIM_AMP words, Interface Specification, section 6.1
  localparam logic [11:0] OFFSET_MU = 12'h014;
  localparam logic [11:0] OFFSET_TRIM_AMP = 12'h028;
  localparam logic [31:0] MU_LIMIT = 32'h0001_FFFF;
  localparam logic [31:0] TRIM_AMP_LIMIT = 32'h0001_45A2;
  localparam logic [31:0] ABOVE_FIELD = 32'hFFFC_0000;

  function automatic bit is_limited(logic [11:0] offset);
    return offset == OFFSET_MU || offset == OFFSET_TRIM_AMP;
  endfunction

  // A random legal word, nothing set above the field
  function automatic logic [31:0] legal_word(logic [11:0] offset);
    logic [31:0] limit = (offset == OFFSET_MU) ? MU_LIMIT : TRIM_AMP_LIMIT;
    return $urandom % (limit + 1);
  endfunction

  function automatic bit is_mapped(logic [11:0] offset);
    foreach (map[i]) if (map[i].offset == {offset[11:2], 2'b00}) return 1;
    if (offset >= 12'h300 && offset < 12'h600) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver with checks in the access phase
  // ---------------------------------------------------------------------------
  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;
  logic [31:0] last_read;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  task automatic expect_eq(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20)
        $display("TEST FAILED at %0t: %s got %h expected %h", $time, what, got, want);
    end
  endtask

  // One transfer: setup phase, then the access phase whose outputs are checked
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, input logic want_error, input logic check_data,
                          input logic [31:0] want_data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_eq($sformatf("pready %h", addr), 32'(pready), 1);
    expect_eq($sformatf("pslverr %s %h", write ? "write" : "read", addr), 32'(pslverr),
              32'(want_error));
    last_read = prdata;
    if (!write && check_data) expect_eq($sformatf("read %h", addr), prdata, want_data);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write32(input logic [11:0] addr, input logic [31:0] data,
                         input logic want_error = 0, input logic [3:0] strobe = 4'hF);
    transfer(1'b1, addr, data, strobe, want_error, 1'b0, 32'h0);
  endtask

  task automatic read32(input logic [11:0] addr, input logic [31:0] want,
                        input logic want_error = 0);
    transfer(1'b0, addr, 32'h0, 4'h0, want_error, 1'b1, want);
  endtask

  task automatic reset(input integer cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      #1;
      expect_eq("pready in reset", 32'(pready), 0);
      expect_eq("irq in reset", 32'(irq), 0);
      @(negedge clk);
    end
    rst_n = 1'b1;
  endtask

  task automatic idle(input integer cycles);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // A read split at the start of its access phase, so that the caller can
  // change inputs between the phases
  task automatic begin_read(input logic [11:0] addr);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = 32'h0;
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
  endtask

  task automatic end_read(input string what, input logic [31:0] want);
    #1;
    expect_eq({what, " pready"}, 32'(pready), 1);
    expect_eq({what, " pslverr"}, 32'(pslverr), 0);
    expect_eq(what, prdata, want);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [31:0] sext(logic [31:0] value, integer width);
    return 32'($signed(value << (32 - width)) >>> (32 - width));
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    foreach (map[i]) read32(map[i].offset, map[i].reset);
  endtask

  task automatic test_access_types();
    foreach (map[i]) begin
      case (map[i].access)
        RW: begin
          if (map[i].offset == 12'h008) continue;
          if (is_limited(map[i].offset)) begin
            write32(map[i].offset, 32'hFFFFFFFF, 1'b1);
            read32(map[i].offset, map[i].reset);
          end else begin
            write32(map[i].offset, 32'hFFFFFFFF);
            if (map[i].offset >= 12'h100 && map[i].offset < 12'h200)
              read32(map[i].offset, 32'hFFFFFFFF);
            else read32(map[i].offset, map[i].mask);
          end
          write32(map[i].offset, 32'h0);
          read32(map[i].offset, 32'h0);
          write32(map[i].offset, map[i].reset);
          read32(map[i].offset, map[i].reset);
        end
        RO: begin
          write32(map[i].offset, 32'hFFFFFFFF, 1'b1);
          read32(map[i].offset, map[i].reset);
        end
        default: ;
      endcase
    end
    // Regions read-only as a whole
    for (int offset = 12'h300; offset < 12'h600; offset += 12'h44)
      write32(12'(offset), 32'h1, 1'b1);
  endtask

  // A write changes its own register only
  task automatic test_isolation();
    logic [31:0] value[int];
    foreach (map[i]) begin
      if (map[i].access != RW) continue;
      if (map[i].offset == 12'h008) value[i] = 32'd41;
      else if (is_limited(map[i].offset)) value[i] = legal_word(map[i].offset);
      else value[i] = $urandom;
      write32(map[i].offset, value[i]);
    end
    foreach (map[i]) begin
      if (map[i].access != RW) continue;
      if (map[i].offset >= 12'h100 && map[i].offset < 12'h200)
        read32(map[i].offset, sext(value[i], 24));
      else read32(map[i].offset, value[i] & map[i].mask);
    end
    foreach (map[i]) begin
      if (map[i].access == RW) write32(map[i].offset, map[i].reset);
    end
  endtask

  task automatic test_unmapped();
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (!is_mapped(12'(offset))) begin
        read32(12'(offset), 32'h0, 1'b1);
        write32(12'(offset), 32'hFFFFFFFF, 1'b1);
      end
    end
    // Byte offsets are ignored
    read32(12'h001, 32'h4D4B5401);
    read32(12'h006, 32'h00000168);
  endtask

  task automatic test_strobes();
    write32(12'h010, 32'h11223344);
    write32(12'h010, 32'hAABBCCDD, 0, 4'b0101);
    read32(12'h010, 32'h11BB33DD);
    write32(12'h010, 32'hEEFF0011, 0, 4'b1000);
    read32(12'h010, 32'hEEBB33DD);
    write32(12'h010, 32'h55555555, 0, 4'b0000);
    read32(12'h010, 32'hEEBB33DD);
    expect_eq("cfg_lane_delay", cfg_lane_delay, 32'hEEBB33DD);
    write32(12'h010, 32'h0);
    // Staging field: byte 2 holds the sign
    write32(12'h104, 32'h00800000, 0, 4'b0100);
    read32(12'h104, 32'hFF800000);
    expect_eq("cfg_stage_beta[0]", 32'(cfg_stage_beta[23:0]), 32'h800000);
    write32(12'h104, 32'h0);
  endtask

  task automatic test_msigma();
    logic [31:0] bad [$] = '{0, 1, 2, 5, 6, 8, 10, 62, 64, 65, 32'h107, 32'h80000009};
    logic [31:0] good[$] = '{7, 9, 33, 63, 7};
    foreach (bad[i]) begin
      write32(12'h008, bad[i], 1'b1);
      read32(12'h008, 32'h7);
    end
    foreach (good[i]) begin
      write32(12'h008, good[i]);
      read32(12'h008, good[i]);
      expect_eq("cfg_msigma", 32'(cfg_msigma), good[i]);
    end
    // Strobes merge before the check
    write32(12'h008, 32'h00000000, 0, 4'b0000);
    write32(12'h008, 32'h00000000, 0, 4'b1110);
    write32(12'h008, 32'h00000100, 1, 4'b0010);
    read32(12'h008, 32'h7);
  endtask

  // MU and TRIM_AMP: a merged word beyond the limit is refused and changes nothing
  task automatic test_write_limits();
    // MU at the limit and one LSB beyond
    write32(OFFSET_MU, MU_LIMIT);
    read32(OFFSET_MU, MU_LIMIT);
    expect_eq("cfg_mu at the limit", 32'(cfg_mu), MU_LIMIT);
    write32(OFFSET_MU, 32'h0001_0000);
    write32(OFFSET_MU, MU_LIMIT + 1, 1'b1);
    read32(OFFSET_MU, 32'h0001_0000);
    expect_eq("cfg_mu after a refused write", 32'(cfg_mu), 32'h0001_0000);
    write32(OFFSET_MU, 32'h0003_FFFF, 1'b1);
    write32(OFFSET_MU, 32'hFFFF_FFFF, 1'b1);
    read32(OFFSET_MU, 32'h0001_0000);

    // A bit above the MU field makes the word illegal, so 4.0 is not taken as 0
    write32(OFFSET_MU, 32'h0000_1234);
    write32(OFFSET_MU, ABOVE_FIELD | MU_LIMIT, 1'b1);
    write32(OFFSET_MU, 32'h0004_0000, 1'b1);
    write32(OFFSET_MU, 32'h8000_0000, 1'b1);
    read32(OFFSET_MU, 32'h0000_1234);
    write32(OFFSET_MU, 32'hFF00_0000, 1'b1, 4'b1000);
    read32(OFFSET_MU, 32'h0000_1234);
    write32(OFFSET_MU, 32'hFF00_0000, 0, 4'b0111);
    read32(OFFSET_MU, 32'h0000_0000);
    write32(OFFSET_MU, 32'h0000_1234);

    // MU strobes merge before the check: the field's top byte crosses the
    // limit, and a set bit 17 in a byte without strobe is ignored
    write32(OFFSET_MU, 32'h0002_0000, 1'b1, 4'b0100);
    read32(OFFSET_MU, 32'h0000_1234);
    write32(OFFSET_MU, 32'h0001_0000, 0, 4'b0100);
    read32(OFFSET_MU, 32'h0001_1234);
    write32(OFFSET_MU, 32'h0003_0000, 1'b1, 4'b0100);
    read32(OFFSET_MU, 32'h0001_1234);
    write32(OFFSET_MU, 32'h0002_56AB, 0, 4'b0011);
    read32(OFFSET_MU, 32'h0001_56AB);
    write32(OFFSET_MU, 32'h0000_0000, 0, 4'b0000);
    read32(OFFSET_MU, 32'h0001_56AB);

    // TRIM_AMP at the limit and one LSB beyond
    write32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);
    read32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);
    expect_eq("cfg_trim_amp at the limit", 32'(cfg_trim_amp), TRIM_AMP_LIMIT);
    write32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT + 1, 1'b1);
    read32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);
    expect_eq("cfg_trim_amp after a refused write", 32'(cfg_trim_amp), TRIM_AMP_LIMIT);
    write32(OFFSET_TRIM_AMP, 32'h0002_0000, 1'b1);
    write32(OFFSET_TRIM_AMP, 32'h0003_FFFF, 1'b1);
    write32(OFFSET_TRIM_AMP, 32'hFFFF_FFFF, 1'b1);
    read32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);

    // A bit above the TRIM_AMP field makes the word illegal
    write32(OFFSET_TRIM_AMP, 32'h0000_8000);
    write32(OFFSET_TRIM_AMP, ABOVE_FIELD | (TRIM_AMP_LIMIT + 1), 1'b1);
    write32(OFFSET_TRIM_AMP, ABOVE_FIELD | 32'h0000_0001, 1'b1);
    write32(OFFSET_TRIM_AMP, 32'h0100_0000, 1'b1, 4'b1000);
    read32(OFFSET_TRIM_AMP, 32'h0000_8000);
    write32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);
    read32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);

    // TRIM_AMP strobes merge before the check, in each byte of the field
    write32(OFFSET_TRIM_AMP, 32'h0000_45A3);
    write32(OFFSET_TRIM_AMP, 32'h0001_0000, 1'b1, 4'b0100);
    read32(OFFSET_TRIM_AMP, 32'h0000_45A3);
    write32(OFFSET_TRIM_AMP, 32'h0000_00A2, 0, 4'b0001);
    write32(OFFSET_TRIM_AMP, 32'h0001_0000, 0, 4'b0100);
    read32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);
    write32(OFFSET_TRIM_AMP, 32'h0000_00A3, 1'b1, 4'b0001);
    write32(OFFSET_TRIM_AMP, 32'h0000_4600, 1'b1, 4'b0010);
    read32(OFFSET_TRIM_AMP, TRIM_AMP_LIMIT);
    write32(OFFSET_TRIM_AMP, 32'h0000_4400, 0, 4'b0010);
    write32(OFFSET_TRIM_AMP, 32'h0000_00FF, 0, 4'b0001);
    read32(OFFSET_TRIM_AMP, 32'h0001_44FF);

    // A refused write leaves the other registers alone
    write32(12'h010, 32'h1357_9BDF);
    write32(OFFSET_MU, 32'h0002_0000, 1'b1);
    write32(OFFSET_TRIM_AMP, 32'h0002_0000, 1'b1);
    read32(12'h010, 32'h1357_9BDF);
    read32(OFFSET_MU, 32'h0001_56AB);
    read32(OFFSET_TRIM_AMP, 32'h0001_44FF);
    write32(12'h010, 32'h0);

    write32(OFFSET_MU, 32'h0001_0000);
    write32(OFFSET_TRIM_AMP, 32'h0000_8000);
  endtask

  // A written value holds from the cycle after the access phase
  task automatic test_write_timing();
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h004;
    pwdata = 32'h0000_0026;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_eq("cfg_mode in access phase", 32'(cfg_mode), 32'h0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("cfg_mode after access", 32'(cfg_mode), 32'h2);
    expect_eq("cfg_model after access", 32'(cfg_model), 32'h1);
    expect_eq("cfg_iter after access", 32'(cfg_iter), 32'h2);
    expect_eq("cfg_cm_remove after access", 32'(cfg_cm_remove), 32'h0);
    write32(12'h004, 32'h168);
  endtask

  task automatic test_commands();
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = 12'h030;
      pwdata = 32'(1 << bit_index);
      pstrb  = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      #1;
      expect_eq("cmd idle in access", 32'({cmd_commit, cmd_discard, cmd_ovr_clear}), 0);
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      expect_eq($sformatf("cmd_commit pulse %0d", bit_index), 32'(cmd_commit), 32'(bit_index == 0));
      expect_eq($sformatf("cmd_discard pulse %0d", bit_index), 32'(cmd_discard),
                32'(bit_index == 1));
      expect_eq($sformatf("cmd_ovr_clear pulse %0d", bit_index), 32'(cmd_ovr_clear),
                32'(bit_index == 3));
      @(negedge clk);
      expect_eq("cmd pulse ends", 32'({cmd_commit, cmd_discard, cmd_ovr_clear}), 0);
    end
    // No pulse without the byte strobe
    write32(12'h030, 32'hF, 0, 4'b1110);
    expect_eq("cmd without strobe", 32'({cmd_commit, cmd_discard, cmd_ovr_clear}), 0);
    read32(12'h030, 32'h0);
  endtask

  task automatic test_irq();
    // Each event source sets its own bit
    write32(12'h044, 32'h1FF);
    @(negedge clk);
    overflow_inc = 7'd3;
    @(negedge clk);
    overflow_inc = 0;
    inc_rej_invalid = 2'd1;
    @(negedge clk);
    inc_rej_invalid = 0;
    inc_clamp = 2'd2;
    @(negedge clk);
    inc_clamp  = 0;
    inc_commit = 1;
    @(negedge clk);
    inc_commit = 0;
    inc_oob = 1;
    @(negedge clk);
    inc_oob = 0;
    inc_freeze = 1;
    @(negedge clk);
    inc_freeze = 0;
    inc_busy_skip = 2'd1;
    @(negedge clk);
    inc_busy_skip = 0;
    inc_acquire   = 1;
    @(negedge clk);
    inc_acquire = 0;
    ref_error   = 1;
    @(negedge clk);
    ref_error = 0;
    #1;
    expect_eq("irq all", 32'(irq), 1);
    read32(12'h040, 32'h1FF);
    write32(12'h044, 32'h0);
    #1;
    expect_eq("irq masked", 32'(irq), 0);
    write32(12'h044, 32'h08);
    write32(12'h040, 32'h1F7);
    read32(12'h040, 32'h08);
    #1;
    expect_eq("irq commit", 32'(irq), 1);

    // Set and clear in one cycle: the bit stays set
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h040;
    pwdata = 32'h08;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    inc_commit = 1;
    @(negedge clk);
    inc_commit = 0;
    psel = 1'b0;
    penable = 1'b0;
    read32(12'h040, 32'h08);
    write32(12'h040, 32'h08, 0, 4'b0000);
    read32(12'h040, 32'h08);
    write32(12'h040, 32'h08);
    read32(12'h040, 32'h00);
    #1;
    expect_eq("irq clear", 32'(irq), 0);
    write32(12'h044, 32'h0);
  endtask

  task automatic test_counters();
    // Increments in the setup-phase and access-phase cycles are not seen
    write32(12'h030, 32'h4);
    idle(1);
    read32(12'h0A4, 32'h0);
    inc_commit   = 1;
    inc_update   = 2'd3;
    overflow_inc = 7'd64;
    read32(12'h0A4, 32'h0);
    inc_commit   = 0;
    inc_update   = 0;
    overflow_inc = 0;
    read32(12'h0A4, 32'h2);
    read32(12'h0A0, 32'h6);
    read32(12'h098, 32'd128);

    // Clear while incrementing keeps the increment of that cycle
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h030;
    pwdata = 32'h4;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    inc_rej_ovr = 2'd2;
    overflow_inc = 7'd5;
    @(negedge clk);
    inc_rej_ovr  = 0;
    overflow_inc = 0;
    read32(12'h080, 32'h2);
    read32(12'h098, 32'h5);
    read32(12'h0A4, 32'h0);
    read32(12'h0A0, 32'h0);

    // Saturation at the maximum
    dut.count_reg[6] = 32'hFFFFFF00;
    overflow_inc = 7'd127;
    repeat (2) @(negedge clk);
    overflow_inc = 0;
    read32(12'h098, 32'hFFFFFFFE);
    overflow_inc = 7'd1;
    @(negedge clk);
    overflow_inc = 7'd100;
    repeat (2) @(negedge clk);
    overflow_inc = 0;
    read32(12'h098, 32'hFFFFFFFF);
    inc_freeze = 1;
    dut.count_reg[5] = 32'hFFFFFFFE;
    repeat (3) @(negedge clk);
    inc_freeze = 0;
    read32(12'h094, 32'hFFFFFFFF);
    write32(12'h030, 32'h4);
    idle(1);
    read32(12'h098, 32'h0);
    // Every counter counts its own input
    inc_rej_ovr = 1;
    inc_rej_invalid = 2;
    inc_rej_outlier = 3;
    inc_busy_skip = 1;
    inc_clamp = 2;
    inc_freeze = 1;
    overflow_inc = 9;
    inc_oob = 1;
    inc_update = 3;
    inc_commit = 1;
    @(negedge clk);
    {inc_rej_ovr, inc_rej_invalid, inc_rej_outlier, inc_busy_skip, inc_clamp, inc_update} = '0;
    {inc_freeze, inc_oob, inc_commit} = '0;
    overflow_inc = 0;
    read32(12'h080, 1);
    read32(12'h084, 2);
    read32(12'h088, 3);
    read32(12'h08C, 1);
    read32(12'h090, 2);
    read32(12'h094, 1);
    read32(12'h098, 9);
    read32(12'h09C, 1);
    read32(12'h0A0, 3);
    read32(12'h0A4, 1);
    write32(12'h030, 32'h4);
    write32(12'h040, 32'h1FF);
  endtask

  task automatic test_status_and_readback();
    bank_active = 1;
    commit_pending = 1;
    guard_acquire = 1;
    bank_model = 1;
    fifo_level = 7'd64;
    ovr_sticky = 16'hA5C3;
    read32(12'h034, 32'h2B);
    read32(12'h038, 32'd64);
    read32(12'h048, 32'hA5C3);
    {bank_active, commit_pending, guard_acquire, bank_model} = '0;
    est_busy = 1;
    lead_draining = 1;
    read32(12'h034, 32'h14);
    {est_busy, lead_draining} = '0;
    guard_last_good = 1;
    guard_mu_shift = 3'd5;
    guard_oob = 1;
    read32(12'h034, 32'h6C0);
    {guard_last_good, guard_oob} = '0;
    guard_mu_shift = 3'd2;
    read32(12'h034, 32'h100);
    guard_mu_shift = '0;
    guard_acquire = 1;
    guard_residual = 24'($urandom);
    guard_floor = 24'($urandom);
    guard_oob_power = $urandom;
    read32(12'h074, 32'(guard_residual));
    read32(12'h078, 32'(guard_floor));
    read32(12'h07C, guard_oob_power);
    write32(12'h07C, 32'h1, 1'b1);
    guard_residual = 24'h800000;
    guard_floor = '0;
    guard_oob_power = '0;
    fifo_level = 0;
    ovr_sticky = 0;

    for (int i = 0; i < VEC_W / 32; i++) begin
      est_alpha[i*32+:32] = $urandom;
      est_beta[i*32+:32] = $urandom;
      est_phi[i*32+:32] = $urandom;
      bank_a_alpha[i*32+:32] = $urandom;
      bank_a_beta[i*32+:32] = $urandom;
      bank_a_phi[i*32+:32] = $urandom;
      bank_b_alpha[i*32+:32] = $urandom;
      bank_b_beta[i*32+:32] = $urandom;
      bank_b_phi[i*32+:32] = $urandom;
    end
    for (int i = 0; i < LANES; i++) begin
      bank_a_g[i*20+:20] = 20'($urandom);
      bank_b_g[i*20+:20] = 20'($urandom);
      bank_a_hinv[i*20+:20] = 20'($urandom);
      bank_b_hinv[i*20+:20] = 20'($urandom);
      bank_a_hp1[i*20+:20] = 20'($urandom);
      bank_b_hp1[i*20+:20] = 20'($urandom);
      bank_a_o[i*30+:30] = 30'($urandom);
      bank_b_o[i*30+:30] = 30'($urandom);
      bank_a_hp2[i*17+:17] = 17'($urandom);
      bank_b_hp2[i*17+:17] = 17'($urandom);
      bank_a_hp3[i*14+:14] = 14'($urandom);
      bank_b_hp3[i*14+:14] = 14'($urandom);
    end
    for (int active = 0; active < 2; active++) begin
      bank_active = active[0];
      for (int k = 0; k < LANES; k++) begin
        read32(12'(12'h200 + 16 * k), sext(32'(est_alpha[k*24+:24]), 24));
        read32(12'(12'h204 + 16 * k), sext(32'(est_beta[k*24+:24]), 24));
        read32(12'(12'h208 + 16 * k), sext(32'(est_phi[k*24+:24]), 24));
        read32(12'(12'h300 + 16 * k), sext(32'(bank_a_alpha[k*24+:24]), 24));
        read32(12'(12'h304 + 16 * k), sext(32'(bank_a_beta[k*24+:24]), 24));
        read32(12'(12'h308 + 16 * k), sext(32'(bank_a_phi[k*24+:24]), 24));
        read32(12'(12'h30C + 16 * k), sext(32'(bank_a_g[k*20+:20]), 20));
        read32(12'(12'h400 + 16 * k), sext(32'(bank_b_alpha[k*24+:24]), 24));
        read32(12'(12'h404 + 16 * k), sext(32'(bank_b_beta[k*24+:24]), 24));
        read32(12'(12'h408 + 16 * k), sext(32'(bank_b_phi[k*24+:24]), 24));
        read32(12'(12'h40C + 16 * k), sext(32'(bank_b_g[k*20+:20]), 20));
        if (active == 0) begin
          read32(12'(12'h500 + 16 * k), sext(32'(bank_a_o[k*30+:30]), 30));
          read32(12'(12'h504 + 16 * k), sext(32'(bank_a_hinv[k*20+:20]), 20));
          read32(12'(12'h508 + 16 * k), sext(32'(bank_a_hp1[k*20+:20]), 20));
          read32(12'(12'h50C + 16 * k), sext({15'(bank_a_hp3[k*14+:14]), bank_a_hp2[k*17+:17]}, 31
                 ));
        end else begin
          read32(12'(12'h500 + 16 * k), sext(32'(bank_b_o[k*30+:30]), 30));
          read32(12'(12'h504 + 16 * k), sext(32'(bank_b_hinv[k*20+:20]), 20));
          read32(12'(12'h508 + 16 * k), sext(32'(bank_b_hp1[k*20+:20]), 20));
          read32(12'(12'h50C + 16 * k), sext({15'(bank_b_hp3[k*14+:14]), bank_b_hp2[k*17+:17]}, 31
                 ));
        end
      end
    end
    bank_active = 0;
    {est_alpha, est_beta, est_phi} = '0;
  endtask

  // Access phase in the first cycle after reset
  task automatic test_first_cycle();
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h00C;
    pwdata = 32'h15;
    pstrb  = 4'hF;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    expect_eq("first-cycle pready", 32'(pready), 1);
    expect_eq("first-cycle pslverr", 32'(pslverr), 0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read32(12'h00C, 32'h15);
    // A read held in a reset of two cycles returns reset values
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h00C;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    expect_eq("first-cycle read", prdata, 32'h0);
    expect_eq("first-cycle read lead", 32'(cfg_lead), 32'h0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // A read held in a reset of one cycle returns the values from before it
    write32(12'h00C, 32'h2A);
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h00C;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    expect_eq("one-cycle reset read pready", 32'(pready), 1);
    expect_eq("one-cycle reset read", prdata, 32'h2A);
    expect_eq("one-cycle reset lead", 32'(cfg_lead), 32'h0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read32(12'h00C, 32'h0);
  endtask

  // Every readback value is the one of the setup-phase cycle
  task automatic test_sampling();
    {bank_active, commit_pending, est_busy, guard_acquire, lead_draining} = '0;
    {bank_model, guard_last_good, guard_oob} = '0;
    guard_mu_shift = '0;

    // Counter increment before, in and after the setup-phase cycle
    write32(12'h030, 32'h4);
    idle(1);
    inc_update = 2'd1;
    @(negedge clk);
    inc_update = 2'd0;
    read32(12'h0A0, 32'd1);
    inc_update = 2'd2;
    begin_read(12'h0A0);
    inc_update = 2'd0;
    end_read("update count, increment in the setup phase", 32'd1);
    read32(12'h0A0, 32'd3);
    begin_read(12'h0A0);
    inc_update = 2'd1;
    end_read("update count, increment in the access phase", 32'd3);
    inc_update = 2'd0;
    read32(12'h0A0, 32'd4);

    // Back-to-back reads of a counter that increments every cycle
    inc_update = 2'd1;
    read32(12'h0A0, 32'd4);
    read32(12'h0A0, 32'd6);
    inc_update = 2'd0;
    read32(12'h0A0, 32'd8);

    // Counter read right after CMD.CNT_CLEAR, whose pulse is in its setup phase
    write32(12'h030, 32'h4);
    read32(12'h0A0, 32'd8);
    read32(12'h0A0, 32'd0);

    // Interrupt status bit set in the setup-phase cycle
    write32(12'h040, 32'h1FF);
    inc_oob = 1'b1;
    begin_read(12'h040);
    inc_oob = 1'b0;
    end_read("IRQ_STATUS, out of band in the setup phase", 32'h0);
    read32(12'h040, 32'h10);
    write32(12'h040, 32'h10);
    read32(12'h040, 32'h0);

    // Status inputs changing between the phases
    est_busy = 1'b1;
    begin_read(12'h034);
    est_busy = 1'b0;
    end_read("STATUS, busy in the setup phase only", 32'h4);
    begin_read(12'h034);
    lead_draining = 1'b1;
    end_read("STATUS, draining from the access phase", 32'h0);
    read32(12'h034, 32'h10);
    lead_draining = 1'b0;
    fifo_level = 7'd17;
    begin_read(12'h038);
    fifo_level = 7'd18;
    end_read("FIFO_LEVEL", 32'd17);
    fifo_level = 7'd0;
    guard_residual = 24'h123456;
    begin_read(12'h074);
    guard_residual = 24'h800000;
    end_read("RESIDUAL", 32'h123456);

    // Live state and banks changing between the phases
    est_phi[5*24+:24] = 24'h000123;
    begin_read(12'h258);
    est_phi[5*24+:24] = 24'hFFF000;
    end_read("LIVE[5].phi", 32'h123);
    read32(12'h258, 32'hFFFFF000);
    est_phi = '0;
    bank_a_hinv[2*20+:20] = 20'h0AAAA;
    bank_b_hinv[2*20+:20] = 20'h85555;
    bank_active = 1'b0;
    begin_read(12'h524);
    bank_active = 1'b1;
    end_read("DERIVED[2].hinv across a bank flip", 32'h0AAAA);
    read32(12'h524, 32'hFFF85555);
    bank_active = 1'b0;
    bank_a_hinv = '0;
    bank_b_hinv = '0;

    // Read right after a write to the same register
    write32(12'h01C, 32'h1234_5678);
    read32(12'h01C, 32'h1234_5678);
    write32(12'h118, 32'h00FE_DCBA);
    read32(12'h118, 32'hFFFE_DCBA);
    write32(12'h118, 32'h0);
    write32(12'h044, 32'h100);
    read32(12'h044, 32'h100);
    write32(12'h044, 32'h100, 0, 4'b0001);
    read32(12'h044, 32'h100);
    write32(12'h044, 32'h0);
    read32(12'h044, 32'h0);
    write32(12'h01C, 32'h0980_0000);
  endtask

  // Reference configuration error: STATUS.REF_ERROR and its interrupt
  task automatic test_ref_error();
    {bank_active, commit_pending, est_busy, guard_acquire, lead_draining} = '0;
    write32(12'h040, 32'h1FF);
    write32(12'h044, 32'h0);

    // Level in STATUS, interrupt on the rise
    ref_error = 1'b1;
    @(negedge clk);
    read32(12'h034, 32'h800);
    read32(12'h040, 32'h100);
    #1;
    expect_eq("irq, reference error masked", 32'(irq), 0);
    write32(12'h044, 32'h100);
    #1;
    expect_eq("irq, reference error", 32'(irq), 1);

    // Cleared while the error stays: no new set
    write32(12'h040, 32'h100);
    #1;
    expect_eq("irq after the clear", 32'(irq), 0);
    repeat (3) @(negedge clk);
    read32(12'h040, 32'h0);
    read32(12'h034, 32'h800);

    // Fall and a second rise; the clear needs byte 1
    ref_error = 1'b0;
    @(negedge clk);
    read32(12'h034, 32'h0);
    read32(12'h040, 32'h0);
    ref_error = 1'b1;
    @(negedge clk);
    write32(12'h040, 32'h100, 0, 4'b0001);
    read32(12'h040, 32'h100);
    write32(12'h040, 32'h100, 0, 4'b0010);
    read32(12'h040, 32'h0);

    // Rise in the access phase of its own clear: the bit stays set
    ref_error = 1'b0;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h040;
    pwdata = 32'h100;
    pstrb  = 4'hF;
    @(negedge clk);
    penable   = 1'b1;
    ref_error = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    read32(12'h040, 32'h100);
    write32(12'h040, 32'h100);

    // Rise in the setup-phase cycle of a read
    ref_error = 1'b0;
    @(negedge clk);
    read32(12'h040, 32'h0);
    ref_error = 1'b1;
    begin_read(12'h034);
    end_read("STATUS, rise in the setup phase", 32'h800);
    write32(12'h040, 32'h100);
    ref_error = 1'b0;
    @(negedge clk);
    ref_error = 1'b1;
    begin_read(12'h040);
    end_read("IRQ_STATUS, rise in the setup phase", 32'h0);
    read32(12'h040, 32'h100);

    // An error present in the first cycle after reset sets the bit
    reset(2);
    read32(12'h040, 32'h0);
    read32(12'h040, 32'h100);
    read32(12'h034, 32'h800);
    ref_error = 1'b0;
    write32(12'h040, 32'h100);
    read32(12'h040, 32'h0);
    guard_acquire = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    build_map();
    reset(4);
    test_reset_values();
    test_access_types();
    test_isolation();
    test_unmapped();
    test_strobes();
    test_msigma();
    test_write_limits();
    test_write_timing();
    test_commands();
    test_irq();
    test_counters();
    test_status_and_readback();
    test_sampling();
    test_ref_error();
    test_first_cycle();
    reset(2);
    test_reset_values();

    if (checks < 1000) $display("TEST FAILED: only %0d checks ran", checks);
    else if (errors == 0) begin
      $display("checks %0d", checks);
      $display("TEST PASSED");
    end else $display("TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
