// ---------------------------------------------------------------------------
// wgx_stream.sv  Detected bit stream engine with gate trailers
// ---------------------------------------------------------------------------

module wgx_stream
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input gate_ctx_t i_ctx,
    input cblk_t     i_chk,

    // Dispatcher
    input  eng_cmd_t    i_cmd,
    input  dma_window_t i_window,
    output eng_rsp_t    o_rsp,

    // DMA client
    output dma_req_t o_dma_req,
    input  dma_rsp_t i_dma_rsp
);

  localparam int GATE_W = 32;
  localparam int GATES_W = 16;
  localparam int SLOT_W = 4;
  localparam int NBITS_W = 8;
  localparam int ROOM_W = 28;
  localparam int BYTES = AXI_DATA_W / 8;
  localparam logic [6:0] ERROR_BASE = 7'(AXI_DATA_W / 2);

  localparam logic [SLOT_W-1:0] LAST_SLOT_BITS = SLOT_W'(BYTES - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT_ERRORS = SLOT_W'(BYTES / 2 - 1);

  typedef enum logic [2:0] {
    SS_IDLE,
    SS_OPEN,
    SS_RUN,
    SS_DRAIN,
    SS_CLOSE,
    SS_FINISH
  } stream_state_e;

  // Trailer flags and the trailer of one gate
  typedef struct packed {
    logic truncated;
    logic overrun;
    logic aborted;
  } trailer_flags_t;

  typedef struct packed {
    logic [GATE_W-1:0] gate;
    trailer_flags_t    flags;
    logic [31:0]       bits;
  } trailer_t;

  stream_state_e state_r;
  logic          arm;

  assign arm = i_cmd.arm && state_r == SS_IDLE;

  // -------------------------------------------------------------------------
  // Command fields and region
  // -------------------------------------------------------------------------
  logic               errors_r;
  logic [GATES_W-1:0] gates_r;
  logic [       31:0] region_offset_r;
  logic [       31:0] region_length_r;
  logic               open_r;
  logic [       23:0] window_size_r;
  logic [       24:0] window_left;
  logic [ ROOM_W-1:0] left_beats;
  logic [ ROOM_W-1:0] length_beats;
  logic [ ROOM_W-1:0] capacity;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      errors_r        <= 1'b0;
      gates_r         <= '0;
      region_offset_r <= '0;
      region_length_r <= '0;
      open_r          <= 1'b0;
    end else begin
      open_r <= arm;
      if (arm) begin
        errors_r        <= i_cmd.desc[1][0];
        gates_r         <= i_cmd.desc[2][GATES_W-1:0];
        region_offset_r <= {i_cmd.desc[4][31:8], 8'h00};
        region_length_r <= {i_cmd.desc[5][31:4], 4'h0};
      end
    end
  end

  // The window is copied in reset too, as the DMA copies it
  always_ff @(posedge i_clk) begin
    window_size_r <= i_window.size[31:8];
  end

  // The region is cut at the window end as the DMA cuts it, so the last beat
  // of the region is known ahead and can take the trailer.
  always_comb begin
    window_left  = {1'b0, window_size_r} - {1'b0, region_offset_r[31:8]};
    left_beats   = window_left[24] ? '0 : {window_left[23:0], 4'h0};
    length_beats = region_length_r[31:4];
    capacity     = left_beats;
    if (length_beats != '0 && length_beats < left_beats) begin
      capacity = length_beats;
    end
  end

  // -------------------------------------------------------------------------
  // Input register
  // -------------------------------------------------------------------------
  logic               in_valid_r;
  logic               in_first_r;
  logic               in_last_r;
  logic [COUNT_W-1:0] in_count_r;
  logic [  LANES-1:0] in_bits_r;
  logic [  LANES-1:0] in_error_r;
  logic               in_own_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r  <= 1'b0;
      in_count_r <= '0;
      in_bits_r  <= '0;
      in_error_r <= '0;
      in_own_r   <= 1'b0;
    end else begin
      in_valid_r <= i_chk.hdr.valid;
      in_first_r <= i_chk.hdr.first;
      in_last_r  <= i_chk.hdr.last;
      in_count_r <= i_chk.hdr.count;
      in_bits_r  <= i_chk.bits;
      in_error_r <= i_chk.error;
      in_own_r   <= i_ctx.engine[ENG_STREAM].own && (i_ctx.engine[ENG_STREAM].tag == i_cmd.tag);
    end
  end

  // -------------------------------------------------------------------------
  // Packing
  // -------------------------------------------------------------------------
  logic                  stopped_r;
  logic                  pack_done_r;
  logic                  pack_run;
  logic                  pack_abort;
  logic                  start_ok;
  logic                  take;
  logic                  in_gate_r;
  logic [    GATE_W-1:0] started_r;
  logic [    GATE_W-1:0] started_now;
  logic [    GATE_W-1:0] gate_r;
  logic [    SLOT_W-1:0] slot_r;
  logic [    SLOT_W-1:0] slot;
  logic [AXI_DATA_W-1:0] acc_r;
  logic [AXI_DATA_W-1:0] acc_base;
  logic [AXI_DATA_W-1:0] acc_with;
  logic [     LANES-1:0] lane_mask;
  logic                  slot_full;
  logic                  has_bits;
  logic                  last_gate;

  // Pack stage to output stage
  logic                  p_start_r;
  logic                  p_beat_r;
  logic [AXI_DATA_W-1:0] p_data_r;
  logic [   NBITS_W-1:0] p_nbits_r;
  logic                  p_end_r;
  logic                  p_abort_r;
  logic                  p_final_r;
  logic [    GATE_W-1:0] p_gate_r;

  assign pack_run = state_r == SS_RUN && !pack_done_r && !stopped_r;
  assign pack_abort = (state_r == SS_OPEN || state_r == SS_RUN) && !pack_done_r && !stopped_r &&
                      i_cmd.abort;
  assign start_ok   = pack_run && in_valid_r && in_first_r && in_own_r &&
                      (gates_r == '0 || started_r != GATE_W'(gates_r));
  assign take = pack_run && in_valid_r && (in_first_r ? start_ok : in_gate_r);
  assign started_now = started_r + GATE_W'(start_ok);
  assign last_gate = gates_r != '0 && started_now == GATE_W'(gates_r);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_mask[l] = COUNT_W'(l) < in_count_r;
    end
    slot     = in_first_r ? '0 : slot_r;
    acc_base = in_first_r ? '0 : acc_r;
    acc_with = acc_base;
    if (errors_r) begin
      acc_with[{1'b0, slot[2:0], 3'b000}+:LANES]            = in_bits_r & lane_mask;
      acc_with[ERROR_BASE+{1'b0, slot[2:0], 3'b000}+:LANES] = in_error_r & lane_mask;
    end else begin
      acc_with[{slot, 3'b000}+:LANES] = in_bits_r & lane_mask;
    end
    slot_full = slot == (errors_r ? LAST_SLOT_ERRORS : LAST_SLOT_BITS);
    has_bits  = slot != '0 || in_count_r != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_done_r <= 1'b0;
      in_gate_r   <= 1'b0;
      started_r   <= '0;
      gate_r      <= '0;
      slot_r      <= '0;
      acc_r       <= '0;
      p_start_r   <= 1'b0;
      p_beat_r    <= 1'b0;
      p_data_r    <= '0;
      p_nbits_r   <= '0;
      p_end_r     <= 1'b0;
      p_abort_r   <= 1'b0;
      p_final_r   <= 1'b0;
      p_gate_r    <= '0;
    end else begin
      p_start_r <= 1'b0;
      p_beat_r  <= 1'b0;
      p_end_r   <= 1'b0;
      p_abort_r <= 1'b0;
      p_final_r <= 1'b0;

      if (arm) begin
        pack_done_r <= 1'b0;
        in_gate_r   <= 1'b0;
        started_r   <= '0;
      end else if (pack_abort) begin
        // The bits packed so far leave as a last beat, then the trailer.
        pack_done_r <= 1'b1;
        in_gate_r   <= 1'b0;
        p_final_r   <= 1'b1;
        p_abort_r   <= 1'b1;
        p_end_r     <= in_gate_r;
        p_beat_r    <= in_gate_r && slot_r != '0;
        p_data_r    <= acc_r;
        p_nbits_r   <= NBITS_W'({slot_r, 3'b000});
        p_gate_r    <= gate_r;
      end else if (take) begin
        started_r <= started_now;
        in_gate_r <= !in_last_r;
        p_start_r <= in_first_r;
        p_gate_r  <= in_first_r ? started_r : gate_r;
        p_data_r  <= acc_with;
        p_nbits_r <= NBITS_W'({slot, 3'b000}) + NBITS_W'(in_count_r);
        if (in_first_r) begin
          gate_r <= started_r;
        end
        if (in_last_r) begin
          p_beat_r    <= has_bits;
          p_end_r     <= 1'b1;
          p_final_r   <= last_gate;
          pack_done_r <= last_gate;
          slot_r      <= '0;
          acc_r       <= '0;
        end else if (slot_full) begin
          p_beat_r <= 1'b1;
          slot_r   <= '0;
          acc_r    <= '0;
        end else begin
          slot_r <= slot + 1'b1;
          acc_r  <= acc_with;
        end
      end else if (!pack_run) begin
        in_gate_r <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Output stage
  // -------------------------------------------------------------------------
  // A data beat is due in the cycle it leaves the pack stage. If the DMA
  // cannot take it then, or a trailer still waits, the beat is lost and the
  // stream ends with OVERRUN. One place is always kept for the trailer.
  logic                  live;
  logic                  truncate;
  logic                  overrun;
  logic                  push;
  logic                  trailer_due;
  logic                  region_out;
  logic                  final_now;
  trailer_t              trailer;
  logic     [      31:0] gate_bits_r;
  logic     [      31:0] gate_bits;
  logic     [ROOM_W-1:0] room_r;
  logic     [ROOM_W-1:0] room_nxt;
  logic                  first_valid_r;
  trailer_t              first_r;
  logic                  second_valid_r;
  trailer_t              second_r;
  logic                  first_pop;
  logic                  first_wait;
  logic                  accepted;
  status_e               status_r;
  status_e               status_now;

  assign live = state_r == SS_RUN && !stopped_r;
  assign first_pop = first_valid_r && i_dma_rsp.ready;
  assign first_wait = first_valid_r && !i_dma_rsp.ready;
  assign truncate = live && p_beat_r && room_r < ROOM_W'(2);
  assign overrun     = live && !truncate &&
                       ((p_beat_r && (first_valid_r || !i_dma_rsp.ready)) ||
                        (!p_beat_r && p_end_r && first_wait));
  assign push = live && p_beat_r && !truncate && !overrun;
  assign trailer_due = live && (p_end_r || truncate || overrun);
  assign gate_bits = (p_start_r ? '0 : gate_bits_r) + (push ? 32'(p_nbits_r) : '0);
  assign room_nxt = room_r - ROOM_W'(push) - ROOM_W'(trailer_due);
  assign region_out = live && p_end_r && !truncate && !overrun && !p_final_r && room_nxt == '0;
  assign final_now = live && (truncate || overrun || p_final_r || region_out);
  assign accepted = o_dma_req.valid && i_dma_rsp.ready;

  always_comb begin
    trailer.gate            = p_gate_r;
    trailer.bits            = gate_bits;
    trailer.flags.truncated = truncate;
    trailer.flags.overrun   = overrun;
    trailer.flags.aborted   = p_abort_r;
  end

  always_comb begin
    if (p_abort_r) begin
      status_now = ST_ABORTED;
    end else if (truncate || region_out) begin
      status_now = ST_TRUNCATED;
    end else if (overrun) begin
      status_now = ST_OVERRUN;
    end else begin
      status_now = ST_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r      <= 1'b0;
      gate_bits_r    <= '0;
      room_r         <= '0;
      first_valid_r  <= 1'b0;
      first_r        <= '0;
      second_valid_r <= 1'b0;
      second_r       <= '0;
      status_r       <= ST_DONE;
    end else begin
      if (arm) begin
        stopped_r <= 1'b0;
        status_r  <= ST_DONE;
      end
      if (state_r == SS_OPEN) begin
        room_r <= capacity;
      end

      if (live) begin
        gate_bits_r <= gate_bits;
        room_r      <= room_nxt;
        if (final_now) begin
          stopped_r <= 1'b1;
          status_r  <= status_now;
        end
      end

      // Trailer queue of two. The second place only ever takes the last
      // trailer of the command.
      if (first_pop) begin
        first_valid_r  <= second_valid_r;
        first_r        <= second_r;
        second_valid_r <= 1'b0;
      end
      if (trailer_due) begin
        if (!first_valid_r || first_pop) begin
          first_valid_r <= 1'b1;
          first_r       <= trailer;
        end else begin
          second_valid_r <= 1'b1;
          second_r       <= trailer;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------------
  logic [CNT_W-1:0] bits_written_r;
  logic [     31:0] beats_r;

  // The results clear in the open cycle rather than at arm, which keeps the
  // arm pulse off the wide adders. Nothing is pushed or accepted there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_written_r <= '0;
      beats_r        <= '0;
    end else if (state_r == SS_OPEN) begin
      bits_written_r <= '0;
      beats_r        <= '0;
    end else begin
      if (push) begin
        bits_written_r <= bits_written_r + CNT_W'(p_nbits_r);
      end
      if (accepted) begin
        beats_r <= beats_r + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // DMA request
  // -------------------------------------------------------------------------
  always_comb begin
    o_dma_req        = '0;
    o_dma_req.open   = open_r;
    o_dma_req.offset = region_offset_r;
    o_dma_req.length = region_length_r;
    o_dma_req.valid  = first_valid_r || push;
    o_dma_req.close  = state_r == SS_CLOSE;
    if (first_valid_r) begin
      o_dma_req.data = {32'h0, first_r.gate, 29'h0, first_r.flags, first_r.bits};
    end else begin
      o_dma_req.data = p_data_r;
    end
  end

  // -------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------
  logic done_r;
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SS_IDLE;
      done_r  <= 1'b0;
      error_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        SS_IDLE: begin
          if (arm) begin
            state_r <= SS_OPEN;
            error_r <= 1'b0;
          end
        end
        SS_OPEN: begin
          state_r <= SS_RUN;
        end
        SS_RUN: begin
          if (stopped_r) begin
            state_r <= SS_DRAIN;
          end
        end
        SS_DRAIN: begin
          if (!first_valid_r && !second_valid_r) begin
            state_r <= SS_CLOSE;
          end
        end
        SS_CLOSE: begin
          state_r <= SS_FINISH;
        end
        SS_FINISH: begin
          if (i_dma_rsp.done) begin
            state_r <= SS_IDLE;
            done_r  <= 1'b1;
            error_r <= i_dma_rsp.error;
          end
        end
        default: state_r <= SS_IDLE;
      endcase
    end
  end

  always_comb begin
    o_rsp           = '0;
    o_rsp.busy      = state_r != SS_IDLE || done_r;
    o_rsp.done      = done_r;
    o_rsp.status    = (status_r == ST_DONE && error_r) ? ST_BUS_ERROR : status_r;
    o_rsp.flags[1]  = error_r;
    o_rsp.result[0] = bits_written_r[31:0];
    o_rsp.result[1] = {16'h0000, bits_written_r[CNT_W-1:32]};
    o_rsp.result[2] = started_r;
    o_rsp.result[3] = beats_r;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.arm |-> state_r == SS_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live |-> room_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SS_OPEN |-> !accepted);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> i_dma_rsp.ready && !first_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.valid |-> state_r != SS_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_valid_r && !i_dma_rsp.ready |=> first_valid_r && $stable(
      first_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_valid_r |-> first_valid_r && stopped_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trailer_due |-> !second_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk.hdr.valid && !i_chk.hdr.last |->
                   i_chk.hdr.count == COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);

endmodule
