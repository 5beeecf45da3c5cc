// =============================================================================
// mk_guard_wdog.v : divergence watchdog, last good copy and rollback
// =============================================================================

module mk_guard_wdog (
    clk,
    rst_n,
    cfg_mode,
    cfg_wdog_mult,
    cfg_wdog_window,
    acq,
    entry,
    model_change,
    residual,
    bank_active,
    bank_a_alpha,
    bank_a_beta,
    bank_a_phi,
    bank_b_alpha,
    bank_b_beta,
    bank_b_phi,
    wd_diverge,
    wd_floor,
    gd_mu_shift,
    gd_last_good,
    gd_rollback,
    gd_rollback_alpha,
    gd_rollback_beta,
    gd_rollback_phi,
    rollback_event,
    inc_freeze
);

  `include "mk_defs.vh"

  localparam integer LEVEL_W = 24;
  localparam integer MULT_W = 8;
  localparam integer WINDOW_W = 24;
  localparam integer SHIFT_W = 3;
  localparam integer SCALED_W = LEVEL_W + MULT_W;
  localparam integer FLOOR_SHIFT = 3;
  localparam integer EVENT_W = 5;
  localparam integer PAR_VEC_W = LANES * PAR_W;

  localparam [SHIFT_W-1:0] SHIFT_MAX = 3'd7;
  localparam [EVENT_W-1:0] EVENT_CYCLES = 5'd18;
  localparam [LEVEL_W-1:0] DIVERGE_MIN = 24'd64;

  input wire clk;
  input wire rst_n;
  input wire [1:0] cfg_mode;
  input wire [MULT_W-1:0] cfg_wdog_mult;
  input wire [WINDOW_W-1:0] cfg_wdog_window;
  input wire acq;
  input wire entry;
  input wire model_change;
  input wire [LEVEL_W-1:0] residual;
  input wire bank_active;
  input wire [PAR_VEC_W-1:0] bank_a_alpha;
  input wire [PAR_VEC_W-1:0] bank_a_beta;
  input wire [PAR_VEC_W-1:0] bank_a_phi;
  input wire [PAR_VEC_W-1:0] bank_b_alpha;
  input wire [PAR_VEC_W-1:0] bank_b_beta;
  input wire [PAR_VEC_W-1:0] bank_b_phi;
  output wire wd_diverge;
  output wire [LEVEL_W-1:0] wd_floor;
  output wire [SHIFT_W-1:0] gd_mu_shift;
  output wire gd_last_good;
  output wire gd_rollback;
  output wire [PAR_VEC_W-1:0] gd_rollback_alpha;
  output wire [PAR_VEC_W-1:0] gd_rollback_beta;
  output wire [PAR_VEC_W-1:0] gd_rollback_phi;
  output wire rollback_event;
  output wire inc_freeze;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  reg  [WINDOW_W-1:0] count_reg;
  reg                 first_reg;
  reg  [ LEVEL_W-1:0] floor_reg;
  reg  [ SHIFT_W-1:0] shift_reg;

  wire                armed;
  wire                window_last;
  wire                window_end;
  wire                clean_end;
  reg                 freeze_reg;

  assign armed = !acq && (cfg_mode == MODE_AUTO) && !entry &&
      (cfg_wdog_mult != {MULT_W{1'b0}}) && (cfg_wdog_window != {WINDOW_W{1'b0}});
  // Counted from 1 for a single compare. A lowered window ends at once.
  assign window_last = armed && !first_reg && (count_reg >= cfg_wdog_window);

  // No decision in the cycle of a rollback load, so two loads never meet.
  assign window_end = window_last && !freeze_reg;

  // Divergence against the floor
  // The decision is the sign of M * floor - 16 * residual, summed as carry-save
  // rows of the partial products and the negated residual, so one carry chain
  // remains. The +1 of the negation fills the free low bit of the second row.
  localparam integer MARGIN_W = SCALED_W + 1;
  localparam integer MARGIN_ROWS = MULT_W + 1;

  wire [MARGIN_ROWS*MARGIN_W-1:0] margin_rows;
  wire [            MARGIN_W-1:0] margin_sum;
  wire [            MARGIN_W-1:0] margin_carry;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MULT_W; bit_index = bit_index + 1) begin : g_partial
      wire [ LEVEL_W-1:0] selected = floor_reg & {LEVEL_W{cfg_wdog_mult[bit_index]}};
      wire [MARGIN_W-1:0] partial = {{MARGIN_W - LEVEL_W{1'b0}}, selected} << bit_index;
      if (bit_index == 1) begin : g_round
        assign margin_rows[bit_index*MARGIN_W+:MARGIN_W] = partial | {{MARGIN_W - 1{1'b0}}, 1'b1};
      end else begin : g_plain
        assign margin_rows[bit_index*MARGIN_W+:MARGIN_W] = partial;
      end
    end
  endgenerate

  assign margin_rows[MULT_W*MARGIN_W+:MARGIN_W] =
      ~{{MARGIN_W - LEVEL_W - 4{1'b0}}, residual, 4'b0000};

  mk_gsi_csa #(
      .ROWS (MARGIN_ROWS),
      .WIDTH(MARGIN_W)
  ) u_margin (
      .s_rows (margin_rows),
      .m_sum  (margin_sum),
      .m_carry(margin_carry)
  );

  wire [MARGIN_W-1:0] floor_margin = margin_sum + margin_carry;
  wire above_floor = floor_margin[MARGIN_W-1];

  assign wd_diverge = window_end && above_floor && (residual >= DIVERGE_MIN);
  assign clean_end  = window_end && !wd_diverge;

  wire [LEVEL_W-1:0] floor_rise = floor_reg + ((residual - floor_reg) >> FLOOR_SHIFT);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {{WINDOW_W - 1{1'b0}}, 1'b1};
      first_reg <= 1'b1;
      floor_reg <= {LEVEL_W{1'b0}};
    end else if (!armed) begin
      count_reg <= {{WINDOW_W - 1{1'b0}}, 1'b1};
      first_reg <= 1'b1;
    end else if (first_reg) begin
      first_reg <= 1'b0;
      floor_reg <= residual;
    end else begin
      count_reg <= window_last ? {{WINDOW_W - 1{1'b0}}, 1'b1} : count_reg + 1'b1;
      if (clean_end) begin
        floor_reg <= (residual <= floor_reg) ? residual : floor_rise;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step backoff
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      shift_reg <= {SHIFT_W{1'b0}};
    end else if (entry) begin
      shift_reg <= {SHIFT_W{1'b0}};
    end else if (wd_diverge) begin
      if (shift_reg != SHIFT_MAX) begin
        shift_reg <= shift_reg + 1'b1;
      end
    end else if (clean_end) begin
      if (shift_reg != {SHIFT_W{1'b0}}) begin
        shift_reg <= shift_reg - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate and last good copies
  // ---------------------------------------------------------------------------
  reg                  candidate_valid_reg;
  reg                  good_valid_reg;
  reg  [PAR_VEC_W-1:0] candidate_alpha_reg;
  reg  [PAR_VEC_W-1:0] candidate_beta_reg;
  reg  [PAR_VEC_W-1:0] candidate_phi_reg;
  reg  [PAR_VEC_W-1:0] good_alpha_reg;
  reg  [PAR_VEC_W-1:0] good_beta_reg;
  reg  [PAR_VEC_W-1:0] good_phi_reg;

  wire                 capture = armed && (first_reg || clean_end);

  // The wide copies lag the valid bits by one clock, so no decision of this
  // cycle drives their enables. mk_pbank never rewrites the bank that was
  // active in the previous clock, and rollback reads the good copy one clock
  // after a divergence, which cannot follow a clean end.
  reg                  capture_reg;
  reg                  clean_end_reg;
  reg                  diverge_reg;
  reg                  bank_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_reg     <= 1'b0;
      clean_end_reg   <= 1'b0;
      diverge_reg     <= 1'b0;
      bank_active_reg <= 1'b0;
    end else begin
      capture_reg     <= capture;
      clean_end_reg   <= clean_end;
      diverge_reg     <= wd_diverge;
      bank_active_reg <= bank_active;
    end
  end

  wire [PAR_VEC_W-1:0] active_alpha = bank_active_reg ? bank_b_alpha : bank_a_alpha;
  wire [PAR_VEC_W-1:0] active_beta = bank_active_reg ? bank_b_beta : bank_a_beta;
  wire [PAR_VEC_W-1:0] active_phi = bank_active_reg ? bank_b_phi : bank_a_phi;

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid_reg <= 1'b0;
      good_valid_reg      <= 1'b0;
    end else if (model_change) begin
      candidate_valid_reg <= 1'b0;
      good_valid_reg      <= 1'b0;
    end else if (capture) begin
      candidate_valid_reg <= 1'b1;
      if (clean_end) begin
        good_valid_reg <= candidate_valid_reg;
      end
    end else if (wd_diverge) begin
      candidate_valid_reg <= good_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (capture_reg) begin
      candidate_alpha_reg <= active_alpha;
      candidate_beta_reg  <= active_beta;
      candidate_phi_reg   <= active_phi;
    end else if (diverge_reg) begin
      candidate_alpha_reg <= good_alpha_reg;
      candidate_beta_reg  <= good_beta_reg;
      candidate_phi_reg   <= good_phi_reg;
    end
    if (clean_end_reg) begin
      good_alpha_reg <= candidate_alpha_reg;
      good_beta_reg  <= candidate_beta_reg;
      good_phi_reg   <= candidate_phi_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Rollback
  // ---------------------------------------------------------------------------
  // event_reg is high exactly while event_count_reg is not zero. It is kept
  // as a flop of its own because the flag joins the block tags on their way
  // between the stages.
  reg               rollback_reg;
  reg [EVENT_W-1:0] event_count_reg;
  reg               event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rollback_reg    <= 1'b0;
      freeze_reg      <= 1'b0;
      event_count_reg <= {EVENT_W{1'b0}};
      event_reg       <= 1'b0;
    end else begin
      rollback_reg <= wd_diverge && good_valid_reg;
      freeze_reg   <= wd_diverge;
      if (wd_diverge && good_valid_reg) begin
        event_count_reg <= EVENT_CYCLES;
        event_reg       <= 1'b1;
      end else if (event_count_reg != {EVENT_W{1'b0}}) begin
        event_count_reg <= event_count_reg - 1'b1;
        event_reg       <= event_count_reg != {{(EVENT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign wd_floor          = floor_reg;
  assign gd_mu_shift       = shift_reg;
  assign gd_last_good      = good_valid_reg;
  assign gd_rollback       = rollback_reg;
  assign gd_rollback_alpha = good_alpha_reg;
  assign gd_rollback_beta  = good_beta_reg;
  assign gd_rollback_phi   = good_phi_reg;
  assign rollback_event    = event_reg;
  assign inc_freeze        = freeze_reg;

endmodule
