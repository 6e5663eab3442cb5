// ---------------------------------------------------------------------------
// wgx_timing_farrow.sv  Farrow sub-filters for eight base samples
// ---------------------------------------------------------------------------

module wgx_timing_farrow
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int V_W     = 16,
    parameter int CUBIC_W = 14
) (
    input  logic                                             i_clk,
    input  logic [LANES+FARROW_TAPS-2:0][ FE_W-1:0]          i_x,
    output logic [     FARROW_ORDER-1:0][LANES-1:0][V_W-1:0] o_v
);

  // i_x[i] is the sample at base position i - FARROW_LEAD, so base b reads
  // i_x[b] to i_x[b + FARROW_TAPS - 1]. o_v is four cycles after i_x. The
  // cubic sub-filter saturates at CUBIC_W bits, which its taps never reach
  // from a 10-bit sample, so the first Horner step multiplies a narrow word.

  localparam int GROUP_TAPS = 4;
  localparam int GROUPS = (FARROW_TAPS + GROUP_TAPS - 1) / GROUP_TAPS;
  localparam int PROD_W = FE_W + COEF_W;
  localparam int GROUP_W = PROD_W + $clog2(GROUP_TAPS) + 1;
  localparam int SUM_W = GROUP_W + $clog2(GROUPS) + 1;
  localparam int V_FRAC = 2;
  localparam int DROP = COEF_FRAC - V_FRAC;
  localparam int V_MAX = (1 << (V_W - 1)) - 1;
  localparam int V_MIN = -(1 << (V_W - 1));
  localparam int CUBIC_MAX = (1 << (CUBIC_W - 1)) - 1;
  localparam int CUBIC_MIN = -(1 << (CUBIC_W - 1));

  logic        [LANES+FARROW_TAPS-2:0][FE_W-1:0] x_r      [FARROW_ORDER];
  logic signed [           PROD_W-1:0]           product_r[FARROW_ORDER] [LANES] [FARROW_TAPS];
  logic signed [          GROUP_W-1:0]           group_nxt[FARROW_ORDER] [LANES] [     GROUPS];
  logic signed [          GROUP_W-1:0]           group_r  [FARROW_ORDER] [LANES] [     GROUPS];
  logic signed [            SUM_W-1:0]           sum      [FARROW_ORDER] [LANES];
  logic signed [            SUM_W-1:0]           rounded  [FARROW_ORDER] [LANES];
  logic        [              V_W-1:0]           v_nxt    [FARROW_ORDER] [LANES];

  // -------------------------------------------------------------------------
  // Tap products
  // -------------------------------------------------------------------------
  // Each order multiplies its own copy of the samples, which keeps the
  // fan-out of a sample bit low.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FARROW_ORDER; j++) x_r[j] <= i_x;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        for (int m = 0; m < FARROW_TAPS; m++) begin
          product_r[j][b][m] <= PROD_W'($signed(x_r[j][b+m])) * PROD_W'(FARROW_COEF[j][m]);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Groups of four taps
  // -------------------------------------------------------------------------
  // The rounding constant rides in the first group.
  always_comb begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        for (int q = 0; q < GROUPS; q++) begin
          group_nxt[j][b][q] = q == 0 ? GROUP_W'(1 << (DROP - 1)) : '0;
          for (int m = q * GROUP_TAPS; m < (q + 1) * GROUP_TAPS && m < FARROW_TAPS; m++) begin
            group_nxt[j][b][q] += GROUP_W'(product_r[j][b][m]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    group_r <= group_nxt;
  end

  // -------------------------------------------------------------------------
  // Total, rounded to two fraction bits
  // -------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        sum[j][b] = '0;
        for (int q = 0; q < GROUPS; q++) sum[j][b] += SUM_W'(group_r[j][b][q]);
        rounded[j][b] = sum[j][b] >>> DROP;
        if (j == FARROW_ORDER - 1 && rounded[j][b] > SUM_W'(CUBIC_MAX)) begin
          v_nxt[j][b] = V_W'(CUBIC_MAX);
        end else if (j == FARROW_ORDER - 1 && rounded[j][b] < SUM_W'(CUBIC_MIN)) begin
          v_nxt[j][b] = V_W'(CUBIC_MIN);
        end else if (rounded[j][b] > SUM_W'(V_MAX)) begin
          v_nxt[j][b] = V_W'(V_MAX);
        end else if (rounded[j][b] < SUM_W'(V_MIN)) begin
          v_nxt[j][b] = V_W'(V_MIN);
        end else begin
          v_nxt[j][b] = V_W'(rounded[j][b]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        o_v[j][b] <= v_nxt[j][b];
      end
    end
  end

endmodule
