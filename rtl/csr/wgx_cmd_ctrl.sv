// ---------------------------------------------------------------------------
// wgx_cmd_ctrl.sv  Dispatcher, gate context and command records
// ---------------------------------------------------------------------------

module wgx_cmd_ctrl
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Servo
    input logic i_read_gate,
    input logic i_index,

    // Queue
    input  logic        i_head_valid,
    input  desc_t       i_head,
    output logic        o_pop,
    input  logic        i_queue_empty,
    input  logic  [4:0] i_queue_count,
    input  logic        i_abort,
    input  desc_t       i_abort_desc,

    // Setup and gate context
    input  setup_t                        i_setup,
    input  logic                          i_commit_pending,
    input  logic        [ USER_LEN_W-1:0] i_shadow_user_len,
    output logic                          o_commit,
    input  logic        [            1:0] i_channel_id,
    input  dma_window_t [DMA_CLIENTS-1:0] i_windows,
    output gate_ctx_t                     o_ctx,

    // Statistics
    input  counters_t                        i_counters,
    input  logic          [NUM_COUNTERS-1:0] i_saturated,
    input  logic                             i_meas_done,
    input  gate_summary_t                    i_gate_summary,
    input  logic                             i_slip_unresolved,
    input  cnt_t                             i_pred_err,
    input  logic                             i_pred_err_saturated,
    input  np_tap_t       [             1:0] i_np_taps,
    output logic                             o_count_stop,

    // Checker output and the context of its gate
    input logic i_chk_valid,
    input logic i_chk_first,
    input logic i_chk_tag,
    input logic i_chk_lock_fail,
    input logic i_chk_measure,
    input logic i_chk_measure_tag,

    // Engine units
    output eng_cmd_t [CMD_ENGINES-1:0] o_eng_cmd,
    input  eng_rsp_t [CMD_ENGINES-1:0] i_eng_rsp,

    // Records and data clients
    output dma_req_t                 o_rec_req,
    input  dma_rsp_t                 i_rec_rsp,
    input  logic                     i_ring_full,
    input  dma_req_t [DMA_AVERAGE:0] i_data_req,
    input  dma_rsp_t [DMA_AVERAGE:0] i_data_rsp,

    // Status
    output logic [          31:0] o_status,
    output logic [IRQ_CAUSES-1:0] o_irq_set
);

  // -------------------------------------------------------------------------
  // Constants and types
  // -------------------------------------------------------------------------
  localparam int STATUS_GATE = 4;
  localparam int STATUS_RECORD_WAIT = 6;
  localparam int STATUS_ABORT_FULL = 8;

  localparam int ABORT_DEPTH = 4;
  localparam int FILL_W = 5;
  localparam int ENGINE_W = 2;

  // Record sources in engine order, then the dispatcher's own retirements
  localparam int SOURCES = CMD_ENGINES + 1;
  localparam int SRC_DISPATCH = CMD_ENGINES;

  typedef enum logic [1:0] {
    DSP_IDLE,
    DSP_CHECK,
    DSP_RESULT
  } dsp_state_e;

  typedef enum logic {
    ABT_IDLE,
    ABT_RUN
  } abt_state_e;

  typedef struct packed {
    logic [15:0]       cookie;
    logic [FILL_W-1:0] count;
  } abort_entry_t;

  // DMA client of each engine
  function automatic int engine_client(int engine);
    case (engine)
      ENG_PRIMARY: return DMA_AVERAGE;
      ENG_CAPTURE: return DMA_CAPTURE;
      ENG_STREAM:  return DMA_STREAM;
      default:     return DMA_HISTO;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Gate and index sampling
  // -------------------------------------------------------------------------
  // gate_r samples the pin in reset too, so a gate open through reset shows
  // no rising edge afterwards.
  logic gate_r;
  logic gate_d_r;
  logic index_r;
  logic rise;

  always_ff @(posedge i_clk) begin
    gate_r <= i_read_gate;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_d_r <= 1'b1;
      index_r  <= 1'b0;
    end else begin
      gate_d_r <= gate_r;
      index_r  <= i_index;
    end
  end

  assign rise = gate_r && !gate_d_r;

  // -------------------------------------------------------------------------
  // Declarations
  // -------------------------------------------------------------------------
  dsp_state_e                                     dsp_state_r;
  desc_t                                          dsp_desc_r;
  logic                                           dsp_engine_ok_r;
  logic         [   ENGINE_W-1:0]                 dsp_engine_r;
  logic                                           dsp_aborted_r;
  logic                                           dsp_ended_r;
  desc_error_e                                    dsp_cause_r;

  abt_state_e                                     abt_state_r;
  logic         [     FILL_W-1:0]                 flush_left_r;
  logic         [     FILL_W-1:0]                 owed_r;
  logic         [           15:0]                 abt_cookie_r;

  logic         [    SOURCES-1:0]                 ended_r;
  logic         [    SOURCES-1:0][   SOURCES-1:0] older_r;

  logic                                           rec_ready;
  logic                                           rec_busy;
  logic                                           rec_wait;

  // Engine slots
  logic         [CMD_ENGINES-1:0]                 eng_arm;
  logic         [CMD_ENGINES-1:0]                 eng_busy;
  logic         [CMD_ENGINES-1:0]                 eng_free;
  logic         [    SOURCES-1:0]                 src_end;
  logic         [    SOURCES-1:0]                 src_ready;
  logic         [    SOURCES-1:0]                 src_grant;
  status_e      [    SOURCES-1:0]                 src_status;
  logic         [    SOURCES-1:0][           3:0] src_flags;
  logic         [    SOURCES-1:0][AXI_ADDR_W-1:0] src_address;
  logic         [    SOURCES-1:0][          31:0] src_length;
  result_t      [    SOURCES-1:0]                 src_result;
  logic         [    SOURCES-1:0][           7:0] src_opcode;
  logic         [    SOURCES-1:0][          15:0] src_cookie;
  eng_gate_t    [CMD_ENGINES-1:0]                 eng_gate;
  logic                                           stream_done;
  logic                                           pri_counters;

  // -------------------------------------------------------------------------
  // Abort bookkeeping
  // -------------------------------------------------------------------------
  logic                                           abt_fifo_ready;
  logic                                           abt_fifo_valid;
  abort_entry_t                                   abt_fifo_in;
  abort_entry_t                                   abt_fifo_head;
  logic                                           abt_fifo_pop;
  logic         [            2:0]                 abt_fifo_count;
  logic                                           dispatch_pop;
  logic                                           flush_pop;

  // The new abort flushes what is queued now, less what earlier aborts still
  // owe and less a descriptor the dispatcher takes in this cycle.
  assign abt_fifo_in.cookie = i_abort_desc[0][31:16];
  assign abt_fifo_in.count  = i_queue_count - owed_r - FILL_W'(dispatch_pop);

  wgx_fifo #(
      .WIDTH($bits(abort_entry_t)),
      .DEPTH(ABORT_DEPTH)
  ) u_abort_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_abort),
      .o_ready(abt_fifo_ready),
      .i_data (abt_fifo_in),
      .o_valid(abt_fifo_valid),
      .i_ready(abt_fifo_pop),
      .o_data (abt_fifo_head),
      .o_count(abt_fifo_count)
  );

  // -------------------------------------------------------------------------
  // Dispatch
  // -------------------------------------------------------------------------
  desc_head_t                 head;
  logic                       head_engine_ok;
  logic        [ENGINE_W-1:0] head_engine;
  logic                       records_idle;
  logic                       check_valid;
  desc_error_e                check_cause;
  logic                       dsp_arm;
  logic                       dsp_retire;
  status_e                    dsp_status;

  assign head = desc_head_t'(i_head[0]);

  // A command that commits a pending setup runs with the shadow USER_LEN.
  // No other commit can come first, because the primary engine is free.
  logic [USER_LEN_W-1:0] check_user_len;

  assign check_user_len = (head.commit_setup && i_commit_pending) ? i_shadow_user_len :
                                                                    i_setup.user_len;

  always_comb begin
    head_engine_ok = 1'b1;
    case (head.opcode)
      OP_MEASURE, OP_AVERAGE: head_engine = ENGINE_W'(ENG_PRIMARY);
      OP_SCOPE:               head_engine = ENGINE_W'(ENG_CAPTURE);
      OP_STREAM:              head_engine = ENGINE_W'(ENG_STREAM);
      OP_HISTO:               head_engine = ENGINE_W'(ENG_HISTO);
      default: begin
        head_engine    = ENGINE_W'(ENG_PRIMARY);
        head_engine_ok = 1'b0;
      end
    endcase
  end

  // Nothing is popped while a record is pending or being written, so an
  // abort in that time flushes the head instead of aborting it.
  assign records_idle = !rec_busy && (ended_r == '0);
  assign dispatch_pop = (dsp_state_r == DSP_IDLE) && i_head_valid && !abt_fifo_valid &&
                        records_idle && (!head_engine_ok || eng_free[head_engine]);

  wgx_cmd_check u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (dispatch_pop),
      .i_desc      (i_head),
      .i_channel_id(i_channel_id),
      .i_user_len  (check_user_len),
      .i_windows   (i_windows),
      .o_valid     (check_valid),
      .o_cause     (check_cause)
  );

  always_comb begin
    dsp_arm    = 1'b0;
    dsp_retire = 1'b0;
    dsp_status = ST_DESC_ERROR;
    if (dsp_state_r == DSP_RESULT) begin
      if (dsp_cause_r != DERR_NONE) begin
        dsp_retire = 1'b1;
      end else if (dsp_aborted_r) begin
        dsp_retire = 1'b1;
        dsp_status = ST_ABORTED;
      end else begin
        // No arming while a record waits, nor in the cycle of an abort
        dsp_arm = records_idle && !i_abort && eng_free[dsp_engine_r];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < CMD_ENGINES; e++) begin
      eng_arm[e] = dsp_arm && (dsp_engine_r == ENGINE_W'(e));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dsp_state_r     <= DSP_IDLE;
      dsp_desc_r      <= '0;
      dsp_engine_ok_r <= 1'b0;
      dsp_engine_r    <= '0;
      dsp_aborted_r   <= 1'b0;
      dsp_ended_r     <= 1'b0;
      dsp_cause_r     <= DERR_NONE;
    end else begin
      case (dsp_state_r)
        DSP_IDLE: begin
          dsp_ended_r <= 1'b0;
          if (dispatch_pop) begin
            dsp_state_r     <= DSP_CHECK;
            dsp_desc_r      <= i_head;
            dsp_engine_ok_r <= head_engine_ok;
            dsp_engine_r    <= head_engine;
            dsp_aborted_r   <= i_abort;
          end
        end
        DSP_CHECK: begin
          dsp_aborted_r <= dsp_aborted_r || i_abort;
          if (check_valid) begin
            dsp_state_r <= DSP_RESULT;
            dsp_cause_r <= check_cause;
          end
        end
        DSP_RESULT: begin
          dsp_aborted_r <= dsp_aborted_r || i_abort;
          dsp_ended_r   <= dsp_ended_r || dsp_retire;
          if (dsp_arm || src_grant[SRC_DISPATCH]) begin
            dsp_state_r <= DSP_IDLE;
            dsp_ended_r <= 1'b0;
          end
        end
        default: dsp_state_r <= DSP_IDLE;
      endcase
    end
  end

  assign src_end[SRC_DISPATCH]     = dsp_retire && !dsp_ended_r;
  assign src_ready[SRC_DISPATCH]   = dsp_retire;
  assign src_status[SRC_DISPATCH]  = dsp_status;
  assign src_flags[SRC_DISPATCH]   = '0;
  assign src_address[SRC_DISPATCH] = '0;
  assign src_length[SRC_DISPATCH]  = '0;
  assign src_result[SRC_DISPATCH]  = '0;

  // -------------------------------------------------------------------------
  // Primary engine
  // -------------------------------------------------------------------------
  pattern_e              ctx_pattern;
  target_e               ctx_target;
  logic                  ctx_measure;
  logic                  ctx_average;
  logic                  ctx_first;
  logic                  ctx_eq_adapt;
  det_mode_e             ctx_det_mode;
  logic      [CNT_W-1:0] ctx_bits;

  wgx_cmd_primary u_primary (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_arm             (eng_arm[ENG_PRIMARY]),
      .i_desc            (dsp_desc_r),
      .i_rise            (rise),
      .i_index           (index_r),
      .i_abort           (i_abort),
      .i_sync_fail_gates (i_setup.sync_fail_gates),
      .i_lock_fail_gates (i_setup.lock_fail_gates),
      .i_default_pattern (i_setup.default_pattern),
      .i_default_target  (i_setup.default_target),
      .i_default_eq_adapt(i_setup.default_eq_adapt),
      .i_default_det_mode(i_setup.default_det_mode),
      .i_commit_pending  (i_commit_pending),
      .o_commit          (o_commit),
      .i_meas_done       (i_meas_done),
      .i_np_taps         (i_np_taps),
      .i_gate_summary    (i_gate_summary),
      .o_count_stop      (o_count_stop),
      .i_chk_valid       (i_chk_valid),
      .i_chk_first       (i_chk_first),
      .i_chk_tag         (i_chk_tag),
      .i_chk_lock_fail   (i_chk_lock_fail),
      .i_chk_measure     (i_chk_measure),
      .i_chk_measure_tag (i_chk_measure_tag),
      .o_cmd             (o_eng_cmd[ENG_PRIMARY]),
      .i_rsp             (i_eng_rsp[ENG_PRIMARY]),
      .i_window_base     (i_windows[DMA_AVERAGE].base),
      .i_data_open       (i_data_req[DMA_AVERAGE].open),
      .i_data_error      (i_data_rsp[DMA_AVERAGE].error),
      .i_data_bytes      (i_data_rsp[DMA_AVERAGE].bytes),
      .o_ctx_measure     (ctx_measure),
      .o_ctx_average     (ctx_average),
      .o_ctx_first       (ctx_first),
      .o_ctx_pattern     (ctx_pattern),
      .o_ctx_target      (ctx_target),
      .o_ctx_eq_adapt    (ctx_eq_adapt),
      .o_ctx_det_mode    (ctx_det_mode),
      .o_ctx_bits        (ctx_bits),
      .o_gate            (eng_gate[ENG_PRIMARY]),
      .o_busy            (eng_busy[ENG_PRIMARY]),
      .o_free            (eng_free[ENG_PRIMARY]),
      .o_end             (src_end[ENG_PRIMARY]),
      .o_rec_ready       (src_ready[ENG_PRIMARY]),
      .i_rec_grant       (src_grant[ENG_PRIMARY]),
      .o_rec_status      (src_status[ENG_PRIMARY]),
      .o_rec_counters    (pri_counters),
      .o_rec_flags       (src_flags[ENG_PRIMARY]),
      .o_rec_address     (src_address[ENG_PRIMARY]),
      .o_rec_length      (src_length[ENG_PRIMARY]),
      .o_rec_result      (src_result[ENG_PRIMARY])
  );

  // -------------------------------------------------------------------------
  // Capture, stream and histogram engines
  // -------------------------------------------------------------------------
  logic [CMD_ENGINES-1:0] eng_unit_done;

  assign eng_unit_done[ENG_PRIMARY] = 1'b0;

  for (genvar e = ENG_CAPTURE; e < CMD_ENGINES; e++) begin : g_engine
    localparam int CLIENT = engine_client(e);

    wgx_cmd_engine #(
        .COUNT_GATES(e != ENG_CAPTURE)
    ) u_engine (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_arm        (eng_arm[e]),
        .i_desc       (dsp_desc_r),
        .i_rise       (rise),
        .i_index      (index_r),
        .i_abort      (i_abort),
        .o_cmd        (o_eng_cmd[e]),
        .i_rsp        (i_eng_rsp[e]),
        .i_window_base(i_windows[CLIENT].base),
        .i_data_open  (i_data_req[CLIENT].open),
        .i_data_error (i_data_rsp[CLIENT].error),
        .i_data_bytes (i_data_rsp[CLIENT].bytes),
        .o_gate       (eng_gate[e]),
        .o_busy       (eng_busy[e]),
        .o_free       (eng_free[e]),
        .o_end        (src_end[e]),
        .o_unit_done  (eng_unit_done[e]),
        .o_rec_ready  (src_ready[e]),
        .i_rec_grant  (src_grant[e]),
        .o_rec_status (src_status[e]),
        .o_rec_flags  (src_flags[e]),
        .o_rec_address(src_address[e]),
        .o_rec_length (src_length[e]),
        .o_rec_result (src_result[e])
    );
  end

  always_comb begin
    for (int e = 0; e < CMD_ENGINES; e++) begin
      src_opcode[e] = o_eng_cmd[e].desc[0][7:0];
      src_cookie[e] = o_eng_cmd[e].desc[0][31:16];
    end
    src_opcode[SRC_DISPATCH] = dsp_desc_r[0][7:0];
    src_cookie[SRC_DISPATCH] = dsp_desc_r[0][31:16];
  end

  assign stream_done = eng_unit_done[ENG_STREAM];

  // -------------------------------------------------------------------------
  // Record order
  // -------------------------------------------------------------------------
  // older_r[i][j] is set when source i ended before source j, or in the same
  // cycle with a lower engine number. The oldest pending source is written
  // first, and it holds the others until its record is ready.
  logic [SOURCES-1:0] head_src;
  logic               any_head_ready;

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      head_src[i] = ended_r[i];
      for (int j = 0; j < SOURCES; j++) begin
        if (j != i && ended_r[j] && older_r[j][i]) head_src[i] = 1'b0;
      end
    end
    any_head_ready = |(head_src & src_ready);
    src_grant      = rec_ready ? (head_src & src_ready) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
      older_r <= '0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        if (src_end[i]) begin
          ended_r[i] <= 1'b1;
          for (int j = 0; j < SOURCES; j++) begin
            older_r[i][j] <= !ended_r[j] && !(src_end[j] && j < i);
            if (ended_r[j]) older_r[j][i] <= 1'b1;
          end
        end else if (src_grant[i]) begin
          ended_r[i] <= 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Abort sequencing
  // -------------------------------------------------------------------------
  // An abort waits until every command it ended has its record, then
  // flushes the queue and writes its own record.
  logic                         abt_job;
  logic                         grant_abt;
  logic                         job_valid;
  logic        [           7:0] job_opcode;
  status_e                      job_status;
  logic        [          15:0] job_cookie;
  desc_error_e                  job_cause;
  logic                         job_counters;
  logic        [           3:0] job_flags;
  logic        [AXI_ADDR_W-1:0] job_address;
  logic        [          31:0] job_length;
  result_t                      job_result;

  assign abt_job      = (abt_state_r == ABT_RUN);
  assign grant_abt    = rec_ready && abt_job && (ended_r == '0);
  assign flush_pop    = grant_abt && (flush_left_r != '0);
  assign abt_fifo_pop = grant_abt && (flush_left_r == '0);
  assign o_pop        = dispatch_pop || flush_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abt_state_r  <= ABT_IDLE;
      flush_left_r <= '0;
      owed_r       <= '0;
      abt_cookie_r <= '0;
    end else begin
      owed_r <= owed_r - FILL_W'(flush_pop) + (i_abort ? abt_fifo_in.count : '0);
      case (abt_state_r)
        ABT_IDLE: begin
          if (abt_fifo_valid && eng_free == '1 && dsp_state_r == DSP_IDLE && ended_r == '0) begin
            abt_state_r  <= ABT_RUN;
            flush_left_r <= abt_fifo_head.count;
            abt_cookie_r <= abt_fifo_head.cookie;
          end
        end
        ABT_RUN: begin
          if (flush_pop) begin
            flush_left_r <= flush_left_r - 1'b1;
          end
          if (abt_fifo_pop) begin
            abt_state_r <= ABT_IDLE;
          end
        end
        default: abt_state_r <= ABT_IDLE;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Record job
  // -------------------------------------------------------------------------
  always_comb begin
    job_valid    = any_head_ready || (abt_job && ended_r == '0);
    job_opcode   = '0;
    job_status   = ST_DONE;
    job_cookie   = '0;
    job_cause    = DERR_NONE;
    job_counters = 1'b0;
    job_flags    = '0;
    job_address  = '0;
    job_length   = '0;
    job_result   = '0;
    if (any_head_ready) begin
      for (int i = 0; i < SOURCES; i++) begin
        if (head_src[i]) begin
          job_opcode  = src_opcode[i];
          job_status  = src_status[i];
          job_cookie  = src_cookie[i];
          job_flags   = src_flags[i];
          job_address = src_address[i];
          job_length  = src_length[i];
          job_result  = src_result[i];
        end
      end
      job_counters = head_src[ENG_PRIMARY] && pri_counters;
      if (head_src[SRC_DISPATCH]) begin
        job_cause = dsp_cause_r;
      end
    end else if (flush_left_r != '0) begin
      job_opcode = i_head[0][7:0];
      job_status = ST_FLUSHED;
      job_cookie = i_head[0][31:16];
    end else begin
      job_opcode = OP_ABORT;
      job_cookie = abt_cookie_r;
    end
  end

  wgx_cmd_record u_record (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (job_valid),
      .o_job_ready         (rec_ready),
      .i_job_opcode        (job_opcode),
      .i_job_status        (job_status),
      .i_job_cookie        (job_cookie),
      .i_job_cause         (job_cause),
      .i_job_counters      (job_counters),
      .i_job_flags         (job_flags),
      .i_job_address       (job_address),
      .i_job_length        (job_length),
      .i_job_result        (job_result),
      .i_counters          (i_counters),
      .i_saturated         (i_saturated),
      .i_pred_err          (i_pred_err),
      .i_pred_err_saturated(i_pred_err_saturated),
      .i_slip_unresolved   (i_slip_unresolved),
      .o_rec_req           (o_rec_req),
      .i_rec_ready         (i_rec_rsp.ready),
      .i_ring_full         (i_ring_full),
      .o_busy              (rec_busy),
      .o_wait              (rec_wait)
  );

  // -------------------------------------------------------------------------
  // Gate context
  // -------------------------------------------------------------------------
  // The committed setup changes only in the cycle its context is registered,
  // so the target taps are taken from it directly.
  tgt_t target_gain;

  assign target_gain = tgt_t'(i_setup.target_gain);

  always_comb begin
    o_ctx            = '0;
    o_ctx.measure    = ctx_measure;
    o_ctx.average    = ctx_average;
    o_ctx.engine     = eng_gate;
    o_ctx.cmd_first  = ctx_first;
    o_ctx.pattern    = ctx_pattern;
    o_ctx.target_sel = ctx_target;
    o_ctx.eq_adapt   = ctx_eq_adapt;
    o_ctx.det_mode   = ctx_det_mode;
    o_ctx.bits_limit = ctx_bits;
    o_ctx.setup      = i_setup;
    case (ctx_target)
      TGT_EPR4: begin
        o_ctx.target[0] = target_gain;
        o_ctx.target[1] = target_gain;
        o_ctx.target[2] = -target_gain;
        o_ctx.target[3] = -target_gain;
      end
      TGT_CUSTOM: o_ctx.target = i_setup.custom_target;
      default: begin
        o_ctx.target[0] = target_gain;
        o_ctx.target[1] = '0;
        o_ctx.target[2] = -target_gain;
        o_ctx.target[3] = '0;
      end
    endcase
  end

  // -------------------------------------------------------------------------
  // Status and interrupts
  // -------------------------------------------------------------------------
  always_comb begin
    o_status                     = '0;
    o_status[CMD_ENGINES-1:0]    = eng_busy;
    o_status[STATUS_GATE]        = gate_r;
    o_status[STATUS_RECORD_WAIT] = rec_wait;
    o_status[STATUS_ABORT_FULL]  = !abt_fifo_ready;

    o_irq_set                    = '0;
    o_irq_set[IRQ_DESC_ERR]      = src_grant[SRC_DISPATCH] && (dsp_status == ST_DESC_ERROR);
    o_irq_set[IRQ_TRUNCATED]     = stream_done && (i_eng_rsp[ENG_STREAM].status == ST_TRUNCATED);
    o_irq_set[IRQ_OVERRUN]       = stream_done && (i_eng_rsp[ENG_STREAM].status == ST_OVERRUN);
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_head_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid == !i_queue_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dispatch_pop && flush_pop));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> abt_fifo_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({src_grant, grant_abt}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_src));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ended_r != '0) |-> (head_src != '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (src_end & ended_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (src_ready & ~ended_r & ~src_end) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= i_queue_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   abt_state_r == ABT_RUN |-> flush_left_r <= owed_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dsp_arm |-> records_idle && dsp_engine_ok_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   abt_state_r == ABT_RUN |-> eng_free == '1 && dsp_state_r == DSP_IDLE);

endmodule
