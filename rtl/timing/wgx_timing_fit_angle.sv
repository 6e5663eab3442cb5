// ---------------------------------------------------------------------------
// wgx_timing_fit_angle.sv  Window phase by one arctangent table
// ---------------------------------------------------------------------------

module wgx_timing_fit_angle
  import wgx_pkg::*;
  import wgx_timing_fit_pkg::*;
#(
    parameter int IQ_W = 18,
    parameter int E_W  = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic        [     2:0] i_blend,
    input  logic                   i_half,
    input  logic signed [IQ_W-1:0] i_i,
    input  logic signed [IQ_W-1:0] i_q,
    output logic                   o_valid,
    output logic                   o_usable,
    output logic signed [ E_W-1:0] o_error
);

  localparam int N_W = IQ_W;
  localparam int LZ_W = $clog2(N_W + 1);
  localparam int INDEX_W = FIT_IA_BITS + FIT_IB_BITS;
  localparam int WEAK_BELOW = 128;
  localparam int SHARE_W = FIT_BIAS_W + 4;

  logic        [           1:0] valid_r;
  logic        [   INDEX_W-1:0] index_r;
  logic        [           1:0] negative_r;
  logic        [           1:0] usable_r;
  logic        [ FIT_MAG_W-1:0] magnitude_r;
  logic signed [FIT_BIAS_W-1:0] bias_r;
  logic        [           2:0] blend_r;
  logic                         half_r;

  logic        [       N_W-1:0] fold_x;
  logic        [       N_W-1:0] fold_y;
  logic        [       N_W-1:0] larger;
  logic        [       N_W-1:0] smaller;
  logic        [      LZ_W-1:0] lead;
  logic        [       N_W-1:0] larger_norm;
  logic        [       N_W-1:0] smaller_norm;
  logic signed [   SHARE_W-1:0] share;
  logic signed [         E_W:0] blended;
  logic signed [         E_W:0] signed_error;

  // -------------------------------------------------------------------------
  // Quadrant fold, order and normalization
  // -------------------------------------------------------------------------
  // The phasor is turned by a multiple of 90 degrees into the first
  // quadrant. A negated sum is taken as its one's complement, which keeps an
  // adder off the path into the normalizing shift.
  always_comb begin
    logic [N_W-1:0] inv_i;
    logic [N_W-1:0] inv_q;
    inv_i = ~N_W'(i_i);
    inv_q = ~N_W'(i_q);
    if (!i_i[IQ_W-1] && !i_q[IQ_W-1]) begin
      fold_x = N_W'(i_i);
      fold_y = N_W'(i_q);
    end else if (i_i[IQ_W-1] && !i_q[IQ_W-1]) begin
      fold_x = N_W'(i_q);
      fold_y = inv_i;
    end else if (i_i[IQ_W-1] && i_q[IQ_W-1]) begin
      fold_x = inv_i;
      fold_y = inv_q;
    end else begin
      fold_x = inv_q;
      fold_y = N_W'(i_i);
    end
    larger  = fold_x < fold_y ? fold_y : fold_x;
    smaller = fold_x < fold_y ? fold_x : fold_y;
  end

  // The leading one of x | y is that of the larger one
  always_comb begin
    logic [N_W-1:0] either;
    either = fold_x | fold_y;
    lead   = LZ_W'(N_W - 1);
    for (int i = 0; i < N_W; i++) begin
      if (either[i]) lead = LZ_W'(N_W - 1 - i);
    end
    larger_norm  = larger << lead;
    smaller_norm = smaller << lead;
  end

  always_ff @(posedge i_clk) begin
    index_r <= {larger_norm[N_W-2-:FIT_IA_BITS], smaller_norm[N_W-1-:FIT_IB_BITS]};
  end

  // -------------------------------------------------------------------------
  // Table and flags
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      negative_r <= '0;
      usable_r   <= '0;
    end else begin
      valid_r    <= {valid_r[0], i_valid};
      negative_r <= {negative_r[0], fold_x < fold_y};
      usable_r   <= {usable_r[0], larger >= N_W'(WEAK_BELOW)};
    end
  end

  always_ff @(posedge i_clk) begin
    magnitude_r <= FIT_ANGLE[index_r][FIT_MAG_W+FIT_BIAS_W-1:FIT_BIAS_W];
    bias_r      <= FIT_ANGLE[index_r][FIT_BIAS_W-1:0];
    blend_r     <= i_blend;
    half_r      <= i_half;
  end

  // -------------------------------------------------------------------------
  // Harmonic bias share, sign and goal
  // -------------------------------------------------------------------------
  // i_blend quarters (0 to 4) of the bias of the preamble's third harmonic
  // are removed. The goal of half a T wraps in 16 bits to the top bit.
  assign share        = (SHARE_W'(bias_r) * $signed({1'b0, blend_r})) >>> 2;
  assign blended      = $signed({1'b0, magnitude_r}) + (E_W + 1)'(share);
  assign signed_error = negative_r[1] ? -blended : blended;

  assign o_valid      = valid_r[1];
  assign o_usable     = usable_r[1];
  assign o_error      = E_W'(signed_error) ^ {half_r, (E_W - 1)'(0)};

endmodule
