// =============================================================================
// tb_ref_probe.sv : reference terms at their 23-bit limit
// =============================================================================

module tb_ref_probe (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] fe_slot_use,
    input logic [275:0] fe_slot_u
);

  import tb_pkg::*;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 3; s++) begin
        if (fe_slot_use[s]) begin
          for (int l = 0; l < 4; l++) begin
            if (fe_slot_u[(4*s+l)*23+:23] == 23'h3F_FFFF) ref_term_high[l]++;
            if (fe_slot_u[(4*s+l)*23+:23] == 23'h40_0000) ref_term_low[l]++;
          end
        end
      end
    end
  end

endmodule

// Bound by module name, so that no instance path of mk_top is needed
bind mk_farrow_est tb_ref_probe u_tb_ref_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .fe_slot_use(fe_slot_use),
    .fe_slot_u  (fe_slot_u)
);
