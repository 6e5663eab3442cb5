// ---------------------------------------------------------------------------
// wgx_timing_horner.sv  Base select and cubic Horner evaluation in mu
// ---------------------------------------------------------------------------

module wgx_timing_horner
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int V_W     = 16,
    parameter int CUBIC_W = 14,
    parameter int WINDOW  = 8
) (
    input  logic                                           i_clk,
    input  logic   [FARROW_ORDER-1:0][WINDOW-1:0][V_W-1:0] i_v,
    input  logic   [       LANES-1:0][WINDOW-1:0]          i_sel,
    input  logic   [       LANES-1:0][  MU_W-1:0]          i_mu,
    output tsamp_t [       LANES-1:0]                      o_sample
);

  // Each step adds its sub-filter, and the last one its rounding, into the
  // product before the shift, so a step is a single multiply-accumulate.
  // o_sample is three cycles after i_sel and i_mu. i_sel is one-hot, and
  // i_v is read in the first cycle only. The first step selects only the
  // two words it multiplies, and the others are taken from a copy of the
  // window a cycle later, which halves the load on the select. The first
  // step takes the cubic word at CUBIC_W bits and mu at its top MU1_W bits,
  // which costs less than 0.1 dB of interpolation error at 3.6 Gb/s and
  // keeps the step that follows the NCO short.

  localparam int V_FRAC = 2;
  localparam int ACC_FRAC = 4;
  localparam int ACC_W = V_W + 4;
  localparam int PROD_W = ACC_W + MU_W + 1;
  localparam int MU1_W = 8;
  localparam int PROD1_W = CUBIC_W + MU1_W + 1;
  localparam int LIFT = ACC_FRAC - V_FRAC;
  localparam int TS_MAX = (1 << (TS_W - 1)) - 1;
  localparam int TS_MIN = -(1 << (TS_W - 1));

  logic        [ LANES-1:0][       1:0][V_W-1:0] picked;
  logic        [ LANES-1:0][WINDOW-1:0]          sel_r;
  logic        [WINDOW-1:0][   V_W-1:0]          w1_r;
  logic        [WINDOW-1:0][   V_W-1:0]          w0_r;
  logic signed [ ACC_W-1:0]                      acc2_nxt  [LANES];
  logic signed [ ACC_W-1:0]                      acc1_nxt  [LANES];
  logic signed [ ACC_W-1:0]                      acc0      [LANES];
  logic signed [ ACC_W-1:0]                      acc2_r    [LANES];
  logic signed [ ACC_W-1:0]                      acc1_r    [LANES];
  logic signed [   V_W-1:0]                      v1        [LANES];
  logic signed [   V_W-1:0]                      v0_nxt    [LANES];
  logic signed [   V_W-1:0]                      v0_rr     [LANES];
  logic        [  MU_W-1:0]                      mu_r      [LANES];
  logic        [  MU_W-1:0]                      mu_rr     [LANES];
  logic signed [ ACC_W-1:0]                      rounded   [LANES];
  tsamp_t                                        sample_nxt[LANES];

  // -------------------------------------------------------------------------
  // Select and first Horner step
  // -------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      picked[k] = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (i_sel[k][i]) picked[k] = picked[k] | {i_v[3][i], i_v[2][i]};
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [PROD1_W-1:0] cubic;
      logic signed [ PROD_W-1:0] product;
      cubic = PROD1_W'($signed(picked[k][1][CUBIC_W-1:0])) *
          $signed({1'b0, i_mu[k][MU_W-1-:MU1_W]});
      product = (PROD_W'(cubic) <<< (MU_W - MU1_W)) +
          (PROD_W'($signed(picked[k][0])) <<< (LIFT + MU_W + V_FRAC - ACC_FRAC));
      acc2_nxt[k] = ACC_W'(product >>> (MU_W + V_FRAC - ACC_FRAC));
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
      product = PROD_W'(acc2_r[k]) * $signed({1'b0, mu_r[k]}) + (PROD_W'(v1[k]) <<< (LIFT + MU_W));
      acc1_nxt[k] = ACC_W'(product >>> MU_W);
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
      product = PROD_W'(acc1_r[k]) * $signed({1'b0, mu_rr[k]}) +
          (PROD_W'(v0_rr[k]) <<< (LIFT + MU_W)) + PROD_W'(1 << (ACC_FRAC - 1 + MU_W));
      acc0[k] = ACC_W'(product >>> MU_W);
      rounded[k] = acc0[k] >>> ACC_FRAC;
      if (rounded[k] > ACC_W'(TS_MAX)) sample_nxt[k] = tsamp_t'(TS_MAX);
      else if (rounded[k] < ACC_W'(TS_MIN)) sample_nxt[k] = tsamp_t'(TS_MIN);
      else sample_nxt[k] = tsamp_t'(rounded[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      o_sample[k] <= sample_nxt[k];
    end
  end

endmodule
