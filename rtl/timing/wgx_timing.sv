// ---------------------------------------------------------------------------
// wgx_timing.sv  Timing recovery with Farrow interpolation and MM loop
// ---------------------------------------------------------------------------

module wgx_timing
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  fvec_t               i_fe,
    input  gate_ctx_t           i_ctx,
    input  yblk_t               i_ted,
    input  logic          [1:0] i_avg_quarter,
    output tvec_t               o_tv,
    output timing_probe_t       o_probe
);

  localparam int V_W = 16;
  localparam int CUBIC_W = 14;
  localparam int OWINDOW = 14;
  localparam int OSEL_W = 4;
  localparam int OLEAD = 2;
  localparam int INDEX_W = 16;
  localparam int XWIN = LANES + FARROW_TAPS - 1;
  localparam int MM_W = Y_W + YHAT_W + 1;
  localparam int SUM_W = MM_W + LANE_IDX_W;
  localparam int LOOP_SHIFT = 12;
  localparam int RATE_SHIFT = 1;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = SUM_W + LOOP_SHIFT + 2 * RATE_SHIFT + 1;
  localparam int PE_DROP = 8;
  localparam int HORNER_LAT = 3;
  localparam int SUB_LAT = 4;
  localparam int OFFS_DROP = 14;

  // Periods of at least sqrt(2) samples double the proportional gain and
  // quadruple the integral gain. This holds the loop bandwidth per T-sample,
  // which sets the phase jitter, within a factor 1.4 across the rates, while
  // the response per cycle stays below its value at 3.6 Gb/s. Scaling with
  // T^2 instead let the jitter at 1.92 to 2.3 Gb/s exceed 0.03 T.
  localparam logic [STEP_W-1:0] RATE_STEP = STEP_W'(32'h16A0_9E66);

  // Proportional corrections beyond a quarter sample are clipped. The
  // integrator is held to 2^-9 + 2^-12 (0.22 %) of the nominal step, which
  // covers a 0.2 % frequency offset with some room for noise.
  localparam logic signed [PHASE_W-1:0] D_MAX = PHASE_W'(1) <<< (STEP_FRAC_W - 2);

  // -------------------------------------------------------------------------
  // Input and sample history
  // -------------------------------------------------------------------------
  logic                       a_valid_r;
  logic                       a_gate_r;
  logic                       a_start_r;
  fe_t  [LANES-1:0]           a_x_r;
  logic                       h1_gate_r;
  logic                       h1_start_r;
  fe_t  [LANES-1:0]           h1_x_r;
  fe_t  [LANES-1:0]           h2_x_r;
  logic [ XWIN-1:0][FE_W-1:0] x_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r  <= 1'b0;
      a_gate_r   <= 1'b0;
      a_start_r  <= 1'b0;
      h1_gate_r  <= 1'b0;
      h1_start_r <= 1'b0;
    end else begin
      a_valid_r <= i_fe.valid;
      a_gate_r  <= i_fe.gate;
      a_start_r <= i_fe.start;
      if (a_valid_r) begin
        h1_gate_r  <= a_gate_r;
        h1_start_r <= a_start_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    a_x_r <= i_fe.lane;
    if (a_valid_r) begin
      h1_x_r <= a_x_r;
      h2_x_r <= h1_x_r;
    end
  end

  // Base b of block h1 reads samples b - FARROW_LEAD onwards.
  always_comb begin
    for (int i = 0; i < XWIN; i++) begin
      if (i < FARROW_LEAD) x_window[i] = h2_x_r[LANES-FARROW_LEAD+i];
      else if (i < FARROW_LEAD + LANES) x_window[i] = h1_x_r[i-FARROW_LEAD];
      else x_window[i] = a_x_r[i-FARROW_LEAD-LANES];
    end
  end

  // -------------------------------------------------------------------------
  // Gate context copy
  // -------------------------------------------------------------------------
  // The fields are taken with the gate's start sample, well before the NCO
  // reaches its start block, so no context bit lies on an arithmetic path.
  logic        [  STEP_W-1:0] step_r;
  logic        [         4:0] kp_acq_r;
  logic        [         4:0] ki_acq_r;
  logic        [         4:0] kp_trk_r;
  logic        [         4:0] ki_trk_r;
  logic        [        15:0] acq_len_r;
  logic        [        11:0] fit_start_r;
  logic        [         9:0] fit_len_r;
  logic                       zps_enable_r;
  logic                       average_r;
  logic        [         1:0] quarter_r;
  logic signed [        15:0] phase_offset_r;
  logic        [        15:0] gear_end_r;
  tgt_t        [TGT_TAPS-1:0] target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r         <= '0;
      kp_acq_r       <= '0;
      ki_acq_r       <= '0;
      kp_trk_r       <= '0;
      ki_trk_r       <= '0;
      acq_len_r      <= '0;
      fit_start_r    <= '0;
      fit_len_r      <= '0;
      zps_enable_r   <= 1'b0;
      average_r      <= 1'b0;
      quarter_r      <= '0;
      phase_offset_r <= '0;
      gear_end_r     <= '0;
      target_r       <= '0;
    end else if (i_fe.start) begin
      step_r         <= i_ctx.setup.nco_step;
      kp_acq_r       <= i_ctx.setup.kp_acq;
      ki_acq_r       <= i_ctx.setup.ki_acq;
      kp_trk_r       <= i_ctx.setup.kp_trk;
      ki_trk_r       <= i_ctx.setup.ki_trk;
      acq_len_r      <= i_ctx.setup.acq_len;
      fit_start_r    <= i_ctx.setup.fit_start;
      fit_len_r      <= i_ctx.setup.fit_len;
      zps_enable_r   <= i_ctx.setup.zps_enable;
      average_r      <= i_ctx.average;
      quarter_r      <= i_ctx.setup.offset_quarter;
      phase_offset_r <= i_ctx.setup.phase_offset;
      gear_end_r     <= i_ctx.setup.gear_end;
      target_r       <= i_ctx.target;
    end
  end

  // -------------------------------------------------------------------------
  // Sub-filters, ahead of the NCO
  // -------------------------------------------------------------------------
  logic [FARROW_ORDER-1:0][LANES-1:0][V_W-1:0] sub_v;
  logic [     SUB_LAT-1:0]                     tag_valid_r;
  logic [     SUB_LAT-1:0]                     tag_gate_r;
  logic [     SUB_LAT-1:0]                     tag_start_r;
  logic                                        fresh;

  wgx_timing_farrow #(
      .V_W    (V_W),
      .CUBIC_W(CUBIC_W)
  ) u_farrow (
      .i_clk(i_clk),
      .i_x  (x_window),
      .o_v  (sub_v)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      tag_gate_r  <= '0;
      tag_start_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[SUB_LAT-2:0], a_valid_r};
      tag_gate_r  <= {tag_gate_r[SUB_LAT-2:0], h1_gate_r};
      tag_start_r <= {tag_start_r[SUB_LAT-2:0], h1_start_r};
    end
  end

  assign fresh = tag_valid_r[SUB_LAT-1];

  // The NCO handles block m - 1 in the cycle that block m's sub-filter
  // outputs arrive, so the offset bank can reach four bases past the block.
  logic [FARROW_ORDER-1:0][LANES-1:0][V_W-1:0] v_next_r;
  logic [FARROW_ORDER-1:0][LANES-1:0][V_W-1:0] v_this_r;
  logic [FARROW_ORDER-1:0][      1:0][V_W-1:0] v_last_r;
  logic                                        block_gate_r;
  logic                                        block_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_gate_r  <= 1'b0;
      block_start_r <= 1'b0;
    end else if (fresh) begin
      block_gate_r  <= tag_gate_r[SUB_LAT-1];
      block_start_r <= tag_start_r[SUB_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (fresh) begin
      v_next_r <= sub_v;
      v_this_r <= v_next_r;
      for (int j = 0; j < FARROW_ORDER; j++) begin
        v_last_r[j] <= v_this_r[j][LANES-1-:2];
      end
    end
  end

  // -------------------------------------------------------------------------
  // NCO
  // -------------------------------------------------------------------------
  logic signed [ STEP_W-1:0]              integ_r;
  logic signed [PHASE_W-1:0]              d_r;
  logic                                   fit_move_r;
  logic signed [PHASE_W-1:0]              offs_delay_r;
  logic                                   nco_valid;
  logic                                   nco_gate;
  logic                                   nco_start;
  logic                                   nco_stop;
  logic        [COUNT_W-1:0]              nco_count;
  logic        [  LANES-1:0][  LANES-1:0] nco_base_hot;
  logic        [  LANES-1:0][  LANES-1:0] nco_base_ahead;
  logic        [  LANES-1:0][   MU_W-1:0] nco_mu;
  logic        [  LANES-1:0][OWINDOW-1:0] nco_offs_hot;
  logic        [  LANES-1:0][   MU_W-1:0] nco_offs_mu;
  logic        [INDEX_W-1:0]              nco_index;
  logic        [INDEX_W-1:0]              nco_index_next;
  logic signed [PHASE_W-1:0]              nco_phase;
  logic        [ STEP_W-1:0]              nco_period;
  logic                                   nco_open;
  logic                                   nco_skip;
  logic signed [PHASE_W+1:0]              nco_multiple;

  wgx_timing_nco #(
      .OSEL_W (OSEL_W),
      .OLEAD  (OLEAD),
      .OWINDOW(OWINDOW),
      .INDEX_W(INDEX_W)
  ) u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fire      (fresh),
      .i_gate      (block_gate_r),
      .i_start     (block_start_r),
      .i_step      (step_r),
      .i_integrator(integ_r),
      .i_correction(d_r),
      .i_fit_move  (fit_move_r),
      .i_offset    (offs_delay_r),
      .o_valid     (nco_valid),
      .o_gate      (nco_gate),
      .o_start     (nco_start),
      .o_stop      (nco_stop),
      .o_count     (nco_count),
      .o_base_hot  (nco_base_hot),
      .o_base_ahead(nco_base_ahead),
      .o_mu        (nco_mu),
      .o_offs_hot  (nco_offs_hot),
      .o_offs_mu   (nco_offs_mu),
      .o_index     (nco_index),
      .o_index_next(nco_index_next),
      .o_skip      (nco_skip),
      .o_phase     (nco_phase),
      .o_multiple  (nco_multiple),
      .o_period    (nco_period),
      .o_open      (nco_open)
  );

  // Offset stream delay, (quarter / 4 + phase_offset / 65536) * T
  // The product is split on the fraction into three narrow multiplies and
  // summed a cycle later. The offset then follows the step two cycles
  // behind, which the offset stream does not notice. An average gate takes
  // its quarter from i_avg_quarter, which may change in any cycle, so the
  // quarter travels beside the offset down to the T-samples as their pass.
  localparam int OFFS_PIECE_W = 6;
  localparam int OFFS_PERIOD_W = STEP_W - OFFS_DROP + 1;
  localparam int OFFS_PIECE_PROD_W = OFFS_PERIOD_W + OFFS_PIECE_W + 1;
  localparam int OFFS_PROD_W = OFFS_PERIOD_W + 19;
  localparam int PASS_LAT = 5 + HORNER_LAT;

  logic        [                  1:0]      avg_quarter_r;
  logic        [                  1:0]      offs_quarter;
  logic signed [                 17:0]      offs_fraction_r;
  logic        [         PASS_LAT-1:0][1:0] pass_r;
  logic signed [    OFFS_PERIOD_W-1:0]      offs_period;
  logic signed [OFFS_PIECE_PROD_W-1:0]      offs_low_r;
  logic signed [OFFS_PIECE_PROD_W-1:0]      offs_mid_r;
  logic signed [OFFS_PIECE_PROD_W-1:0]      offs_high_r;
  logic signed [      OFFS_PROD_W-1:0]      offs_product;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) avg_quarter_r <= '0;
    else avg_quarter_r <= i_avg_quarter;
  end

  assign offs_quarter = average_r ? avg_quarter_r : quarter_r;

  always_ff @(posedge i_clk) begin
    offs_fraction_r <= $signed({2'b00, offs_quarter, 14'd0}) + 18'(phase_offset_r);
  end

  // Quarter of offs_fraction_r, then of the products, the delay, the NCO
  // multiples, the NCO selects and the three Horner stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass_r <= '0;
    else pass_r <= {pass_r[PASS_LAT-2:0], offs_quarter};
  end

  // The period is taken to 2^-14 samples, which moves the offset by less
  // than a ninth of a mu step.
  assign offs_period = $signed({1'b0, nco_period[STEP_W-1:OFFS_DROP]});

  always_ff @(posedge i_clk) begin
    offs_low_r  <= offs_period * $signed({1'b0, offs_fraction_r[OFFS_PIECE_W-1:0]});
    offs_mid_r  <= offs_period * $signed({1'b0, offs_fraction_r[2*OFFS_PIECE_W-1:OFFS_PIECE_W]});
    offs_high_r <= offs_period * $signed(offs_fraction_r[17:2*OFFS_PIECE_W]);
  end

  assign offs_product = (OFFS_PROD_W'(offs_high_r) <<< (2 * OFFS_PIECE_W))
                        + (OFFS_PROD_W'(offs_mid_r) <<< OFFS_PIECE_W) + OFFS_PROD_W'(offs_low_r);

  always_ff @(posedge i_clk) begin
    offs_delay_r <= PHASE_W'(offs_product >>> (16 - OFFS_DROP));
  end

  // -------------------------------------------------------------------------
  // Interpolators
  // -------------------------------------------------------------------------
  logic   [FARROW_ORDER-1:0][OWINDOW-1:0][V_W-1:0] offs_window;
  tsamp_t [       LANES-1:0]                       main_sample;
  tsamp_t [       LANES-1:0]                       offs_sample;

  always_comb begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int i = 0; i < OWINDOW; i++) begin
        if (i < OLEAD) offs_window[j][i] = v_last_r[j][i];
        else if (i < OLEAD + LANES) offs_window[j][i] = v_this_r[j][i-OLEAD];
        else offs_window[j][i] = v_next_r[j][i-OLEAD-LANES];
      end
    end
  end

  // The main bank picks its first words in the NCO cycle. The NCO then
  // works on the block in v_next_r, which moves to v_this_r at the same edge.
  wgx_timing_horner #(
      .V_W    (V_W),
      .CUBIC_W(CUBIC_W),
      .WINDOW (LANES),
      .EARLY  (1'b1)
  ) u_main (
      .i_clk      (i_clk),
      .i_v        (v_this_r),
      .i_v_ahead  (v_next_r),
      .i_sel      (nco_base_hot),
      .i_sel_ahead(nco_base_ahead),
      .i_mu       (nco_mu),
      .o_sample   (main_sample)
  );

  wgx_timing_horner #(
      .V_W    (V_W),
      .CUBIC_W(CUBIC_W),
      .WINDOW (OWINDOW),
      .EARLY  (1'b0)
  ) u_offs (
      .i_clk      (i_clk),
      .i_v        (offs_window),
      .i_v_ahead  (offs_window),
      .i_sel      (nco_offs_hot),
      .i_sel_ahead(nco_offs_hot),
      .i_mu       (nco_offs_mu),
      .o_sample   (offs_sample)
  );

  // -------------------------------------------------------------------------
  // T-sample output
  // -------------------------------------------------------------------------
  logic [HORNER_LAT-2:0]              dl_start_r;
  logic [HORNER_LAT-2:0]              dl_stop_r;
  logic [HORNER_LAT-2:0][COUNT_W-1:0] dl_count_r;
  logic                               tv_start_r;
  logic                               tv_stop_r;
  logic [   COUNT_W-1:0]              tv_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_start_r <= '0;
      dl_stop_r  <= '0;
      dl_count_r <= '0;
    end else begin
      dl_start_r <= {dl_start_r[HORNER_LAT-3:0], nco_start};
      dl_stop_r  <= {dl_stop_r[HORNER_LAT-3:0], nco_stop};
      dl_count_r <= {dl_count_r[HORNER_LAT-3:0], nco_count};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tv_start_r <= 1'b0;
      tv_stop_r  <= 1'b0;
      tv_count_r <= '0;
    end else begin
      tv_start_r <= dl_start_r[HORNER_LAT-2];
      tv_stop_r  <= dl_stop_r[HORNER_LAT-2];
      tv_count_r <= dl_count_r[HORNER_LAT-2];
    end
  end

  always_comb begin
    o_tv.start = tv_start_r;
    o_tv.stop  = tv_stop_r;
    o_tv.count = tv_count_r;
    o_tv.pass  = pass_r[PASS_LAT-1];
    for (int k = 0; k < LANES; k++) begin
      o_tv.main[k] = k < tv_count_r ? main_sample[k] : '0;
      o_tv.offs[k] = k < tv_count_r ? offs_sample[k] : '0;
    end
  end

  // -------------------------------------------------------------------------
  // Zero-phase start
  // -------------------------------------------------------------------------
  logic                      fit_busy;
  logic                      fit_move_load;
  logic signed [PHASE_W-1:0] fit_move;
  logic                      fit_slope_load;
  logic signed [ STEP_W-1:0] fit_slope;

  wgx_timing_fit #(
      .INDEX_W(INDEX_W)
  ) u_fit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (nco_start),
      .i_open      (nco_open),
      .i_enable    (zps_enable_r),
      .i_first     (fit_start_r),
      .i_length    (fit_len_r),
      .i_step      (step_r),
      .i_target    (target_r),
      .i_active    (nco_gate),
      .i_blk_count (nco_count),
      .i_blk_index (nco_index),
      .i_blk_skip  (nco_skip),
      .i_index_next(nco_index_next),
      .i_phase     (nco_phase),
      .i_correction(d_r),
      .i_multiple  (nco_multiple),
      .i_fire_next (tag_valid_r[SUB_LAT-2]),
      .i_sample    (main_sample),
      .o_busy      (fit_busy),
      .o_move_load (fit_move_load),
      .o_move      (fit_move),
      .o_slope_load(fit_slope_load),
      .o_slope     (fit_slope)
  );

  // -------------------------------------------------------------------------
  // Timing error
  // -------------------------------------------------------------------------
  logic                            ted_ready;
  logic                            ted_valid;
  logic [LANES-1:0][1:0][MM_W-1:0] ted_mm;
  logic                            ted_noisy;
  logic                            loop_on;

  wgx_timing_ted #(
      .MM_W(MM_W)
  ) u_ted (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (nco_start),
      .i_target(target_r),
      .i_y     (i_ted),
      .i_track (loop_on),
      .o_ready (ted_ready),
      .o_valid (ted_valid),
      .o_mm    (ted_mm),
      .o_noisy (ted_noisy)
  );

  // -------------------------------------------------------------------------
  // Loop filter
  // -------------------------------------------------------------------------
  logic                      acquiring_r;
  logic                      gear_r;
  logic                      rate_shift_r;
  logic        [        4:0] kp;
  logic        [        4:0] ki;
  logic        [SHIFT_W-1:0] prop_shift_r;
  logic        [SHIFT_W-1:0] integ_shift_r;
  logic signed [  SUM_W-1:0] lane_sum;
  logic                      lane_valid;
  logic signed [  SUM_W-1:0] sum_r;
  logic                      sum_valid_r;
  logic signed [ WIDE_W-1:0] prop_shifted;
  logic signed [PHASE_W-1:0] d_nxt;
  logic signed [ WIDE_W-1:0] integ_shifted;
  logic signed [ STEP_W+1:0] integ_limit_r;
  logic signed [ STEP_W+1:0] integ_floor_r;
  logic signed [ STEP_W+1:0] integ_step;
  logic signed [ STEP_W+1:0] integ_step_r;
  logic                      integ_step_valid_r;
  logic signed [ STEP_W-1:0] integ_sum;
  logic signed [ STEP_W+2:0] integ_above;
  logic signed [ STEP_W+2:0] integ_below;
  logic signed [ STEP_W-1:0] integ_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rate_shift_r <= 1'b0;
    else rate_shift_r <= step_r >= RATE_STEP;
  end

  always_ff @(posedge i_clk) begin
    integ_limit_r <= (STEP_W + 2)'(step_r >> 9) + (STEP_W + 2)'(step_r >> 12);
    integ_floor_r <= -((STEP_W + 2)'(step_r >> 9) + (STEP_W + 2)'(step_r >> 12));
  end

  // The loop runs from the cycle after the fit's last correction. Its
  // errors in flight then describe a phase within the fit's noise.
  assign loop_on = nco_open && !fit_busy;

  // The gain switch follows the index a cycle late, which keeps the index
  // compare off the shifter paths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acquiring_r <= 1'b0;
    else acquiring_r <= nco_open && (fit_busy || nco_index_next < acq_len_r);
  end

  assign kp = acquiring_r ? kp_acq_r : kp_trk_r;
  assign ki = acquiring_r ? ki_acq_r : ki_trk_r;

  // Low-SNR gear. Wrong decisions take up part of the timing error, which
  // at 12 to 13 dB halves the detector gain and with it the drift the loop
  // can hold. Until T-sample gear_end both gains are doubled while the
  // slicer reports noisy decisions, so that the drift error left by the
  // zero-phase start is taken up before the phase reaches the slip point.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gear_r <= 1'b0;
    else gear_r <= ted_noisy && nco_open && nco_index_next < INDEX_W'(gear_end_r);
  end

  // Both gains scale by 2^(LOOP_SHIFT + r) and 2^(LOOP_SHIFT + 2r) before
  // the right shift by kp or ki. The rate shift is folded into one right
  // shift amount a cycle ahead, so each path has a single shifter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prop_shift_r  <= '0;
      integ_shift_r <= '0;
    end else begin
      prop_shift_r <= SHIFT_W'(kp) + SHIFT_W'(RATE_SHIFT) - SHIFT_W'(rate_shift_r)
                      - SHIFT_W'(gear_r && kp != '0);
      integ_shift_r <= SHIFT_W'(ki) + SHIFT_W'(2 * RATE_SHIFT) - SHIFT_W'({rate_shift_r, 1'b0})
                       - SHIFT_W'(gear_r && ki != '0);
    end
  end

  // Lane sum, two products a lane
  always_comb begin
    lane_sum = '0;
    for (int k = 0; k < LANES; k++) begin
      lane_sum = lane_sum + SUM_W'($signed(ted_mm[k][0])) + SUM_W'($signed(ted_mm[k][1]));
    end
  end

  assign lane_valid   = loop_on && ted_valid;

  // Proportional path. The lane sum is positive for early T-instants, so
  // it moves D with its own sign. The sum, the shift and the clip share one
  // stage to hold the loop latency, and the clip is a test of the top bits
  // against the power of two D_MAX.
  assign prop_shifted = (WIDE_W'(lane_sum) <<< (LOOP_SHIFT + RATE_SHIFT)) >>> prop_shift_r;

  always_comb begin
    d_nxt = '0;
    if (fit_move_load) d_nxt = fit_move;
    else if (lane_valid) begin
      if (prop_shifted > WIDE_W'(D_MAX)) d_nxt = D_MAX;
      else if (prop_shifted < -WIDE_W'(D_MAX)) d_nxt = -D_MAX;
      else d_nxt = PHASE_W'(prop_shifted);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_r        <= '0;
      fit_move_r <= 1'b0;
    end else begin
      d_r        <= d_nxt;
      fit_move_r <= fit_move_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r       <= '0;
      sum_valid_r <= 1'b0;
    end else begin
      sum_r       <= lane_sum;
      sum_valid_r <= lane_valid;
    end
  end

  // Integral path, clipped step then clipped sum
  assign integ_shifted = (WIDE_W'(sum_r) <<< (LOOP_SHIFT + 2 * RATE_SHIFT)) >>> integ_shift_r;

  always_comb begin
    if (integ_shifted > WIDE_W'(integ_limit_r)) integ_step = integ_limit_r;
    else if (integ_shifted < WIDE_W'(integ_floor_r)) integ_step = integ_floor_r;
    else integ_step = (STEP_W + 2)'(integ_shifted);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      integ_step_r       <= '0;
      integ_step_valid_r <= 1'b0;
    end else begin
      integ_step_r       <= integ_step;
      integ_step_valid_r <= sum_valid_r && loop_on;
    end
  end

  // The limits are compared with three-input sums beside the sum itself, so
  // the clip does not wait for the carry of the add.
  assign integ_sum = integ_r + STEP_W'(integ_step_r);
  assign integ_above = (STEP_W + 3)'(integ_r) + (STEP_W + 3)'(integ_step_r)
                       - (STEP_W + 3)'(integ_limit_r);
  assign integ_below = (STEP_W + 3)'(integ_r) + (STEP_W + 3)'(integ_step_r)
                       + (STEP_W + 3)'(integ_limit_r);

  always_comb begin
    if (fit_slope_load) begin
      if ((STEP_W + 2)'(fit_slope) < integ_floor_r) integ_nxt = STEP_W'(integ_floor_r);
      else if ((STEP_W + 2)'(fit_slope) > integ_limit_r) integ_nxt = STEP_W'(integ_limit_r);
      else integ_nxt = fit_slope;
    end else begin
      if (integ_above > 0) integ_nxt = STEP_W'(integ_limit_r);
      else if (integ_below < 0) integ_nxt = STEP_W'(integ_floor_r);
      else integ_nxt = integ_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || nco_start || !nco_open) integ_r <= '0;
    else if (fit_slope_load || integ_step_valid_r) integ_r <= integ_nxt;
  end

  // -------------------------------------------------------------------------
  // Probe
  // -------------------------------------------------------------------------
  // The probe reports the MM sum with its own sign, positive for late
  // T-instants, so the earliness sum is negated in a stage of its own.
  logic signed [SUM_W-1:0] late_sum_r;
  logic signed [SUM_W-1:0] error_scaled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) late_sum_r <= '0;
    else late_sum_r <= -sum_r;
  end

  assign error_scaled = late_sum_r >>> PE_DROP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_probe <= '0;
    end else begin
      o_probe.valid     <= nco_open;
      o_probe.acquiring <= acquiring_r;
      if (error_scaled > SUM_W'(32767)) o_probe.phase_error <= 16'sd32767;
      else if (error_scaled < -SUM_W'(32768)) o_probe.phase_error <= -16'sd32768;
      else o_probe.phase_error <= 16'(error_scaled);
      o_probe.integrator <= integ_r;
      o_probe.nco_phase  <= nco_phase;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tv.count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nco_count != '0 |-> nco_valid && nco_gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nco_start |=> !ted_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tv.stop |-> o_tv.count == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tv.start |-> !o_tv.stop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_r <= D_MAX || fit_move_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    STEP_W'(integ_r < 0 ? -integ_r : integ_r) <= STEP_W'(integ_limit_r));

endmodule
