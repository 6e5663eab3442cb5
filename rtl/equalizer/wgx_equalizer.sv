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
  localparam int EPOCH_W = 4;
  localparam int CTX_DEPTH = 8;
  localparam int FILL_W = $clog2(CTX_DEPTH + 1);

  // Context of a gate for the error stage and the steps it forms
  typedef struct packed {
    tgt_t [TGT_TAPS-1:0]     target;
    logic                    adapt;
    logic [4:0]              mu_shift;
    logic [EQ_TAP_IDX_W-1:0] main_tap;
    logic [EPOCH_W-1:0]      epoch;
  } err_ctx_t;

  logic                                    first;
  logic                                    load;
  logic                                    loads_r;
  tap_t     [     EQ_TAPS-1:0]             load_taps_r;
  tap_t     [     EQ_TAPS-1:0]             taps;
  tap_t     [     EQ_TAPS-1:0]             fir_taps;

  logic     [     EPOCH_W-1:0]             epoch_r;
  logic     [     EPOCH_W-1:0]             epoch_nxt;
  logic                                    first_r;
  tgt_t     [    TGT_TAPS-1:0]             target_r;
  logic                                    adapt_r;
  logic     [             4:0]             mu_shift_r;
  logic     [EQ_TAP_IDX_W-1:0]             main_tap_r;
  err_ctx_t                                push_ctx;
  logic                                    queue_ready;
  logic                                    queue_valid;
  err_ctx_t                                queue_head;
  logic     [      FILL_W-1:0]             queue_count;
  logic                                    chk_first;
  logic                                    take;
  err_ctx_t                                chk_ctx_r;
  err_ctx_t                                chk_ctx;

  yblk_t                                   y;
  tsamp_t   [       LANES-1:0]             x;
  tsamp_t   [       LANES-1:0]             offs;
  ablk_t                                   entry;
  ablk_t                                   align;

  logic                                    grad_valid;
  logic                                    grad_adapt;
  logic     [             4:0]             grad_mu_shift;
  logic     [EQ_TAP_IDX_W-1:0]             grad_main_tap;
  logic     [     EPOCH_W-1:0]             grad_epoch;
  logic     [     EQ_TAPS-1:0][GRAD_W-1:0] grad;
  eblk_t                                   err;

  // -------------------------------------------------------------------------
  // Load epoch at the filter
  // -------------------------------------------------------------------------
  // The context is steady for many cycles before a gate's first block
  // reaches the filter. The load decision and the loaded taps are therefore
  // taken from registers, which keeps the port delay of the context out of
  // the path to the filter's products.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loads_r <= 1'b0;
    end else begin
      loads_r <= i_ctx.cmd_first || !(i_ctx.measure || i_ctx.average);
    end
  end

  always_ff @(posedge i_clk) begin
    load_taps_r <= i_ctx.setup.eq_taps;
  end

  // The epoch counts loads. A step whose gate carries an older epoch than the
  // filter belongs to a gate before the last load and is dropped.
  assign first     = i_blk.hdr.valid && i_blk.hdr.first;
  assign load      = first && loads_r;
  assign epoch_nxt = load ? epoch_r + 1'b1 : epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else begin
      epoch_r <= epoch_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Gate context queue
  // -------------------------------------------------------------------------
  // Gates rising 40 cycles apart put up to eight gates between the filter and
  // the error stage, so each gate's context waits in order for its first
  // block to reach the error stage. The push follows the first block by a
  // cycle, which keeps the filter's load select off the queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else begin
      first_r <= first;
    end
  end

  always_ff @(posedge i_clk) begin
    target_r   <= i_ctx.target;
    adapt_r    <= i_ctx.eq_adapt && !i_ctx.setup.eq_freeze;
    mu_shift_r <= i_ctx.setup.mu_shift;
    main_tap_r <= i_ctx.setup.main_tap;
  end

  always_comb begin
    push_ctx.target   = target_r;
    push_ctx.adapt    = adapt_r;
    push_ctx.mu_shift = mu_shift_r;
    push_ctx.main_tap = main_tap_r;
    push_ctx.epoch    = epoch_r;
  end

  wgx_fifo #(
      .WIDTH($bits(err_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(first_r),
      .o_ready(queue_ready),
      .i_data (push_ctx),
      .o_valid(queue_valid),
      .i_ready(take),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  assign chk_first = i_chk.hdr.valid && i_chk.hdr.first;
  assign take      = chk_first && queue_valid;
  assign chk_ctx   = take ? queue_head : chk_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_ctx_r <= '0;
    end else begin
      chk_ctx_r <= chk_ctx;
    end
  end

  // -------------------------------------------------------------------------
  // Filter
  // -------------------------------------------------------------------------
  // A loading block is filtered with the taps it loads
  assign fir_taps = load ? load_taps_r : taps;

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
      .GRAD_W (GRAD_W),
      .EPOCH_W(EPOCH_W)
  ) u_error (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chk          (i_chk),
      .i_align        (align),
      .i_target       (chk_ctx.target),
      .i_adapt        (chk_ctx.adapt),
      .i_mu_shift     (chk_ctx.mu_shift),
      .i_main_tap     (chk_ctx.main_tap),
      .i_epoch        (chk_ctx.epoch),
      .o_err          (err),
      .o_grad_valid   (grad_valid),
      .o_grad_adapt   (grad_adapt),
      .o_grad_mu_shift(grad_mu_shift),
      .o_grad_main_tap(grad_main_tap),
      .o_grad_epoch   (grad_epoch),
      .o_grad         (grad)
  );

  wgx_eq_lms #(
      .GRAD_W (GRAD_W),
      .EPOCH_W(EPOCH_W)
  ) u_lms (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_first        (first),
      .i_load         (load),
      .i_load_taps    (load_taps_r),
      .i_epoch        (epoch_r),
      .i_grad_valid   (grad_valid),
      .i_grad_adapt   (grad_adapt),
      .i_grad_mu_shift(grad_mu_shift),
      .i_grad_main_tap(grad_main_tap),
      .i_grad_epoch   (grad_epoch),
      .i_grad         (grad),
      .o_taps         (taps)
  );

  assign o_err = err;

  // -------------------------------------------------------------------------
  // Noise predictor
  // -------------------------------------------------------------------------
  wgx_eq_pred u_pred (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_first      (first),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first_r || queue_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !chk_first || queue_count != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || !$isunknown(load_taps_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || $stable(i_ctx.cmd_first));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || $stable(i_ctx.measure));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || $stable(i_ctx.average));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || $stable(i_ctx.setup.eq_taps));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first || i_ctx.setup.main_tap < EQ_TAP_IDX_W'(EQ_TAPS));

endmodule
