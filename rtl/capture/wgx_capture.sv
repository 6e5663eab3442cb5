// ---------------------------------------------------------------------------
// wgx_capture.sv  Scope engine with an eight-probe sample ring
// ---------------------------------------------------------------------------

module wgx_capture
  import wgx_pkg::*;
  import wgx_capture_pkg::*;
#(
    parameter int CYCLES = RING_CYCLES
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  gate_ctx_t                 i_ctx,
    input  logic                      i_sample_valid,
    input  adc_t          [LANES-1:0] i_sample,
    input  logic                      i_read_gate,
    input  fvec_t                     i_fe,
    input  rblk_t                     i_rblk,
    input  ablk_t                     i_align,
    input  eblk_t                     i_err,
    input  cblk_t                     i_chk,
    input  timing_probe_t             i_timing,
    input  eng_cmd_t                  i_cmd,
    output eng_rsp_t                  o_rsp,
    output dma_req_t                  o_dma_req,
    input  dma_rsp_t                  i_dma_rsp
);

  localparam int CYCLE_SHIFT = 3;

  typedef enum logic [3:0] {
    S_IDLE,
    S_OPEN,
    S_INDEX,
    S_FILL,
    S_TAKE,
    S_POST,
    S_FREEZE,
    S_START,
    S_DRAIN,
    S_DISCARD,
    S_CLOSE,
    S_WAIT
  } state_e;

  // -------------------------------------------------------------------------
  // Scope setup
  // -------------------------------------------------------------------------
  probe_e          probe_r;
  trigger_e        trigger_r;
  logic            falling_r;
  logic            wait_index_r;
  sample_t         level_r;
  logic     [31:0] position_r;
  ptr_t            pre_r;
  ptr_t            post_r;
  logic     [31:0] offset_r;
  logic     [31:0] length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r      <= PROBE_ADC;
      trigger_r    <= TRIG_RISE;
      falling_r    <= 1'b0;
      wait_index_r <= 1'b0;
      level_r      <= '0;
      position_r   <= '0;
      pre_r        <= '0;
      post_r       <= '0;
      offset_r     <= '0;
      length_r     <= '0;
    end else if (i_cmd.arm) begin
      probe_r      <= probe_e'(i_cmd.desc[1][2:0]);
      trigger_r    <= trigger_e'(i_cmd.desc[1][6:4]);
      falling_r    <= i_cmd.desc[1][8];
      wait_index_r <= i_cmd.desc[0][12];
      pre_r        <= i_cmd.desc[2][15:CYCLE_SHIFT];
      post_r       <= i_cmd.desc[3][15:CYCLE_SHIFT];
      offset_r     <= {i_cmd.desc[4][31:8], 8'h00};
      length_r     <= {i_cmd.desc[5][31:4], 4'h0};
      level_r      <= i_cmd.desc[6][SAMPLE_W-1:0];
      position_r   <= i_cmd.desc[7];
    end
  end

  // -------------------------------------------------------------------------
  // Probe and trigger
  // -------------------------------------------------------------------------
  state_e                   state_r;
  logic                     clear;
  logic                     record;
  logic                     probe_valid;
  sample_t [     LANES-1:0] probe_sample;
  logic    [     LANES-1:0] probe_present;
  logic                     probe_in_gate;
  logic                     probe_rise;
  logic                     probe_fall_here;
  logic    [LANE_IDX_W-1:0] probe_fall_lane;
  logic                     probe_fall_prev;
  logic                     trig_event;
  logic                     trig_ok;
  logic    [   COUNT_W-1:0] trig_count;
  logic    [LANE_IDX_W-1:0] trig_lane;
  ptr_t                     trig_ptr;
  ptr_t                     ring_ptr;
  ptr_t                     ring_total;

  assign clear  = state_r == S_IDLE || state_r == S_OPEN || state_r == S_INDEX;
  assign record = state_r == S_FILL || state_r == S_TAKE || state_r == S_POST;

  wgx_capture_probe u_probe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_probe       (probe_r),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_read_gate   (i_read_gate),
      .i_fe          (i_fe),
      .i_rblk        (i_rblk),
      .i_align       (i_align),
      .i_err         (i_err),
      .i_chk         (i_chk),
      .i_timing      (i_timing),
      .o_valid       (probe_valid),
      .o_sample      (probe_sample),
      .o_present     (probe_present),
      .o_in_gate     (probe_in_gate),
      .o_rise        (probe_rise),
      .o_fall_here   (probe_fall_here),
      .o_fall_lane   (probe_fall_lane),
      .o_fall_prev   (probe_fall_prev)
  );

  wgx_capture_trigger #(
      .CYCLES(CYCLES)
  ) u_trigger (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_record   (record),
      .i_probe    (probe_r),
      .i_trigger  (trigger_r),
      .i_falling  (falling_r),
      .i_level    (level_r),
      .i_position (position_r),
      .i_valid    (probe_valid),
      .i_sample   (probe_sample),
      .i_present  (probe_present),
      .i_in_gate  (probe_in_gate),
      .i_rise     (probe_rise),
      .i_fall_here(probe_fall_here),
      .i_fall_lane(probe_fall_lane),
      .i_fall_prev(probe_fall_prev),
      .i_ptr      (ring_ptr),
      .i_chk      (i_chk),
      .i_ctx      (i_ctx),
      .o_event    (trig_event),
      .o_ok       (trig_ok),
      .o_count    (trig_count),
      .o_lane     (trig_lane),
      .o_ptr      (trig_ptr)
  );

  // -------------------------------------------------------------------------
  // Ring
  // -------------------------------------------------------------------------
  logic              write;
  logic              flush;
  logic              drain;
  logic              discard;
  ptr_t              drain_ptr_r;
  ptr_t              drain_beats_r;
  logic              beat_valid;
  logic [BEAT_W-1:0] beat_data;
  logic              beat_ready;
  logic              ring_idle;

  assign write   = probe_valid && record;
  assign flush   = state_r == S_FREEZE;
  assign drain   = state_r == S_START;
  assign discard = state_r == S_DISCARD;

  wgx_capture_ring #(
      .CYCLES(CYCLES)
  ) u_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_write      (write),
      .i_data       (probe_sample),
      .i_flush      (flush),
      .o_ptr        (ring_ptr),
      .o_total      (ring_total),
      .i_drain      (drain),
      .i_drain_ptr  (drain_ptr_r),
      .i_drain_beats(drain_beats_r),
      .i_discard    (discard),
      .o_beat_valid (beat_valid),
      .o_beat_data  (beat_data),
      .i_beat_ready (beat_ready),
      .o_idle       (ring_idle)
  );

  // -------------------------------------------------------------------------
  // Trigger position
  // -------------------------------------------------------------------------
  logic                  take;
  logic                  abort_now;
  logic                  index_prev_r;
  logic                  index_rise;
  ptr_t                  t0_r;
  logic [LANE_IDX_W-1:0] lane_r;
  ptr_t                  after;
  ptr_t                  after_r;
  ptr_t                  before_r;
  ptr_t                  pre_taken_r;
  logic                  taken_r;

  assign take = state_r == S_FILL && trig_event && trig_ok && ring_total != '0;

  // writes from T0 on, when the trigger cycle's write has landed
  always_comb begin
    logic [PTR_W:0] diff;
    diff = {1'b0, ring_ptr} - {1'b0, t0_r};
    if (diff[PTR_W]) begin
      diff = diff + (PTR_W + 1)'(CYCLES);
    end
    after = diff[PTR_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_prev_r <= 1'b0;
    end else begin
      index_prev_r <= i_fe.index;
    end
  end

  assign index_rise = i_fe.index && !index_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cmd.arm) begin
      t0_r        <= '0;
      lane_r      <= '0;
      after_r     <= '0;
      before_r    <= '0;
      pre_taken_r <= '0;
      taken_r     <= 1'b0;
    end else begin
      if (take) begin
        t0_r    <= trig_ptr;
        lane_r  <= trig_lane;
        taken_r <= 1'b1;
      end
      if (state_r == S_TAKE) begin
        after_r  <= after + PTR_W'(write);
        before_r <= ring_total - after;
      end else if (write) begin
        after_r <= after_r + 1'b1;
      end
      if (state_r == S_POST) begin
        pre_taken_r <= (before_r < pre_r) ? before_r : pre_r;
      end
    end
  end

  // drain from T0 - pre, or from the oldest cycle written
  always_ff @(posedge i_clk) begin
    logic [PTR_W:0] diff;
    if (!i_rst_n) begin
      drain_ptr_r   <= '0;
      drain_beats_r <= '0;
    end else if (state_r == S_FREEZE) begin
      diff = {1'b0, t0_r} - {1'b0, pre_taken_r};
      if (diff[PTR_W]) begin
        diff = diff + (PTR_W + 1)'(CYCLES);
      end
      drain_ptr_r   <= diff[PTR_W-1:0];
      drain_beats_r <= pre_taken_r + post_r;
    end
  end

  // -------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------
  logic    abortable;
  state_e  state_nxt;
  status_e status_r;
  logic    done_r;

  // An abort in the cycle in which the drain completes leaves the scope DONE.
  assign abortable = state_r != S_IDLE && state_r != S_DISCARD && state_r != S_CLOSE &&
                     state_r != S_WAIT && !(state_r == S_DRAIN && ring_idle);
  assign abort_now = i_cmd.abort && abortable;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE:    if (i_cmd.arm) state_nxt = S_OPEN;
      S_OPEN:    state_nxt = wait_index_r ? S_INDEX : S_FILL;
      S_INDEX:   if (index_rise) state_nxt = S_FILL;
      S_FILL:    if (take) state_nxt = S_TAKE;
      S_TAKE:    state_nxt = S_POST;
      S_POST:    if (after_r >= post_r) state_nxt = S_FREEZE;
      S_FREEZE:  state_nxt = S_START;
      S_START:   state_nxt = S_DRAIN;
      S_DRAIN: begin
        if (ring_idle) begin
          state_nxt = S_CLOSE;
        end else if (i_dma_rsp.full) begin
          state_nxt = S_DISCARD;
        end
      end
      S_DISCARD: if (ring_idle) state_nxt = S_CLOSE;
      S_CLOSE:   state_nxt = S_WAIT;
      S_WAIT:    if (i_dma_rsp.done) state_nxt = S_IDLE;
      default:   state_nxt = S_IDLE;
    endcase
    if (abort_now) begin
      state_nxt = S_DISCARD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= S_IDLE;
      status_r <= ST_DONE;
      done_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= state_r == S_WAIT && i_dma_rsp.done;
      if (i_cmd.arm) begin
        status_r <= ST_DONE;
      end else if (abort_now) begin
        status_r <= ST_ABORTED;
      end else if (state_r == S_WAIT && i_dma_rsp.done && status_r == ST_DONE && i_dma_rsp.error) begin
        status_r <= ST_BUS_ERROR;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Counts and result
  // -------------------------------------------------------------------------
  logic    [IGNORED_W-1:0] ignored_r;
  logic    [  COUNT_W-1:0] ignored_add;
  logic    [  COUNT_W-1:0] ignored_add_r;
  logic    [  IGNORED_W:0] ignored_sum;
  logic                    counting;
  logic                    frozen_r;
  ptr_t                    sent_r;
  result_t                 result_r;

  assign counting = state_r == S_TAKE || state_r == S_POST || state_r == S_FREEZE ||
                    state_r == S_START || state_r == S_DRAIN;

  // triggers after the one taken, added one cycle late
  always_comb begin
    ignored_add = '0;
    if (take) begin
      ignored_add = trig_count - 1'b1;
    end else if (counting && trig_event) begin
      ignored_add = trig_count;
    end
    ignored_sum = {1'b0, ignored_r} + (IGNORED_W + 1)'(ignored_add_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cmd.arm) begin
      ignored_add_r <= '0;
      ignored_r     <= '0;
      frozen_r      <= 1'b0;
      sent_r        <= '0;
    end else begin
      ignored_add_r <= ignored_add;
      ignored_r     <= ignored_sum[IGNORED_W] ? '1 : ignored_sum[IGNORED_W-1:0];
      frozen_r      <= frozen_r || state_r == S_FREEZE;
      if (beat_valid && beat_ready) begin
        sent_r <= sent_r + 1'b1;
      end
    end
  end

  // The sample counts describe the drain window, whatever part of it an
  // abort kept from memory. A scope aborted before the ring froze has none.
  // The ignored count settles one cycle after the drain, so it is taken
  // while the region closes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cmd.arm) begin
      result_r <= '0;
    end else if (state_r == S_CLOSE) begin
      if (frozen_r) begin
        result_r[0] <= 32'(pre_taken_r) << CYCLE_SHIFT;
        result_r[1] <= 32'(post_r) << CYCLE_SHIFT;
      end
      result_r[3] <= 32'(lane_r);
    end else if (state_r == S_WAIT) begin
      result_r[2] <= 32'(ignored_r);
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign beat_ready = state_r == S_DRAIN && i_dma_rsp.ready;

  always_comb begin
    o_dma_req         = '0;
    o_dma_req.open    = state_r == S_OPEN;
    o_dma_req.offset  = offset_r;
    o_dma_req.length  = length_r;
    o_dma_req.valid   = beat_valid && state_r == S_DRAIN;
    o_dma_req.data    = beat_data;
    o_dma_req.close   = state_r == S_CLOSE && status_r != ST_ABORTED;
    o_dma_req.discard = state_r == S_CLOSE && status_r == ST_ABORTED;
  end

  assign o_rsp.busy   = state_r != S_IDLE || done_r;
  assign o_rsp.done   = done_r;
  assign o_rsp.status = status_r;
  assign o_rsp.flags  = '0;
  assign o_rsp.result = result_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  logic region_open_r;
  logic aborted_r;
  logic dma_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_open_r <= 1'b0;
      aborted_r     <= 1'b0;
      dma_done_r    <= 1'b0;
    end else begin
      if (o_dma_req.open) begin
        region_open_r <= 1'b1;
      end else if (i_dma_rsp.done) begin
        region_open_r <= 1'b0;
      end
      if (i_cmd.arm) begin
        aborted_r <= 1'b0;
      end else if (abort_now) begin
        aborted_r <= 1'b1;
      end
      dma_done_r <= i_dma_rsp.done;
    end
  end

  // drain into the open region only, never after an abort
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.valid |-> region_open_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.open |-> !region_open_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aborted_r |-> !o_dma_req.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.done |-> dma_done_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.arm |-> state_r == S_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.valid |-> !o_dma_req.open && !o_dma_req.close);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_FREEZE |-> pre_taken_r + post_r <= PTR_W'(4096));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_FREEZE |-> pre_taken_r + after_r <= PTR_W'(CYCLES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_r <= drain_beats_r || state_r == S_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !o_rsp.busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r |-> t0_r < PTR_W'(CYCLES));

endmodule
