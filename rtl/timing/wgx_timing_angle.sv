// ---------------------------------------------------------------------------
// wgx_timing_angle.sv  Preamble phase from I/Q sums by table
// ---------------------------------------------------------------------------

module wgx_timing_angle
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int IQ_W   = 18,
    parameter int E_W    = 17,
    parameter int HIGH_W = 12
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic        [       2:0] i_blend,
    input  logic                     i_half,
    input  logic signed [  IQ_W-1:0] i_i,
    input  logic signed [  IQ_W-1:0] i_q,
    output logic                     o_valid,
    output logic signed [   E_W-1:0] o_error,
    output logic signed [HIGH_W-1:0] o_error_high,
    output logic signed [HIGH_W-1:0] o_error_high_dup
);

  // The 2T preamble sampled at the bit centres has its 1/(4T) phasor at 45
  // degrees modulo 90. With the phasor folded into the first quadrant as
  // (x, y), the sampling error in T is atan((x - y) / (x + y)) / (pi / 2),
  // positive when the T-instants are late. Five cycles from i_valid. i_blend
  // quarters (0 to 4) of the bias of the preamble's third harmonic are
  // removed. With i_half the error is taken against a goal half a T away,
  // which wraps in 16 bits to flipping the top bit. i_blend and i_half must
  // be steady for the gate.

  localparam int S_W = IQ_W + 1;
  localparam int U_W = IQ_W + 2;
  localparam int LZ_W = $clog2(S_W + 1);
  localparam int IDX_W = $clog2(RECIP_ENTRIES);
  localparam int UT_W = 14;
  localparam int UT_DROP = U_W - UT_W;
  localparam int RATIO_W = 12;
  localparam int RATIO_FRAC = 10;
  localparam int RATIO_RECIP_W = 12;
  localparam int RECIP_FRAC = 17 - (RECIP_W - RATIO_RECIP_W);
  localparam int RATIO_DROP = S_W - 1 - UT_DROP + RECIP_FRAC - RATIO_FRAC;
  localparam int AIDX_W = $clog2(ATAN_ENTRIES);
  localparam int BLEND_W = BIAS_W + 4;

  logic        [                 4:0] valid_r;
  logic        [             S_W-1:0] sum_r;
  logic signed [             U_W-1:0] diff_r;
  logic        [           IDX_W-1:0] index;
  logic        [   RATIO_RECIP_W-1:0] recip_r;
  logic signed [            UT_W-1:0] top_rr;
  logic                               zero_rr;
  logic signed [         RATIO_W-1:0] ratio_r;
  logic                               zero_rrr;
  logic        [                 2:0] blend_r;
  logic                               zero_r4;
  logic                               negative_r;
  logic        [          ATAN_W-1:0] atan_r;
  logic signed [          BIAS_W-1:0] bias_r;
  logic signed [         BLEND_W-1:0] bias_share;
  logic signed [             E_W-2:0] blended;
  logic signed [             E_W-2:0] error_nxt;
  logic signed [             E_W-2:0] error_goal;

  logic signed [              IQ_W:0] fold_x;
  logic signed [              IQ_W:0] fold_y;
  logic        [            LZ_W-1:0] lead;
  logic        [             S_W-1:0] sum_norm;
  logic signed [             U_W-1:0] diff_norm;
  logic signed [UT_W+RATIO_RECIP_W:0] product;
  logic        [         RATIO_W-1:0] magnitude;
  logic        [          AIDX_W-1:0] atan_index;

  // -------------------------------------------------------------------------
  // Valid pipeline
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[3:0], i_valid};
  end

  assign o_valid = valid_r[4];

  // -------------------------------------------------------------------------
  // Quadrant fold
  // -------------------------------------------------------------------------
  always_comb begin
    if (!i_i[IQ_W-1] && !i_q[IQ_W-1]) begin
      fold_x = (IQ_W + 1)'(i_i);
      fold_y = (IQ_W + 1)'(i_q);
    end else if (i_i[IQ_W-1] && !i_q[IQ_W-1]) begin
      fold_x = (IQ_W + 1)'(i_q);
      fold_y = -(IQ_W + 1)'(i_i);
    end else if (i_i[IQ_W-1] && i_q[IQ_W-1]) begin
      fold_x = -(IQ_W + 1)'(i_i);
      fold_y = -(IQ_W + 1)'(i_q);
    end else begin
      fold_x = -(IQ_W + 1)'(i_q);
      fold_y = (IQ_W + 1)'(i_i);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r  <= S_W'(fold_x) + S_W'(fold_y);
    diff_r <= U_W'(fold_x) - U_W'(fold_y);
  end

  // -------------------------------------------------------------------------
  // Normalize the sum
  // -------------------------------------------------------------------------
  always_comb begin
    lead = LZ_W'(S_W);
    for (int i = 0; i < S_W; i++) begin
      if (sum_r[i]) lead = LZ_W'(S_W - 1 - i);
    end
    sum_norm  = sum_r << lead;
    diff_norm = diff_r <<< lead;
  end

  assign index = sum_norm[S_W-2-:IDX_W];

  always_ff @(posedge i_clk) begin
    recip_r <= RECIP_TABLE[index][RECIP_W-1-:RATIO_RECIP_W];
    top_rr  <= UT_W'(diff_norm >>> UT_DROP);
    zero_rr <= sum_r == '0;
  end

  // -------------------------------------------------------------------------
  // Ratio and arctangent
  // -------------------------------------------------------------------------
  assign product = (UT_W + RATIO_RECIP_W + 1)'(top_rr) * $signed({1'b0, recip_r});

  always_ff @(posedge i_clk) begin
    ratio_r  <= RATIO_W'(product >>> RATIO_DROP);
    zero_rrr <= zero_rr;
    blend_r  <= i_blend;
  end

  always_comb begin
    magnitude = ratio_r[RATIO_W-1] ? RATIO_W'(-ratio_r) : RATIO_W'(ratio_r);
    if (magnitude >= RATIO_W'(1 << RATIO_FRAC)) atan_index = AIDX_W'(ATAN_ENTRIES - 1);
    else atan_index = AIDX_W'((magnitude + RATIO_W'(2)) >> 2);
  end

  always_ff @(posedge i_clk) begin
    atan_r     <= ATAN_TABLE[atan_index];
    bias_r     <= BIAS_TABLE[atan_index];
    negative_r <= ratio_r[RATIO_W-1];
    zero_r4    <= zero_rrr;
  end

  // -------------------------------------------------------------------------
  // Harmonic bias share and sign
  // -------------------------------------------------------------------------
  assign bias_share = (BLEND_W'(bias_r) * $signed({1'b0, blend_r})) >>> 2;
  assign blended    = (E_W - 1)'($signed({1'b0, atan_r}) + (ATAN_W + 1)'(bias_share));

  always_comb begin
    if (zero_r4) error_nxt = '0;
    else if (negative_r) error_nxt = -blended;
    else error_nxt = blended;
    error_goal = error_nxt ^ {i_half, (E_W - 2)'(0)};
  end

  // Two more registers hold the top bits, one for each multiply of the
  // early load, which keeps the fan-out of o_error off their paths.
  always_ff @(posedge i_clk) begin
    o_error          <= E_W'(error_goal);
    o_error_high     <= error_goal[E_W-2-:HIGH_W];
    o_error_high_dup <= error_goal[E_W-2-:HIGH_W];
  end

endmodule
