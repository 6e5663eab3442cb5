// ---------------------------------------------------------------------------
// wgx_detector.sv  Block Viterbi detector with fixed latency
// ---------------------------------------------------------------------------

module wgx_detector
  import wgx_pkg::*;
#(
    parameter int ENGINES = DET_ENGINES,
    parameter int BLOCK   = DET_BLOCK,
    parameter int WARMUP  = DET_WARMUP,
    parameter int TAIL    = DET_TAIL,
    parameter int LATENCY = DET_LATENCY
) (
    input logic i_clk,
    input logic i_rst_n,

    input yblk_t           i_y,
    input gate_ctx_t       i_ctx,
    input np_tap_t   [1:0] i_np_taps,

    output bblk_t o_bits
);

  // -------------------------------------------------------------------------
  // Geometry and widths
  // -------------------------------------------------------------------------
  localparam int YQ_W = 7;
  localparam int Z_W = YQ_W + 2;
  localparam int Q_W = YQ_W + 1;
  localparam int LVL_W = Q_W + 3;
  localparam int SQ_W = 2 * LVL_W - 2;
  localparam int BM_W = SQ_W + 1;
  localparam int PM_W = BM_W + 2;
  localparam int ROWS = (WARMUP + BLOCK + TAIL) / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int ENGINE_W = $clog2(ENGINES);
  localparam int WINDOW_W = ENGINE_W + 1;
  localparam int SUB_W = $clog2(BLOCK / LANES);
  localparam int ENTRY_W = $bits(blk_hdr_t) + WINDOW_W + SUB_W;

  // The entry is written one cycle after the input and read two cycles
  // before the output register.
  localparam int DELAY = LATENCY - 3;
  localparam int DELAY_W = $clog2(DELAY + 1);
  localparam int DELAY_DEPTH = 2 ** DELAY_W;

  // -------------------------------------------------------------------------
  // Scheduler
  // -------------------------------------------------------------------------
  logic     [ ENGINES-1:0]            wr_en;
  logic     [ ENGINES-1:0][ROW_W-1:0] wr_row;
  logic     [   LANES-1:0][ YQ_W-1:0] wr_samples;
  logic     [   LANES-1:0]            wr_mask;
  logic     [ ENGINES-1:0]            start;
  logic                               start_first;
  logic                               start_lap;
  logic                               start_tag;
  logic     [         1:0][ YQ_W-1:0] start_history;
  blk_hdr_t                           entry_hdr;
  logic     [WINDOW_W-1:0]            entry_window;
  logic     [   SUB_W-1:0]            entry_sub;

  wgx_det_sched #(
      .ENGINES(ENGINES),
      .BLOCK  (BLOCK),
      .WARMUP (WARMUP),
      .TAIL   (TAIL),
      .YQ_W   (YQ_W)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_y            (i_y),
      .o_wr_en        (wr_en),
      .o_wr_row       (wr_row),
      .o_wr_samples   (wr_samples),
      .o_wr_mask      (wr_mask),
      .o_start        (start),
      .o_start_first  (start_first),
      .o_start_lap    (start_lap),
      .o_start_tag    (start_tag),
      .o_start_history(start_history),
      .o_entry_hdr    (entry_hdr),
      .o_entry_window (entry_window),
      .o_entry_sub    (entry_sub)
  );

  // -------------------------------------------------------------------------
  // Level unit
  // -------------------------------------------------------------------------
  np_tap_t [1:0][ 1:0]           taps;
  logic    [1:0][ 7:0][YQ_W-1:0] levels;
  logic    [1:0][ 4:0][ Q_W-1:0] pred;
  logic    [1:0][31:0][SQ_W-1:0] squares;

  wgx_det_levels #(
      .YQ_W (YQ_W),
      .Q_W  (Q_W),
      .LVL_W(LVL_W),
      .SQ_W (SQ_W)
  ) u_levels (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (i_y.hdr.valid && i_y.hdr.first),
      .i_tag    (i_y.hdr.tag),
      .i_target (i_ctx.target),
      .i_mode   (i_ctx.det_mode),
      .i_taps   (i_np_taps),
      .o_taps   (taps),
      .o_levels (levels),
      .o_pred   (pred),
      .o_squares(squares)
  );

  // -------------------------------------------------------------------------
  // Engines
  // -------------------------------------------------------------------------
  logic [ENGINES-1:0]            busy;
  logic [ENGINES-1:0]            decided;
  logic [ENGINES-1:0]            decided_lap;
  logic [ENGINES-1:0][BLOCK-1:0] decisions;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    wgx_det_engine #(
        .BLOCK (BLOCK),
        .WARMUP(WARMUP),
        .TAIL  (TAIL),
        .YQ_W  (YQ_W),
        .Z_W   (Z_W),
        .Q_W   (Q_W),
        .SQ_W  (SQ_W),
        .BM_W  (BM_W),
        .PM_W  (PM_W)
    ) u_engine (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr_en      (wr_en[e]),
        .i_wr_row     (wr_row[e]),
        .i_wr_samples (wr_samples),
        .i_wr_mask    (wr_mask),
        .i_start      (start[e]),
        .i_start_first(start_first),
        .i_start_lap  (start_lap),
        .i_history    (start_history),
        .i_taps       (taps[start_tag]),
        .i_levels     (levels[start_tag]),
        .i_pred       (pred[start_tag]),
        .i_squares    (squares[start_tag]),
        .o_busy       (busy[e]),
        .o_decided    (decided[e]),
        .o_decided_lap(decided_lap[e]),
        .o_decisions  (decisions[e])
    );
  end

  // -------------------------------------------------------------------------
  // Block delay line
  // -------------------------------------------------------------------------
  logic     [ DELAY_W-1:0] write_ptr_r;
  logic     [ DELAY_W-1:0] read_ptr;
  logic     [ DELAY_W-1:0] fill_r;
  logic                    filled;
  logic                    read_filled_r;
  logic     [ ENTRY_W-1:0] entry_out;
  blk_hdr_t                out_hdr;
  logic     [WINDOW_W-1:0] out_window;
  logic     [   SUB_W-1:0] out_sub;

  assign read_ptr = write_ptr_r - DELAY_W'(DELAY);
  assign filled   = (fill_r == DELAY_W'(DELAY));

  // Entries written before a reset stay in the line, so the output is held
  // off until the line has refilled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r   <= '0;
      fill_r        <= '0;
      read_filled_r <= 1'b0;
    end else begin
      write_ptr_r   <= write_ptr_r + 1'b1;
      read_filled_r <= filled;
      if (!filled) begin
        fill_r <= fill_r + 1'b1;
      end
    end
  end

  wgx_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (1'b1),
      .i_waddr(write_ptr_r),
      .i_wdata({entry_hdr, entry_window, entry_sub}),
      .i_wmask('1),
      .i_ren  (1'b1),
      .i_raddr(read_ptr),
      .o_rdata(entry_out)
  );

  assign {out_hdr, out_window, out_sub} = entry_out;

  // -------------------------------------------------------------------------
  // Output
  // -------------------------------------------------------------------------
  logic                 out_live;
  logic                 out_fresh;
  logic  [ENGINE_W-1:0] out_engine;
  logic  [   BLOCK-1:0] out_word;
  logic  [   BLOCK-1:0] held_r;
  logic  [   LANES-1:0] out_lanes;
  bblk_t                bits_r;

  always_comb begin
    out_live   = out_hdr.valid && read_filled_r;
    out_engine = out_window[ENGINE_W-1:0];
    out_fresh  = out_live && (out_sub == '0) && (out_hdr.count != '0);
    out_word   = (out_sub == '0) ? decisions[out_engine] : held_r;
    for (int l = 0; l < LANES; l++) begin
      out_lanes[l] = out_word[LANES*out_sub+l] && (COUNT_W'(l) < out_hdr.count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_fresh) begin
      held_r <= decisions[out_engine];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_r <= '0;
    end else if (out_live) begin
      bits_r.hdr  <= out_hdr;
      bits_r.bits <= out_lanes;
    end else begin
      bits_r <= '0;
    end
  end

  assign o_bits = bits_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (DELAY_DEPTH < DELAY + 1 || LATENCY < 8) begin : g_bad_latency
    $error("wgx_detector: LATENCY %0d does not fit the delay line", LATENCY);
  end

  // Every output block finds its window decided.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !out_fresh || (decided[out_engine] && (decided_lap[out_engine] == out_window[ENGINE_W])));

  // A window starts only on an idle engine.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start & busy) == '0);

  // Every block leaves LATENCY cycles after it entered, header unchanged.
  localparam int SINCE_W = $clog2(LATENCY + 1);

  logic     [SINCE_W-1:0] since_reset_r;
  blk_hdr_t               sent_r        [LATENCY];
  blk_hdr_t               due_hdr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != SINCE_W'(LATENCY)) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    sent_r[0] <= i_y.hdr;
    for (int k = 1; k < LATENCY; k++) begin
      sent_r[k] <= sent_r[k-1];
    end
  end

  assign due_hdr = sent_r[LATENCY-1];

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    since_reset_r != SINCE_W'(LATENCY) || o_bits.hdr.valid == due_hdr.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    since_reset_r != SINCE_W'(LATENCY) || !o_bits.hdr.valid || o_bits.hdr == due_hdr);

endmodule
