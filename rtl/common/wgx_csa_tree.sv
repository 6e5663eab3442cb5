// ---------------------------------------------------------------------------
// wgx_csa_tree.sv  Carry-save tree of full-adder levels
// ---------------------------------------------------------------------------

module wgx_csa_tree #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 16
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] i_rows,
    output logic [WIDTH-1:0]            o_sum,
    output logic [WIDTH-1:0]            o_carry
);

  // Rows left after a number of 3:2 levels
  // Not counted: constant functions, run at elaboration only
  // verilator coverage_off
  function automatic int rows_after(input int levels);
    int count = ROWS;
    for (int l = 0; l < levels; l++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int level_count();
    int levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction
  // verilator coverage_on

  localparam int LEVELS = level_count();

  // -------------------------------------------------------------------------
  // Levels
  // -------------------------------------------------------------------------
  // Each level adds its rows in groups of three from the lowest index. The
  // one or two rows left over move up to the end of the next level, so rows
  // that arrive late should be placed last.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int COUNT = rows_after(l);
    logic [COUNT-1:0][WIDTH-1:0] rows;

    if (l == 0) begin : g_input
      assign rows = i_rows;
    end else begin : g_adders
      localparam int LAST_COUNT = rows_after(l - 1);
      localparam int GROUPS = LAST_COUNT / 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        logic [WIDTH-1:0] majority;

        assign a           = g_level[l-1].rows[3*g];
        assign b           = g_level[l-1].rows[3*g+1];
        assign c           = g_level[l-1].rows[3*g+2];
        assign majority    = (a & b) | (a & c) | (b & c);
        assign rows[2*g]   = a ^ b ^ c;
        assign rows[2*g+1] = majority << 1;
      end

      for (genvar r = 3 * GROUPS; r < LAST_COUNT; r++) begin : g_pass
        assign rows[r-GROUPS] = g_level[l-1].rows[r];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  if (ROWS == 1) begin : g_single
    assign o_sum   = g_level[LEVELS].rows[0];
    assign o_carry = '0;
  end else begin : g_pair
    assign o_sum   = g_level[LEVELS].rows[0];
    assign o_carry = g_level[LEVELS].rows[1];
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (ROWS < 1 || WIDTH < 1) begin : g_bad_size
    $error("wgx_csa_tree: ROWS %0d and WIDTH %0d must be at least 1", ROWS, WIDTH);
  end

  // Not counted: assertion reference and X guard, never run without X
  // verilator coverage_off
  function automatic logic [WIDTH-1:0] row_total(input logic [ROWS-1:0][WIDTH-1:0] terms);
    logic [WIDTH-1:0] total = '0;
    for (int r = 0; r < ROWS; r++) total += terms[r];
    return total;
  endfunction

  always_comb begin
    if ((^i_rows) !== 1'bx) begin
      assert final (o_sum + o_carry == row_total(i_rows));
    end
  end
  // verilator coverage_on

endmodule
