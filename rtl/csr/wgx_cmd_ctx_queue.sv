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

  typedef struct packed {
    logic                        measure;
    logic                        average;
    eng_gate_t [CMD_ENGINES-1:0] engine;
    logic                        cmd_first;
    pattern_e                    pattern;
    target_e                     target_sel;
    logic                        eq_adapt;
    det_mode_e                   det_mode;
    tgt_t [TGT_TAPS-1:0]         target;
    logic [CNT_W-1:0]            bits_limit;
  } gate_fields_t;

  localparam int FIELDS_W = $bits(gate_fields_t);
  localparam int FILL_W = $clog2(DEPTH + 1);

  // -------------------------------------------------------------------------
  // Gates between the front end and the detector output
  // -------------------------------------------------------------------------
  gate_fields_t              push_fields;
  gate_fields_t              head_fields;
  gate_fields_t              held_r;
  gate_fields_t              fields;
  logic                      first_now;
  logic                      tag_r;
  logic                      fifo_ready;
  logic                      fifo_valid;
  logic         [FILL_W-1:0] fifo_count;

  always_comb begin
    push_fields            = '0;
    push_fields.measure    = i_ctx.measure;
    push_fields.average    = i_ctx.average;
    push_fields.engine     = i_ctx.engine;
    push_fields.cmd_first  = i_ctx.cmd_first;
    push_fields.pattern    = i_ctx.pattern;
    push_fields.target_sel = i_ctx.target_sel;
    push_fields.eq_adapt   = i_ctx.eq_adapt;
    push_fields.det_mode   = i_ctx.det_mode;
    push_fields.target     = i_ctx.target;
    push_fields.bits_limit = i_ctx.bits_limit;
  end

  assign first_now = i_det_hdr.valid && i_det_hdr.first;

  wgx_fifo #(
      .WIDTH(FIELDS_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_start),
      .o_ready(fifo_ready),
      .i_data (push_fields),
      .o_valid(fifo_valid),
      .i_ready(first_now),
      .o_data (head_fields),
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
      held_r <= head_fields;
      tag_r  <= !tag_r;
    end
  end

  assign fields = (first_now && fifo_valid) ? head_fields : held_r;

  always_comb begin
    o_det_ctx            = i_ctx;
    o_det_ctx.measure    = fields.measure;
    o_det_ctx.average    = fields.average;
    o_det_ctx.engine     = fields.engine;
    o_det_ctx.cmd_first  = fields.cmd_first;
    o_det_ctx.pattern    = fields.pattern;
    o_det_ctx.target_sel = fields.target_sel;
    o_det_ctx.eq_adapt   = fields.eq_adapt;
    o_det_ctx.det_mode   = fields.det_mode;
    o_det_ctx.target     = fields.target;
    o_det_ctx.bits_limit = fields.bits_limit;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fifo_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_now |-> fifo_count != '0);

  // Every gate the dispatcher formed reaches the detector output in order
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_now |-> i_det_hdr.tag == tag_r);

  // The last copy is taken at the equalizer error block, CHK_LATENCY +
  // ERR_LATENCY cycles after the detector output, so the next gate must not
  // reach the detector output before then.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_now |=> !first_now [* CHK_LATENCY + ERR_LATENCY]);

endmodule
