// ---------------------------------------------------------------------------
// tb_common_arith.sv  Arithmetic library against the plain operators
// ---------------------------------------------------------------------------

module tb;

  localparam int VECTORS = 20000;
  localparam int MAX_ERRORS = 10;
  localparam int WIDEST = 64;

  localparam int TREES = 7;
  localparam int TREE_ROWS[TREES] = '{1, 2, 3, 5, 9, 9, 4};
  localparam int TREE_WIDTHS[TREES] = '{8, 17, 8, 34, 17, 34, 1};

  localparam int ADDERS = 7;
  localparam int ADDER_WIDTHS[ADDERS] = '{1, 2, 3, 8, 16, 17, 34};

  localparam int MULS = 9;
  localparam int MUL_A_W[MULS] = '{8, 16, 13, 13, 16, 5, 12, 9, 3};
  localparam int MUL_B_W[MULS] = '{8, 10, 7, 7, 10, 3, 11, 5, 1};
  localparam int MUL_P_W[MULS] = '{16, 26, 20, 20, 26, 12, 14, 40, 6};
  localparam bit MUL_SIGNED[MULS] = '{1, 1, 1, 0, 0, 1, 1, 1, 0};

  localparam int CLIPS = 4;
  localparam int CLIP_WIDTHS[CLIPS] = '{24, 28, 17, 40};
  localparam int CLIP_SHIFTS[CLIPS] = '{8, 12, 3, 20};
  localparam int CLIP_OUT_W[CLIPS] = '{10, 10, 6, 12};

  typedef logic [WIDEST-1:0] wide_t;

  int errors = 0;
  int done = 0;

  task automatic fail(string what);
    errors++;
    $display("MISMATCH: %s", what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  // -------------------------------------------------------------------------
  // Operands
  // -------------------------------------------------------------------------
  // Kind 0 to 3 picks zero, all ones, the most negative and the most
  // positive value, any other kind a random word.
  function automatic wide_t operand(input int width, input int kind);
    wide_t mask;
    mask = (width >= WIDEST) ? '1 : (wide_t'(1) << width) - 1'b1;
    case (kind)
      0: return '0;
      1: return mask;
      2: return wide_t'(1) << (width - 1);
      3: return mask >> 1;
      default: return {$urandom, $urandom} & mask;
    endcase
  endfunction

  // Every edge combination first, then random words with an edge now and then
  function automatic int kind_of(input int vector, input int position, input int operands);
    int combinations = 1;
    for (int i = 0; i < operands; i++) combinations *= 4;
    if (vector < combinations) return (vector >> (2 * position)) % 4;
    return ($urandom % 4 == 0) ? int'($urandom % 4) : 4;
  endfunction

  // -------------------------------------------------------------------------
  // Carry-save trees
  // -------------------------------------------------------------------------
  for (genvar k = 0; k < TREES; k++) begin : g_tree
    localparam int ROWS = TREE_ROWS[k];
    localparam int WIDTH = TREE_WIDTHS[k];

    logic [ROWS-1:0][WIDTH-1:0] rows;
    logic [WIDTH-1:0] sum;
    logic [WIDTH-1:0] carry;
    logic [WIDTH-1:0] expected;

    wgx_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(WIDTH)
    ) u_tree (
        .i_rows (rows),
        .o_sum  (sum),
        .o_carry(carry)
    );

    initial begin
      for (int v = 0; v < VECTORS; v++) begin
        expected = '0;
        for (int r = 0; r < ROWS; r++) begin
          rows[r]  = WIDTH'(operand(WIDTH, kind_of(v, r % 6, ROWS < 6 ? ROWS : 6)));
          expected = expected + rows[r];
        end
        #1;
        if (WIDTH'(sum + carry) !== expected) begin
          fail($sformatf("tree %0d: %h + %h, not %h", k, sum, carry, expected));
        end
      end
      done++;
    end
  end

  // -------------------------------------------------------------------------
  // Adders
  // -------------------------------------------------------------------------
  for (genvar k = 0; k < ADDERS; k++) begin : g_adder
    localparam int WIDTH = ADDER_WIDTHS[k];

    logic [WIDTH-1:0] a;
    logic [WIDTH-1:0] b;
    logic             carry;
    logic [WIDTH-1:0] sum;
    logic [WIDTH-1:0] expected;

    wgx_add_fast #(
        .WIDTH(WIDTH)
    ) u_adder (
        .i_a    (a),
        .i_b    (b),
        .i_carry(carry),
        .o_sum  (sum)
    );

    initial begin
      for (int v = 0; v < VECTORS; v++) begin
        a        = WIDTH'(operand(WIDTH, kind_of(v, 0, 3)));
        b        = WIDTH'(operand(WIDTH, kind_of(v, 1, 3)));
        carry    = operand(1, kind_of(v, 2, 3)) != '0;
        expected = a + b + WIDTH'(carry);
        #1;
        if (sum !== expected) begin
          fail($sformatf("adder %0d: %h + %h + %b gave %h", k, a, b, carry, sum));
        end
      end
      done++;
    end
  end

  // -------------------------------------------------------------------------
  // Booth multipliers
  // -------------------------------------------------------------------------
  for (genvar k = 0; k < MULS; k++) begin : g_mul
    localparam int A_W = MUL_A_W[k];
    localparam int B_W = MUL_B_W[k];
    localparam int P_W = MUL_P_W[k];
    localparam bit B_SIGNED = MUL_SIGNED[k];

    logic signed [A_W-1:0] a;
    logic signed [B_W-1:0] b;
    logic signed [P_W-1:0] addend;
    logic        [P_W-1:0] sum;
    logic        [P_W-1:0] carry;
    logic        [P_W-1:0] expected;
    longint                b_value;

    wgx_booth_mul #(
        .A_W     (A_W),
        .B_W     (B_W),
        .P_W     (P_W),
        .B_SIGNED(B_SIGNED)
    ) u_mul (
        .i_a     (a),
        .i_b     (b),
        .i_addend(addend),
        .o_sum   (sum),
        .o_carry (carry)
    );

    initial begin
      for (int v = 0; v < VECTORS; v++) begin
        a        = A_W'(operand(A_W, kind_of(v, 0, 3)));
        b        = B_W'(operand(B_W, kind_of(v, 1, 3)));
        addend   = P_W'(operand(P_W, kind_of(v, 2, 3)));
        b_value  = B_SIGNED ? longint'(b) : longint'($unsigned(b));
        expected = P_W'(longint'(a) * b_value + longint'(addend));
        #1;
        if (P_W'(sum + carry) !== expected) begin
          fail($sformatf(
               "mul %0d: %0d * %0d + %0d gave %h", k, a, b_value, addend, P_W'(sum + carry)));
        end
      end
      done++;
    end
  end

  // -------------------------------------------------------------------------
  // Saturating pair adders
  // -------------------------------------------------------------------------
  for (genvar k = 0; k < CLIPS; k++) begin : g_clip
    localparam int WIDTH = CLIP_WIDTHS[k];
    localparam int SHIFT = CLIP_SHIFTS[k];
    localparam int OUT_W = CLIP_OUT_W[k];

    logic        [WIDTH-1:0] sum;
    logic        [WIDTH-1:0] carry;
    logic signed [OUT_W-1:0] value;
    logic signed [OUT_W-1:0] expected;
    longint                  shifted;
    int                      limit_hits[3] = '{default: 0};

    wgx_add_clip #(
        .WIDTH(WIDTH),
        .SHIFT(SHIFT),
        .OUT_W(OUT_W)
    ) u_clip (
        .i_sum  (sum),
        .i_carry(carry),
        .o_value(value)
    );

    // Words near the output range are drawn often, so both limits and the
    // values between them are reached.
    initial begin
      for (int v = 0; v < VECTORS; v++) begin
        sum = WIDTH'(operand(WIDTH, kind_of(v, 0, 2)));
        if (v % 2 == 1) sum = WIDTH'($signed(sum) >>> (WIDTH - SHIFT - OUT_W - 1));
        carry = WIDTH'(operand(WIDTH, kind_of(v, 1, 2)));
        if (v % 4 == 1) carry = WIDTH'($signed(carry) >>> (WIDTH - SHIFT - OUT_W - 1));
        shifted = longint'($signed(WIDTH'(sum + carry))) >>> SHIFT;
        if (shifted > (longint'(1) <<< (OUT_W - 1)) - 1) expected = {1'b0, {(OUT_W - 1) {1'b1}}};
        else if (shifted < -(longint'(1) <<< (OUT_W - 1))) expected = {1'b1, {(OUT_W - 1) {1'b0}}};
        else expected = OUT_W'(shifted);
        limit_hits[expected == {1'b0, {(OUT_W - 1) {1'b1}}} ? 0 :
                   expected == {1'b1, {(OUT_W - 1) {1'b0}}} ? 1 : 2]++;
        #1;
        if (value !== expected) begin
          fail($sformatf("clip %0d: %h + %h gave %0d, not %0d", k, sum, carry, value, expected));
        end
      end
      if (limit_hits[0] == 0 || limit_hits[1] == 0 || limit_hits[2] == 0) begin
        fail($sformatf(
             "clip %0d: limits %0d %0d %0d", k, limit_hits[0], limit_hits[1], limit_hits[2]));
      end
      done++;
    end
  end

  // -------------------------------------------------------------------------
  // Verdict
  // -------------------------------------------------------------------------
  initial begin
    wait (done == TREES + ADDERS + MULS + CLIPS);
    $display("%0d trees, %0d adders, %0d multipliers and %0d saturating adders, %0d vectors each",
             TREES, ADDERS, MULS, CLIPS, VECTORS);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
