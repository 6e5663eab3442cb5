// ---------------------------------------------------------------------------
// wgx_timing_zps_sums.sv  Zero-phase window sums on the T-samples
// ---------------------------------------------------------------------------

module wgx_timing_zps_sums
  import wgx_pkg::*;
#(
    parameter int INDEX_W = 16,
    parameter int WINDOWS = 2,
    parameter int IQ_W    = 18
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic        [       11:0] i_first,
    input  logic        [        7:0] i_length,
    input  logic        [       11:0] i_spacing,
    input  logic        [COUNT_W-1:0] i_blk_count,
    input  logic        [INDEX_W-1:0] i_blk_index,
    input  tsamp_t      [  LANES-1:0] i_sample,
    output logic                      o_ending,
    output logic        [WINDOWS-1:0] o_complete,
    output logic                      o_pick_second,
    output logic signed [   IQ_W-1:0] o_sum_i      [WINDOWS],
    output logic signed [   IQ_W-1:0] o_sum_q      [WINDOWS]
);

  localparam int OFF_W = INDEX_W + 2;
  localparam int FLAG_STAGES = 2;
  localparam int SUM_ROWS = LANES + 2;

  typedef struct packed {
    logic add_i;
    logic sub_i;
    logic add_q;
    logic sub_q;
  } role_t;

  function automatic logic [IQ_W-1:0] lane_term(input tsamp_t sample, input logic add,
                                                input logic sub);
    if (add) return IQ_W'(sample);
    if (sub) return ~IQ_W'(sample);
    return '0;
  endfunction

  logic        [      OFF_W-1:0]                         window_start_r[WINDOWS];
  logic signed [      OFF_W-1:0]                         rel_r         [WINDOWS];
  logic        [    COUNT_W-1:0]                         rel_count_r;
  role_t       [FLAG_STAGES-1:0][WINDOWS-1:0][LANES-1:0] role_r;
  logic        [FLAG_STAGES-1:0][WINDOWS-1:0]            last_r;
  logic        [    WINDOWS-1:0]                         complete_r;
  logic                                                  pick_second_r;
  logic signed [       IQ_W-1:0]                         acc_i_r       [WINDOWS];
  logic signed [       IQ_W-1:0]                         acc_q_r       [WINDOWS];

  role_t       [    WINDOWS-1:0][  LANES-1:0]            role_nxt;
  logic        [    WINDOWS-1:0]                         last_nxt;
  logic        [   SUM_ROWS-1:0][   IQ_W-1:0]            rows_i        [WINDOWS];
  logic        [   SUM_ROWS-1:0][   IQ_W-1:0]            rows_q        [WINDOWS];
  logic        [       IQ_W-1:0]                         tree_sum_i    [WINDOWS];
  logic        [       IQ_W-1:0]                         tree_carry_i  [WINDOWS];
  logic        [       IQ_W-1:0]                         tree_sum_q    [WINDOWS];
  logic        [       IQ_W-1:0]                         tree_carry_q  [WINDOWS];
  logic        [       IQ_W-1:0]                         sum_i_nxt     [WINDOWS];
  logic        [       IQ_W-1:0]                         sum_q_nxt     [WINDOWS];

  always_ff @(posedge i_clk) begin
    window_start_r[0] <= OFF_W'(i_first);
    window_start_r[1] <= OFF_W'(i_first) + OFF_W'(i_spacing);
  end

  // -------------------------------------------------------------------------
  // Window roles, ahead of the samples
  // -------------------------------------------------------------------------
  // Lane k of a block holds T-sample index + k. Its place in a window decides
  // whether it adds to or subtracts from I or Q. The roles follow the NCO
  // output through the interpolator delay, so the sums take the samples in
  // the cycle that they leave the unit.
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      rel_r[w] <= OFF_W'(i_blk_index) - window_start_r[w];
    end
  end

  // The lane count is reset with the roles, so a lane with a role always
  // lies below the count of its T-samples and the samples need no mask.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rel_count_r <= '0;
    else rel_count_r <= i_blk_count;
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
  // as one count row.
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      logic [LANE_IDX_W:0] negated_i;
      logic [LANE_IDX_W:0] negated_q;
      negated_i = '0;
      negated_q = '0;
      for (int k = 0; k < LANES; k++) begin
        role_t role;
        role = role_r[FLAG_STAGES-1][w][k];
        rows_i[w][k] = lane_term(i_sample[k], role.add_i, role.sub_i);
        rows_q[w][k] = lane_term(i_sample[k], role.add_q, role.sub_q);
        negated_i = negated_i + (LANE_IDX_W + 1)'(role.sub_i);
        negated_q = negated_q + (LANE_IDX_W + 1)'(role.sub_q);
      end
      rows_i[w][LANES]   = acc_i_r[w];
      rows_q[w][LANES]   = acc_q_r[w];
      rows_i[w][LANES+1] = IQ_W'(negated_i);
      rows_q[w][LANES+1] = IQ_W'(negated_q);
    end
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    wgx_csa_tree #(
        .ROWS (SUM_ROWS),
        .WIDTH(IQ_W)
    ) u_tree_i (
        .i_rows (rows_i[w]),
        .o_sum  (tree_sum_i[w]),
        .o_carry(tree_carry_i[w])
    );

    wgx_csa_tree #(
        .ROWS (SUM_ROWS),
        .WIDTH(IQ_W)
    ) u_tree_q (
        .i_rows (rows_q[w]),
        .o_sum  (tree_sum_q[w]),
        .o_carry(tree_carry_q[w])
    );

    wgx_add_fast #(
        .WIDTH(IQ_W)
    ) u_add_i (
        .i_a    (tree_sum_i[w]),
        .i_b    (tree_carry_i[w]),
        .i_carry(1'b0),
        .o_sum  (sum_i_nxt[w])
    );

    wgx_add_fast #(
        .WIDTH(IQ_W)
    ) u_add_q (
        .i_a    (tree_sum_q[w]),
        .i_b    (tree_carry_q[w]),
        .i_carry(1'b0),
        .o_sum  (sum_q_nxt[w])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      complete_r <= '0;
      pick_second_r <= 1'b0;
      for (int w = 0; w < WINDOWS; w++) begin
        acc_i_r[w] <= '0;
        acc_q_r[w] <= '0;
      end
    end else begin
      complete_r <= last_r[FLAG_STAGES-1];
      pick_second_r <= !last_r[FLAG_STAGES-1][0];
      for (int w = 0; w < WINDOWS; w++) begin
        acc_i_r[w] <= sum_i_nxt[w];
        acc_q_r[w] <= sum_q_nxt[w];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  // The second window's last T-sample is flagged three cycles before its
  // sum completes, which gives the early load's ratio time to form. The
  // pick of the sum for the angle stage has a register of its own, because
  // the decode of the complete flags missed the clock in front of the
  // angle stage's first adder.
  assign o_ending   = last_nxt[WINDOWS-1];
  assign o_complete = complete_r;
  assign o_pick_second = pick_second_r;
  assign o_sum_i    = acc_i_r;
  assign o_sum_q    = acc_q_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // A lane takes one role at most, which the lane terms rely on
  for (genvar w = 0; w < WINDOWS; w++) begin : g_role_check
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      role_t role;
      assign role = role_r[FLAG_STAGES-1][w][k];
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(role));
    end
  end

  if (WINDOWS != 2) begin : g_windows_check
    $error("the zero-phase start takes two windows");
  end

endmodule
