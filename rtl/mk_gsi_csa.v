// =============================================================================
// mk_gsi_csa.v : carry-save reduction of many rows to two
// =============================================================================

module mk_gsi_csa #(
    parameter integer ROWS  = 3,
    parameter integer WIDTH = 8
) (
    input  wire [ROWS*WIDTH-1:0] s_rows,
    output wire [     WIDTH-1:0] m_sum,
    output wire [     WIDTH-1:0] m_carry
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  function integer rows_after;
    input integer count;
    input integer levels;
    integer step;
    begin
      rows_after = count;
      for (step = 0; step < levels; step = step + 1) begin
        if (rows_after > 2) rows_after = 2 * (rows_after / 3) + rows_after % 3;
      end
    end
  endfunction

  function integer level_count;
    input integer count;
    integer step;
    begin
      level_count = 0;
      for (step = 0; step < 64; step = step + 1) begin
        if (rows_after(count, step) > 2) level_count = step + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_count(ROWS);
  localparam integer LAST_ROWS = rows_after(ROWS, LEVELS);

  // ---------------------------------------------------------------------------
  // 3:2 levels
  // ---------------------------------------------------------------------------
  genvar level;
  genvar group;
  genvar rest;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = rows_after(ROWS, level);
      wire [COUNT*WIDTH-1:0] rows;

      if (level == 0) begin : g_first
        assign rows = s_rows;
      end else begin : g_reduce
        localparam integer PREVIOUS = rows_after(ROWS, level - 1);
        localparam integer GROUPS = PREVIOUS / 3;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [WIDTH-1:0] a = g_level[level-1].rows[(3*group)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = g_level[level-1].rows[(3*group+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = g_level[level-1].rows[(3*group+2)*WIDTH+:WIDTH];
          wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
              (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);

          assign rows[(2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
          assign rows[(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end

        for (rest = 0; rest < PREVIOUS % 3; rest = rest + 1) begin : g_pass
          assign rows[(2*GROUPS+rest)*WIDTH+:WIDTH] =
              g_level[level-1].rows[(3*GROUPS+rest)*WIDTH+:WIDTH];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Outputs
    // -------------------------------------------------------------------------
    assign m_sum = g_level[LEVELS].rows[0+:WIDTH];
    if (LAST_ROWS > 1) begin : g_carry
      assign m_carry = g_level[LEVELS].rows[WIDTH+:WIDTH];
    end else begin : g_no_carry
      assign m_carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
