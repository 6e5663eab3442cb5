// ---------------------------------------------------------------------------
// wgx_chk_lock.sv  Checker lock, loss-of-lock and relock per block
// ---------------------------------------------------------------------------

module wgx_chk_lock
  import wgx_pkg::*;
  import wgx_chk_pkg::*;
#(
    parameter int HIST_W  = 39,
    parameter int CHUNK_W = 16,
    parameter int BUF_W   = 80
) (
    input logic i_clk,
    input logic i_rst_n,

    // block, lanes packed to the data bits
    input logic               i_valid,
    input logic               i_first,
    input logic               i_next_first,
    input logic [COUNT_W-1:0] i_count,
    input logic [  LANES-1:0] i_lanes,
    input logic [  LANES-1:0] i_data,

    // context of the block's gate
    input logic        i_user,
    input logic [15:0] i_slip_window,

    // bit count and context of the next block
    input logic     [COUNT_W-1:0] i_next_count,
    input pattern_e               i_next_pattern,
    input logic     [       15:0] i_next_verify_len,
    input logic     [       15:0] i_next_slip_window,
    input logic     [       15:0] i_next_slip_threshold,

    // PRBS summaries
    input logic [HIST_W+LANES-1:0]              i_rx_window,
    input logic [       LANES-1:0]              i_inc,
    input logic [       LANES-1:0][COUNT_W-1:0] i_inc_count,
    input logic [     COUNT_W-1:0]              i_first_reset,
    input logic [         LANES:0][COUNT_W-1:0] i_run_after,
    input logic [       LANES-1:0][  LANES-1:0] i_cand_ref,
    input logic [       LANES-1:0][  LANES-1:0] i_cand_err,
    input logic [       LANES-1:0][COUNT_W-1:0] i_cand_loss,
    input logic [       LANES-1:0][COUNT_W-1:0] i_cand_err_count,

    // user pattern stream
    input  logic               i_chunk_valid,
    input  logic [CHUNK_W-1:0] i_chunk,
    output logic               o_chunk_take,

    // results
    output logic        [         LANES-1:0] o_checked,
    output logic        [         LANES-1:0] o_error,
    output logic                             o_locked,
    output logic                             o_lock_loss,
    output logic                             o_lock_now,
    output logic        [    LANE_IDX_W-1:0] o_lock_lane,
    output logic                             o_relock,
    output logic signed [               4:0] o_user_slip,
    output logic        [HIST_W+2*LANES-1:0] o_old_ref,
    output logic        [  HIST_W+LANES-1:0] o_rx_window,
    output logic                             o_count_reset,
    output logic        [       COUNT_W-1:0] o_unlocked_before,
    output logic        [       COUNT_W-1:0] o_unlocked_after
);

  localparam int PATTERNS = 6;
  localparam int MAX_SLIP = 8;
  localparam int ALIGNS = 2 * MAX_SLIP + 1;
  localparam int OLD_W = HIST_W + 2 * LANES;
  localparam int FILL_W = $clog2(BUF_W + 1);
  localparam int ORIGIN = 2 * MAX_SLIP;
  localparam int STEPS = LANES + 1;

  typedef enum logic [1:0] {
    MODE_SEARCH = 2'd0,
    MODE_LOCKED = 2'd1,
    MODE_RELOCK = 2'd2
  } mode_e;

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------
  mode_e                             mode_r;
  run_t                              need_r;
  logic                              need_restarted_r;
  logic  [ COUNT_W-1:0]              need_run_r;
  logic  [        15:0]              win_left_r;
  logic  [        15:0]              budget_r;
  logic  [  HIST_W-1:0]              ref_r;
  logic  [   BUF_W-1:0]              ref_buf;
  logic  [  FILL_W-1:0]              ref_fill;

  logic                              first_blk;
  mode_e                             mode_in;
  run_t                              need_in;
  logic  [   LANES-1:0]              lane_data;
  logic  [   LANES-1:0]              received;
  logic  [PATTERNS-1:0]              pattern_mark;
  logic  [ COUNT_W-1:0]              threshold4;
  logic  [ COUNT_W-1:0]              reach4;

  // Gate constants, verify_len less 0 to 8 bits, slip_threshold less 0 to 8
  // errors, and slip_window less the bits after each lane
  run_t  [   STEPS-1:0]              verify_less;
  logic  [   LANES-1:0]              run_lane_ok;
  logic  [   LANES-1:0][COUNT_W-1:0] run_lane;
  logic  [   STEPS-1:0][       15:0] budget_less;
  logic  [   LANES-1:0][       15:0] window_after;
  logic  [   LANES-1:0][COUNT_W-1:0] tail_after;

  assign first_blk = i_valid && i_first;
  assign mode_in   = mode_r;
  assign received  = i_rx_window[HIST_W+:LANES];

  // The constants of each block are formed a cycle ahead from the context
  // and bit count of the next block, so the lock decision reads them from
  // registers. A run of run_lane[j] bits reaches verify_len at lane j of the
  // next block.
  logic [LANES-1:0][COUNT_W-1:0] next_tail;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      next_tail[a] = i_next_count - COUNT_W'(a) - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold4   <= '0;
      reach4       <= '0;
      pattern_mark <= '0;
      verify_less  <= '0;
      budget_less  <= '0;
      run_lane_ok  <= '0;
      run_lane     <= '0;
      tail_after   <= '0;
      window_after <= '0;
    end else begin
      threshold4 <= limit4(i_next_slip_threshold);
      for (int p = 0; p < PATTERNS; p++) begin
        pattern_mark[p] <= (i_next_pattern == pattern_e'(p))
                        || ((p == 0) && (i_next_pattern > PAT_PRBS31));
      end
      reach4 <= (i_next_slip_threshold >= 16'(LANES)) ? '1 : COUNT_W'(i_next_slip_threshold + 1'b1);
      for (int k = 0; k < STEPS; k++) begin
        verify_less[k] <= make_run(i_next_verify_len - 16'(k));
        budget_less[k] <= i_next_slip_threshold - 16'(k);
      end
      for (int j = 0; j < LANES; j++) begin
        run_lane_ok[j] <= i_next_verify_len <= 16'(j + LANES);
        run_lane[j]    <= COUNT_W'(i_next_verify_len - 16'(j + 1));
      end
      for (int a = 0; a < LANES; a++) begin
        tail_after[a]   <= next_tail[a];
        window_after[a] <= i_next_slip_window - 16'(next_tail[a]);
      end
    end
  end

  // After a restart the need of the PRBS run, like those of the alignments,
  // comes from the stored run.
  always_comb begin
    need_in = need_r;
    if (need_restarted_r) begin
      need_in.need = pick_run(verify_less, need_run_r).need;
    end
    if (first_blk) begin
      need_in = verify_less[0];
    end
  end

  assign lane_data = i_lanes;

  // -------------------------------------------------------------------------
  // PRBS reference
  // -------------------------------------------------------------------------
  // The old reference is kept past the block by eight bits for the slip
  // comparison of a relock.
  logic [PATTERNS-1:0][OLD_W-1:0] old_all;
  logic [   OLD_W-1:0]            old_ref;
  logic [   LANES-1:0]            ref_prbs;

  always_comb begin
    logic [OLD_W-1:0] x;
    for (int p = 0; p < PATTERNS; p++) begin
      x = OLD_W'(ref_r);
      for (int k = 0; k < 2 * LANES; k++) begin
        x[HIST_W+k] = x[HIST_W+k-prbs_degree(p)] ^ x[HIST_W+k-prbs_tap(p)];
      end
      old_all[p] = x;
    end
  end

  always_comb begin
    old_ref = '0;
    for (int p = 0; p < PATTERNS; p++) begin
      old_ref = old_ref | (pattern_mark[p] ? old_all[p] : '0);
    end
  end

  assign ref_prbs = old_ref[HIST_W+:LANES];

  // -------------------------------------------------------------------------
  // User alignments
  // -------------------------------------------------------------------------
  // comparisons and relock choice of u_align
  logic [ ALIGNS-1:0][LANES-1:0] mismatch;
  logic [  LANES-1:0]            zero_miss_before;
  logic [ ALIGNS-1:0][LANES-1:0] align_loss;
  logic [ ALIGNS-1:0][     15:0] align_budget;
  logic [  LANES-1:0]            relock_lane;
  logic [ ALIGNS-1:0]            relock_win;
  logic                          relock_lock;

  // -------------------------------------------------------------------------
  // Locked: loss-of-lock windows
  // -------------------------------------------------------------------------
  // Lanes before win_lanes close the current window against budget_r, and
  // the later lanes open the next one against slip_threshold.
  logic [  LANES-1:0]            err_locked;
  logic                          win_small;
  logic [COUNT_W-1:0]            win_lanes;
  logic [COUNT_W-1:0]            budget4;
  logic [  LANES-1:0]            in_next;
  logic [  LANES-1:0]            over;
  logic [  LANES-1:0]            lk_lane;
  logic                          lk_loss;
  logic                          crossing;
  logic [COUNT_W-1:0]            err_total;
  logic [COUNT_W-1:0]            err_next;
  logic [       15:0]            lk_win_nxt;
  logic [       15:0]            lk_budget_nxt;

  assign err_locked = i_user ? mismatch[MAX_SLIP] : ((received ^ ref_prbs) & lane_data);
  assign win_small  = win_left_r <= 16'(LANES);
  assign win_lanes  = COUNT_W'(win_left_r);
  assign budget4    = limit4(budget_r);

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      in_next[j] = win_small && (COUNT_W'(j) >= win_lanes);
    end
    for (int j = 0; j < LANES; j++) begin
      if (in_next[j]) begin
        over[j] = err_locked[j] && (count_ones(err_locked & in_next & upto_lane(j)) > threshold4);
      end else begin
        over[j] = err_locked[j] && (count_ones(err_locked & upto_lane(j)) > budget4);
      end
    end
    err_total = count_ones(err_locked);
    err_next  = count_ones(err_locked & in_next);
  end

  assign lk_lane  = first_lane(over);
  assign lk_loss  = |over;
  assign crossing = win_small && (i_count >= win_lanes);

  always_comb begin
    if (crossing) begin
      lk_win_nxt    = i_slip_window - 16'(i_count - win_lanes);
      lk_budget_nxt = pick_value(budget_less, err_next);
    end else begin
      lk_win_nxt    = win_left_r - 16'(i_count);
      lk_budget_nxt = budget_r - 16'(err_total);
    end
  end

  // -------------------------------------------------------------------------
  // Search and relock: lock decision
  // -------------------------------------------------------------------------
  logic [LANES-1:0] prbs_hit;
  logic [LANES-1:0] prbs_lane;
  logic [LANES-1:0] prbs_loss;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      prbs_hit[j] = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        prbs_hit[j] = prbs_hit[j] || (need_in.lane[k] && (i_inc_count[j] == COUNT_W'(k + 1)));
      end
      prbs_hit[j] = prbs_hit[j] && i_inc[j] && (COUNT_W'(j) < i_first_reset);
    end
    prbs_lane = first_lane(prbs_hit);
    prbs_loss = '0;
    for (int a = 0; a < LANES; a++) begin
      prbs_loss = prbs_loss | (prbs_lane[a] ? lane_mark(i_cand_loss[a]) : '0);
    end
  end

  // user pattern, first verification at alignment zero
  logic [LANES-1:0] verify_lane;
  logic             verify_lock;
  logic             verify_fail;

  assign verify_lane = need_in.lane & lane_data & ~zero_miss_before;
  assign verify_lock = verify_lane != '0;
  assign verify_fail = !verify_lock && (mismatch[MAX_SLIP] != '0);

  // -------------------------------------------------------------------------
  // Block outcome
  // -------------------------------------------------------------------------
  logic                    prbs_case;
  logic                    verify_case;
  logic                    relock_case;
  logic                    locked_case;
  logic                    lock_now;
  logic        [LANES-1:0] lock_lane;
  logic        [LANES-1:0] lock_row;
  logic        [LANES-1:0] lock_loss;
  logic        [     15:0] lock_budget;
  logic                    lock_lost_now;
  logic                    restart;
  logic        [LANES-1:0] restart_lane;
  logic        [LANES-1:0] checked;
  logic signed [      4:0] slip_now;

  // Data lanes are clear in a block that is not valid, so the cases need no
  // valid term of their own.
  assign prbs_case   = !i_user && (mode_in != MODE_LOCKED);
  assign verify_case = i_user && (mode_in == MODE_SEARCH);
  assign relock_case = i_user && (mode_in == MODE_RELOCK);
  assign locked_case = mode_in == MODE_LOCKED;

  always_comb begin
    lock_now    = 1'b0;
    lock_lane   = '0;
    lock_row    = '0;
    lock_loss   = '0;
    lock_budget = '0;
    slip_now    = '0;
    if (prbs_case) begin
      lock_now  = prbs_hit != '0;
      lock_lane = prbs_lane;
      lock_loss = prbs_loss;
      for (int a = 0; a < LANES; a++) begin
        if (prbs_lane[a]) begin
          lock_row    = lock_row | i_cand_err[a];
          lock_budget = lock_budget | pick_value(budget_less, i_cand_err_count[a]);
        end
      end
    end
    if (verify_case) begin
      lock_now    = verify_lock;
      lock_lane   = verify_lane;
      lock_row    = mismatch[MAX_SLIP];
      lock_loss   = align_loss[MAX_SLIP];
      lock_budget = align_budget[MAX_SLIP];
    end
    if (relock_case) begin
      lock_now  = relock_lock;
      lock_lane = relock_lane;
      for (int s = 0; s < ALIGNS; s++) begin
        if (relock_win[s]) begin
          lock_row    = lock_row | mismatch[s];
          lock_loss   = lock_loss | align_loss[s];
          lock_budget = lock_budget | align_budget[s];
          slip_now    = slip_now | 5'(s - MAX_SLIP);
        end
      end
    end
    if (!lock_now) begin
      lock_loss = '0;
    end
  end

  assign lock_lost_now = locked_case ? lk_loss : (lock_loss != '0);

  // lanes checked in this block, and where a search restarts
  always_comb begin
    checked      = '0;
    restart      = 1'b0;
    restart_lane = '0;
    if (locked_case) begin
      checked      = lane_data & ~after_lane(lk_lane);
      restart      = lk_loss;
      restart_lane = lk_lane;
    end else if (lock_now) begin
      checked      = lane_data & after_lane(lock_lane) & ~after_lane(lock_loss);
      restart      = lock_loss != '0;
      restart_lane = lock_loss;
    end else if (verify_case && verify_fail) begin
      restart      = 1'b1;
      restart_lane = first_lane(mismatch[MAX_SLIP]);
    end
  end

  // -------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------
  // Every candidate value is formed from registers and data before the late
  // lock and restart lanes pick one of them.
  logic  [COUNT_W-1:0] need_restart;
  logic  [  LANES-1:0] need_restart_lane;
  run_t                need_search;
  mode_e               mode_nxt;
  run_t                need_nxt;
  logic  [       15:0] win_left_nxt;
  logic  [       15:0] budget_nxt;
  logic  [ HIST_W-1:0] ref_nxt;

  always_comb begin
    need_restart      = '0;
    need_restart_lane = '0;
    for (int j = 0; j < LANES; j++) begin
      if (restart_lane == '0) begin
        need_restart_lane[j] = run_lane_ok[j] && (run_lane[j] == '0);
      end
    end
    for (int b = 0; b < LANES; b++) begin
      if (restart_lane[b]) begin
        need_restart = need_restart | i_run_after[b+1];
        for (int j = 0; j < LANES; j++) begin
          need_restart_lane[j] = need_restart_lane[j] ||
              (run_lane_ok[j] && (i_run_after[b+1] == run_lane[j]));
        end
      end
    end
    if (!i_user && (i_first_reset < COUNT_W'(LANES))) begin
      need_search = pick_run(verify_less, i_run_after[0]);
    end else if (!i_user) begin
      need_search = make_run(need_in.need - 16'(i_inc_count[LANES-1]));
    end else begin
      need_search = make_run(need_in.need - 16'(i_count));
    end
  end

  always_comb begin
    logic [HIST_W+LANES-1:0] seq;
    logic [       LANES-1:0] cand;
    mode_nxt     = mode_in;
    need_nxt     = need_in;
    win_left_nxt = win_left_r;
    budget_nxt   = budget_r;

    if (restart) begin
      mode_nxt = MODE_RELOCK;
      need_nxt.lane = need_restart_lane;
    end else if (lock_now) begin
      mode_nxt = MODE_LOCKED;
    end else if (!i_user || (mode_in == MODE_SEARCH)) begin
      if (mode_in != MODE_LOCKED) begin
        need_nxt = need_search;
      end
    end

    // The window and budget are read only while locked, and every lock
    // loads them, so they ignore the late restart. A restart leaves them
    // unused until the next lock.
    if (lock_now) begin
      win_left_nxt = '0;
      for (int a = 0; a < LANES; a++) begin
        win_left_nxt = win_left_nxt | (lock_lane[a] ? window_after[a] : '0);
      end
      budget_nxt = lock_budget;
    end else if (mode_in == MODE_LOCKED) begin
      win_left_nxt = lk_win_nxt;
      budget_nxt   = lk_budget_nxt;
    end

    // the reference runs on, or restarts from the received bits at a lock
    cand = '0;
    for (int a = 0; a < LANES; a++) begin
      cand = cand | (prbs_lane[a] ? i_cand_ref[a] : '0);
    end
    if (lock_now && !i_user) begin
      seq = {cand, i_rx_window[HIST_W-1:0]};
    end else begin
      seq = old_ref[HIST_W+LANES-1:0];
    end
    ref_nxt = HIST_W'(seq >> i_count);
  end

  // -------------------------------------------------------------------------
  // User alignments and relock
  // -------------------------------------------------------------------------
  wgx_chk_align #(
      .BUF_W   (BUF_W),
      .MAX_SLIP(MAX_SLIP)
  ) u_align (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (i_valid),
      .i_count           (i_count),
      .i_lanes           (lane_data),
      .i_data            (i_data),
      .i_buf             (ref_buf),
      .i_threshold4      (threshold4),
      .i_reach4          (reach4),
      .i_verify_less     (verify_less),
      .i_budget_less     (budget_less),
      .i_run_lane_ok     (run_lane_ok),
      .i_run_lane        (run_lane),
      .i_tail_after      (tail_after),
      .i_relock_case     (relock_case),
      .i_restart         (restart),
      .i_restart_lane    (restart_lane),
      .o_mismatch        (mismatch),
      .o_zero_miss_before(zero_miss_before),
      .o_align_loss      (align_loss),
      .o_align_budget    (align_budget),
      .o_relock_lane     (relock_lane),
      .o_relock_win      (relock_win),
      .o_relock_lock     (relock_lock)
  );

  // -------------------------------------------------------------------------
  // Reference buffer
  // -------------------------------------------------------------------------
  logic [ALIGNS-1:0] slice_sel;

  always_comb begin
    for (int s = 0; s < ALIGNS; s++) begin
      slice_sel[s] = (relock_case && relock_lock) ? relock_win[s] : (s == MAX_SLIP);
    end
  end

  wgx_chk_refbuf #(
      .CHUNK_W (CHUNK_W),
      .BUF_W   (BUF_W),
      .MAX_SLIP(MAX_SLIP)
  ) u_refbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_first      (first_blk),
      .i_count      (i_count),
      .i_next_first (i_next_first),
      .i_next_count (i_next_count),
      .i_chunk_valid(i_chunk_valid),
      .i_chunk      (i_chunk),
      .o_chunk_take (o_chunk_take),
      .i_slice      (slice_sel),
      .o_buf        (ref_buf),
      .o_fill       (ref_fill)
  );

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r           <= MODE_SEARCH;
      need_r           <= '0;
      need_restarted_r <= 1'b0;
      need_run_r       <= '0;
      win_left_r       <= '0;
      budget_r         <= '0;
      ref_r            <= '0;
    end else begin
      // the mode is that of the next block, which starts a search when it
      // opens a gate
      if (i_next_first) begin
        mode_r <= MODE_SEARCH;
      end else if (i_valid) begin
        mode_r <= mode_nxt;
      end
      if (i_valid) begin
        need_r           <= need_nxt;
        need_restarted_r <= restart;
        need_run_r       <= need_restart;
        win_left_r       <= win_left_nxt;
        budget_r         <= budget_nxt;
        ref_r            <= ref_nxt;
      end
    end
  end

  // The bits after a loss are counted from the loss lane of each case, not
  // from the restart lane, which drives the wide restart selects.
  logic [COUNT_W-1:0] tail_locked;
  logic [COUNT_W-1:0] tail_lock;

  assign tail_locked = i_count - lane_index(lk_lane) - COUNT_W'(1);
  assign tail_lock   = i_count - lane_index(lock_loss) - COUNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_checked         <= '0;
      o_error           <= '0;
      o_locked          <= 1'b0;
      o_lock_loss       <= 1'b0;
      o_lock_now        <= 1'b0;
      o_lock_lane       <= '0;
      o_relock          <= 1'b0;
      o_user_slip       <= '0;
      o_old_ref         <= '0;
      o_rx_window       <= '0;
      o_count_reset     <= 1'b0;
      o_unlocked_before <= '0;
      o_unlocked_after  <= '0;
    end else begin
      o_checked   <= checked;
      o_error     <= checked & (locked_case ? err_locked : lock_row);
      o_locked    <= (i_valid && locked_case) || lock_now;
      o_lock_loss <= lock_lost_now;
      o_lock_now  <= lock_now;
      o_lock_lane <= LANE_IDX_W'(lane_index(lock_lane));
      o_relock    <= lock_now && (mode_in == MODE_RELOCK);
      o_user_slip <= slip_now;
      o_old_ref   <= old_ref;
      o_rx_window <= i_rx_window;
      if (i_valid && locked_case) begin
        o_count_reset     <= 1'b1;
        o_unlocked_before <= '0;
        o_unlocked_after  <= lock_lost_now ? tail_locked : '0;
      end else if (lock_now) begin
        o_count_reset     <= 1'b1;
        o_unlocked_before <= lane_index(lock_lane) + COUNT_W'(1);
        o_unlocked_after  <= lock_lost_now ? tail_lock : '0;
      end else begin
        o_count_reset     <= 1'b0;
        o_unlocked_before <= i_valid ? i_count : '0;
        o_unlocked_after  <= '0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // A PRBS lock is never taken on the lock-up state of the generator.
  logic [30:0] lock_state;

  assign lock_state = 31'(i_rx_window >> (6'(HIST_W - 31) + 6'(lane_index(prbs_lane))));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lock_now && !i_user) || (|lock_state));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lock_now && !i_user) || ((i_inc & prbs_lane) != '0));

  // a clean run of verify_len predictions always declares the lock
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && prbs_case && (i_first_reset == COUNT_W'(LANES))
      && (need_in.need <= 16'(i_inc_count[LANES-1]))) || lock_now);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && !i_first && (mode_r == MODE_LOCKED)) || (win_left_r != '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && i_user && (i_count != '0)) || (ref_fill >= FILL_W'(2 * ORIGIN)));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lock_lane & (lock_lane - 1'b1)) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && !i_first) || (mode_r != MODE_LOCKED) || !lock_now);

endmodule
