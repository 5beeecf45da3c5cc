// =============================================================================
// mk_ingest.v : lane alignment, zeroing, tags and reserved export
// =============================================================================

module mk_ingest (
    clk,
    rst_n,
    s_adc_data,
    s_adc_ovr,
    s_adc_valid,
    cfg_lane_delay,
    cfg_iter,
    cfg_form,
    bank_active,
    bank_model,
    sched_res_mask,
    sched_slot_valid,
    sched_slot_lane,
    sched_slot_phase,
    sched_ref_error,
    ovr_clear,
    m_code_data,
    m_code_tag,
    res_slot_valid,
    res_slot_lane,
    res_slot_code,
    res_slot_phase,
    res_slot_ovr,
    res_slot_ovr_prev,
    res_ref_error,
    res_blk_valid,
    res_ovr_vec,
    ovr_sticky
);

  `include "mk_defs.vh"

  localparam integer DELAY_W = 2;
  localparam integer MAX_DELAY = 3;

  input wire clk;
  input wire rst_n;
  input wire [LANES*ADC_W-1:0] s_adc_data;
  input wire [LANES-1:0] s_adc_ovr;
  input wire s_adc_valid;
  input wire [LANES*DELAY_W-1:0] cfg_lane_delay;
  input wire [TAG_ITER_W-1:0] cfg_iter;
  input wire cfg_form;
  input wire bank_active;
  input wire bank_model;
  input wire [LANES-1:0] sched_res_mask;
  input wire [MAX_RESERVED-1:0] sched_slot_valid;
  input wire [MAX_RESERVED*LANE_IDX_W-1:0] sched_slot_lane;
  input wire [MAX_RESERVED*PHASE_W-1:0] sched_slot_phase;
  input wire sched_ref_error;
  input wire ovr_clear;
  output wire [LANES*ADC_W-1:0] m_code_data;
  output wire [TAG_W-1:0] m_code_tag;
  output wire [MAX_RESERVED-1:0] res_slot_valid;
  output wire [MAX_RESERVED*LANE_IDX_W-1:0] res_slot_lane;
  output wire [MAX_RESERVED*ADC_W-1:0] res_slot_code;
  output wire [MAX_RESERVED*PHASE_W-1:0] res_slot_phase;
  output wire [MAX_RESERVED-1:0] res_slot_ovr;
  output wire [MAX_RESERVED-1:0] res_slot_ovr_prev;
  output wire res_ref_error;
  output wire res_blk_valid;
  output wire [LANES-1:0] res_ovr_vec;
  output wire [LANES-1:0] ovr_sticky;

  // ---------------------------------------------------------------------------
  // Lane delay lines
  // ---------------------------------------------------------------------------
  reg [LANES*ADC_W-1:0] code_d1_reg;
  reg [LANES*ADC_W-1:0] code_d2_reg;
  reg [LANES*ADC_W-1:0] code_d3_reg;
  reg [      LANES-1:0] ovr_d1_reg;
  reg [      LANES-1:0] ovr_d2_reg;
  reg [      LANES-1:0] ovr_d3_reg;
  reg [  MAX_DELAY-1:0] valid_dly_reg;

  always @(posedge clk) begin
    code_d1_reg <= s_adc_data;
    code_d2_reg <= code_d1_reg;
    code_d3_reg <= code_d2_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ovr_d1_reg    <= {LANES{1'b0}};
      ovr_d2_reg    <= {LANES{1'b0}};
      ovr_d3_reg    <= {LANES{1'b0}};
      valid_dly_reg <= {MAX_DELAY{1'b0}};
    end else begin
      ovr_d1_reg    <= s_adc_ovr;
      ovr_d2_reg    <= ovr_d1_reg;
      ovr_d3_reg    <= ovr_d2_reg;
      valid_dly_reg <= {valid_dly_reg[MAX_DELAY-2:0], s_adc_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Aligned block
  // ---------------------------------------------------------------------------
  wire [LANES*ADC_W-1:0] align_code;
  wire [      LANES-1:0] align_ovr;
  wire [      LANES-1:0] align_lane_valid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_align
      wire [DELAY_W-1:0] delay = cfg_lane_delay[lane*DELAY_W+:DELAY_W];
      reg  [  ADC_W-1:0] code;
      reg                ovr;
      reg                valid;

      always @(*) begin
        case (delay)
          2'd0: begin
            code  = s_adc_data[lane*ADC_W+:ADC_W];
            ovr   = s_adc_ovr[lane];
            valid = s_adc_valid;
          end
          2'd1: begin
            code  = code_d1_reg[lane*ADC_W+:ADC_W];
            ovr   = ovr_d1_reg[lane];
            valid = valid_dly_reg[0];
          end
          2'd2: begin
            code  = code_d2_reg[lane*ADC_W+:ADC_W];
            ovr   = ovr_d2_reg[lane];
            valid = valid_dly_reg[1];
          end
          default: begin
            code  = code_d3_reg[lane*ADC_W+:ADC_W];
            ovr   = ovr_d3_reg[lane];
            valid = valid_dly_reg[2];
          end
        endcase
      end

      assign align_code[lane*ADC_W+:ADC_W] = code;
      assign align_ovr[lane]               = ovr;
      assign align_lane_valid[lane]        = valid;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: aligned block and its tag fields
  // ---------------------------------------------------------------------------
  reg [            LANES*ADC_W-1:0] code1_reg;
  reg [                  LANES-1:0] ovr1_reg;
  reg                               valid1_reg;
  reg [                  LANES-1:0] res1_reg;
  reg                               bank1_reg;
  reg                               model1_reg;
  reg                               form1_reg;
  reg [             TAG_ITER_W-1:0] iter1_reg;
  reg [           MAX_RESERVED-1:0] slot_valid1_reg;
  reg                               ref_error1_reg;
  reg [MAX_RESERVED*LANE_IDX_W-1:0] slot_lane1_reg;
  reg [   MAX_RESERVED*PHASE_W-1:0] slot_phase1_reg;

  always @(posedge clk) begin
    code1_reg       <= align_code;
    slot_lane1_reg  <= sched_slot_lane;
    slot_phase1_reg <= sched_slot_phase;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ovr1_reg        <= {LANES{1'b0}};
      valid1_reg      <= 1'b0;
      res1_reg        <= {LANES{1'b0}};
      bank1_reg       <= 1'b0;
      model1_reg      <= 1'b0;
      form1_reg       <= 1'b0;
      iter1_reg       <= {TAG_ITER_W{1'b0}};
      slot_valid1_reg <= {MAX_RESERVED{1'b0}};
      ref_error1_reg  <= 1'b0;
    end else begin
      ovr1_reg        <= align_ovr;
      valid1_reg      <= &align_lane_valid;
      res1_reg        <= sched_res_mask;
      bank1_reg       <= bank_active;
      model1_reg      <= bank_model;
      form1_reg       <= cfg_form;
      iter1_reg       <= cfg_iter;
      slot_valid1_reg <= sched_slot_valid;
      ref_error1_reg  <= sched_ref_error;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: zeroed codes, tag and reserved export
  // ---------------------------------------------------------------------------
  reg  [            LANES*ADC_W-1:0] code2_reg;
  reg  [                  TAG_W-1:0] tag2_reg;
  reg  [           MAX_RESERVED-1:0] slot_valid2_reg;
  reg  [MAX_RESERVED*LANE_IDX_W-1:0] slot_lane2_reg;
  reg  [     MAX_RESERVED*ADC_W-1:0] slot_code2_reg;
  reg  [   MAX_RESERVED*PHASE_W-1:0] slot_phase2_reg;
  reg  [           MAX_RESERVED-1:0] slot_ovr2_reg;
  reg  [           MAX_RESERVED-1:0] slot_ovr_prev2_reg;
  reg                                ref_error2_reg;
  reg                                blk_valid2_reg;
  reg  [                  LANES-1:0] ovr2_reg;
  reg  [                  LANES-1:0] sticky_reg;

  wire [            LANES*ADC_W-1:0] code_keep;
  wire [                  TAG_W-1:0] tag_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_zero
      assign code_keep[lane*ADC_W+:ADC_W] =
          (valid1_reg & ~res1_reg[lane]) ? code1_reg[lane*ADC_W+:ADC_W] : {ADC_W{1'b0}};
    end
  endgenerate

  assign tag_next[TAG_VALID]                = valid1_reg;
  assign tag_next[TAG_BANK]                 = bank1_reg;
  assign tag_next[TAG_MODEL]                = model1_reg;
  assign tag_next[TAG_FORM]                 = form1_reg;
  assign tag_next[TAG_ITER_LSB+:TAG_ITER_W] = iter1_reg;
  assign tag_next[TAG_WINV]                 = 1'b0;
  assign tag_next[TAG_EVT_LSB+:TAG_EVT_W]   = {TAG_EVT_W{1'b0}};
  assign tag_next[TAG_RES_LSB+:LANES]       = res1_reg;
  assign tag_next[TAG_CLIP_LSB+:LANES]      = ovr1_reg;

  // Slot lanes select the raw code and the over-range bits around it. Lane 0
  // looks back at lane 15 of the previous aligned block, held in ovr2_reg.
  wire [MAX_RESERVED*ADC_W-1:0] slot_code_next;
  wire [      MAX_RESERVED-1:0] slot_ovr_next;
  wire [      MAX_RESERVED-1:0] slot_ovr_prev_next;
  wire [             LANES-1:0] ovr_chain = {ovr1_reg[LANES-2:0], ovr2_reg[LANES-1]};

  genvar slot;
  generate
    for (slot = 0; slot < MAX_RESERVED; slot = slot + 1) begin : g_slot
      wire [LANE_IDX_W-1:0] sel = slot_lane1_reg[slot*LANE_IDX_W+:LANE_IDX_W];

      assign slot_code_next[slot*ADC_W+:ADC_W] = code1_reg[sel*ADC_W+:ADC_W];
      assign slot_ovr_next[slot]               = ovr1_reg[sel];
      assign slot_ovr_prev_next[slot]          = ovr_chain[sel];
    end
  endgenerate

  always @(posedge clk) begin
    slot_lane2_reg  <= slot_lane1_reg;
    slot_code2_reg  <= slot_code_next;
    slot_phase2_reg <= slot_phase1_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      code2_reg          <= {LANES * ADC_W{1'b0}};
      tag2_reg           <= {TAG_W{1'b0}};
      slot_valid2_reg    <= {MAX_RESERVED{1'b0}};
      slot_ovr2_reg      <= {MAX_RESERVED{1'b0}};
      slot_ovr_prev2_reg <= {MAX_RESERVED{1'b0}};
      ref_error2_reg     <= 1'b0;
      blk_valid2_reg     <= 1'b0;
      ovr2_reg           <= {LANES{1'b0}};
    end else begin
      code2_reg          <= code_keep;
      tag2_reg           <= tag_next;
      slot_valid2_reg    <= slot_valid1_reg;
      slot_ovr2_reg      <= slot_ovr_next;
      slot_ovr_prev2_reg <= slot_ovr_prev_next;
      ref_error2_reg     <= ref_error1_reg;
      blk_valid2_reg     <= valid1_reg;
      ovr2_reg           <= ovr1_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky over-range status
  // ---------------------------------------------------------------------------
  // The block sets the status as it leaves, and a set in the clearing cycle
  // wins over the clear.
  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg <= {LANES{1'b0}};
    end else begin
      sticky_reg <= (ovr_clear ? {LANES{1'b0}} : sticky_reg)
                    | (blk_valid2_reg ? ovr2_reg : {LANES{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign m_code_data       = code2_reg;
  assign m_code_tag        = tag2_reg;
  assign res_slot_valid    = slot_valid2_reg;
  assign res_slot_lane     = slot_lane2_reg;
  assign res_slot_code     = slot_code2_reg;
  assign res_slot_phase    = slot_phase2_reg;
  assign res_slot_ovr      = slot_ovr2_reg;
  assign res_slot_ovr_prev = slot_ovr_prev2_reg;
  assign res_ref_error     = ref_error2_reg;
  assign res_blk_valid     = blk_valid2_reg;
  assign res_ovr_vec       = ovr2_reg;
  assign ovr_sticky        = sticky_reg;

endmodule
