// =============================================================================
// mk_nlms_mul.v : signed product with an optional addend
// =============================================================================

module mk_nlms_mul #(
    parameter integer A_W      = 8,
    parameter integer B_W      = 8,
    parameter integer B_SIGNED = 1,
    parameter integer NEGATE   = 0,
    parameter integer ADDEND   = 0,
    parameter integer WIDTH    = 16
) (
    input  wire [  A_W-1:0] s_a,
    input  wire [  B_W-1:0] s_b,
    /* verilator lint_off UNUSEDSIGNAL */
    // Not read without ADDEND
    input  wire [WIDTH-1:0] s_add,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [WIDTH-1:0] m_product
);

  // m_product = s_add + a*b, or s_add - a*b with NEGATE, modulo 2^WIDTH.
  // s_add is a row of the carry-save tree only when ADDEND is set.
  localparam integer PRODUCT_ROWS = B_W + 1 + NEGATE;
  localparam integer ROWS = PRODUCT_ROWS + ADDEND;

  wire [PRODUCT_ROWS*WIDTH-1:0] product_rows;
  wire [        ROWS*WIDTH-1:0] rows;

  mk_nlms_rows #(
      .A_W     (A_W),
      .B_W     (B_W),
      .B_SIGNED(B_SIGNED),
      .NEGATE  (NEGATE),
      .SHIFT   (0),
      .WIDTH   (WIDTH)
  ) u_rows (
      .s_a   (s_a),
      .s_b   (s_b),
      .m_rows(product_rows)
  );

  generate
    if (ADDEND != 0) begin : g_addend
      assign rows = {s_add, product_rows};
    end else begin : g_product
      assign rows = product_rows;
    end
  endgenerate

  mk_nlms_sum #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_sum (
      .s_rows(rows),
      .m_sum (m_product)
  );

endmodule
