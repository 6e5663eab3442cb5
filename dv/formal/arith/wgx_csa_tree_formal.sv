// ---------------------------------------------------------------------------
// wgx_csa_tree_formal.sv  Carry-save tree against the plain sum
// ---------------------------------------------------------------------------

module wgx_csa_tree_formal (
    input logic [4:0][7:0] i_rows,
    input logic [1:0][7:0] i_pair,
    input logic [0:0][7:0] i_single
);

  localparam int WIDTH = 8;

  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry;
  logic [WIDTH-1:0] pair_sum;
  logic [WIDTH-1:0] pair_carry;
  logic [WIDTH-1:0] single_sum;
  logic [WIDTH-1:0] single_carry;

  wgx_csa_tree #(
      .ROWS (5),
      .WIDTH(WIDTH)
  ) u_tree (
      .i_rows (i_rows),
      .o_sum  (sum),
      .o_carry(carry)
  );

  wgx_csa_tree #(
      .ROWS (2),
      .WIDTH(WIDTH)
  ) u_pair (
      .i_rows (i_pair),
      .o_sum  (pair_sum),
      .o_carry(pair_carry)
  );

  wgx_csa_tree #(
      .ROWS (1),
      .WIDTH(WIDTH)
  ) u_single (
      .i_rows (i_single),
      .o_sum  (single_sum),
      .o_carry(single_carry)
  );

  always_comb begin
    assert (sum + carry == i_rows[0] + i_rows[1] + i_rows[2] + i_rows[3] + i_rows[4]);
    assert (pair_sum + pair_carry == i_pair[0] + i_pair[1]);
    assert (single_sum + single_carry == i_single[0]);
  end

endmodule
