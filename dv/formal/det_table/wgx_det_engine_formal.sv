// ---------------------------------------------------------------------------
// wgx_det_engine_formal.sv  One NP engine with free window starts
// ---------------------------------------------------------------------------

module wgx_det_engine_formal
  import wgx_pkg::*;
#(
    parameter int ROWS  = (DET_WARMUP + DET_BLOCK + DET_TAIL) / LANES,
    parameter int ROW_W = $clog2(ROWS)
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_wr_en,
    input logic    [ROW_W-1:0]       i_wr_row,
    input logic    [LANES-1:0][ 6:0] i_wr_samples,
    input logic    [LANES-1:0]       i_wr_mask,
    input logic                      i_start,
    input logic                      i_start_first,
    input logic                      i_start_lap,
    input logic    [      1:0][ 6:0] i_history,
    input np_tap_t [      1:0]       i_taps,
    input logic    [      7:0][ 6:0] i_levels,
    input logic    [      4:0][ 7:0] i_pred,
    input logic    [     31:0][19:0] i_squares
);

  // -------------------------------------------------------------------------
  // Reset and start contract
  // -------------------------------------------------------------------------
  logic                 started_r = 1'b0;
  logic                 busy;
  logic                 decided;
  logic                 decided_lap;
  logic [DET_BLOCK-1:0] decisions;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // The scheduler starts a window only on an idle engine, which the detector
  // proof checks on the whole detector.
  assume property (@(posedge i_clk) !i_rst_n || !i_start || !busy);

  wgx_det_engine #(
      .BLOCK (DET_BLOCK),
      .WARMUP(DET_WARMUP),
      .TAIL  (DET_TAIL),
      .YQ_W  (7),
      .Z_W   (9),
      .Q_W   (8),
      .SQ_W  (20),
      .BM_W  (21),
      .PM_W  (23)
  ) u_engine (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_en      (i_wr_en),
      .i_wr_row     (i_wr_row),
      .i_wr_samples (i_wr_samples),
      .i_wr_mask    (i_wr_mask),
      .i_start      (i_start),
      .i_start_first(i_start_first),
      .i_start_lap  (i_start_lap),
      .i_history    (i_history),
      .i_taps       (i_taps),
      .i_levels     (i_levels),
      .i_pred       (i_pred),
      .i_squares    (i_squares),
      .o_busy       (busy),
      .o_decided    (decided),
      .o_decided_lap(decided_lap),
      .o_decisions  (decisions)
  );

  logic unused;
  assign unused = ^{decided, decided_lap, decisions};

endmodule
