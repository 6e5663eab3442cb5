// ---------------------------------------------------------------------------
// wgx_add_fast.sv  Kogge-Stone adder with carry in
// ---------------------------------------------------------------------------

module wgx_add_fast #(
    parameter int WIDTH = 16
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum
);

  if (WIDTH == 1) begin : g_bit
    assign o_sum = i_a ^ i_b ^ i_carry;
  end else begin : g_prefix
    // The top bit never passes a carry on, so the prefix network spans the
    // WIDTH - 1 bits below it.
    localparam int SPAN_W = WIDTH - 1;
    localparam int LEVELS = SPAN_W > 1 ? $clog2(SPAN_W) : 1;

    logic [WIDTH-1:0] half_sum;
    logic [LEVELS:0][SPAN_W-1:0] carry_generate;
    logic [LEVELS-1:0][SPAN_W-1:0] carry_propagate;

    // -----------------------------------------------------------------------
    // Bit generate and propagate
    // -----------------------------------------------------------------------
    assign half_sum = i_a ^ i_b;
    assign carry_propagate[0] = half_sum[SPAN_W-1:0];
    assign carry_generate[0] = (i_a[SPAN_W-1:0] & i_b[SPAN_W-1:0]) | SPAN_W'(half_sum[0] & i_carry);

    // -----------------------------------------------------------------------
    // Prefix levels
    // -----------------------------------------------------------------------
    for (genvar l = 1; l <= LEVELS; l++) begin : g_level
      localparam int SPAN = 1 << (l - 1);

      assign carry_generate[l] = carry_generate[l-1] |
          (carry_propagate[l-1] & (carry_generate[l-1] << SPAN));

      if (l < LEVELS) begin : g_propagate
        assign carry_propagate[l] = carry_propagate[l-1] & (carry_propagate[l-1] << SPAN);
      end
    end

    // -----------------------------------------------------------------------
    // Sum
    // -----------------------------------------------------------------------
    assign o_sum = half_sum ^ {carry_generate[LEVELS], i_carry};
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_bad_size
    $error("wgx_add_fast: WIDTH %0d must be at least 1", WIDTH);
  end

  // Not counted: assertion reference and X guard, never run without X
  // verilator coverage_off
  always_comb begin
    if ((^{i_a, i_b, i_carry}) !== 1'bx) begin
      assert final (o_sum == i_a + i_b + WIDTH'(i_carry));
    end
  end
  // verilator coverage_on

endmodule
