// ---------------------------------------------------------------------------
// wgx_det_acs_formal.sv  NP add-compare-select with free branch metrics
// ---------------------------------------------------------------------------

module wgx_det_acs_formal #(
    parameter int BM_W  = 21,
    parameter int PM_W  = 23,
    parameter int BM_LO = -64516,
    parameter int BM_HI = 955584,
    parameter int FIRST = 0,
    parameter int LAST  = 21
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_valid,
    input logic                  i_init,
    input logic [31:0][BM_W-1:0] i_bm_pos,
    input logic [31:0][BM_W-1:0] i_bm_neg,
    input logic [ 2:0]           i_lowest
);

  localparam int RANGE = BM_HI - BM_LO;
  localparam int LEMMAS = 22;

  typedef logic signed [BM_W-1:0] bm_t;
  typedef logic signed [PM_W-1:0] pm_t;

  // -------------------------------------------------------------------------
  // Reset and stimulus
  // -------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Branch metric range of the Widths table of the NP mode
  for (genvar m = 0; m < 32; m++) begin : g_metric
    bm_t positive;
    bm_t negative;

    assign positive = $signed(i_bm_pos[m]);
    assign negative = $signed(i_bm_neg[m]);

    assume property (@(posedge i_clk) positive >= bm_t'(BM_LO) && positive <= bm_t'(BM_HI));
    assume property (@(posedge i_clk) negative >= bm_t'(BM_LO) && negative <= bm_t'(BM_HI));
  end

  // -------------------------------------------------------------------------
  // Add-compare-select
  // -------------------------------------------------------------------------
  logic [7:0]           pick;
  logic [7:0][PM_W-1:0] pm;

  wgx_det_acs #(
      .BM_W (BM_W),
      .PM_W (PM_W),
      .BM_LO(BM_LO),
      .BM_HI(BM_HI)
  ) u_acs (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_init  (i_init),
      .i_bm_pos(i_bm_pos),
      .i_bm_neg(i_bm_neg),
      .o_pick  (pick),
      .o_pm    (pm)
  );

  // -------------------------------------------------------------------------
  // Lowest state
  // -------------------------------------------------------------------------
  // i_lowest names a state of smallest metric. Every state reached before
  // the first failure of a lemma has one, because its metrics lie within 4R
  // of each other, so the assumption removes no trace on which a lemma or
  // an ACS assertion could first fail.
  logic       primed;
  pm_t  [7:0] above;

  assign primed = started_r && u_acs.primed_r;

  always_comb begin
    for (int s = 0; s < 8; s++) begin
      above[s] = pm[s] - pm[i_lowest];
    end
  end

  for (genvar s = 0; s < 8; s++) begin : g_lowest
    assume property (@(posedge i_clk) !primed || above[s] >= 0);
  end

  // -------------------------------------------------------------------------
  // Lemmas
  // -------------------------------------------------------------------------
  // Every metric lies within 3R of the smallest, the smaller of each
  // predecessor pair within 2R and the smallest of each half of the states
  // within R, which carries the three-step reach of the trellis into one
  // step. Each step keeps the new metric of a state within [LO - 3R, HI] of
  // either predecessor and within [LO, HI] of the one it picked, once its
  // two predecessors lie within 3R.
  logic [7:0] state_bound;
  logic [3:0] pair_bound;
  logic [1:0] half_bound;
  logic [7:0] step_bound;

  for (genvar s = 0; s < 8; s++) begin : g_state
    assign state_bound[s] = !primed || above[s] <= pm_t'(3 * RANGE);
  end

  for (genvar j = 0; j < 4; j++) begin : g_pair
    assign pair_bound[j] = !primed || above[2*j] <= pm_t'(2 * RANGE)
                                   || above[2*j+1] <= pm_t'(2 * RANGE);
  end

  for (genvar k = 0; k < 2; k++) begin : g_half
    assign half_bound[k] = !primed || above[4*k] <= pm_t'(RANGE) || above[4*k+1] <= pm_t'(RANGE)
                                   || above[4*k+2] <= pm_t'(RANGE) || above[4*k+3] <= pm_t'(RANGE);
  end

  for (genvar s = 0; s < 8; s++) begin : g_step
    localparam logic [2:0] STATE = 3'(s);
    localparam logic [2:0] PRED0 = {STATE[1:0], 1'b0};
    localparam logic [2:0] PRED1 = {STATE[1:0], 1'b1};

    logic [2:0] picked;
    pm_t        pair_gap;
    pm_t        from0;
    pm_t        from1;
    pm_t        from_picked;
    logic       near;

    assign picked = {STATE[1:0], u_acs.pick[s]};
    assign pair_gap = u_acs.pm_r[PRED1] - u_acs.pm_r[PRED0];
    assign from0 = u_acs.pm_nxt[s] - u_acs.pm_r[PRED0];
    assign from1 = u_acs.pm_nxt[s] - u_acs.pm_r[PRED1];
    assign from_picked = u_acs.pm_nxt[s] - u_acs.pm_r[picked];
    assign near = pair_gap <= pm_t'(3 * RANGE) && pair_gap >= -pm_t'(3 * RANGE);

    assign step_bound[s] = !near
        || (from0 <= pm_t'(BM_HI) && from0 >= pm_t'(BM_LO - 3 * RANGE)
        && from1 <= pm_t'(BM_HI) && from1 >= pm_t'(BM_LO - 3 * RANGE)
        && from_picked >= pm_t'(BM_LO) && from_picked <= pm_t'(BM_HI));
  end

  // -------------------------------------------------------------------------
  // Checked and given lemmas
  // -------------------------------------------------------------------------
  // A task checks lemmas FIRST to LAST and takes every other lemma as given
  // in the previous cycle only, so the tasks together form one induction
  // over time. With FIRST past the last lemma, every lemma is given in the
  // current cycle and the task checks the assertions of the ACS, which no
  // task takes as given.
  logic [LEMMAS-1:0] lemma;
  logic [LEMMAS-1:0] lemma_r;

  assign lemma = {step_bound, half_bound, pair_bound, state_bound};

  always_ff @(posedge i_clk) begin
    lemma_r <= lemma;
  end

  for (genvar l = 0; l < LEMMAS; l++) begin : g_lemma
    if (FIRST >= LEMMAS) begin : g_now
      assume property (@(posedge i_clk) lemma[l]);
    end else if (l >= FIRST && l <= LAST) begin : g_check
      assert property (@(posedge i_clk) lemma[l]);
    end else begin : g_given
      assume property (@(posedge i_clk) lemma_r[l]);
    end
  end

  logic unused;
  assign unused = ^pick;

endmodule
