// ---------------------------------------------------------------------------
// wgx_timing_fit_mac.sv  One-cycle multiply-add of the zero-phase fit
// ---------------------------------------------------------------------------

module wgx_timing_fit_mac #(
    parameter int A_W = 8,
    parameter int B_W = 8,
    parameter int P_W = 16
) (
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    input  logic signed [P_W-1:0] i_addend,
    output logic signed [P_W-1:0] o_total
);

  logic [P_W-1:0] sum;
  logic [P_W-1:0] carry;
  logic [P_W-1:0] total;

  // Booth rows in carry-save form
  wgx_booth_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .P_W(P_W)
  ) u_mul (
      .i_a     (i_a),
      .i_b     (i_b),
      .i_addend(i_addend),
      .o_sum   (sum),
      .o_carry (carry)
  );

  // Carry-propagate add
  wgx_add_fast #(
      .WIDTH(P_W)
  ) u_add (
      .i_a    (sum),
      .i_b    (carry),
      .i_carry(1'b0),
      .o_sum  (total)
  );

  assign o_total = total;

endmodule
