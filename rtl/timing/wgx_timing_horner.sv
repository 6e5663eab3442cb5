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
  // Each step is a Booth multiply-add that ends in a prefix adder, because
  // synthesis builds a ripple carry for a plain add, which left these stages
  // short of the clock in the synthesis of the chip. The last step splits
  // its adder in two halves to check the range before the carry is known.
  // The rounding constant of the last step is added to v_0 a step ahead.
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
  localparam int MU1_SHIFT = MU_W - MU1_W;
  localparam int CUBIC_PROD_W = PROD_W - MU1_SHIFT;
  localparam int ROUND_V = 1 << (V_FRAC - 1);
  localparam int V0_SHIFT = ACC1_FRAC + MU_W - V_FRAC;
  localparam int V0_W = PROD_W - V0_SHIFT;
  localparam int OUT_SHIFT = ACC1_FRAC + MU_W;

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
  logic        [  MU_W-1:0]                      mu_r      [LANES];
  logic        [  MU_W-1:0]                      mu_rr     [LANES];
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

  // The low MU1_SHIFT bits of mu are dropped in this step, so the product
  // is formed MU1_SHIFT bits narrower and shifted back.
  for (genvar k = 0; k < LANES; k++) begin : g_first
    logic        [CUBIC_PROD_W-1:0] sum;
    logic        [CUBIC_PROD_W-1:0] carry;
    logic        [CUBIC_PROD_W-1:0] total;
    logic signed [      PROD_W-1:0] product;

    wgx_booth_mul #(
        .A_W     (CUBIC_W),
        .B_W     (MU1_W),
        .P_W     (CUBIC_PROD_W),
        .B_SIGNED(1'b0)
    ) u_mul (
        .i_a     (picked[k][1][CUBIC_W-1:0]),
        .i_b     (i_mu[k][MU_W-1-:MU1_W]),
        .i_addend(CUBIC_PROD_W'($signed(picked[k][0])) <<< MU1_W),
        .o_sum   (sum),
        .o_carry (carry)
    );

    wgx_add_fast #(
        .WIDTH(CUBIC_PROD_W)
    ) u_add (
        .i_a    (sum),
        .i_b    (carry),
        .i_carry(1'b0),
        .o_sum  (total)
    );

    assign product     = PROD_W'(total) << MU1_SHIFT;
    assign acc2_nxt[k] = ACC2_W'(product >>> (MU_W + V_FRAC - ACC2_FRAC));
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      acc2_r[k] <= acc2_nxt[k];
      mu_r[k]   <= i_mu[k];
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
      logic [V_W-1:0] v0;
      v1[k] = '0;
      v0    = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (sel_r[k][i]) begin
          v1[k] = v1[k] | w1_r[i];
          v0    = v0 | w0_r[i];
        end
      end
      v0_nxt[k] = V0_W'($signed(v0)) + V0_W'(ROUND_V);
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_second
    logic        [PROD_W-1:0] sum;
    logic        [PROD_W-1:0] carry;
    logic signed [PROD_W-1:0] product;

    wgx_booth_mul #(
        .A_W     (ACC2_W),
        .B_W     (MU_W),
        .P_W     (PROD_W),
        .B_SIGNED(1'b0)
    ) u_mul (
        .i_a     (acc2_r[k]),
        .i_b     (mu_r[k]),
        .i_addend(PROD_W'(v1[k]) <<< (ACC2_FRAC + MU_W - V_FRAC)),
        .o_sum   (sum),
        .o_carry (carry)
    );

    wgx_add_fast #(
        .WIDTH(PROD_W)
    ) u_add (
        .i_a    (sum),
        .i_b    (carry),
        .i_carry(1'b0),
        .o_sum  (product)
    );

    assign acc1_nxt[k] = ACC1_W'(product >>> (ACC2_FRAC + MU_W - ACC1_FRAC));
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
  for (genvar k = 0; k < LANES; k++) begin : g_last
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;

    wgx_booth_mul #(
        .A_W     (ACC1_W),
        .B_W     (MU_W),
        .P_W     (PROD_W),
        .B_SIGNED(1'b0)
    ) u_mul (
        .i_a     (acc1_r[k]),
        .i_b     (mu_rr[k]),
        .i_addend(PROD_W'(v0_rr[k]) << V0_SHIFT),
        .o_sum   (sum),
        .o_carry (carry)
    );

    wgx_add_clip #(
        .WIDTH(PROD_W),
        .SHIFT(OUT_SHIFT),
        .OUT_W(TS_W)
    ) u_clip (
        .i_sum  (sum),
        .i_carry(carry),
        .o_value(sample_nxt[k])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      o_sample[k] <= sample_nxt[k];
    end
  end

endmodule
