// ---------------------------------------------------------------------------
// wgx_checker.sv  Pattern checker with lock, slips and lock failure
// ---------------------------------------------------------------------------

module wgx_checker
  import wgx_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  sblk_t            i_sync,
    input  gate_ctx_t        i_ctx,
    input  logic             i_user_we,
    input  logic      [ 6:0] i_user_addr,
    input  logic      [31:0] i_user_wdata,
    input  logic      [ 6:0] i_user_raddr,
    output logic      [31:0] o_user_rdata,
    output cblk_t            o_chk
);

  localparam int HIST_W = 39;
  localparam int CHUNK_W = 16;
  localparam int RX_W = HIST_W + LANES;
  localparam int OLD_W = HIST_W + 2 * LANES;
  localparam int MAX_SLIP = 8;
  localparam int ALIGNS = 2 * MAX_SLIP + 1;
  localparam int STATE_W = 31;
  localparam int MIN_SPAN = LANES;

  // A wide value moved by a few bits: the low part takes the small operand
  // and its carry or borrow picks the high part, which is stepped ahead.
  function automatic logic [31:0] minus_small(logic [31:0] value, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} - {1'b0, amount};
    return {low[COUNT_W] ? value[31:COUNT_W] - 1'b1 : value[31:COUNT_W], low[COUNT_W-1:0]};
  endfunction

  typedef struct packed {
    logic                  user;
    pattern_e              pattern;
    logic [15:0]           verify_len;
    logic [15:0]           slip_window;
    logic [15:0]           slip_threshold;
    logic [31:0]           lock_fail_bits;
    logic                  cmd_first;
    logic [USER_LEN_W-1:0] user_len;
  } chk_ctx_t;

  // -------------------------------------------------------------------------
  // Gate contexts
  // -------------------------------------------------------------------------
  // Verification lengths, loss-of-lock windows and lock failure counts below
  // one block act as one block, so each block holds at most one lock, one
  // loss of lock and one lock failure.
  chk_ctx_t ctx_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r[0] <= '0;
      ctx_r[1] <= '0;
    end else if (i_sync.hdr.valid && i_sync.hdr.first) begin
      ctx_r[i_sync.hdr.tag].user <= i_ctx.pattern == PAT_USER;
      ctx_r[i_sync.hdr.tag].pattern <= i_ctx.pattern;
      ctx_r[i_sync.hdr.tag].verify_len     <= (i_ctx.setup.verify_len < 16'(MIN_SPAN))
                                            ? 16'(MIN_SPAN) : i_ctx.setup.verify_len;
      ctx_r[i_sync.hdr.tag].slip_window    <= (i_ctx.setup.slip_window < 16'(MIN_SPAN))
                                            ? 16'(MIN_SPAN) : i_ctx.setup.slip_window;
      ctx_r[i_sync.hdr.tag].slip_threshold <= i_ctx.setup.slip_threshold;
      ctx_r[i_sync.hdr.tag].lock_fail_bits <= ((i_ctx.setup.lock_fail_bits != '0)
                                             && (i_ctx.setup.lock_fail_bits < 32'(MIN_SPAN)))
                                            ? 32'(MIN_SPAN) : i_ctx.setup.lock_fail_bits;
      ctx_r[i_sync.hdr.tag].cmd_first <= i_ctx.cmd_first;
      ctx_r[i_sync.hdr.tag].user_len <= i_ctx.setup.user_len;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1: data lanes packed to lane 0
  // -------------------------------------------------------------------------
  typedef struct packed {
    blk_hdr_t           hdr;
    logic [LANES-1:0]   bits;
    logic [LANES-1:0]   data;
    logic               sync_found;
    logic               sync_miss;
    logic [COUNT_W-1:0] offset;
    logic [COUNT_W-1:0] count;
    logic [LANES-1:0]   lanes;
    logic [LANES-1:0]   packed_data;
  } stage_t;

  stage_t k1_nxt;
  stage_t k1_r;
  stage_t k2_r;
  stage_t k3_r;

  always_comb begin
    k1_nxt            = '0;
    k1_nxt.hdr        = i_sync.hdr;
    k1_nxt.bits       = i_sync.bits;
    k1_nxt.data       = i_sync.data;
    k1_nxt.sync_found = i_sync.sync_found;
    k1_nxt.sync_miss  = i_sync.sync_miss;
    k1_nxt.offset     = COUNT_W'(LANES);
    for (int j = LANES - 1; j >= 0; j--) begin
      if (i_sync.data[j]) begin
        k1_nxt.offset = COUNT_W'(j);
      end
    end
    // a mark that ends on the last bit of the gate leaves position 0 past it
    if (i_sync.sync_found && (i_sync.data == '0)) begin
      k1_nxt.offset = i_sync.hdr.count;
    end
    for (int j = 0; j < LANES; j++) begin
      k1_nxt.count = k1_nxt.count + COUNT_W'(i_sync.data[j]);
    end
    k1_nxt.packed_data = i_sync.bits >> k1_nxt.offset;
    // data lanes are one run, so the packed mask is the shifted data mask
    k1_nxt.lanes = i_sync.data >> k1_nxt.offset;
    if (!i_sync.hdr.valid) begin
      k1_nxt.count = '0;
      k1_nxt.lanes = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k1_r <= '0;
      k2_r <= '0;
      k3_r <= '0;
    end else begin
      k1_r <= k1_nxt;
      k2_r <= k1_r;
      k3_r <= k2_r;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: PRBS predictions
  // -------------------------------------------------------------------------
  chk_ctx_t                            k1_ctx;
  logic     [   RX_W-1:0]              rx_window;
  logic     [  LANES-1:0]              inc;
  logic     [  LANES-1:0][COUNT_W-1:0] inc_count;
  logic     [COUNT_W-1:0]              first_reset;
  logic     [    LANES:0][COUNT_W-1:0] run_after;
  logic     [  LANES-1:0][  LANES-1:0] cand_ref;
  logic     [  LANES-1:0][  LANES-1:0] cand_err;
  logic     [  LANES-1:0][COUNT_W-1:0] cand_loss;
  logic     [  LANES-1:0][COUNT_W-1:0] cand_err_count;

  assign k1_ctx = ctx_r[k1_r.hdr.tag];

  // The context travels with the block from here on, so the lock decision
  // starts from registers instead of a copy chosen by the tag.
  chk_ctx_t k2_ctx_r;
  chk_ctx_t k3_ctx_r;
  logic     fail_reload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k2_ctx_r      <= '0;
      k3_ctx_r      <= '0;
      fail_reload_r <= 1'b0;
    end else begin
      k2_ctx_r      <= k1_ctx;
      k3_ctx_r      <= k2_ctx_r;
      fail_reload_r <= k2_r.hdr.valid && k2_r.hdr.first && k2_ctx_r.cmd_first;
    end
  end

  wgx_chk_prbs #(
      .HIST_W(HIST_W)
  ) u_prbs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (k1_r.hdr.valid),
      .i_first         (k1_r.hdr.first),
      .i_count         (k1_r.count),
      .i_data          (k1_r.packed_data),
      .i_pattern       (k1_ctx.pattern),
      .i_threshold     (k1_ctx.slip_threshold),
      .o_window        (rx_window),
      .o_inc           (inc),
      .o_inc_count     (inc_count),
      .o_first_reset   (first_reset),
      .o_run_after     (run_after),
      .o_cand_ref      (cand_ref),
      .o_cand_err      (cand_err),
      .o_cand_loss     (cand_loss),
      .o_cand_err_count(cand_err_count)
  );

  // -------------------------------------------------------------------------
  // Stage 3: lock decisions
  // -------------------------------------------------------------------------
  chk_ctx_t                     k2_ctx;
  logic                         fetch_start;
  logic                         fetch_stop;
  logic                         chunk_valid;
  logic        [   CHUNK_W-1:0] chunk;
  logic                         chunk_take;

  logic        [     LANES-1:0] lk_checked;
  logic        [     LANES-1:0] lk_error;
  logic                         lk_locked;
  logic                         lk_loss;
  logic                         lk_lock_now;
  logic        [LANE_IDX_W-1:0] lk_lock_lane;
  logic                         lk_relock;
  logic signed [           4:0] lk_user_slip;
  logic        [     OLD_W-1:0] lk_old_ref;
  logic        [      RX_W-1:0] lk_rx_window;
  logic                         lk_count_reset;
  logic        [   COUNT_W-1:0] lk_unlocked_before;
  logic        [   COUNT_W-1:0] lk_unlocked_after;

  assign k2_ctx      = k2_ctx_r;
  assign fetch_start = k2_r.hdr.valid && k2_r.hdr.first && k2_ctx.user;
  assign fetch_stop  = k2_r.hdr.valid && k2_r.hdr.first && !k2_ctx.user;

  wgx_chk_user #(
      .CHUNK_W(CHUNK_W)
  ) u_user (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_user_we    (i_user_we),
      .i_user_addr  (i_user_addr),
      .i_user_wdata (i_user_wdata),
      .i_user_raddr (i_user_raddr),
      .o_user_rdata (o_user_rdata),
      .i_start      (fetch_start),
      .i_stop       (fetch_stop),
      .i_user_len   (k2_ctx.user_len),
      .o_chunk_valid(chunk_valid),
      .o_chunk      (chunk),
      .i_chunk_take (chunk_take)
  );

  wgx_chk_lock #(
      .HIST_W (HIST_W),
      .CHUNK_W(CHUNK_W)
  ) u_lock (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_valid              (k2_r.hdr.valid),
      .i_first              (k2_r.hdr.first),
      .i_next_first         (k1_r.hdr.valid && k1_r.hdr.first),
      .i_count              (k2_r.count),
      .i_lanes              (k2_r.lanes),
      .i_data               (k2_r.packed_data),
      .i_user               (k2_ctx.user),
      .i_slip_window        (k2_ctx.slip_window),
      .i_next_count         (k1_r.count),
      .i_next_pattern       (k1_ctx.pattern),
      .i_next_verify_len    (k1_ctx.verify_len),
      .i_next_slip_window   (k1_ctx.slip_window),
      .i_next_slip_threshold(k1_ctx.slip_threshold),
      .i_rx_window          (rx_window),
      .i_inc                (inc),
      .i_inc_count          (inc_count),
      .i_first_reset        (first_reset),
      .i_run_after          (run_after),
      .i_cand_ref           (cand_ref),
      .i_cand_err           (cand_err),
      .i_cand_loss          (cand_loss),
      .i_cand_err_count     (cand_err_count),
      .i_chunk_valid        (chunk_valid),
      .i_chunk              (chunk),
      .o_chunk_take         (chunk_take),
      .o_checked            (lk_checked),
      .o_error              (lk_error),
      .o_locked             (lk_locked),
      .o_lock_loss          (lk_loss),
      .o_lock_now           (lk_lock_now),
      .o_lock_lane          (lk_lock_lane),
      .o_relock             (lk_relock),
      .o_user_slip          (lk_user_slip),
      .o_old_ref            (lk_old_ref),
      .o_rx_window          (lk_rx_window),
      .o_count_reset        (lk_count_reset),
      .o_unlocked_before    (lk_unlocked_before),
      .o_unlocked_after     (lk_unlocked_after)
  );

  // -------------------------------------------------------------------------
  // Stage 4: PRBS slip size
  // -------------------------------------------------------------------------
  // The new reference state is the received bits ending at the lock lane.
  // It is compared with the old reference delayed by s for s = -8 to +8.
  chk_ctx_t                               k3_ctx;
  logic        [             STATE_W-1:0] new_state;
  logic        [OLD_W-HIST_W+STATE_W-1:0] old_near;
  logic        [              ALIGNS-1:0] slip_match;
  logic                                   slip_found;
  logic signed [                     4:0] prbs_slip;

  assign k3_ctx = k3_ctx_r;

  always_comb begin
    logic [RX_W-1:0] rx_aligned;
    logic [OLD_W-1:0] old_aligned;
    logic [STATE_W-1:0] mask;
    rx_aligned  = lk_rx_window >> lk_lock_lane;
    old_aligned = lk_old_ref >> lk_lock_lane;
    for (int t = 0; t < STATE_W; t++) begin
      new_state[t] = rx_aligned[HIST_W-STATE_W+1+t];
    end
    old_near = (OLD_W - HIST_W + STATE_W)'(old_aligned >> (HIST_W - STATE_W + 1 - MAX_SLIP));
    mask     = '0;
    for (int t = 0; t < STATE_W; t++) begin
      for (int p = 0; p <= int'(PAT_PRBS31); p++) begin
        if ((int'(k3_ctx.pattern) == p) && (t >= STATE_W - prbs_degree(p))) begin
          mask[t] = 1'b1;
        end
      end
      if (k3_ctx.pattern > PAT_PRBS31 && (t >= STATE_W - prbs_degree(0))) begin
        mask[t] = 1'b1;
      end
    end
    for (int s = -MAX_SLIP; s <= MAX_SLIP; s++) begin
      slip_match[s+MAX_SLIP] = ((new_state ^ old_near[MAX_SLIP-s+:STATE_W]) & mask) == '0;
    end
    slip_found = |slip_match;
    prbs_slip  = '0;
    for (int k = ALIGNS - 1; k >= 0; k--) begin
      if (slip_match[k]) begin
        prbs_slip = 5'(k - MAX_SLIP);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: lock failure count
  // -------------------------------------------------------------------------
  // fail_left_r is the number of data bits without lock still allowed
  // before the next lock failure. The bit that declares a lock still counts,
  // and the count restarts after it. A block holds at most eight such bits,
  // so only a count below 16 can end in it, and the wide subtractions run
  // beside the four-bit comparisons.
  logic [       31:0] fail_left_r;
  logic [COUNT_W-1:0] fail_left_in;
  logic [COUNT_W-1:0] fail_base;
  logic [COUNT_W-1:0] fail_bits;
  logic               fail_in_small;
  logic               fail_base_small;
  logic               fail_limit_small;
  logic               fail_cross_before;
  logic               fail_cross;
  logic               fail_pulse;
  logic [COUNT_W-1:0] fail_over;
  logic [       31:0] fail_left_nxt;
  logic [       31:0] fail_limit;
  logic [COUNT_W-1:0] fail_lane;

  assign fail_limit = k3_ctx.lock_fail_bits;
  assign fail_left_in = COUNT_W'(fail_reload_r ? fail_limit : fail_left_r);
  assign fail_base = COUNT_W'((lk_count_reset || fail_reload_r) ? fail_limit : fail_left_r);
  assign fail_bits = lk_count_reset ? lk_unlocked_after : lk_unlocked_before;

  assign fail_limit_small = fail_limit[31:COUNT_W] == '0;
  assign fail_in_small = fail_reload_r ? fail_limit_small : (fail_left_r[31:COUNT_W] == '0);
  assign fail_base_small = (lk_count_reset || fail_reload_r) ? fail_limit_small
                                                             : (fail_left_r[31:COUNT_W] == '0);

  // a lock in the block may end a count that crossed the limit before it
  assign fail_cross_before = lk_lock_now && fail_in_small && (lk_unlocked_before >= fail_left_in);
  assign fail_cross = fail_base_small && (fail_bits >= fail_base);
  assign fail_pulse = k3_r.hdr.valid && (fail_limit != '0) && (fail_cross || fail_cross_before);
  assign fail_over = fail_bits - fail_base;

  // the wide differences are formed from the limit and the register alike,
  // and the base only picks one
  always_comb begin
    logic [31:0] from_limit;
    logic [31:0] from_left;
    from_limit = minus_small(fail_limit, fail_bits);
    from_left  = minus_small(fail_left_r, fail_bits);
    if (!fail_cross) begin
      fail_left_nxt = (lk_count_reset || fail_reload_r) ? from_limit : from_left;
    end else if (fail_limit_small && (fail_over >= COUNT_W'(fail_limit))) begin
      fail_left_nxt = 32'd1;
    end else begin
      fail_left_nxt = minus_small(fail_limit, fail_over);
    end
  end

  // the failing bit is data bit fail_left_in of its block, counted from one
  assign fail_lane = COUNT_W'(fail_left_in) - COUNT_W'(1);

  // Reset to the largest count, so a gate that no command owns cannot raise
  // a failure on a block without data before the first reload.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_left_r <= '1;
    end else if (k3_r.hdr.valid) begin
      fail_left_r <= fail_left_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: lanes back in place
  // -------------------------------------------------------------------------
  typedef struct packed {
    cblk_t              chk;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] offset;
    logic signed [4:0]  shift;
  } out_t;

  out_t k4_nxt;
  out_t k4_r;

  always_comb begin
    logic [COUNT_W-1:0] offset;
    offset                     = (k3_r.offset < COUNT_W'(LANES)) ? k3_r.offset : '0;
    k4_nxt                     = '0;
    k4_nxt.chk.hdr             = k3_r.hdr;
    k4_nxt.chk.bits            = k3_r.bits;
    k4_nxt.chk.data            = k3_r.data;
    k4_nxt.chk.checked         = lk_checked << offset;
    k4_nxt.chk.error           = lk_error << offset;
    k4_nxt.chk.ref_bits        = k3_r.bits ^ k4_nxt.chk.error;
    k4_nxt.chk.locked          = lk_locked;
    k4_nxt.chk.sync_found      = k3_r.sync_found;
    k4_nxt.chk.sync_miss       = k3_r.sync_miss;
    k4_nxt.chk.lock_loss       = lk_loss;
    k4_nxt.chk.lock_fail       = fail_pulse;
    k4_nxt.chk.lock_fail_lane  = fail_pulse ? LANE_IDX_W'(offset + fail_lane) : '0;
    k4_nxt.chk.slip            = lk_relock;
    k4_nxt.chk.slip_unresolved = lk_relock && !k3_ctx.user && !slip_found;
    if (lk_relock) begin
      k4_nxt.chk.slip_size = k3_ctx.user ? lk_user_slip : prbs_slip;
    end
    k4_nxt.count  = k3_r.count;
    k4_nxt.offset = offset;
    k4_nxt.shift  = k4_nxt.chk.slip_unresolved ? '0 : k4_nxt.chk.slip_size;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k4_r <= '0;
    end else begin
      k4_r <= k4_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 5: pattern position
  // -------------------------------------------------------------------------
  // position_r is the pattern position of the next data bit. A resolved slip
  // moves it by -s from the block after the relock.
  logic        [31:0] position_r;
  logic        [31:8] high_up_r;
  logic        [31:8] high_down_r;
  logic signed [ 5:0] step;
  logic        [ 9:0] low_sum;
  logic        [31:0] position_nxt;
  logic        [31:8] high_up_nxt;
  logic        [31:8] high_down_nxt;
  logic        [31:0] position_in;
  logic        [31:8] high_down_in;
  logic        [ 8:0] position_low;
  cblk_t              chk_nxt;

  // The position moves by the data bits less a resolved slip, a small step
  // that is formed before the add of the low byte. The high part moves by
  // at most one, and its neighbours are kept in registers beside it, so the
  // carry of the low byte only selects. The first block of a gate starts
  // from zero, and its outcome depends on the sign of the step alone, so
  // the first flag picks last and stays off the carry path.
  assign step    = 6'(k4_r.count) - 6'(k4_r.shift);
  assign low_sum = {2'b00, position_r[7:0]} + 10'(step);

  always_comb begin
    if (k4_r.chk.hdr.first) begin
      position_nxt  = 32'(step);
      high_up_nxt   = step < 0 ? 24'd0 : 24'd1;
      high_down_nxt = step < 0 ? 24'hFF_FFFE : 24'hFF_FFFF;
    end else if (low_sum[9]) begin
      position_nxt  = {high_down_r, low_sum[7:0]};
      high_up_nxt   = position_r[31:8];
      high_down_nxt = high_down_r - 1'b1;
    end else if (low_sum[8]) begin
      position_nxt  = {high_up_r, low_sum[7:0]};
      high_up_nxt   = high_up_r + 1'b1;
      high_down_nxt = position_r[31:8];
    end else begin
      position_nxt  = {position_r[31:8], low_sum[7:0]};
      high_up_nxt   = high_up_r;
      high_down_nxt = high_down_r;
    end
  end

  // output position, the borrow of the low byte picking the high part
  assign position_in  = k4_r.chk.hdr.first ? '0 : position_r;
  assign high_down_in = k4_r.chk.hdr.first ? '1 : high_down_r;
  assign position_low = {1'b0, position_in[7:0]} - 9'(k4_r.offset);

  always_comb begin
    chk_nxt          = k4_r.chk;
    chk_nxt.position = {position_low[8] ? high_down_in : position_in[31:8], position_low[7:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r  <= '0;
      high_up_r   <= 24'd1;
      high_down_r <= '1;
      o_chk       <= '0;
    end else begin
      o_chk <= chk_nxt;
      if (k4_r.chk.hdr.valid) begin
        position_r  <= position_nxt;
        high_up_r   <= high_up_nxt;
        high_down_r <= high_down_nxt;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // data lanes form one run that ends at the last valid lane
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_sync.hdr.valid
    || (((i_sync.data >> k1_nxt.offset) & ~((LANES'(1) << k1_nxt.count) - 1)) == '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    high_up_r == position_r[31:8] + 1'b1 && high_down_r == position_r[31:8] - 1'b1);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_chk.error & ~o_chk.checked) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_chk.checked & ~o_chk.data) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_chk.checked == '0) || o_chk.locked);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_chk.slip || o_chk.lock_loss || o_chk.lock_fail) || o_chk.hdr.valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_chk.slip_unresolved || o_chk.slip);

  // a lock failure falls on an unchecked data lane
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_chk.lock_fail
    || (o_chk.data[o_chk.lock_fail_lane] && !o_chk.checked[o_chk.lock_fail_lane]));

endmodule
