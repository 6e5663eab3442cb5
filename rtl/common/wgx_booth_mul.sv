// ---------------------------------------------------------------------------
// wgx_booth_mul.sv  Radix-4 Booth multiply-add in carry-save form
// ---------------------------------------------------------------------------

module wgx_booth_mul #(
    parameter int A_W      = 16,
    parameter int B_W      = 10,
    parameter int P_W      = 26,
    parameter bit B_SIGNED = 1'b1
) (
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    input  logic signed [P_W-1:0] i_addend,
    output logic        [P_W-1:0] o_sum,
    output logic        [P_W-1:0] o_carry
);

  // With B_SIGNED clear, i_b is read as an unsigned number. Rows are kept to
  // their own ROW_W bits with the sign bit inverted, and one constant row
  // takes the place of every sign extension. Full extensions give many
  // columns the same three inputs, and synthesis then shares one slow full
  // adder among them.

  localparam int DIGITS = B_SIGNED ? (B_W + 1) / 2 : B_W / 2 + 1;
  localparam int ROW_W = A_W + 1;
  localparam int ROWS = DIGITS + 2;
  localparam int TOP_SHIFT = 2 * (DIGITS - 1);
  localparam int SPAN_W = P_W > 2 * DIGITS + ROW_W ? P_W : 2 * DIGITS + ROW_W;

  typedef logic [P_W-1:0] word_t;

  // Sum of the dropped sign extensions, modulo 2^P_W
  // Not counted: constant functions, run at elaboration only
  // verilator coverage_off
  function automatic word_t sign_fix();
    logic [P_W+2*DIGITS+ROW_W-1:0] total;
    total = '0;
    for (int d = 0; d < DIGITS; d++) total -= (P_W + 2 * DIGITS + ROW_W)'(1) << (2 * d + ROW_W - 1);
    return total[P_W-1:0];
  endfunction

  function automatic word_t top_negation();
    return word_t'((P_W + TOP_SHIFT + 1)'(1) << TOP_SHIFT);
  endfunction
  // verilator coverage_on

  localparam word_t SIGN_FIX = sign_fix();
  localparam word_t SIGN_FIX_NEGATED = SIGN_FIX + top_negation();

  logic [2*DIGITS:0] padded;
  logic [DIGITS-1:0] negate;
  logic [ROWS-1:0][P_W-1:0] rows;
  logic [ROW_W-1:0] single;
  logic [ROW_W-1:0] double;

  assign padded = {B_SIGNED ? (2 * DIGITS)'(i_b) : (2 * DIGITS)'($unsigned(i_b)), 1'b0};
  assign single = ROW_W'(i_a);
  assign double = {i_a, 1'b0};

  // -------------------------------------------------------------------------
  // Booth rows
  // -------------------------------------------------------------------------
  // The negation bit of a row rides in the free low bits of the next row,
  // and that of the top row in the constant row.
  for (genvar d = 0; d < DIGITS; d++) begin : g_digit
    logic [      2:0] triple;
    logic             plus_one;
    logic             minus_one;
    logic             plus_two;
    logic             minus_two;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] short_row;

    assign triple = padded[2*d+:3];
    assign plus_one = triple inside {3'b001, 3'b010};
    assign minus_one = triple inside {3'b101, 3'b110};
    assign plus_two = triple == 3'b011;
    assign minus_two = triple == 3'b100;
    assign negate[d] = minus_one | minus_two;

    assign row = ({ROW_W{plus_one}} & single) | ({ROW_W{minus_one}} & ~single) |
        ({ROW_W{plus_two}} & double) | ({ROW_W{minus_two}} & ~double);
    assign short_row = row ^ {1'b1, {(ROW_W - 1) {1'b0}}};

    if (d == 0) begin : g_first
      assign rows[d] = P_W'(SPAN_W'(short_row));
    end else begin : g_next
      assign rows[d] = P_W'((SPAN_W'(short_row) << (2 * d)) |
                            (SPAN_W'(negate[d-1]) << (2 * d - 2)));
    end
  end

  assign rows[DIGITS]   = negate[DIGITS-1] ? SIGN_FIX_NEGATED : SIGN_FIX;
  assign rows[DIGITS+1] = i_addend;

  // -------------------------------------------------------------------------
  // Carry-save sum
  // -------------------------------------------------------------------------
  wgx_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(P_W)
  ) u_tree (
      .i_rows (rows),
      .o_sum  (o_sum),
      .o_carry(o_carry)
  );

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (A_W < 1 || B_W < 1 || P_W < 1) begin : g_bad_size
    $error("wgx_booth_mul: A_W %0d, B_W %0d or P_W %0d is too small", A_W, B_W, P_W);
  end

  // Not counted: assertion reference and X guard, never run without X
  // verilator coverage_off
  function automatic word_t multiply_add(input logic signed [A_W-1:0] a,
                                         input logic signed [B_W-1:0] b,
                                         input logic signed [P_W-1:0] addend);
    logic signed [B_W:0] b_value;
    b_value = B_SIGNED ? (B_W + 1)'(b) : (B_W + 1)'($unsigned(b));
    return word_t'(a) * word_t'(b_value) + word_t'(addend);
  endfunction

  always_comb begin
    if ((^{i_a, i_b, i_addend}) !== 1'bx) begin
      assert final (o_sum + o_carry == multiply_add(i_a, i_b, i_addend));
    end
  end
  // verilator coverage_on

endmodule
