// ---------------------------------------------------------------------------
// wgx_chk_align.sv  User pattern alignments and relock choice
// ---------------------------------------------------------------------------

module wgx_chk_align
  import wgx_pkg::*;
  import wgx_chk_pkg::*;
#(
    parameter int BUF_W    = 80,
    parameter int MAX_SLIP = 8,
    parameter int ALIGNS   = 2 * MAX_SLIP + 1,
    parameter int STEPS    = LANES + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // block and reference buffer
    input logic               i_valid,
    input logic [COUNT_W-1:0] i_count,
    input logic [  LANES-1:0] i_lanes,
    input logic [  LANES-1:0] i_data,
    input logic [  BUF_W-1:0] i_buf,

    // gate constants
    input logic [COUNT_W-1:0]              i_threshold4,
    input logic [COUNT_W-1:0]              i_reach4,
    input run_t [  STEPS-1:0]              i_verify_less,
    input logic [  STEPS-1:0][       15:0] i_budget_less,
    input logic [  LANES-1:0]              i_run_lane_ok,
    input logic [  LANES-1:0][COUNT_W-1:0] i_run_lane,
    input logic [  LANES-1:0][COUNT_W-1:0] i_tail_after,

    // outcome of the block
    input logic             i_relock_case,
    input logic             i_restart,
    input logic [LANES-1:0] i_restart_lane,

    // comparisons and relock choice
    output logic [ALIGNS-1:0][LANES-1:0] o_mismatch,
    output logic [ LANES-1:0]            o_zero_miss_before,
    output logic [ALIGNS-1:0][LANES-1:0] o_align_loss,
    output logic [ALIGNS-1:0][     15:0] o_align_budget,
    output logic [ LANES-1:0]            o_relock_lane,
    output logic [ALIGNS-1:0]            o_relock_win,
    output logic                         o_relock_lock
);

  localparam int ORIGIN = 2 * MAX_SLIP;

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------
  run_t [ALIGNS-1:0]              align_r;
  logic                           restarted_r;
  logic [ALIGNS-1:0][COUNT_W-1:0] align_run_r;
  logic [ALIGNS-1:0][  LANES-1:0] align_lane_r;
  run_t [ALIGNS-1:0]              align_in;
  logic [ LANES-1:0]              lane_data;

  assign lane_data = i_lanes;

  // A restart stores the runs of the alignments, at most seven bits each,
  // and the lanes at which they reach verify_len, beside the state. The next
  // block chooses between the two by a register, and looks the needs up from
  // the runs, where only the wide subtraction uses them.
  always_comb begin
    for (int s = 0; s < ALIGNS; s++) begin
      align_in[s].lane = restarted_r ? align_lane_r[s] : align_r[s].lane;
      align_in[s].need = restarted_r ? pick_run(i_verify_less, align_run_r[s]).need :
          align_r[s].need;
    end
  end

  // -------------------------------------------------------------------------
  // User alignments
  // -------------------------------------------------------------------------
  // Alignment s compares data lane j with the running reference s bits
  // earlier. Buffer bit ORIGIN is the reference of the next data bit.
  logic [ALIGNS-1:0][  LANES-1:0] mismatch;
  logic [ALIGNS-1:0][  LANES-1:0] miss_before;
  logic [ALIGNS-1:0][COUNT_W-1:0] trail_match;
  logic [ALIGNS-1:0][  LANES-1:0] align_loss;
  logic [ALIGNS-1:0][       15:0] align_budget;

  always_comb begin
    logic [LANES-1:0] past_limit;
    logic [LANES-1:0] miss_later;
    for (int s = -MAX_SLIP; s <= MAX_SLIP; s++) begin
      for (int j = 0; j < LANES; j++) begin
        mismatch[s+MAX_SLIP][j] = lane_data[j] && (i_data[j] != i_buf[ORIGIN+j-s]);
      end
      // a mismatch at or before each lane, and at or after it
      for (int j = 0; j < LANES; j++) begin
        miss_before[s+MAX_SLIP][j] = (mismatch[s+MAX_SLIP] & upto_lane(j)) != '0;
        miss_later[j]              = (mismatch[s+MAX_SLIP] & ~LANES'((1 << j) - 1)) != '0;
      end
      trail_match[s+MAX_SLIP] = count_ones(lane_data & ~miss_later);
      for (int j = 0; j < LANES; j++) begin
        // Half of the alignments compare with a second copy of the limit,
        // held as one more error, to share out its load. Synthesis would
        // join two equal registers.
        if (s < 0) begin
          past_limit[j] = mismatch[s+MAX_SLIP][j] &&
              (count_ones(mismatch[s+MAX_SLIP] & upto_lane(j)) > i_threshold4);
        end else begin
          past_limit[j] = mismatch[s+MAX_SLIP][j] &&
              (count_ones(mismatch[s+MAX_SLIP] & upto_lane(j)) >= i_reach4);
        end
      end
      align_loss[s+MAX_SLIP]   = first_lane(past_limit);
      align_budget[s+MAX_SLIP] = pick_value(i_budget_less, count_ones(mismatch[s+MAX_SLIP]));
    end
  end

  assign o_mismatch         = mismatch;
  assign o_zero_miss_before = miss_before[MAX_SLIP];
  assign o_align_loss       = align_loss;
  assign o_align_budget     = align_budget;

  // -------------------------------------------------------------------------
  // Relock over the alignments
  // -------------------------------------------------------------------------
  logic [ALIGNS-1:0][LANES-1:0] align_ready;
  logic [ LANES-1:0]            lane_any;
  logic [ LANES-1:0]            relock_lane;
  logic [ALIGNS-1:0]            relock_cand;
  logic [ALIGNS-1:0]            relock_win;
  logic                         relock_lock;

  always_comb begin
    logic [ALIGNS-1:0] ranked;
    logic [ALIGNS-1:0] ranked_win;
    lane_any = '0;
    for (int s = 0; s < ALIGNS; s++) begin
      align_ready[s] = align_in[s].lane & lane_data & ~miss_before[s];
      lane_any       = lane_any | align_ready[s];
    end
    relock_lane = first_lane(lane_any);
    for (int s = 0; s < ALIGNS; s++) begin
      relock_cand[s] = (align_ready[s] & relock_lane) != '0;
    end
    for (int k = 0; k < ALIGNS; k++) begin
      ranked[k] = relock_cand[rank_slip(k)+MAX_SLIP];
    end
    for (int k = 0; k < ALIGNS; k++) begin
      ranked_win[k] = ranked[k] && ((ranked & ALIGNS'((1 << k) - 1)) == '0);
    end
    for (int k = 0; k < ALIGNS; k++) begin
      relock_win[rank_slip(k)+MAX_SLIP] = ranked_win[k];
    end
  end

  assign relock_lock   = lane_any != '0;

  assign o_relock_lane = relock_lane;
  assign o_relock_win  = relock_win;
  assign o_relock_lock = relock_lock;

  // -------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------
  logic [ALIGNS-1:0][COUNT_W-1:0] align_restart;
  logic [ALIGNS-1:0][  LANES-1:0] align_restart_lane;
  run_t [ALIGNS-1:0]              align_search;
  run_t [ALIGNS-1:0]              align_nxt;

  // The restart lane arrives late, so the lanes at which each run reaches
  // verify_len are compared for every lane the restart can fall on, and the
  // restart lane only picks one of them.
  always_comb begin
    logic [COUNT_W-1:0] kept;
    logic [  LANES-1:0] kept_lane;
    logic [  LANES-1:0] zero_lane;
    for (int j = 0; j < LANES; j++) begin
      zero_lane[j] = i_run_lane_ok[j] && (i_run_lane[j] == '0);
    end
    for (int s = 0; s < ALIGNS; s++) begin
      align_restart[s]      = '0;
      align_restart_lane[s] = (i_restart_lane == '0) ? zero_lane : '0;
      for (int b = 0; b < LANES; b++) begin
        kept = (trail_match[s] < i_tail_after[b]) ? trail_match[s] : i_tail_after[b];
        for (int j = 0; j < LANES; j++) begin
          kept_lane[j] = i_run_lane_ok[j] && (kept == i_run_lane[j]);
        end
        if (i_restart_lane[b]) begin
          align_restart[s]      = align_restart[s] | kept;
          align_restart_lane[s] = align_restart_lane[s] | kept_lane;
        end
      end
      if (mismatch[s] != '0) begin
        align_search[s] = pick_run(i_verify_less, trail_match[s]);
      end else begin
        align_search[s] = make_run(align_in[s].need - 16'(i_count));
      end
    end
  end

  // A relock without a lock moves the alignments on. After a restart the
  // next block takes the stored runs and lanes instead, so the late restart
  // selects none of these bits.
  always_comb begin
    for (int s = 0; s < ALIGNS; s++) begin
      align_nxt[s] = align_in[s];
      if (i_relock_case && !relock_lock) begin
        align_nxt[s] = align_search[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_r      <= '0;
      restarted_r  <= 1'b0;
      align_run_r  <= '0;
      align_lane_r <= '0;
    end else if (i_valid) begin
      align_r      <= align_nxt;
      restarted_r  <= i_restart;
      align_run_r  <= align_restart;
      align_lane_r <= align_restart_lane;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (relock_win & (relock_win - 1'b1)) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_valid || (i_restart_lane & (i_restart_lane - 1'b1)) == '0);

endmodule
