// ---------------------------------------------------------------------------
// wgx_stats.sv  Measurement counters, error events and exact stop
// ---------------------------------------------------------------------------

module wgx_stats
  import wgx_pkg::*;
#(
    parameter int WIDTH = CNT_W
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  cblk_t                            i_chk,
    input  eblk_t                            i_err,
    input  gate_ctx_t                        i_ctx,
    input  logic                             i_stop,
    output counters_t                        o_counters,
    output logic          [NUM_COUNTERS-1:0] o_saturated,
    output logic                             o_meas_done,
    output logic                             o_slip_unresolved,
    output gate_summary_t                    o_gate_summary
);

  localparam int GAP_W = 5;
  localparam int LEN_W = 5;
  localparam int LEN_MAX = EVENT_CLASSES;
  localparam int SQ_W = 2 * YHAT_W - 1;
  localparam int SUM_W = SQ_W + 3;
  localparam int SLIP_W = 5;

  typedef struct packed {
    logic             measure;
    logic             average;
    logic             cmd_first;
    logic [CNT_W-1:0] bits_limit;
    logic [GAP_W-1:0] event_gap;
  } stats_ctx_t;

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
  typedef struct packed {
    stats_ctx_t                    ctx;
    logic [LANES-1:0]              fail_keep;
    logic [COUNT_W-1:0]            checked_count;
    logic [LANES-1:0][COUNT_W-1:0] checked_before;
    logic [LANES-1:0]              last_checked;
  } pre_t;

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
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic                     clear;
    logic                     counting;
    logic                     stop;
    logic [LANES-1:0]         data;
    logic [LANES-1:0]         checked;
    logic [LANES-1:0]         error;
    logic                     gate;
    logic                     sync_miss;
    logic                     lock_loss;
    logic                     slip;
    logic signed [SLIP_W-1:0] slip_net;
    logic                     unresolved;
    logic                     close;
    logic [GAP_W-1:0]         event_gap;
    yhat_t [LANES-1:0]        yhat;
    err_t [LANES-1:0]         err;
    gate_summary_t            summary;
  } p1_t;

  cblk_t                  blk;
  stats_ctx_t             blk_ctx;
  logic       [CNT_W-1:0] left_r;
  logic                   done_r;
  logic                   found_r;
  logic                   locked_r;
  logic                   failed_r;
  logic       [CNT_W-1:0] left_in;
  logic                   done_in;
  logic                   clear;
  logic                   counting;
  logic                   fail_now;
  logic                   stop_now;
  logic                   end_now;
  logic       [LANES-1:0] keep;
  logic                   found_acc;
  logic                   locked_acc;
  logic                   failed_acc;
  p1_t                    p1_nxt;
  p1_t                    p1_r;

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

  // the bit that brings CHECKED to the limit is the last one counted
  always_comb begin
    stop_now = counting && (blk_ctx.bits_limit != '0) && (left_in <= CNT_W'(LANES))
            && (CNT_W'(pre_r.checked_count) >= left_in);
    keep = pre_r.fail_keep;
    if (stop_now) begin
      for (int j = 0; j < LANES; j++) begin
        keep[j] = pre_r.fail_keep[j] && (CNT_W'(pre_r.checked_before[j]) < left_in);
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
      left_r   <= '0;
      done_r   <= 1'b0;
      found_r  <= 1'b0;
      locked_r <= 1'b0;
      failed_r <= 1'b0;
      p1_r     <= '0;
    end else begin
      p1_r <= p1_nxt;
      if (blk.hdr.valid) begin
        found_r  <= found_acc;
        locked_r <= locked_acc;
        failed_r <= failed_acc;
        done_r   <= done_in || end_now;
        if (counting && !stop_now) begin
          left_r <= left_in - CNT_W'(pre_r.checked_count);
        end else begin
          left_r <= left_in;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: counts, squares and event chains
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic                          valid;
    logic                          first;
    logic                          clear;
    logic                          counting;
    logic                          stop;
    logic [COUNT_W-1:0]            bits;
    logic [COUNT_W-1:0]            checked;
    logic [COUNT_W-1:0]            errors;
    logic                          gate;
    logic                          sync_miss;
    logic                          lock_loss;
    logic                          slip;
    logic signed [SLIP_W-1:0]      slip_net;
    logic                          unresolved;
    logic                          close;
    logic [GAP_W-1:0]              event_gap;
    logic [LANES-1:0][SQ_W-1:0]    energy;
    logic [LANES-1:0][SQ_W-1:0]    mse;
    logic                          any_err;
    logic                          single;
    logic [COUNT_W-1:0]            lead;
    logic [COUNT_W-1:0]            first_end;
    logic [COUNT_W-1:0]            trail;
    logic [COUNT_W-1:0]            first_len;
    logic [COUNT_W-1:0]            last_len;
    logic [LANES-1:0][COUNT_W-1:0] middle;
    gate_summary_t                 summary;
  } p2_t;

  p2_t p2_nxt;
  p2_t p2_r;

  always_comb begin
    logic [  LANES-1:0] stream;
    logic [COUNT_W-1:0] offset;
    logic [  LANES-1:0] start;
    logic [  LANES-1:0] stop;
    logic               seen;
    logic [COUNT_W-1:0] prev;
    logic [COUNT_W-1:0] begin_lane;
    logic [COUNT_W-1:0] first_err;
    logic [COUNT_W-1:0] last_err;
    logic [COUNT_W-1:0] last_start;
    logic [COUNT_W-1:0] length;

    p2_nxt            = '0;
    p2_nxt.valid      = p1_r.valid;
    p2_nxt.first      = p1_r.first;
    p2_nxt.clear      = p1_r.clear;
    p2_nxt.counting   = p1_r.counting;
    p2_nxt.stop       = p1_r.stop;
    p2_nxt.gate       = p1_r.gate;
    p2_nxt.sync_miss  = p1_r.sync_miss;
    p2_nxt.lock_loss  = p1_r.lock_loss;
    p2_nxt.slip       = p1_r.slip;
    p2_nxt.slip_net   = p1_r.slip_net;
    p2_nxt.unresolved = p1_r.unresolved;
    p2_nxt.close      = p1_r.close;
    p2_nxt.event_gap  = p1_r.event_gap;
    p2_nxt.summary    = p1_r.summary;

    for (int j = 0; j < LANES; j++) begin
      p2_nxt.bits    = p2_nxt.bits + COUNT_W'(p1_r.data[j]);
      p2_nxt.checked = p2_nxt.checked + COUNT_W'(p1_r.checked[j]);
      p2_nxt.errors  = p2_nxt.errors + COUNT_W'(p1_r.error[j]);
      if (p1_r.checked[j]) begin
        p2_nxt.energy[j] = SQ_W'(p1_r.yhat[j] * p1_r.yhat[j]);
        p2_nxt.mse[j]    = SQ_W'(p1_r.err[j] * p1_r.err[j]);
      end
    end

    // checked lanes form one run, taken here from lane 0
    offset = COUNT_W'(LANES);
    for (int j = LANES - 1; j >= 0; j--) begin
      if (p1_r.checked[j]) begin
        offset = COUNT_W'(j);
      end
    end
    stream     = p1_r.error >> offset;

    // chains of errors closer than event_gap correct bits
    start      = '0;
    stop       = '0;
    seen       = 1'b0;
    prev       = '0;
    first_err  = '0;
    last_err   = '0;
    last_start = '0;
    for (int j = 0; j < LANES; j++) begin
      if (stream[j]) begin
        if (!seen) begin
          first_err = COUNT_W'(j);
          start[j]  = 1'b1;
        end else if (GAP_W'(COUNT_W'(j) - prev - COUNT_W'(1)) >= p1_r.event_gap) begin
          start[j] = 1'b1;
          stop[prev[2:0]] = 1'b1;
        end
        if (start[j]) begin
          last_start = COUNT_W'(j);
        end
        seen     = 1'b1;
        prev     = COUNT_W'(j);
        last_err = COUNT_W'(j);
      end
    end
    if (seen) begin
      stop[last_err[2:0]] = 1'b1;
    end

    p2_nxt.any_err   = seen;
    p2_nxt.lead      = seen ? first_err : p2_nxt.checked;
    p2_nxt.trail     = p2_nxt.checked - last_err - COUNT_W'(1);
    p2_nxt.first_end = last_err;
    for (int j = LANES - 1; j >= 0; j--) begin
      if (stop[j]) begin
        p2_nxt.first_end = COUNT_W'(j);
      end
    end
    p2_nxt.single    = p2_nxt.first_end == last_err;
    p2_nxt.first_len = p2_nxt.first_end - first_err + COUNT_W'(1);
    p2_nxt.last_len  = last_err - last_start + COUNT_W'(1);

    begin_lane = '0;
    for (int j = 0; j < LANES; j++) begin
      if (start[j]) begin
        begin_lane = COUNT_W'(j);
      end
      length = COUNT_W'(j) - begin_lane + COUNT_W'(1);
      if (stop[j] && (begin_lane != first_err) && (COUNT_W'(j) != last_err)) begin
        p2_nxt.middle[3'(length-COUNT_W'(1))] = p2_nxt.middle[3'(length-COUNT_W'(1))] + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_r <= '0;
    end else begin
      p2_r <= p2_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: event state and first energy sums
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] length;
  } emit_t;

  typedef struct packed {
    logic                          valid;
    logic                          clear;
    logic                          stop;
    logic [COUNT_W-1:0]            bits;
    logic [COUNT_W-1:0]            checked;
    logic [COUNT_W-1:0]            errors;
    logic                          gate;
    logic                          sync_miss;
    logic                          lock_loss;
    logic                          slip;
    logic signed [SLIP_W-1:0]      slip_net;
    logic                          unresolved;
    logic [LANES/2-1:0][SUM_W-1:0] energy;
    logic [LANES/2-1:0][SUM_W-1:0] mse;
    emit_t [2:0]                   emit;
    logic [LANES-1:0][COUNT_W-1:0] middle;
    gate_summary_t                 summary;
  } p3_t;

  logic             open_r;
  logic [LEN_W-1:0] length_r;
  logic [GAP_W-1:0] gap_r;
  logic             open_nxt;
  logic [LEN_W-1:0] length_nxt;
  logic [GAP_W-1:0] gap_nxt;
  p3_t              p3_nxt;
  p3_t              p3_r;

  function automatic logic [LEN_W-1:0] clamp_len(logic [6:0] value);
    return (value > 7'(LEN_MAX)) ? LEN_W'(LEN_MAX) : LEN_W'(value);
  endfunction

  function automatic logic [GAP_W-1:0] clamp_gap(logic [5:0] value);
    return (value > 6'(2 ** GAP_W - 1)) ? '1 : GAP_W'(value);
  endfunction

  always_comb begin
    logic             open_in;
    logic [LEN_W-1:0] length_in;
    logic [GAP_W-1:0] gap_in;
    logic [GAP_W-1:0] gap_sum;
    logic             joined;
    logic [LEN_W-1:0] chain_len;
    logic             ends;

    p3_nxt            = '0;
    p3_nxt.valid      = p2_r.valid;
    p3_nxt.clear      = p2_r.clear;
    p3_nxt.stop       = p2_r.stop;
    p3_nxt.bits       = p2_r.bits;
    p3_nxt.checked    = p2_r.checked;
    p3_nxt.errors     = p2_r.errors;
    p3_nxt.gate       = p2_r.gate;
    p3_nxt.sync_miss  = p2_r.sync_miss;
    p3_nxt.lock_loss  = p2_r.lock_loss;
    p3_nxt.slip       = p2_r.slip;
    p3_nxt.slip_net   = p2_r.slip_net;
    p3_nxt.unresolved = p2_r.unresolved;
    p3_nxt.middle     = p2_r.middle;
    p3_nxt.summary    = p2_r.summary;
    for (int k = 0; k < LANES / 2; k++) begin
      p3_nxt.energy[k] = SUM_W'(p2_r.energy[2*k]) + SUM_W'(p2_r.energy[2*k+1]);
      p3_nxt.mse[k]    = SUM_W'(p2_r.mse[2*k]) + SUM_W'(p2_r.mse[2*k+1]);
    end

    open_in    = !p2_r.first && open_r;
    length_in  = length_r;
    gap_in     = gap_r;
    gap_sum    = clamp_gap(6'(gap_in) + 6'(p2_r.lead));
    ends       = (5'(p2_r.trail) >= p2_r.event_gap) || p2_r.close;

    open_nxt   = open_in;
    length_nxt = length_in;
    gap_nxt    = gap_in;
    joined     = 1'b0;
    chain_len  = '0;

    if (p2_r.valid && p2_r.counting) begin
      if (!p2_r.any_err) begin
        if (open_in && ((gap_sum >= p2_r.event_gap) || p2_r.close)) begin
          p3_nxt.emit[0] = '{valid: 1'b1, length: length_in};
          open_nxt       = 1'b0;
        end
        gap_nxt = gap_sum;
      end else begin
        joined = open_in && (gap_sum < p2_r.event_gap);
        if (open_in && !joined) begin
          p3_nxt.emit[0] = '{valid: 1'b1, length: length_in};
        end
        if (joined) begin
          chain_len = clamp_len(7'(length_in) + 7'(gap_in) + 7'(p2_r.first_end) + 7'd1);
        end else begin
          chain_len = LEN_W'(p2_r.first_len);
        end
        if (!p2_r.single) begin
          p3_nxt.emit[1] = '{valid: 1'b1, length: chain_len};
          chain_len      = LEN_W'(p2_r.last_len);
        end
        if (ends) begin
          p3_nxt.emit[2] = '{valid: 1'b1, length: chain_len};
          open_nxt       = 1'b0;
        end else begin
          open_nxt   = 1'b1;
          length_nxt = chain_len;
          gap_nxt    = GAP_W'(p2_r.trail);
        end
      end
    end else if (p2_r.valid && p2_r.first) begin
      open_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= 1'b0;
      length_r <= '0;
      gap_r    <= '0;
      p3_r     <= '0;
    end else begin
      p3_r <= p3_nxt;
      if (p2_r.valid) begin
        open_r   <= open_nxt;
        length_r <= length_nxt;
        gap_r    <= gap_nxt;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: event classes and second energy sums
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic                                  valid;
    logic                                  clear;
    logic                                  stop;
    logic [COUNT_W-1:0]                    bits;
    logic [COUNT_W-1:0]                    checked;
    logic [COUNT_W-1:0]                    errors;
    logic                                  gate;
    logic                                  sync_miss;
    logic                                  lock_loss;
    logic                                  slip;
    logic signed [SLIP_W-1:0]              slip_net;
    logic                                  unresolved;
    logic [1:0][SUM_W-1:0]                 energy;
    logic [1:0][SUM_W-1:0]                 mse;
    logic [EVENT_CLASSES-1:0][COUNT_W-1:0] events;
    gate_summary_t                         summary;
  } p4_t;

  p4_t p4_nxt;
  p4_t p4_r;

  always_comb begin
    p4_nxt            = '0;
    p4_nxt.valid      = p3_r.valid;
    p4_nxt.clear      = p3_r.clear;
    p4_nxt.stop       = p3_r.stop;
    p4_nxt.bits       = p3_r.bits;
    p4_nxt.checked    = p3_r.checked;
    p4_nxt.errors     = p3_r.errors;
    p4_nxt.gate       = p3_r.gate;
    p4_nxt.sync_miss  = p3_r.sync_miss;
    p4_nxt.lock_loss  = p3_r.lock_loss;
    p4_nxt.slip       = p3_r.slip;
    p4_nxt.slip_net   = p3_r.slip_net;
    p4_nxt.unresolved = p3_r.unresolved;
    p4_nxt.summary    = p3_r.summary;
    for (int k = 0; k < 2; k++) begin
      p4_nxt.energy[k] = p3_r.energy[2*k] + p3_r.energy[2*k+1];
      p4_nxt.mse[k]    = p3_r.mse[2*k] + p3_r.mse[2*k+1];
    end
    for (int c = 0; c < EVENT_CLASSES; c++) begin
      if (c < LANES) begin
        p4_nxt.events[c] = p3_r.middle[c];
      end
      for (int e = 0; e < 3; e++) begin
        if (p3_r.emit[e].valid && (p3_r.emit[e].length == LEN_W'(c + 1))) begin
          p4_nxt.events[c] = p4_nxt.events[c] + COUNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_r <= '0;
    end else begin
      p4_r <= p4_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 5: increments
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic                                  valid;
    logic                                  clear;
    logic                                  stop;
    logic [COUNT_W-1:0]                    bits;
    logic [COUNT_W-1:0]                    checked;
    logic [COUNT_W-1:0]                    errors;
    logic                                  gate;
    logic                                  sync_miss;
    logic                                  lock_loss;
    logic                                  slip;
    logic signed [SLIP_W-1:0]              slip_net;
    logic                                  unresolved;
    logic [SUM_W-1:0]                      energy;
    logic [SUM_W-1:0]                      mse;
    logic [EVENT_CLASSES-1:0][COUNT_W-1:0] events;
    gate_summary_t                         summary;
  } p5_t;

  p5_t p5_nxt;
  p5_t p5_r;

  always_comb begin
    p5_nxt            = '0;
    p5_nxt.valid      = p4_r.valid;
    p5_nxt.clear      = p4_r.clear;
    p5_nxt.stop       = p4_r.stop;
    p5_nxt.bits       = p4_r.bits;
    p5_nxt.checked    = p4_r.checked;
    p5_nxt.errors     = p4_r.errors;
    p5_nxt.gate       = p4_r.gate;
    p5_nxt.sync_miss  = p4_r.sync_miss;
    p5_nxt.lock_loss  = p4_r.lock_loss;
    p5_nxt.slip       = p4_r.slip;
    p5_nxt.slip_net   = p4_r.slip_net;
    p5_nxt.unresolved = p4_r.unresolved;
    p5_nxt.energy     = p4_r.energy[0] + p4_r.energy[1];
    p5_nxt.mse        = p4_r.mse[0] + p4_r.mse[1];
    p5_nxt.events     = p4_r.events;
    p5_nxt.summary    = p4_r.summary;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p5_r <= '0;
    end else begin
      p5_r <= p5_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Counters
  // -------------------------------------------------------------------------
  // i_stop freezes the counters from the cycle it is seen until the next
  // clear, whatever is still in the pipeline.
  logic halt_r;
  logic hold;

  assign hold = (halt_r && !p5_r.clear) || i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_r <= 1'b0;
    end else if (i_stop) begin
      halt_r <= 1'b1;
    end else if (p5_r.clear) begin
      halt_r <= 1'b0;
    end
  end

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(COUNT_W),
      .LO_W (8)
  ) u_bits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.bits),
      .o_value    (o_counters[CNT_BITS]),
      .o_saturated(o_saturated[CNT_BITS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(COUNT_W),
      .LO_W (8)
  ) u_checked (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.checked),
      .o_value    (o_counters[CNT_CHECKED]),
      .o_saturated(o_saturated[CNT_CHECKED])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(COUNT_W),
      .LO_W (8)
  ) u_errors (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.errors),
      .o_value    (o_counters[CNT_ERRORS]),
      .o_saturated(o_saturated[CNT_ERRORS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_slips (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.slip),
      .o_value    (o_counters[CNT_SLIPS]),
      .o_saturated(o_saturated[CNT_SLIPS])
  );

  wgx_stats_cnt #(
      .WIDTH (WIDTH),
      .INC_W (SLIP_W),
      .LO_W  (8),
      .SIGNED(1'b1)
  ) u_slip_net (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.slip_net),
      .o_value    (o_counters[CNT_SLIP_NET]),
      .o_saturated(o_saturated[CNT_SLIP_NET])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_sync_miss (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.sync_miss),
      .o_value    (o_counters[CNT_SYNC_MISS]),
      .o_saturated(o_saturated[CNT_SYNC_MISS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_lock_loss (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.lock_loss),
      .o_value    (o_counters[CNT_LOCK_LOSS]),
      .o_saturated(o_saturated[CNT_LOCK_LOSS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_gates (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.gate),
      .o_value    (o_counters[CNT_GATES]),
      .o_saturated(o_saturated[CNT_GATES])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(SUM_W),
      .LO_W (SUM_W + 2)
  ) u_energy (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.energy),
      .o_value    (o_counters[CNT_ENERGY]),
      .o_saturated(o_saturated[CNT_ENERGY])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(SUM_W),
      .LO_W (SUM_W + 2)
  ) u_mse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.mse),
      .o_value    (o_counters[CNT_MSE]),
      .o_saturated(o_saturated[CNT_MSE])
  );

  for (genvar c = 0; c < EVENT_CLASSES; c++) begin : g_event
    wgx_stats_cnt #(
        .WIDTH(WIDTH),
        .INC_W(COUNT_W),
        .LO_W (8)
    ) u_event (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (p5_r.clear),
        .i_hold     (hold),
        .i_inc      (p5_r.events[c]),
        .o_value    (o_counters[CNT_EVENT_1+c]),
        .o_saturated(o_saturated[CNT_EVENT_1+c])
    );
  end

  // -------------------------------------------------------------------------
  // Measure end, unresolved slip and gate summary
  // -------------------------------------------------------------------------
  // The unresolved slip flag is cleared, held and set like a counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_meas_done       <= 1'b0;
      o_slip_unresolved <= 1'b0;
      o_gate_summary    <= '0;
    end else begin
      o_meas_done       <= p5_r.stop && !hold;
      o_slip_unresolved <= (o_slip_unresolved && !p5_r.clear) || (p5_r.unresolved && !hold);
      o_gate_summary    <= p5_r.summary;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk.hdr.valid == i_err.hdr.valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk.hdr.valid |-> ((i_chk.error & ~i_chk.checked) == '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (end_now && blk.hdr.valid) |=> done_r);

  for (genvar e = 0; e < 3; e++) begin : g_emit_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_r.emit[e].valid |-> (p3_r.emit[e].length >= LEN_W'(1)));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meas_done |=> !o_meas_done);

endmodule
