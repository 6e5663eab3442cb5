// ---------------------------------------------------------------------------
// wgx_det_acs_formal.sv  NP add-compare-select with free branch metrics
// ---------------------------------------------------------------------------

module wgx_det_acs_formal #(
    parameter int BM_W  = 21,
    parameter int PM_W  = 23,
    parameter int BM_LO = -64516,
    parameter int BM_HI = 955584
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_valid,
    input logic                  i_init,
    input logic [31:0][BM_W-1:0] i_bm_pos,
    input logic [31:0][BM_W-1:0] i_bm_neg
);

  typedef logic signed [BM_W-1:0] bm_t;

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

  logic unused;
  assign unused = ^{pick, pm};

endmodule
