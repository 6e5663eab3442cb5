// ---------------------------------------------------------------------------
// wgx_equalizer.sv  Adaptive equalizer with error stage and alignment
// ---------------------------------------------------------------------------

module wgx_equalizer
  import wgx_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  rblk_t           i_blk,
    input  gate_ctx_t       i_ctx,
    input  cblk_t           i_chk,
    output yblk_t           o_y,
    output eblk_t           o_err,
    output ablk_t           o_align,
    output np_tap_t   [1:0] o_np_taps,
    output pblk_t           o_eps
);

  localparam int GRAD_W = TS_W + $clog2(LANES) + 1;

  logic                                   first;
  logic                                   load;
  tap_t   [EQ_TAPS-1:0]                   taps;
  tap_t   [EQ_TAPS-1:0]                   fir_taps;

  tgt_t   [        1:0][    TGT_TAPS-1:0] target_r;
  logic   [        1:0]                   adapt_r;
  logic   [        1:0][             4:0] mu_shift_r;
  logic   [        1:0][EQ_TAP_IDX_W-1:0] main_tap_r;

  yblk_t                                  y;
  tsamp_t [  LANES-1:0]                   x;
  tsamp_t [  LANES-1:0]                   offs;
  ablk_t                                  entry;
  ablk_t                                  align;

  logic                                   grad_valid;
  logic                                   grad_tag;
  logic   [EQ_TAPS-1:0][      GRAD_W-1:0] grad;
  eblk_t                                  err;

  // -------------------------------------------------------------------------
  // Gate context copies
  // -------------------------------------------------------------------------
  assign first = i_blk.hdr.valid && i_blk.hdr.first;
  assign load  = first && (i_ctx.cmd_first || !(i_ctx.measure || i_ctx.average));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r   <= '0;
      adapt_r    <= '0;
      mu_shift_r <= '0;
      main_tap_r <= '0;
    end else if (first) begin
      target_r[i_blk.hdr.tag] <= i_ctx.target;
      adapt_r[i_blk.hdr.tag]    <= i_ctx.eq_adapt && !i_ctx.setup.eq_freeze;
      mu_shift_r[i_blk.hdr.tag] <= i_ctx.setup.mu_shift;
      main_tap_r[i_blk.hdr.tag] <= i_ctx.setup.main_tap;
    end
  end

  // -------------------------------------------------------------------------
  // Filter
  // -------------------------------------------------------------------------
  // A loading block is filtered with the taps it loads
  assign fir_taps = load ? i_ctx.setup.eq_taps : taps;

  wgx_eq_fir u_fir (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_blk  (i_blk),
      .i_taps (fir_taps),
      .o_y    (y),
      .o_x    (x),
      .o_offs (offs)
  );

  assign o_y = y;

  // -------------------------------------------------------------------------
  // Alignment with the checker output
  // -------------------------------------------------------------------------
  // Pass tag delayed by the two filter stages
  logic [1:0][1:0] pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= '0;
    end else begin
      pass_r <= {pass_r[0], i_blk.pass};
    end
  end

  always_comb begin
    entry.hdr  = y.hdr;
    entry.pass = pass_r[1];
    entry.x    = x;
    entry.y    = y.lane;
    entry.offs = offs;
  end

  wgx_eq_align #(
      .DELAY(DET_LATENCY + CHK_LATENCY)
  ) u_align (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_entry(entry),
      .o_entry(align)
  );

  assign o_align = align;

  // -------------------------------------------------------------------------
  // Error stage and adaptation
  // -------------------------------------------------------------------------
  wgx_eq_error #(
      .GRAD_W(GRAD_W)
  ) u_error (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chk       (i_chk),
      .i_align     (align),
      .i_target    (target_r),
      .o_err       (err),
      .o_grad_valid(grad_valid),
      .o_grad_tag  (grad_tag),
      .o_grad      (grad)
  );

  wgx_eq_lms #(
      .GRAD_W(GRAD_W)
  ) u_lms (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_first     (first),
      .i_first_tag (i_blk.hdr.tag),
      .i_load      (load),
      .i_load_taps (i_ctx.setup.eq_taps),
      .i_grad_valid(grad_valid),
      .i_grad_tag  (grad_tag),
      .i_grad      (grad),
      .i_adapt     (adapt_r),
      .i_mu_shift  (mu_shift_r),
      .i_main_tap  (main_tap_r),
      .o_taps      (taps)
  );

  assign o_err = err;

  // -------------------------------------------------------------------------
  // Noise predictor
  // -------------------------------------------------------------------------
  wgx_eq_pred u_pred (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_first      (first),
      .i_first_tag  (i_blk.hdr.tag),
      .i_load       (load),
      .i_load_taps  (i_ctx.setup.np_taps),
      .i_det_mode   (i_ctx.det_mode),
      .i_adapt      (i_ctx.setup.np_adapt),
      .i_freeze     (i_ctx.setup.np_freeze),
      .i_mu_shift   (i_ctx.setup.np_mu_shift),
      .i_err_hdr    (err.hdr),
      .i_err_checked(err.checked),
      .i_err_error  (err.error),
      .o_taps       (o_np_taps),
      .o_eps        (o_eps)
  );

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // A tag's context copy is in use from the gate's first block at the filter
  // until the step of its last block is scaled, two cycles after o_err. The
  // next gate of that tag must not arrive before.
  logic [1:0] tag_busy_r;
  logic [1:0] last_out_r;
  logic [1:0] last_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r <= '0;
      last_out_r <= '0;
      last_tag_r <= '0;
    end else begin
      last_out_r <= {last_out_r[0], o_err.hdr.valid && o_err.hdr.last};
      last_tag_r <= {last_tag_r[0], o_err.hdr.tag};
      if (last_out_r[1]) begin
        tag_busy_r[last_tag_r[1]] <= 1'b0;
      end
      if (first) begin
        tag_busy_r[i_blk.hdr.tag] <= 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || !tag_busy_r[i_blk.hdr.tag]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || !$isunknown(
      i_ctx.setup.eq_taps
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || i_ctx.setup.main_tap < EQ_TAP_IDX_W'(EQ_TAPS));

endmodule
