// ---------------------------------------------------------------------------
// wgx_add_clip.sv  Carry-select sum of a pair, shifted and saturated
// ---------------------------------------------------------------------------

module wgx_add_clip #(
    parameter int WIDTH = 24,
    parameter int SHIFT = 8,
    parameter int OUT_W = 10,
    parameter int LOW_W = SHIFT + OUT_W / 2 - 1
) (
    input  logic        [WIDTH-1:0] i_sum,
    input  logic        [WIDTH-1:0] i_carry,
    output logic signed [OUT_W-1:0] o_value
);

  // The high half is added for both carries and each result checked for
  // range before the low carry picks one, so only a select follows the low
  // adder.

  localparam int HIGH_W = WIDTH - LOW_W;
  localparam int TOP = SHIFT + OUT_W - 1;
  localparam int CHECK_W = WIDTH - TOP;
  localparam int OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_W - 1));

  logic [LOW_W:0]             low;
  logic [    1:0][HIGH_W-1:0] high;
  logic [    1:0][ OUT_W-1:0] result;

  wgx_add_fast #(
      .WIDTH(LOW_W + 1)
  ) u_low (
      .i_a    ({1'b0, i_sum[LOW_W-1:0]}),
      .i_b    ({1'b0, i_carry[LOW_W-1:0]}),
      .i_carry(1'b0),
      .o_sum  (low)
  );

  for (genvar c = 0; c < 2; c++) begin : g_high
    wgx_add_fast #(
        .WIDTH(HIGH_W)
    ) u_high (
        .i_a    (i_sum[WIDTH-1:LOW_W]),
        .i_b    (i_carry[WIDTH-1:LOW_W]),
        .i_carry(c == 1),
        .o_sum  (high[c])
    );

    always_comb begin
      if (&high[c][HIGH_W-1-:CHECK_W] | ~|high[c][HIGH_W-1-:CHECK_W]) begin
        result[c] = {high[c][TOP-LOW_W:0], low[LOW_W-1:SHIFT]};
      end else begin
        result[c] = high[c][HIGH_W-1] ? OUT_W'(OUT_MIN) : OUT_W'(OUT_MAX);
      end
    end
  end

  assign o_value = result[low[LOW_W]];

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (LOW_W <= SHIFT || LOW_W > TOP || TOP >= WIDTH) begin : g_bad_split
    $error(
        "wgx_add_clip: LOW_W %0d must lie above SHIFT %0d and below the sign of the result",
        LOW_W,
        SHIFT
    );
  end

  // Not counted: assertion reference and X guard, never run without X
  // verilator coverage_off
  function automatic logic signed [OUT_W-1:0] clip(input logic [WIDTH-1:0] total);
    logic signed [WIDTH-1:0] shifted;
    shifted = $signed(total) >>> SHIFT;
    if (shifted > WIDTH'(OUT_MAX)) return OUT_W'(OUT_MAX);
    if (shifted < WIDTH'(OUT_MIN)) return OUT_W'(OUT_MIN);
    return OUT_W'(shifted);
  endfunction

  always_comb begin
    if ((^{i_sum, i_carry}) !== 1'bx) begin
      assert final (o_value == clip(i_sum + i_carry));
    end
  end
  // verilator coverage_on

endmodule
