// ---------------------------------------------------------------------------
// wgx_repack.sv  T-sample repacker into eight-lane blocks
// ---------------------------------------------------------------------------

module wgx_repack #(
    parameter int LANES = wgx_pkg::LANES
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  wgx_pkg::tvec_t i_tv,
    output wgx_pkg::rblk_t o_blk
);

  localparam int COUNT_W = wgx_pkg::COUNT_W;
  localparam int TS_W = wgx_pkg::TS_W;
  localparam int MERGED = 2 * LANES - 1;
  localparam int HELD = LANES - 1;
  localparam int TOTAL_W = COUNT_W + 1;

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(LANES);

  typedef struct packed {
    logic [TS_W-1:0] main;
    logic [TS_W-1:0] offs;
  } pair_t;

  pair_t          [  LANES-1:0] in_pair;
  pair_t          [ MERGED-1:0] merged;
  pair_t          [   HELD-1:0] held_r;
  pair_t          [   HELD-1:0] held_nxt;
  logic           [COUNT_W-1:0] fill_r;
  logic           [COUNT_W-1:0] fill_nxt;
  logic           [COUNT_W-1:0] base;
  logic           [TOTAL_W-1:0] total;
  logic                         open_r;
  logic                         open_nxt;
  logic                         first_r;
  logic                         first_nxt;
  logic                         tag_r;
  logic                         tag_nxt;
  logic           [        1:0] pass_r;
  logic           [        1:0] pass_nxt;
  logic           [        1:0] lane0_pass;
  logic                         active;
  logic                         pending_first;
  logic                         full;
  logic                         close;
  wgx_pkg::rblk_t               blk_r;
  wgx_pkg::rblk_t               blk_nxt;

  // -------------------------------------------------------------------------
  // Gate state
  // -------------------------------------------------------------------------
  assign active        = open_r || i_tv.start;
  assign base          = i_tv.start ? '0 : fill_r;
  assign pending_first = i_tv.start || first_r;
  assign total         = TOTAL_W'(base) + TOTAL_W'(i_tv.count);
  assign full          = active && (total >= TOTAL_W'(LANES));
  assign close         = active && i_tv.stop;

  // The pass of a block is the one of the tvec that gave its lane 0
  assign lane0_pass    = (base != '0) ? pass_r : i_tv.pass;

  // -------------------------------------------------------------------------
  // Merge held and new samples
  // -------------------------------------------------------------------------
  // Lanes at or past count are cleared so that no stale sample can enter the
  // held part or a short last block.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      in_pair[j].main = i_tv.main[j];
      in_pair[j].offs = i_tv.offs[j];
      if (COUNT_W'(j) >= i_tv.count) begin
        in_pair[j] = '0;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < MERGED; j++) begin
      merged[j] = '0;
      if (j < HELD && COUNT_W'(j) < base) begin
        merged[j] = held_r[j];
      end else begin
        for (int s = 0; s < LANES; s++) begin
          if (COUNT_W'(s) == base && j >= s && j - s < LANES) begin
            merged[j] = in_pair[j-s];
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------
  always_comb begin
    held_nxt  = held_r;
    fill_nxt  = fill_r;
    open_nxt  = open_r;
    first_nxt = first_r;
    tag_nxt   = tag_r;
    pass_nxt  = pass_r;

    if (active) begin
      open_nxt  = !i_tv.stop;
      first_nxt = pending_first && !full && !close;
      if (full) begin
        held_nxt = merged[MERGED-1:LANES];
        fill_nxt = COUNT_W'(total - TOTAL_W'(LANES));
        pass_nxt = i_tv.pass;
      end else begin
        held_nxt = merged[HELD-1:0];
        fill_nxt = COUNT_W'(total);
        pass_nxt = lane0_pass;
      end
      if (close) begin
        held_nxt = '0;
        fill_nxt = '0;
        tag_nxt  = !tag_r;
        pass_nxt = '0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Output block
  // -------------------------------------------------------------------------
  always_comb begin
    blk_nxt           = '0;
    blk_nxt.hdr.valid = full || close;
    blk_nxt.hdr.first = pending_first;
    blk_nxt.hdr.last  = close;
    blk_nxt.hdr.tag   = tag_r;
    blk_nxt.hdr.count = full ? FULL_COUNT : COUNT_W'(total);
    blk_nxt.pass      = lane0_pass;
    for (int j = 0; j < LANES; j++) begin
      blk_nxt.main[j] = merged[j].main;
      blk_nxt.offs[j] = merged[j].offs;
    end
    if (!blk_nxt.hdr.valid) begin
      blk_nxt = '0;
    end
  end

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      fill_r  <= '0;
      open_r  <= 1'b0;
      first_r <= 1'b0;
      tag_r   <= 1'b0;
      pass_r  <= '0;
      blk_r   <= '0;
    end else begin
      held_r  <= held_nxt;
      fill_r  <= fill_nxt;
      open_r  <= open_nxt;
      first_r <= first_nxt;
      tag_r   <= tag_nxt;
      pass_r  <= pass_nxt;
      blk_r   <= blk_nxt;
    end
  end

  assign o_blk = blk_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // Sample counts kept only for the checks below. The distance between the
  // two wrapping counters must always equal the held fill, and one bit more
  // than count is enough to see any sample lost or repeated.
  localparam int SEEN_W = COUNT_W + 1;

  logic [SEEN_W-1:0] seen_in_r;
  logic [SEEN_W-1:0] seen_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_in_r  <= '0;
      seen_out_r <= '0;
    end else begin
      seen_in_r <= seen_in_r + SEEN_W'(active ? i_tv.count : '0);
      if (blk_nxt.hdr.valid) begin
        seen_out_r <= seen_out_r + SEEN_W'(blk_nxt.hdr.count);
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tv.count <= FULL_COUNT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tv.stop || i_tv.count == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active || i_tv.count == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open_r && i_tv.start));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < FULL_COUNT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r || fill_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_in_r - seen_out_r == SEEN_W'(fill_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_blk.hdr.last || (fill_r == '0 && !open_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_blk.hdr.valid || o_blk.hdr.last || o_blk.hdr.count == FULL_COUNT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_blk.hdr.valid || !o_blk.hdr.last || o_blk.hdr.count < FULL_COUNT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !blk_nxt.hdr.valid || blk_nxt.hdr.first || open_r);
  for (genvar j = 0; j < LANES; j++) begin : g_empty_lane
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      COUNT_W'(j) < o_blk.hdr.count || (o_blk.main[j] == '0 && o_blk.offs[j] == '0));
  end

endmodule
