// ---------------------------------------------------------------------------
// wgx_cmd_primary.sv  Primary engine, measure and average
// ---------------------------------------------------------------------------

module wgx_cmd_primary
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dispatcher
    input logic  i_arm,
    input desc_t i_desc,
    input logic  i_rise,
    input logic  i_index,
    input logic  i_abort,

    // Setup
    input  logic      [7:0] i_sync_fail_gates,
    input  logic      [7:0] i_lock_fail_gates,
    input  pattern_e        i_default_pattern,
    input  target_e         i_default_target,
    input  logic            i_default_eq_adapt,
    input  det_mode_e       i_default_det_mode,
    input  logic            i_commit_pending,
    output logic            o_commit,

    // Statistics
    input  logic                i_meas_done,
    input  np_tap_t       [1:0] i_np_taps,
    input  gate_summary_t       i_gate_summary,
    output logic                o_count_stop,

    // Checker output and the context of its gate
    input logic i_chk_valid,
    input logic i_chk_first,
    input logic i_chk_tag,
    input logic i_chk_lock_fail,
    input logic i_chk_measure,
    input logic i_chk_measure_tag,

    // Averager and its DMA client
    output eng_cmd_t                  o_cmd,
    input  eng_rsp_t                  i_rsp,
    input  logic     [AXI_ADDR_W-1:0] i_window_base,
    input  logic                      i_data_open,
    input  logic                      i_data_error,
    input  logic     [          31:0] i_data_bytes,

    // Gate context
    output logic                  o_ctx_measure,
    output logic                  o_ctx_average,
    output logic                  o_ctx_first,
    output pattern_e              o_ctx_pattern,
    output target_e               o_ctx_target,
    output logic                  o_ctx_eq_adapt,
    output det_mode_e             o_ctx_det_mode,
    output logic      [CNT_W-1:0] o_ctx_bits,
    output eng_gate_t             o_gate,

    // Record
    output logic                     o_busy,
    output logic                     o_free,
    output logic                     o_end,
    output logic                     o_rec_ready,
    input  logic                     i_rec_grant,
    output status_e                  o_rec_status,
    output logic                     o_rec_counters,
    output logic    [           3:0] o_rec_flags,
    output logic    [AXI_ADDR_W-1:0] o_rec_address,
    output logic    [          31:0] o_rec_length,
    output result_t                  o_rec_result
);

  localparam int RUN_W = 8;
  localparam int INFLIGHT_W = 8;
  // Cycles from the end of a measure to its record, covering the stop pulse
  // register and the four cycles statistics needs to settle its counters.
  localparam int SETTLE_CYCLES = 5;
  // Cycles from a block at the checker output to its increment in
  // statistics, the cycle in which statistics gives the exact stop.
  localparam int COUNT_LATENCY = ERR_LATENCY + 5;
  localparam int RESULT_MODE = 0;
  localparam int RESULT_TAPS = 1;

  typedef enum logic [2:0] {
    PRI_IDLE,
    PRI_ARMED,
    PRI_ACTIVE,
    PRI_SETTLE,
    PRI_RECORD
  } pri_state_e;

  // -------------------------------------------------------------------------
  // Declarations
  // -------------------------------------------------------------------------
  pri_state_e                     state_r;
  logic                           average_r;
  desc_t                          desc_r;
  logic                           tag_r;
  logic                           arm_r;
  logic          [     CNT_W-1:0] bits_r;
  status_e                        status_r;
  logic                           counters_r;
  logic          [AXI_ADDR_W-1:0] address_r;
  logic                           started_r;
  logic                           index_seen_r;
  logic          [           2:0] settle_r;
  logic          [     RUN_W-1:0] sync_run_r;
  logic          [     RUN_W-1:0] lock_run_r;
  logic          [     RUN_W-1:0] sync_limit_r;
  logic          [     RUN_W-1:0] lock_limit_r;
  logic          [INFLIGHT_W-1:0] inflight_r;
  logic          [INFLIGHT_W-1:0] skip_r;
  logic                           count_stop_r;

  logic                           ctx_measure_r;
  logic                           ctx_average_r;
  logic                           ctx_first_r;
  pattern_e                       ctx_pattern_r;
  target_e                        ctx_target_r;
  logic                           ctx_eq_adapt_r;
  det_mode_e                      ctx_det_mode_r;
  logic          [     CNT_W-1:0] ctx_bits_r;
  logic                           ctx_tag_r;

  desc_head_t                     arm_head;
  desc_head_t                     head;
  desc_channel_t                  chan;

  assign arm_head = desc_head_t'(i_desc[0]);
  assign head     = desc_head_t'(desc_r[0]);
  assign chan     = desc_channel_t'(desc_r[1]);

  // -------------------------------------------------------------------------
  // Start and end conditions
  // -------------------------------------------------------------------------
  logic start;
  logic summary_use;
  logic sync_fail;
  logic lock_fail;
  logic lock_fail_bits;
  logic end_now;
  logic rise_measured;
  logic rise_average;
  logic unit_run;
  logic abort_seen;
  logic abort_pulse;
  logic aborting;
  logic unit_done;
  logic unit_end;

  assign start = (state_r == PRI_ARMED) && i_rise && !i_abort && !abort_seen && !aborting &&
                 (!head.wait_index || index_seen_r);

  // Measure. A gate without a mark is a sync miss only, so it leaves the run
  // of gates without lock as it is.
  assign summary_use = !average_r && i_gate_summary.valid && (skip_r == '0) &&
                       (state_r == PRI_ACTIVE);
  assign sync_fail = summary_use && !i_gate_summary.sync_found && (sync_limit_r != '0) &&
                     (sync_run_r + 1'b1 >= sync_limit_r);
  assign lock_fail = lock_fail_bits ||
                     (summary_use && i_gate_summary.sync_found && !i_gate_summary.locked &&
                      (lock_limit_r != '0) && (lock_run_r + 1'b1 >= lock_limit_r));
  assign end_now = !average_r && (state_r == PRI_ACTIVE) &&
                   (i_meas_done || sync_fail || lock_fail || i_abort);
  assign rise_measured = !average_r && i_rise && (start || (state_r == PRI_ACTIVE && !end_now));

  // Average. The averager decides its end, and an abort reaches it one cycle
  // after arm at the earliest.
  assign unit_run = average_r && (state_r == PRI_ARMED || state_r == PRI_ACTIVE);
  assign rise_average = average_r && i_rise &&
                        (start || (state_r == PRI_ACTIVE && !aborting && !abort_seen &&
                                   !i_rsp.done));

  assign o_commit = start && head.commit_setup && i_commit_pending;

  // -------------------------------------------------------------------------
  // Averager handshake
  // -------------------------------------------------------------------------
  status_e unit_status;
  result_t unit_result;
  result_t measure_result;

  wgx_cmd_handshake u_handshake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_arm        (i_arm),
      .i_run        (unit_run),
      .i_cmd_arm    (arm_r),
      .i_abort      (i_abort),
      .i_unit_status(i_rsp.status),
      .i_unit_done  (i_rsp.done),
      .i_unit_flags (i_rsp.flags),
      .i_unit_result(i_rsp.result),
      .i_data_open  (i_data_open),
      .i_data_error (i_data_error),
      .i_data_bytes (i_data_bytes),
      .o_abort_seen (abort_seen),
      .o_abort_pulse(abort_pulse),
      .o_aborting   (aborting),
      .o_unit_done  (unit_done),
      .o_end        (unit_end),
      .o_status     (unit_status),
      .o_flags      (o_rec_flags),
      .o_length     (o_rec_length),
      .o_result     (unit_result)
  );

  // -------------------------------------------------------------------------
  // Measure results
  // -------------------------------------------------------------------------
  // The predictor taps are taken in the cycle the measure ends. Later gates
  // may load or adapt them before the record goes out.
  np_tap_t [1:0] end_taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_taps_r <= '0;
    end else if (!average_r && o_end) begin
      end_taps_r <= i_np_taps;
    end
  end

  always_comb begin
    measure_result = '0;
    measure_result[RESULT_MODE][0] = chan.det_mode;
    measure_result[RESULT_TAPS][NP_TAP_W-1:0] = end_taps_r[0];
    measure_result[RESULT_TAPS][16+:NP_TAP_W] = end_taps_r[1];
  end

  assign o_rec_result = average_r ? unit_result : measure_result;

  // -------------------------------------------------------------------------
  // Command state
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= PRI_IDLE;
      average_r    <= 1'b0;
      desc_r       <= '0;
      tag_r        <= 1'b0;
      arm_r        <= 1'b0;
      bits_r       <= '0;
      status_r     <= ST_DONE;
      counters_r   <= 1'b0;
      address_r    <= '0;
      started_r    <= 1'b0;
      index_seen_r <= 1'b0;
      settle_r     <= '0;
      sync_run_r   <= '0;
      lock_run_r   <= '0;
      sync_limit_r <= '0;
      lock_limit_r <= '0;
      count_stop_r <= 1'b0;
    end else begin
      arm_r        <= 1'b0;
      started_r    <= start;
      count_stop_r <= 1'b0;

      // Limits are taken after a commit at the first gate has landed
      if (started_r) begin
        sync_limit_r <= i_sync_fail_gates;
        lock_limit_r <= i_lock_fail_gates;
      end

      if (unit_done) begin
        state_r    <= PRI_RECORD;
        counters_r <= 1'b0;
      end

      case (state_r)
        PRI_IDLE: begin
          if (i_arm) begin
            state_r      <= PRI_ARMED;
            average_r    <= (arm_head.opcode == OP_AVERAGE);
            arm_r        <= (arm_head.opcode == OP_AVERAGE);
            desc_r       <= i_desc;
            tag_r        <= !tag_r;
            bits_r       <= {i_desc[3][CNT_W-33:0], i_desc[2]};
            counters_r   <= 1'b0;
            index_seen_r <= 1'b0;
            address_r    <= '0;
            if (arm_head.opcode == OP_AVERAGE) begin
              address_r <= i_window_base + AXI_ADDR_W'({i_desc[4][31:8], 8'h00});
            end
          end
        end
        PRI_ARMED: begin
          index_seen_r <= index_seen_r || i_index;
          if (!average_r && i_abort) begin
            state_r  <= PRI_RECORD;
            status_r <= ST_ABORTED;
          end else if (start && !unit_done) begin
            state_r    <= PRI_ACTIVE;
            counters_r <= !average_r;
            sync_run_r <= '0;
            lock_run_r <= '0;
          end
        end
        PRI_ACTIVE: begin
          if (summary_use) begin
            sync_run_r <= i_gate_summary.sync_found ? '0 : sync_run_r + 1'b1;
            if (i_gate_summary.sync_found) begin
              lock_run_r <= i_gate_summary.locked ? '0 : lock_run_r + 1'b1;
            end
          end
          // An end met in the cycle of an abort keeps its own status
          if (end_now) begin
            state_r      <= PRI_SETTLE;
            settle_r     <= 3'(SETTLE_CYCLES);
            count_stop_r <= !i_meas_done;
            if (i_meas_done) begin
              status_r <= ST_DONE;
            end else if (sync_fail) begin
              status_r <= ST_SYNC_FAIL;
            end else if (lock_fail) begin
              status_r <= ST_LOCK_FAIL;
            end else begin
              status_r <= ST_ABORTED;
            end
          end
        end
        PRI_SETTLE: begin
          settle_r <= settle_r - 1'b1;
          if (settle_r == 3'd1) begin
            state_r <= PRI_RECORD;
          end
        end
        PRI_RECORD: begin
          if (i_rec_grant) begin
            state_r <= PRI_IDLE;
          end
        end
        default: state_r <= PRI_IDLE;
      endcase
    end
  end

  assign o_count_stop = count_stop_r;

  // -------------------------------------------------------------------------
  // Gate summaries in flight
  // -------------------------------------------------------------------------
  // Summaries arrive in gate order long after the gate rose, one for every
  // gate of a measure or an average. Those still owed to earlier commands
  // when a measure starts are skipped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      skip_r     <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(rise_measured || rise_average) -
                    INFLIGHT_W'(i_gate_summary.valid);
      if (start) begin
        skip_r <= inflight_r - INFLIGHT_W'(i_gate_summary.valid);
      end else if (i_gate_summary.valid && skip_r != '0) begin
        skip_r <= skip_r - 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Lock failure by bits
  // -------------------------------------------------------------------------
  // The checker reports a lock failure in any gate. It ends this measure in
  // the gates the measure owns, COUNT_LATENCY cycles later, when statistics
  // counts the failing block and stops at its lane. An earlier end would let
  // the stop pulse cut that block from the count.
  typedef struct packed {
    logic measured;
    logic tag;
  } chk_gate_t;

  chk_gate_t                     chk_gate_r  [2];
  chk_gate_t                     chk_gate;
  logic      [COUNT_LATENCY-1:0] fail_line_r;
  logic                          stale_clear;

  always_comb begin
    chk_gate = chk_gate_r[i_chk_tag];
    if (i_chk_first) begin
      chk_gate.measured = i_chk_measure;
      chk_gate.tag      = i_chk_measure_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_gate_r[0] <= '0;
      chk_gate_r[1] <= '0;
      fail_line_r   <= '0;
    end else begin
      if (i_chk_valid && i_chk_first) begin
        chk_gate_r[i_chk_tag] <= chk_gate;
      end
      fail_line_r <= {
        fail_line_r[COUNT_LATENCY-2:0],
        i_chk_valid && i_chk_lock_fail && chk_gate.measured && (chk_gate.tag == tag_r)
      };
    end
  end

  // Every summary owed to an earlier command has arrived
  assign stale_clear = (skip_r == '0) || ((skip_r == INFLIGHT_W'(1)) && i_gate_summary.valid);
  assign lock_fail_bits = !average_r && (state_r == PRI_ACTIVE) && fail_line_r[COUNT_LATENCY-1] &&
                          stale_clear;

  // -------------------------------------------------------------------------
  // Gate context
  // -------------------------------------------------------------------------
  // Gates that no measure or average owns take the DEFAULTS fields. A commit
  // happens only at the start of a command, so the committed setup seen here
  // is the one of the gate.
  logic owned;

  assign owned = rise_measured || rise_average;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_measure_r  <= 1'b0;
      ctx_average_r  <= 1'b0;
      ctx_first_r    <= 1'b0;
      ctx_pattern_r  <= PAT_PRBS15;
      ctx_target_r   <= TGT_EPR4;
      ctx_eq_adapt_r <= 1'b0;
      ctx_det_mode_r <= DET_ML;
      ctx_bits_r     <= '0;
      ctx_tag_r      <= 1'b0;
    end else if (i_rise) begin
      ctx_measure_r <= rise_measured;
      ctx_average_r <= rise_average;
      ctx_first_r   <= start;
      ctx_tag_r     <= tag_r;
      if (owned) begin
        ctx_pattern_r  <= chan.pattern;
        ctx_target_r   <= chan.target;
        ctx_eq_adapt_r <= chan.eq_adapt;
        ctx_det_mode_r <= chan.det_mode;
        ctx_bits_r     <= average_r ? '0 : bits_r;
      end else begin
        ctx_pattern_r  <= i_default_pattern;
        ctx_target_r   <= i_default_target;
        ctx_eq_adapt_r <= i_default_eq_adapt;
        ctx_det_mode_r <= i_default_det_mode;
        ctx_bits_r     <= '0;
      end
    end
  end

  assign o_ctx_measure  = ctx_measure_r;
  assign o_ctx_average  = ctx_average_r;
  assign o_ctx_first    = ctx_first_r;
  assign o_ctx_pattern  = ctx_pattern_r;
  assign o_ctx_target   = ctx_target_r;
  assign o_ctx_eq_adapt = ctx_eq_adapt_r;
  assign o_ctx_det_mode = ctx_det_mode_r;
  assign o_ctx_bits     = ctx_bits_r;
  assign o_gate.own     = ctx_measure_r || ctx_average_r;
  assign o_gate.tag     = ctx_tag_r;

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  always_comb begin
    o_cmd       = '0;
    o_cmd.arm   = arm_r;
    o_cmd.abort = abort_pulse;
    o_cmd.tag   = tag_r;
    o_cmd.desc  = desc_r;
  end

  assign o_end = end_now || (!average_r && state_r == PRI_ARMED && i_abort) || unit_end;
  assign o_busy = (state_r != PRI_IDLE);
  assign o_free = (state_r == PRI_IDLE);
  assign o_rec_ready = (state_r == PRI_RECORD);
  // status_r holds the ends of a measure only, and an average records the
  // status its handshake captured.
  assign o_rec_status = average_r ? unit_status : status_r;
  assign o_rec_counters = counters_r;
  assign o_rec_address = address_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> state_r == PRI_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_grant |-> state_r == PRI_RECORD);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> i_commit_pending);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == PRI_ACTIVE && !average_r |-> counters_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp.done |-> unit_run);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd.abort |-> !o_cmd.arm);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd.abort |=> !o_cmd.abort);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rise_measured && rise_average));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r <= inflight_r);

endmodule
