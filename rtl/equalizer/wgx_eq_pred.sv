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
    input  logic                  i_first_tag,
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

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [CLAMP_W-1:0] step_t;
  typedef logic signed [NEXT_W-1:0] next_t;
  typedef logic [U_W-1:0] word_t;
  typedef logic [GRAD_W-1:0] grad_t;

  localparam acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam step_t CLAMP_MAX = {1'b0, {(CLAMP_W - 1) {1'b1}}};
  localparam step_t CLAMP_MIN = {1'b1, {(CLAMP_W - 1) {1'b0}}};

  // Context of a gate, copied per tag at its first block at the filter
  typedef struct packed {
    logic       np;
    logic       adapt;
    logic [4:0] mu_shift;
  } pred_ctx_t;

  // -------------------------------------------------------------------------
  // Gate contexts and tap sets
  // -------------------------------------------------------------------------
  // Two tap sets. A gate that loads takes the set that the gate before it
  // does not use, so the tail of that gate, still in the error stage, keeps
  // its own taps. A gate that does not load shares the set of the gate
  // before it. A load toggles its set's generation, and a step that carries
  // an older generation is dropped.
  pred_ctx_t [1:0]            ctx_r;
  logic      [1:0]            map_r;
  logic      [1:0]            gen_r;
  acc_t      [1:0][ORDER-1:0] acc_r;
  logic      [1:0]            shown_r;
  logic                       load_set;
  logic                       first_set;

  assign load_set  = !map_r[!i_first_tag];
  assign first_set = i_load ? load_set : map_r[!i_first_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r   <= '0;
      map_r   <= '0;
      gen_r   <= '0;
      shown_r <= '0;
    end else begin
      shown_r[1] <= shown_r[0];
      if (i_first) begin
        ctx_r[i_first_tag].np       <= (i_det_mode == DET_NP);
        ctx_r[i_first_tag].adapt    <= (i_det_mode == DET_NP) && i_adapt && !i_freeze;
        ctx_r[i_first_tag].mu_shift <= i_mu_shift;
        map_r[i_first_tag]          <= first_set;
        shown_r[0]                  <= first_set;
        if (i_load) begin
          gen_r[load_set] <= !gen_r[load_set];
        end
      end
    end
  end

  // The detector sees a loaded set from the cycle in which the gate's first
  // block leaves the filter.
  always_comb begin
    for (int i = 0; i < ORDER; i++) begin
      o_taps[i] = acc_r[shown_r[1]][i][ACC_W-1-:NP_TAP_W];
    end
  end

  // -------------------------------------------------------------------------
  // Stage 0: error window and products
  // -------------------------------------------------------------------------
  // Lane k of the window holds e(k - ORDER), zero before the gate's first.
  err_t      [E_WIN-1:0]      e_win;
  err_t      [ORDER-1:0]      e_hist_r;
  pred_ctx_t                  blk_ctx;
  logic                       blk_set;
  np_tap_t   [ORDER-1:0]      blk_taps;
  np_tap_t   [ORDER-1:0]      inv_taps;
  word_t     [LANES-1:0][3:0] prod;

  always_comb begin
    for (int m = 0; m < ORDER; m++) begin
      e_win[m] = i_err_hdr.first ? '0 : e_hist_r[m];
    end
    for (int k = 0; k < LANES; k++) begin
      e_win[ORDER+k] = i_err_error[k];
    end
    blk_ctx = ctx_r[i_err_hdr.tag];
    blk_set = map_r[i_err_hdr.tag];
    for (int i = 0; i < ORDER; i++) begin
      blk_taps[i] = blk_ctx.np ? acc_r[blk_set][i][ACC_W-1-:NP_TAP_W] : '0;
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

  blk_hdr_t                       s1_hdr_r;
  logic     [LANES-1:0]           s1_checked_r;
  logic                           s1_adapt_r;
  logic     [      4:0]           s1_mu_r;
  logic                           s1_set_r;
  logic                           s1_gen_r;
  err_t     [E_WIN-1:0]           s1_e_r;
  word_t    [LANES-1:0][ROWS-1:0] s1_rows_r;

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
    s1_set_r     <= blk_set;
    s1_gen_r     <= gen_r[blk_set];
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

  pblk_t             s2_r;
  logic              s2_adapt_r;
  logic  [      4:0] s2_mu_r;
  logic              s2_set_r;
  logic              s2_gen_r;
  err_t  [E_WIN-1:0] s2_e_r;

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
    s2_set_r <= s1_set_r;
    s2_gen_r <= s1_gen_r;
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

  grad_t [ORDER-1:0] grad_r;
  logic              grad_valid_r;
  logic  [      4:0] grad_mu_r;
  logic              grad_set_r;
  logic              grad_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grad_valid_r <= 1'b0;
    end else begin
      grad_valid_r <= s2_r.hdr.valid && s2_adapt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    grad_r     <= grad_nxt;
    grad_mu_r  <= s2_mu_r;
    grad_set_r <= s2_set_r;
    grad_gen_r <= s2_gen_r;
  end

  // -------------------------------------------------------------------------
  // Stage 3: step scaling
  // -------------------------------------------------------------------------
  // A step is clamped to one bit more than the accumulator, which keeps the
  // accumulator add short. Any step the clamp changes saturates the tap anyway.
  delta_t [ORDER-1:0] delta;
  step_t  [ORDER-1:0] step_nxt;
  step_t  [ORDER-1:0] step_r;
  logic               step_valid_r;
  logic               step_set_r;
  logic               step_gen_r;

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
    step_r     <= step_nxt;
    step_set_r <= grad_set_r;
    step_gen_r <= grad_gen_r;
  end

  // -------------------------------------------------------------------------
  // Stage 4: tap accumulators
  // -------------------------------------------------------------------------
  // A load wins over a step to the same set in its cycle, and steps aimed at
  // the set before that load are dropped after it. Both sets are summed and
  // the step's set picks the result, so the set select stays out of the
  // adder's path.
  logic                   apply;
  next_t [1:0][ORDER-1:0] acc_sum;
  acc_t  [1:0][ORDER-1:0] acc_nxt;

  assign apply = step_valid_r && (step_gen_r == gen_r[step_set_r]) &&
                 !(i_first && i_load && (load_set == step_set_r));

  for (genvar s = 0; s < 2; s++) begin : g_set
    for (genvar i = 0; i < ORDER; i++) begin : g_tap
      wgx_add_fast #(
          .WIDTH(NEXT_W)
      ) u_acc_sum (
          .i_a    (NEXT_W'(acc_r[s][i])),
          .i_b    (NEXT_W'(step_r[i])),
          .i_carry(1'b0),
          .o_sum  (acc_sum[s][i])
      );
    end
  end

  always_comb begin
    acc_nxt = acc_r;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < ORDER; i++) begin
        if (apply && step_set_r == 1'(s)) begin
          if (acc_sum[s][i][NEXT_W-1:ACC_W-1] == '0 || acc_sum[s][i][NEXT_W-1:ACC_W-1] == '1) begin
            acc_nxt[s][i] = acc_sum[s][i][ACC_W-1:0];
          end else begin
            acc_nxt[s][i] = acc_sum[s][i][NEXT_W-1] ? ACC_MIN : ACC_MAX;
          end
        end
      end
    end
    if (i_first && i_load) begin
      for (int i = 0; i < ORDER; i++) begin
        acc_nxt[load_set][i] = {i_load_taps[i], FRAC_W'(0)};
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_first || !$isunknown(i_load));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_err_hdr.valid || i_err_hdr.count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_first && i_load) || !$isunknown(
      i_load_taps
  ));

endmodule
