// ---------------------------------------------------------------------------
// wgx_frontend.sv  DC offset, asymmetry and gain for eight lanes
// ---------------------------------------------------------------------------

module wgx_frontend
  import wgx_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_sample_valid,
    input  adc_t      [LANES-1:0] i_sample,
    input  logic                  i_read_gate,
    input  logic                  i_index,
    input  gate_ctx_t             i_ctx,
    output fvec_t                 o_fe
);

  // Samples are Q8.2 after the DC loop (a quarter ADC step), Q9.2 after the
  // asymmetry term. The gain is Q4.8 with 256 = 1.0, and 1.0 maps the Q8.2
  // sample to the 10-bit output, four output steps per ADC step.

  localparam int X_W = ADC_W + 2;
  localparam int Y_W_FE = ADC_W + 3;
  localparam int SQ_W = 2 * X_W;
  localparam int DC_FRAC = 22;
  localparam int DC_W = ADC_W + DC_FRAC + 1;
  localparam int DC_SUM_W = X_W + LANE_IDX_W;
  localparam int DC_WIDE_W = DC_SUM_W + DC_FRAC;
  localparam int ASYM_PROD_W = 10 + SQ_W;
  localparam int ASYM_DROP = 18;
  localparam int GAIN_W = 12;
  localparam int GAIN_FRAC = 12;
  localparam int GACC_W = GAIN_W + GAIN_FRAC;
  localparam int GPROD_W = Y_W_FE + GAIN_W + 1;
  localparam int GAIN_DROP = 8;
  localparam int ABS_SUM_W = FE_W + LANE_IDX_W;
  localparam int AGC_ERR_W = ABS_SUM_W + 2;
  localparam int AGC_WIDE_W = AGC_ERR_W + GAIN_FRAC;
  localparam int X_MAX = (1 << (X_W - 1)) - 1;
  localparam int X_MIN = -(1 << (X_W - 1));
  localparam int Y_MAX = (1 << (Y_W_FE - 1)) - 1;
  localparam int Y_MIN = -(1 << (Y_W_FE - 1));
  localparam int WORD_W = ASYM_PROD_W + 1;
  localparam int ASYM_W = 10;

  // -------------------------------------------------------------------------
  // Multiply arithmetic
  // -------------------------------------------------------------------------
  // The two multiplies are Booth multiply-adds that end in prefix adders.
  // Written as plain multiplies, they become ripple arrays in synthesis that
  // miss the clock. The DC loop takes the same prefix adder.

  // -------------------------------------------------------------------------
  // Setup copy
  // -------------------------------------------------------------------------
  // The context is stable from the cycle after its gate rises, and its first
  // use is a cycle later, so a plain register keeps it off the multiplies.
  logic                     dc_enable_r;
  logic        [       4:0] dc_shift_r;
  logic signed [ASYM_W-1:0] asym_r;
  logic        [GAIN_W-1:0] fe_gain_r;
  logic                     agc_enable_r;
  logic        [       4:0] agc_shift_r;
  logic        [       9:0] agc_target_r;
  logic        [      15:0] agc_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_enable_r  <= 1'b0;
      dc_shift_r   <= '0;
      asym_r       <= '0;
      fe_gain_r    <= '0;
      agc_enable_r <= 1'b0;
      agc_shift_r  <= '0;
      agc_target_r <= '0;
      agc_cycles_r <= '0;
    end else begin
      dc_enable_r  <= i_ctx.setup.dc_enable;
      dc_shift_r   <= i_ctx.setup.dc_shift;
      asym_r       <= i_ctx.setup.asym;
      fe_gain_r    <= i_ctx.setup.fe_gain;
      agc_enable_r <= i_ctx.setup.agc_enable;
      agc_shift_r  <= i_ctx.setup.agc_shift;
      agc_target_r <= i_ctx.setup.agc_target;
      agc_cycles_r <= i_ctx.setup.agc_cycles;
    end
  end

  // -------------------------------------------------------------------------
  // Input and gate qualification
  // -------------------------------------------------------------------------
  logic             armed_r;
  logic             gate_in;
  logic             in_gate_r;
  logic             s0_valid_r;
  logic             s0_gate_r;
  logic             s0_start_r;
  logic             s0_index_r;
  adc_t [LANES-1:0] s0_x_r;

  // A gate that is high when reset ends counts only after it has been low.
  assign gate_in = i_read_gate && armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r    <= 1'b0;
      in_gate_r  <= 1'b0;
      s0_valid_r <= 1'b0;
      s0_gate_r  <= 1'b0;
      s0_start_r <= 1'b0;
      s0_index_r <= 1'b0;
    end else begin
      if (!i_read_gate) armed_r <= 1'b1;
      in_gate_r  <= gate_in;
      s0_valid_r <= i_sample_valid;
      s0_gate_r  <= gate_in;
      s0_start_r <= gate_in && !in_gate_r;
      s0_index_r <= i_index;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_x_r <= i_sample;
  end

  // -------------------------------------------------------------------------
  // DC offset removal
  // -------------------------------------------------------------------------
  logic signed [     DC_W-1:0] dc_r;
  logic signed [        X_W:0] dc_quarter;
  logic                        s1_valid_r;
  logic                        s1_gate_r;
  logic                        s1_start_r;
  logic                        s1_index_r;
  logic signed [      X_W-1:0] s1_x_r         [LANES];
  logic signed [      X_W-1:0] s1_x_nxt       [LANES];
  logic signed [ DC_SUM_W-1:0] dc_sum;
  logic signed [ DC_SUM_W-1:0] dc_sum_r;
  logic                        dc_sum_valid_r;
  logic signed [DC_WIDE_W-1:0] dc_step;
  logic        [     DC_W-1:0] dc_next;

  assign dc_quarter = (X_W + 1)'(dc_r >>> (DC_FRAC - 2));

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [X_W+1:0] diff;
      diff = ((X_W + 2)'(s0_x_r[k]) <<< 2) - (X_W + 2)'(dc_quarter);
      if (diff > (X_W + 2)'(X_MAX)) s1_x_nxt[k] = X_W'(X_MAX);
      else if (diff < (X_W + 2)'(X_MIN)) s1_x_nxt[k] = X_W'(X_MIN);
      else s1_x_nxt[k] = X_W'(diff);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_gate_r  <= 1'b0;
      s1_start_r <= 1'b0;
      s1_index_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
      s1_gate_r  <= s0_gate_r;
      s1_start_r <= s0_start_r;
      s1_index_r <= s0_index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_x_r <= s1_x_nxt;
  end

  // The loop adds 2^-dc_shift of every corrected sample to the estimate.
  always_comb begin
    dc_sum = '0;
    for (int k = 0; k < LANES; k++) dc_sum = dc_sum + DC_SUM_W'(s1_x_r[k]);
  end

  assign dc_step = (DC_WIDE_W'(dc_sum_r) <<< (DC_FRAC - 2)) >>> dc_shift_r;

  wgx_add_fast #(
      .WIDTH(DC_W)
  ) u_dc_add (
      .i_a    (DC_W'(dc_step)),
      .i_b    (dc_r),
      .i_carry(1'b0),
      .o_sum  (dc_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_sum_r       <= '0;
      dc_sum_valid_r <= 1'b0;
      dc_r           <= '0;
    end else begin
      dc_sum_r       <= dc_sum;
      dc_sum_valid_r <= s1_valid_r;
      if (!dc_enable_r) dc_r <= '0;
      else if (dc_sum_valid_r) dc_r <= dc_next;
    end
  end

  // -------------------------------------------------------------------------
  // Asymmetry, x + a * x^2 with a = asym / 512 at full scale
  // -------------------------------------------------------------------------
  logic                        s2_valid_r;
  logic                        s2_gate_r;
  logic                        s2_start_r;
  logic                        s2_index_r;
  logic signed [      X_W-1:0] s2_x_r     [LANES];
  logic signed [     SQ_W-1:0] s2_sq_r    [LANES];
  logic                        sa_valid_r;
  logic                        sa_gate_r;
  logic                        sa_start_r;
  logic                        sa_index_r;
  logic signed [      X_W-1:0] sa_x_r     [LANES];
  logic signed [ASYM_PROD_W:0] sa_prod_r  [LANES];
  logic                        s3_valid_r;
  logic                        s3_gate_r;
  logic                        s3_start_r;
  logic                        s3_index_r;
  logic signed [   Y_W_FE-1:0] s3_y_nxt   [LANES];
  logic signed [   Y_W_FE-1:0] s3_y_r     [LANES];
  logic signed [ASYM_PROD_W:0] sa_prod_nxt[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_gate_r  <= 1'b0;
      s2_start_r <= 1'b0;
      s2_index_r <= 1'b0;
      sa_valid_r <= 1'b0;
      sa_gate_r  <= 1'b0;
      sa_start_r <= 1'b0;
      sa_index_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_gate_r  <= 1'b0;
      s3_start_r <= 1'b0;
      s3_index_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_gate_r  <= s1_gate_r;
      s2_start_r <= s1_start_r;
      s2_index_r <= s1_index_r;
      sa_valid_r <= s2_valid_r;
      sa_gate_r  <= s2_gate_r;
      sa_start_r <= s2_start_r;
      sa_index_r <= s2_index_r;
      s3_valid_r <= sa_valid_r;
      s3_gate_r  <= sa_gate_r;
      s3_start_r <= sa_start_r;
      s3_index_r <= sa_index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      s2_x_r[k]  <= s1_x_r[k];
      s2_sq_r[k] <= SQ_W'(s1_x_r[k]) * SQ_W'(s1_x_r[k]);
    end
  end

  // The product takes a stage of its own, because multiply, add and
  // saturation together miss the clock.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      sa_x_r[k]    <= s2_x_r[k];
      sa_prod_r[k] <= sa_prod_nxt[k];
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_asym
    logic [WORD_W-1:0] sum;
    logic [WORD_W-1:0] carry;

    wgx_booth_mul #(
        .A_W(SQ_W),
        .B_W(ASYM_W),
        .P_W(WORD_W)
    ) u_mul (
        .i_a     (s2_sq_r[k]),
        .i_b     (asym_r),
        .i_addend('0),
        .o_sum   (sum),
        .o_carry (carry)
    );

    wgx_add_fast #(
        .WIDTH(WORD_W)
    ) u_add (
        .i_a    (sum),
        .i_b    (carry),
        .i_carry(1'b0),
        .o_sum  (sa_prod_nxt[k])
    );
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [  ASYM_PROD_W:0] bent;
      logic signed [   Y_W_FE+1:0] sum;
      bent = sa_prod_r[k] + ((ASYM_PROD_W + 1)'(sa_x_r[k]) <<< ASYM_DROP)
             + (ASYM_PROD_W + 1)'(1 << (ASYM_DROP - 1));
      sum = (Y_W_FE + 2)'(bent >>> ASYM_DROP);
      if (sum > (Y_W_FE + 2)'(Y_MAX)) s3_y_nxt[k] = Y_W_FE'(Y_MAX);
      else if (sum < (Y_W_FE + 2)'(Y_MIN)) s3_y_nxt[k] = Y_W_FE'(Y_MIN);
      else s3_y_nxt[k] = Y_W_FE'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_y_r <= s3_y_nxt;
  end

  // -------------------------------------------------------------------------
  // Gain and output
  // -------------------------------------------------------------------------
  logic [GACC_W-1:0] gain_r;
  logic [GACC_W-1:0] gain_nxt;
  logic [GAIN_W-1:0] gain_use_r[LANES];
  fe_t               out_nxt   [LANES];

  // The gain for the next block is picked a cycle early, the gate's initial
  // gain for a start block, so the multiply reads a register. Each lane has
  // its own copy, because one register drove the Booth rows of all eight
  // multiplies and its fan-out alone missed the clock.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (!i_rst_n) gain_use_r[k] <= 12'd256;
      else if (sa_start_r) gain_use_r[k] <= i_ctx.setup.fe_gain;
      else gain_use_r[k] <= gain_nxt[GACC_W-1:GAIN_FRAC];
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_gain
    logic [GPROD_W-1:0] sum;
    logic [GPROD_W-1:0] carry;

    wgx_booth_mul #(
        .A_W(GAIN_W + 1),
        .B_W(Y_W_FE),
        .P_W(GPROD_W)
    ) u_mul (
        .i_a     ({1'b0, gain_use_r[k]}),
        .i_b     (s3_y_r[k]),
        .i_addend(GPROD_W'(1 << (GAIN_DROP - 1))),
        .o_sum   (sum),
        .o_carry (carry)
    );

    wgx_add_clip #(
        .WIDTH(GPROD_W),
        .SHIFT(GAIN_DROP),
        .OUT_W(FE_W)
    ) u_clip (
        .i_sum  (sum),
        .i_carry(carry),
        .o_value(out_nxt[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fe.valid <= 1'b0;
      o_fe.gate  <= 1'b0;
      o_fe.start <= 1'b0;
      o_fe.index <= 1'b0;
    end else begin
      o_fe.valid <= s3_valid_r;
      o_fe.gate  <= s3_gate_r;
      o_fe.start <= s3_start_r;
      o_fe.index <= s3_index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) o_fe.lane[k] <= out_nxt[k];
  end

  // -------------------------------------------------------------------------
  // Gain loop on the preamble
  // -------------------------------------------------------------------------
  logic        [         15:0] agc_count_r;
  logic                        agc_run;
  logic        [ABS_SUM_W-1:0] abs_sum;
  logic                        agc_step_r;
  logic signed [AGC_ERR_W-1:0] agc_error;
  logic signed [   GACC_W+1:0] agc_step_value_r;
  logic signed [   GACC_W+1:0] gain_sum;

  // The loop runs on the blocks of the first agc_cycles cycles of the gate.
  assign agc_run = o_fe.valid && o_fe.gate && agc_enable_r
                   && (o_fe.start || agc_count_r < agc_cycles_r);

  always_comb begin
    abs_sum = '0;
    for (int k = 0; k < LANES; k++) begin
      if (o_fe.lane[k] < 0) abs_sum = abs_sum - ABS_SUM_W'(o_fe.lane[k]);
      else abs_sum = abs_sum + ABS_SUM_W'(o_fe.lane[k]);
    end
  end

  // The error is shifted in the cycle that it is formed, which leaves the
  // gain register a single add and clip.
  assign agc_error = AGC_ERR_W'({agc_target_r, 3'b000}) - AGC_ERR_W'(abs_sum);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agc_count_r      <= '0;
      agc_step_value_r <= '0;
      agc_step_r       <= 1'b0;
    end else begin
      agc_step_value_r <= (GACC_W + 2)'((AGC_WIDE_W'(agc_error) <<< GAIN_FRAC) >>> agc_shift_r);
      agc_step_r       <= agc_run && agc_cycles_r != '0;
      if (o_fe.valid && o_fe.start) agc_count_r <= 16'd1;
      else if (o_fe.valid && o_fe.gate && agc_count_r != '1) agc_count_r <= agc_count_r + 1'b1;
    end
  end

  assign gain_sum = $signed({2'b00, gain_r}) + agc_step_value_r;

  // The start block loads the gate's initial gain. Steps from the two blocks
  // before it belong to no gate and are not taken.
  always_comb begin
    gain_nxt = gain_r;
    if (s3_valid_r && s3_start_r) gain_nxt = {fe_gain_r, 12'd0};
    else if (agc_step_r) begin
      if (gain_sum < 0) gain_nxt = '0;
      else if (gain_sum > (GACC_W + 2)'({GACC_W{1'b1}})) gain_nxt = '1;
      else gain_nxt = GACC_W'(gain_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gain_r <= {12'd256, 12'd0};
    else gain_r <= gain_nxt;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fe.start |-> o_fe.gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_start_r |-> armed_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fe.gate && !o_fe.start |-> $past(
      o_fe.gate
  ));

endmodule
