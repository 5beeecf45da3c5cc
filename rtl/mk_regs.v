// =============================================================================
// mk_regs.v : APB4 register file, counters and interrupt
// =============================================================================

module mk_regs (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_pready,
    s_apb_prdata,
    s_apb_pslverr,
    irq,
    cfg_mode,
    cfg_model,
    cfg_form,
    cfg_iter,
    cfg_est_lms,
    cfg_cm_remove,
    cfg_msigma,
    cfg_lead,
    cfg_lane_delay,
    cfg_mu,
    cfg_zeta,
    cfg_ref_freq,
    cfg_ref_amp,
    cfg_trim_phase,
    cfg_trim_amp,
    cfg_commit_interval,
    cfg_guard_ctrl,
    cfg_outlier_mult,
    cfg_outlier_floor,
    cfg_outlier_ceil,
    cfg_acq_exit,
    cfg_oob_thresh,
    cfg_wdog_mult,
    cfg_wdog_window,
    cfg_reject_restart,
    cfg_stage_alpha,
    cfg_stage_beta,
    cfg_stage_phi,
    cmd_commit,
    cmd_discard,
    cmd_ovr_clear,
    bank_active,
    bank_model,
    commit_pending,
    est_busy,
    guard_acquire,
    guard_last_good,
    guard_mu_shift,
    guard_oob,
    guard_residual,
    guard_floor,
    guard_oob_power,
    lead_draining,
    fifo_level,
    ovr_sticky,
    ref_error,
    inc_rej_ovr,
    inc_rej_invalid,
    inc_rej_outlier,
    inc_busy_skip,
    inc_clamp,
    inc_update,
    inc_freeze,
    inc_oob,
    inc_acquire,
    inc_commit,
    overflow_inc,
    est_alpha,
    est_beta,
    est_phi,
    bank_a_alpha,
    bank_a_beta,
    bank_a_phi,
    bank_a_g,
    bank_a_o,
    bank_a_hinv,
    bank_a_hp1,
    bank_a_hp2,
    bank_a_hp3,
    bank_b_alpha,
    bank_b_beta,
    bank_b_phi,
    bank_b_g,
    bank_b_o,
    bank_b_hinv,
    bank_b_hp1,
    bank_b_hp2,
    bank_b_hp3
);

  // verilator lint_off UNUSEDPARAM
  `include "mk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------------------
  // Local widths
  // ---------------------------------------------------------------------------
  localparam integer DATA_W = 32;
  localparam integer WORD_W = ADDR_W - 2;
  localparam integer CTRL_W = 9;
  localparam integer FIELD6_W = 6;
  localparam integer MU_W = 18;
  localparam integer ZETA_W = 24;
  localparam integer AMP_W = 12;
  localparam integer TRIM_AMP_W = 18;
  localparam integer INTERVAL_W = 20;
  localparam integer GUARD_CTRL_W = 4;
  localparam integer CNT_W = 32;
  localparam integer CNT_NUM = 10;
  localparam integer INC_W = FIFO_LEVEL_W;
  localparam integer STATUS_W = 12;
  localparam integer SHIFT_W = 3;
  localparam integer LEVEL_W = 24;

  // Counter slots, in register order
  localparam integer CNT_REJ_OVR = 0;
  localparam integer CNT_REJ_INVALID = 1;
  localparam integer CNT_REJ_OUTLIER = 2;
  localparam integer CNT_BUSY_SKIP = 3;
  localparam integer CNT_CLAMP = 4;
  localparam integer CNT_FREEZE = 5;
  localparam integer CNT_OVERFLOW = 6;
  localparam integer CNT_OOB = 7;
  localparam integer CNT_UPDATE = 8;
  localparam integer CNT_COMMIT = 9;

  // Region bases as word indices
  localparam [WORD_W-1:0] WORD_CNT_BASE = REG_CNT_REJ_OVR[ADDR_W-1:2];
  localparam [WORD_W-1:0] WORD_CNT_LAST = REG_CNT_COMMIT[ADDR_W-1:2];
  localparam [3:0] REGION_STAGE = 4'h1;
  localparam [3:0] REGION_LIVE = 4'h2;
  localparam [3:0] REGION_BANK_A = 4'h3;
  localparam [3:0] REGION_BANK_B = 4'h4;
  localparam [3:0] REGION_DERIVED = 4'h5;
  localparam [1:0] FIELD_ALPHA = 2'd0;
  localparam [1:0] FIELD_BETA = 2'd1;
  localparam [1:0] FIELD_PHI = 2'd2;
  localparam [1:0] FIELD_LAST = 2'd3;

  localparam [DATA_W-1:0] MU_RESET = 32'h0001_0000;
  localparam [DATA_W-1:0] ZETA_RESET = 32'h0000_0432;
  localparam [DATA_W-1:0] TRIM_AMP_RESET = 32'h0000_8000;
  localparam [DATA_W-1:0] INTERVAL_RESET = 32'h0000_0400;
  localparam [DATA_W-1:0] GUARD_CTRL_RESET = 32'h0000_0002;
  localparam [DATA_W-1:0] LATENCY_VALUE = LAT_TOTAL;

  // Write limits
  localparam [DATA_W-1:0] MSIGMA_MIN = 32'd7;
  localparam [DATA_W-1:0] MSIGMA_MAX = 32'd63;
  localparam [DATA_W-1:0] MU_MAX = 32'h0001_FFFF;
  // Every reference term u_l stays in range up to here, four LSBs short of
  // the first saturating amplitude.
  localparam [DATA_W-1:0] TRIM_AMP_MAX = 32'h0001_45A2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [ADDR_W-1:0] s_apb_paddr;
  input wire [DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire s_apb_pready;
  output wire [DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pslverr;
  output wire irq;

  output wire [1:0] cfg_mode;
  output wire cfg_model;
  output wire cfg_form;
  output wire [TAG_ITER_W-1:0] cfg_iter;
  output wire cfg_est_lms;
  output wire cfg_cm_remove;
  output wire [FIELD6_W-1:0] cfg_msigma;
  output wire [FIELD6_W-1:0] cfg_lead;
  output wire [DATA_W-1:0] cfg_lane_delay;
  output wire [MU_W-1:0] cfg_mu;
  output wire [ZETA_W-1:0] cfg_zeta;
  output wire [PHASE_W-1:0] cfg_ref_freq;
  output wire [AMP_W-1:0] cfg_ref_amp;
  output wire [PHASE_W-1:0] cfg_trim_phase;
  output wire [TRIM_AMP_W-1:0] cfg_trim_amp;
  output wire [INTERVAL_W-1:0] cfg_commit_interval;
  output wire [DATA_W-1:0] cfg_guard_ctrl;
  output wire [DATA_W-1:0] cfg_outlier_mult;
  output wire [DATA_W-1:0] cfg_outlier_floor;
  output wire [DATA_W-1:0] cfg_outlier_ceil;
  output wire [DATA_W-1:0] cfg_acq_exit;
  output wire [DATA_W-1:0] cfg_oob_thresh;
  output wire [DATA_W-1:0] cfg_wdog_mult;
  output wire [DATA_W-1:0] cfg_wdog_window;
  output wire [DATA_W-1:0] cfg_reject_restart;
  output wire [LANES*PAR_W-1:0] cfg_stage_alpha;
  output wire [LANES*PAR_W-1:0] cfg_stage_beta;
  output wire [LANES*PAR_W-1:0] cfg_stage_phi;
  output wire cmd_commit;
  output wire cmd_discard;
  output wire cmd_ovr_clear;

  input wire bank_active;
  input wire bank_model;
  input wire commit_pending;
  input wire est_busy;
  input wire guard_acquire;
  input wire guard_last_good;
  input wire [SHIFT_W-1:0] guard_mu_shift;
  input wire guard_oob;
  input wire [LEVEL_W-1:0] guard_residual;
  input wire [LEVEL_W-1:0] guard_floor;
  input wire [DATA_W-1:0] guard_oob_power;
  input wire lead_draining;
  input wire [FIFO_LEVEL_W-1:0] fifo_level;
  input wire [LANES-1:0] ovr_sticky;
  input wire ref_error;

  input wire [1:0] inc_rej_ovr;
  input wire [1:0] inc_rej_invalid;
  input wire [1:0] inc_rej_outlier;
  input wire [1:0] inc_busy_skip;
  input wire [1:0] inc_clamp;
  input wire [1:0] inc_update;
  input wire inc_freeze;
  input wire inc_oob;
  input wire inc_acquire;
  input wire inc_commit;
  input wire [FIFO_LEVEL_W-1:0] overflow_inc;

  input wire [LANES*PAR_W-1:0] est_alpha;
  input wire [LANES*PAR_W-1:0] est_beta;
  input wire [LANES*PAR_W-1:0] est_phi;
  input wire [LANES*PAR_W-1:0] bank_a_alpha;
  input wire [LANES*PAR_W-1:0] bank_a_beta;
  input wire [LANES*PAR_W-1:0] bank_a_phi;
  input wire [LANES*G_W-1:0] bank_a_g;
  input wire [LANES*O_W-1:0] bank_a_o;
  input wire [LANES*HINV_W-1:0] bank_a_hinv;
  input wire [LANES*HP1_W-1:0] bank_a_hp1;
  input wire [LANES*HP2_W-1:0] bank_a_hp2;
  input wire [LANES*HP3_W-1:0] bank_a_hp3;
  input wire [LANES*PAR_W-1:0] bank_b_alpha;
  input wire [LANES*PAR_W-1:0] bank_b_beta;
  input wire [LANES*PAR_W-1:0] bank_b_phi;
  input wire [LANES*G_W-1:0] bank_b_g;
  input wire [LANES*O_W-1:0] bank_b_o;
  input wire [LANES*HINV_W-1:0] bank_b_hinv;
  input wire [LANES*HP1_W-1:0] bank_b_hp1;
  input wire [LANES*HP2_W-1:0] bank_b_hp2;
  input wire [LANES*HP3_W-1:0] bank_b_hp3;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  wire              access;
  wire              write_access;
  wire              read_pending;
  wire [WORD_W-1:0] word;
  wire [       3:0] region;
  wire [       3:0] lane;
  wire [       1:0] field;

  assign access       = s_apb_psel && s_apb_penable;
  assign write_access = access && s_apb_pwrite;
  assign read_pending = s_apb_psel && !s_apb_pwrite && !(s_apb_penable && rst_n);
  assign word         = s_apb_paddr[ADDR_W-1:2];
  assign region       = s_apb_paddr[ADDR_W-1:8];
  assign lane         = s_apb_paddr[7:4];
  assign field        = s_apb_paddr[3:2];

  // Protection type and byte offset have no meaning inside the block
  // verilator lint_off UNUSEDSIGNAL
  wire [4:0] unused_apb;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_apb = {s_apb_pprot, s_apb_paddr[1:0]};

  // ---------------------------------------------------------------------------
  // Register storage
  // ---------------------------------------------------------------------------
  reg  [      CTRL_W-1:0] ctrl_reg;
  reg  [    FIELD6_W-1:0] msigma_reg;
  reg  [    FIELD6_W-1:0] lead_reg;
  reg  [      DATA_W-1:0] lane_delay_reg;
  reg  [        MU_W-1:0] mu_reg;
  reg  [      ZETA_W-1:0] zeta_reg;
  reg  [     PHASE_W-1:0] ref_freq_reg;
  reg  [       AMP_W-1:0] ref_amp_reg;
  reg  [     PHASE_W-1:0] trim_phase_reg;
  reg  [  TRIM_AMP_W-1:0] trim_amp_reg;
  reg  [  INTERVAL_W-1:0] interval_reg;
  reg  [       IRQ_W-1:0] irq_status_reg;
  reg  [       IRQ_W-1:0] irq_enable_reg;
  reg  [GUARD_CTRL_W-1:0] guard_ctrl_reg;
  reg  [      DATA_W-1:0] outlier_mult_reg;
  reg  [      DATA_W-1:0] outlier_floor_reg;
  reg  [      DATA_W-1:0] outlier_ceil_reg;
  reg  [      DATA_W-1:0] acq_exit_reg;
  reg  [      DATA_W-1:0] oob_thresh_reg;
  reg  [      DATA_W-1:0] wdog_mult_reg;
  reg  [      DATA_W-1:0] wdog_window_reg;
  reg  [      DATA_W-1:0] reject_restart_reg;
  reg  [ LANES*PAR_W-1:0] stage_alpha_reg;
  reg  [ LANES*PAR_W-1:0] stage_beta_reg;
  reg  [ LANES*PAR_W-1:0] stage_phi_reg;
  reg                     cmd_commit_reg;
  reg                     cmd_discard_reg;
  reg                     cmd_cnt_clear_reg;
  reg                     cmd_ovr_clear_reg;
  reg  [       CNT_W-1:0] count_reg          [0:CNT_NUM-1];

  // ---------------------------------------------------------------------------
  // Lane fields, sign-extended
  // ---------------------------------------------------------------------------
  wire [      DATA_W-1:0] stage_alpha_lane;
  wire [      DATA_W-1:0] stage_beta_lane;
  wire [      DATA_W-1:0] stage_phi_lane;
  wire [      DATA_W-1:0] live_alpha_lane;
  wire [      DATA_W-1:0] live_beta_lane;
  wire [      DATA_W-1:0] live_phi_lane;
  wire [      DATA_W-1:0] bank_a_alpha_lane;
  wire [      DATA_W-1:0] bank_a_beta_lane;
  wire [      DATA_W-1:0] bank_a_phi_lane;
  wire [      DATA_W-1:0] bank_b_alpha_lane;
  wire [      DATA_W-1:0] bank_b_beta_lane;
  wire [      DATA_W-1:0] bank_b_phi_lane;
  wire [      DATA_W-1:0] bank_a_g_lane;
  wire [      DATA_W-1:0] bank_b_g_lane;

  assign stage_alpha_lane = {
    {(DATA_W - PAR_W) {stage_alpha_reg[lane*PAR_W+PAR_W-1]}}, stage_alpha_reg[lane*PAR_W+:PAR_W]
  };
  assign stage_beta_lane = {
    {(DATA_W - PAR_W) {stage_beta_reg[lane*PAR_W+PAR_W-1]}}, stage_beta_reg[lane*PAR_W+:PAR_W]
  };
  assign stage_phi_lane = {
    {(DATA_W - PAR_W) {stage_phi_reg[lane*PAR_W+PAR_W-1]}}, stage_phi_reg[lane*PAR_W+:PAR_W]
  };
  assign live_alpha_lane = {
    {(DATA_W - PAR_W) {est_alpha[lane*PAR_W+PAR_W-1]}}, est_alpha[lane*PAR_W+:PAR_W]
  };
  assign live_beta_lane = {
    {(DATA_W - PAR_W) {est_beta[lane*PAR_W+PAR_W-1]}}, est_beta[lane*PAR_W+:PAR_W]
  };
  assign live_phi_lane = {
    {(DATA_W - PAR_W) {est_phi[lane*PAR_W+PAR_W-1]}}, est_phi[lane*PAR_W+:PAR_W]
  };
  assign bank_a_alpha_lane = {
    {(DATA_W - PAR_W) {bank_a_alpha[lane*PAR_W+PAR_W-1]}}, bank_a_alpha[lane*PAR_W+:PAR_W]
  };
  assign bank_a_beta_lane = {
    {(DATA_W - PAR_W) {bank_a_beta[lane*PAR_W+PAR_W-1]}}, bank_a_beta[lane*PAR_W+:PAR_W]
  };
  assign bank_a_phi_lane = {
    {(DATA_W - PAR_W) {bank_a_phi[lane*PAR_W+PAR_W-1]}}, bank_a_phi[lane*PAR_W+:PAR_W]
  };
  assign bank_b_alpha_lane = {
    {(DATA_W - PAR_W) {bank_b_alpha[lane*PAR_W+PAR_W-1]}}, bank_b_alpha[lane*PAR_W+:PAR_W]
  };
  assign bank_b_beta_lane = {
    {(DATA_W - PAR_W) {bank_b_beta[lane*PAR_W+PAR_W-1]}}, bank_b_beta[lane*PAR_W+:PAR_W]
  };
  assign bank_b_phi_lane = {
    {(DATA_W - PAR_W) {bank_b_phi[lane*PAR_W+PAR_W-1]}}, bank_b_phi[lane*PAR_W+:PAR_W]
  };
  assign bank_a_g_lane = {{(DATA_W - G_W) {bank_a_g[lane*G_W+G_W-1]}}, bank_a_g[lane*G_W+:G_W]};
  assign bank_b_g_lane = {{(DATA_W - G_W) {bank_b_g[lane*G_W+G_W-1]}}, bank_b_g[lane*G_W+:G_W]};

  // ---------------------------------------------------------------------------
  // Derived terms
  // ---------------------------------------------------------------------------
  function [DATA_W-1:0] derived_word;
    input [1:0] select;
    input [O_W-1:0] o;
    input [HINV_W-1:0] hinv;
    input [HP1_W-1:0] hp1;
    input [HP2_W-1:0] hp2;
    input [HP3_W-1:0] hp3;
    begin
      case (select)
        2'd0:    derived_word = {{(DATA_W - O_W) {o[O_W-1]}}, o};
        2'd1:    derived_word = {{(DATA_W - HINV_W) {hinv[HINV_W-1]}}, hinv};
        2'd2:    derived_word = {{(DATA_W - HP1_W) {hp1[HP1_W-1]}}, hp1};
        default: derived_word = {hp3[HP3_W-1], hp3, hp2};
      endcase
    end
  endfunction

  wire [DATA_W-1:0] derived_a_word;
  wire [DATA_W-1:0] derived_b_word;

  assign derived_a_word = derived_word(
      field,
      bank_a_o[lane*O_W+:O_W],
      bank_a_hinv[lane*HINV_W+:HINV_W],
      bank_a_hp1[lane*HP1_W+:HP1_W],
      bank_a_hp2[lane*HP2_W+:HP2_W],
      bank_a_hp3[lane*HP3_W+:HP3_W]
  );
  assign derived_b_word = derived_word(
      field,
      bank_b_o[lane*O_W+:O_W],
      bank_b_hinv[lane*HINV_W+:HINV_W],
      bank_b_hp1[lane*HP1_W+:HP1_W],
      bank_b_hp2[lane*HP2_W+:HP2_W],
      bank_b_hp3[lane*HP3_W+:HP3_W]
  );

  // ---------------------------------------------------------------------------
  // Region 0 registers
  // ---------------------------------------------------------------------------
  reg  [  DATA_W-1:0] register_word;
  reg                 register_hit;
  reg                 register_read_only;

  wire [STATUS_W-1:0] status_bits;

  assign status_bits = {
    ref_error,
    guard_oob,
    guard_mu_shift,
    guard_last_good,
    bank_model,
    lead_draining,
    guard_acquire,
    est_busy,
    commit_pending,
    bank_active
  };

  always @(*) begin
    register_word      = {DATA_W{1'b0}};
    register_hit       = 1'b1;
    register_read_only = 1'b0;

    case (word)
      REG_ID[ADDR_W-1:2]: begin
        register_word      = ID_VALUE;
        register_read_only = 1'b1;
      end
      REG_CTRL[ADDR_W-1:2]:            register_word[CTRL_W-1:0] = ctrl_reg;
      REG_MSIGMA[ADDR_W-1:2]:          register_word[FIELD6_W-1:0] = msigma_reg;
      REG_LEAD[ADDR_W-1:2]:            register_word[FIELD6_W-1:0] = lead_reg;
      REG_LANE_DELAY[ADDR_W-1:2]:      register_word = lane_delay_reg;
      REG_MU[ADDR_W-1:2]:              register_word[MU_W-1:0] = mu_reg;
      REG_ZETA[ADDR_W-1:2]:            register_word[ZETA_W-1:0] = zeta_reg;
      REG_REF_FREQ[ADDR_W-1:2]:        register_word = ref_freq_reg;
      REG_REF_AMP[ADDR_W-1:2]:         register_word[AMP_W-1:0] = ref_amp_reg;
      REG_TRIM_PHASE[ADDR_W-1:2]:      register_word = trim_phase_reg;
      REG_TRIM_AMP[ADDR_W-1:2]:        register_word[TRIM_AMP_W-1:0] = trim_amp_reg;
      REG_COMMIT_INTERVAL[ADDR_W-1:2]: register_word[INTERVAL_W-1:0] = interval_reg;
      REG_CMD[ADDR_W-1:2]:             register_word = {DATA_W{1'b0}};
      REG_STATUS[ADDR_W-1:2]: begin
        register_word[STATUS_W-1:0] = status_bits;
        register_read_only          = 1'b1;
      end
      REG_FIFO_LEVEL[ADDR_W-1:2]: begin
        register_word[FIFO_LEVEL_W-1:0] = fifo_level;
        register_read_only              = 1'b1;
      end
      REG_LATENCY[ADDR_W-1:2]: begin
        register_word      = LATENCY_VALUE;
        register_read_only = 1'b1;
      end
      REG_IRQ_STATUS[ADDR_W-1:2]:      register_word[IRQ_W-1:0] = irq_status_reg;
      REG_IRQ_ENABLE[ADDR_W-1:2]:      register_word[IRQ_W-1:0] = irq_enable_reg;
      REG_OVR_STATUS[ADDR_W-1:2]: begin
        register_word[LANES-1:0] = ovr_sticky;
        register_read_only       = 1'b1;
      end
      REG_GUARD_CTRL[ADDR_W-1:2]:      register_word[GUARD_CTRL_W-1:0] = guard_ctrl_reg;
      REG_OUTLIER_MULT[ADDR_W-1:2]:    register_word = outlier_mult_reg;
      REG_OUTLIER_FLOOR[ADDR_W-1:2]:   register_word = outlier_floor_reg;
      REG_OUTLIER_CEIL[ADDR_W-1:2]:    register_word = outlier_ceil_reg;
      REG_ACQ_EXIT[ADDR_W-1:2]:        register_word = acq_exit_reg;
      REG_OOB_THRESH[ADDR_W-1:2]:      register_word = oob_thresh_reg;
      REG_WDOG_MULT[ADDR_W-1:2]:       register_word = wdog_mult_reg;
      REG_WDOG_WINDOW[ADDR_W-1:2]:     register_word = wdog_window_reg;
      REG_REJECT_RESTART[ADDR_W-1:2]:  register_word = reject_restart_reg;
      REG_RESIDUAL[ADDR_W-1:2]: begin
        register_word[LEVEL_W-1:0] = guard_residual;
        register_read_only         = 1'b1;
      end
      REG_RESIDUAL_FLOOR[ADDR_W-1:2]: begin
        register_word[LEVEL_W-1:0] = guard_floor;
        register_read_only         = 1'b1;
      end
      REG_OOB_POWER[ADDR_W-1:2]: begin
        register_word      = guard_oob_power;
        register_read_only = 1'b1;
      end
      default: begin
        register_hit = 1'b0;
      end
    endcase
  end

  // Counters
  wire              counter_hit;
  wire [       3:0] count_index;
  wire [DATA_W-1:0] counter_word;

  assign counter_hit  = (word >= WORD_CNT_BASE) && (word <= WORD_CNT_LAST);
  assign count_index  = word[3:0] - WORD_CNT_BASE[3:0];
  assign counter_word = count_reg[count_index];

  // ---------------------------------------------------------------------------
  // Per sub-ADC regions
  // ---------------------------------------------------------------------------
  reg [DATA_W-1:0] stage_word;
  reg [DATA_W-1:0] live_word;
  reg [DATA_W-1:0] bank_a_word;
  reg [DATA_W-1:0] bank_b_word;

  always @(*) begin
    case (field)
      FIELD_ALPHA: begin
        stage_word  = stage_alpha_lane;
        live_word   = live_alpha_lane;
        bank_a_word = bank_a_alpha_lane;
        bank_b_word = bank_b_alpha_lane;
      end
      FIELD_BETA: begin
        stage_word  = stage_beta_lane;
        live_word   = live_beta_lane;
        bank_a_word = bank_a_beta_lane;
        bank_b_word = bank_b_beta_lane;
      end
      FIELD_PHI: begin
        stage_word  = stage_phi_lane;
        live_word   = live_phi_lane;
        bank_a_word = bank_a_phi_lane;
        bank_b_word = bank_b_phi_lane;
      end
      default: begin
        stage_word  = {DATA_W{1'b0}};
        live_word   = {DATA_W{1'b0}};
        bank_a_word = bank_a_g_lane;
        bank_b_word = bank_b_g_lane;
      end
    endcase
  end

  wire stage_hit;
  wire live_hit;
  wire bank_a_hit;
  wire bank_b_hit;
  wire derived_hit;
  wire derived_a_hit;
  wire derived_b_hit;

  assign stage_hit     = (region == REGION_STAGE) && (field != FIELD_LAST);
  assign live_hit      = (region == REGION_LIVE) && (field != FIELD_LAST);
  assign bank_a_hit    = (region == REGION_BANK_A);
  assign bank_b_hit    = (region == REGION_BANK_B);
  assign derived_hit   = (region == REGION_DERIVED);
  assign derived_a_hit = derived_hit && !bank_active;
  assign derived_b_hit = derived_hit && bank_active;

  // ---------------------------------------------------------------------------
  // Read select and error decode
  // ---------------------------------------------------------------------------
  // The address ranges are disjoint, so the words merge in one AND-OR level
  // rather than a chain of overrides.
  wire [DATA_W-1:0] read_data;
  wire              mapped;
  wire              read_only;

  assign read_data = ({DATA_W{register_hit}} & register_word) |
                     ({DATA_W{counter_hit}} & counter_word) |
                     ({DATA_W{stage_hit}} & stage_word) |
                     ({DATA_W{live_hit}} & live_word) |
                     ({DATA_W{bank_a_hit}} & bank_a_word) |
                     ({DATA_W{bank_b_hit}} & bank_b_word) |
                     ({DATA_W{derived_a_hit}} & derived_a_word) |
                     ({DATA_W{derived_b_hit}} & derived_b_word);

  assign mapped = register_hit || counter_hit || stage_hit || live_hit || bank_a_hit ||
                  bank_b_hit || derived_hit;
  assign read_only = (register_hit && register_read_only) || counter_hit || live_hit ||
                     bank_a_hit || bank_b_hit || derived_hit;

  // Byte strobes merge with each register's own value rather than the read
  // select, which keeps the read multiplexer off the write paths. W1C and CMD
  // bits see zero in bytes without a strobe.
  wire [DATA_W-1:0] write_mask;
  wire [DATA_W-1:0] write_keep;
  wire [DATA_W-1:0] write_data;
  wire [DATA_W-1:0] msigma_written;
  wire [DATA_W-1:0] mu_written;
  wire [DATA_W-1:0] trim_amp_written;
  wire              msigma_bad;
  wire              mu_bad;
  wire              trim_amp_bad;
  wire              limit_bad;

  assign write_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign write_keep = ~write_mask;
  assign write_data = s_apb_pwdata & write_mask;
  assign msigma_written = ({{(DATA_W - FIELD6_W) {1'b0}}, msigma_reg} & write_keep) | write_data;
  assign msigma_bad = (word == REG_MSIGMA[ADDR_W-1:2]) &&
                      !(msigma_written[0] && msigma_written >= MSIGMA_MIN &&
                        msigma_written <= MSIGMA_MAX);

  assign mu_written = ({{(DATA_W - MU_W) {1'b0}}, mu_reg} & write_keep) | write_data;
  assign mu_bad = (word == REG_MU[ADDR_W-1:2]) && (mu_written > MU_MAX);
  assign trim_amp_written = ({{(DATA_W - TRIM_AMP_W) {1'b0}}, trim_amp_reg} & write_keep) |
                            write_data;
  assign trim_amp_bad = (word == REG_TRIM_AMP[ADDR_W-1:2]) && (trim_amp_written > TRIM_AMP_MAX);
  assign limit_bad = msigma_bad || mu_bad || trim_amp_bad;

  wire error;
  wire decode_error;
  wire write_enable;

  assign decode_error = !mapped || (s_apb_pwrite && (read_only || limit_bad));
  assign error        = access && decode_error;
  assign write_enable = write_access && !error;

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  // PSLVERR and PRDATA come from registers loaded with the setup-phase decode.
  // Both load in every cycle, reset included, because a transfer held in reset
  // completes in the first cycle after it. The read data is zero unless a read
  // is pending, so PRDATA is zero outside the access phase of a read.
  reg              error_reg;
  reg [DATA_W-1:0] read_data_reg;

  always @(posedge clk) begin
    error_reg     <= decode_error;
    read_data_reg <= read_pending ? read_data : {DATA_W{1'b0}};
  end

  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access && error_reg;
  assign s_apb_prdata  = read_data_reg;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  function write_to;
    input [WORD_W-1:0] target;
    begin
      write_to = write_enable && (word == target);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg           <= CTRL_RESET[CTRL_W-1:0];
      msigma_reg         <= MSIGMA_RESET[FIELD6_W-1:0];
      lead_reg           <= LEAD_RESET[FIELD6_W-1:0];
      lane_delay_reg     <= {DATA_W{1'b0}};
      mu_reg             <= MU_RESET[MU_W-1:0];
      zeta_reg           <= ZETA_RESET[ZETA_W-1:0];
      ref_freq_reg       <= REF_FREQ_RESET;
      ref_amp_reg        <= REF_AMP_RESET[AMP_W-1:0];
      trim_phase_reg     <= TRIM_PHASE_RESET;
      trim_amp_reg       <= TRIM_AMP_RESET[TRIM_AMP_W-1:0];
      interval_reg       <= INTERVAL_RESET[INTERVAL_W-1:0];
      irq_enable_reg     <= {IRQ_W{1'b0}};
      guard_ctrl_reg     <= GUARD_CTRL_RESET[GUARD_CTRL_W-1:0];
      outlier_mult_reg   <= {DATA_W{1'b0}};
      outlier_floor_reg  <= {DATA_W{1'b0}};
      outlier_ceil_reg   <= {DATA_W{1'b0}};
      acq_exit_reg       <= {DATA_W{1'b0}};
      oob_thresh_reg     <= {DATA_W{1'b0}};
      wdog_mult_reg      <= {DATA_W{1'b0}};
      wdog_window_reg    <= {DATA_W{1'b0}};
      reject_restart_reg <= {DATA_W{1'b0}};
    end else begin
      if (write_to(REG_CTRL[ADDR_W-1:2]))
        ctrl_reg <= (ctrl_reg & write_keep[CTRL_W-1:0]) | write_data[CTRL_W-1:0];
      if (write_to(REG_MSIGMA[ADDR_W-1:2]))
        msigma_reg <= (msigma_reg & write_keep[FIELD6_W-1:0]) | write_data[FIELD6_W-1:0];
      if (write_to(REG_LEAD[ADDR_W-1:2]))
        lead_reg <= (lead_reg & write_keep[FIELD6_W-1:0]) | write_data[FIELD6_W-1:0];
      if (write_to(REG_LANE_DELAY[ADDR_W-1:2]))
        lane_delay_reg <= (lane_delay_reg & write_keep) | write_data;
      if (write_to(REG_MU[ADDR_W-1:2]))
        mu_reg <= (mu_reg & write_keep[MU_W-1:0]) | write_data[MU_W-1:0];
      if (write_to(REG_ZETA[ADDR_W-1:2]))
        zeta_reg <= (zeta_reg & write_keep[ZETA_W-1:0]) | write_data[ZETA_W-1:0];
      if (write_to(REG_REF_FREQ[ADDR_W-1:2]))
        ref_freq_reg <= (ref_freq_reg & write_keep) | write_data;
      if (write_to(REG_REF_AMP[ADDR_W-1:2]))
        ref_amp_reg <= (ref_amp_reg & write_keep[AMP_W-1:0]) | write_data[AMP_W-1:0];
      if (write_to(REG_TRIM_PHASE[ADDR_W-1:2]))
        trim_phase_reg <= (trim_phase_reg & write_keep) | write_data;
      if (write_to(REG_TRIM_AMP[ADDR_W-1:2]))
        trim_amp_reg <= (trim_amp_reg & write_keep[TRIM_AMP_W-1:0]) | write_data[TRIM_AMP_W-1:0];
      if (write_to(REG_COMMIT_INTERVAL[ADDR_W-1:2]))
        interval_reg <= (interval_reg & write_keep[INTERVAL_W-1:0]) | write_data[INTERVAL_W-1:0];
      if (write_to(REG_IRQ_ENABLE[ADDR_W-1:2]))
        irq_enable_reg <= (irq_enable_reg & write_keep[IRQ_W-1:0]) | write_data[IRQ_W-1:0];
      if (write_to(REG_GUARD_CTRL[ADDR_W-1:2]))
        guard_ctrl_reg <= (guard_ctrl_reg & write_keep[GUARD_CTRL_W-1:0]) |
                          write_data[GUARD_CTRL_W-1:0];
      if (write_to(REG_OUTLIER_MULT[ADDR_W-1:2]))
        outlier_mult_reg <= (outlier_mult_reg & write_keep) | write_data;
      if (write_to(REG_OUTLIER_FLOOR[ADDR_W-1:2]))
        outlier_floor_reg <= (outlier_floor_reg & write_keep) | write_data;
      if (write_to(REG_OUTLIER_CEIL[ADDR_W-1:2]))
        outlier_ceil_reg <= (outlier_ceil_reg & write_keep) | write_data;
      if (write_to(REG_ACQ_EXIT[ADDR_W-1:2]))
        acq_exit_reg <= (acq_exit_reg & write_keep) | write_data;
      if (write_to(REG_OOB_THRESH[ADDR_W-1:2]))
        oob_thresh_reg <= (oob_thresh_reg & write_keep) | write_data;
      if (write_to(REG_WDOG_MULT[ADDR_W-1:2]))
        wdog_mult_reg <= (wdog_mult_reg & write_keep) | write_data;
      if (write_to(REG_WDOG_WINDOW[ADDR_W-1:2]))
        wdog_window_reg <= (wdog_window_reg & write_keep) | write_data;
      if (write_to(REG_REJECT_RESTART[ADDR_W-1:2]))
        reject_restart_reg <= (reject_restart_reg & write_keep) | write_data;
    end
  end

  // Staging registers
  wire write_stage;
  assign write_stage = write_enable && (region == REGION_STAGE);

  genvar index;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_stage
      always @(posedge clk) begin
        if (!rst_n) begin
          stage_alpha_reg[index*PAR_W+:PAR_W] <= {PAR_W{1'b0}};
          stage_beta_reg[index*PAR_W+:PAR_W]  <= {PAR_W{1'b0}};
          stage_phi_reg[index*PAR_W+:PAR_W]   <= {PAR_W{1'b0}};
        end else if (write_stage && lane == index) begin
          if (field == FIELD_ALPHA)
            stage_alpha_reg[index*PAR_W+:PAR_W] <=
              (stage_alpha_reg[index*PAR_W+:PAR_W] & write_keep[PAR_W-1:0]) | write_data[PAR_W-1:0];
          if (field == FIELD_BETA)
            stage_beta_reg[index*PAR_W+:PAR_W] <=
              (stage_beta_reg[index*PAR_W+:PAR_W] & write_keep[PAR_W-1:0]) | write_data[PAR_W-1:0];
          if (field == FIELD_PHI)
            stage_phi_reg[index*PAR_W+:PAR_W] <=
              (stage_phi_reg[index*PAR_W+:PAR_W] & write_keep[PAR_W-1:0]) | write_data[PAR_W-1:0];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  wire [3:0] command;
  assign command = write_to(REG_CMD[ADDR_W-1:2]) ? write_data[3:0] : 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_commit_reg    <= 1'b0;
      cmd_discard_reg   <= 1'b0;
      cmd_cnt_clear_reg <= 1'b0;
      cmd_ovr_clear_reg <= 1'b0;
    end else begin
      cmd_commit_reg    <= command[CMD_COMMIT];
      cmd_discard_reg   <= command[CMD_DISCARD];
      cmd_cnt_clear_reg <= command[CMD_CNT_CLEAR];
      cmd_ovr_clear_reg <= command[CMD_OVR_CLEAR];
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  wire [INC_W-1:0] increment[0:CNT_NUM-1];

  assign increment[CNT_REJ_OVR]     = {{(INC_W - 2) {1'b0}}, inc_rej_ovr};
  assign increment[CNT_REJ_INVALID] = {{(INC_W - 2) {1'b0}}, inc_rej_invalid};
  assign increment[CNT_REJ_OUTLIER] = {{(INC_W - 2) {1'b0}}, inc_rej_outlier};
  assign increment[CNT_BUSY_SKIP]   = {{(INC_W - 2) {1'b0}}, inc_busy_skip};
  assign increment[CNT_CLAMP]       = {{(INC_W - 2) {1'b0}}, inc_clamp};
  assign increment[CNT_FREEZE]      = {{(INC_W - 1) {1'b0}}, inc_freeze};
  assign increment[CNT_OVERFLOW]    = overflow_inc;
  assign increment[CNT_OOB]         = {{(INC_W - 1) {1'b0}}, inc_oob};
  assign increment[CNT_UPDATE]      = {{(INC_W - 2) {1'b0}}, inc_update};
  assign increment[CNT_COMMIT]      = {{(INC_W - 1) {1'b0}}, inc_commit};

  generate
    for (index = 0; index < CNT_NUM; index = index + 1) begin : g_count
      wire [CNT_W:0] sum;
      assign sum = {1'b0, count_reg[index]} + {{(CNT_W + 1 - INC_W) {1'b0}}, increment[index]};

      // A clear keeps the increment of its own cycle, so no event is lost
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[index] <= {CNT_W{1'b0}};
        end else if (cmd_cnt_clear_reg) begin
          count_reg[index] <= {{(CNT_W - INC_W) {1'b0}}, increment[index]};
        end else if (sum[CNT_W]) begin
          count_reg[index] <= {CNT_W{1'b1}};
        end else begin
          count_reg[index] <= sum[CNT_W-1:0];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  reg              ref_error_reg;
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear;

  assign irq_set[IRQ_OVERFLOW] = (overflow_inc != {FIFO_LEVEL_W{1'b0}});
  assign irq_set[IRQ_REJECT]    = (inc_rej_ovr != 2'd0) || (inc_rej_invalid != 2'd0) ||
                                  (inc_rej_outlier != 2'd0);
  assign irq_set[IRQ_CLAMP] = (inc_clamp != 2'd0);
  assign irq_set[IRQ_COMMIT] = inc_commit;
  assign irq_set[IRQ_OOB] = inc_oob;
  assign irq_set[IRQ_ROLLBACK] = inc_freeze;
  assign irq_set[IRQ_BUSY_SKIP] = (inc_busy_skip != 2'd0);
  assign irq_set[IRQ_ACQUIRE] = inc_acquire;
  assign irq_set[IRQ_REF_ERROR] = ref_error && !ref_error_reg;

  assign irq_clear = write_to(REG_IRQ_STATUS[ADDR_W-1:2]) ? write_data[IRQ_W-1:0] : {IRQ_W{1'b0}};

  // A bit set in the cycle it is written 1 stays set
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      ref_error_reg  <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      ref_error_reg  <= ref_error;
    end
  end

  assign irq                 = rst_n && ((irq_status_reg & irq_enable_reg) != {IRQ_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------------
  assign cfg_mode            = ctrl_reg[CTRL_MODE_LSB+:2];
  assign cfg_model           = ctrl_reg[CTRL_MODEL];
  assign cfg_form            = ctrl_reg[CTRL_FORM];
  assign cfg_iter            = ctrl_reg[CTRL_ITER_LSB+:TAG_ITER_W];
  assign cfg_est_lms         = ctrl_reg[CTRL_EST_LMS];
  assign cfg_cm_remove       = ctrl_reg[CTRL_CM_REMOVE];
  assign cfg_msigma          = msigma_reg;
  assign cfg_lead            = lead_reg;
  assign cfg_lane_delay      = lane_delay_reg;
  assign cfg_mu              = mu_reg;
  assign cfg_zeta            = zeta_reg;
  assign cfg_ref_freq        = ref_freq_reg;
  assign cfg_ref_amp         = ref_amp_reg;
  assign cfg_trim_phase      = trim_phase_reg;
  assign cfg_trim_amp        = trim_amp_reg;
  assign cfg_commit_interval = interval_reg;
  assign cfg_guard_ctrl      = {{(DATA_W - GUARD_CTRL_W) {1'b0}}, guard_ctrl_reg};
  assign cfg_outlier_mult    = outlier_mult_reg;
  assign cfg_outlier_floor   = outlier_floor_reg;
  assign cfg_outlier_ceil    = outlier_ceil_reg;
  assign cfg_acq_exit        = acq_exit_reg;
  assign cfg_oob_thresh      = oob_thresh_reg;
  assign cfg_wdog_mult       = wdog_mult_reg;
  assign cfg_wdog_window     = wdog_window_reg;
  assign cfg_reject_restart  = reject_restart_reg;
  assign cfg_stage_alpha     = stage_alpha_reg;
  assign cfg_stage_beta      = stage_beta_reg;
  assign cfg_stage_phi       = stage_phi_reg;
  assign cmd_commit          = cmd_commit_reg;
  assign cmd_discard         = cmd_discard_reg;
  assign cmd_ovr_clear       = cmd_ovr_clear_reg;

endmodule
