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
  // With EARLY set, the cubic and square words are picked a cycle ahead,
  // from i_v_ahead with i_sel_ahead, in the cycle that the NCO forms its
  // selects, so the first step starts from registers. i_v_ahead must then
  // equal i_v one cycle later. Without EARLY the two ahead inputs are unused.

  localparam int V_FRAC = 2;
  localparam int ACC_INT_W = V_W - V_FRAC + 2;
  localparam int ACC2_FRAC = 1;
  localparam int ACC1_FRAC = 2;
  localparam int ACC2_W = ACC_INT_W + ACC2_FRAC;
  localparam int ACC1_W = ACC_INT_W + ACC1_FRAC;
  localparam int PROD_W = ACC1_W + MU_W + 1;
  localparam int MU1_W = 8;
  localparam int PROD1_W = CUBIC_W + MU1_W + 1;
  localparam int TS_MAX = (1 << (TS_W - 1)) - 1;
  localparam int TS_MIN = -(1 << (TS_W - 1));

  logic        [    LANES-1:0][       1:0][V_W-1:0] picked;
  logic        [    LANES-1:0][WINDOW-1:0]          sel_r;
  logic        [   WINDOW-1:0][   V_W-1:0]          w1_r;
  logic        [   WINDOW-1:0][   V_W-1:0]          w0_r;
  logic signed [   ACC2_W-1:0]                      acc2_nxt  [LANES];
  logic signed [   ACC1_W-1:0]                      acc1_nxt  [LANES];
  logic signed [   ACC2_W-1:0]                      acc2_r    [LANES];
  logic signed [   ACC1_W-1:0]                      acc1_r    [LANES];
  logic signed [      V_W-1:0]                      v1        [LANES];
  logic signed [      V_W-1:0]                      v0_nxt    [LANES];
  logic signed [      V_W-1:0]                      v0_rr     [LANES];
  logic        [     MU_W-1:0]                      mu_r      [LANES];
  logic        [     MU_W-1:0]                      mu_rr     [LANES];
  logic signed [ACC_INT_W-1:0]                      rounded   [LANES];
  tsamp_t                                           sample_nxt[LANES];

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
      logic signed [PROD1_W-1:0] cubic;
      logic signed [ PROD_W-1:0] product;
      cubic = PROD1_W'($signed(picked[k][1][CUBIC_W-1:0])) *
          $signed({1'b0, i_mu[k][MU_W-1-:MU1_W]});
      product = (PROD_W'(cubic) <<< (MU_W - MU1_W)) + (PROD_W'($signed(picked[k][0])) <<< MU_W);
      acc2_nxt[k] = ACC2_W'(product >>> (MU_W + V_FRAC - ACC2_FRAC));
    end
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
      logic signed [PROD_W-1:0] product;
      logic [V_W-1:0] v0;
      v1[k] = '0;
      v0    = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (sel_r[k][i]) begin
          v1[k] = v1[k] | w1_r[i];
          v0    = v0 | w0_r[i];
        end
      end
      v0_nxt[k] = $signed(v0);
      product = PROD_W'(acc2_r[k]) * $signed({1'b0, mu_r[k]}) +
          (PROD_W'(v1[k]) <<< (ACC2_FRAC + MU_W - V_FRAC));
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
      logic signed [PROD_W-1:0] product;
      product = PROD_W'(acc1_r[k]) * $signed({1'b0, mu_rr[k]}) + (
          PROD_W'(v0_rr[k]) <<< (ACC1_FRAC + MU_W - V_FRAC)) + PROD_W'(1 << (ACC1_FRAC + MU_W - 1));
      rounded[k] = ACC_INT_W'(product >>> (ACC1_FRAC + MU_W));
      if (rounded[k] > ACC_INT_W'(TS_MAX)) sample_nxt[k] = tsamp_t'(TS_MAX);
      else if (rounded[k] < ACC_INT_W'(TS_MIN)) sample_nxt[k] = tsamp_t'(TS_MIN);
      else sample_nxt[k] = tsamp_t'(rounded[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      o_sample[k] <= sample_nxt[k];
    end
  end

endmodule
