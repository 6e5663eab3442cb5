// ---------------------------------------------------------------------------
// wgx_timing_ted.sv  Target slicer and Mueller-Muller timing error
// ---------------------------------------------------------------------------

module wgx_timing_ted
  import wgx_pkg::*;
#(
    parameter int MM_W = Y_W + YHAT_W + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  tgt_t  [TGT_TAPS-1:0]                i_target,
    input  yblk_t                               i_y,
    input  logic                                i_track,
    output logic                                o_ready,
    output logic                                o_valid,
    output logic  [   LANES-1:0][1:0][MM_W-1:0] o_mm,
    output logic                                o_noisy
);

  localparam int LEVELS = 1 << TGT_TAPS;
  localparam int SORT_W = 3;
  localparam int SORT_RUNS = LEVELS / 2;
  localparam int TH_W = YHAT_W + 1;
  localparam int NEG_W = Y_W + 1;
  localparam int SLICE_ERR_W = YHAT_W + 3;
  localparam int SCORE_W = 8;
  localparam int SCORE_LANES = LANES / 2;
  localparam int TALLY_W = LANE_IDX_W;
  localparam int LEVEL_SUM_W = TGT_W + $clog2(TGT_TAPS) + 1;

  localparam logic signed [LEVEL_SUM_W-1:0] LEVEL_MAX = LEVEL_SUM_W'((2 ** (Y_W - 1)) - 1);
  localparam logic signed [LEVEL_SUM_W-1:0] LEVEL_MIN = -LEVEL_SUM_W'(2 ** (Y_W - 1));

  typedef enum logic [1:0] {
    SORT_IDLE,
    SORT_RUN,
    SORT_DONE
  } sort_state_e;

  sort_state_e               sort_state_r;
  logic        [ SORT_W-1:0] sort_step_r;
  yhat_t                     level_r       [  LEVELS];
  yhat_t                     level_nxt     [  LEVELS];
  logic signed [   TH_W-1:0] threshold_r   [LEVELS-1];
  logic        [    TGT_W:0] scale_r;

  logic                      s1_valid_r;
  logic                      s1_first_r;
  logic        [COUNT_W-1:0] s1_count_r;
  y_t                        s1_y_r        [   LANES];
  logic signed [  NEG_W-1:0] s1_neg_r      [   LANES];
  yhat_t                     s1_yhat_r     [   LANES];
  yhat_t                     s1_yhat_next_r[   LANES];
  yhat_t                     slice         [   LANES];
  logic                      hold_ok_r;
  logic signed [  NEG_W-1:0] hold_neg_r;
  yhat_t                     hold_yhat_r;

  logic signed [   MM_W-1:0] mm_nxt        [   LANES] [2];
  logic        [  LANES-1:0] lane_ok;

  // -------------------------------------------------------------------------
  // Target levels, sorted at gate start
  // -------------------------------------------------------------------------
  // Sixteen levels are sorted by odd-even transposition, two passes a cycle,
  // which ends well before the gate's first equalized block arrives. Levels
  // are clipped to the range of y, as the equalizer's ideal samples are.
  always_comb begin
    yhat_t                         swap;
    logic signed [LEVEL_SUM_W-1:0] level_sum;
    swap      = '0;
    level_sum = '0;
    for (int i = 0; i < LEVELS; i++) begin
      level_nxt[i] = level_r[i];
    end
    if (sort_state_r == SORT_IDLE || i_start) begin
      for (int s = 0; s < LEVELS; s++) begin
        level_sum = '0;
        for (int t = 0; t < TGT_TAPS; t++) begin
          if (s[t]) level_sum = level_sum + LEVEL_SUM_W'(i_target[t]);
          else level_sum = level_sum - LEVEL_SUM_W'(i_target[t]);
        end
        if (level_sum > LEVEL_MAX) level_nxt[s] = yhat_t'(LEVEL_MAX);
        else if (level_sum < LEVEL_MIN) level_nxt[s] = yhat_t'(LEVEL_MIN);
        else level_nxt[s] = yhat_t'(level_sum);
      end
    end else if (sort_state_r == SORT_RUN) begin
      for (int i = 0; i + 1 < LEVELS; i += 2) begin
        if (level_nxt[i] > level_nxt[i+1]) begin
          level_nxt[i]   = level_r[i+1];
          level_nxt[i+1] = level_r[i];
        end
      end
      for (int i = 1; i + 1 < LEVELS; i += 2) begin
        if (level_nxt[i] > level_nxt[i+1]) begin
          swap           = level_nxt[i];
          level_nxt[i]   = level_nxt[i+1];
          level_nxt[i+1] = swap;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sort_state_r <= SORT_IDLE;
      sort_step_r  <= '0;
    end else if (i_start) begin
      sort_state_r <= SORT_RUN;
      sort_step_r  <= '0;
    end else if (sort_state_r == SORT_RUN) begin
      sort_step_r <= sort_step_r + 1'b1;
      if (sort_step_r == SORT_W'(SORT_RUNS - 1)) sort_state_r <= SORT_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LEVELS; i++) begin
      level_r[i] <= level_nxt[i];
    end
    for (int i = 0; i + 1 < LEVELS; i++) begin
      threshold_r[i] <= TH_W'(level_r[i]) + TH_W'(level_r[i+1]);
    end
  end

  // Smallest nonzero tap magnitude of the target. Twice this is the level
  // spacing of PR4, EPR4 and the usual custom targets, and the scale of the
  // slicer error test below. A target without any keeps the largest value,
  // so that no error counts as wide. The magnitudes take a stage of their
  // own, because the negations and the chain of compares missed the clock.
  logic [TGT_TAPS-1:0][TGT_W:0] magnitude_r;

  always_ff @(posedge i_clk) begin
    logic [TGT_W:0] smallest;
    for (int t = 0; t < TGT_TAPS; t++) begin
      magnitude_r[t] <= (TGT_W + 1)'(i_target[t] < 0 ? TGT_W'(-i_target[t]) : TGT_W'(i_target[t]));
    end
    smallest = '1;
    for (int t = 0; t < TGT_TAPS; t++) begin
      if (magnitude_r[t] != '0 && magnitude_r[t] < smallest) smallest = magnitude_r[t];
    end
    scale_r <= smallest;
  end

  assign o_ready = sort_state_r == SORT_DONE;

  // -------------------------------------------------------------------------
  // Slicer
  // -------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic        [LEVELS-2:0] above;
      logic signed [  TH_W-1:0] twice;
      twice = TH_W'(i_y.lane[k]) <<< 1;
      for (int i = 0; i < LEVELS - 1; i++) begin
        above[i] = twice > threshold_r[i];
      end
      slice[k] = '0;
      for (int s = 0; s < LEVELS; s++) begin
        logic pick;
        if (s == 0) pick = !above[0];
        else if (s == LEVELS - 1) pick = above[LEVELS-2];
        else pick = above[s-1] && !above[s];
        if (pick) slice[k] = slice[k] | level_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
      s1_count_r <= '0;
    end else begin
      s1_valid_r <= i_y.hdr.valid && o_ready;
      s1_first_r <= i_y.hdr.first;
      s1_count_r <= i_y.hdr.count;
    end
  end

  // Each lane's sample and decision are held twice, once for its own
  // product and once for the next lane's, which halves the fan-out of the
  // multiplier operands. The copies differ (the sample negated, the decision
  // cleared between blocks), so that synthesis does not merge them.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      s1_y_r[k]         <= i_y.lane[k];
      s1_neg_r[k]       <= -NEG_W'(i_y.lane[k]);
      s1_yhat_r[k]      <= slice[k];
      s1_yhat_next_r[k] <= i_y.hdr.valid ? slice[k] : '0;
    end
  end

  // -------------------------------------------------------------------------
  // Mueller-Muller error, negated
  // -------------------------------------------------------------------------
  // The error of lane k is y(k) * yhat(k-1) - y(k-1) * yhat(k), positive
  // for early T-instants, so the loop filter needs no negation after its
  // lane sum. The two products leave separately and the loop filter adds
  // them with the lanes, which keeps the carry of their sum out of this
  // stage.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [NEG_W-1:0] neg_prev;
      yhat_t                   yhat_prev;
      if (k == 0) begin
        neg_prev   = hold_neg_r;
        yhat_prev  = hold_yhat_r;
        lane_ok[k] = s1_valid_r && !s1_first_r && hold_ok_r && s1_count_r != '0;
      end else begin
        neg_prev   = s1_neg_r[k-1];
        yhat_prev  = s1_yhat_next_r[k-1];
        lane_ok[k] = s1_valid_r && s1_count_r > COUNT_W'(k);
      end
      mm_nxt[k][0] = MM_W'(s1_y_r[k]) * MM_W'(yhat_prev);
      mm_nxt[k][1] = MM_W'(neg_prev) * MM_W'(s1_yhat_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_ok_r <= 1'b0;
      o_valid   <= 1'b0;
    end else begin
      o_valid <= s1_valid_r;
      if (s1_valid_r) hold_ok_r <= s1_count_r == COUNT_W'(LANES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      hold_neg_r  <= s1_neg_r[LANES-1];
      hold_yhat_r <= s1_yhat_next_r[LANES-1];
    end
    for (int k = 0; k < LANES; k++) begin
      o_mm[k][0] <= lane_ok[k] ? mm_nxt[k][0] : '0;
      o_mm[k][1] <= lane_ok[k] ? mm_nxt[k][1] : '0;
    end
  end

  // -------------------------------------------------------------------------
  // Decision noise
  // -------------------------------------------------------------------------
  // A lane is wide when its slicer error exceeds a quarter of the level
  // spacing. The score climbs by 32 for each wide lane and falls by 4 for
  // every lane, so it fills while more than one lane in eight is wide, which
  // for EPR4 in lock is an SNR below about 15.5 dB. Only the first four
  // lanes of a block are looked at, which is plenty for a figure that is
  // averaged over hundreds of T-samples. The score is held at zero while the
  // loop does not track.
  logic [SCORE_LANES-1:0] wide_r;
  logic [SCORE_LANES-1:0] counted_r;
  logic [    TALLY_W-1:0] wide_tally;
  logic [    TALLY_W-1:0] counted_tally;
  logic [    SCORE_W-1:0] score_r;
  logic [    SCORE_W+3:0] score_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_r    <= '0;
      counted_r <= '0;
    end else begin
      for (int k = 0; k < SCORE_LANES; k++) begin
        logic signed [SLICE_ERR_W-1:0] error;
        error = SLICE_ERR_W'(s1_y_r[k]) - SLICE_ERR_W'(s1_yhat_next_r[k]);
        if (error < 0) error = -error;
        wide_r[k]    <= (error <<< 1) > SLICE_ERR_W'(scale_r);
        counted_r[k] <= s1_valid_r && s1_count_r > COUNT_W'(k);
      end
    end
  end

  always_comb begin
    wide_tally    = '0;
    counted_tally = '0;
    for (int k = 0; k < SCORE_LANES; k++) begin
      wide_tally    = wide_tally + TALLY_W'(wide_r[k] && counted_r[k]);
      counted_tally = counted_tally + TALLY_W'(counted_r[k]);
    end
  end

  assign score_up = (SCORE_W + 4)'(score_r) + ((SCORE_W + 4)'(wide_tally) << 5);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_track) score_r <= '0;
    else if (score_up < ((SCORE_W + 4)'(counted_tally) << 2)) score_r <= '0;
    else if (score_up - ((SCORE_W + 4)'(counted_tally) << 2) > (SCORE_W + 4)'({SCORE_W{1'b1}}))
      score_r <= '1;
    else score_r <= SCORE_W'(score_up - ((SCORE_W + 4)'(counted_tally) << 2));
  end

  assign o_noisy = score_r[SCORE_W-1];

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_y.hdr.valid |-> i_y.hdr.count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sort_state_r == SORT_DONE |-> threshold_r[0] <= threshold_r[LEVELS-2]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wide_tally <= counted_tally);

endmodule
