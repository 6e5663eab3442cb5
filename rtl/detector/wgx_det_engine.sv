// ---------------------------------------------------------------------------
// wgx_det_engine.sv  Windowed Viterbi engine: buffer, whitening, metrics
// ---------------------------------------------------------------------------

module wgx_det_engine
  import wgx_pkg::*;
#(
    parameter int BLOCK  = DET_BLOCK,
    parameter int WARMUP = DET_WARMUP,
    parameter int TAIL   = DET_TAIL,
    parameter int YQ_W   = 7,
    parameter int Z_W    = 9,
    parameter int Q_W    = 8,
    parameter int SQ_W   = 20,
    parameter int BM_W   = 21,
    parameter int PM_W   = 23,
    parameter int ROWS   = (WARMUP + BLOCK + TAIL) / LANES,
    parameter int ROW_W  = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_wr_en,
    input logic [ROW_W-1:0]           i_wr_row,
    input logic [LANES-1:0][YQ_W-1:0] i_wr_samples,
    input logic [LANES-1:0]           i_wr_mask,

    input logic                     i_start,
    input logic                     i_start_first,
    input logic                     i_start_lap,
    input logic    [ 1:0][YQ_W-1:0] i_history,
    input np_tap_t [ 1:0]           i_taps,
    input logic    [ 7:0][YQ_W-1:0] i_levels,
    input logic    [ 4:0][ Q_W-1:0] i_pred,
    input logic    [31:0][SQ_W-1:0] i_squares,

    output logic             o_busy,
    output logic             o_decided,
    output logic             o_decided_lap,
    output logic [BLOCK-1:0] o_decisions
);

  localparam int STATES = 8;
  localparam int WARM_ROWS = WARMUP / LANES;
  localparam int STEPS = ROWS * LANES;
  localparam int STEP_IDX_W = $clog2(STEPS);
  localparam int LANE_W = $clog2(LANES);
  localparam int ROW_BITS = LANES * (YQ_W + 1);
  localparam int PRED_W = YQ_W + NP_TAP_W + 1;
  localparam int WHITE_W = PRED_W + 1;
  localparam int Z_SHIFT = NP_TAP_FRAC_W - 1;
  localparam int PROD_W = Z_W + Q_W - 1;
  localparam int S_W = PROD_W + 3;
  localparam int PRODUCTS = 18;
  localparam int Z_MAX = 2 ** (Z_W - 1) - 2;
  localparam int LVL_MAX = 2 * (2 ** (YQ_W - 1) - 1) + 5 * (2 ** (Q_W - 1) - 2);
  localparam int BM_LO = -(Z_MAX * Z_MAX);
  localparam int BM_HI = LVL_MAX * LVL_MAX + 2 * Z_MAX * LVL_MAX;

  localparam logic signed [WHITE_W-1:0] Z_HIGH = WHITE_W'(Z_MAX);

  localparam logic [STEP_IDX_W-1:0] HEAD_STEP = STEP_IDX_W'(WARMUP);
  localparam logic [STEP_IDX_W-1:0] LAST_STEP = STEP_IDX_W'(STEPS - 1);

  typedef logic signed [BM_W-1:0] bm_t;
  typedef logic signed [YQ_W-1:0] yq_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [S_W-1:0] s_t;

  // -------------------------------------------------------------------------
  // Window control
  // -------------------------------------------------------------------------
  logic                               run_r;
  logic    [STEP_IDX_W-1:0]           step_r;
  logic                               init_r;
  logic                               lap_r;
  logic    [           1:0][YQ_W-1:0] history_r;
  np_tap_t [           1:0]           taps_r;
  logic    [           7:0][YQ_W-1:0] levels_r;
  logic    [           4:0][ Q_W-1:0] pred_r;
  logic    [          31:0][SQ_W-1:0] squares_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      step_r <= '0;
      init_r <= 1'b0;
      lap_r  <= 1'b0;
    end else if (i_start) begin
      run_r  <= 1'b1;
      step_r <= i_start_first ? HEAD_STEP : '0;
      init_r <= 1'b1;
      lap_r  <= i_start_lap;
    end else if (run_r) begin
      step_r <= step_r + 1'b1;
      init_r <= 1'b0;
      if (step_r == LAST_STEP) begin
        run_r <= 1'b0;
      end
    end
  end

  // The table changes only once the previous window's last step has reached
  // the branch stage, the last stage that reads it.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      history_r <= i_history;
      taps_r    <= i_taps;
      levels_r  <= i_levels;
      pred_r    <= i_pred;
      squares_r <= i_squares;
    end
  end

  // -------------------------------------------------------------------------
  // Input buffer
  // -------------------------------------------------------------------------
  logic [    ROWS-1:0]           written_r;
  logic                          fetch;
  logic [   ROW_W-1:0]           fetch_row;
  logic [ROW_BITS-1:0]           row_data;
  logic [   LANES-1:0][YQ_W-1:0] row_samples;
  logic [   LANES-1:0]           row_mask;

  assign fetch     = run_r && (step_r[LANE_W-1:0] == '0);
  assign fetch_row = step_r[STEP_IDX_W-1:LANE_W];

  // The warm-up rows of a window are written before it starts, while the
  // previous window may still run past them, so a start keeps their flags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (i_start) begin
        written_r[ROWS-1:WARM_ROWS] <= '0;
      end
      if (i_wr_en) begin
        written_r[i_wr_row] <= 1'b1;
      end
    end
  end

  wgx_ram_1r1w #(
      .WIDTH(ROW_BITS),
      .DEPTH(ROWS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (i_wr_en),
      .i_waddr(i_wr_row),
      .i_wdata({i_wr_mask, i_wr_samples}),
      .i_wmask('1),
      .i_ren  (fetch),
      .i_raddr(fetch_row),
      .o_rdata(row_data)
  );

  assign {row_mask, row_samples} = row_data;

  // -------------------------------------------------------------------------
  // Read and prediction
  // -------------------------------------------------------------------------
  // The prediction p1 yq(k-1) + p2 yq(k-2) is formed from registers while
  // the buffer row is read. The first step of a window takes its two earlier
  // samples from the history latched at window start.
  logic                  rd_valid_r;
  logic [STEP_IDX_W-1:0] rd_step_r;
  logic                  rd_init_r;
  logic                  rd_lap_r;
  logic                  row_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_step_r <= step_r;
    rd_init_r <= init_r;
    rd_lap_r  <= lap_r;
    if (fetch) begin
      row_live_r <= written_r[fetch_row];
    end
  end

  yq_t               sample;
  logic              sample_live;
  yq_t               prev1;
  yq_t               prev2;
  yq_t               last1_r;
  yq_t               last2_r;
  logic [PRED_W-1:0] newer_sum;
  logic [PRED_W-1:0] newer_carry;
  logic [PRED_W-1:0] older_sum;
  logic [PRED_W-1:0] older_carry;
  logic [PRED_W-1:0] pred_tree_sum;
  logic [PRED_W-1:0] pred_tree_carry;
  logic [PRED_W-1:0] prediction;

  assign sample      = $signed(row_samples[rd_step_r[LANE_W-1:0]]);
  assign sample_live = row_live_r && row_mask[rd_step_r[LANE_W-1:0]];
  assign prev1       = rd_init_r ? $signed(history_r[1]) : last1_r;
  assign prev2       = rd_init_r ? $signed(history_r[0]) : last2_r;

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      last1_r <= sample;
      last2_r <= prev1;
    end
  end

  wgx_booth_mul #(
      .A_W(YQ_W),
      .B_W(NP_TAP_W),
      .P_W(PRED_W)
  ) u_newer (
      .i_a     (prev1),
      .i_b     (taps_r[0]),
      .i_addend('0),
      .o_sum   (newer_sum),
      .o_carry (newer_carry)
  );

  wgx_booth_mul #(
      .A_W(YQ_W),
      .B_W(NP_TAP_W),
      .P_W(PRED_W)
  ) u_older (
      .i_a     (prev2),
      .i_b     (taps_r[1]),
      .i_addend('0),
      .o_sum   (older_sum),
      .o_carry (older_carry)
  );

  wgx_csa_tree #(
      .ROWS (4),
      .WIDTH(PRED_W)
  ) u_pred_tree (
      .i_rows ({newer_sum, newer_carry, older_sum, older_carry}),
      .o_sum  (pred_tree_sum),
      .o_carry(pred_tree_carry)
  );

  wgx_add_fast #(
      .WIDTH(PRED_W)
  ) u_pred_add (
      .i_a    (pred_tree_sum),
      .i_b    (pred_tree_carry),
      .i_carry(1'b0),
      .o_sum  (prediction)
  );

  // -------------------------------------------------------------------------
  // Whitening
  // -------------------------------------------------------------------------
  logic                         wh_valid_r;
  logic        [STEP_IDX_W-1:0] wh_step_r;
  logic                         wh_init_r;
  logic                         wh_lap_r;
  logic                         wh_live_r;
  yq_t                          wh_sample_r;
  logic signed [    PRED_W-1:0] wh_pred_r;
  logic signed [   WHITE_W-1:0] white;
  logic signed [   WHITE_W-1:0] white_scaled;
  z_t                           z;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wh_valid_r <= 1'b0;
    end else begin
      wh_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wh_step_r   <= rd_step_r;
    wh_init_r   <= rd_init_r;
    wh_lap_r    <= rd_lap_r;
    wh_live_r   <= sample_live;
    wh_sample_r <= sample;
    wh_pred_r   <= $signed(prediction);
  end

  // z is clipped at 127 whole steps (254), short of the 9-bit range, so that
  // the range of z and the metric bounds stay those of whole steps.
  always_comb begin
    white = (WHITE_W'(wh_sample_r) <<< NP_TAP_FRAC_W) + WHITE_W'(2 ** (Z_SHIFT - 1))
          - WHITE_W'(wh_pred_r);
    white_scaled = white >>> Z_SHIFT;
    if (white_scaled > Z_HIGH) begin
      z = z_t'(Z_HIGH);
    end else if (white_scaled < -Z_HIGH) begin
      z = z_t'(-Z_HIGH);
    end else begin
      z = z_t'(white_scaled);
    end
  end

  // -------------------------------------------------------------------------
  // Products
  // -------------------------------------------------------------------------
  // Eight products 2 z Lml(p), five products z q(j) and five z (-q(j)). The
  // negated products keep the negation ones out of the level sums, which
  // then need one carry-save level less.
  logic                  mul_valid_r;
  logic [STEP_IDX_W-1:0] mul_step_r;
  logic                  mul_init_r;
  logic                  mul_lap_r;
  logic                  mul_live_r;
  z_t                    mul_z_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= wh_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_step_r <= wh_step_r;
    mul_init_r <= wh_init_r;
    mul_lap_r  <= wh_lap_r;
    mul_live_r <= wh_live_r;
    mul_z_r    <= z;
  end

  logic  [  PRODUCTS-1:0][   Q_W-1:0] factor;
  logic  [  PRODUCTS-1:0][PROD_W-1:0] product;
  logic                               sum_valid_r;
  logic  [STEP_IDX_W-1:0]             sum_step_r;
  logic                               sum_init_r;
  logic                               sum_lap_r;
  logic                               sum_live_r;
  prod_t [  PRODUCTS-1:0]             sum_prod_r;

  for (genvar f = 0; f < PRODUCTS; f++) begin : g_product
    logic [PROD_W-1:0] prod_sum;
    logic [PROD_W-1:0] prod_carry;

    if (f < 8) begin : g_level
      assign factor[f] = Q_W'($signed(levels_r[f])) <<< 1;
    end else if (f < 13) begin : g_pred
      assign factor[f] = pred_r[f-8];
    end else begin : g_pred_negated
      assign factor[f] = -pred_r[f-13];
    end

    wgx_booth_mul #(
        .A_W(Z_W),
        .B_W(Q_W),
        .P_W(PROD_W)
    ) u_mul (
        .i_a     (mul_z_r),
        .i_b     (factor[f]),
        .i_addend('0),
        .o_sum   (prod_sum),
        .o_carry (prod_carry)
    );

    wgx_add_fast #(
        .WIDTH(PROD_W)
    ) u_add (
        .i_a    (prod_sum),
        .i_b    (prod_carry),
        .i_carry(1'b0),
        .o_sum  (product[f])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= mul_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_step_r <= mul_step_r;
    sum_init_r <= mul_init_r;
    sum_lap_r  <= mul_lap_r;
    sum_live_r <= mul_live_r;
    sum_prod_r <= product;
  end

  // -------------------------------------------------------------------------
  // Level sums
  // -------------------------------------------------------------------------
  // z L(m) = z Lml(m >> 2) - sum over j of a(k-j) z q(j)
  logic                  br_valid_r;
  logic [STEP_IDX_W-1:0] br_step_r;
  logic                  br_init_r;
  logic                  br_lap_r;
  logic                  br_live_r;
  s_t   [          31:0] br_s_r;
  s_t   [          31:0] level_sum;

  for (genvar m = 0; m < 32; m++) begin : g_level_sum
    localparam logic [4:0] BITS = 5'(m);

    logic [    5:0][S_W-1:0] rows;
    logic [S_W-1:0]          tree_sum;
    logic [S_W-1:0]          tree_carry;

    assign rows[0] = S_W'(sum_prod_r[BITS[4:2]]);
    for (genvar j = 1; j <= 5; j++) begin : g_row
      if (BITS[5-j]) begin : g_minus
        assign rows[j] = S_W'(sum_prod_r[12+j]);
      end else begin : g_plus
        assign rows[j] = S_W'(sum_prod_r[7+j]);
      end
    end

    wgx_csa_tree #(
        .ROWS (6),
        .WIDTH(S_W)
    ) u_tree (
        .i_rows (rows),
        .o_sum  (tree_sum),
        .o_carry(tree_carry)
    );

    wgx_add_fast #(
        .WIDTH(S_W)
    ) u_add (
        .i_a    (tree_sum),
        .i_b    (tree_carry),
        .i_carry(1'b0),
        .o_sum  (level_sum[m])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      br_valid_r <= 1'b0;
    end else begin
      br_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    br_step_r <= sum_step_r;
    br_init_r <= sum_init_r;
    br_lap_r  <= sum_lap_r;
    br_live_r <= sum_live_r;
    br_s_r    <= level_sum;
  end

  // -------------------------------------------------------------------------
  // Branch metrics
  // -------------------------------------------------------------------------
  // Branch {1, m} has metric L(m)^2 - 2 z L(m) and branch {0, ~m} has
  // L(m)^2 + 2 z L(m). An erased step has all metrics zero.
  logic                            acs_valid_r;
  logic [STEP_IDX_W-1:0]           acs_step_r;
  logic                            acs_init_r;
  logic                            acs_lap_r;
  logic [          31:0][BM_W-1:0] acs_pos_r;
  logic [          31:0][BM_W-1:0] acs_neg_r;
  logic [          31:0][BM_W-1:0] bm_pos;
  logic [          31:0][BM_W-1:0] bm_neg;

  for (genvar m = 0; m < 32; m++) begin : g_branch
    logic [BM_W-1:0] square;
    logic [BM_W-1:0] twice;

    assign square = BM_W'(squares_r[m]);
    assign twice  = BM_W'(br_s_r[m]) << 1;

    wgx_add_fast #(
        .WIDTH(BM_W)
    ) u_pos (
        .i_a    (square),
        .i_b    (~twice),
        .i_carry(1'b1),
        .o_sum  (bm_pos[m])
    );

    wgx_add_fast #(
        .WIDTH(BM_W)
    ) u_neg (
        .i_a    (square),
        .i_b    (twice),
        .i_carry(1'b0),
        .o_sum  (bm_neg[m])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acs_valid_r <= 1'b0;
    end else begin
      acs_valid_r <= br_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    acs_step_r <= br_step_r;
    acs_init_r <= br_init_r;
    acs_lap_r  <= br_lap_r;
    acs_pos_r  <= br_live_r ? bm_pos : '0;
    acs_neg_r  <= br_live_r ? bm_neg : '0;
  end

  // -------------------------------------------------------------------------
  // Add, compare, select
  // -------------------------------------------------------------------------
  logic [STATES-1:0]           pick;
  logic [STATES-1:0][PM_W-1:0] pm;

  wgx_det_acs #(
      .BM_W (BM_W),
      .PM_W (PM_W),
      .BM_LO(BM_LO),
      .BM_HI(BM_HI)
  ) u_acs (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (acs_valid_r),
      .i_init  (acs_init_r),
      .i_bm_pos(acs_pos_r),
      .i_bm_neg(acs_neg_r),
      .o_pick  (pick),
      .o_pm    (pm)
  );

  wgx_det_trace #(
      .BLOCK (BLOCK),
      .WARMUP(WARMUP),
      .TAIL  (TAIL),
      .PM_W  (PM_W)
  ) u_trace (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (acs_valid_r),
      .i_step       (acs_step_r),
      .i_lap        (acs_lap_r),
      .i_pick       (pick),
      .i_pm         (pm),
      .o_decided    (o_decided),
      .o_decided_lap(o_decided_lap),
      .o_decisions  (o_decisions)
  );

  assign o_busy = run_r || rd_valid_r || wh_valid_r || mul_valid_r || sum_valid_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (WARMUP % LANES != 0 || BLOCK % LANES != 0 || TAIL % LANES != 0) begin : g_bad_geometry
    $error("wgx_det_engine: WARMUP, BLOCK and TAIL must be multiples of LANES");
  end

  if (Q_W < YQ_W + 1 || Z_W < YQ_W + 2) begin : g_bad_width
    $error("wgx_det_engine: Q_W %0d or Z_W %0d cannot hold half steps", Q_W, Z_W);
  end

  if (STEPS != 2 ** STEP_IDX_W) begin : g_bad_window
    $error("wgx_det_engine: window of %0d steps is not a power of two", STEPS);
  end

  // A window starts only once the previous one has reached the branch stage,
  // and its taps, history and table hold until then.
  localparam int TABLE_W = 2 * NP_TAP_W + 10 * YQ_W + 5 * Q_W + 32 * SQ_W;

  logic [TABLE_W-1:0] window_table;
  logic [TABLE_W-1:0] window_table_r;
  logic               busy_r;

  assign window_table = {taps_r, history_r, levels_r, pred_r, squares_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= o_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    window_table_r <= window_table;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start || !o_busy);
  table_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !busy_r || (window_table == window_table_r));

  // Every sample reaches the buffer of a running window before its row is
  // fetched. A warm-up row written ahead lands on a row that the running
  // window has fetched already.
  logic ahead;

  assign ahead = (i_wr_row < ROW_W'(WARM_ROWS));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_en || ahead || i_start || run_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && !ahead && run_r) || (i_wr_row > fetch_row));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && ahead && run_r) || (i_wr_row < fetch_row));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && ahead) || !i_start);

endmodule
