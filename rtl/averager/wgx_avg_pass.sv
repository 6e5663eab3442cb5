// ---------------------------------------------------------------------------
// wgx_avg_pass.sv  Pass control, bank entries and gate outcome
// ---------------------------------------------------------------------------

module wgx_avg_pass
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
  import wgx_avg_gain_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command
    input logic                     i_arm,
    input logic                     i_accumulating,
    input pattern_e                 i_pattern,
    input logic     [PERIODS_W-1:0] i_periods_last,
    input logic     [          2:0] i_phases,
    input logic     [          1:0] i_shift,

    // Registered input block
    input avg_block_t i_block,

    // Context of the first gate
    output logic [PERIOD_W-1:0] o_period,
    output logic [  GAIN_W-1:0] o_gain,

    // Pass and gate outcome
    output logic [        1:0] o_quarter,
    output logic [GATES_W-1:0] o_gates,
    output logic               o_take,
    output logic               o_all_passes,
    output logic               o_sync_fail,
    output logic               o_progress_fail,

    // Bank entries
    output logic       o_push,
    output avg_entry_t o_entry
);

  localparam int COUNTS = 2 ** COUNT_W;
  localparam logic [PERIOD_W-1:0] PERIOD_PRBS7 = PERIOD_W'(127);
  localparam logic [PERIOD_W-1:0] PERIOD_PRBS9 = PERIOD_W'(511);
  localparam logic [PERIOD_W-1:0] PERIOD_PRBS11 = PERIOD_W'(2047);

  // Context of the first gate
  logic       [ PERIOD_W-1:0] period_r;
  logic       [  LIMIT_W-1:0] sync_limit_r;
  logic       [  LIMIT_W-1:0] progress_limit_r;
  logic       [   GAIN_W-1:0] gain_r;

  // Pass state
  logic                       started_r;
  logic                       ours_r;
  logic       [   PASS_W-1:0] pass_r;
  logic       [          1:0] quarter_r;
  logic       [PERIODS_W-1:0] periods_done_r;
  logic       [    POS_W-1:0] due_r;
  logic       [ PERIOD_W-1:0] room_r;
  logic       [    POS_W-1:0] dist_r;
  logic                       engaged_r;
  logic       [  GATES_W-1:0] gates_r;
  logic                       gate_found_r;
  logic                       gate_added_r;
  logic       [  LIMIT_W-1:0] sync_run_r;
  logic       [  LIMIT_W-1:0] progress_run_r;

  // Placement of the block
  logic                       gate_ours;
  logic                       active;
  logic                       first_gate;
  logic       [ PERIOD_W-1:0] period_now;
  logic       [    POS_W-1:0] dist_now;
  logic                       tag_ok;
  logic                       take;
  logic       [  COUNT_W-1:0] avail;
  logic                       last_period;
  logic       [  COUNT_W-1:0] add_count;
  logic       [  COUNT_W-1:0] before_count;
  logic                       wrap;
  logic                       pass_end;
  logic                       all_passes;
  logic       [  COUNT_W-1:0] extra;
  logic       [   PERIOD_W:0] dist_less;
  logic       [    POS_W-1:0] dist_after;

  // Gate outcome
  logic                       found_now;
  logic                       added_now;
  logic       [  LIMIT_W-1:0] sync_run_nxt;
  logic       [  LIMIT_W-1:0] progress_run_nxt;

  // Bank entry
  logic                       push_nxt;
  avg_entry_t                 entry_nxt;
  logic                       push_r;
  avg_entry_t                 entry_r;

  // -------------------------------------------------------------------------
  // Placement
  // -------------------------------------------------------------------------
  assign first_gate = i_block.first && i_block.average && i_block.cmd_first && !started_r;
  assign gate_ours = i_block.first ? (i_block.average && (i_block.cmd_first || started_r)) : ours_r;
  assign active = i_block.valid && i_accumulating && gate_ours;

  always_comb begin
    case (i_pattern)
      PAT_PRBS7:  period_now = PERIOD_PRBS7;
      PAT_PRBS9:  period_now = PERIOD_PRBS9;
      PAT_PRBS11: period_now = PERIOD_PRBS11;
      default:    period_now = PERIOD_W'(i_block.user_len);
    endcase
  end

  // Distance from the first data lane to the position due
  always_comb begin
    if (engaged_r) begin
      dist_now = '0;
    end else if (i_block.first) begin
      dist_now = due_r;
    end else begin
      dist_now = dist_r;
    end
  end

  assign tag_ok = (i_block.pass == quarter_r);
  assign take = active && tag_ok && (dist_now < POS_W'(i_block.data_count));
  assign avail = i_block.data_count - COUNT_W'(dist_now);
  assign last_period = (periods_done_r == i_periods_last);
  assign add_count = (last_period && room_r < PERIOD_W'(avail)) ? COUNT_W'(room_r) : avail;
  assign wrap = (PERIOD_W'(add_count) >= room_r);
  assign before_count = wrap ? COUNT_W'(room_r) : add_count;
  assign pass_end = take && last_period && wrap;
  assign all_passes = pass_end && ({1'b0, pass_r} == i_phases - 3'd1);
  assign extra = avail - add_count;

  // Next room and position for every count of lanes added, formed from
  // registers alone and selected late. The tables cover every value of a
  // count, and the entries past LANES repeat the last one, so that no read
  // passes the end.
  logic [COUNTS-1:0][PERIOD_W-1:0] room_less;
  logic [COUNTS-1:0][PERIOD_W-1:0] room_wrap;
  logic [COUNTS-1:0][   POS_W-1:0] due_plus;

  always_comb begin
    logic [COUNT_W-1:0] added;
    for (int k = 0; k < COUNTS; k++) begin
      added        = (k > LANES) ? COUNT_W'(LANES) : COUNT_W'(k);
      room_less[k] = room_r - PERIOD_W'(added);
      room_wrap[k] = period_r + room_r - PERIOD_W'(added);
      due_plus[k]  = due_r + POS_W'(added);
    end
  end

  // Position of the next data lane against the one due, modulo P
  assign dist_less = {1'b0, PERIOD_W'(dist_now)} - (PERIOD_W + 1)'(i_block.data_count);
  assign dist_after = dist_less[PERIOD_W] ? POS_W'(dist_less[PERIOD_W-1:0] + period_r) :
                                            POS_W'(dist_less);

  // -------------------------------------------------------------------------
  // Bank entry
  // -------------------------------------------------------------------------
  always_comb begin
    entry_nxt          = '0;
    entry_nxt.phase    = pass_r;
    entry_nxt.start    = due_r;
    entry_nxt.first    = i_block.data_first + LANE_IDX_W'(dist_now);
    entry_nxt.n_before = before_count;
    entry_nxt.n_after  = add_count - before_count;
    entry_nxt.offs     = i_block.offs;
    push_nxt           = take;
  end

  // -------------------------------------------------------------------------
  // Gate outcome
  // -------------------------------------------------------------------------
  assign found_now = (gate_found_r && !i_block.first) || i_block.found;
  assign added_now = (gate_added_r && !i_block.first) || take;
  assign sync_run_nxt = found_now ? '0 : (sync_run_r == '1) ? sync_run_r : sync_run_r + 1'b1;
  assign progress_run_nxt = added_now ? '0 :
                            (progress_run_r == '1) ? progress_run_r : progress_run_r + 1'b1;
  assign o_sync_fail = active && i_block.last && !all_passes && (sync_limit_r != '0) &&
                       (sync_run_nxt >= sync_limit_r);
  assign o_progress_fail = active && i_block.last && !all_passes && (progress_limit_r != '0) &&
                           (progress_run_nxt >= progress_limit_r);

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r        <= 1'b0;
      ours_r           <= 1'b0;
      pass_r           <= '0;
      quarter_r        <= '0;
      periods_done_r   <= '0;
      due_r            <= '0;
      room_r           <= '0;
      dist_r           <= '0;
      engaged_r        <= 1'b0;
      gates_r          <= '0;
      gate_found_r     <= 1'b0;
      gate_added_r     <= 1'b0;
      sync_run_r       <= '0;
      progress_run_r   <= '0;
      period_r         <= '0;
      sync_limit_r     <= '0;
      progress_limit_r <= '0;
      gain_r           <= '0;
      push_r           <= 1'b0;
      entry_r          <= '0;
    end else begin
      push_r  <= push_nxt;
      entry_r <= entry_nxt;

      if (i_arm) begin
        started_r      <= 1'b0;
        ours_r         <= 1'b0;
        pass_r         <= '0;
        quarter_r      <= '0;
        periods_done_r <= '0;
        due_r          <= '0;
        dist_r         <= '0;
        engaged_r      <= 1'b0;
        gates_r        <= '0;
        sync_run_r     <= '0;
        progress_run_r <= '0;
      end

      // context of the command's first gate
      if (i_accumulating && i_block.valid && first_gate) begin
        period_r         <= period_now;
        room_r           <= period_now;
        sync_limit_r     <= i_block.sync_fail;
        progress_limit_r <= i_block.no_progress;
        gain_r           <= i_block.gain;
        started_r        <= 1'b1;
      end

      if (i_accumulating && i_block.valid && i_block.first) begin
        ours_r <= gate_ours;
        if (gate_ours) begin
          gates_r <= gates_r + 1'b1;
        end
      end

      if (active) begin
        gate_found_r <= found_now;
        gate_added_r <= added_now;

        if (take) begin
          engaged_r <= !i_block.last;
          dist_r    <= '0;
          if (wrap) begin
            due_r          <= POS_W'(add_count - COUNT_W'(room_r));
            room_r         <= room_wrap[add_count];
            periods_done_r <= periods_done_r + 1'b1;
          end else begin
            due_r  <= due_plus[add_count];
            room_r <= room_less[add_count];
          end
          if (pass_end) begin
            engaged_r      <= 1'b0;
            pass_r         <= pass_r + 1'b1;
            periods_done_r <= '0;
            due_r          <= '0;
            room_r         <= period_r;
            dist_r         <= (extra == '0) ? '0 : POS_W'(room_wrap[avail]);
            if (!all_passes) begin
              quarter_r <= quarter_r + (2'd1 << (2'd2 - i_shift));
            end
          end
        end else begin
          engaged_r <= 1'b0;
          dist_r    <= dist_after;
        end

        if (i_block.last) begin
          engaged_r      <= 1'b0;
          sync_run_r     <= sync_run_nxt;
          progress_run_r <= progress_run_nxt;
        end
      end
    end
  end

  assign o_period     = period_r;
  assign o_gain       = gain_r;
  assign o_quarter    = quarter_r;
  assign o_gates      = gates_r;
  assign o_take       = take;
  assign o_all_passes = all_passes;
  assign o_push       = push_r;
  assign o_entry      = entry_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> avail >= add_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> avail <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_accumulating && started_r |-> room_r != '0 && room_r <= period_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_accumulating && started_r |-> PERIOD_W'(due_r) + room_r == period_r);

endmodule
