// ---------------------------------------------------------------------------
// wgx_timing_fit_sums.sv  Tone sums of the fit windows
// ---------------------------------------------------------------------------

module wgx_timing_fit_sums
  import wgx_pkg::*;
#(
    parameter int INDEX_W = 16,
    parameter int IQ_W    = 18,
    parameter int POS_W   = 5
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_enable,
    input  logic        [       11:0]            i_first,
    input  logic        [    POS_W:0]            i_windows,
    input  logic        [COUNT_W-1:0]            i_blk_count,
    input  logic        [INDEX_W-1:0]            i_blk_index,
    input  logic                                 i_blk_skip,
    input  tsamp_t      [  LANES-1:0]            i_sample,
    output logic        [        1:0][LANES-1:0] o_lane_mask,
    output logic        [        1:0]            o_lane_last,
    output logic                                 o_window_last,
    output logic                                 o_complete,
    output logic        [  POS_W-1:0]            o_window,
    output logic                                 o_final,
    output logic signed [   IQ_W-1:0]            o_sum_i,
    output logic signed [   IQ_W-1:0]            o_sum_q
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

  typedef struct packed {
    logic             last;
    logic             parity;
    logic [POS_W-1:0] window;
    logic             final_window;
  } done_t;

  function automatic logic [IQ_W-1:0] lane_term(input tsamp_t sample, input logic add,
                                                input logic sub);
    if (add) return IQ_W'(sample);
    if (sub) return ~IQ_W'(sample);
    return '0;
  endfunction

  logic        [            1:0]                       skips_r;
  logic        [            1:0]                       skip_total;
  logic signed [      OFF_W-1:0]                       rel_r;
  logic        [            1:0]                       tone_r;
  logic        [    COUNT_W-1:0]                       rel_count_r;
  logic        [      OFF_W-1:0]                       span;
  role_t       [FLAG_STAGES-1:0][      1:0][LANES-1:0] role_r;
  done_t       [FLAG_STAGES-1:0]                       done_r;
  logic                                                complete_r;
  logic                                                pick_r;
  logic        [      POS_W-1:0]                       window_r;
  logic                                                final_r;
  logic signed [       IQ_W-1:0]                       acc_i_r     [2];
  logic signed [       IQ_W-1:0]                       acc_q_r     [2];

  role_t       [            1:0][LANES-1:0]            role_nxt;
  done_t                                               done_nxt;
  logic        [   SUM_ROWS-1:0][ IQ_W-1:0]            rows_i      [2];
  logic        [   SUM_ROWS-1:0][ IQ_W-1:0]            rows_q      [2];
  logic        [       IQ_W-1:0]                       tree_sum_i  [2];
  logic        [       IQ_W-1:0]                       tree_carry_i[2];
  logic        [       IQ_W-1:0]                       tree_sum_q  [2];
  logic        [       IQ_W-1:0]                       tree_carry_q[2];
  logic        [       IQ_W-1:0]                       sum_i_nxt   [2];
  logic        [       IQ_W-1:0]                       sum_q_nxt   [2];

  assign span = OFF_W'(i_windows) << 4;

  // -------------------------------------------------------------------------
  // Window roles, ahead of the samples
  // -------------------------------------------------------------------------
  // Every skipped T-instant advances the tone index of the later T-samples
  // by one, so a window split by a skip keeps one tone phase.
  assign skip_total = (i_start ? 2'd0 : skips_r) + 2'(i_blk_skip);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) skips_r <= '0;
    else skips_r <= skip_total;
  end

  always_ff @(posedge i_clk) begin
    rel_r  <= OFF_W'(i_blk_index) - OFF_W'(i_first);
    tone_r <= 2'(i_blk_index - INDEX_W'(i_first)) + skip_total;
  end

  // The lane count is reset with the roles, so a lane with a role always
  // lies below the count of its T-samples and the samples need no mask.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rel_count_r <= '0;
    else rel_count_r <= i_enable ? i_blk_count : '0;
  end

  always_comb begin
    done_nxt = '0;
    for (int k = 0; k < LANES; k++) begin
      logic signed [OFF_W-1:0] offset;
      logic                    in_fit;
      logic        [      1:0] tone;
      offset = rel_r + OFF_W'(k);
      in_fit = k < rel_count_r && !offset[OFF_W-1] && offset < span;
      tone   = tone_r + 2'(k);
      for (int p = 0; p < 2; p++) begin
        logic mine;
        mine = in_fit && offset[4] == p[0];
        role_nxt[p][k].add_i = mine && tone == 2'd0;
        role_nxt[p][k].add_q = mine && tone == 2'd1;
        role_nxt[p][k].sub_i = mine && tone == 2'd2;
        role_nxt[p][k].sub_q = mine && tone == 2'd3;
        o_lane_mask[p][k] = mine;
      end
      if (in_fit && offset[3:0] == 4'hF) begin
        done_nxt.last         = 1'b1;
        done_nxt.parity       = offset[4];
        done_nxt.window       = offset[POS_W+3:4];
        done_nxt.final_window = offset[POS_W+3:4] == POS_W'(i_windows - 1'b1);
      end
    end
    o_lane_last[0] = done_nxt.last && !done_nxt.parity;
    o_lane_last[1] = done_nxt.last && done_nxt.parity;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      role_r <= '0;
      done_r <= '0;
    end else begin
      role_r <= {role_r[FLAG_STAGES-2:0], role_nxt};
      done_r <= {done_r[FLAG_STAGES-2:0], done_nxt};
    end
  end

  // -------------------------------------------------------------------------
  // Tone sums, one pair of accumulators per window parity
  // -------------------------------------------------------------------------
  // A subtracted sample enters inverted, and the ones it lacks are added back
  // as one count row. The accumulator of a window that completed in the
  // previous cycle starts again from zero.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [LANE_IDX_W:0] negated_i;
      logic [LANE_IDX_W:0] negated_q;
      logic                restart;
      negated_i = '0;
      negated_q = '0;
      restart   = complete_r && pick_r == p[0];
      for (int k = 0; k < LANES; k++) begin
        role_t role;
        role = role_r[FLAG_STAGES-1][p][k];
        rows_i[p][k] = lane_term(i_sample[k], role.add_i, role.sub_i);
        rows_q[p][k] = lane_term(i_sample[k], role.add_q, role.sub_q);
        negated_i = negated_i + (LANE_IDX_W + 1)'(role.sub_i);
        negated_q = negated_q + (LANE_IDX_W + 1)'(role.sub_q);
      end
      rows_i[p][LANES]   = restart ? '0 : acc_i_r[p];
      rows_q[p][LANES]   = restart ? '0 : acc_q_r[p];
      rows_i[p][LANES+1] = IQ_W'(negated_i);
      rows_q[p][LANES+1] = IQ_W'(negated_q);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_parity
    wgx_csa_tree #(
        .ROWS (SUM_ROWS),
        .WIDTH(IQ_W)
    ) u_tree_i (
        .i_rows (rows_i[p]),
        .o_sum  (tree_sum_i[p]),
        .o_carry(tree_carry_i[p])
    );

    wgx_csa_tree #(
        .ROWS (SUM_ROWS),
        .WIDTH(IQ_W)
    ) u_tree_q (
        .i_rows (rows_q[p]),
        .o_sum  (tree_sum_q[p]),
        .o_carry(tree_carry_q[p])
    );

    wgx_add_fast #(
        .WIDTH(IQ_W)
    ) u_add_i (
        .i_a    (tree_sum_i[p]),
        .i_b    (tree_carry_i[p]),
        .i_carry(1'b0),
        .o_sum  (sum_i_nxt[p])
    );

    wgx_add_fast #(
        .WIDTH(IQ_W)
    ) u_add_q (
        .i_a    (tree_sum_q[p]),
        .i_b    (tree_carry_q[p]),
        .i_carry(1'b0),
        .o_sum  (sum_q_nxt[p])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      complete_r <= 1'b0;
      pick_r     <= 1'b0;
      window_r   <= '0;
      final_r    <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        acc_i_r[p] <= '0;
        acc_q_r[p] <= '0;
      end
    end else begin
      complete_r <= done_r[FLAG_STAGES-1].last;
      pick_r     <= done_r[FLAG_STAGES-1].parity;
      window_r   <= done_r[FLAG_STAGES-1].window;
      final_r    <= done_r[FLAG_STAGES-1].final_window;
      for (int p = 0; p < 2; p++) begin
        acc_i_r[p] <= sum_i_nxt[p];
        acc_q_r[p] <= sum_q_nxt[p];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign o_window_last = done_r[FLAG_STAGES-1].last;
  assign o_complete    = complete_r;
  assign o_window      = window_r;
  assign o_final       = final_r;
  assign o_sum_i       = pick_r ? acc_i_r[1] : acc_i_r[0];
  assign o_sum_q       = pick_r ? acc_q_r[1] : acc_q_r[0];

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // A lane takes one role at most, which the lane terms rely on
  for (genvar p = 0; p < 2; p++) begin : g_role_check
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      role_t role;
      assign role = role_r[FLAG_STAGES-1][p][k];
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(role));
    end
  end

  // A window completes at most once a block, since it spans two blocks
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r |=> !complete_r);

endmodule
