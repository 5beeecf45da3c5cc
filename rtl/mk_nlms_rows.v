// =============================================================================
// mk_nlms_rows.v : partial-product rows of a signed product
// =============================================================================

module mk_nlms_rows #(
    parameter integer A_W      = 8,
    parameter integer B_W      = 8,
    parameter integer B_SIGNED = 1,
    parameter integer NEGATE   = 0,
    parameter integer SHIFT    = 0,
    parameter integer WIDTH    = 16
) (
    input  wire [                 A_W-1:0] s_a,
    input  wire [                 B_W-1:0] s_b,
    output wire [(B_W+1+NEGATE)*WIDTH-1:0] m_rows
);

  // The rows add up to a*b*2^SHIFT, or to -a*b*2^SHIFT with NEGATE, modulo
  // 2^WIDTH. s_a is signed, s_b signed when B_SIGNED is set. The negative
  // top row of a signed s_b is its inverse plus one, the one being the
  // correction row, and -a is the inverse of a plus one, which adds the extra
  // row b with NEGATE.
  localparam integer ROWS = B_W + 1 + NEGATE;

  wire [WIDTH-1:0] a_wide = {{WIDTH - A_W{s_a[A_W-1]}}, s_a};
  wire [WIDTH-1:0] multiplicand = (NEGATE != 0) ? ~a_wide : a_wide;
  wire top_negative = (B_SIGNED != 0) && s_b[B_W-1];

  genvar row;
  generate
    for (row = 0; row < B_W; row = row + 1) begin : g_row
      wire [WIDTH-1:0] shifted = multiplicand << (row + SHIFT);

      if ((row == B_W - 1) && (B_SIGNED != 0)) begin : g_top
        assign m_rows[row*WIDTH+:WIDTH] = s_b[row] ? ~shifted : {WIDTH{1'b0}};
      end else begin : g_plain
        assign m_rows[row*WIDTH+:WIDTH] = s_b[row] ? shifted : {WIDTH{1'b0}};
      end
    end
  endgenerate

  assign m_rows[B_W*WIDTH+:WIDTH] = {{WIDTH - 1{1'b0}}, top_negative};

  generate
    if (NEGATE != 0) begin : g_negate
      wire [WIDTH-1:0] b_wide;

      if (B_SIGNED != 0) begin : g_signed
        assign b_wide = {{WIDTH - B_W{s_b[B_W-1]}}, s_b};
      end else begin : g_unsigned
        assign b_wide = {{WIDTH - B_W{1'b0}}, s_b};
      end

      assign m_rows[(ROWS-1)*WIDTH+:WIDTH] = b_wide << SHIFT;
    end
  endgenerate

endmodule
