// ---------------------------------------------------------------------------
// wgx_timing_zps_solve.sv  Zero-phase drift, phase loads and preload
// ---------------------------------------------------------------------------

module wgx_timing_zps_solve
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int INDEX_W    = 16,
    parameter int W_W        = 16,
    parameter int HIGH_W     = 12,
    parameter int PERIOD_W   = 14,
    parameter int STEP_TOP_W = 12,
    parameter int AHEAD_W    = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic                         i_gate,
    input  logic                         i_enable,
    input  logic        [          11:0] i_first,
    input  logic        [           7:0] i_length,
    input  logic        [          11:0] i_spacing,
    input  logic        [           3:0] i_sp_lead,
    input  logic        [          11:0] i_sp_recip,
    input  logic        [          11:0] i_ratio_recip,
    input  logic                         i_ending,
    input  logic        [   AHEAD_W-1:0] i_fire_ahead,
    input  logic        [   INDEX_W-1:0] i_nco_index,
    input  logic        [   COUNT_W-1:0] i_nco_count,
    input  logic        [  PERIOD_W-1:0] i_period,
    input  logic        [STEP_TOP_W-1:0] i_step,
    input  logic                         i_angle_valid,
    input  logic signed [       W_W-1:0] i_angle_error,
    input  logic signed [    HIGH_W-1:0] i_error_high,
    input  logic signed [    HIGH_W-1:0] i_error_high_dup,
    output logic                         o_measure,
    output logic                         o_busy,
    output logic                         o_load,
    output logic signed [   PHASE_W-1:0] o_load_move,
    output logic                         o_preload,
    output logic signed [    STEP_W-1:0] o_preload_late
);

  // -------------------------------------------------------------------------
  // Formats
  // -------------------------------------------------------------------------
  // Errors are in T, positive for late T-instants, counts in half T-samples.
  // The loads leave already negated as moves of D, which keeps an adder off
  // the path into D. The preload leaves as a lateness in step units.
  localparam int NU_W = 25;
  localparam int NU_MAX = (1 << (NU_W - 1)) - 1;
  localparam int SP_RECIP_W = 12;
  localparam int HALF_W = INDEX_W + 3;
  localparam int P_W = PERIOD_W + 1;
  localparam int PERIOD_FRAC = PERIOD_W - (STEP_W - STEP_FRAC_W);

  // Drift
  localparam int DRIFT_PROD_W = W_W + SP_RECIP_W + 1;
  localparam int NU_FULL_W = NU_W + SP_RECIP_W + 16;
  localparam logic signed [NU_FULL_W-1:0] NU_LIMIT = NU_FULL_W'(NU_MAX);
  localparam int NU_DROP = 12 - (RECIP_W - SP_RECIP_W);
  localparam int NU_TRIM = 11;
  localparam int NU_USE_W = NU_W - NU_TRIM;

  // Preload, the difference times recip * step, in 2^-28 samples
  localparam int STEP_DROP = 18;
  localparam int GAIN_FULL_W = SP_RECIP_W + STEP_TOP_W;
  localparam int GAIN_DROP = 8;
  localparam int PRE_GAIN_W = GAIN_FULL_W - GAIN_DROP;
  localparam int PRE_PROD_W = W_W + PRE_GAIN_W + 1;
  localparam int PRE_FULL_W = PRE_PROD_W + 11;
  localparam int NU_TO_STEP = 32 - STEP_FRAC_W + STEP_FRAC_W - STEP_DROP;
  localparam int PRE_DROP = NU_DROP + NU_TO_STEP - GAIN_DROP;
  localparam int PRE_LIMIT_LIFT = NU_W - 1 - NU_TO_STEP;

  // Exact load. x is the phase in 2^-22 T with half a turn added, and y
  // the same phase in 2^-29 samples.
  localparam int SPAN_W = 12;
  localparam int SPAN_MAX = (1 << SPAN_W) - 1;
  localparam int DRIFT_DROP = 17 - NU_TRIM;
  localparam int X_FRAC = DRIFT_DROP + W_W;
  localparam int PHASE_X_W = NU_USE_W + SPAN_W + 2;
  localparam int PRE_USE_W = 24;
  localparam int Y_FRAC = 29;
  localparam int PHASE_Y_W = PRE_USE_W + SPAN_W + 2;
  localparam int E2T_W = W_W + P_W;
  localparam int E2T_FRAC = W_W + PERIOD_FRAC;
  localparam int AHEAD_CNT_W = $clog2(AHEAD_W + 1);
  localparam int K_MAX = 2;
  localparam int K_W = 3;

  // Early load, r = n1 / zps_spacing with 8 fraction bits
  localparam int RATIO_FRAC = 8;
  localparam int RATIO_W = 11;
  localparam int RATIO_MAX = (1 << RATIO_W) - 1;
  localparam int N1_W = 11;
  localparam int N1_MAX = (1 << N1_W) - 1;
  localparam int RATIO_PROD_W = N1_W + SP_RECIP_W;
  localparam int SP_LEAD_MAX = 11;
  localparam int RATIO_FULL_W = RATIO_PROD_W + SP_LEAD_MAX;
  localparam int RATIO_DROP = 1 + SP_LEAD_MAX + SP_RECIP_W - RATIO_FRAC;
  localparam int GAIN_W = RATIO_W + 2;
  localparam int LOAD_W = 13;
  localparam int SHIFT_PROD_W = W_W + RATIO_W + 1;
  localparam int SHIFT_DROP = W_W + RATIO_FRAC - LOAD_W;
  localparam int EARLY_PROD_W = HIGH_W + GAIN_W;
  localparam int EARLY_FRAC = HIGH_W + RATIO_FRAC;
  localparam int GAIN_T_FRAC = 12;
  localparam int GAIN_T_W = 18;
  localparam int GAIN_PROD_W = GAIN_W + P_W;
  localparam int SHIFT_T_W = LOAD_W + P_W;
  localparam int EARLY_LOAD_FRAC = HIGH_W + GAIN_T_FRAC;
  localparam int EARLY_LOAD_W = HIGH_W + GAIN_T_W;
  localparam int TURNS_W = EARLY_PROD_W - EARLY_FRAC;
  localparam int WRAPPED_W = PHASE_W - (STEP_FRAC_W - EARLY_LOAD_FRAC);

  // n1 runs to the middle of the blocks that only the early load corrects,
  // 13 blocks after the roles flag the second window's last T-sample. The
  // first error must be known by the shift product's first stage.
  localparam int EARLY_HALF_BLOCKS = 26;
  localparam int HISTORY = 4;
  localparam int RATIO_STAGES = 8;
  localparam int FIRST_STAGE = 3;

  typedef enum logic [3:0] {
    ZPS_IDLE,
    ZPS_MEASURE,
    ZPS_PRODUCT,
    ZPS_ADD,
    ZPS_PRELOAD,
    ZPS_MULTIPLY,
    ZPS_LOAD,
    ZPS_DONE
  } zps_state_e;

  zps_state_e                         state_r;
  logic        [                 1:0] results_r;
  logic signed [             W_W-1:0] first_negative_r;
  logic signed [             W_W-1:0] second_error_r;
  logic        [             P_W-2:0] period_r;
  logic signed [             P_W-1:0] period_turn_r    [ 1<<K_W];
  logic        [         INDEX_W-1:0] index_history_r  [HISTORY];
  logic        [         COUNT_W+1:0] four_blocks_r;
  logic        [     AHEAD_CNT_W-1:0] ahead_r;
  logic signed [          HALF_W-1:0] half_base_r;
  logic        [      STEP_TOP_W-1:0] step_top_r;
  logic signed [        NU_USE_W-1:0] nu_r;
  logic signed [          STEP_W-1:0] preload_r;
  logic        [          SPAN_W-1:0] span_r;
  logic signed [           E2T_W-1:0] residual_t_r;
  logic signed [               W_W:0] residual_error_r;
  logic        [            N1_W-1:0] n1_r;
  logic        [         RATIO_W-1:0] ratio_r;
  logic                               ratio_over_r;
  logic signed [          GAIN_W-1:0] gain_r;
  logic signed [    EARLY_PROD_W-1:0] shift_half_r;
  logic        [    RATIO_STAGES-1:0] ratio_stage_r;
  logic                               first_in_time_r;
  logic                               early_ready_r;
  logic        [                 1:0] early_step_r;
  logic signed [        GAIN_T_W-1:0] ratio_t_r;

  logic signed [             P_W-1:0] period_signed;
  logic signed [       GAIN_FULL_W:0] gain_full;
  logic signed [    DRIFT_PROD_W-1:0] drift_base;
  logic signed [    DRIFT_PROD_W-1:0] drift_addend;
  logic signed [    DRIFT_PROD_W-1:0] drift_product;
  logic signed [      PRE_PROD_W-1:0] pre_base;
  logic signed [      PRE_PROD_W-1:0] pre_addend;
  logic signed [      PRE_PROD_W-1:0] pre_product;
  logic signed [           E2T_W-1:0] e2t_product;
  logic signed [       PHASE_X_W-1:0] x_product;
  logic signed [       PHASE_Y_W-1:0] y_product;
  logic signed [    RATIO_PROD_W-1:0] ratio_product;
  logic signed [    SHIFT_PROD_W-1:0] shift_product;
  logic signed [     GAIN_PROD_W-1:0] gain_t_product;
  logic signed [       SHIFT_T_W-1:0] shift_t_product;
  logic signed [    EARLY_PROD_W-1:0] early_round;
  logic signed [    EARLY_LOAD_W-1:0] early_load;
  logic signed [       NU_FULL_W-1:0] nu_shifted;
  logic signed [      PRE_FULL_W-1:0] pre_shifted;
  logic signed [      PRE_FULL_W-1:0] pre_limit;
  logic signed [          HALF_W-1:0] elapsed_half;
  logic signed [          HALF_W-1:0] early_half;
  logic        [    RATIO_FULL_W-1:0] ratio_shifted;
  logic signed [          LOAD_W-1:0] shift;
  logic signed [        GAIN_T_W-1:0] gain_t;
  logic signed [         TURNS_W-1:0] turns;
  logic signed [             W_W-1:0] early_error;
  logic                               early_go;
  logic signed [             W_W-1:0] difference;
  logic        [                 1:0] wrap;
  logic signed [    EARLY_PROD_W-1:0] round_addend;
  logic signed [    EARLY_LOAD_W-1:0] load_addend;
  logic signed [PHASE_X_W-X_FRAC-1:0] x_turns;
  logic        [             K_W-1:0] x_pick;
  logic        [             K_W-1:0] turns_pick;
  logic signed [       PHASE_Y_W-1:0] y_move;
  logic signed [       WRAPPED_W-1:0] early_move;

  // -------------------------------------------------------------------------
  // Per-gate constants
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    half_base_r   <= HALF_W'(1) - HALF_W'(i_length) - (HALF_W'(i_first) <<< 1)
                     - (HALF_W'(i_spacing) <<< 1);
    step_top_r <= i_step;
    period_r <= i_period;
  end

  assign period_signed = $signed({1'b0, period_r});

  // Whole turns of T, for the wrap of both loads
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < (1 << K_W); k++) begin
      period_turn_r[k] <= k <= 2 * K_MAX ? P_W'((k - K_MAX) * period_signed) : '0;
    end
  end

  wgx_timing_zps_mac #(
      .A_W(SP_RECIP_W + 1),
      .B_W(STEP_TOP_W + 1),
      .P_W(GAIN_FULL_W + 1)
  ) u_gain (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, i_sp_recip})),
      .i_b      ($signed({1'b0, step_top_r})),
      .i_addend ('0),
      .o_product(gain_full)
  );

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  // Every product stage runs each cycle, and the state names the cycle whose
  // results are used.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r          <= (i_rst_n && i_enable && i_length != '0) ? ZPS_MEASURE : ZPS_DONE;
      results_r        <= '0;
      first_negative_r <= '0;
      second_error_r   <= '0;
    end else if (!i_gate) begin
      state_r <= ZPS_IDLE;
    end else begin
      case (state_r)
        ZPS_MEASURE: begin
          if (i_angle_valid) begin
            results_r <= results_r + 1'b1;
            if (results_r == 2'd0) begin
              first_negative_r <= -W_W'(i_angle_error);
            end else begin
              second_error_r <= W_W'(i_angle_error);
              state_r <= ZPS_PRODUCT;
            end
          end
        end
        ZPS_PRODUCT:  state_r <= ZPS_ADD;
        ZPS_ADD:      state_r <= ZPS_PRELOAD;
        ZPS_PRELOAD:  state_r <= ZPS_MULTIPLY;
        ZPS_MULTIPLY: state_r <= ZPS_LOAD;
        ZPS_LOAD:     state_r <= ZPS_DONE;
        default:      state_r <= state_r;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Drift and preload
  // -------------------------------------------------------------------------
  // The preload multiplies the difference by recip * step, formed at the
  // gate start, so that it does not wait on nu. Both take e2 straight from
  // the angle stage, with the products of -e1 from the second window's time
  // and a wrap of e2 - e1 as whole turns in the addend. Modulo the product
  // width the sums equal the products of the wrapped difference.
  wgx_timing_zps_mac #(
      .A_W(W_W),
      .B_W(SP_RECIP_W + 1),
      .P_W(DRIFT_PROD_W)
  ) u_drift_base (
      .i_clk    (i_clk),
      .i_a      (first_negative_r),
      .i_b      ($signed({1'b0, i_sp_recip})),
      .i_addend ('0),
      .o_product(drift_base)
  );

  wgx_timing_zps_mac #(
      .A_W(W_W),
      .B_W(PRE_GAIN_W + 1),
      .P_W(PRE_PROD_W)
  ) u_preload_base (
      .i_clk    (i_clk),
      .i_a      (first_negative_r),
      .i_b      ($signed({1'b0, gain_full[GAIN_FULL_W-1:GAIN_DROP]})),
      .i_addend ('0),
      .o_product(pre_base)
  );

  always_comb begin
    drift_addend = drift_base;
    pre_addend   = pre_base;
    if (wrap[1]) begin
      drift_addend -= DRIFT_PROD_W'(i_sp_recip) <<< W_W;
      pre_addend -= PRE_PROD_W'(gain_full[GAIN_FULL_W-1:GAIN_DROP]) <<< W_W;
    end else if (wrap[0]) begin
      drift_addend += DRIFT_PROD_W'(i_sp_recip) <<< W_W;
      pre_addend += PRE_PROD_W'(gain_full[GAIN_FULL_W-1:GAIN_DROP]) <<< W_W;
    end
  end

  wgx_timing_zps_mac #(
      .A_W(W_W),
      .B_W(SP_RECIP_W + 1),
      .P_W(DRIFT_PROD_W)
  ) u_drift (
      .i_clk    (i_clk),
      .i_a      (W_W'(i_angle_error)),
      .i_b      ($signed({1'b0, i_sp_recip})),
      .i_addend (drift_addend),
      .o_product(drift_product)
  );

  wgx_timing_zps_mac #(
      .A_W(W_W),
      .B_W(PRE_GAIN_W + 1),
      .P_W(PRE_PROD_W)
  ) u_preload (
      .i_clk    (i_clk),
      .i_a      (W_W'(i_angle_error)),
      .i_b      ($signed({1'b0, gain_full[GAIN_FULL_W-1:GAIN_DROP]})),
      .i_addend (pre_addend),
      .o_product(pre_product)
  );

  assign nu_shifted  = (NU_FULL_W'(drift_product) <<< i_sp_lead) >>> NU_DROP;
  assign pre_shifted = (PRE_FULL_W'(pre_product) <<< i_sp_lead) >>> PRE_DROP;
  assign pre_limit   = PRE_FULL_W'(step_top_r) <<< PRE_LIMIT_LIFT;

  always_ff @(posedge i_clk) begin
    logic signed [NU_W-1:0] nu_full;
    if (nu_shifted > NU_LIMIT) nu_full = NU_W'(NU_MAX);
    else if (nu_shifted < -NU_LIMIT) nu_full = -NU_W'(NU_MAX);
    else nu_full = NU_W'(nu_shifted);
    nu_r <= NU_USE_W'(nu_full >>> NU_TRIM);
    if (pre_shifted > pre_limit) preload_r <= STEP_W'(pre_limit);
    else if (pre_shifted < -pre_limit) preload_r <= -STEP_W'(pre_limit);
    else preload_r <= STEP_W'(pre_shifted);
  end

  // -------------------------------------------------------------------------
  // Exact load
  // -------------------------------------------------------------------------
  // Blocks to come are taken at the mean size of the last four blocks with
  // samples, because the size of one block alternates at most rates.
  // The load is formed in T for its whole turns and in samples for its
  // value, so no multiply follows the wrap. Both keep e2 less the early
  // phase unwrapped. The drift term in samples is the preload times n,
  // because the step equals the period while the loop is off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      four_blocks_r <= '0;
    end else if (i_nco_count != '0) begin
      four_blocks_r <= (COUNT_W + 2)'(i_nco_index - index_history_r[HISTORY-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_nco_count != '0) begin
      index_history_r[0] <= i_nco_index;
      for (int i = 1; i < HISTORY; i++) index_history_r[i] <= index_history_r[i-1];
    end
  end

  // A cycle without samples holds the NCO index, so the blocks that the NCO
  // takes before the new step are counted from the valid flags of the
  // sub-filter stages ahead of it rather than assumed.
  always_ff @(posedge i_clk) begin
    ahead_r <= AHEAD_CNT_W'($countones(i_fire_ahead));
  end

  assign elapsed_half = HALF_W'({i_nco_index, 1'b0})
                        + ((HALF_W'(ahead_r) * HALF_W'(four_blocks_r)) >> 1) + half_base_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ZPS_ADD) begin
      if (elapsed_half < 0) span_r <= '0;
      else if (elapsed_half > HALF_W'(SPAN_MAX)) span_r <= SPAN_W'(SPAN_MAX);
      else span_r <= SPAN_W'(elapsed_half);
    end
  end

  wgx_timing_zps_mac #(
      .A_W(W_W),
      .B_W(P_W),
      .P_W(E2T_W)
  ) u_e2t (
      .i_clk    (i_clk),
      .i_a      (W_W'(i_angle_error)),
      .i_b      (period_signed),
      .i_addend ('0),
      .o_product(e2t_product)
  );

  wgx_timing_zps_mac #(
      .A_W(NU_USE_W),
      .B_W(SPAN_W + 1),
      .P_W(PHASE_X_W)
  ) u_x (
      .i_clk    (i_clk),
      .i_a      (nu_r),
      .i_b      ($signed({1'b0, span_r})),
      .i_addend ((PHASE_X_W'(residual_error_r) <<< DRIFT_DROP) + PHASE_X_W'(1 << (X_FRAC - 1))),
      .o_product(x_product)
  );

  wgx_timing_zps_mac #(
      .A_W(PRE_USE_W),
      .B_W(SPAN_W + 1),
      .P_W(PHASE_Y_W)
  ) u_y (
      .i_clk    (i_clk),
      .i_a      (PRE_USE_W'(preload_r)),
      .i_b      ($signed({1'b0, span_r})),
      .i_addend (PHASE_Y_W'(residual_t_r) <<< (Y_FRAC - E2T_FRAC)),
      .o_product(y_product)
  );

  // Whole turns of the exact load, held to K_MAX
  always_comb begin
    x_turns = x_product[PHASE_X_W-1:X_FRAC];
    if (x_turns > (PHASE_X_W - X_FRAC)'(K_MAX)) x_pick = K_W'(2 * K_MAX);
    else if (x_turns < -(PHASE_X_W - X_FRAC)'(K_MAX)) x_pick = '0;
    else x_pick = K_W'(x_turns + (PHASE_X_W - X_FRAC)'(K_MAX));
    y_move = (PHASE_Y_W'(period_turn_r[x_pick]) <<< (Y_FRAC - PERIOD_FRAC)) - y_product;
  end

  // -------------------------------------------------------------------------
  // Early phase load
  // -------------------------------------------------------------------------
  // The gain 1 + r and the shift -r e1 are formed, also times the period,
  // before e2 arrives. The shift in T carries half a turn, so its sum with
  // the gain product rounds to whole turns by truncation.
  assign early_half = HALF_W'({i_nco_index, 1'b0})
                      + ((HALF_W'(EARLY_HALF_BLOCKS) * HALF_W'(four_blocks_r)) >> 2) + half_base_r;

  always_ff @(posedge i_clk) begin
    if (i_ending) begin
      if (early_half < 0) n1_r <= '0;
      else if (early_half > HALF_W'(N1_MAX)) n1_r <= N1_W'(N1_MAX);
      else n1_r <= N1_W'(early_half);
    end
  end

  wgx_timing_zps_mac #(
      .A_W(N1_W + 1),
      .B_W(SP_RECIP_W + 1),
      .P_W(RATIO_PROD_W)
  ) u_ratio (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, n1_r})),
      .i_b      ($signed({1'b0, i_ratio_recip})),
      .i_addend ('0),
      .o_product(ratio_product)
  );

  assign ratio_shifted = (RATIO_FULL_W'($unsigned(ratio_product)) << i_sp_lead) >> RATIO_DROP;

  always_ff @(posedge i_clk) begin
    ratio_over_r <= ratio_shifted > RATIO_FULL_W'(RATIO_MAX);
    ratio_r <= ratio_shifted > RATIO_FULL_W'(RATIO_MAX) ? RATIO_W'(RATIO_MAX)
                                                        : RATIO_W'(ratio_shifted);
    gain_r <= GAIN_W'(ratio_r) + GAIN_W'(1 << RATIO_FRAC);
  end

  wgx_timing_zps_mac #(
      .A_W(W_W),
      .B_W(RATIO_W + 1),
      .P_W(SHIFT_PROD_W)
  ) u_shift (
      .i_clk    (i_clk),
      .i_a      (first_negative_r),
      .i_b      ($signed({1'b0, ratio_r})),
      .i_addend ('0),
      .o_product(shift_product)
  );

  assign shift = LOAD_W'(shift_product >>> SHIFT_DROP);

  always_ff @(posedge i_clk) begin
    shift_half_r <= (EARLY_PROD_W'(shift) <<< (EARLY_FRAC - LOAD_W))
                    + EARLY_PROD_W'(1 << (EARLY_FRAC - 1));
  end

  wgx_timing_zps_mac #(
      .A_W(GAIN_W),
      .B_W(P_W),
      .P_W(GAIN_PROD_W)
  ) u_gain_t (
      .i_clk    (i_clk),
      .i_a      (gain_r),
      .i_b      (period_signed),
      .i_addend ('0),
      .o_product(gain_t_product)
  );

  assign gain_t = GAIN_T_W'(gain_t_product >>> (RATIO_FRAC + PERIOD_FRAC - GAIN_T_FRAC));

  always_ff @(posedge i_clk) begin
    ratio_t_r <= gain_t - (GAIN_T_W'(period_signed) <<< (GAIN_T_FRAC - PERIOD_FRAC));
  end

  wgx_timing_zps_mac #(
      .A_W(LOAD_W),
      .B_W(P_W),
      .P_W(SHIFT_T_W)
  ) u_shift_t (
      .i_clk    (i_clk),
      .i_a      (shift),
      .i_b      (period_signed),
      .i_addend ('0),
      .o_product(shift_t_product)
  );

  // A wrap of e2 - e1 puts (1 + r) e2 - r e1 r turns off, taken back here
  assign difference = W_W'(i_angle_error) + first_negative_r;
  assign wrap = {
    !i_angle_error[W_W-1] && !first_negative_r[W_W-1] && difference[W_W-1],
    i_angle_error[W_W-1] && first_negative_r[W_W-1] && !difference[W_W-1]
  };

  always_comb begin
    round_addend = shift_half_r;
    load_addend  = EARLY_LOAD_W'(shift_t_product) <<< (EARLY_LOAD_FRAC - LOAD_W - PERIOD_FRAC);
    if (wrap[1]) begin
      round_addend -= EARLY_PROD_W'(ratio_r) <<< (EARLY_FRAC - RATIO_FRAC);
      load_addend -= EARLY_LOAD_W'(ratio_t_r) <<< (EARLY_LOAD_FRAC - GAIN_T_FRAC);
    end else if (wrap[0]) begin
      round_addend += EARLY_PROD_W'(ratio_r) <<< (EARLY_FRAC - RATIO_FRAC);
      load_addend += EARLY_LOAD_W'(ratio_t_r) <<< (EARLY_LOAD_FRAC - GAIN_T_FRAC);
    end
  end

  // Turns and load of the early phase, from the second error's top bits
  wgx_timing_zps_mac #(
      .A_W(HIGH_W),
      .B_W(GAIN_W),
      .P_W(EARLY_PROD_W)
  ) u_turns (
      .i_clk    (i_clk),
      .i_a      (i_error_high),
      .i_b      (gain_r),
      .i_addend (round_addend),
      .o_product(early_round)
  );

  wgx_timing_zps_mac #(
      .A_W(HIGH_W),
      .B_W(GAIN_T_W),
      .P_W(EARLY_LOAD_W)
  ) u_early (
      .i_clk    (i_clk),
      .i_a      (i_error_high_dup),
      .i_b      (gain_t),
      .i_addend (load_addend),
      .o_product(early_load)
  );

  // Without e1 in time, r below 8 and 2.5 turns, the exact load does all
  always_comb begin
    turns = TURNS_W'(early_round >>> EARLY_FRAC);
    early_error = W_W'(early_round >>> (EARLY_FRAC - W_W)) ^ {1'b1, (W_W - 1)'(0)};
    early_go = early_ready_r && turns <= TURNS_W'(K_MAX) && turns >= -TURNS_W'(K_MAX);
    if (turns > TURNS_W'(K_MAX) || turns < -TURNS_W'(K_MAX)) turns_pick = K_W'(K_MAX);
    else turns_pick = K_W'(turns + TURNS_W'(K_MAX));
    early_move = WRAPPED_W'((EARLY_LOAD_W'(period_turn_r[turns_pick])
                             <<< (EARLY_LOAD_FRAC - PERIOD_FRAC)) - early_load);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ratio_stage_r    <= '0;
      first_in_time_r  <= 1'b0;
      early_ready_r    <= 1'b0;
      early_step_r     <= '0;
      residual_t_r     <= '0;
      residual_error_r <= '0;
    end else begin
      ratio_stage_r <= {ratio_stage_r[RATIO_STAGES-2:0], i_ending};
      early_step_r <= {
        early_step_r[0], i_gate && state_r == ZPS_MEASURE && i_angle_valid && results_r != '0
      };
      if (ratio_stage_r[FIRST_STAGE] && results_r != '0) first_in_time_r <= 1'b1;
      if (ratio_stage_r[RATIO_STAGES-1] && first_in_time_r && !ratio_over_r) begin
        early_ready_r <= 1'b1;
      end
      if (early_step_r[1]) begin
        residual_t_r <= e2t_product
                        + (E2T_W'(early_go ? early_move : '0) <<< (E2T_FRAC - EARLY_LOAD_FRAC));
        residual_error_r <= (W_W + 1)'(second_error_r) - (early_go ? (W_W + 1)'(early_error) : '0);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  always_comb begin
    o_load = state_r == ZPS_LOAD || (early_step_r[1] && early_go);
    if (early_step_r[1]) begin
      o_load_move = PHASE_W'(early_move) <<< (STEP_FRAC_W - EARLY_LOAD_FRAC);
    end else begin
      o_load_move = PHASE_W'(y_move >>> (Y_FRAC - STEP_FRAC_W));
    end
  end

  assign o_preload      = state_r == ZPS_PRELOAD;
  assign o_preload_late = preload_r;
  assign o_measure      = state_r == ZPS_MEASURE;
  assign o_busy         = state_r != ZPS_DONE && state_r != ZPS_IDLE;

  // Bits below the kept precision
  logic unused_bits;
  assign unused_bits = ^{gain_full[GAIN_FULL_W], gain_full[GAIN_DROP-1:0], x_product[X_FRAC-1:0]};

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_angle_valid && o_measure
                   |-> results_r < 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load |-> i_gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_preload |=> !o_preload);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load |=> !o_load);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    early_step_r[1] |-> state_r == ZPS_ADD || !i_gate);

  if (GAIN_W > GAIN_T_W || TURNS_W < K_W) begin : g_width_check
    $error("the early load takes an 18-bit gain and at least three bits of turns");
  end

endmodule
