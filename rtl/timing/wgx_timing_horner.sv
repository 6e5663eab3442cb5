// ---------------------------------------------------------------------------
// wgx_timing_horner.sv  Base select and cubic Horner evaluation in mu
// ---------------------------------------------------------------------------

module wgx_timing_horner
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int V_W     = 16,
    parameter int CUBIC_W = 14,
    parameter int WINDOW  = 8,
    parameter bit EARLY   = 1'b0
) (
    input  logic                                           i_clk,
    input  logic   [FARROW_ORDER-1:0][WINDOW-1:0][V_W-1:0] i_v,
    input  logic   [FARROW_ORDER-1:0][WINDOW-1:0][V_W-1:0] i_v_ahead,
    input  logic   [       LANES-1:0][WINDOW-1:0]          i_sel,
    input  logic   [       LANES-1:0][WINDOW-1:0]          i_sel_ahead,
    input  logic   [       LANES-1:0][  MU_W-1:0]          i_mu,
    output tsamp_t [       LANES-1:0]                      o_sample
);

  // Each step adds its sub-filter, and the last one its rounding, into the
  // product before the shift, so a step is a single multiply-accumulate.
  // o_sample is three cycles after i_sel and i_mu. The first step takes the
  // cubic word at CUBIC_W bits and mu at its top MU1_W bits, which costs less
  // than 0.1 dB of interpolation error at 3.6 Gb/s. The first two results
  // are truncated to ACC2_FRAC and ACC1_FRAC fraction bits, which shortens
  // the later multiplies, costs 0.2 to 0.3 dB and leaves a constant input
  // exact. The other steps read their sub-filters from a copy of the window
  // taken a cycle later, which halves the load on the select.
  //
  // Each step sums radix-4 Booth rows and its sub-filter in a carry-save
  // tree and ends in a Kogge-Stone adder, because synthesis builds a ripple
  // carry for a plain add, which left these stages short of the clock in the
  // synthesis of the chip. The last step splits its adder in two halves to
  // check the range before the carry is known. The second and third
  // steps take mu as Booth digits recoded a cycle earlier. The rounding
  // constant of the last step and the constant that replaces the sign
  // extensions of its rows are added to v_0 a step ahead.
  //
  // With EARLY set, the cubic and square words are picked a cycle ahead,
  // from i_v_ahead with i_sel_ahead, in the cycle that the NCO forms its
  // selects, so the first step starts from registers. i_v_ahead must then
  // equal i_v one cycle later. Without EARLY the two ahead inputs are unused.

  localparam int V_FRAC = 2;
  localparam int ACC2_FRAC = 1;
  localparam int ACC1_FRAC = 2;
  localparam int ORDER_W = $clog2(FARROW_ORDER);

  // Largest magnitude of sub-filter v_j from a FE_W-bit sample, in units of
  // 2^-V_FRAC
  function automatic int sub_filter_bound(input logic [ORDER_W-1:0] order);
    int gain = 0;
    for (int m = 0; m < FARROW_TAPS; m++) begin
      gain += FARROW_COEF[order][m] < 0 ? -int'(FARROW_COEF[order][m]) : int'(FARROW_COEF[order][m]);
    end
    return ((gain << (FE_W - 1)) >> (COEF_FRAC - V_FRAC)) + 1;
  endfunction

  // The two results are held to the range that the sub-filters of a FE_W-bit
  // sample can reach, which shortens the second and third multiplies. Words
  // beyond that range, as in registers before the first samples, can give
  // other results than a wider datapath.
  localparam int V3_BOUND = sub_filter_bound(ORDER_W'(3));
  localparam int V2_BOUND = sub_filter_bound(ORDER_W'(2));
  localparam int V1_BOUND = sub_filter_bound(ORDER_W'(1));
  localparam int ACC2_BOUND = ((V3_BOUND + V2_BOUND) >> (V_FRAC - ACC2_FRAC)) + 1;
  localparam int ACC1_BOUND = (ACC2_BOUND << (ACC1_FRAC - ACC2_FRAC)) +
      (V1_BOUND >> (V_FRAC - ACC1_FRAC)) + 1;
  localparam int ACC2_W = $clog2(ACC2_BOUND + 1) + 1;
  localparam int ACC1_W = $clog2(ACC1_BOUND + 1) + 1;
  localparam int PROD_W = ACC1_W + MU_W + 1;
  localparam int MU1_W = 8;
  localparam int TS_MAX = (1 << (TS_W - 1)) - 1;
  localparam int TS_MIN = -(1 << (TS_W - 1));
  localparam int DIGITS = MU_W / 2 + 1;
  localparam int ROWS = DIGITS + 1;
  localparam int ROUND_V = 1 << (V_FRAC - 1);
  localparam int V0_SHIFT = ACC1_FRAC + MU_W - V_FRAC;
  localparam int V0_W = PROD_W - V0_SHIFT;
  localparam int LAST_ROW_W = ACC1_W + 1;
  localparam int CUBIC_ROW_W = CUBIC_W + 1;
  localparam int OUT_SHIFT = ACC1_FRAC + MU_W;
  localparam int LAST_LOW_W = OUT_SHIFT + TS_W / 2 - 1;
  localparam int LAST_HIGH_W = PROD_W - LAST_LOW_W;
  localparam int CHECK_W = PROD_W - (OUT_SHIFT + TS_W - 1);

  // Booth digit of mu, one-hot or zero
  typedef struct packed {
    logic plus_one;
    logic minus_one;
    logic plus_two;
    logic minus_two;
  } digit_t;

  typedef digit_t [DIGITS-1:0] booth_t;
  typedef logic [PROD_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;
  typedef word_t [1:0] pair_t;
  typedef logic [LAST_LOW_W:0] low_t;
  typedef logic [LAST_HIGH_W-1:0] high_t;

  // Radix-4 recoding of an unsigned mu
  function automatic booth_t booth_recode(input logic [MU_W-1:0] mu);
    logic   [2*DIGITS:0] padded;
    logic   [       2:0] triple;
    booth_t              digits;
    padded = {{(2 * DIGITS - MU_W) {1'b0}}, mu, 1'b0};
    for (int d = 0; d < DIGITS; d++) begin
      triple              = padded[2*d+:3];
      digits[d].plus_one  = triple inside {3'b001, 3'b010};
      digits[d].minus_one = triple inside {3'b101, 3'b110};
      digits[d].plus_two  = triple == 3'b011;
      digits[d].minus_two = triple == 3'b100;
    end
    return digits;
  endfunction

  // Booth rows of a sign-extended value, modulo 2^PROD_W. The negation bit
  // of a row rides in the free low bits of the next row, which is safe
  // because the top digit of an unsigned mu is never negative. The last
  // row is left empty for the sub-filter.
  function automatic rows_t booth_rows(input word_t value, input booth_t digits);
    rows_t rows;
    word_t row;
    rows = '0;
    for (int d = 0; d < DIGITS; d++) begin
      row = ({PROD_W{digits[d].plus_one}} & value) | ({PROD_W{digits[d].minus_one}} & ~value) |
          ({PROD_W{digits[d].plus_two}} & (value << 1)) |
          ({PROD_W{digits[d].minus_two}} & ~(value << 1));
      rows[d] = row << (2 * d);
      if (d > 0) begin
        rows[d][2*d-2] = digits[d-1].minus_one | digits[d-1].minus_two;
      end
    end
    return rows;
  endfunction

  // In the first and last steps the rows hold only their own width of
  // row_w bits, with the sign bit inverted, and a constant takes the place
  // of the sign extensions. Full extensions give many columns the same three
  // inputs, and synthesis then shares one slow full adder among them.
  function automatic rows_t booth_rows_short(input word_t value, input booth_t digits,
                                             input int row_w);
    rows_t rows;
    word_t top;
    rows = booth_rows(value, digits);
    for (int d = 0; d < DIGITS; d++) begin
      top     = word_t'(1) << (2 * d + row_w - 1);
      rows[d] = (rows[d] & ((top << 1) - 1'b1)) ^ top;
    end
    return rows;
  endfunction

  // Sum of the dropped sign extensions from row first on
  function automatic word_t sign_fix(input int row_w, input int first);
    word_t total;
    total = '0;
    for (int d = first; d < DIGITS; d++) total = total - (word_t'(1) << (2 * d + row_w - 1));
    return total;
  endfunction

  localparam word_t SIGN_FIX = sign_fix(LAST_ROW_W, 0);
  localparam word_t CUBIC_FIX = sign_fix(CUBIC_ROW_W, 1);

  // Full adders across a word
  function automatic pair_t add_three(input word_t a, input word_t b, input word_t c);
    pair_t pair;
    pair[0] = a ^ b ^ c;
    pair[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Carry-save tree of ROWS = 7 rows in four full-adder levels
  function automatic pair_t compress(input rows_t rows);
    pair_t level1_a;
    pair_t level1_b;
    pair_t level2;
    pair_t level3;
    level1_a = add_three(rows[0], rows[1], rows[2]);
    level1_b = add_three(rows[3], rows[4], rows[5]);
    level2   = add_three(level1_a[0], level1_a[1], level1_b[0]);
    level3   = add_three(level2[0], level2[1], level1_b[1]);
    return add_three(level3[0], level3[1], rows[6]);
  endfunction

  // Kogge-Stone adder with carry in
  function automatic word_t add_fast(input word_t a, input word_t b, input logic carry_in);
    word_t carry_generate;
    word_t carry_propagate;
    carry_generate    = a & b;
    carry_propagate   = a ^ b;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
    for (int span = 1; span < PROD_W; span = 2 * span) begin
      carry_generate  = carry_generate | (carry_propagate & (carry_generate << span));
      carry_propagate = carry_propagate & (carry_propagate << span);
    end
    return a ^ b ^ {carry_generate[PROD_W-2:0], carry_in};
  endfunction

  // Sum of a carry-save pair
  function automatic word_t add_pair(input pair_t pair);
    return add_fast(pair[0], pair[1], 1'b0);
  endfunction

  // Last step's carry-select adder with the saturation to TS_W bits. Both
  // results, each checked for range, are formed before the low carry picks
  // one, so only a select follows the low adder.
  function automatic tsamp_t add_pair_saturated(input pair_t pair);
    low_t   low;
    high_t  high;
    tsamp_t result[2];
    low =
        low_t'(add_fast(PROD_W'(pair[0][LAST_LOW_W-1:0]), PROD_W'(pair[1][LAST_LOW_W-1:0]), 1'b0));
    for (int i = 0; i < 2; i++) begin
      high = high_t'(add_fast(PROD_W'(pair[0][PROD_W-1:LAST_LOW_W]),
                              PROD_W'(pair[1][PROD_W-1:LAST_LOW_W]), i[0]));
      if (&high[LAST_HIGH_W-1-:CHECK_W] | ~|high[LAST_HIGH_W-1-:CHECK_W]) begin
        result[i] = {high[OUT_SHIFT+TS_W-LAST_LOW_W-1:0], low[LAST_LOW_W-1:OUT_SHIFT]};
      end else begin
        result[i] = high[LAST_HIGH_W-1] ? tsamp_t'(TS_MIN) : tsamp_t'(TS_MAX);
      end
    end
    return result[low[LAST_LOW_W]];
  endfunction

  logic        [ LANES-1:0][       1:0][V_W-1:0] picked;
  logic        [ LANES-1:0][WINDOW-1:0]          sel_r;
  logic        [WINDOW-1:0][   V_W-1:0]          w1_r;
  logic        [WINDOW-1:0][   V_W-1:0]          w0_r;
  logic signed [ACC2_W-1:0]                      acc2_nxt  [LANES];
  logic signed [ACC1_W-1:0]                      acc1_nxt  [LANES];
  logic signed [ACC2_W-1:0]                      acc2_r    [LANES];
  logic signed [ACC1_W-1:0]                      acc1_r    [LANES];
  logic signed [   V_W-1:0]                      v1        [LANES];
  logic        [  V0_W-1:0]                      v0_nxt    [LANES];
  logic        [  V0_W-1:0]                      v0_rr     [LANES];
  booth_t                                        mu_r      [LANES];
  booth_t                                        mu_rr     [LANES];
  tsamp_t                                        sample_nxt[LANES];

  // -------------------------------------------------------------------------
  // Select and first Horner step
  // -------------------------------------------------------------------------
  if (EARLY) begin : g_early
    logic [LANES-1:0][1:0][V_W-1:0] picked_r;
    logic [3:0][WINDOW-1:0][V_W-1:0] unused_words;

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < LANES; k++) begin
        logic [1:0][V_W-1:0] word;
        word = '0;
        for (int i = 0; i < WINDOW; i++) begin
          if (i_sel_ahead[k][i]) word = word | {i_v_ahead[3][i], i_v_ahead[2][i]};
        end
        picked_r[k] <= word;
      end
    end

    assign picked       = picked_r;
    assign unused_words = {i_v[3], i_v[2], i_v_ahead[1], i_v_ahead[0]};
  end else begin : g_late
    logic [LANES-1:0][WINDOW-1:0] unused_sel;
    logic [FARROW_ORDER-1:0][WINDOW-1:0][V_W-1:0] unused_v;

    always_comb begin
      for (int k = 0; k < LANES; k++) begin
        picked[k] = '0;
        for (int i = 0; i < WINDOW; i++) begin
          if (i_sel[k][i]) picked[k] = picked[k] | {i_v[3][i], i_v[2][i]};
        end
      end
    end

    assign unused_sel = i_sel_ahead;
    assign unused_v   = i_v_ahead;
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [PROD_W-1:0] product;
      word_t                    cubic;
      logic        [  MU_W-1:0] mu_top;
      rows_t                    rows;
      cubic = PROD_W'($signed(picked[k][1][CUBIC_W-1:0]));
      mu_top = {i_mu[k][MU_W-1-:MU1_W], (MU_W - MU1_W)'(0)};
      rows = booth_rows_short(cubic, booth_recode(mu_top), CUBIC_ROW_W);
      rows[0] = CUBIC_FIX;
      rows[ROWS-1] = PROD_W'($signed(picked[k][0])) <<< MU_W;
      product = add_pair(compress(rows));
      acc2_nxt[k] = ACC2_W'(product >>> (MU_W + V_FRAC - ACC2_FRAC));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      acc2_r[k] <= acc2_nxt[k];
      mu_r[k]   <= booth_recode(i_mu[k]);
    end
    sel_r <= i_sel;
    w1_r  <= i_v[1];
    w0_r  <= i_v[0];
  end

  // -------------------------------------------------------------------------
  // Second Horner step
  // -------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [PROD_W-1:0] product;
      logic        [   V_W-1:0] v0;
      rows_t                    rows;
      v1[k] = '0;
      v0    = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (sel_r[k][i]) begin
          v1[k] = v1[k] | w1_r[i];
          v0    = v0 | w0_r[i];
        end
      end
      v0_nxt[k] = V0_W'($signed(v0)) + V0_W'(ROUND_V) + V0_W'(SIGN_FIX >> V0_SHIFT);
      rows = booth_rows(PROD_W'(acc2_r[k]), mu_r[k]);
      rows[ROWS-1] = PROD_W'(v1[k]) <<< (ACC2_FRAC + MU_W - V_FRAC);
      product = add_pair(compress(rows));
      acc1_nxt[k] = ACC1_W'(product >>> (ACC2_FRAC + MU_W - ACC1_FRAC));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      acc1_r[k] <= acc1_nxt[k];
      v0_rr[k]  <= v0_nxt[k];
      mu_rr[k]  <= mu_r[k];
    end
  end

  // -------------------------------------------------------------------------
  // Last Horner step, rounding and saturation
  // -------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      rows_t rows;
      rows = booth_rows_short(PROD_W'(acc1_r[k]), mu_rr[k], LAST_ROW_W);
      rows[ROWS-1] = PROD_W'(v0_rr[k]) << V0_SHIFT;
      sample_nxt[k] = add_pair_saturated(compress(rows));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      o_sample[k] <= sample_nxt[k];
    end
  end

  // -------------------------------------------------------------------------
  // Elaboration checks
  // -------------------------------------------------------------------------
  if (ROWS != 7) begin : g_rows_check
    $error("the carry-save tree takes seven rows");
  end

  if (LAST_ROW_W - 1 < V0_SHIFT) begin : g_sign_fix_check
    $error("SIGN_FIX must lie above the shift of v_0");
  end

  if (MU_W - MU1_W < 2) begin : g_cubic_fix_check
    $error("the first Booth digit of mu_top must be zero to carry CUBIC_FIX");
  end

  if (2 * DIGITS + LAST_ROW_W - 2 > PROD_W || 2 * DIGITS + CUBIC_ROW_W - 2 > PROD_W)
  begin : g_short_rows_check
    $error("a short row does not fit the product word");
  end

endmodule
