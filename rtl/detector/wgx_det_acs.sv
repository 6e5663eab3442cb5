// ---------------------------------------------------------------------------
// wgx_det_acs.sv  Add-compare-select with per-survivor bits
// ---------------------------------------------------------------------------

module wgx_det_acs #(
    parameter int BM_W  = 21,
    parameter int PM_W  = 23,
    parameter int BM_LO = -64516,
    parameter int BM_HI = 955584
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input logic                  i_init,
    input logic [31:0][BM_W-1:0] i_bm_pos,
    input logic [31:0][BM_W-1:0] i_bm_neg,

    output logic [7:0]           o_pick,
    output logic [7:0][PM_W-1:0] o_pm
);

  localparam int STATES = 8;

  typedef logic signed [PM_W-1:0] pm_t;
  typedef logic signed [BM_W-1:0] bm_t;

  // -------------------------------------------------------------------------
  // Metric select
  // -------------------------------------------------------------------------
  // Branch {s'[2], s'[1:0], c, u} of next state s' comes from predecessor
  // {s'[1:0], c}, whose survivor bits u were written by the previous step.
  // A branch whose newest bit is 0 takes the negative level of ~m.
  pm_t  [STATES-1:0]      pm_r;
  logic [STATES-1:0][1:0] older_r;
  bm_t  [STATES-1:0][1:0] branch;
  bm_t  [STATES-1:0][1:0] branch_first;

  function automatic bm_t metric_of(input logic newest, input logic [4:0] m,
                                    input logic [31:0][BM_W-1:0] pos,
                                    input logic [31:0][BM_W-1:0] neg);
    return newest ? bm_t'(pos[m]) : bm_t'(neg[~m]);
  endfunction

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      for (int c = 0; c < 2; c++) begin
        logic [2:0] pred;
        pred = {s[1:0], c[0]};
        branch[s][c] = metric_of(s[2], {s[1:0], c[0], older_r[pred]}, i_bm_pos, i_bm_neg);
        branch_first[s][c] = metric_of(s[2], {s[1:0], c[0], 2'b00}, i_bm_pos, i_bm_neg);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Compare and candidates
  // -------------------------------------------------------------------------
  // The compare takes the sign of (PM1 - PM0) + (BM1 - BM0) from a
  // carry-save sum, beside the two candidate adders. Both negations add
  // their one in the constant row.
  logic [STATES-1:0]           pick;
  logic [STATES-1:0]           pick_first;
  pm_t  [STATES-1:0][     1:0] cand;
  pm_t  [STATES-1:0]           pm_nxt;
  pm_t  [STATES-1:0]           pm_first;
  logic [STATES-1:0][     1:0] older_nxt;
  logic [STATES-1:0][     1:0] older_first;
  logic [STATES-1:0][PM_W-1:0] compare;

  for (genvar s = 0; s < STATES; s++) begin : g_state
    localparam logic [2:0] STATE = 3'(s);
    localparam logic [2:0] PRED0 = {STATE[1:0], 1'b0};
    localparam logic [2:0] PRED1 = {STATE[1:0], 1'b1};

    logic [     4:0][PM_W-1:0] rows;
    logic [PM_W-1:0]           tree_sum;
    logic [PM_W-1:0]           tree_carry;

    // The selected metrics arrive last, so they enter the tree last.
    assign rows = {~PM_W'(branch[s][0]), PM_W'(branch[s][1]), PM_W'(2), ~pm_r[PRED0], pm_r[PRED1]};

    wgx_csa_tree #(
        .ROWS (5),
        .WIDTH(PM_W)
    ) u_compare_tree (
        .i_rows (rows),
        .o_sum  (tree_sum),
        .o_carry(tree_carry)
    );

    wgx_add_fast #(
        .WIDTH(PM_W)
    ) u_compare (
        .i_a    (tree_sum),
        .i_b    (tree_carry),
        .i_carry(1'b0),
        .o_sum  (compare[s])
    );

    for (genvar c = 0; c < 2; c++) begin : g_cand
      localparam logic [2:0] PRED = {STATE[1:0], 1'(c)};

      wgx_add_fast #(
          .WIDTH(PM_W)
      ) u_cand (
          .i_a    (pm_r[PRED]),
          .i_b    (PM_W'(branch[s][c])),
          .i_carry(1'b0),
          .o_sum  (cand[s][c])
      );
    end

    assign pick[s] = compare[s][PM_W-1];
    assign pm_nxt[s] = pick[s] ? cand[s][1] : cand[s][0];
    assign older_nxt[s] = pick[s] ? {1'b1, older_r[PRED1][1]} : {1'b0, older_r[PRED0][1]};

    // The first step starts from equal metrics and zero survivor bits, so it
    // keeps the smaller metric of each pair.
    assign pick_first[s] = branch_first[s][1] < branch_first[s][0];
    assign pm_first[s] = pick_first[s] ? PM_W'(branch_first[s][1]) : PM_W'(branch_first[s][0]);
    assign older_first[s] = {pick_first[s], 1'b0};
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pm_r    <= i_init ? pm_first : pm_nxt;
      older_r <= i_init ? older_first : older_nxt;
    end
  end

  assign o_pick = i_init ? pick_first : pick;
  assign o_pm   = pm_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // The candidates of one compare and the metrics of one step stay within the
  // bounds that let the modulo difference order them.
  localparam longint SPREAD = longint'(BM_HI) - longint'(BM_LO);

  if (4 * SPREAD >= 2 ** (PM_W - 1)) begin : g_bad_width
    $error("wgx_det_acs: PM_W %0d cannot order candidates %0d apart", PM_W, 4 * SPREAD);
  end

  logic primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
    end else if (i_valid && i_init) begin
      primed_r <= 1'b1;
    end
  end

  for (genvar s = 0; s < STATES; s++) begin : g_check
    pm_t spread;
    pm_t gap;
    assign spread = pm_r[s] - pm_r[0];
    assign gap = cand[s][1] - cand[s][0];

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(primed_r && i_valid) || (spread <= pm_t'(3 * SPREAD) && spread >= -pm_t'(3 * SPREAD)));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(primed_r && i_valid && !i_init) || (gap <= pm_t'(4 * SPREAD) && gap >= -pm_t'(4 * SPREAD)));
  end

  for (genvar m = 0; m < 32; m++) begin : g_check_metric
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || ($signed(
        i_bm_pos[m]
    ) >= bm_t'(BM_LO) && $signed(
        i_bm_pos[m]
    ) <= bm_t'(BM_HI)));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || ($signed(
        i_bm_neg[m]
    ) >= bm_t'(BM_LO) && $signed(
        i_bm_neg[m]
    ) <= bm_t'(BM_HI)));
  end

endmodule
