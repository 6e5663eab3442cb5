// ---------------------------------------------------------------------------
// wgx_timing_fit_record.sv  Correction in force, read back from the NCO
// ---------------------------------------------------------------------------

module wgx_timing_fit_record
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int CAND_W = PHASE_W + 2,
    parameter int C_W    = 16,
    parameter int RECIP_Q_W = 22,
    parameter int REACH_W = 27
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic        [   STEP_W-1:0]            i_step,
    input  logic signed [  PHASE_W-1:0]            i_phase,
    input  logic signed [  PHASE_W-1:0]            i_correction,
    input  logic signed [   CAND_W-1:0]            i_multiple,
    input  logic                                   i_start,
    input  logic                                   i_active,
    input  logic        [  COUNT_W-1:0]            i_count,
    input  logic                                   i_skip,
    input  logic        [          1:0][LANES-1:0] i_lane_mask,
    input  logic        [          1:0]            i_lane_last,
    output logic signed [RECIP_Q_W-1:0]            o_recip,
    output logic signed [  REACH_W-1:0]            o_reach,
    output logic        [      C_W-1:0]            o_ref,
    output logic        [      C_W-1:0]            o_window_mean[2]
);

  // c(x) = x - t(x) / nco_step. The unit keeps g(x) = t(x) - x * nco_step in
  // samples, built from the NCO's own phase, block count and T-sample index,
  // and turns it into T with the reciprocal of nco_step. Only the fraction of
  // c(x) in T is needed, because every use of it wraps modulo one T.

  localparam int MULT = LANES + 1;
  localparam int G_W = 28;
  localparam int G_DROP = STEP_FRAC_W - 20;
  localparam int DELTA_W = 16;
  localparam int PART_W = G_W + 5;
  localparam int WIN_W = G_W + 5;
  localparam int IDX_W = $clog2(RECIP_ENTRIES);
  localparam int M_W = 22;
  localparam int R0_W = RECIP_W + 1;
  localparam int T_W = 24;
  localparam int NEWTON_W = M_W + R0_W + 2;
  localparam logic signed [CAND_W-1:0] BLOCK_SPAN = CAND_W'(LANES) << STEP_FRAC_W;

  // -------------------------------------------------------------------------
  // Reciprocal of nco_step, one Newton step from the table
  // -------------------------------------------------------------------------
  // nco_step is steady from the gate start, and the reciprocal is first
  // needed after the third window's correction, so it takes four cycles.
  logic                        halve_r;
  logic signed [      M_W-1:0] mantissa_r;
  logic signed [     R0_W-1:0] seed_r;
  logic signed [     R0_W-1:0] seed_rr;
  logic                        halve_rr;
  logic signed [      T_W-1:0] unity_r;
  logic                        halve_rrr;
  logic signed [ NEWTON_W-1:0] unity_product;
  logic signed [ NEWTON_W-1:0] newton_product;
  logic signed [ NEWTON_W-1:0] newton_r;
  logic signed [RECIP_Q_W-1:0] recip_r;
  logic signed [  REACH_W-1:0] reach_r;

  always_ff @(posedge i_clk) begin
    logic [STEP_W-1:0] normal;
    normal = i_step[STEP_FRAC_W+1] ? i_step >> 1 : i_step;
    halve_r    <= i_step[STEP_FRAC_W+1];
    mantissa_r <= $signed({1'b0, normal[STEP_FRAC_W:STEP_FRAC_W-M_W+2]});
    seed_r     <= $signed({1'b0, RECIP_TABLE[normal[STEP_FRAC_W-1-:IDX_W]]});
  end

  // m * r0, Q1.37 before the shift to Q1.20 (2^-20 units in T_W bits)
  wgx_timing_fit_mac #(
      .A_W(M_W),
      .B_W(R0_W),
      .P_W(NEWTON_W)
  ) u_unity (
      .i_a     (mantissa_r),
      .i_b     (seed_r),
      .i_addend('0),
      .o_total (unity_product)
  );

  always_ff @(posedge i_clk) begin
    unity_r  <= T_W'(unity_product >>> (M_W - 2 + 17 - 20));
    seed_rr  <= seed_r;
    halve_rr <= halve_r;
  end

  // r1 = 2 r0 - (m r0) r0
  wgx_timing_fit_mac #(
      .A_W(T_W),
      .B_W(R0_W),
      .P_W(NEWTON_W)
  ) u_newton (
      .i_a     (-unity_r),
      .i_b     (seed_rr),
      .i_addend(NEWTON_W'(seed_rr) <<< 21),
      .o_total (newton_product)
  );

  always_ff @(posedge i_clk) begin
    newton_r  <= newton_product;
    halve_rrr <= halve_rr;
  end

  // Q1.37 to Q1.20, halved for steps of two samples and more
  always_ff @(posedge i_clk) begin
    recip_r <= RECIP_Q_W'(newton_r >>> (halve_rrr ? 18 : 17));
    reach_r <= (REACH_W'(recip_r) <<< 5) + (REACH_W'(recip_r) <<< 4);
  end

  assign o_recip = recip_r;
  assign o_reach = reach_r;

  // -------------------------------------------------------------------------
  // g of the first T-instant of each block
  // -------------------------------------------------------------------------
  // g = 8 b + P + D - x nco_step for block b with first index x. A skip adds
  // the step of the multiples to D.
  logic signed [CAND_W-1:0] phase_r;
  logic signed [CAND_W-1:0] correction_r;
  logic signed [CAND_W-1:0] multiple_r;
  logic signed [CAND_W-1:0] step_mult_r[MULT];
  logic signed [CAND_W-1:0] base_r;
  logic signed [CAND_W-1:0] base_now;
  logic signed [CAND_W-1:0] first_g;
  logic signed [   G_W-1:0] g_r;
  logic signed [DELTA_W-1:0] delta_r;

  always_ff @(posedge i_clk) begin
    phase_r      <= CAND_W'(i_phase);
    correction_r <= CAND_W'(i_correction);
    multiple_r   <= i_multiple;
    for (int i = 0; i < MULT; i++) begin
      step_mult_r[i] <= CAND_W'(i) * $signed({4'b0000, i_step});
    end
  end

  assign base_now = i_start ? '0 : base_r;
  assign first_g  = (i_start ? '0 : phase_r + correction_r) + (i_skip ? multiple_r : '0) + base_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_r <= '0;
    else if (i_active) base_r <= base_now + BLOCK_SPAN - step_mult_r[i_count];
    else base_r <= base_now;
  end

  always_ff @(posedge i_clk) begin
    g_r     <= G_W'(first_g >>> G_DROP);
    delta_r <= DELTA_W'((multiple_r - CAND_W'({4'b0000, i_step})) >>> G_DROP);
  end

  // -------------------------------------------------------------------------
  // Reference: fraction of -c at the first T-instant of the block
  // -------------------------------------------------------------------------
  logic signed [G_W+RECIP_Q_W-1:0] ref_product;

  wgx_timing_fit_mac #(
      .A_W(G_W),
      .B_W(RECIP_Q_W),
      .P_W(G_W + RECIP_Q_W)
  ) u_ref (
      .i_a     (g_r),
      .i_b     (recip_r),
      .i_addend('0),
      .o_total (ref_product)
  );

  always_ff @(posedge i_clk) begin
    o_ref <= ref_product[39-:C_W];
  end

  // -------------------------------------------------------------------------
  // Window sums of g, one per window parity
  // -------------------------------------------------------------------------
  // Lane k of a block lies k steps of the multiples after its first
  // instant, so its g is g + k delta with delta = step - nco_step.
  logic        [       1:0][3:0] lanes;
  logic        [       1:0][4:0] lane_sum;
  logic signed [PART_W-1:0]      part_g          [2];
  logic signed [PART_W-1:0]      part_delta      [2];
  logic signed [PART_W-1:0]      part_g_r        [2];
  logic signed [PART_W-1:0]      part_delta_r    [2];
  logic        [       1:0]      last_r;
  logic signed [ WIN_W-1:0]      acc_r           [2];
  logic signed [ WIN_W-1:0]      window_r;
  logic                          window_parity_r;
  logic                          window_valid_r;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      lanes[p]    = '0;
      lane_sum[p] = '0;
      for (int k = 0; k < LANES; k++) begin
        lanes[p]    = lanes[p] + 4'(i_lane_mask[p][k]);
        lane_sum[p] = lane_sum[p] + (i_lane_mask[p][k] ? 5'(k) : 5'd0);
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_part
    wgx_timing_fit_mac #(
        .A_W(G_W),
        .B_W(5),
        .P_W(PART_W)
    ) u_count (
        .i_a     (g_r),
        .i_b     ($signed({1'b0, lanes[p]})),
        .i_addend('0),
        .o_total (part_g[p])
    );

    wgx_timing_fit_mac #(
        .A_W(DELTA_W),
        .B_W(6),
        .P_W(PART_W)
    ) u_lanes (
        .i_a     (delta_r),
        .i_b     ($signed({1'b0, lane_sum[p]})),
        .i_addend('0),
        .o_total (part_delta[p])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_r <= '0;
    else last_r <= i_lane_last;
    part_g_r     <= part_g;
    part_delta_r <= part_delta;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      acc_r[0]        <= '0;
      acc_r[1]        <= '0;
      window_valid_r  <= 1'b0;
      window_parity_r <= 1'b0;
      window_r        <= '0;
    end else begin
      window_valid_r <= last_r != '0;
      for (int p = 0; p < 2; p++) begin
        logic signed [WIN_W-1:0] total;
        total = acc_r[p] + WIN_W'(part_g_r[p]) + WIN_W'(part_delta_r[p]);
        if (last_r[p]) begin
          window_r        <= total;
          window_parity_r <= p[0];
          acc_r[p]        <= '0;
        end else begin
          acc_r[p] <= total;
        end
      end
    end
  end

  // Fraction of the window's mean of -c: sum * recip / 16
  logic signed [WIN_W+RECIP_Q_W-1:0] mean_product;

  wgx_timing_fit_mac #(
      .A_W(WIN_W),
      .B_W(RECIP_Q_W),
      .P_W(WIN_W + RECIP_Q_W)
  ) u_mean (
      .i_a     (window_r),
      .i_b     (recip_r),
      .i_addend('0),
      .o_total (mean_product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_window_mean[0] <= '0;
      o_window_mean[1] <= '0;
    end else if (window_valid_r) begin
      o_window_mean[window_parity_r] <= mean_product[43-:C_W];
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_lane_last & last_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count <= COUNT_W'(LANES));

endmodule
