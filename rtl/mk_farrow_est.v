// =============================================================================
// mk_farrow_est.v : subfilter responses and reference terms
// =============================================================================

module mk_farrow_est (
    clk,
    rst_n,
    res_slot_lane,
    res_slot_code,
    res_slot_phase,
    gd_slot_accept,
    cfg_mode,
    cfg_model,
    cfg_est_lms,
    cfg_mu,
    cfg_zeta,
    cfg_ref_freq,
    cfg_trim_amp,
    fe_read_lane,
    fe_slot_use,
    fe_slot_lane,
    fe_slot_code,
    fe_slot_u,
    fe_mu,
    fe_zeta,
    fe_lms,
    fe_busy
);

  `include "mk_defs.vh"
  `include "mk_coeffs.vh"

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam integer AMP_W = 18;
  localparam integer MU_W = 18;
  localparam integer ZETA_W = 24;
  localparam integer GE_W = 22;  // subfilter response, LSB 2^-18
  localparam integer GE_FRAC = 18;
  localparam integer AC_W = 23;  // A*cos, LSB 2^-20
  localparam integer U_W = 23;  // reference term, LSB 2^-20
  localparam integer ORDERS = 4;
  localparam integer MUL_W = 24;  // shared multiplier operand
  localparam integer MUL_P_W = MUL_W + COS_W;
  localparam integer AC_LOW_W = 11;  // unsigned low part of ac and as
  localparam integer AC_HIGH_W = AC_W - AC_LOW_W;
  localparam integer GP_LOW_W = GE_W + AC_LOW_W + 1;
  localparam integer GP_HIGH_W = GE_W + AC_HIGH_W;
  localparam integer GP_W = GE_W + AC_W;
  localparam integer RESIDUAL_W = 20;  // phase below the table step
  localparam integer ANGLE_W = 15;  // residual angle, LSB 2^-24 rad
  localparam integer ANGLE_P_W = RESIDUAL_W + 16;
  localparam integer CORR_P_W = COS_W + ANGLE_W;
  localparam signed [16:0] ANGLE_SCALE = 17'sd25736;  // round(pi * 2^13)
  localparam signed [ANGLE_P_W-1:0] ANGLE_HALF = 36'sd524288;
  localparam signed [CORR_P_W-1:0] CORR_HALF = 33'sd8388608;
  localparam integer ACC_W = 56;
  localparam integer ACC_LOW_W = 28;
  localparam integer ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam signed [MUL_P_W-1:0] SCALE_HALF = 42'sd4096;
  localparam signed [GP_W+1:0] TERM_HALF = 47'sd131072;
  localparam signed [ACC_W-1:0] RESPONSE_HALF = 56'sd262144;

  // ---------------------------------------------------------------------------
  // Serial pass geometry
  // ---------------------------------------------------------------------------
  localparam integer TAP_IDX_W = 7;
  localparam integer ORDER_IDX_W = 2;
  localparam integer AGE_W = 9;
  localparam [TAP_IDX_W-1:0] LAST_TAP = 7'd64;
  localparam [TAP_IDX_W-1:0] VDF_FIRST = 7'd16;
  localparam [TAP_IDX_W-1:0] VDF_LAST = 7'd48;
  localparam [ORDER_IDX_W-1:0] LAST_ORDER = 2'd3;
  localparam [AGE_W-1:0] HOLD_END = 9'd272;

  input wire clk;
  input wire rst_n;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] res_slot_lane;
  input wire [MAX_RESERVED*ADC_W-1:0] res_slot_code;
  input wire [MAX_RESERVED*PHASE_W-1:0] res_slot_phase;
  input wire [MAX_RESERVED-1:0] gd_slot_accept;
  input wire [1:0] cfg_mode;
  input wire cfg_model;
  input wire cfg_est_lms;
  input wire [MU_W-1:0] cfg_mu;
  input wire [ZETA_W-1:0] cfg_zeta;
  input wire [PHASE_W-1:0] cfg_ref_freq;
  input wire [AMP_W-1:0] cfg_trim_amp;
  output wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_read_lane;
  output wire [MAX_RESERVED-1:0] fe_slot_use;
  output wire [MAX_RESERVED*LANE_IDX_W-1:0] fe_slot_lane;
  output wire [MAX_RESERVED*ADC_W-1:0] fe_slot_code;
  output wire [MAX_RESERVED*ORDERS*U_W-1:0] fe_slot_u;
  output wire [MU_W-1:0] fe_mu;
  output wire [ZETA_W-1:0] fe_zeta;
  output wire fe_lms;
  output wire fe_busy;

  // ---------------------------------------------------------------------------
  // Tap table
  // ---------------------------------------------------------------------------
  // Tap position 0..64 is d = -32..32. The timing subfilters cover 16..48
  // and C_0 of the timing model is not summed, because G_0 is set to one.
  function automatic signed [COEF_W-1:0] tap_value;
    input model;
    input [ORDER_IDX_W-1:0] order;
    input [TAP_IDX_W-1:0] position;
    reg [TAP_IDX_W-1:0] vdf_position;
    begin
      vdf_position = position - VDF_FIRST;
      tap_value = {COEF_W{1'b0}};
      if (model) begin
        case (order)
          2'd0: tap_value = EST_B_C0[position*COEF_W+:COEF_W];
          2'd1: tap_value = EST_B_C1[position*COEF_W+:COEF_W];
          2'd2: tap_value = EST_B_C2[position*COEF_W+:COEF_W];
          default: tap_value = EST_B_C3[position*COEF_W+:COEF_W];
        endcase
      end else if ((position >= VDF_FIRST) && (position <= VDF_LAST)) begin
        case (order)
          2'd1: tap_value = VDF_T_C1[vdf_position*COEF_W+:COEF_W];
          2'd2: tap_value = VDF_T_C2[vdf_position*COEF_W+:COEF_W];
          2'd3: tap_value = VDF_T_C3[vdf_position*COEF_W+:COEF_W];
          default: tap_value = {COEF_W{1'b0}};
        endcase
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------
  // Each function drops the low bits of its argument by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [COS_IDX_W-1:0] phase_index;
    input [PHASE_W-1:0] phase;
    begin
      phase_index = phase[PHASE_W-1:PHASE_W-COS_IDX_W] +
          {{COS_IDX_W - 1{1'b0}}, phase[PHASE_W-COS_IDX_W-1]};
    end
  endfunction

  function automatic signed [AC_W-1:0] scale_round;
    input signed [MUL_P_W-1:0] product;
    reg signed [MUL_P_W-1:0] sum;
    begin
      sum = product + SCALE_HALF;
      scale_round = sum[AC_W+12:13];
    end
  endfunction

  function automatic signed [ANGLE_W-1:0] angle_round;
    input signed [RESIDUAL_W-1:0] residual;
    reg signed [ANGLE_P_W-1:0] sum;
    begin
      sum = residual * ANGLE_SCALE + ANGLE_HALF;
      angle_round = sum[ANGLE_W+19:20];
    end
  endfunction

  function automatic signed [COS_W-1:0] corr_round;
    input signed [CORR_P_W-1:0] product;
    reg signed [CORR_P_W-1:0] sum;
    begin
      sum = product + CORR_HALF;
      corr_round = {{COS_W - 9{sum[CORR_P_W-1]}}, sum[CORR_P_W-1:24]};
    end
  endfunction

  // The high part carries the sign of ac or as, the low part is unsigned.
  function automatic signed [U_W-1:0] term_round;
    input signed [GP_HIGH_W-1:0] real_high;
    input signed [GP_LOW_W-1:0] real_low;
    input signed [GP_HIGH_W-1:0] imag_high;
    input signed [GP_LOW_W-1:0] imag_low;
    reg signed [GP_W+1:0] high;
    reg signed [GP_W+1:0] low;
    reg signed [GP_W+1:0] sum;
    begin
      high = {{GP_W + 2 - GP_HIGH_W{real_high[GP_HIGH_W-1]}}, real_high} -
          {{GP_W + 2 - GP_HIGH_W{imag_high[GP_HIGH_W-1]}}, imag_high};
      low = {{GP_W + 2 - GP_LOW_W{real_low[GP_LOW_W-1]}}, real_low} -
          {{GP_W + 2 - GP_LOW_W{imag_low[GP_LOW_W-1]}}, imag_low};
      sum = (high <<< AC_LOW_W) + low + TERM_HALF;
      if (sum[GP_W+1:U_W+17] == {GP_W - U_W - 15{sum[GP_W+1]}}) begin
        term_round = sum[U_W+17:18];
      end else begin
        term_round = {sum[GP_W+1], {U_W - 1{~sum[GP_W+1]}}};
      end
    end
  endfunction

  function automatic signed [GE_W-1:0] response_word;
    input signed [ACC_W-1:0] accumulated;
    reg signed [ACC_W-1:0] sum;
    begin
      sum = accumulated + RESPONSE_HALF;
      if (sum[ACC_W-1:GE_W+18] == {ACC_W - GE_W - 18{sum[ACC_W-1]}}) begin
        response_word = sum[GE_W+18:19];
      end else begin
        response_word = {sum[ACC_W-1], {GE_W - 1{~sum[ACC_W-1]}}};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pass start and hold window
  // ---------------------------------------------------------------------------
  reg pass_started_reg;
  reg [AGE_W-1:0] pass_age_reg;
  reg [PHASE_W-1:0] cap_freq_reg;
  reg cap_model_reg;

  wire pass_start = ~pass_started_reg | (cfg_ref_freq != cap_freq_reg) |
      (cfg_model != cap_model_reg);
  wire hold_now = pass_start | (pass_age_reg < HOLD_END);

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_started_reg <= 1'b0;
      pass_age_reg     <= HOLD_END;
    end else if (pass_start) begin
      pass_started_reg <= 1'b1;
      pass_age_reg     <= {{AGE_W - 1{1'b0}}, 1'b1};
    end else if (pass_age_reg < HOLD_END) begin
      pass_age_reg <= pass_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      cap_freq_reg  <= cfg_ref_freq;
      cap_model_reg <= cfg_model;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass sweep
  // ---------------------------------------------------------------------------
  // Stage a steps the phase -d*F, stage b looks up cos and sin in slot 0's
  // table and scales the residual angle, stage c adds the first-order
  // correction, stage d multiplies in slot 0's front multipliers, stage e
  // accumulates, stage f resolves the accumulator carry and stage g writes G_l.
  reg run_a_reg;
  reg [ORDER_IDX_W-1:0] order_a_reg;
  reg [TAP_IDX_W-1:0] tap_a_reg;
  reg [PHASE_W-1:0] phase_a_reg;

  wire [PHASE_W-1:0] phase_first = cfg_ref_freq << 5;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_a_reg <= 1'b0;
    end else if (pass_start) begin
      run_a_reg <= 1'b1;
    end else if (run_a_reg && (tap_a_reg == LAST_TAP) && (order_a_reg == LAST_ORDER)) begin
      run_a_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      order_a_reg <= {ORDER_IDX_W{1'b0}};
      tap_a_reg   <= {TAP_IDX_W{1'b0}};
      phase_a_reg <= phase_first;
    end else if (tap_a_reg == LAST_TAP) begin
      order_a_reg <= order_a_reg + 1'b1;
      tap_a_reg   <= {TAP_IDX_W{1'b0}};
      phase_a_reg <= cap_freq_reg << 5;
    end else begin
      tap_a_reg   <= tap_a_reg + 1'b1;
      phase_a_reg <= phase_a_reg - cap_freq_reg;
    end
  end

  reg run_b_reg;
  reg run_c_reg;
  reg run_d_reg;
  reg run_e_reg;
  reg run_f_reg;
  reg [ORDER_IDX_W-1:0] order_b_reg;
  reg [ORDER_IDX_W-1:0] order_c_reg;
  reg [ORDER_IDX_W-1:0] order_d_reg;
  reg [ORDER_IDX_W-1:0] order_e_reg;
  reg [ORDER_IDX_W-1:0] order_f_reg;
  reg [TAP_IDX_W-1:0] tap_b_reg;
  reg first_c_reg;
  reg first_d_reg;
  reg first_e_reg;
  reg last_c_reg;
  reg last_d_reg;
  reg last_e_reg;
  reg last_f_reg;
  reg [COS_IDX_W-1:0] index_b_reg;
  reg signed [RESIDUAL_W-1:0] residual_b_reg;
  reg signed [ANGLE_W-1:0] angle_c_reg;
  reg signed [COEF_W-1:0] coef_c_reg;
  reg signed [COEF_W-1:0] coef_d_reg;
  reg signed [COS_W-1:0] pass_cos_d_reg;
  reg signed [COS_W-1:0] pass_sin_d_reg;
  wire [COS_IDX_W-1:0] pass_index = phase_index(phase_a_reg);
  wire signed [COS_W-1:0] table_cos;
  wire signed [COS_W-1:0] table_sin;
  wire signed [CORR_P_W-1:0] cos_corr_product = table_sin * angle_c_reg;
  wire signed [CORR_P_W-1:0] sin_corr_product = table_cos * angle_c_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_b_reg <= 1'b0;
      run_c_reg <= 1'b0;
      run_d_reg <= 1'b0;
      run_e_reg <= 1'b0;
      run_f_reg <= 1'b0;
    end else begin
      run_b_reg <= run_a_reg & ~pass_start;
      run_c_reg <= run_b_reg;
      run_d_reg <= run_c_reg;
      run_e_reg <= run_d_reg;
      run_f_reg <= run_e_reg;
    end
  end

  always @(posedge clk) begin
    order_b_reg    <= order_a_reg;
    tap_b_reg      <= tap_a_reg;
    index_b_reg    <= pass_index;
    residual_b_reg <= phase_a_reg[RESIDUAL_W-1:0];
    order_c_reg    <= order_b_reg;
    first_c_reg    <= (tap_b_reg == {TAP_IDX_W{1'b0}});
    last_c_reg     <= (tap_b_reg == LAST_TAP);
    coef_c_reg     <= tap_value(cap_model_reg, order_b_reg, tap_b_reg);
    angle_c_reg    <= angle_round(residual_b_reg);
    order_d_reg    <= order_c_reg;
    first_d_reg    <= first_c_reg;
    last_d_reg     <= last_c_reg;
    coef_d_reg     <= coef_c_reg;
    pass_cos_d_reg <= table_cos - corr_round(cos_corr_product);
    pass_sin_d_reg <= table_sin + corr_round(sin_corr_product);
    order_e_reg    <= order_d_reg;
    first_e_reg    <= first_d_reg;
    last_e_reg     <= last_d_reg;
    order_f_reg    <= order_e_reg;
    last_f_reg     <= last_e_reg;
  end

  // ---------------------------------------------------------------------------
  // Slot pipelines
  // ---------------------------------------------------------------------------
  // Block configuration, sampled with the block in T0
  reg auto_1_reg;
  reg held_1_reg;
  reg [AMP_W-1:0] amp_1_reg;
  reg [AMP_W-1:0] amp_2_reg;
  reg [MU_W-1:0] mu_reg[1:5];
  reg [ZETA_W-1:0] zeta_reg[1:5];
  reg lms_reg[1:5];
  integer stage;

  always @(posedge clk) begin
    auto_1_reg  <= (cfg_mode == MODE_AUTO);
    held_1_reg  <= hold_now;
    amp_1_reg   <= cfg_trim_amp;
    amp_2_reg   <= amp_1_reg;
    mu_reg[1]   <= cfg_mu;
    zeta_reg[1] <= cfg_zeta;
    lms_reg[1]  <= cfg_est_lms;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      mu_reg[stage]   <= mu_reg[stage-1];
      zeta_reg[stage] <= zeta_reg[stage-1];
      lms_reg[stage]  <= lms_reg[stage-1];
    end
  end

  reg [MAX_RESERVED-1:0] use_2_reg;
  reg [MAX_RESERVED-1:0] use_3_reg;
  reg [MAX_RESERVED-1:0] use_4_reg;
  reg [MAX_RESERVED-1:0] use_5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      use_2_reg <= {MAX_RESERVED{1'b0}};
      use_3_reg <= {MAX_RESERVED{1'b0}};
      use_4_reg <= {MAX_RESERVED{1'b0}};
      use_5_reg <= {MAX_RESERVED{1'b0}};
    end else begin
      use_2_reg <= gd_slot_accept & {MAX_RESERVED{auto_1_reg & ~held_1_reg}};
      use_3_reg <= use_2_reg;
      use_4_reg <= use_3_reg;
      use_5_reg <= use_4_reg;
    end
  end

  // Subfilter responses, written by the pass
  reg signed [GE_W-1:0] g_re_reg[0:ORDERS-1];
  reg signed [GE_W-1:0] g_im_reg[0:ORDERS-1];

  wire signed [MUL_P_W-1:0] pass_cos_product;
  wire signed [MUL_P_W-1:0] pass_sin_product;

  genvar slot;
  generate
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin : g_slot
      reg [LANE_IDX_W-1:0] lane_reg[1:5];
      reg [ADC_W-1:0] code_reg[1:5];
      reg [COS_IDX_W-1:0] index_1_reg;
      reg signed [AC_W-1:0] ac_reg;
      reg signed [AC_W-1:0] as_reg;
      reg signed [GP_HIGH_W-1:0] re_high_reg[0:ORDERS-1];
      reg signed [GP_LOW_W-1:0] re_low_reg[0:ORDERS-1];
      reg signed [GP_HIGH_W-1:0] im_high_reg[0:ORDERS-1];
      reg signed [GP_LOW_W-1:0] im_low_reg[0:ORDERS-1];
      wire signed [AC_HIGH_W-1:0] ac_high = ac_reg[AC_W-1:AC_LOW_W];
      wire signed [AC_HIGH_W-1:0] as_high = as_reg[AC_W-1:AC_LOW_W];
      wire signed [AC_LOW_W:0] ac_low = {1'b0, ac_reg[AC_LOW_W-1:0]};
      wire signed [AC_LOW_W:0] as_low = {1'b0, as_reg[AC_LOW_W-1:0]};
      reg [ORDERS*U_W-1:0] u_reg;
      wire [COS_IDX_W-1:0] slot_index = phase_index(res_slot_phase[slot*PHASE_W+:PHASE_W]);
      wire [COS_IDX_W-1:0] lookup_index;
      wire signed [COS_W-1:0] cos_value;
      wire signed [COS_W-1:0] sin_value;
      wire signed [MUL_W-1:0] front_operand;
      wire signed [COS_W-1:0] cos_operand;
      wire signed [COS_W-1:0] sin_operand;
      wire signed [MUL_P_W-1:0] cos_product;
      wire signed [MUL_P_W-1:0] sin_product;
      integer order;
      integer term_order;
      integer pipe;

      // Index of the slot phase
      always @(posedge clk) begin
        index_1_reg <= slot_index;
        lane_reg[1] <= res_slot_lane[slot*LANE_IDX_W+:LANE_IDX_W];
        code_reg[1] <= res_slot_code[slot*ADC_W+:ADC_W];
        for (pipe = 2; pipe <= 5; pipe = pipe + 1) begin
          lane_reg[pipe] <= lane_reg[pipe-1];
          code_reg[pipe] <= code_reg[pipe-1];
        end
      end

      // cos and sin, shared with the pass in slot 0
      if (slot == 0) begin : g_shared
        assign lookup_index = run_b_reg ? index_b_reg : index_1_reg;
        assign front_operand = run_d_reg ? coef_d_reg : $signed({{MUL_W - AMP_W{1'b0}}, amp_2_reg});
        assign cos_operand = run_d_reg ? pass_cos_d_reg : cos_value;
        assign sin_operand = run_d_reg ? pass_sin_d_reg : sin_value;
        assign table_cos = cos_value;
        assign table_sin = sin_value;
      end else begin : g_own
        assign lookup_index  = index_1_reg;
        assign front_operand = $signed({{MUL_W - AMP_W{1'b0}}, amp_2_reg});
        assign cos_operand   = cos_value;
        assign sin_operand   = sin_value;
      end

      mk_cos_lookup u_cos_lookup (
          .clk        (clk),
          .table_index(lookup_index),
          .cos_value  (cos_value),
          .sin_value  (sin_value)
      );

      // A*cos and A*sin
      assign cos_product = front_operand * cos_operand;
      assign sin_product = front_operand * sin_operand;

      always @(posedge clk) begin
        ac_reg <= scale_round(cos_product);
        as_reg <= scale_round(sin_product);
      end

      // G_l products, split at bit 11 of ac and as
      always @(posedge clk) begin
        for (order = 0; order < ORDERS; order = order + 1) begin
          re_high_reg[order] <= g_re_reg[order] * ac_high;
          re_low_reg[order]  <= g_re_reg[order] * ac_low;
          im_high_reg[order] <= g_im_reg[order] * as_high;
          im_low_reg[order]  <= g_im_reg[order] * as_low;
        end
      end

      // Reference terms u_l
      always @(posedge clk) begin
        for (term_order = 0; term_order < ORDERS; term_order = term_order + 1) begin
          u_reg[term_order*U_W+:U_W] <= term_round(
              re_high_reg[term_order],
              re_low_reg[term_order],
              im_high_reg[term_order],
              im_low_reg[term_order]
          );
        end
      end

      if (slot == 0) begin : g_pass_taps
        assign pass_cos_product = cos_product;
        assign pass_sin_product = sin_product;
      end

      assign fe_read_lane[slot*LANE_IDX_W+:LANE_IDX_W] = lane_reg[3];
      assign fe_slot_lane[slot*LANE_IDX_W+:LANE_IDX_W] = lane_reg[5];
      assign fe_slot_code[slot*ADC_W+:ADC_W]           = code_reg[5];
      assign fe_slot_u[slot*ORDERS*U_W+:ORDERS*U_W]    = u_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pass accumulation
  // ---------------------------------------------------------------------------
  // The accumulator is kept as two halves and the carry between them, so each
  // clock holds a 28-bit add. The carry is folded in at stage f.
  reg signed [MUL_P_W-1:0] pass_cos_reg;
  reg signed [MUL_P_W-1:0] pass_sin_reg;
  reg [ACC_LOW_W-1:0] acc_re_low_reg;
  reg [ACC_LOW_W-1:0] acc_im_low_reg;
  reg [ACC_HIGH_W-1:0] acc_re_high_reg;
  reg [ACC_HIGH_W-1:0] acc_im_high_reg;
  reg acc_re_carry_reg;
  reg acc_im_carry_reg;
  reg signed [ACC_W-1:0] acc_re_reg;
  reg signed [ACC_W-1:0] acc_im_reg;

  wire [ACC_W-1:0] pass_cos_wide = {{ACC_W - MUL_P_W{pass_cos_reg[MUL_P_W-1]}}, pass_cos_reg};
  wire [ACC_W-1:0] pass_sin_wide = {{ACC_W - MUL_P_W{pass_sin_reg[MUL_P_W-1]}}, pass_sin_reg};
  wire [ACC_LOW_W:0] re_low_sum = {1'b0, acc_re_low_reg} + {1'b0, pass_cos_wide[ACC_LOW_W-1:0]};
  wire [ACC_LOW_W:0] im_low_sum = {1'b0, acc_im_low_reg} + {1'b0, pass_sin_wide[ACC_LOW_W-1:0]};

  always @(posedge clk) begin
    pass_cos_reg <= pass_cos_product;
    pass_sin_reg <= pass_sin_product;
    if (run_e_reg) begin
      if (first_e_reg) begin
        acc_re_low_reg   <= pass_cos_wide[ACC_LOW_W-1:0];
        acc_im_low_reg   <= pass_sin_wide[ACC_LOW_W-1:0];
        acc_re_high_reg  <= pass_cos_wide[ACC_W-1:ACC_LOW_W];
        acc_im_high_reg  <= pass_sin_wide[ACC_W-1:ACC_LOW_W];
        acc_re_carry_reg <= 1'b0;
        acc_im_carry_reg <= 1'b0;
      end else begin
        acc_re_low_reg <= re_low_sum[ACC_LOW_W-1:0];
        acc_im_low_reg <= im_low_sum[ACC_LOW_W-1:0];
        acc_re_high_reg  <= acc_re_high_reg + pass_cos_wide[ACC_W-1:ACC_LOW_W] +
            {{ACC_HIGH_W - 1{1'b0}}, acc_re_carry_reg};
        acc_im_high_reg  <= acc_im_high_reg + pass_sin_wide[ACC_W-1:ACC_LOW_W] +
            {{ACC_HIGH_W - 1{1'b0}}, acc_im_carry_reg};
        acc_re_carry_reg <= re_low_sum[ACC_LOW_W];
        acc_im_carry_reg <= im_low_sum[ACC_LOW_W];
      end
    end
  end

  reg run_g_reg;
  reg last_g_reg;
  reg unit_g_reg;
  reg [ORDER_IDX_W-1:0] order_g_reg;
  wire g_write = run_g_reg & last_g_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_g_reg <= 1'b0;
    end else begin
      run_g_reg <= run_f_reg;
    end
  end

  always @(posedge clk) begin
    last_g_reg  <= last_f_reg;
    unit_g_reg  <= !cap_model_reg && (order_f_reg == {ORDER_IDX_W{1'b0}});
    order_g_reg <= order_f_reg;
    acc_re_reg  <= {acc_re_high_reg + {{ACC_HIGH_W - 1{1'b0}}, acc_re_carry_reg}, acc_re_low_reg};
    acc_im_reg  <= {acc_im_high_reg + {{ACC_HIGH_W - 1{1'b0}}, acc_im_carry_reg}, acc_im_low_reg};
  end

  always @(posedge clk) begin
    if (g_write) begin
      if (unit_g_reg) begin
        g_re_reg[order_g_reg] <= $signed({{GE_W - GE_FRAC - 1{1'b0}}, 1'b1, {GE_FRAC{1'b0}}});
        g_im_reg[order_g_reg] <= {GE_W{1'b0}};
      end else begin
        g_re_reg[order_g_reg] <= response_word(acc_re_reg);
        g_im_reg[order_g_reg] <= response_word(acc_im_reg);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fe_slot_use = use_5_reg;
  assign fe_mu       = mu_reg[5];
  assign fe_zeta     = zeta_reg[5];
  assign fe_lms      = lms_reg[5];
  assign fe_busy     = hold_now;

endmodule
