// ---------------------------------------------------------------------------
// wgx_dma_region.sv  Region and burst tracking of one data client
// ---------------------------------------------------------------------------

module wgx_dma_region
  import wgx_pkg::*;
#(
    parameter int DEPTH     = 16,
    parameter int PENDING_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input dma_window_t i_window,

    // Client control
    input  logic        i_open,
    input  logic [31:0] i_offset,
    input  logic [31:0] i_length,
    input  logic        i_close,
    input  logic        i_discard,
    input  logic        i_accept,
    output logic        o_accepting,

    // Beats dropped from the client buffer after a discard
    output logic o_dropping,
    input  logic i_drop,

    // Burst candidate
    output logic                  o_burst_valid,
    output logic [AXI_ADDR_W-1:0] o_burst_addr,
    output logic [           4:0] o_burst_len,
    input  logic                  i_grant,

    // Write response of one of this region's bursts
    input logic       i_resp,
    input logic [4:0] i_resp_len,
    input logic       i_resp_error,

    // Client status
    output logic        o_done,
    output logic        o_full,
    output logic        o_error,
    output logic [31:0] o_bytes
);

  localparam int BEAT_ADDR_W = AXI_ADDR_W - 4;
  localparam int BLOCK_W = AXI_ADDR_W - 8;
  localparam int LIMIT_W = 28;
  localparam int OUTST_W = 4;
  localparam int MAX_BEATS = AXI_MAX_BEATS;

  // After a grant the address and the burst length settle in two steps.
  localparam logic [1:0] SETTLE_GRANT = 2'd2;
  localparam logic [1:0] SETTLE_WANT = 2'd1;

  logic [    BLOCK_W-1:0] base_r;
  logic [           23:0] size_r;
  logic [           23:0] offset_r;
  logic                   active_r;
  logic                   calc_r;
  logic                   closing_r;
  logic                   discard_r;
  logic                   full_r;
  logic                   error_r;
  logic [           31:0] bytes_r;
  logic [BEAT_ADDR_W-1:0] addr_r;
  logic [    LIMIT_W-1:0] length_r;
  logic [           24:0] left_r;
  logic [           24:0] left_nxt;
  logic [    LIMIT_W-1:0] remaining_r;
  logic [    LIMIT_W-1:0] issue_left_r;
  logic [  PENDING_W-1:0] pending_r;
  logic [  PENDING_W-1:0] pending_nxt;
  logic [            4:0] want_r;
  logic [            4:0] want_nxt;
  logic [            4:0] granted_len_r;
  logic [            1:0] settle_r;
  logic [    OUTST_W-1:0] outstanding_r;
  logic [    LIMIT_W-1:0] left_beats;
  logic [    LIMIT_W-1:0] limit;
  logic [            4:0] to_boundary;
  logic [            4:0] to_end;
  logic                   enough;
  logic                   open_ok;
  logic                   done;

  // -------------------------------------------------------------------------
  // Window
  // -------------------------------------------------------------------------
  // The window is copied in reset too, so a region opened in the first cycle
  // after reset sees it. The region address is added in the cycle after
  // open, which keeps the ports off the full-width adder.
  always_ff @(posedge i_clk) begin
    base_r <= i_window.base[AXI_ADDR_W-1:8];
    size_r <= i_window.size[31:8];
  end

  // -------------------------------------------------------------------------
  // Region limit
  // -------------------------------------------------------------------------
  // The room left in the window is taken from the offset port in the cycle
  // of open. A prefix adder keeps that port path short, because a unit laid
  // out alone puts hold buffers on it.
  wgx_add_fast #(
      .WIDTH(25)
  ) u_left (
      .i_a    ({1'b0, size_r}),
      .i_b    (~{1'b0, i_offset[31:8]}),
      .i_carry(1'b1),
      .o_sum  (left_nxt)
  );

  assign open_ok = i_open && !active_r;

  // A region that would pass the window end is cut at the window end, and an
  // offset beyond the window gives an empty region.
  always_comb begin
    left_beats = left_r[24] ? '0 : {left_r[23:0], 4'b0000};
    limit      = left_beats;
    if (length_r != '0 && length_r < left_beats) begin
      limit = length_r;
    end
  end

  // -------------------------------------------------------------------------
  // Burst length
  // -------------------------------------------------------------------------
  always_comb begin
    to_boundary = 5'(MAX_BEATS) - {1'b0, addr_r[3:0]};
    to_end      = (issue_left_r >= LIMIT_W'(MAX_BEATS)) ? 5'(MAX_BEATS) : issue_left_r[4:0];
    want_nxt    = (to_boundary < to_end) ? to_boundary : to_end;
  end

  // A discard stops new bursts in its own cycle
  assign enough = PENDING_W'(want_r) <= pending_r;
  assign o_burst_valid = active_r && !calc_r && settle_r == '0 && pending_r != '0 &&
                         (enough || closing_r) && !discard_r && !i_discard;
  assign o_burst_len = enough ? want_r : 5'(pending_r);
  assign o_burst_addr = {addr_r, 4'b0000};

  always_comb begin
    pending_nxt = pending_r;
    if (i_accept) begin
      pending_nxt = pending_nxt + 1'b1;
    end
    if (i_grant) begin
      pending_nxt = pending_nxt - PENDING_W'(o_burst_len);
    end
    if (i_drop) begin
      pending_nxt = pending_nxt - 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Region state
  // -------------------------------------------------------------------------
  assign done = active_r && !calc_r && closing_r && pending_r == '0 && outstanding_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      calc_r        <= 1'b0;
      closing_r     <= 1'b0;
      discard_r     <= 1'b0;
      full_r        <= 1'b0;
      error_r       <= 1'b0;
      bytes_r       <= '0;
      addr_r        <= '0;
      offset_r      <= '0;
      length_r      <= '0;
      left_r        <= '0;
      remaining_r   <= '0;
      issue_left_r  <= '0;
      pending_r     <= '0;
      want_r        <= '0;
      granted_len_r <= '0;
      settle_r      <= '0;
      outstanding_r <= '0;
    end else begin
      pending_r <= pending_nxt;

      // open
      if (open_ok) begin
        active_r  <= 1'b1;
        calc_r    <= 1'b1;
        closing_r <= i_close;
        discard_r <= 1'b0;
        full_r    <= 1'b0;
        error_r   <= 1'b0;
        bytes_r   <= '0;
        offset_r  <= i_offset[31:8];
        length_r  <= i_length[31:4];
        left_r    <= left_nxt;
      end

      // address and limits, one cycle after open
      if (calc_r) begin
        calc_r       <= 1'b0;
        addr_r       <= {base_r + BLOCK_W'(offset_r), 4'b0000};
        remaining_r  <= limit;
        issue_left_r <= limit;
        full_r       <= (limit == '0);
        settle_r     <= SETTLE_WANT;
      end

      // accepted beat
      if (i_accept) begin
        remaining_r <= remaining_r - 1'b1;
        full_r      <= (remaining_r == LIMIT_W'(1));
      end

      // granted burst, then address and length settle
      if (i_grant) begin
        granted_len_r <= o_burst_len;
        settle_r      <= SETTLE_GRANT;
      end else if (settle_r == SETTLE_GRANT) begin
        addr_r       <= addr_r + BEAT_ADDR_W'(granted_len_r);
        issue_left_r <= issue_left_r - LIMIT_W'(granted_len_r);
        settle_r     <= SETTLE_WANT;
      end else if (settle_r == SETTLE_WANT) begin
        want_r   <= want_nxt;
        settle_r <= '0;
      end

      // close and done
      if ((i_close || i_discard) && active_r) begin
        closing_r <= 1'b1;
      end
      if (i_discard && active_r) begin
        discard_r <= 1'b1;
      end
      if (done) begin
        active_r  <= 1'b0;
        closing_r <= 1'b0;
        discard_r <= 1'b0;
      end

      // bursts in flight and write responses
      if (i_grant && !i_resp) begin
        outstanding_r <= outstanding_r + 1'b1;
      end else if (i_resp && !i_grant) begin
        outstanding_r <= outstanding_r - 1'b1;
      end
      if (i_resp) begin
        bytes_r <= bytes_r + {23'b0, i_resp_len, 4'b0000};
        if (i_resp_error) begin
          error_r <= 1'b1;
        end
      end
    end
  end

  assign o_accepting = active_r && !calc_r && !closing_r && !full_r;
  assign o_dropping  = discard_r && pending_r != '0;
  assign o_done      = done;
  assign o_full      = full_r;
  assign o_error     = error_r;
  assign o_bytes     = bytes_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  logic [BEAT_ADDR_W:0] start_beat_r;
  logic [BEAT_ADDR_W:0] end_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_beat_r <= '0;
      end_beat_r   <= '0;
    end else if (calc_r) begin
      start_beat_r <= {1'b0, base_r + BLOCK_W'(offset_r), 4'b0000};
      end_beat_r   <= {1'b0, base_r + BLOCK_W'(offset_r), 4'b0000} + (BEAT_ADDR_W + 1)'(limit);
    end
  end

  // bursts stay inside the region
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_burst_valid |-> {1'b0, addr_r} >= start_beat_r &&
                                     {1'b0, addr_r} + (BEAT_ADDR_W + 1)'(o_burst_len) <= end_beat_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_accepting);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_burst_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open |-> !active_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open |-> i_offset[7:0] == '0 && i_length[3:0] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp |-> outstanding_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= PENDING_W'(DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_burst_valid |-> o_burst_len != '0 && o_burst_len <= 5'(MAX_BEATS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_burst_valid |-> {1'b0, addr_r[3:0]} + o_burst_len <= 5'(MAX_BEATS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_burst_valid |-> LIMIT_W'(o_burst_len) <= issue_left_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> !i_grant && !i_accept);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> o_dropping && !i_grant);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_r |-> !o_burst_valid);

endmodule
