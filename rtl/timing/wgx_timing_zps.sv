// ---------------------------------------------------------------------------
// wgx_timing_zps.sv  Zero-phase start on the 2T preamble
// ---------------------------------------------------------------------------

module wgx_timing_zps
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int INDEX_W = 16,
    parameter int AHEAD_W = 4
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
    input  logic        [ AHEAD_W-1:0] i_fire_ahead,
    input  logic        [  STEP_W-1:0] i_period,
    input  logic        [  STEP_W-1:0] i_step,
    input  tgt_t        [TGT_TAPS-1:0] i_target,
    output logic                       o_busy,
    output logic                       o_load,
    output logic signed [ PHASE_W-1:0] o_load_move,
    output logic                       o_preload,
    output logic signed [  STEP_W-1:0] o_preload_late
);

  localparam int IQ_W = 18;
  localparam int E_W = 17;
  localparam int HIGH_W = 12;
  localparam int W_W = 16;
  localparam int T_DROP = 18;
  localparam int STEP_TOP = STEP_FRAC_W + 2;
  localparam int STEP_TOP_W = 12;
  localparam int WINDOWS = 2;
  localparam int SP_LZ_W = 4;
  localparam int SP_RECIP_W = 12;
  localparam int IDX_W = $clog2(RECIP_ENTRIES);
  localparam int TP_W = TGT_W + 2;
  localparam int TP_PROD_W = TP_W + 7;

  // The goal is half a T unless the target's own preamble phasor lies within
  // 22.5 degrees of the PR4 phase, tested as min >= tan(22.5) * max with
  // tan(22.5) taken as 53 / 128.
  localparam int TAN_NUM = 53;
  localparam int TAN_SHIFT = 7;

  logic        [   SP_LZ_W-1:0] sp_lead;
  logic        [          11:0] sp_norm;
  logic        [   SP_LZ_W-1:0] sp_lead_r;
  logic        [SP_RECIP_W-1:0] sp_recip_r;
  logic        [SP_RECIP_W-1:0] ratio_recip_r;
  logic                         ending;
  logic        [   WINDOWS-1:0] complete;
  logic                         pick_second;
  logic signed [      IQ_W-1:0] sum_i          [WINDOWS];
  logic signed [      IQ_W-1:0] sum_q          [WINDOWS];
  logic                         pend_r;
  logic        [           2:0] blend_r;
  logic signed [      TP_W-1:0] target_i_r;
  logic signed [      TP_W-1:0] target_q_r;
  logic        [      TP_W-1:0] target_min_r;
  logic        [      TP_W-1:0] target_max_r;
  logic                         half_r;
  logic                         angle_go;
  logic                         measure;
  logic signed [      IQ_W-1:0] issue_real;
  logic signed [      IQ_W-1:0] issue_imag;
  logic                         angle_valid;
  logic signed [       E_W-1:0] angle_error;
  logic signed [    HIGH_W-1:0] error_high;
  logic signed [    HIGH_W-1:0] error_high_dup;

  // -------------------------------------------------------------------------
  // Window sums
  // -------------------------------------------------------------------------
  wgx_timing_zps_sums #(
      .INDEX_W(INDEX_W),
      .WINDOWS(WINDOWS),
      .IQ_W   (IQ_W)
  ) u_sums (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_first      (i_first),
      .i_length     (i_length),
      .i_spacing    (i_spacing),
      .i_blk_count  (i_blk_count),
      .i_blk_index  (i_blk_index),
      .i_sample     (i_sample),
      .o_ending     (ending),
      .o_complete   (complete),
      .o_pick_second(pick_second),
      .o_sum_i      (sum_i),
      .o_sum_q      (sum_q)
  );

  // -------------------------------------------------------------------------
  // Spacing reciprocal
  // -------------------------------------------------------------------------
  always_comb begin
    sp_lead = SP_LZ_W'(11);
    for (int i = 0; i < 12; i++) begin
      if (i_spacing[i]) sp_lead = SP_LZ_W'(11 - i);
    end
    sp_norm = i_spacing << sp_lead;
  end

  // The ratio of the early load reads its own copy of the reciprocal, which
  // keeps the drift product's fan-out low.
  always_ff @(posedge i_clk) begin
    sp_lead_r     <= sp_lead;
    sp_recip_r    <= RECIP_TABLE[sp_norm[10-:IDX_W]][RECIP_W-1-:SP_RECIP_W];
    ratio_recip_r <= RECIP_TABLE[sp_norm[10-:IDX_W]][RECIP_W-1-:SP_RECIP_W];
  end

  // -------------------------------------------------------------------------
  // Phase goal and harmonic share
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
    blend_r <= 3'(i_step >= BLEND_STEP[0]) + 3'(i_step >= BLEND_STEP[1])
               + 3'(i_step >= BLEND_STEP[2]) + 3'(i_step >= BLEND_STEP[3]);
  end

  // -------------------------------------------------------------------------
  // Phase of each window, in window order
  // -------------------------------------------------------------------------
  assign angle_go   = complete[0] || complete[1] || pend_r;
  assign issue_real = pick_second ? sum_i[1] : sum_i[0];
  assign issue_imag = pick_second ? sum_q[1] : sum_q[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) pend_r <= 1'b0;
    else if (complete[1] && complete[0]) pend_r <= 1'b1;
    else if (pend_r) pend_r <= 1'b0;
  end

  wgx_timing_angle #(
      .IQ_W  (IQ_W),
      .E_W   (E_W),
      .HIGH_W(HIGH_W)
  ) u_angle (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (angle_go && measure),
      .i_blend         (blend_r),
      .i_half          (half_r),
      .i_i             (issue_real),
      .i_q             (issue_imag),
      .o_valid         (angle_valid),
      .o_error         (angle_error),
      .o_error_high    (error_high),
      .o_error_high_dup(error_high_dup)
  );

  // -------------------------------------------------------------------------
  // Drift and loads
  // -------------------------------------------------------------------------
  wgx_timing_zps_solve #(
      .INDEX_W   (INDEX_W),
      .W_W       (W_W),
      .HIGH_W    (HIGH_W),
      .PERIOD_W  (STEP_W - T_DROP),
      .STEP_TOP_W(STEP_TOP_W),
      .AHEAD_W   (AHEAD_W)
  ) u_solve (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_gate          (i_gate),
      .i_enable        (i_enable),
      .i_first         (i_first),
      .i_length        (i_length),
      .i_spacing       (i_spacing),
      .i_sp_lead       (sp_lead_r),
      .i_sp_recip      (sp_recip_r),
      .i_ratio_recip   (ratio_recip_r),
      .i_ending        (ending),
      .i_fire_ahead    (i_fire_ahead),
      .i_nco_index     (i_nco_index),
      .i_nco_count     (i_nco_count),
      .i_period        (i_period[STEP_W-1:T_DROP]),
      .i_step          (i_step[STEP_TOP-1:STEP_TOP-STEP_TOP_W]),
      .i_angle_valid   (angle_valid),
      .i_angle_error   (W_W'(angle_error)),
      .i_error_high    (error_high),
      .i_error_high_dup(error_high_dup),
      .o_measure       (measure),
      .o_busy          (o_busy),
      .o_load          (o_load),
      .o_load_move     (o_load_move),
      .o_preload       (o_preload),
      .o_preload_late  (o_preload_late)
  );

endmodule
