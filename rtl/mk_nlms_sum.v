// =============================================================================
// mk_nlms_sum.v : sum of rows by carry-save tree and one adder
// =============================================================================

module mk_nlms_sum #(
    parameter integer ROWS  = 3,
    parameter integer WIDTH = 8
) (
    input  wire [ROWS*WIDTH-1:0] s_rows,
    output wire [     WIDTH-1:0] m_sum
);

  wire [WIDTH-1:0] sum;
  wire [WIDTH-1:0] carry;

  mk_gsi_csa #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_csa (
      .s_rows (s_rows),
      .m_sum  (sum),
      .m_carry(carry)
  );

  assign m_sum = sum + carry;

endmodule
