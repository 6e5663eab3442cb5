// ---------------------------------------------------------------------------
// wgx_eq_error.sv  Ideal samples, error and LMS gradient
// ---------------------------------------------------------------------------

module wgx_eq_error
  import wgx_pkg::*;
#(
    parameter int GRAD_W  = TS_W + $clog2(LANES) + 1,
    parameter int EPOCH_W = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  cblk_t                                i_chk,
    input  ablk_t                                i_align,
    input  tgt_t  [    TGT_TAPS-1:0]             i_target,
    input  logic                                 i_adapt,
    input  logic  [             4:0]             i_mu_shift,
    input  logic  [EQ_TAP_IDX_W-1:0]             i_main_tap,
    input  logic  [     EPOCH_W-1:0]             i_epoch,
    output eblk_t                                o_err,
    output logic                                 o_grad_valid,
    output logic                                 o_grad_adapt,
    output logic  [             4:0]             o_grad_mu_shift,
    output logic  [EQ_TAP_IDX_W-1:0]             o_grad_main_tap,
    output logic  [     EPOCH_W-1:0]             o_grad_epoch,
    output logic  [     EQ_TAPS-1:0][GRAD_W-1:0] o_grad
);

  localparam int A_HIST = TGT_TAPS - 1;
  localparam int A_WIN = A_HIST + LANES;
  localparam int X_HIST = EQ_TAPS - 1;
  localparam int X_WIN = X_HIST + LANES;
  localparam int LEVEL_W = TGT_W;
  localparam int YSUM_W = LEVEL_W + $clog2(TGT_TAPS);
  localparam int ESUM_W = YHAT_W + 1;
  localparam int TERM_W = TS_W + 1;
  localparam int PAIR_W = TERM_W + 1;
  localparam int PAIRS = LANES / 2;

  localparam logic signed [YSUM_W-1:0] YHAT_MAX = YSUM_W'((2 ** (Y_W - 1)) - 1);
  localparam logic signed [YSUM_W-1:0] YHAT_MIN = -YSUM_W'(2 ** (Y_W - 1));

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [YSUM_W-1:0] ysum_t;
  typedef logic signed [ESUM_W-1:0] esum_t;

  // Settings of the step a block forms, carried along with the block
  typedef struct packed {
    logic                    adapt;
    logic [4:0]              mu_shift;
    logic [EQ_TAP_IDX_W-1:0] main_tap;
    logic [EPOCH_W-1:0]      epoch;
  } step_ctx_t;

  // -------------------------------------------------------------------------
  // Bit choice, history and target
  // -------------------------------------------------------------------------
  logic      [  A_HIST-1:0] a_hist_r;
  logic      [   A_WIN-1:0] a_win;
  tsamp_t    [  X_HIST-1:0] x_hist_r;
  tsamp_t    [   X_WIN-1:0] x_win;

  blk_hdr_t                 s1_hdr_r;
  logic      [   LANES-1:0] s1_checked_r;
  logic                     s1_locked_r;
  logic      [   A_WIN-1:0] s1_a_r;
  y_t        [   LANES-1:0] s1_y_r;
  tsamp_t    [   X_WIN-1:0] s1_x_r;
  level_t    [TGT_TAPS-1:0] s1_gpos_r;
  level_t    [TGT_TAPS-1:0] s1_gneg_r;
  step_ctx_t                s1_step_r;

  // Bit k of the window holds a(k - A_HIST). Before the gate's first bit the
  // history reads as bit 0, that is a = -1.
  always_comb begin
    a_win = {
      (i_chk.locked ? i_chk.ref_bits : i_chk.bits), (i_chk.hdr.first ? A_HIST'(0) : a_hist_r)
    };
    for (int m = 0; m < X_HIST; m++) begin
      x_win[m] = i_chk.hdr.first ? '0 : x_hist_r[m];
    end
    for (int k = 0; k < LANES; k++) begin
      x_win[X_HIST+k] = i_align.x[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_hist_r <= '0;
      x_hist_r <= '0;
    end else if (i_chk.hdr.valid) begin
      a_hist_r <= a_win[A_WIN-1:LANES];
      x_hist_r <= x_win[X_WIN-1:LANES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_hdr_r <= '0;
    end else begin
      s1_hdr_r <= i_chk.hdr;
    end
  end

  // Negated taps keep the tap width. No tap is the most negative value,
  // because the gain is at most 1,023 and the custom taps are 10-bit.
  always_ff @(posedge i_clk) begin
    s1_checked_r <= i_chk.checked;
    s1_locked_r  <= i_chk.locked;
    s1_a_r       <= a_win;
    s1_y_r       <= i_align.y;
    s1_x_r       <= x_win;
    for (int j = 0; j < TGT_TAPS; j++) begin
      s1_gpos_r[j] <= LEVEL_W'(i_target[j]);
      s1_gneg_r[j] <= -LEVEL_W'(i_target[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_step_r <= '0;
    end else begin
      s1_step_r.adapt    <= i_adapt;
      s1_step_r.mu_shift <= i_mu_shift;
      s1_step_r.main_tap <= i_main_tap;
      s1_step_r.epoch    <= i_epoch;
    end
  end

  // -------------------------------------------------------------------------
  // Ideal samples
  // -------------------------------------------------------------------------
  ysum_t     [LANES-1:0] yhat_sum;
  yhat_t     [LANES-1:0] yhat_nxt;

  blk_hdr_t              s2_hdr_r;
  logic      [LANES-1:0] s2_checked_r;
  logic                  s2_locked_r;
  y_t        [LANES-1:0] s2_y_r;
  tsamp_t    [X_WIN-1:0] s2_x_r;
  yhat_t     [LANES-1:0] s2_yhat_r;
  step_ctx_t             s2_step_r;

  // The sum is clipped to the range of y rather than of yhat_t. A target
  // whose levels lie beyond that range then meets a saturated equalizer
  // output with an error of 0.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      yhat_sum[k] = '0;
      for (int j = 0; j < TGT_TAPS; j++) begin
        yhat_sum[k] = yhat_sum[k] + YSUM_W'(s1_a_r[A_HIST+k-j] ? s1_gpos_r[j] : s1_gneg_r[j]);
      end
      if (yhat_sum[k] > YHAT_MAX) begin
        yhat_nxt[k] = YHAT_MAX[YHAT_W-1:0];
      end else if (yhat_sum[k] < YHAT_MIN) begin
        yhat_nxt[k] = YHAT_MIN[YHAT_W-1:0];
      end else begin
        yhat_nxt[k] = yhat_sum[k][YHAT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_hdr_r  <= '0;
      s2_step_r <= '0;
    end else begin
      s2_hdr_r  <= s1_hdr_r;
      s2_step_r <= s1_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_checked_r <= s1_checked_r;
    s2_locked_r  <= s1_locked_r;
    s2_y_r       <= s1_y_r;
    s2_x_r       <= s1_x_r;
    s2_yhat_r    <= yhat_nxt;
  end

  // -------------------------------------------------------------------------
  // Error
  // -------------------------------------------------------------------------
  esum_t     [LANES-1:0] err_diff;
  eblk_t                 err_nxt;
  eblk_t                 err_r;
  tsamp_t    [X_WIN-1:0] s3_x_r;
  step_ctx_t             s3_step_r;

  always_comb begin
    err_nxt         = '0;
    err_nxt.hdr     = s2_hdr_r;
    err_nxt.checked = s2_checked_r;
    err_nxt.locked  = s2_locked_r;
    for (int k = 0; k < LANES; k++) begin
      err_diff[k] = ESUM_W'(s2_y_r[k]) - ESUM_W'(s2_yhat_r[k]);
      if (s2_hdr_r.valid && COUNT_W'(k) < s2_hdr_r.count) begin
        err_nxt.yhat[k]  = s2_yhat_r[k];
        err_nxt.error[k] = err_diff[k][ERR_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r     <= '0;
      s3_step_r <= '0;
    end else begin
      err_r     <= err_nxt;
      s3_step_r <= s2_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_x_r <= s2_x_r;
  end

  assign o_err = err_r;

  // -------------------------------------------------------------------------
  // Gradient, the lane sum of -sign(e(k)) * x(k - i)
  // -------------------------------------------------------------------------
  term_t     [EQ_TAPS-1:0][ LANES-1:0] term;
  pair_t     [EQ_TAPS-1:0][ PAIRS-1:0] pair_r;
  logic                                pair_valid_r;
  step_ctx_t                           pair_step_r;
  logic      [EQ_TAPS-1:0][GRAD_W-1:0] grad_nxt;
  logic      [EQ_TAPS-1:0][GRAD_W-1:0] grad_r;
  logic                                grad_valid_r;
  step_ctx_t                           grad_step_r;

  // Lanes past count carry a zero error and add nothing
  always_comb begin
    for (int i = 0; i < EQ_TAPS; i++) begin
      for (int k = 0; k < LANES; k++) begin
        if (err_r.error[k] == '0) begin
          term[i][k] = '0;
        end else if (err_r.error[k][ERR_W-1]) begin
          term[i][k] = TERM_W'(s3_x_r[X_HIST+k-i]);
        end else begin
          term[i][k] = -TERM_W'(s3_x_r[X_HIST+k-i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < EQ_TAPS; i++) begin
      for (int q = 0; q < PAIRS; q++) begin
        pair_r[i][q] <= PAIR_W'(term[i][2*q]) + PAIR_W'(term[i][2*q+1]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < EQ_TAPS; i++) begin
      grad_nxt[i] = '0;
      for (int q = 0; q < PAIRS; q++) begin
        grad_nxt[i] = grad_nxt[i] + GRAD_W'(pair_r[i][q]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    grad_r <= grad_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      pair_step_r  <= '0;
      grad_valid_r <= 1'b0;
      grad_step_r  <= '0;
    end else begin
      pair_valid_r <= err_r.hdr.valid;
      pair_step_r  <= s3_step_r;
      grad_valid_r <= pair_valid_r;
      grad_step_r  <= pair_step_r;
    end
  end

  assign o_grad_valid    = grad_valid_r;
  assign o_grad_adapt    = grad_step_r.adapt;
  assign o_grad_mu_shift = grad_step_r.mu_shift;
  assign o_grad_main_tap = grad_step_r.main_tap;
  assign o_grad_epoch    = grad_step_r.epoch;
  assign o_grad          = grad_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (ERR_LATENCY != 3) begin : g_bad_latency
    $error("wgx_eq_error: three stages do not give ERR_LATENCY %0d", ERR_LATENCY);
  end

  // y and the clipped yhat share one range, so e needs no saturation
  if (ERR_W < Y_W + 1) begin : g_narrow_error
    $error("wgx_eq_error: ERR_W %0d cannot hold y - yhat", ERR_W);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk.hdr.valid == i_align.hdr.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_chk.hdr.valid || i_chk.hdr == i_align.hdr);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_chk.hdr.valid || i_chk.hdr.count <= COUNT_W'(LANES));
  for (genvar j = 0; j < TGT_TAPS; j++) begin : g_tap_range
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_chk.hdr.valid || i_target[j] != tgt_t'(-(2 ** (TGT_W - 1))));
  end

endmodule
