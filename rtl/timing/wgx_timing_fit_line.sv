// ---------------------------------------------------------------------------
// wgx_timing_fit_line.sv  Least-squares line and correction of the fit
// ---------------------------------------------------------------------------

module wgx_timing_fit_line
  import wgx_pkg::*;
  import wgx_timing_fit_pkg::*;
#(
    parameter int INDEX_W = 16,
    parameter int POS_W   = 5,
    parameter int E_W     = 16,
    parameter int REACH_W = 27,
    parameter int SLOPE_W = 26
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic        [       11:0] i_first,
    input  logic        [REACH_W-1:0] i_reach,
    // cycle 0
    input  logic                      i_last,
    input  logic        [INDEX_W-1:0] i_index,
    // cycle 1
    input  logic                      i_complete,
    input  logic        [  POS_W-1:0] i_window,
    // cycle 3
    input  logic                      i_valid,
    input  logic                      i_usable,
    input  logic signed [    E_W-1:0] i_error,
    input  logic        [    E_W-1:0] i_window_mean,
    input  logic        [    E_W-1:0] i_ref,
    input  logic        [    E_W-1:0] i_inflight,
    input  logic signed [SLOPE_W-1:0] i_slope_neg,
    // cycle 4, registered at its end
    output logic                      o_valid,
    output logic                      o_correct,
    output logic signed [    E_W-1:0] o_move,
    output logic signed [       33:0] o_slope,
    output logic signed [       19:0] o_phase,
    output logic        [  POS_W-1:0] o_count
);

  localparam int K_W = FIT_CONST_W;
  localparam int R_W = 14;
  localparam int PHI_W = 20;
  localparam int S0_W = 25;
  localparam int S1_W = 30;
  localparam int J_W = POS_W + 1;
  localparam int VK_W = K_W + 12;
  localparam int V_W = 42;
  localparam int B_W = 48;
  localparam int CF_W = SLOPE_W + REACH_W - 1;
  localparam int V_ROUND = 1 << 23;

  // -------------------------------------------------------------------------
  // Cycle 1: distance of the predicted T-sample from the window centre
  // -------------------------------------------------------------------------
  // r = x_r + 48 / nco_step - (fit_start + 16 w + 7.5), in 1/16 T-samples
  logic        [INDEX_W-1:0] index_r;
  logic signed [    R_W-1:0] distance_r;
  logic                      complete_r;
  logic        [  POS_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (i_last) index_r <= i_index;
  end

  always_ff @(posedge i_clk) begin
    logic signed [INDEX_W+6:0] distance;
    distance = $signed({3'b000, index_r, 4'h0}) + (INDEX_W + 7)'(i_reach >>> 16) - $signed(
        {3'b000, 4'h0, i_first, 4'h0}) - $signed({7'd0, i_window, 8'h00}) - (INDEX_W + 7)'(120);
    if (distance < 0) distance_r <= '0;
    else if (distance > (INDEX_W + 7)'((1 << (R_W - 1)) - 1))
      distance_r <= R_W'((1 << (R_W - 1)) - 1);
    else distance_r <= R_W'(distance);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) complete_r <= 1'b0;
    else complete_r <= i_complete;
  end

  // -------------------------------------------------------------------------
  // Cycle 2: constants for n = count + 1 windows at that distance
  // -------------------------------------------------------------------------
  fit_const_t             row;
  logic signed [VK_W-1:0] value_a;
  logic signed [VK_W-1:0] value_b;
  logic signed [VK_W-1:0] value_w;
  logic signed [ K_W-1:0] a_r;
  logic signed [ K_W-1:0] b_r;
  logic signed [ K_W-1:0] w_r;
  logic signed [ K_W-1:0] c_r;
  logic signed [ K_W-1:0] e_r;
  logic signed [ K_W-1:0] wb_r;

  assign row = FIT_CONST[count_r];

  // A = A0 + r C, with r in 1/16 T-samples and C per T-sample
  wgx_timing_fit_mac #(
      .A_W(K_W),
      .B_W(R_W),
      .P_W(VK_W)
  ) u_const_a (
      .i_a     (row.c),
      .i_b     (distance_r),
      .i_addend(VK_W'(row.a0) <<< 10),
      .o_total (value_a)
  );

  wgx_timing_fit_mac #(
      .A_W(K_W),
      .B_W(R_W),
      .P_W(VK_W)
  ) u_const_b (
      .i_a     (row.e),
      .i_b     (distance_r),
      .i_addend(VK_W'(row.b0) <<< 10),
      .o_total (value_b)
  );

  wgx_timing_fit_mac #(
      .A_W(K_W),
      .B_W(R_W),
      .P_W(VK_W)
  ) u_const_w (
      .i_a     (row.wb),
      .i_b     (distance_r),
      .i_addend(VK_W'(row.w0) <<< 10),
      .o_total (value_w)
  );

  always_ff @(posedge i_clk) begin
    a_r  <= K_W'(value_a >>> 10);
    b_r  <= K_W'(value_b >>> 10);
    w_r  <= K_W'(value_w >>> 10);
    c_r  <= row.c;
    e_r  <= row.e;
    wb_r <= row.wb;
  end

  // -------------------------------------------------------------------------
  // Cycle 3: phase step, parts of the line from the earlier windows
  // -------------------------------------------------------------------------
  logic signed [PHI_W-1:0]          phi_r;
  logic signed [ S0_W-1:0]          s0_r;
  logic signed [ S1_W-1:0]          s1_r;
  logic signed [  E_W-1:0]          step_nxt;
  logic signed [  E_W-1:0]          step_r;
  logic                             valid_r;
  logic                             usable_r;
  logic        [  J_W-1:0]          j_r;
  logic signed [ S1_W-1:0]          j_phi;
  logic signed [ S1_W-1:0]          j_phi_r;
  logic        [      3:0][V_W-1:0] value_rows;
  logic        [      3:0][B_W-1:0] slope_rows;
  logic        [  V_W-1:0]          value_sum;
  logic        [  V_W-1:0]          value_carry;
  logic        [  B_W-1:0]          slope_sum;
  logic        [  B_W-1:0]          slope_carry;
  logic        [  V_W-1:0]          value_sum_r;
  logic        [  V_W-1:0]          value_carry_r;
  logic        [  B_W-1:0]          slope_sum_r;
  logic        [  B_W-1:0]          slope_carry_r;
  logic        [      5:0][V_W-1:0] value_parts;
  logic        [      5:0][B_W-1:0] slope_parts;
  logic signed [  E_W-1:0]          force_addend;
  logic signed [ CF_W-1:0]          force_total;
  logic        [  E_W-1:0]          force_r;

  // d(j) = wrap(e(j) + cbar(j) - phi(j - 1)). The window mean arrives as
  // the fraction of -cbar.
  assign step_nxt = i_error - $signed(i_window_mean) - E_W'(phi_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid_r  <= 1'b0;
      usable_r <= 1'b0;
    end else begin
      valid_r  <= i_valid;
      usable_r <= i_valid && i_usable;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= step_nxt;
    j_r    <= J_W'(count_r);
  end

  // The count moves in cycle 3, so the next window, whose constants are
  // read in its cycle 2, already sees it at two cycles' spacing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) count_r <= '0;
    else if (i_valid && i_usable && count_r != POS_W'(FIT_WINDOWS - 1)) count_r <= count_r + 1'b1;
  end

  // j phi(j - 1), for S1 = S1 + j phi(j - 1) + j d(j)
  wgx_timing_fit_mac #(
      .A_W(PHI_W),
      .B_W(J_W + 1),
      .P_W(S1_W)
  ) u_j_phi (
      .i_a     (phi_r),
      .i_b     ($signed({1'b0, count_r})),
      .i_addend('0),
      .o_total (j_phi)
  );

  always_ff @(posedge i_clk) begin
    j_phi_r <= j_phi;
  end

  // The value modulo 4 T with 40 fraction bits, the slope modulo 4 T a
  // T-sample with 46. The phase of window j enters in cycle 4.
  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(S0_W),
      .P_W(V_W)
  ) u_value_s0 (
      .i_a     (a_r),
      .i_b     (s0_r),
      .i_addend('0),
      .o_sum   (value_parts[0]),
      .o_carry (value_parts[1])
  );

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(S1_W),
      .P_W(V_W)
  ) u_value_s1 (
      .i_a     (b_r),
      .i_b     (s1_r),
      .i_addend('0),
      .o_sum   (value_parts[2]),
      .o_carry (value_parts[3])
  );

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(PHI_W),
      .P_W(V_W)
  ) u_value_phi (
      .i_a     (w_r),
      .i_b     (phi_r),
      .i_addend('0),
      .o_sum   (value_parts[4]),
      .o_carry (value_parts[5])
  );

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(S0_W),
      .P_W(B_W)
  ) u_slope_s0 (
      .i_a     (c_r),
      .i_b     (s0_r),
      .i_addend('0),
      .o_sum   (slope_parts[0]),
      .o_carry (slope_parts[1])
  );

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(S1_W),
      .P_W(B_W)
  ) u_slope_s1 (
      .i_a     (e_r),
      .i_b     (s1_r),
      .i_addend('0),
      .o_sum   (slope_parts[2]),
      .o_carry (slope_parts[3])
  );

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(PHI_W),
      .P_W(B_W)
  ) u_slope_phi (
      .i_a     (wb_r),
      .i_b     (phi_r),
      .i_addend('0),
      .o_sum   (slope_parts[4]),
      .o_carry (slope_parts[5])
  );

  wgx_csa_tree #(
      .ROWS (6),
      .WIDTH(V_W)
  ) u_value_tree (
      .i_rows (value_parts),
      .o_sum  (value_sum),
      .o_carry(value_carry)
  );

  wgx_csa_tree #(
      .ROWS (6),
      .WIDTH(B_W)
  ) u_slope_tree (
      .i_rows (slope_parts),
      .o_sum  (slope_sum),
      .o_carry(slope_carry)
  );

  always_ff @(posedge i_clk) begin
    value_sum_r   <= value_sum;
    value_carry_r <= value_carry;
    slope_sum_r   <= slope_sum;
    slope_carry_r <= slope_carry;
  end

  // Negated correction in force at the predicted T-sample, modulo 1 T:
  // -c_f = -c(x_r) - b_f 48 / nco_step - corrections in flight
  assign force_addend = $signed(i_ref) - $signed(i_inflight);

  wgx_timing_fit_mac #(
      .A_W(REACH_W),
      .B_W(SLOPE_W),
      .P_W(CF_W)
  ) u_force (
      .i_a     ($signed(i_reach)),
      .i_b     (i_slope_neg),
      .i_addend(CF_W'(force_addend) <<< (CF_W - E_W)),
      .o_total (force_total)
  );

  always_ff @(posedge i_clk) begin
    force_r <= force_total[CF_W-1-:E_W];
  end

  // -------------------------------------------------------------------------
  // Cycle 4: correction, slope and sums with the window's own phase
  // -------------------------------------------------------------------------
  logic        [     1:0][V_W-1:0] value_step;
  logic        [     1:0][B_W-1:0] slope_step;
  logic        [ V_W-1:0]          value_total_sum;
  logic        [ V_W-1:0]          value_total_carry;
  logic        [ B_W-1:0]          slope_total_sum;
  logic        [ B_W-1:0]          slope_total_carry;
  logic        [ V_W-1:0]          value_total;
  logic        [ B_W-1:0]          slope_total;
  logic signed [S1_W-1:0]          s1_next;

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(E_W),
      .P_W(V_W)
  ) u_value_step (
      .i_a     (w_r),
      .i_b     (step_r),
      .i_addend((V_W'(force_r) << (V_W - 2 - E_W)) + V_W'(V_ROUND)),
      .o_sum   (value_step[0]),
      .o_carry (value_step[1])
  );

  wgx_booth_mul #(
      .A_W(K_W),
      .B_W(E_W),
      .P_W(B_W)
  ) u_slope_step (
      .i_a     (wb_r),
      .i_b     (step_r),
      .i_addend('0),
      .o_sum   (slope_step[0]),
      .o_carry (slope_step[1])
  );

  wgx_csa_tree #(
      .ROWS (4),
      .WIDTH(V_W)
  ) u_value_total (
      .i_rows ({value_step, value_sum_r, value_carry_r}),
      .o_sum  (value_total_sum),
      .o_carry(value_total_carry)
  );

  wgx_csa_tree #(
      .ROWS (4),
      .WIDTH(B_W)
  ) u_slope_total (
      .i_rows ({slope_step, slope_sum_r, slope_carry_r}),
      .o_sum  (slope_total_sum),
      .o_carry(slope_total_carry)
  );

  wgx_add_fast #(
      .WIDTH(V_W)
  ) u_value_add (
      .i_a    (value_total_sum),
      .i_b    (value_total_carry),
      .i_carry(1'b0),
      .o_sum  (value_total)
  );

  wgx_add_fast #(
      .WIDTH(B_W)
  ) u_slope_add (
      .i_a    (slope_total_sum),
      .i_b    (slope_total_carry),
      .i_carry(1'b0),
      .o_sum  (slope_total)
  );

  // S1 + j phi(j - 1) + j d(j)
  wgx_timing_fit_mac #(
      .A_W(E_W),
      .B_W(J_W + 1),
      .P_W(S1_W)
  ) u_s1 (
      .i_a     (step_r),
      .i_b     ($signed({1'b0, j_r})),
      .i_addend(s1_r + j_phi_r),
      .o_total (s1_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      phi_r <= '0;
      s0_r  <= '0;
      s1_r  <= '0;
    end else if (usable_r) begin
      phi_r <= phi_r + PHI_W'(step_r);
      s0_r  <= s0_r + S0_W'(phi_r) + S0_W'(step_r);
      s1_r  <= s1_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      o_valid   <= 1'b0;
      o_correct <= 1'b0;
    end else begin
      o_valid   <= valid_r;
      o_correct <= usable_r && j_r >= J_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    o_move  <= value_total[V_W-3-:E_W];
    o_slope <= 34'(slope_total[B_W-1:B_W-34]);
  end

  assign o_phase = phi_r;
  assign o_count = count_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !valid_r);

endmodule
