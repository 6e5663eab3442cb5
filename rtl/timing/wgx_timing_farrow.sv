// ---------------------------------------------------------------------------
// wgx_timing_farrow.sv  Farrow sub-filters for eight base samples
// ---------------------------------------------------------------------------

module wgx_timing_farrow
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int V_W     = 16,
    parameter int CUBIC_W = 14
) (
    input  logic                                             i_clk,
    input  logic [LANES+FARROW_TAPS-2:0][ FE_W-1:0]          i_x,
    output logic [     FARROW_ORDER-1:0][LANES-1:0][V_W-1:0] o_v
);

  // i_x[i] is the sample at base position i - FARROW_LEAD, so base b reads
  // i_x[b] to i_x[b + FARROW_TAPS - 1]. o_v is four cycles after i_x. The
  // cubic sub-filter saturates at CUBIC_W bits, which its taps never reach
  // from a 10-bit sample, so the first Horner step multiplies a narrow word.
  //
  // Each tap h is split as h_high * 2^SPLIT + h_low, h_low in
  // [-2^(SPLIT-1), 2^(SPLIT-1)), and the two products are registered apart.
  // A whole tap product ended in a ripple adder of about 20 bits and missed
  // 480 MHz in the synthesis of the chip. The low and high products are
  // summed in separate groups, so the group stage keeps its depth.

  localparam int ORDER_W = $clog2(FARROW_ORDER);
  localparam int SPLIT = 6;
  localparam int LOW_W = FE_W + SPLIT;
  localparam int HIGH_W = FE_W + COEF_W - SPLIT;
  localparam int GROUP_TAPS = 4;
  localparam int GROUPS = (FARROW_TAPS + GROUP_TAPS - 1) / GROUP_TAPS;
  localparam int LOW_GROUP_W = LOW_W + $clog2(GROUP_TAPS) + 1;
  localparam int HIGH_GROUP_W = HIGH_W + $clog2(GROUP_TAPS) + 1;

  // Sum of tap magnitudes of one order, and the largest over the orders
  function automatic int order_gain(input logic [ORDER_W-1:0] order);
    int gain = 0;
    for (int m = 0; m < FARROW_TAPS; m++) begin
      gain += FARROW_COEF[order][m] < 0 ? -int'(FARROW_COEF[order][m]) : int'(FARROW_COEF[order][m]);
    end
    return gain;
  endfunction

  function automatic int largest_gain();
    int largest = 0;
    for (int j = 0; j < FARROW_ORDER; j++) begin
      if (order_gain(ORDER_W'(j)) > largest) largest = order_gain(ORDER_W'(j));
    end
    return largest;
  endfunction

  // Tap split
  function automatic int coef_high(input int coef);
    return (coef + (1 << (SPLIT - 1))) >>> SPLIT;
  endfunction

  function automatic int coef_low(input int coef);
    return coef - coef_high(coef) * (1 << SPLIT);
  endfunction

  // The total holds the largest sum that a FE_W-bit sample can reach, so
  // only the saturation that this range needs is built.
  localparam int SUM_W = FE_W + $clog2(largest_gain() + 1) + 1;
  localparam int V_FRAC = 2;
  localparam int DROP = COEF_FRAC - V_FRAC;
  localparam int ROUNDED_W = SUM_W - DROP;
  localparam int V_MAX = (1 << (V_W - 1)) - 1;
  localparam int V_MIN = -(1 << (V_W - 1));
  localparam int CUBIC_MAX = (1 << (CUBIC_W - 1)) - 1;
  localparam int CUBIC_MIN = -(1 << (CUBIC_W - 1));
  localparam int CUBIC_BOUND = ((order_gain(ORDER_W'(FARROW_ORDER - 1)) << (FE_W - 1)) >> DROP) + 1;
  localparam bit CUBIC_CLIPS = CUBIC_BOUND > CUBIC_MAX;
  localparam int ROWS = 2 * GROUPS;

  logic        [LANES+FARROW_TAPS-2:0][FE_W-1:0] x_r;
  logic signed [            LOW_W-1:0]           low_r         [FARROW_ORDER][LANES] [FARROW_TAPS];
  logic signed [           HIGH_W-1:0]           high_r        [FARROW_ORDER][LANES] [FARROW_TAPS];
  logic signed [      LOW_GROUP_W-1:0]           low_group_nxt [FARROW_ORDER][LANES] [     GROUPS];
  logic signed [     HIGH_GROUP_W-1:0]           high_group_nxt[FARROW_ORDER][LANES] [     GROUPS];
  logic signed [      LOW_GROUP_W-1:0]           low_group_r   [FARROW_ORDER][LANES] [     GROUPS];
  logic signed [     HIGH_GROUP_W-1:0]           high_group_r  [FARROW_ORDER][LANES] [     GROUPS];
  logic signed [            SUM_W-1:0]           sum           [FARROW_ORDER][LANES];
  logic signed [        ROUNDED_W-1:0]           rounded       [FARROW_ORDER][LANES];
  logic        [              V_W-1:0]           v_nxt         [FARROW_ORDER][LANES];

  // -------------------------------------------------------------------------
  // Partial tap products
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    x_r <= i_x;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        for (int m = 0; m < FARROW_TAPS; m++) begin
          low_r[j][b][m]  <= LOW_W'($signed(x_r[b+m])) * LOW_W'(coef_low(FARROW_COEF[j][m]));
          high_r[j][b][m] <= HIGH_W'($signed(x_r[b+m])) * HIGH_W'(coef_high(FARROW_COEF[j][m]));
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Groups of four taps, low and high words apart
  // -------------------------------------------------------------------------
  // The rounding constant rides in the first low group.
  always_comb begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        for (int q = 0; q < GROUPS; q++) begin
          low_group_nxt[j][b][q]  = q == 0 ? LOW_GROUP_W'(1 << (DROP - 1)) : '0;
          high_group_nxt[j][b][q] = '0;
          for (int m = q * GROUP_TAPS; m < (q + 1) * GROUP_TAPS && m < FARROW_TAPS; m++) begin
            low_group_nxt[j][b][q] += LOW_GROUP_W'(low_r[j][b][m]);
            high_group_nxt[j][b][q] += HIGH_GROUP_W'(high_r[j][b][m]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    low_group_r  <= low_group_nxt;
    high_group_r <= high_group_nxt;
  end

  // -------------------------------------------------------------------------
  // Total, rounded to two fraction bits
  // -------------------------------------------------------------------------
  for (genvar j = 0; j < FARROW_ORDER; j++) begin : g_order
    for (genvar b = 0; b < LANES; b++) begin : g_base
      logic [ ROWS-1:0][SUM_W-1:0] rows;
      logic [SUM_W-1:0]            tree_sum;
      logic [SUM_W-1:0]            tree_carry;

      for (genvar q = 0; q < GROUPS; q++) begin : g_group
        assign rows[q]        = SUM_W'(low_group_r[j][b][q]);
        assign rows[GROUPS+q] = SUM_W'(high_group_r[j][b][q]) <<< SPLIT;
      end

      wgx_csa_tree #(
          .ROWS (ROWS),
          .WIDTH(SUM_W)
      ) u_tree (
          .i_rows (rows),
          .o_sum  (tree_sum),
          .o_carry(tree_carry)
      );

      wgx_add_fast #(
          .WIDTH(SUM_W)
      ) u_add (
          .i_a    (tree_sum),
          .i_b    (tree_carry),
          .i_carry(1'b0),
          .o_sum  (sum[j][b])
      );
    end
  end

  always_comb begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        rounded[j][b] = ROUNDED_W'(sum[j][b] >>> DROP);
        if (CUBIC_CLIPS && j == FARROW_ORDER - 1 && int'(rounded[j][b]) > CUBIC_MAX) begin
          v_nxt[j][b] = V_W'(CUBIC_MAX);
        end else if (CUBIC_CLIPS && j == FARROW_ORDER - 1 && int'(rounded[j][b]) < CUBIC_MIN) begin
          v_nxt[j][b] = V_W'(CUBIC_MIN);
        end else if (int'(rounded[j][b]) > V_MAX) begin
          v_nxt[j][b] = V_W'(V_MAX);
        end else if (int'(rounded[j][b]) < V_MIN) begin
          v_nxt[j][b] = V_W'(V_MIN);
        end else begin
          v_nxt[j][b] = V_W'(rounded[j][b]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FARROW_ORDER; j++) begin
      for (int b = 0; b < LANES; b++) begin
        o_v[j][b] <= v_nxt[j][b];
      end
    end
  end

endmodule
