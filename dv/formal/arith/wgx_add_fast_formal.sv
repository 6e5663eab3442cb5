// ---------------------------------------------------------------------------
// wgx_add_fast_formal.sv  Prefix adder against the plain sum
// ---------------------------------------------------------------------------

module wgx_add_fast_formal (
    input logic [15:0] i_a,
    input logic [15:0] i_b,
    input logic        i_carry
);

  localparam int WIDTH = 16;

  logic [WIDTH-1:0] sum;

  wgx_add_fast #(
      .WIDTH(WIDTH)
  ) u_adder (
      .i_a    (i_a),
      .i_b    (i_b),
      .i_carry(i_carry),
      .o_sum  (sum)
  );

  always_comb begin
    assert (sum == i_a + i_b + WIDTH'(i_carry));
  end

endmodule
