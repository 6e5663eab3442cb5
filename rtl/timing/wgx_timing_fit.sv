// ---------------------------------------------------------------------------
// wgx_timing_fit.sv  Zero-phase start as a least-squares fit
// ---------------------------------------------------------------------------

module wgx_timing_fit
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
  import wgx_timing_fit_pkg::*;
#(
    parameter int INDEX_W = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_open,
    input  logic                       i_enable,
    input  logic        [        11:0] i_first,
    input  logic        [         9:0] i_length,
    input  logic        [  STEP_W-1:0] i_step,
    input  tgt_t        [TGT_TAPS-1:0] i_target,
    input  logic                       i_active,
    input  logic        [ COUNT_W-1:0] i_blk_count,
    input  logic        [ INDEX_W-1:0] i_blk_index,
    input  logic                       i_blk_skip,
    input  logic        [ INDEX_W-1:0] i_index_next,
    input  logic signed [ PHASE_W-1:0] i_phase,
    input  logic signed [ PHASE_W-1:0] i_correction,
    input  logic signed [ PHASE_W+1:0] i_multiple,
    input  logic                       i_fire_next,
    input  tsamp_t      [   LANES-1:0] i_sample,
    output logic                       o_busy,
    output logic                       o_move_load,
    output logic signed [ PHASE_W-1:0] o_move,
    output logic                       o_slope_load,
    output logic signed [  STEP_W-1:0] o_slope
);

  localparam int POS_W = 5;
  localparam int IQ_W = 18;
  localparam int E_W = 16;
  localparam int RECIP_Q_W = 22;
  localparam int REACH_W = 27;
  localparam int SLOPE_W = 26;
  localparam int TN_W = 21;
  localparam int MOVE_W = PHASE_W + 4;
  localparam int INTEG_W = SLOPE_W + TN_W + 6;
  localparam int TP_W = TGT_W + 2;
  localparam int TP_PROD_W = TP_W + 7;

  logic busy_r;
  logic ending_r;
  logic fresh;

  // The slope is clipped at the integrator's limit, 2^-9 + 2^-12 in
  // Q0.32 of T per T-sample.
  localparam logic signed [33:0] SLOPE_LIMIT = 34'((1 << 23) + (1 << 20));

  // The goal is half a T unless the target's own preamble phasor lies within
  // 22.5 degrees of the PR4 phase, tested as min >= tan(22.5) * max with
  // tan(22.5) taken as 53 / 128.
  localparam int TAN_NUM = 53;
  localparam int TAN_SHIFT = 7;

  // -------------------------------------------------------------------------
  // Gate constants
  // -------------------------------------------------------------------------
  logic        [ POS_W:0] windows_r;
  logic signed [TP_W-1:0] target_i_r;
  logic signed [TP_W-1:0] target_q_r;
  logic        [TP_W-1:0] target_min_r;
  logic        [TP_W-1:0] target_max_r;
  logic                   half_r;
  logic        [     2:0] blend_r;
  logic signed [TN_W-1:0] neg_step_r;

  always_ff @(posedge i_clk) begin
    windows_r  <= i_length[9:4] > 6'(FIT_WINDOWS) ? 6'(FIT_WINDOWS) : i_length[9:4];
    neg_step_r <= -$signed({1'b0, i_step[STEP_W-1:STEP_W-TN_W+1]});
  end

  // The preamble 1100 through taps g0 to g3 gives the 1/(4T) phasor
  // I = g0 - g1 - g2 + g3, Q = g0 + g1 - g2 - g3. PR4 puts it at 45
  // degrees, where the T-instants sit between the transitions. EPR4 puts it
  // at 90 degrees, where they sit on the transitions, half a T away.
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
    blend_r <= 3'(i_step >= BLEND_STEP[0]) + 3'(i_step >= BLEND_STEP[1])
               + 3'(i_step >= BLEND_STEP[2]) + 3'(i_step >= BLEND_STEP[3]);
  end

  // -------------------------------------------------------------------------
  // Tone sums
  // -------------------------------------------------------------------------
  logic        [      1:0][LANES-1:0] lane_mask;
  logic        [      1:0]            lane_last;
  logic                               window_last;
  logic                               complete;
  logic        [POS_W-1:0]            window;
  logic                               final_window;
  logic signed [ IQ_W-1:0]            sum_i;
  logic signed [ IQ_W-1:0]            sum_q;

  wgx_timing_fit_sums #(
      .INDEX_W(INDEX_W),
      .IQ_W   (IQ_W),
      .POS_W  (POS_W)
  ) u_sums (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_enable     (i_enable && (busy_r || i_start)),
      .i_first      (i_first),
      .i_windows    (windows_r),
      .i_blk_count  (i_blk_count),
      .i_blk_index  (i_blk_index),
      .i_blk_skip   (i_blk_skip),
      .i_sample     (i_sample),
      .o_lane_mask  (lane_mask),
      .o_lane_last  (lane_last),
      .o_window_last(window_last),
      .o_complete   (complete),
      .o_window     (window),
      .o_final      (final_window),
      .o_sum_i      (sum_i),
      .o_sum_q      (sum_q)
  );

  // -------------------------------------------------------------------------
  // Correction in force
  // -------------------------------------------------------------------------
  logic signed [RECIP_Q_W-1:0] recip;
  logic signed [  REACH_W-1:0] reach;
  logic        [      E_W-1:0] reference;
  logic        [      E_W-1:0] window_mean[2];

  wgx_timing_fit_record #(
      .C_W      (E_W),
      .RECIP_Q_W(RECIP_Q_W),
      .REACH_W  (REACH_W)
  ) u_record (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (i_step),
      .i_phase      (i_phase),
      .i_correction (i_correction),
      .i_multiple   (i_multiple),
      .i_start      (i_start),
      .i_active     (i_active),
      .i_count      (i_blk_count),
      .i_skip       (i_blk_skip),
      .i_lane_mask  (lane_mask),
      .i_lane_last  (lane_last),
      .o_recip      (recip),
      .o_reach      (reach),
      .o_ref        (reference),
      .o_window_mean(window_mean)
  );

  // -------------------------------------------------------------------------
  // Phase of each window
  // -------------------------------------------------------------------------
  logic                  angle_valid;
  logic                  angle_usable;
  logic signed [E_W-1:0] angle_error;
  logic        [    1:0] parity_r;
  logic        [    3:0] final_r;

  wgx_timing_fit_angle #(
      .IQ_W(IQ_W),
      .E_W (E_W)
  ) u_angle (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (complete),
      .i_blend (blend_r),
      .i_half  (half_r),
      .i_i     (sum_i),
      .i_q     (sum_q),
      .o_valid (angle_valid),
      .o_usable(angle_usable),
      .o_error (angle_error)
  );

  // Window parity of cycles 2 and 3, final flag of cycles 2 to 5
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      parity_r <= '0;
      final_r  <= '0;
    end else begin
      parity_r <= {parity_r[0], window[0]};
      final_r  <= {final_r[2:0], complete && final_window};
    end
  end

  // -------------------------------------------------------------------------
  // Corrections in flight
  // -------------------------------------------------------------------------
  // A correction is counted as issued when the line gives it and as applied
  // when it enters the NCO's correction register. The record of cycle 0
  // holds every correction applied up to that cycle, so those issued and
  // not yet applied then are added to it.
  logic [E_W-1:0]          issued_r;
  logic [E_W-1:0]          applied_r;
  logic [    2:0][E_W-1:0] snap_r;
  logic [E_W-1:0]          inflight;

  always_ff @(posedge i_clk) begin
    snap_r <= {snap_r[1:0], applied_r};
  end

  // The line's newest correction counts as issued in the cycle it leaves
  // the line, which is the third cycle of a window two cycles behind.
  assign inflight = issued_r + (fresh ? E_W'(line_move) : '0) - snap_r[2];

  // -------------------------------------------------------------------------
  // Line
  // -------------------------------------------------------------------------
  logic                      line_valid;
  logic                      line_correct;
  logic signed [    E_W-1:0] line_move;
  logic signed [       33:0] line_slope;
  logic signed [       19:0] line_phase;
  logic        [  POS_W-1:0] line_count;
  logic signed [SLOPE_W-1:0] slope_neg_r;

  wgx_timing_fit_line #(
      .INDEX_W(INDEX_W),
      .POS_W  (POS_W),
      .E_W    (E_W),
      .REACH_W(REACH_W),
      .SLOPE_W(SLOPE_W)
  ) u_line (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_first      (i_first),
      .i_reach      (reach),
      .i_last       (window_last),
      .i_index      (i_index_next),
      .i_complete   (complete),
      .i_window     (window),
      .i_valid      (angle_valid),
      .i_usable     (angle_usable),
      .i_error      (angle_error),
      .i_window_mean(window_mean[parity_r[1]]),
      .i_ref        (reference),
      .i_inflight   (inflight),
      .i_slope_neg  (slope_neg_r),
      .o_valid      (line_valid),
      .o_correct    (line_correct),
      .o_move       (line_move),
      .o_slope      (line_slope),
      .o_phase      (line_phase),
      .o_count      (line_count)
  );

  // -------------------------------------------------------------------------
  // Cycle 5: move of P in samples, held for a cycle with samples
  // -------------------------------------------------------------------------
  // The move enters the NCO only in a cycle with samples, where a move that
  // would leave P below zero can be taken one T later. A move that waits is
  // summed with one that reaches the same cycle.
  logic signed [    E_W-1:0] move_in;
  logic signed [ MOVE_W-1:0] move_total;
  logic                      pending_r;
  logic signed [PHASE_W-1:0] pending_move_r;
  logic        [    E_W-1:0] pending_dc_r;

  assign fresh   = i_open && line_valid && line_correct;
  assign move_in = fresh ? line_move : '0;

  wgx_timing_fit_mac #(
      .A_W(TN_W),
      .B_W(E_W),
      .P_W(MOVE_W)
  ) u_move (
      .i_a     (neg_step_r),
      .i_b     (move_in),
      .i_addend(MOVE_W'(pending_move_r) <<< 4),
      .o_total (move_total)
  );

  assign o_move_load = (fresh || pending_r) && i_fire_next && i_open;
  assign o_move      = PHASE_W'(move_total >>> 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || !i_open) begin
      pending_r      <= 1'b0;
      pending_move_r <= '0;
      pending_dc_r   <= '0;
      issued_r       <= '0;
      applied_r      <= '0;
    end else begin
      if (fresh) issued_r <= issued_r + E_W'(line_move);
      if (o_move_load) begin
        pending_r      <= 1'b0;
        pending_move_r <= '0;
        pending_dc_r   <= '0;
        applied_r      <= applied_r + pending_dc_r + E_W'(move_in);
      end else if (fresh) begin
        pending_r      <= 1'b1;
        pending_move_r <= o_move;
        pending_dc_r   <= pending_dc_r + E_W'(line_move);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Cycles 5 to 7: slope clip, step product, integrator
  // -------------------------------------------------------------------------
  logic signed [SLOPE_W-1:0] slope_r;
  logic                      slope_go_r;
  logic signed [INTEG_W-1:0] integ_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || !i_open) begin
      slope_r      <= '0;
      slope_go_r   <= 1'b0;
      slope_neg_r  <= '0;
      o_slope_load <= 1'b0;
      o_slope      <= '0;
    end else begin
      slope_go_r <= fresh;
      if (fresh) begin
        if (line_slope > SLOPE_LIMIT) slope_r <= SLOPE_W'(SLOPE_LIMIT);
        else if (line_slope < -SLOPE_LIMIT) slope_r <= SLOPE_W'(-SLOPE_LIMIT);
        else slope_r <= SLOPE_W'(line_slope);
      end
      if (slope_go_r) slope_neg_r <= -slope_r;
      o_slope_load <= slope_go_r;
      if (slope_go_r) o_slope <= STEP_W'(integ_total >>> 20);
    end
  end

  // Integrator = -b nco_step, Q4.28 from Q0.32 times Q4.16
  wgx_timing_fit_mac #(
      .A_W(TN_W),
      .B_W(SLOPE_W),
      .P_W(INTEG_W)
  ) u_integ (
      .i_a     (neg_step_r),
      .i_b     (slope_r),
      .i_addend('0),
      .o_total (integ_total)
  );

  // -------------------------------------------------------------------------
  // Busy from the gate start to the last window's correction
  // -------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_open && !i_start) begin
      busy_r   <= 1'b0;
      ending_r <= 1'b0;
    end else if (i_start) begin
      busy_r   <= i_enable && i_length[9:4] != '0;
      ending_r <= 1'b0;
    end else begin
      if (line_valid && final_r[3]) ending_r <= 1'b1;
      if (ending_r && !pending_r) busy_r <= 1'b0;
    end
  end

  assign o_busy = busy_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move_load |-> i_fire_next);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slope_r <= SLOPE_W'(SLOPE_LIMIT) && slope_r >= -SLOPE_W'(SLOPE_LIMIT));

endmodule
