// ---------------------------------------------------------------------------
// wgx_stats_gate.sv  Statistics gate context, lane masks and exact stop
// ---------------------------------------------------------------------------

module wgx_stats_gate
  import wgx_pkg::*;
  import wgx_stats_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  cblk_t     i_chk,
    input  eblk_t     i_err,
    input  gate_ctx_t i_ctx,
    output p1_t       o_stage
);

  // -------------------------------------------------------------------------
  // Gate contexts
  // -------------------------------------------------------------------------
  stats_ctx_t ctx_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r[0] <= '0;
      ctx_r[1] <= '0;
    end else if (i_chk.hdr.valid && i_chk.hdr.first) begin
      ctx_r[i_chk.hdr.tag].measure    <= i_ctx.measure;
      ctx_r[i_chk.hdr.tag].average    <= i_ctx.average;
      ctx_r[i_chk.hdr.tag].cmd_first  <= i_ctx.cmd_first;
      ctx_r[i_chk.hdr.tag].bits_limit <= i_ctx.bits_limit;
      ctx_r[i_chk.hdr.tag].event_gap  <= i_ctx.setup.event_gap;
    end
  end

  // -------------------------------------------------------------------------
  // Alignment with the equalizer error block
  // -------------------------------------------------------------------------
  cblk_t chk_d_r[ERR_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < ERR_LATENCY; k++) begin
        chk_d_r[k] <= '0;
      end
    end else begin
      chk_d_r[0] <= i_chk;
      for (int k = 1; k < ERR_LATENCY; k++) begin
        chk_d_r[k] <= chk_d_r[k-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Lane masks ahead of stage 1
  // -------------------------------------------------------------------------
  // The gate context, the lanes a lock failure keeps and the checked bits
  // before each lane are formed one cycle ahead, so the bits limit loop of
  // stage 1 only compares and subtracts.
  pre_t pre_nxt;
  pre_t pre_r;

  always_comb begin
    logic [   COUNT_W-1:0] seen;
    logic [     LANES-1:0] checked;
    logic                  fail;
    logic [LANE_IDX_W-1:0] fail_lane;
    checked     = chk_d_r[ERR_LATENCY-2].checked;
    fail        = chk_d_r[ERR_LATENCY-2].lock_fail;
    fail_lane   = chk_d_r[ERR_LATENCY-2].lock_fail_lane;
    pre_nxt     = '0;
    pre_nxt.ctx = ctx_r[chk_d_r[ERR_LATENCY-2].hdr.tag];
    seen        = '0;
    for (int j = 0; j < LANES; j++) begin
      pre_nxt.fail_keep[j] = !fail || (LANE_IDX_W'(j) <= fail_lane);
      pre_nxt.checked_before[j] = seen;
      pre_nxt.last_checked[j] = checked[j] && ((checked >> (j + 1)) == '0);
      seen = seen + COUNT_W'(checked[j]);
      pre_nxt.checked_count = pre_nxt.checked_count + COUNT_W'(checked[j] && pre_nxt.fail_keep[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_r <= '0;
    end else begin
      pre_r <= pre_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1: gating and exact stop
  // -------------------------------------------------------------------------
  localparam int LOW_W = 8;

  cblk_t                      blk;
  stats_ctx_t                 blk_ctx;
  logic       [    CNT_W-1:0] left_r;
  logic                       done_r;
  logic                       found_r;
  logic                       locked_r;
  logic                       failed_r;
  logic       [    CNT_W-1:0] left_in;
  logic       [    CNT_W-1:0] left_after;
  logic                       left_reached;
  logic                       limit_reached;
  logic                       kept_reached;
  logic       [CNT_W-1:LOW_W] left_down_r;
  logic       [CNT_W-1:LOW_W] limit_down;
  logic       [CNT_W-1:LOW_W] high_in;
  logic       [CNT_W-1:LOW_W] high_down_in;
  logic       [CNT_W-1:LOW_W] down_after;
  logic       [      LOW_W:0] low_after;
  logic                       done_in;
  logic                       clear;
  logic                       counting;
  logic                       fail_now;
  logic                       stop_now;
  logic                       end_now;
  logic       [    LANES-1:0] keep;
  logic                       found_acc;
  logic                       locked_acc;
  logic                       failed_acc;
  p1_t                        p1_nxt;
  p1_t                        p1_r;

  assign blk      = chk_d_r[ERR_LATENCY-1];
  assign blk_ctx  = pre_r.ctx;
  assign clear    = blk.hdr.valid && blk.hdr.first && blk_ctx.measure && blk_ctx.cmd_first;
  assign left_in  = clear ? blk_ctx.bits_limit : left_r;
  assign done_in  = !clear && done_r;
  assign counting = blk.hdr.valid && blk_ctx.measure && !done_in;

  // A lock failure ends the count at its lane. The checker places it on an
  // unchecked bit at or before any lock declared in the same block, so a
  // slip of that block is not counted.
  assign fail_now = counting && blk.lock_fail;

  // The bit that brings CHECKED to the limit is the last one counted. A
  // block takes at most LANES from the count left, so only its low byte is
  // subtracted, and the borrow picks the high part or the high part less
  // one, which is kept in a register beside it.
  function automatic logic reaches(logic [CNT_W-1:0] left, logic [COUNT_W-1:0] count);
    return (left <= CNT_W'(LANES)) && (CNT_W'(count) >= left);
  endfunction

  assign limit_reached = reaches(blk_ctx.bits_limit, pre_r.checked_count);
  assign kept_reached  = reaches(left_r, pre_r.checked_count);
  assign limit_down    = blk_ctx.bits_limit[CNT_W-1:LOW_W] - 1'b1;
  assign left_reached  = clear ? limit_reached : kept_reached;
  assign high_in       = left_in[CNT_W-1:LOW_W];
  assign high_down_in  = clear ? limit_down : left_down_r;
  assign low_after     = {1'b0, left_in[LOW_W-1:0]} - (LOW_W + 1)'(pre_r.checked_count);

  always_comb begin
    left_after = {high_in, low_after[LOW_W-1:0]};
    down_after = high_down_in;
    if (low_after[LOW_W]) begin
      left_after[CNT_W-1:LOW_W] = high_down_in;
      down_after                = high_down_in - 1'b1;
    end
  end

  // A stop leaves at most LANES bits, so the lane compares need only the low
  // bits of left_in.
  always_comb begin
    stop_now = counting && (blk_ctx.bits_limit != '0) && left_reached;
    keep     = pre_r.fail_keep;
    if (stop_now) begin
      for (int j = 0; j < LANES; j++) begin
        keep[j] = pre_r.fail_keep[j] && ({1'b0, pre_r.checked_before[j]} < left_in[COUNT_W:0]);
      end
    end
  end

  assign found_acc  = (!blk.hdr.first && found_r) || blk.sync_found;
  assign locked_acc = (!blk.hdr.first && locked_r) || blk.locked;
  assign failed_acc = (!blk.hdr.first && failed_r) || blk.lock_fail;
  assign end_now    = stop_now || fail_now;

  always_comb begin
    p1_nxt           = '0;
    p1_nxt.valid     = blk.hdr.valid;
    p1_nxt.first     = blk.hdr.valid && blk.hdr.first;
    p1_nxt.last      = blk.hdr.valid && blk.hdr.last;
    p1_nxt.clear     = clear;
    p1_nxt.counting  = counting;
    p1_nxt.stop      = stop_now;
    p1_nxt.event_gap = blk_ctx.event_gap;
    p1_nxt.yhat      = i_err.yhat;
    p1_nxt.err       = i_err.error;
    if (counting) begin
      p1_nxt.data      = blk.data & keep;
      p1_nxt.checked   = blk.checked & keep;
      p1_nxt.error     = blk.error & keep;
      p1_nxt.gate      = blk.hdr.first;
      p1_nxt.sync_miss = blk.sync_miss;
      // a loss of lock falls on the last checked bit of its block
      p1_nxt.lock_loss = blk.lock_loss && (!end_now || ((keep & pre_r.last_checked) != '0));
      if (!fail_now) begin
        p1_nxt.slip = blk.slip && (blk.slip_unresolved || (blk.slip_size != '0));
      end
      if (blk.slip && !blk.slip_unresolved && !fail_now) begin
        p1_nxt.slip_net = blk.slip_size;
      end
      p1_nxt.unresolved = blk.slip && blk.slip_unresolved && !fail_now;
      p1_nxt.close = blk.hdr.last || blk.lock_loss || end_now;
    end
    if (blk.hdr.valid && blk.hdr.last && (blk_ctx.measure || blk_ctx.average)) begin
      p1_nxt.summary.valid      = 1'b1;
      p1_nxt.summary.measured   = blk_ctx.measure;
      p1_nxt.summary.sync_found = found_acc;
      p1_nxt.summary.locked     = locked_acc;
      p1_nxt.summary.lock_fail  = failed_acc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r      <= '0;
      left_down_r <= '1;
      done_r      <= 1'b0;
      found_r     <= 1'b0;
      locked_r    <= 1'b0;
      failed_r    <= 1'b0;
      p1_r        <= '0;
    end else begin
      p1_r <= p1_nxt;
      if (blk.hdr.valid) begin
        found_r  <= found_acc;
        locked_r <= locked_acc;
        failed_r <= failed_acc;
        done_r   <= done_in || end_now;
        if (counting && !stop_now) begin
          left_r      <= left_after;
          left_down_r <= down_after;
        end else begin
          left_r      <= left_in;
          left_down_r <= high_down_in;
        end
      end
    end
  end

  assign o_stage = p1_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk.hdr.valid == i_err.hdr.valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   left_down_r == left_r[CNT_W-1:LOW_W] - 1'b1);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk.hdr.valid |-> ((i_chk.error & ~i_chk.checked) == '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (end_now && blk.hdr.valid) |=> done_r);

endmodule
