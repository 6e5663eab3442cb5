// ---------------------------------------------------------------------------
// wgx_det_levels.sv  Level unit: context copies and whitened level table
// ---------------------------------------------------------------------------

module wgx_det_levels
  import wgx_pkg::*;
#(
    parameter int YQ_W  = 7,
    parameter int Q_W   = 8,
    parameter int LVL_W = 11,
    parameter int SQ_W  = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_load,
    input logic                     i_tag,
    input tgt_t      [TGT_TAPS-1:0] i_target,
    input det_mode_e                i_mode,
    input np_tap_t   [         1:0] i_taps,

    output np_tap_t [1:0][ 1:0]           o_taps,
    output logic    [1:0][ 7:0][YQ_W-1:0] o_levels,
    output logic    [1:0][ 4:0][ Q_W-1:0] o_pred,
    output logic    [1:0][31:0][SQ_W-1:0] o_squares
);

  localparam int SUM_W = TGT_W + 3;
  localparam int Y_SHIFT = Y_W - YQ_W;
  localparam int SCALE_W = SUM_W - Y_SHIFT;
  localparam int PRED_SHIFT = NP_TAP_FRAC_W + Y_SHIFT - 1;
  localparam int PRED_W = TGT_W + NP_TAP_W + 1;
  localparam int PRED_SCALE_W = PRED_W - PRED_SHIFT;
  localparam int SQ_PROD_W = 2 * LVL_W;

  localparam logic signed [SCALE_W-1:0] YQ_HIGH = SCALE_W'(2 ** (YQ_W - 1) - 1);
  localparam logic signed [SCALE_W-1:0] YQ_LOW = -YQ_HIGH;
  localparam logic signed [PRED_SCALE_W-1:0] Q_HIGH = PRED_SCALE_W'(2 ** (Q_W - 1) - 2);
  localparam logic signed [PRED_SCALE_W-1:0] Q_LOW = -Q_HIGH;
  localparam logic signed [PRED_W-1:0] PRED_ROUND = PRED_W'(2 ** (PRED_SHIFT - 1));

  typedef logic signed [YQ_W-1:0] level_t;
  typedef logic signed [Q_W-1:0] pred_t;
  typedef logic signed [LVL_W-1:0] wlevel_t;

  // -------------------------------------------------------------------------
  // Context copies and taps
  // -------------------------------------------------------------------------
  tgt_t      [1:0][TGT_TAPS-1:0] target_r;
  det_mode_e [1:0]               mode_r;
  np_tap_t   [1:0]               taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= '0;
      mode_r   <= {DET_ML, DET_ML};
    end else if (i_load) begin
      target_r[i_tag] <= i_target;
      mode_r[i_tag]   <= i_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taps_r <= '0;
    end else begin
      taps_r <= i_taps;
    end
  end

  // -------------------------------------------------------------------------
  // Half-level sums and prediction products
  // -------------------------------------------------------------------------
  // Half level p belongs to the branches whose newest bit is 1, with b(k-1),
  // b(k-2), b(k-3) in bits 2, 1, 0 of p. The rounding constants of both
  // quantizers are folded into the sums. An ML copy runs with zero taps.
  logic signed [SUM_W-1:0]                  sum_r        [2][8];
  logic        [      1:0][4:0][PRED_W-1:0] pred_sum_r;
  logic        [      1:0][4:0][PRED_W-1:0] pred_carry_r;
  np_tap_t     [      1:0][1:0]             taps_eff;
  np_tap_t     [      1:0][1:0]             taps_s2_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < 8; p++) begin
        sum_r[c][p] <= SUM_W'($signed(target_r[c][0])) +
            (p[2] ? SUM_W'($signed(target_r[c][1])) : -SUM_W'($signed(target_r[c][1]))) +
            (p[1] ? SUM_W'($signed(target_r[c][2])) : -SUM_W'($signed(target_r[c][2]))) +
            (p[0] ? SUM_W'($signed(target_r[c][3])) : -SUM_W'($signed(target_r[c][3]))) +
            SUM_W'(2 ** (Y_SHIFT - 1));
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    assign taps_eff[c] = (mode_r[c] == DET_NP) ? taps_r : '0;

    for (genvar j = 1; j <= 5; j++) begin : g_pred
      logic [PRED_W-1:0] newer_sum;
      logic [PRED_W-1:0] newer_carry;
      logic [PRED_W-1:0] older_sum;
      logic [PRED_W-1:0] older_carry;
      logic [PRED_W-1:0] tree_sum;
      logic [PRED_W-1:0] tree_carry;
      tgt_t              newer_tap;
      tgt_t              older_tap;

      assign newer_tap = (j <= TGT_TAPS) ? target_r[c][(j-1)%TGT_TAPS] : '0;
      assign older_tap = (j >= 2) ? target_r[c][(j+TGT_TAPS-2)%TGT_TAPS] : '0;

      // q(j) = (p1 g(j-1) + p2 g(j-2) + 256) >> 9
      wgx_booth_mul #(
          .A_W(TGT_W),
          .B_W(NP_TAP_W),
          .P_W(PRED_W)
      ) u_newer (
          .i_a     (newer_tap),
          .i_b     (taps_eff[c][0]),
          .i_addend(PRED_ROUND),
          .o_sum   (newer_sum),
          .o_carry (newer_carry)
      );

      wgx_booth_mul #(
          .A_W(TGT_W),
          .B_W(NP_TAP_W),
          .P_W(PRED_W)
      ) u_older (
          .i_a     (older_tap),
          .i_b     (taps_eff[c][1]),
          .i_addend('0),
          .o_sum   (older_sum),
          .o_carry (older_carry)
      );

      wgx_csa_tree #(
          .ROWS (4),
          .WIDTH(PRED_W)
      ) u_tree (
          .i_rows ({newer_sum, newer_carry, older_sum, older_carry}),
          .o_sum  (tree_sum),
          .o_carry(tree_carry)
      );

      always_ff @(posedge i_clk) begin
        pred_sum_r[c][j-1]   <= tree_sum;
        pred_carry_r[c][j-1] <= tree_carry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    taps_s2_r <= taps_eff;
  end

  // -------------------------------------------------------------------------
  // Quantized half levels and prediction taps
  // -------------------------------------------------------------------------
  level_t  [1:0][7:0] levels_s3_r;
  pred_t   [1:0][4:0] pred_s3_r;
  np_tap_t [1:0][1:0] taps_s3_r;
  logic    [1:0][4:0][PRED_W-1:0] pred_total;

  for (genvar c = 0; c < 2; c++) begin : g_pred_add
    for (genvar j = 0; j < 5; j++) begin : g_tap
      wgx_add_fast #(
          .WIDTH(PRED_W)
      ) u_add (
          .i_a    (pred_sum_r[c][j]),
          .i_b    (pred_carry_r[c][j]),
          .i_carry(1'b0),
          .o_sum  (pred_total[c][j])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < 8; p++) begin
        logic signed [SCALE_W-1:0] scaled;
        scaled = sum_r[c][p][SUM_W-1:Y_SHIFT];
        if (scaled > YQ_HIGH) begin
          levels_s3_r[c][p] <= level_t'(YQ_HIGH);
        end else if (scaled < YQ_LOW) begin
          levels_s3_r[c][p] <= level_t'(YQ_LOW);
        end else begin
          levels_s3_r[c][p] <= level_t'(scaled);
        end
      end
      for (int j = 0; j < 5; j++) begin
        logic signed [PRED_SCALE_W-1:0] scaled;
        scaled = pred_total[c][j][PRED_W-1:PRED_SHIFT];
        if (scaled > Q_HIGH) begin
          pred_s3_r[c][j] <= pred_t'(Q_HIGH);
        end else if (scaled < Q_LOW) begin
          pred_s3_r[c][j] <= pred_t'(Q_LOW);
        end else begin
          pred_s3_r[c][j] <= pred_t'(scaled);
        end
      end
    end
    taps_s3_r <= taps_s2_r;
  end

  // -------------------------------------------------------------------------
  // Whitened levels
  // -------------------------------------------------------------------------
  // Level m holds b(k-1) to b(k-5) in bits 4 to 0 and has newest bit 1. The
  // table is in half steps, so the ML part enters twice. The prediction tap
  // q(j) enters with the sign opposite to bit k-j.
  wlevel_t [1:0][31:0] wlevels_r;
  level_t  [1:0][ 7:0] levels_s4_r;
  pred_t   [1:0][ 4:0] pred_s4_r;
  np_tap_t [1:0][ 1:0] taps_s4_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int m = 0; m < 32; m++) begin
        wlevel_t total;
        total = wlevel_t'(levels_s3_r[c][m>>2]) <<< 1;
        for (int j = 1; j <= 5; j++) begin
          if (m[5-j]) begin
            total = total - wlevel_t'(pred_s3_r[c][j-1]);
          end else begin
            total = total + wlevel_t'(pred_s3_r[c][j-1]);
          end
        end
        wlevels_r[c][m] <= total;
      end
    end
    levels_s4_r <= levels_s3_r;
    pred_s4_r   <= pred_s3_r;
    taps_s4_r   <= taps_s3_r;
  end

  // -------------------------------------------------------------------------
  // Squares
  // -------------------------------------------------------------------------
  logic    [1:0][31:0][SQ_W-1:0] squares_r;
  logic    [1:0][31:0][SQ_PROD_W-1:0] square_full;
  level_t  [1:0][ 7:0] levels_s5_r;
  pred_t   [1:0][ 4:0] pred_s5_r;
  np_tap_t [1:0][ 1:0] taps_s5_r;

  for (genvar c = 0; c < 2; c++) begin : g_square_copy
    for (genvar m = 0; m < 32; m++) begin : g_square
      logic [SQ_PROD_W-1:0] square_sum;
      logic [SQ_PROD_W-1:0] square_carry;

      wgx_booth_mul #(
          .A_W(LVL_W),
          .B_W(LVL_W),
          .P_W(SQ_PROD_W)
      ) u_mul (
          .i_a     (wlevels_r[c][m]),
          .i_b     (wlevels_r[c][m]),
          .i_addend('0),
          .o_sum   (square_sum),
          .o_carry (square_carry)
      );

      wgx_add_fast #(
          .WIDTH(SQ_PROD_W)
      ) u_add (
          .i_a    (square_sum),
          .i_b    (square_carry),
          .i_carry(1'b0),
          .o_sum  (square_full[c][m])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int m = 0; m < 32; m++) begin
        squares_r[c][m] <= square_full[c][m][SQ_W-1:0];
      end
    end
    levels_s5_r <= levels_s4_r;
    pred_s5_r   <= pred_s4_r;
    taps_s5_r   <= taps_s4_r;
  end

  assign o_taps    = taps_s5_r;
  assign o_levels  = levels_s5_r;
  assign o_pred    = pred_s5_r;
  assign o_squares = squares_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (LVL_W < Q_W + 3 || SQ_W < 2 * LVL_W - 2) begin : g_bad_width
    $error("wgx_det_levels: LVL_W %0d or SQ_W %0d too narrow for the table", LVL_W, SQ_W);
  end

endmodule
