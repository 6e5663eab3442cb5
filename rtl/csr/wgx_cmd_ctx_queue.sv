// ---------------------------------------------------------------------------
// wgx_cmd_ctx_queue.sv  Gate contexts held until the detector output
// ---------------------------------------------------------------------------

module wgx_cmd_ctx_queue
  import wgx_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatcher context, taken when the front end starts a gate
    input logic      i_start,
    input gate_ctx_t i_ctx,

    // Detector output
    input  blk_hdr_t  i_det_hdr,
    output gate_ctx_t o_det_ctx
);

  localparam int RECORD_W = $bits(gate_record_t);
  localparam int FILL_W = $clog2(DEPTH + 1);

  // -------------------------------------------------------------------------
  // Gates between the front end and the detector output
  // -------------------------------------------------------------------------
  gate_record_t              push_record;
  gate_record_t              head_record;
  gate_record_t              held_r;
  gate_record_t              record;
  logic                      first_now;
  logic                      tag_r;
  logic                      fifo_ready;
  logic                      fifo_valid;
  logic         [FILL_W-1:0] fifo_count;

  // command fields
  always_comb begin
    push_record                         = '0;
    push_record.cmd.measure             = i_ctx.measure;
    push_record.cmd.average             = i_ctx.average;
    push_record.cmd.engine              = i_ctx.engine;
    push_record.cmd.cmd_first           = i_ctx.cmd_first;
    push_record.cmd.pattern             = i_ctx.pattern;
    push_record.cmd.target_sel          = i_ctx.target_sel;
    push_record.cmd.eq_adapt            = i_ctx.eq_adapt;
    push_record.cmd.det_mode            = i_ctx.det_mode;
    push_record.cmd.target              = i_ctx.target;
    push_record.cmd.bits_limit          = i_ctx.bits_limit;

    // setup committed at the gate rise
    push_record.setup.nco_step          = i_ctx.setup.nco_step;
    push_record.setup.sync_mark         = i_ctx.setup.sync_mark;
    push_record.setup.sync_tolerance    = i_ctx.setup.sync_tolerance;
    push_record.setup.sync_start        = i_ctx.setup.sync_start;
    push_record.setup.sync_length       = i_ctx.setup.sync_length;
    push_record.setup.verify_len        = i_ctx.setup.verify_len;
    push_record.setup.slip_window       = i_ctx.setup.slip_window;
    push_record.setup.slip_threshold    = i_ctx.setup.slip_threshold;
    push_record.setup.sync_fail_gates   = i_ctx.setup.sync_fail_gates;
    push_record.setup.no_progress_gates = i_ctx.setup.no_progress_gates;
    push_record.setup.lock_fail_bits    = i_ctx.setup.lock_fail_bits;
    push_record.setup.user_len          = i_ctx.setup.user_len;
    push_record.setup.event_gap         = i_ctx.setup.event_gap;
  end

  assign first_now = i_det_hdr.valid && i_det_hdr.first;

  wgx_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_start),
      .o_ready(fifo_ready),
      .i_data (push_record),
      .o_valid(fifo_valid),
      .i_ready(first_now),
      .o_data (head_record),
      .o_count(fifo_count)
  );

  // -------------------------------------------------------------------------
  // Context of the gate at the detector output
  // -------------------------------------------------------------------------
  // The first block takes the head in its own cycle, because the sync unit
  // copies its context in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      tag_r  <= 1'b0;
    end else if (first_now && fifo_valid) begin
      held_r <= head_record;
      tag_r  <= !tag_r;
    end
  end

  assign record = (first_now && fifo_valid) ? head_record : held_r;

  // Setup fields that no unit behind the detector reads pass through live.
  always_comb begin
    o_det_ctx                         = i_ctx;
    o_det_ctx.measure                 = record.cmd.measure;
    o_det_ctx.average                 = record.cmd.average;
    o_det_ctx.engine                  = record.cmd.engine;
    o_det_ctx.cmd_first               = record.cmd.cmd_first;
    o_det_ctx.pattern                 = record.cmd.pattern;
    o_det_ctx.target_sel              = record.cmd.target_sel;
    o_det_ctx.eq_adapt                = record.cmd.eq_adapt;
    o_det_ctx.det_mode                = record.cmd.det_mode;
    o_det_ctx.target                  = record.cmd.target;
    o_det_ctx.bits_limit              = record.cmd.bits_limit;

    o_det_ctx.setup.nco_step          = record.setup.nco_step;
    o_det_ctx.setup.sync_mark         = record.setup.sync_mark;
    o_det_ctx.setup.sync_tolerance    = record.setup.sync_tolerance;
    o_det_ctx.setup.sync_start        = record.setup.sync_start;
    o_det_ctx.setup.sync_length       = record.setup.sync_length;
    o_det_ctx.setup.verify_len        = record.setup.verify_len;
    o_det_ctx.setup.slip_window       = record.setup.slip_window;
    o_det_ctx.setup.slip_threshold    = record.setup.slip_threshold;
    o_det_ctx.setup.sync_fail_gates   = record.setup.sync_fail_gates;
    o_det_ctx.setup.no_progress_gates = record.setup.no_progress_gates;
    o_det_ctx.setup.lock_fail_bits    = record.setup.lock_fail_bits;
    o_det_ctx.setup.user_len          = record.setup.user_len;
    o_det_ctx.setup.event_gap         = record.setup.event_gap;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fifo_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_now |-> fifo_count != '0);

  // Every gate the dispatcher formed reaches the detector output in order
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_now |-> i_det_hdr.tag == tag_r);

  // A gate keeps its record until the next first block. The first cycle
  // after a reset is left out, because the reset clears the held record.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !first_now |-> $stable(
      record
  ));

  // The last copy is taken at the equalizer error block, CHK_LATENCY +
  // ERR_LATENCY cycles after the detector output, so the next gate must not
  // reach the detector output before then.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_now |=> !first_now [* CHK_LATENCY + ERR_LATENCY]);

endmodule
