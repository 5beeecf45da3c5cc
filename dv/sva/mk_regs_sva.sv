// =============================================================================
// mk_regs_sva.sv : APB4 response and command pulse checks
// =============================================================================

module mk_regs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic [31:0] s_apb_prdata,
    input logic [31:0] read_data,
    input logic        cmd_commit,
    input logic        cmd_discard,
    input logic        cmd_ovr_clear,
    input logic        irq,
    input logic        inc_acquire,
    input logic        ref_error,
    input logic        ref_error_reg,
    input logic [ 8:0] irq_status_reg,
    input logic [17:0] mu_reg,
    input logic [17:0] trim_amp_reg
);

  `include "mk_defs.vh"

  // Largest legal merged words
  localparam logic [31:0] MU_LIMIT = 32'h0001_FFFF;
  localparam logic [31:0] TRIM_AMP_LIMIT = 32'h0001_45A2;

  logic access;
  assign access = s_apb_psel && s_apb_penable;

  // No wait state out of reset
  a_ready :
  assert property (@(posedge clk) rst_n |-> s_apb_pready);

  // Error and read data only in an access phase
  a_error_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access);

  a_rdata_access :
  assert property (@(posedge clk) disable iff (!rst_n) (s_apb_prdata != 32'd0) |-> access && !s_apb_pwrite);

  // Read data of the access phase is the selection of the cycle before it,
  // the setup phase or, for a transfer held in reset, the last reset cycle
  a_rdata_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access && !s_apb_pwrite |-> s_apb_prdata == $past(
      read_data
  ));

  // Command pulses last one cycle and follow a write access
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_commit |=> !cmd_commit);

  a_discard_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_discard |=> !cmd_discard);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ovr_clear |=> !cmd_ovr_clear);

  a_commit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_commit |-> $past(
      access && s_apb_pwrite && !s_apb_pslverr
  ));

  // The acquisition interrupt sets only on an entry
  a_acquire_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && irq_status_reg[7] && !$past(
      irq_status_reg[7]
  ) |-> $past(
      inc_acquire
  ));

  // The reference error interrupt sets only on a rise of the error
  a_ref_error_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && irq_status_reg[8] && !$past(
      irq_status_reg[8]
  ) |-> $past(
      ref_error && !ref_error_reg
  ));

  // ---------------------------------------------------------------------------
  // Register write limits
  // ---------------------------------------------------------------------------
  logic [31:0] strobe_mask;
  logic [31:0] mu_merged;
  logic [31:0] trim_amp_merged;
  logic        mu_write;
  logic        trim_amp_write;

  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign mu_merged = ({14'd0, mu_reg} & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  assign trim_amp_merged = ({14'd0, trim_amp_reg} & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  assign mu_write = access && s_apb_pwrite && (s_apb_paddr[11:2] == REG_MU[11:2]);
  assign trim_amp_write = access && s_apb_pwrite && (s_apb_paddr[11:2] == REG_TRIM_AMP[11:2]);

  // A write beyond the limit is refused and changes nothing
  a_mu_refused :
  assert property (@(posedge clk) disable iff (!rst_n) mu_write && (mu_merged > MU_LIMIT) |->
      s_apb_pslverr ##1 $stable(
      mu_reg
  ));

  a_trim_amp_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      trim_amp_write && (trim_amp_merged > TRIM_AMP_LIMIT) |->
      s_apb_pslverr ##1 $stable(
      trim_amp_reg
  ));

  // A write within the limit is taken as merged
  a_mu_taken :
  assert property (@(posedge clk) disable iff (!rst_n) mu_write && (mu_merged <= MU_LIMIT) |->
      !s_apb_pslverr ##1 mu_reg == $past(
      mu_merged[17:0]
  ));

  a_trim_amp_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      trim_amp_write && (trim_amp_merged <= TRIM_AMP_LIMIT) |->
      !s_apb_pslverr ##1 trim_amp_reg == $past(
      trim_amp_merged[17:0]
  ));

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !irq);

endmodule

bind mk_regs mk_regs_sva u_mk_regs_sva (.*);
