// =============================================================================
// mk_top.v : Merak-TIADC calibration block top level
// =============================================================================

module mk_top (
    clk,
    rst_n,
    s_adc_data,
    s_adc_ovr,
    s_adc_valid,
    cal_inject,
    cal_dac_word,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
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
    irq
);

  // verilator lint_off UNUSEDPARAM
  `include "mk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer APB_DATA_W = 32;
  localparam integer AXIS_DATA_W = LANES * OUT_W;
  localparam integer BLOCK_W = LANES * X_W;
  localparam integer PAR_VEC_W = LANES * PAR_W;
  localparam integer FIELD6_W = 6;
  localparam integer MU_W = 18;
  localparam integer ZETA_W = 24;
  localparam integer AMP_W = 12;
  localparam integer TRIM_AMP_W = 18;
  localparam integer INTERVAL_W = 20;
  localparam integer COUNT_W = 2;
  localparam integer ORDERS = 4;
  localparam integer U_W = 23;
  localparam integer ERR_W = 24;
  localparam integer SHIFT_W = 3;
  localparam integer LEVEL_W = 24;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [LANES*ADC_W-1:0] s_adc_data;
  input wire [LANES-1:0] s_adc_ovr;
  input wire s_adc_valid;
  output wire [LANES-1:0] cal_inject;
  output wire [ADC_W-1:0] cal_dac_word;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AXIS_DATA_W-1:0] m_axis_tdata;
  output wire [TUSER_W-1:0] m_axis_tuser;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire s_apb_pready;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pslverr;
  output wire irq;

  // ---------------------------------------------------------------------------
  // Configuration and commands
  // ---------------------------------------------------------------------------
  wire [1:0] cfg_mode;
  wire cfg_model;
  wire cfg_form;
  wire [TAG_ITER_W-1:0] cfg_iter;
  wire cfg_est_lms;
  wire cfg_cm_remove;
  wire [FIELD6_W-1:0] cfg_msigma;
  wire [FIELD6_W-1:0] cfg_lead;
  wire [APB_DATA_W-1:0] cfg_lane_delay;
  wire [MU_W-1:0] cfg_mu;
  wire [ZETA_W-1:0] cfg_zeta;
  wire [PHASE_W-1:0] cfg_ref_freq;
  wire [AMP_W-1:0] cfg_ref_amp;
  wire [PHASE_W-1:0] cfg_trim_phase;
  wire [TRIM_AMP_W-1:0] cfg_trim_amp;
  wire [INTERVAL_W-1:0] cfg_commit_interval;
  wire [APB_DATA_W-1:0] cfg_guard_ctrl;
  wire [APB_DATA_W-1:0] cfg_outlier_mult;
  wire [APB_DATA_W-1:0] cfg_outlier_floor;
  wire [APB_DATA_W-1:0] cfg_outlier_ceil;
  wire [APB_DATA_W-1:0] cfg_acq_exit;
  wire [APB_DATA_W-1:0] cfg_oob_thresh;
  wire [APB_DATA_W-1:0] cfg_wdog_mult;
  wire [APB_DATA_W-1:0] cfg_wdog_window;
  wire [APB_DATA_W-1:0] cfg_reject_restart;
  wire [PAR_VEC_W-1:0] cfg_stage_alpha;
  wire [PAR_VEC_W-1:0] cfg_stage_beta;
  wire [PAR_VEC_W-1:0] cfg_stage_phi;
  wire cmd_commit;
  wire cmd_discard;
  wire cmd_ovr_clear;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire bank_active;
  wire bank_model;
  wire commit_pending;
  wire inc_commit;
  wire [LANES*G_W-1:0] bank_a_g;
  wire [LANES*O_W-1:0] bank_a_o;
  wire [LANES*HINV_W-1:0] bank_a_hinv;
  wire [LANES*HP1_W-1:0] bank_a_hp1;
  wire [LANES*HP2_W-1:0] bank_a_hp2;
  wire [LANES*HP3_W-1:0] bank_a_hp3;
  wire [PAR_VEC_W-1:0] bank_a_alpha;
  wire [PAR_VEC_W-1:0] bank_a_beta;
  wire [PAR_VEC_W-1:0] bank_a_phi;
  wire [LANES*G_W-1:0] bank_b_g;
  wire [LANES*O_W-1:0] bank_b_o;
  wire [LANES*HINV_W-1:0] bank_b_hinv;
  wire [LANES*HP1_W-1:0] bank_b_hp1;
  wire [LANES*HP2_W-1:0] bank_b_hp2;
  wire [LANES*HP3_W-1:0] bank_b_hp3;
  wire [PAR_VEC_W-1:0] bank_b_alpha;
  wire [PAR_VEC_W-1:0] bank_b_beta;
  wire [PAR_VEC_W-1:0] bank_b_phi;

  // ---------------------------------------------------------------------------
  // Scheduler and ingest
  // ---------------------------------------------------------------------------
  wire [LANES-1:0] sched_res_mask;
  wire [MAX_RESERVED-1:0] sched_slot_valid;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] sched_slot_lane;
  wire [MAX_RESERVED*PHASE_W-1:0] sched_slot_phase;
  wire sched_ref_error;
  wire lead_draining;
  wire ref_error;

  wire [LANES*ADC_W-1:0] code_data;
  wire [TAG_W-1:0] code_tag;
  wire [MAX_RESERVED-1:0] res_slot_valid;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] res_slot_lane;
  wire [MAX_RESERVED*ADC_W-1:0] res_slot_code;
  wire [MAX_RESERVED*PHASE_W-1:0] res_slot_phase;
  wire [MAX_RESERVED-1:0] res_slot_ovr;
  wire [MAX_RESERVED-1:0] res_slot_ovr_prev;
  wire res_ref_error;
  wire res_blk_valid;
  wire [LANES-1:0] res_ovr_vec;
  wire [LANES-1:0] ovr_sticky;

  mk_calsched u_calsched (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_msigma      (cfg_msigma),
      .cfg_lead        (cfg_lead),
      .cfg_mode        (cfg_mode),
      .cfg_ref_freq    (cfg_ref_freq),
      .cfg_ref_amp     (cfg_ref_amp),
      .cfg_trim_phase  (cfg_trim_phase),
      .cal_inject      (cal_inject),
      .cal_dac_word    (cal_dac_word),
      .sched_res_mask  (sched_res_mask),
      .sched_slot_valid(sched_slot_valid),
      .sched_slot_lane (sched_slot_lane),
      .sched_slot_phase(sched_slot_phase),
      .sched_ref_error (sched_ref_error),
      .lead_draining   (lead_draining),
      .ref_error       (ref_error)
  );

  mk_ingest u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_adc_data       (s_adc_data),
      .s_adc_ovr        (s_adc_ovr),
      .s_adc_valid      (s_adc_valid),
      .cfg_lane_delay   (cfg_lane_delay),
      .cfg_iter         (cfg_iter),
      .cfg_form         (cfg_form),
      .bank_active      (bank_active),
      .bank_model       (bank_model),
      .sched_res_mask   (sched_res_mask),
      .sched_slot_valid (sched_slot_valid),
      .sched_slot_lane  (sched_slot_lane),
      .sched_slot_phase (sched_slot_phase),
      .sched_ref_error  (sched_ref_error),
      .ovr_clear        (cmd_ovr_clear),
      .m_code_data      (code_data),
      .m_code_tag       (code_tag),
      .res_slot_valid   (res_slot_valid),
      .res_slot_lane    (res_slot_lane),
      .res_slot_code    (res_slot_code),
      .res_slot_phase   (res_slot_phase),
      .res_slot_ovr     (res_slot_ovr),
      .res_slot_ovr_prev(res_slot_ovr_prev),
      .res_ref_error    (res_ref_error),
      .res_blk_valid    (res_blk_valid),
      .res_ovr_vec      (res_ovr_vec),
      .ovr_sticky       (ovr_sticky)
  );

  // ---------------------------------------------------------------------------
  // Offset and gain correction
  // ---------------------------------------------------------------------------
  wire [BLOCK_W-1:0] stage_x  [0:NUM_STAGES];
  wire [  TAG_W-1:0] stage_tag[0:NUM_STAGES];

  // Stage 6 y is not used past the last stage
  // verilator lint_off UNUSEDSIGNAL
  wire [BLOCK_W-1:0] stage_y  [1:NUM_STAGES];
  // verilator lint_on UNUSEDSIGNAL

  mk_ogcorr u_ogcorr (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_code_data(code_data),
      .s_code_tag (code_tag),
      .bank_a_g   (bank_a_g),
      .bank_b_g   (bank_b_g),
      .bank_a_o   (bank_a_o),
      .bank_b_o   (bank_b_o),
      .m_x_data   (stage_x[0]),
      .m_x_tag    (stage_tag[0])
  );

  // ---------------------------------------------------------------------------
  // Compensation stages
  // ---------------------------------------------------------------------------
  // Stage 1 takes x on both inputs. Its tag passes mk_guard, which adds the
  // guard flags of the block, on the way to stage 2.
  wire [TAG_W-1:0] stage1_tag;

  mk_gsi_stage #(
      .STAGE(1)
  ) u_stage_1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_x_data   (stage_x[0]),
      .s_y_data   (stage_x[0]),
      .s_x_tag    (stage_tag[0]),
      .bank_a_hinv(bank_a_hinv),
      .bank_b_hinv(bank_b_hinv),
      .bank_a_hp1 (bank_a_hp1),
      .bank_b_hp1 (bank_b_hp1),
      .bank_a_hp2 (bank_a_hp2),
      .bank_b_hp2 (bank_b_hp2),
      .bank_a_hp3 (bank_a_hp3),
      .bank_b_hp3 (bank_b_hp3),
      .m_x_data   (stage_x[1]),
      .m_y_data   (stage_y[1]),
      .m_x_tag    (stage1_tag)
  );

  genvar stage;
  generate
    for (stage = 2; stage <= NUM_STAGES; stage = stage + 1) begin : g_stage
      mk_gsi_stage #(
          .STAGE(stage)
      ) u_stage (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_x_data   (stage_x[stage-1]),
          .s_y_data   (stage_y[stage-1]),
          .s_x_tag    (stage_tag[stage-1]),
          .bank_a_hinv(bank_a_hinv),
          .bank_b_hinv(bank_b_hinv),
          .bank_a_hp1 (bank_a_hp1),
          .bank_b_hp1 (bank_b_hp1),
          .bank_a_hp2 (bank_a_hp2),
          .bank_b_hp2 (bank_b_hp2),
          .bank_a_hp3 (bank_a_hp3),
          .bank_b_hp3 (bank_b_hp3),
          .m_x_data   (stage_x[stage]),
          .m_y_data   (stage_y[stage]),
          .m_x_tag    (stage_tag[stage])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Equalizer and output stream
  // ---------------------------------------------------------------------------
  wire [AXIS_DATA_W-1:0] out_data;
  wire [TAG_W-1:0] bweq_tag;
  wire [TAG_W-1:0] out_tag;
  wire [FIFO_LEVEL_W-1:0] fifo_level;
  wire [FIFO_LEVEL_W-1:0] overflow_inc;

  // The out-of-band flag reads the stage 6 output, so mk_guard adds it to
  // the tag after the equalizer.
  mk_bweq u_bweq (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_x_data  (stage_x[NUM_STAGES]),
      .s_x_tag   (stage_tag[NUM_STAGES]),
      .m_out_data(out_data),
      .m_out_tag (bweq_tag)
  );

  mk_axis_out u_axis_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_out_data   (out_data),
      .s_out_tag    (out_tag),
      .cmd_discard  (cmd_discard),
      .m_axis_tready(m_axis_tready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .fifo_level   (fifo_level),
      .overflow_inc (overflow_inc)
  );

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  wire [MAX_RESERVED-1:0] gd_slot_accept;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_read_lane;
  wire [MAX_RESERVED-1:0] fe_slot_use;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_slot_lane;
  wire [MAX_RESERVED*ADC_W-1:0] fe_slot_code;
  wire [MAX_RESERVED*ORDERS*U_W-1:0] fe_slot_u;
  wire [MU_W-1:0] fe_mu;
  wire [ZETA_W-1:0] fe_zeta;
  wire fe_lms;
  wire fe_busy;

  wire est_load;
  wire [PAR_VEC_W-1:0] est_load_alpha;
  wire [PAR_VEC_W-1:0] est_load_beta;
  wire [PAR_VEC_W-1:0] est_load_phi;
  wire [PAR_VEC_W-1:0] est_alpha;
  wire [PAR_VEC_W-1:0] est_beta;
  wire [PAR_VEC_W-1:0] est_phi;
  wire est_busy;
  wire guard_acquire;
  wire guard_last_good;
  wire [LEVEL_W-1:0] guard_residual;
  wire [LEVEL_W-1:0] guard_floor;
  wire [APB_DATA_W-1:0] guard_oob_power;
  wire [MAX_RESERVED-1:0] nl_test;
  wire [MAX_RESERVED*LANE_IDX_W-1:0] nl_test_lane;
  wire [MAX_RESERVED*ERR_W-1:0] nl_test_error;
  wire [MAX_RESERVED-1:0] gd_outlier;
  wire [SHIFT_W-1:0] gd_mu_shift;
  wire gd_rollback;
  wire [PAR_VEC_W-1:0] gd_rollback_alpha;
  wire [PAR_VEC_W-1:0] gd_rollback_beta;
  wire [PAR_VEC_W-1:0] gd_rollback_phi;
  wire [MU_W-1:0] mu_scaled;
  wire gd_oob;

  wire [COUNT_W-1:0] inc_rej_ovr;
  wire [COUNT_W-1:0] inc_rej_invalid;
  wire [COUNT_W-1:0] inc_rej_outlier;
  wire [COUNT_W-1:0] inc_busy_skip;
  wire [COUNT_W-1:0] inc_clamp;
  wire [COUNT_W-1:0] inc_update;
  wire inc_freeze;
  wire inc_oob;
  wire inc_acquire;

  // The event flags reach the stream through m_x_tag, and the unit testbench
  // of the estimator reads them at guard_evt.
  mk_guard u_guard (
      .clk               (clk),
      .rst_n             (rst_n),
      .res_slot_valid    (res_slot_valid),
      .res_slot_lane     (res_slot_lane),
      .res_slot_ovr      (res_slot_ovr),
      .res_slot_ovr_prev (res_slot_ovr_prev),
      .res_ref_error     (res_ref_error),
      .res_blk_valid     (res_blk_valid),
      .res_ovr_vec       (res_ovr_vec),
      .nl_test           (nl_test),
      .nl_test_lane      (nl_test_lane),
      .nl_test_error     (nl_test_error),
      .cfg_mode          (cfg_mode),
      .cfg_model         (cfg_model),
      .cfg_ref_freq      (cfg_ref_freq),
      .cfg_ref_amp       (cfg_ref_amp),
      .cfg_trim_phase    (cfg_trim_phase),
      .cfg_trim_amp      (cfg_trim_amp),
      .cfg_guard_ctrl    (cfg_guard_ctrl),
      .cfg_outlier_mult  (cfg_outlier_mult),
      .cfg_outlier_floor (cfg_outlier_floor),
      .cfg_outlier_ceil  (cfg_outlier_ceil),
      .cfg_acq_exit      (cfg_acq_exit),
      .cfg_oob_thresh    (cfg_oob_thresh),
      .cfg_wdog_mult     (cfg_wdog_mult),
      .cfg_wdog_window   (cfg_wdog_window),
      .cfg_reject_restart(cfg_reject_restart),
      .cfg_mu            (cfg_mu),
      .oob_data          (stage_x[NUM_STAGES]),
      .oob_tag           (stage_tag[NUM_STAGES]),
      .s_x_tag           (stage1_tag),
      .s_out_tag         (bweq_tag),
      .bank_active       (bank_active),
      .bank_a_alpha      (bank_a_alpha),
      .bank_a_beta       (bank_a_beta),
      .bank_a_phi        (bank_a_phi),
      .bank_b_alpha      (bank_b_alpha),
      .bank_b_beta       (bank_b_beta),
      .bank_b_phi        (bank_b_phi),
      .gd_slot_accept    (gd_slot_accept),
      .gd_outlier        (gd_outlier),
      .gd_mu_shift       (gd_mu_shift),
      .mu_scaled         (mu_scaled),
      .gd_rollback       (gd_rollback),
      .gd_rollback_alpha (gd_rollback_alpha),
      .gd_rollback_beta  (gd_rollback_beta),
      .gd_rollback_phi   (gd_rollback_phi),
      .gd_oob            (gd_oob),
      /* verilator lint_off PINCONNECTEMPTY */
      .guard_evt         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .m_x_tag           (stage_tag[1]),
      .m_out_tag         (out_tag),
      .inc_rej_ovr       (inc_rej_ovr),
      .inc_rej_invalid   (inc_rej_invalid),
      .inc_rej_outlier   (inc_rej_outlier),
      .inc_freeze        (inc_freeze),
      .inc_oob           (inc_oob),
      .inc_acquire       (inc_acquire),
      .guard_acquire     (guard_acquire),
      .guard_last_good   (guard_last_good),
      .guard_residual    (guard_residual),
      .guard_floor       (guard_floor),
      .guard_oob_power   (guard_oob_power)
  );

  mk_farrow_est u_farrow_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .res_slot_lane (res_slot_lane),
      .res_slot_code (res_slot_code),
      .res_slot_phase(res_slot_phase),
      .gd_slot_accept(gd_slot_accept),
      .cfg_mode      (cfg_mode),
      .cfg_model     (cfg_model),
      .cfg_est_lms   (cfg_est_lms),
      .cfg_mu        (mu_scaled),
      .cfg_zeta      (cfg_zeta),
      .cfg_ref_freq  (cfg_ref_freq),
      .cfg_trim_amp  (cfg_trim_amp),
      .fe_read_lane  (fe_read_lane),
      .fe_slot_use   (fe_slot_use),
      .fe_slot_lane  (fe_slot_lane),
      .fe_slot_code  (fe_slot_code),
      .fe_slot_u     (fe_slot_u),
      .fe_mu         (fe_mu),
      .fe_zeta       (fe_zeta),
      .fe_lms        (fe_lms),
      .fe_busy       (fe_busy)
  );

  mk_nlms u_nlms (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_read_lane  (fe_read_lane),
      .fe_slot_use   (fe_slot_use),
      .fe_slot_lane  (fe_slot_lane),
      .fe_slot_code  (fe_slot_code),
      .fe_slot_u     (fe_slot_u),
      .fe_mu         (fe_mu),
      .fe_zeta       (fe_zeta),
      .fe_lms        (fe_lms),
      .fe_busy       (fe_busy),
      .est_load      (est_load),
      .est_load_alpha(est_load_alpha),
      .est_load_beta (est_load_beta),
      .est_load_phi  (est_load_phi),
      .gd_outlier    (gd_outlier),
      .nl_test       (nl_test),
      .nl_test_lane  (nl_test_lane),
      .nl_test_error (nl_test_error),
      .est_alpha     (est_alpha),
      .est_beta      (est_beta),
      .est_phi       (est_phi),
      .inc_busy_skip (inc_busy_skip),
      .inc_clamp     (inc_clamp),
      .inc_update    (inc_update),
      .est_busy      (est_busy)
  );

  // ---------------------------------------------------------------------------
  // Parameter banks
  // ---------------------------------------------------------------------------
  mk_pbank u_pbank (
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
  // Registers
  // ---------------------------------------------------------------------------
  mk_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_pready       (s_apb_pready),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pslverr      (s_apb_pslverr),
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
      .guard_mu_shift     (gd_mu_shift),
      .guard_oob          (gd_oob),
      .guard_residual     (guard_residual),
      .guard_floor        (guard_floor),
      .guard_oob_power    (guard_oob_power),
      .lead_draining      (lead_draining),
      .ref_error          (ref_error),
      .fifo_level         (fifo_level),
      .ovr_sticky         (ovr_sticky),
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

endmodule
