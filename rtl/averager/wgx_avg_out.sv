// ---------------------------------------------------------------------------
// wgx_avg_out.sv  Averages and transition response into the DMA region
// ---------------------------------------------------------------------------

module wgx_avg_out
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_start,
    input  logic                i_abort,
    input  logic [        31:0] i_offset,
    input  logic [        31:0] i_length,
    input  logic [PERIOD_W-1:0] i_period,
    input  logic [         2:0] i_phases,
    output logic                o_closed,

    // Accumulator readout, data three cycles after the request
    output logic              o_rd_valid,
    output logic [PASS_W-1:0] o_rd_phase,
    output logic [ POS_W-1:0] o_rd_pos,
    input  logic [ ACC_W-1:0] i_rd_data,

    // Transition response readout, data three cycles after the request
    output logic                o_h_ren,
    output logic [H_ADDR_W-1:0] o_h_addr,
    input  logic [   ACC_W-1:0] i_h_data,

    // DMA client
    output dma_req_t o_dma_req,
    input  logic     i_dma_ready,
    input  logic     i_dma_full
);

  localparam int READ_LATENCY = 3;
  localparam int WORDS_PER_BEAT = AXI_DATA_W / ACC_W;
  localparam int SLOT_W = 14;
  localparam int COUNT_W_FIFO = $clog2(FIFO_DEPTH + 1);
  localparam int FILL_W = $clog2(WORDS_PER_BEAT + 1);

  typedef enum logic [2:0] {
    O_IDLE,
    O_OPEN,
    O_AVERAGES,
    O_RESPONSE,
    O_DRAIN,
    O_CLOSED
  } out_state_e;

  out_state_e                                 state_r;
  logic       [        SLOT_W-1:0]            slot_r;
  logic       [        SLOT_W-1:0]            slots_a;
  logic       [        SLOT_W-1:0]            words_a;
  logic       [        SLOT_W-1:0]            slots_h;
  logic       [        SLOT_W-1:0]            words_h;
  logic       [        PASS_W-1:0]            phase_r;
  logic       [         POS_W-1:0]            pos_r;
  logic                                       can_issue;
  logic                                       issue;
  logic                                       issue_read;
  logic                                       last_slot;
  logic       [  READ_LATENCY-1:0]            lat_valid_r;
  logic       [  READ_LATENCY-1:0]            lat_zero_r;
  logic       [  READ_LATENCY-1:0]            lat_h_r;
  logic       [         ACC_W-1:0]            arrive_data;
  logic                                       fifo_ready;
  logic                                       fifo_valid;
  logic       [         ACC_W-1:0]            fifo_data;
  logic       [  COUNT_W_FIFO-1:0]            fifo_count;
  logic                                       fifo_pop;
  logic       [WORDS_PER_BEAT-1:0][ACC_W-1:0] beat_r;
  logic       [        FILL_W-1:0]            fill_r;
  logic                                       beat_full;
  logic                                       beat_take;
  logic                                       open_r;
  logic                                       close_r;
  logic                                       discard_r;
  logic                                       stopped;

  // -------------------------------------------------------------------------
  // Slots
  // -------------------------------------------------------------------------
  // Each array is padded with zero words to a whole beat, and a zero word
  // takes the same path as a read.
  always_comb begin
    case (i_phases)
      3'd4:    words_a = SLOT_W'({i_period, 2'b00});
      3'd2:    words_a = SLOT_W'({i_period, 1'b0});
      default: words_a = SLOT_W'(i_period);
    endcase
    case (i_phases)
      3'd4:    words_h = SLOT_W'(4 * LAGS);
      3'd2:    words_h = SLOT_W'(2 * LAGS);
      default: words_h = SLOT_W'(LAGS);
    endcase
    slots_a = (words_a + SLOT_W'(WORDS_PER_BEAT - 1)) & ~SLOT_W'(WORDS_PER_BEAT - 1);
    slots_h = (words_h + SLOT_W'(WORDS_PER_BEAT - 1)) & ~SLOT_W'(WORDS_PER_BEAT - 1);
  end

  // The region full flag of the previous command is still shown in the
  // cycle of the open, so it is ignored there.
  assign stopped = i_abort || (i_dma_full && state_r != O_OPEN);

  // A read is issued only while the FIFO has room for every word in flight
  assign can_issue = (COUNT_W_FIFO + 2)'(fifo_count) + (COUNT_W_FIFO + 2)'(lat_valid_r[0]) +
      (COUNT_W_FIFO + 2)'(lat_valid_r[1]) + (COUNT_W_FIFO + 2)'(lat_valid_r[2]) <
      (COUNT_W_FIFO + 2)'(FIFO_DEPTH);
  assign issue = (state_r == O_AVERAGES || state_r == O_RESPONSE) && can_issue && !stopped;
  assign last_slot  = (state_r == O_AVERAGES) ? (slot_r == slots_a - 1'b1) :
                                                (slot_r == slots_h - 1'b1);
  assign issue_read = issue && ((state_r == O_AVERAGES) ? (slot_r < words_a) : (slot_r < words_h));

  assign o_rd_valid = issue_read && (state_r == O_AVERAGES);
  assign o_rd_phase = phase_r;
  assign o_rd_pos = pos_r;
  assign o_h_ren = issue_read && (state_r == O_RESPONSE);
  assign o_h_addr = H_ADDR_W'(slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= O_IDLE;
      slot_r  <= '0;
      phase_r <= '0;
      pos_r   <= '0;
      open_r    <= 1'b0;
      close_r   <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      open_r    <= 1'b0;
      close_r   <= 1'b0;
      discard_r <= 1'b0;
      case (state_r)
        O_IDLE: begin
          if (i_start) begin
            state_r <= O_OPEN;
            open_r  <= 1'b1;
          end
        end
        O_OPEN: begin
          state_r <= O_AVERAGES;
          slot_r  <= '0;
          phase_r <= '0;
          pos_r   <= '0;
        end
        O_AVERAGES: begin
          if (issue) begin
            slot_r <= slot_r + 1'b1;
            if (PERIOD_W'(pos_r) == i_period - 1'b1) begin
              pos_r   <= '0;
              phase_r <= phase_r + 1'b1;
            end else begin
              pos_r <= pos_r + 1'b1;
            end
            if (last_slot) begin
              state_r <= O_RESPONSE;
              slot_r  <= '0;
            end
          end
        end
        O_RESPONSE: begin
          if (issue) begin
            slot_r <= slot_r + 1'b1;
            if (last_slot) begin
              state_r <= O_DRAIN;
            end
          end
        end
        O_DRAIN: begin
          if (lat_valid_r == '0 && !fifo_valid && fill_r == '0) begin
            state_r <= O_CLOSED;
            close_r <= 1'b1;
          end
        end
        default: begin
          if (i_start) begin
            state_r <= O_OPEN;
            open_r  <= 1'b1;
          end
        end
      endcase

      // A full region closes with what was sent. An abort discards the
      // region, so the DMA drops the beats that no issued burst holds.
      if (stopped && state_r != O_IDLE && state_r != O_CLOSED) begin
        state_r   <= O_CLOSED;
        close_r   <= !i_abort;
        discard_r <= i_abort;
      end
    end
  end

  assign o_closed = (state_r == O_CLOSED) && !close_r && !discard_r;

  // -------------------------------------------------------------------------
  // Read data
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_valid_r <= '0;
      lat_zero_r  <= '0;
      lat_h_r     <= '0;
    end else begin
      lat_valid_r <= {lat_valid_r[READ_LATENCY-2:0], issue};
      lat_zero_r  <= {lat_zero_r[READ_LATENCY-2:0], !issue_read};
      lat_h_r     <= {lat_h_r[READ_LATENCY-2:0], state_r == O_RESPONSE};
    end
  end

  assign arrive_data = lat_zero_r[READ_LATENCY-1] ? '0 : lat_h_r[READ_LATENCY-1] ? i_h_data : i_rd_data;

  wgx_fifo #(
      .WIDTH(ACC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lat_valid_r[READ_LATENCY-1] && !i_abort),
      .o_ready(fifo_ready),
      .i_data (arrive_data),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  // -------------------------------------------------------------------------
  // Beats
  // -------------------------------------------------------------------------
  assign beat_full = (fill_r == FILL_W'(WORDS_PER_BEAT));
  assign beat_take = beat_full && i_dma_ready && !stopped;
  assign fifo_pop  = fifo_valid && !beat_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      fill_r <= '0;
    end else if (i_abort || state_r == O_IDLE || state_r == O_CLOSED) begin
      fill_r <= '0;
    end else begin
      if (fifo_pop) begin
        beat_r[fill_r[FILL_W-2:0]] <= fifo_data;
        fill_r <= fill_r + 1'b1;
      end
      if (beat_take) begin
        fill_r <= '0;
      end
    end
  end

  always_comb begin
    o_dma_req         = '0;
    o_dma_req.open    = open_r;
    o_dma_req.offset  = i_offset;
    o_dma_req.length  = i_length;
    o_dma_req.valid   = beat_full && !stopped && state_r != O_CLOSED;
    o_dma_req.data    = beat_r;
    o_dma_req.close   = close_r;
    o_dma_req.discard = discard_r;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lat_valid_r[READ_LATENCY-1] && !i_abort |-> fifo_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(WORDS_PER_BEAT));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dma_req.valid && !i_dma_ready |=> o_dma_req.valid || i_abort || i_dma_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == O_IDLE ||
                   state_r == O_CLOSED);

endmodule
