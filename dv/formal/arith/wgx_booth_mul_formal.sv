// ---------------------------------------------------------------------------
// wgx_booth_mul_formal.sv  Booth multiply-add against the plain product
// ---------------------------------------------------------------------------

module wgx_booth_mul_formal (
    input logic signed [ 7:0] i_a,
    input logic signed [ 5:0] i_b,
    input logic signed [13:0] i_addend,
    input logic signed [ 6:0] i_wide_a,
    input logic        [ 4:0] i_wide_b,
    input logic signed [15:0] i_wide_addend
);

  // The first instance has a signed b and a product word of exactly its
  // width, the second an unsigned b and a word wider than its product.
  localparam int P_W = 14;
  localparam int WIDE_P_W = 16;

  logic [     P_W-1:0] sum;
  logic [     P_W-1:0] carry;
  logic [WIDE_P_W-1:0] wide_sum;
  logic [WIDE_P_W-1:0] wide_carry;

  wgx_booth_mul #(
      .A_W(8),
      .B_W(6),
      .P_W(P_W)
  ) u_mul (
      .i_a     (i_a),
      .i_b     (i_b),
      .i_addend(i_addend),
      .o_sum   (sum),
      .o_carry (carry)
  );

  wgx_booth_mul #(
      .A_W     (7),
      .B_W     (5),
      .P_W     (WIDE_P_W),
      .B_SIGNED(1'b0)
  ) u_wide (
      .i_a     (i_wide_a),
      .i_b     (i_wide_b),
      .i_addend(i_wide_addend),
      .o_sum   (wide_sum),
      .o_carry (wide_carry)
  );

  always_comb begin
    assert (sum + carry == P_W'(P_W'(i_a) * P_W'(i_b) + i_addend));
    assert (wide_sum + wide_carry ==
            WIDE_P_W'(WIDE_P_W'(i_wide_a) * $signed({1'b0, i_wide_b}) + i_wide_addend));
  end

endmodule
