// ---------------------------------------------------------------------------
// wgx_eq_fir.sv  Ten-tap block FIR with gate history
// ---------------------------------------------------------------------------

module wgx_eq_fir
  import wgx_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  rblk_t                i_blk,
    input  tap_t   [EQ_TAPS-1:0] i_taps,
    output yblk_t                o_y,
    output tsamp_t [  LANES-1:0] o_x,
    output tsamp_t [  LANES-1:0] o_offs
);

  localparam int HIST = EQ_TAPS - 1;
  localparam int WINDOW = HIST + LANES;
  localparam int TAP_FRAC = 8;
  localparam int PROD_W = TAP_W + TS_W;
  localparam int SUM_W = PROD_W + $clog2(EQ_TAPS + 1);
  localparam int SHIFT_W = SUM_W - TAP_FRAC;
  localparam int SPLIT = TS_W / 2;
  localparam int LOW_PROD_W = TAP_W + SPLIT + 1;
  localparam int HIGH_PROD_W = TAP_W + TS_W - SPLIT;

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (TAP_FRAC - 1);
  localparam logic signed [SHIFT_W-1:0] Y_MAX = SHIFT_W'((2 ** (Y_W - 1)) - 1);
  localparam logic signed [SHIFT_W-1:0] Y_MIN = -SHIFT_W'(2 ** (Y_W - 1));

  typedef logic signed [LOW_PROD_W-1:0] low_prod_t;
  typedef logic signed [HIGH_PROD_W-1:0] high_prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  tsamp_t     [  HIST-1:0]              hist_r;
  tsamp_t     [WINDOW-1:0]              window;
  low_prod_t  [ LANES-1:0][EQ_TAPS-1:0] low_prod_r;
  high_prod_t [ LANES-1:0][EQ_TAPS-1:0] high_prod_r;
  blk_hdr_t                             hdr_p1_r;
  tsamp_t     [ LANES-1:0]              x_p1_r;
  tsamp_t     [ LANES-1:0]              offs_p1_r;
  y_t         [ LANES-1:0]              y_nxt;
  yblk_t                                y_r;
  tsamp_t     [ LANES-1:0]              x_p2_r;
  tsamp_t     [ LANES-1:0]              offs_p2_r;

  // -------------------------------------------------------------------------
  // Sample window
  // -------------------------------------------------------------------------
  // Entry HIST + k holds x(k), so entry HIST + k - i holds x(k - i)
  always_comb begin
    for (int m = 0; m < HIST; m++) begin
      window[m] = i_blk.hdr.first ? '0 : hist_r[m];
    end
    for (int k = 0; k < LANES; k++) begin
      window[HIST+k] = i_blk.main[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
    end else if (i_blk.hdr.valid) begin
      hist_r <= window[WINDOW-1:LANES];
    end
  end

  // -------------------------------------------------------------------------
  // Products
  // -------------------------------------------------------------------------
  // Each product is registered as two half products, on the low and the high
  // bits of the sample, and the sum stage adds both. The samples arrive from
  // the repacker's register with a wide fan-out, and a whole product in this
  // cycle left no margin in the full instance.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < EQ_TAPS; i++) begin
        low_prod_r[k][i] <= LOW_PROD_W'(i_taps[i]) * LOW_PROD_W'($signed(
            {1'b0, window[HIST+k-i][SPLIT-1:0]}
        ));
        high_prod_r[k][i] <= HIGH_PROD_W'(i_taps[i]) * HIGH_PROD_W'($signed(
            window[HIST+k-i][TS_W-1:SPLIT]
        ));
      end
    end
    x_p1_r    <= i_blk.main;
    offs_p1_r <= i_blk.offs;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_p1_r <= '0;
    end else begin
      hdr_p1_r <= i_blk.hdr;
    end
  end

  // -------------------------------------------------------------------------
  // Sum, round and saturate
  // -------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      sum_t                      sum;
      logic signed [SHIFT_W-1:0] scaled;

      sum = ROUND;
      for (int i = 0; i < EQ_TAPS; i++) begin
        sum = sum + SUM_W'(low_prod_r[k][i]) + (SUM_W'(high_prod_r[k][i]) <<< SPLIT);
      end
      scaled = SHIFT_W'(sum >>> TAP_FRAC);

      if (scaled > Y_MAX) begin
        y_nxt[k] = Y_MAX[Y_W-1:0];
      end else if (scaled < Y_MIN) begin
        y_nxt[k] = Y_MIN[Y_W-1:0];
      end else begin
        y_nxt[k] = scaled[Y_W-1:0];
      end

      if (COUNT_W'(k) >= hdr_p1_r.count) begin
        y_nxt[k] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_r <= '0;
    end else begin
      y_r.hdr  <= hdr_p1_r;
      y_r.lane <= y_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    x_p2_r    <= x_p1_r;
    offs_p2_r <= offs_p1_r;
  end

  assign o_y    = y_r;
  assign o_x    = x_p2_r;
  assign o_offs = offs_p2_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_blk.hdr.valid || i_blk.hdr.count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_blk.hdr.valid || i_blk.hdr.last || i_blk.hdr.count == COUNT_W'(LANES));

endmodule
