// ---------------------------------------------------------------------------
// wgx_timing_zps.sv  Zero-phase start on the 2T preamble
// ---------------------------------------------------------------------------

module wgx_timing_zps
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int INDEX_W = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_gate,
    input  logic                       i_enable,
    input  logic        [        11:0] i_first,
    input  logic        [         7:0] i_length,
    input  logic        [        11:0] i_spacing,
    input  logic        [ COUNT_W-1:0] i_blk_count,
    input  logic        [ INDEX_W-1:0] i_blk_index,
    input  tsamp_t      [   LANES-1:0] i_sample,
    input  logic        [ INDEX_W-1:0] i_nco_index,
    input  logic        [ COUNT_W-1:0] i_nco_count,
    input  logic        [  STEP_W-1:0] i_period,
    input  logic        [  STEP_W-1:0] i_step,
    input  tgt_t        [TGT_TAPS-1:0] i_target,
    output logic                       o_busy,
    output logic                       o_load,
    output logic signed [ PHASE_W-1:0] o_load_late,
    output logic                       o_preload,
    output logic signed [  STEP_W-1:0] o_preload_late
);

  // Errors are in T with 16 fraction bits, positive when the T-instants are
  // late. The frequency estimate nu is in T per T-sample with 32 fraction
  // bits. The setup inputs hold for the whole gate. The loads leave as the
  // lateness in samples and in step units, and the loop filter negates them
  // beside its clip.

  localparam int IQ_W = 18;
  localparam int E_W = 17;
  localparam int W_W = 16;
  localparam int OFF_W = INDEX_W + 2;
  localparam int NU_W = 25;
  localparam int NU_MAX = (1 << (NU_W - 1)) - 1;
  localparam int SP_RECIP_W = 12;
  localparam int NU_FULL_W = NU_W + SP_RECIP_W + 16;
  localparam logic signed [NU_FULL_W-1:0] NU_LIMIT = NU_FULL_W'(NU_MAX);
  localparam int NU_PROD_W = W_W + SP_RECIP_W + 1;
  localparam int NU_DROP = 12 - (RECIP_W - SP_RECIP_W);
  localparam int NU_TRIM = 11;
  localparam int NU_USE_W = NU_W - NU_TRIM;
  localparam int DRIFT_DROP = 17 - NU_TRIM;
  localparam int HALF_W = INDEX_W + 3;
  localparam int SP_LZ_W = 4;
  localparam int IDX_W = $clog2(RECIP_ENTRIES);
  localparam int AHEAD = 3;
  localparam int EARLY = 2;
  localparam int WINDOWS = 2;
  localparam int LOAD_W = 13;
  localparam int T_DROP = 18;
  localparam int STEP_DROP = 18;
  localparam int STEP_TOP = STEP_FRAC_W + 2;
  localparam int PHASE_PROD_W = LOAD_W + STEP_W - T_DROP + 1;
  localparam int PRELOAD_PROD_W = NU_USE_W + STEP_TOP - STEP_DROP + 1;
  localparam int FLAG_STAGES = 2;
  localparam int TP_W = TGT_W + 2;
  localparam int TP_PROD_W = TP_W + 7;

  // The goal is half a T unless the target's own preamble phasor lies within
  // 22.5 degrees of the PR4 phase, tested as min >= tan(22.5) * max with
  // tan(22.5) taken as 53 / 128.
  localparam int TAN_NUM = 53;
  localparam int TAN_SHIFT = 7;

  localparam int NU_FRAC = 32;
  localparam int PRELOAD_DROP = NU_FRAC - NU_TRIM - STEP_DROP;
  localparam int LOAD_LIFT = T_DROP - LOAD_W;

  typedef enum logic [2:0] {
    ZPS_IDLE,
    ZPS_MEASURE,
    ZPS_NU_PRODUCT,
    ZPS_NU,
    ZPS_EXTRAPOLATE,
    ZPS_PRELOAD,
    ZPS_LOAD,
    ZPS_DONE
  } zps_state_e;

  // Lane roles in a window
  typedef struct packed {
    logic add_i;
    logic sub_i;
    logic add_q;
    logic sub_q;
  } role_t;

  zps_state_e                                               state_r;
  logic        [       WINDOWS-1:0]                         complete_r;
  logic signed [          IQ_W-1:0]                         acc_i_r           [WINDOWS];
  logic signed [          IQ_W-1:0]                         acc_q_r           [WINDOWS];
  logic                                                     pend_r;
  logic        [               1:0]                         results_r;
  logic signed [           W_W-1:0]                         first_error_r;
  logic signed [           W_W-1:0]                         second_error_r;
  logic signed [           W_W-1:0]                         difference_r;
  logic signed [     NU_PROD_W-1:0]                         nu_product_r;
  logic signed [      NU_USE_W-1:0]                         nu_r;
  logic signed [          NU_W-1:0]                         nu_full;
  logic signed [PRELOAD_PROD_W-1:0]                         preload_product_r;
  logic signed [        HALF_W-1:0]                         elapsed_half_r;
  logic        [       COUNT_W-1:0]                         block_count_r;
  logic        [ STEP_W-T_DROP-1:0]                         period_r;
  logic signed [        LOAD_W-1:0]                         load_error_r;
  logic signed [  PHASE_PROD_W-1:0]                         load_product_r;
  logic        [         OFF_W-1:0]                         window_start_r    [WINDOWS];
  logic        [       SP_LZ_W-1:0]                         sp_lead_r;
  logic        [    SP_RECIP_W-1:0]                         sp_recip_r;
  logic signed [        HALF_W-1:0]                         half_base_r;
  logic        [               2:0]                         blend_r;
  logic signed [          TP_W-1:0]                         target_i_r;
  logic signed [          TP_W-1:0]                         target_q_r;
  logic        [          TP_W-1:0]                         target_min_r;
  logic        [          TP_W-1:0]                         target_max_r;
  logic                                                     half_r;
  logic signed [         OFF_W-1:0]                         rel_r             [WINDOWS];
  logic        [       COUNT_W-1:0]                         rel_count_r;
  role_t       [   FLAG_STAGES-1:0][WINDOWS-1:0][LANES-1:0] role_r;
  logic        [   FLAG_STAGES-1:0][WINDOWS-1:0]            last_r;

  role_t       [       WINDOWS-1:0][  LANES-1:0]            role_nxt;
  logic        [       WINDOWS-1:0]                         last_nxt;
  logic signed [          IQ_W-1:0]                         sum_i_nxt         [WINDOWS];
  logic signed [          IQ_W-1:0]                         sum_q_nxt         [WINDOWS];
  logic                                                     angle_go;
  logic signed [          IQ_W-1:0]                         issue_real;
  logic signed [          IQ_W-1:0]                         issue_imag;
  logic                                                     angle_valid;
  logic signed [           E_W-1:0]                         angle_error;
  logic        [       SP_LZ_W-1:0]                         sp_lead;
  logic        [              11:0]                         sp_norm;
  logic signed [     NU_FULL_W-1:0]                         nu_shifted;
  logic signed [           W_W-1:0]                         difference;

  // -------------------------------------------------------------------------
  // Per-gate constants
  // -------------------------------------------------------------------------
  always_comb begin
    sp_lead = SP_LZ_W'(11);
    for (int i = 0; i < 12; i++) begin
      if (i_spacing[i]) sp_lead = SP_LZ_W'(11 - i);
    end
    sp_norm = i_spacing << sp_lead;
  end

  always_ff @(posedge i_clk) begin
    window_start_r[0] <= OFF_W'(i_first);
    window_start_r[1] <= OFF_W'(i_first) + OFF_W'(i_spacing);
    half_base_r <= HALF_W'(1) - HALF_W'(i_length) - HALF_W'({window_start_r[1], 1'b0});
    sp_lead_r <= sp_lead;
    sp_recip_r <= RECIP_TABLE[sp_norm[10-:IDX_W]][RECIP_W-1-:SP_RECIP_W];
    blend_r           <= 3'(i_step >= BLEND_STEP[0]) + 3'(i_step >= BLEND_STEP[1])
                         + 3'(i_step >= BLEND_STEP[2]) + 3'(i_step >= BLEND_STEP[3]);
  end

  // -------------------------------------------------------------------------
  // Phase goal from the target
  // -------------------------------------------------------------------------
  // The preamble 1100 through taps g0 to g3 gives the 1/(4T) phasor
  // I = g0 - g1 - g2 + g3, Q = g0 + g1 - g2 - g3. PR4 puts it at 45 degrees,
  // where the T-instants sit between the transitions. EPR4 puts it at
  // 90 degrees, where they sit on the transitions, half a T away.
  always_ff @(posedge i_clk) begin
    logic [TP_W-1:0] magnitude_i;
    logic [TP_W-1:0] magnitude_q;
    target_i_r <= TP_W'(i_target[0]) - TP_W'(i_target[1]) - TP_W'(i_target[2]) + TP_W'(i_target[3]);
    target_q_r <= TP_W'(i_target[0]) + TP_W'(i_target[1]) - TP_W'(i_target[2]) - TP_W'(i_target[3]);
    magnitude_i = target_i_r[TP_W-1] ? TP_W'(-target_i_r) : TP_W'(target_i_r);
    magnitude_q = target_q_r[TP_W-1] ? TP_W'(-target_q_r) : TP_W'(target_q_r);
    target_min_r <= magnitude_i < magnitude_q ? magnitude_i : magnitude_q;
    target_max_r <= magnitude_i < magnitude_q ? magnitude_q : magnitude_i;
    half_r <= (TP_PROD_W'(target_min_r) << TAN_SHIFT) < TP_PROD_W'(target_max_r) * TP_PROD_W'(TAN_NUM);
  end

  // -------------------------------------------------------------------------
  // Window roles, worked out from the NCO index ahead of the samples
  // -------------------------------------------------------------------------
  // Lane k of a block holds T-sample index + k. Its place in a window decides
  // whether it adds to or subtracts from I or Q. The roles follow the NCO
  // output through the interpolator delay, so the sums take the samples in
  // the cycle that they leave the unit.
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      rel_r[w] <= OFF_W'(i_blk_index) - window_start_r[w];
    end
    rel_count_r <= i_blk_count;
  end

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      last_nxt[w] = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        logic signed [OFF_W-1:0] offset;
        logic                    in_window;
        offset = rel_r[w] + OFF_W'(k);
        in_window = (k < rel_count_r) && !offset[OFF_W-1] && offset < OFF_W'(i_length);
        role_nxt[w][k].add_i = in_window && offset[1:0] == 2'd0;
        role_nxt[w][k].add_q = in_window && offset[1:0] == 2'd1;
        role_nxt[w][k].sub_i = in_window && offset[1:0] == 2'd2;
        role_nxt[w][k].sub_q = in_window && offset[1:0] == 2'd3;
        if (in_window && offset == OFF_W'(i_length) - 1'b1) last_nxt[w] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      role_r <= '0;
      last_r <= '0;
    end else begin
      role_r <= {role_r[FLAG_STAGES-2:0], role_nxt};
      last_r <= {last_r[FLAG_STAGES-2:0], last_nxt};
    end
  end

  // -------------------------------------------------------------------------
  // Window sums at 1/(4T)
  // -------------------------------------------------------------------------
  // A subtracted sample enters inverted, and the ones it lacks are added back
  // as one count, so the lane sum and the accumulation are a single adder.
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      logic [LANE_IDX_W:0] negated_i;
      logic [LANE_IDX_W:0] negated_q;
      negated_i    = '0;
      negated_q    = '0;
      sum_i_nxt[w] = acc_i_r[w];
      sum_q_nxt[w] = acc_q_r[w];
      for (int k = 0; k < LANES; k++) begin
        role_t role;
        role = role_r[FLAG_STAGES-1][w][k];
        if (role.add_i) sum_i_nxt[w] = sum_i_nxt[w] + IQ_W'(i_sample[k]);
        if (role.sub_i) sum_i_nxt[w] = sum_i_nxt[w] + ~IQ_W'(i_sample[k]);
        if (role.add_q) sum_q_nxt[w] = sum_q_nxt[w] + IQ_W'(i_sample[k]);
        if (role.sub_q) sum_q_nxt[w] = sum_q_nxt[w] + ~IQ_W'(i_sample[k]);
        negated_i = negated_i + (LANE_IDX_W + 1)'(role.sub_i);
        negated_q = negated_q + (LANE_IDX_W + 1)'(role.sub_q);
      end
      sum_i_nxt[w] = sum_i_nxt[w] + IQ_W'(negated_i);
      sum_q_nxt[w] = sum_q_nxt[w] + IQ_W'(negated_q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      complete_r <= '0;
      for (int w = 0; w < WINDOWS; w++) begin
        acc_i_r[w] <= '0;
        acc_q_r[w] <= '0;
      end
    end else begin
      complete_r <= last_r[FLAG_STAGES-1];
      for (int w = 0; w < WINDOWS; w++) begin
        acc_i_r[w] <= sum_i_nxt[w];
        acc_q_r[w] <= sum_q_nxt[w];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Phase of each window, in window order
  // -------------------------------------------------------------------------
  always_comb begin
    angle_go   = 1'b0;
    issue_real = acc_i_r[0];
    issue_imag = acc_q_r[0];
    if (complete_r[0]) begin
      angle_go = 1'b1;
    end else if (complete_r[1] || pend_r) begin
      angle_go   = 1'b1;
      issue_real = acc_i_r[1];
      issue_imag = acc_q_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) pend_r <= 1'b0;
    else if (complete_r[1] && complete_r[0]) pend_r <= 1'b1;
    else if (pend_r) pend_r <= 1'b0;
  end

  wgx_timing_angle #(
      .IQ_W(IQ_W),
      .E_W (E_W)
  ) u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(angle_go && state_r == ZPS_MEASURE),
      .i_blend(blend_r),
      .i_half (half_r),
      .i_i    (issue_real),
      .i_q    (issue_imag),
      .o_valid(angle_valid),
      .o_error(angle_error)
  );

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  // The NCO runs free over both windows, so the harmonic bias, which
  // follows the sampling phase, is nearly the same in both and drops out of
  // the drift. Loading the first phase between the windows let the bias of
  // two different phases reach the drift instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r        <= (i_rst_n && i_enable && i_length != '0) ? ZPS_MEASURE : ZPS_DONE;
      results_r      <= '0;
      first_error_r  <= '0;
      second_error_r <= '0;
    end else if (!i_gate) begin
      state_r <= ZPS_IDLE;
    end else begin
      case (state_r)
        ZPS_MEASURE: begin
          if (angle_valid) begin
            results_r <= results_r + 1'b1;
            if (results_r == 2'd0) begin
              first_error_r <= W_W'(angle_error);
            end else begin
              second_error_r <= W_W'(angle_error);
              state_r        <= ZPS_NU_PRODUCT;
            end
          end
        end
        ZPS_NU_PRODUCT:  state_r <= ZPS_NU;
        ZPS_NU:          state_r <= ZPS_EXTRAPOLATE;
        ZPS_EXTRAPOLATE: state_r <= ZPS_PRELOAD;
        ZPS_PRELOAD:     state_r <= ZPS_LOAD;
        ZPS_LOAD:        state_r <= ZPS_DONE;
        default:         state_r <= state_r;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Arithmetic, one multiply or one wide add a stage
  // -------------------------------------------------------------------------
  // The difference of the two errors is taken as the second one arrives.
  // Its product with the reciprocal is shifted up by the spacing's leading
  // zeros a stage later, beside the clip, which keeps the multiply narrow.
  // Each stage runs every cycle on inputs that hold still while the sequence
  // waits on it. The products take the period to 2^-10 samples, the step to 2^-10, the
  // load error to 2^-13 T, the drift to 2^-21 T per T-sample and the
  // reciprocal to 12 bits, all well below what the phase and drift
  // estimates resolve, which keeps the multiplies short.
  always_ff @(posedge i_clk) begin
    period_r <= i_period[STEP_W-1:T_DROP];
  end

  assign difference = W_W'(angle_error) - first_error_r;
  assign nu_shifted = (NU_FULL_W'(nu_product_r) <<< sp_lead_r) >>> NU_DROP;

  always_comb begin
    if (nu_shifted > NU_LIMIT) nu_full = NU_W'(NU_MAX);
    else if (nu_shifted < -NU_LIMIT) nu_full = -NU_W'(NU_MAX);
    else nu_full = NU_W'(nu_shifted);
  end

  always_ff @(posedge i_clk) begin
    difference_r <= difference;
    nu_product_r <= NU_PROD_W'(difference_r) * $signed({1'b0, sp_recip_r});
    nu_r <= NU_USE_W'(nu_full >>> NU_TRIM);
  end

  // The drift runs to the cycle in which the new step takes effect, AHEAD
  // blocks after the preload. The index is taken EARLY blocks before the
  // preload, so the drift and the second error are summed in the multiply
  // that forms the drift. The blocks to come are counted at the size of the
  // last block with samples, so a cycle without samples does not cut the
  // estimate short.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_count_r <= '0;
    else if (i_nco_count != '0) block_count_r <= i_nco_count;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ZPS_NU) begin
      elapsed_half_r <= HALF_W'({i_nco_index, 1'b0})
                        + HALF_W'(2 * (AHEAD + EARLY)) * HALF_W'(block_count_r) + half_base_r;
    end
    preload_product_r <= PRELOAD_PROD_W'(nu_r) * $signed({1'b0, i_step[STEP_TOP-1:STEP_DROP]});
    load_error_r <= LOAD_W'(((NU_USE_W + HALF_W)'(nu_r) * (NU_USE_W + HALF_W)'(elapsed_half_r)
                             + ((NU_USE_W + HALF_W)'(second_error_r) <<< DRIFT_DROP))
                            >>> (DRIFT_DROP + W_W - LOAD_W));
    load_product_r <= PHASE_PROD_W'(load_error_r) * $signed({1'b0, period_r});
  end

  always_comb begin
    o_load         = state_r == ZPS_LOAD;
    o_load_late    = PHASE_W'(load_product_r) <<< LOAD_LIFT;
    o_preload      = state_r == ZPS_PRELOAD;
    o_preload_late = STEP_W'(preload_product_r >>> PRELOAD_DROP);
  end

  assign o_busy = state_r != ZPS_DONE && state_r != ZPS_IDLE;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid |-> results_r < 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load |-> i_gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_preload |=> !o_preload);

endmodule
