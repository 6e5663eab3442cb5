// ---------------------------------------------------------------------------
// wgx_eq_pred.sv  Noise predictor taps, prediction error and adaptation
// ---------------------------------------------------------------------------

module wgx_eq_pred
  import wgx_pkg::*;
#(
    parameter int FRAC_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_first,
    input  logic                  i_load,
    input  np_tap_t   [      1:0] i_load_taps,
    input  det_mode_e             i_det_mode,
    input  logic                  i_adapt,
    input  logic                  i_freeze,
    input  logic      [      4:0] i_mu_shift,
    input  blk_hdr_t              i_err_hdr,
    input  logic      [LANES-1:0] i_err_checked,
    input  err_t      [LANES-1:0] i_err_error,
    output np_tap_t   [      1:0] o_taps,
    output pblk_t                 o_eps
);

  localparam int ORDER = 2;
  localparam int E_WIN = ORDER + LANES;
  localparam int ACC_W = NP_TAP_W + FRAC_W;
  localparam int U_W = ERR_W + NP_TAP_W + 1;
  localparam int TERM_W = ERR_W + 1;
  localparam int GRAD_W = TERM_W + $clog2(LANES);
  localparam int DELTA_W = GRAD_W + FRAC_W;
  localparam int CLAMP_W = ACC_W + 1;
  localparam int NEXT_W = ACC_W + 2;
  localparam int ROWS = 5;
  localparam int EPOCH_W = 4;
  localparam int CTX_DEPTH = 8;
  localparam int FILL_W = $clog2(CTX_DEPTH + 1);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [CLAMP_W-1:0] step_t;
  typedef logic [U_W-1:0] word_t;
  typedef logic [GRAD_W-1:0] grad_t;

  localparam step_t CLAMP_MAX = {1'b0, {(CLAMP_W - 1) {1'b1}}};
  localparam step_t CLAMP_MIN = {1'b1, {(CLAMP_W - 1) {1'b0}}};

  // Context of a gate, queued at its first block at the filter
  typedef struct packed {
    logic                np;
    logic                adapt;
    logic [4:0]          mu_shift;
    logic                load;
    np_tap_t [ORDER-1:0] load_taps;
    logic [EPOCH_W-1:0]  epoch;
  } pred_ctx_t;

  // -------------------------------------------------------------------------
  // Gate contexts at the filter
  // -------------------------------------------------------------------------
  // The epoch counts loads. Every gate carries the epoch after its own load,
  // so gates that share the taps carry the same epoch. The gate's start is
  // registered first, which keeps the filter's load select off this logic.
  logic                    first_r;
  logic                    load_r;
  logic                    np_r;
  logic                    adapt_r;
  logic      [        4:0] mu_shift_r;
  np_tap_t   [  ORDER-1:0] load_taps_r;
  logic      [EPOCH_W-1:0] epoch_r;
  logic      [EPOCH_W-1:0] epoch_nxt;
  pred_ctx_t               push_ctx;
  logic                    queue_ready;
  logic                    queue_valid;
  pred_ctx_t               queue_head;
  logic      [ FILL_W-1:0] queue_count;
  logic                    err_first;
  logic                    take;
  logic                    pop;
  logic                    head_valid_r;
  pred_ctx_t               head_r;
  np_tap_t   [  ORDER-1:0] pend_taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
      load_r  <= 1'b0;
    end else begin
      first_r <= i_first;
      load_r  <= i_first && i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    np_r        <= (i_det_mode == DET_NP);
    adapt_r     <= (i_det_mode == DET_NP) && i_adapt && !i_freeze;
    mu_shift_r  <= i_mu_shift;
    load_taps_r <= i_load_taps;
  end

  assign epoch_nxt = load_r ? epoch_r + 1'b1 : epoch_r;

  always_comb begin
    push_ctx.np        = np_r;
    push_ctx.adapt     = adapt_r;
    push_ctx.mu_shift  = mu_shift_r;
    push_ctx.load      = load_r;
    push_ctx.load_taps = load_taps_r;
    push_ctx.epoch     = epoch_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r     <= '0;
      pend_taps_r <= '0;
    end else begin
      epoch_r <= epoch_nxt;
      if (load_r) begin
        pend_taps_r <= load_taps_r;
      end
    end
  end

  // Up to eight gates lie between the filter and the error stage
  wgx_fifo #(
      .WIDTH($bits(pred_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(first_r),
      .o_ready(queue_ready),
      .i_data (push_ctx),
      .o_valid(queue_valid),
      .i_ready(pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // -------------------------------------------------------------------------
  // Gate context and taps at the error stage
  // -------------------------------------------------------------------------
  // One tap set serves the error stage. A loading gate loads it when its
  // first block reaches the error stage, and the steps still in flight from
  // the gates before it carry an older epoch and are dropped.
  logic                  err_load;
  pred_ctx_t             blk_ctx;
  pred_ctx_t             err_ctx_r;
  acc_t      [ORDER-1:0] acc_r;

  // The queue's head is held in a register, so that only a select lies
  // between the context and the products of the first block.
  assign pop = queue_valid && (!head_valid_r || take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (pop) begin
      head_valid_r <= 1'b1;
    end else if (take) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      head_r <= queue_head;
    end
  end

  assign err_first = i_err_hdr.valid && i_err_hdr.first;
  assign take      = err_first && head_valid_r;
  assign err_load  = take && head_r.load;
  assign blk_ctx   = take ? head_r : err_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_ctx_r <= '0;
    end else begin
      err_ctx_r <= blk_ctx;
    end
  end

  // The detector sees loaded taps from the cycle in which the gate's first
  // block leaves the filter until the error stage has loaded them too. Until
  // then the error stage still adapts the taps of the gates before it.
  logic pend;

  assign pend = (epoch_r != err_ctx_r.epoch);

  always_comb begin
    for (int i = 0; i < ORDER; i++) begin
      o_taps[i] = pend ? pend_taps_r[i] : acc_r[i][ACC_W-1-:NP_TAP_W];
    end
  end

  // -------------------------------------------------------------------------
  // Stage 0: error window and products
  // -------------------------------------------------------------------------
  // Lane k of the window holds e(k - ORDER), zero before the gate's first.
  err_t    [E_WIN-1:0]      e_win;
  err_t    [ORDER-1:0]      e_hist_r;
  np_tap_t [ORDER-1:0]      src_taps;
  np_tap_t [ORDER-1:0]      blk_taps;
  np_tap_t [ORDER-1:0]      inv_taps;
  word_t   [LANES-1:0][3:0] prod;

  always_comb begin
    for (int m = 0; m < ORDER; m++) begin
      e_win[m] = i_err_hdr.first ? '0 : e_hist_r[m];
    end
    for (int k = 0; k < LANES; k++) begin
      e_win[ORDER+k] = i_err_error[k];
    end
    for (int i = 0; i < ORDER; i++) begin
      src_taps[i] = err_load ? head_r.load_taps[i] : acc_r[i][ACC_W-1-:NP_TAP_W];
      blk_taps[i] = blk_ctx.np ? src_taps[i] : '0;
      inv_taps[i] = ~blk_taps[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_hist_r <= '0;
    end else if (i_err_hdr.valid) begin
      e_hist_r <= e_win[E_WIN-1:LANES];
    end
  end

  // p e = e - (~p) e - e, so each product is formed as (~p) e + e and the
  // whole of -(p1 e(k-1) + p2 e(k-2)) needs no negation of a tap.
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    for (genvar i = 0; i < ORDER; i++) begin : g_tap
      wgx_booth_mul #(
          .A_W(ERR_W),
          .B_W(NP_TAP_W),
          .P_W(U_W)
      ) u_mul (
          .i_a     (e_win[ORDER+k-1-i]),
          .i_b     (inv_taps[i]),
          .i_addend(U_W'(e_win[ORDER+k-1-i])),
          .o_sum   (prod[k][2*i]),
          .o_carry (prod[k][2*i+1])
      );
    end
  end

  blk_hdr_t                         s1_hdr_r;
  logic     [  LANES-1:0]           s1_checked_r;
  logic                             s1_adapt_r;
  logic     [        4:0]           s1_mu_r;
  logic     [EPOCH_W-1:0]           s1_epoch_r;
  err_t     [  E_WIN-1:0]           s1_e_r;
  word_t    [  LANES-1:0][ROWS-1:0] s1_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_hdr_r <= '0;
    end else begin
      s1_hdr_r <= i_err_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_checked_r <= i_err_checked;
    s1_adapt_r   <= blk_ctx.adapt;
    s1_mu_r      <= blk_ctx.mu_shift;
    s1_epoch_r   <= blk_ctx.epoch;
    s1_e_r       <= e_win;
    for (int k = 0; k < LANES; k++) begin
      s1_rows_r[k][0] <= U_W'($signed({i_err_error[k], {NP_TAP_FRAC_W{1'b1}}}));
      for (int r = 0; r < 4; r++) begin
        s1_rows_r[k][1+r] <= prod[k][r];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1: prediction error
  // -------------------------------------------------------------------------
  // eps = floor((128 e(k) + 127 - p1 e(k-1) - p2 e(k-2)) / 128)
  word_t [LANES-1:0] u_sum;
  word_t [LANES-1:0] u_carry;
  word_t [LANES-1:0] u;
  eps_t  [LANES-1:0] eps_nxt;

  for (genvar k = 0; k < LANES; k++) begin : g_eps
    wgx_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(U_W)
    ) u_tree (
        .i_rows (s1_rows_r[k]),
        .o_sum  (u_sum[k]),
        .o_carry(u_carry[k])
    );

    wgx_add_fast #(
        .WIDTH(U_W)
    ) u_add (
        .i_a    (u_sum[k]),
        .i_b    (u_carry[k]),
        .i_carry(1'b0),
        .o_sum  (u[k])
    );

    assign eps_nxt[k] = (COUNT_W'(k) < s1_hdr_r.count) ? eps_t'(u[k][U_W-1:NP_TAP_FRAC_W]) : '0;
  end

  pblk_t               s2_r;
  logic                s2_adapt_r;
  logic  [        4:0] s2_mu_r;
  logic  [EPOCH_W-1:0] s2_epoch_r;
  err_t  [  E_WIN-1:0] s2_e_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r <= '0;
    end else begin
      s2_r.hdr     <= s1_hdr_r;
      s2_r.checked <= s1_checked_r;
      s2_r.eps     <= eps_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_adapt_r <= s1_adapt_r;
    s2_mu_r    <= s1_mu_r;
    s2_epoch_r <= s1_epoch_r;
    s2_e_r   <= s1_e_r;
  end

  assign o_eps = s2_r;

  // -------------------------------------------------------------------------
  // Stage 2: lane sums of sgn(eps(k)) e(k - i)
  // -------------------------------------------------------------------------
  // Lanes past count carry eps = 0 and add nothing
  grad_t [ORDER-1:0][LANES-1:0] term;
  grad_t [ORDER-1:0]            grad_sum;
  grad_t [ORDER-1:0]            grad_carry;
  grad_t [ORDER-1:0]            grad_nxt;

  always_comb begin
    for (int i = 0; i < ORDER; i++) begin
      for (int k = 0; k < LANES; k++) begin
        if (s2_r.eps[k] == '0) begin
          term[i][k] = '0;
        end else if (s2_r.eps[k][EPS_W-1]) begin
          term[i][k] = -GRAD_W'(s2_e_r[ORDER+k-1-i]);
        end else begin
          term[i][k] = GRAD_W'(s2_e_r[ORDER+k-1-i]);
        end
      end
    end
  end

  for (genvar i = 0; i < ORDER; i++) begin : g_grad
    wgx_csa_tree #(
        .ROWS (LANES),
        .WIDTH(GRAD_W)
    ) u_tree (
        .i_rows (term[i]),
        .o_sum  (grad_sum[i]),
        .o_carry(grad_carry[i])
    );

    wgx_add_fast #(
        .WIDTH(GRAD_W)
    ) u_add (
        .i_a    (grad_sum[i]),
        .i_b    (grad_carry[i]),
        .i_carry(1'b0),
        .o_sum  (grad_nxt[i])
    );
  end

  grad_t [  ORDER-1:0] grad_r;
  logic                grad_valid_r;
  logic  [        4:0] grad_mu_r;
  logic  [EPOCH_W-1:0] grad_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grad_valid_r <= 1'b0;
    end else begin
      grad_valid_r <= s2_r.hdr.valid && s2_adapt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    grad_r       <= grad_nxt;
    grad_mu_r    <= s2_mu_r;
    grad_epoch_r <= s2_epoch_r;
  end

  // -------------------------------------------------------------------------
  // Stage 3: step scaling
  // -------------------------------------------------------------------------
  // A step is clamped to one bit more than the accumulator, which keeps the
  // accumulator add short. Any step the clamp changes saturates the tap anyway.
  delta_t [  ORDER-1:0] delta;
  step_t  [  ORDER-1:0] step_nxt;
  step_t  [  ORDER-1:0] step_r;
  logic                 step_valid_r;
  logic   [EPOCH_W-1:0] step_epoch_r;

  always_comb begin
    for (int i = 0; i < ORDER; i++) begin
      delta[i] = (DELTA_W'($signed(grad_r[i])) <<< FRAC_W) >>> grad_mu_r;
      if (delta[i][DELTA_W-1:CLAMP_W-1] == '0 || delta[i][DELTA_W-1:CLAMP_W-1] == '1) begin
        step_nxt[i] = delta[i][CLAMP_W-1:0];
      end else begin
        step_nxt[i] = delta[i][DELTA_W-1] ? CLAMP_MIN : CLAMP_MAX;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= grad_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r       <= step_nxt;
    step_epoch_r <= grad_epoch_r;
  end

  // -------------------------------------------------------------------------
  // Stage 4: tap accumulators
  // -------------------------------------------------------------------------
  // A load wins over a step in its cycle, and steps of the gates before that
  // load are dropped after it.
  logic             apply;
  acc_t [ORDER-1:0] acc_sum;
  acc_t [ORDER-1:0] acc_nxt;

  assign apply = step_valid_r && (step_epoch_r == err_ctx_r.epoch) && !err_load;

  for (genvar i = 0; i < ORDER; i++) begin : g_acc
    wgx_add_clip #(
        .WIDTH(NEXT_W),
        .SHIFT(0),
        .OUT_W(ACC_W)
    ) u_acc_sum (
        .i_sum  (NEXT_W'(acc_r[i])),
        .i_carry(NEXT_W'(step_r[i])),
        .o_value(acc_sum[i])
    );
  end

  always_comb begin
    for (int i = 0; i < ORDER; i++) begin
      if (err_load) begin
        acc_nxt[i] = {head_r.load_taps[i], FRAC_W'(0)};
      end else if (apply) begin
        acc_nxt[i] = acc_sum[i];
      end else begin
        acc_nxt[i] = acc_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= acc_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load || i_first);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first_r || queue_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !err_first || head_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count != '0 |=> head_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_first || !$isunknown(i_load));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_err_hdr.valid || i_err_hdr.count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_first && i_load) || !$isunknown(
      i_load_taps
  ));

endmodule
