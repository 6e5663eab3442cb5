// ---------------------------------------------------------------------------
// wgx_dma.sv  AXI4 write manager for the five DMA clients
// ---------------------------------------------------------------------------

module wgx_dma
  import wgx_pkg::*;
#(
    parameter int STREAM_DEPTH  = 128,
    parameter int CAPTURE_DEPTH = 32,
    parameter int RESULT_DEPTH  = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Windows and clients
    input  dma_window_t [DMA_CLIENTS-1:0] i_windows,
    input  dma_req_t [DMA_CLIENTS-1:0]    i_req,
    output dma_rsp_t [DMA_CLIENTS-1:0]    o_rsp,

    // Record ring
    input  logic [15:0] i_ring_rd,
    output logic [15:0] o_ring_wr,
    output logic        o_ring_full,
    output logic        o_record_written,
    output logic        o_bus_error,

    // AXI4 write manager
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [           1:0] i_axi_bresp
);

  localparam int CLIENT_W = $clog2(DMA_CLIENTS);
  localparam int LEN_W = 4;
  localparam int ORDER_W = CLIENT_W + LEN_W;
  localparam int INFLIGHT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int RR_CLIENTS = DMA_CLIENTS - 1;
  localparam int RR_W = $clog2(RR_CLIENTS);
  localparam int RECORD_DEPTH = RECORD_BEATS;

  localparam logic [2:0] AWSIZE_16B = 3'b100;
  localparam logic [3:0] AWCACHE_NCB = 4'b0011;
  localparam logic [2:0] AWPROT_DATA = 3'b000;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Client buffers
  logic [DMA_CLIENTS-1:0] buf_in_ready;
  logic [DMA_CLIENTS-1:0] buf_out_valid;
  logic [DMA_CLIENTS-1:0] buf_out_ready;
  logic [ AXI_DATA_W-1:0] buf_out_data  [DMA_CLIENTS];
  logic [DMA_CLIENTS-1:0] accepting;
  logic [DMA_CLIENTS-1:0] accept;
  logic [ DMA_RECORD-1:0] dropping;
  logic [DMA_CLIENTS-1:0] drop;

  // Burst candidates and grant
  logic [DMA_CLIENTS-1:0] burst_valid;
  logic [ AXI_ADDR_W-1:0] burst_addr    [DMA_CLIENTS];
  logic [            4:0] burst_len     [DMA_CLIENTS];
  logic [DMA_CLIENTS-1:0] grant;
  logic [   CLIENT_W-1:0] grant_client;
  logic                   grant_any;
  logic [ AXI_ADDR_W-1:0] grant_addr;
  logic [            4:0] grant_len;
  logic                   can_issue;
  logic [       RR_W-1:0] rr_r;
  logic [       RR_W-1:0] rr_index;
  logic [ INFLIGHT_W-1:0] inflight_r;

  // Write address
  logic                   aw_valid_r;
  logic [ AXI_ADDR_W-1:0] aw_addr_r;
  logic [      LEN_W-1:0] aw_len_r;
  logic [   CLIENT_W-1:0] aw_client_r;
  logic                   aw_handshake;

  // Write data
  logic                   w_order_valid;
  logic                   w_order_ready;
  logic [    ORDER_W-1:0] w_order_data;
  logic [ INFLIGHT_W-1:0] w_order_count;
  logic [            1:0] w_out_count;
  logic                   w_busy_r;
  logic [DMA_CLIENTS-1:0] w_select_r;
  logic [DMA_CLIENTS-1:0] w_select_nxt;
  logic [      LEN_W-1:0] w_left_r;
  logic                   w_move;
  logic                   w_last_move;
  logic                   w_load;
  logic                   w_out_ready;
  logic                   w_out_valid;
  logic [   AXI_DATA_W:0] w_out_data;
  logic [ AXI_DATA_W-1:0] w_beat;

  // Write response
  logic                   b_order_valid;
  logic                   b_order_ready;
  logic [    ORDER_W-1:0] b_order_data;
  logic [ INFLIGHT_W-1:0] b_order_count;
  logic                   b_handshake;
  logic [   CLIENT_W-1:0] b_client;
  logic [            4:0] b_len;
  logic                   b_error;
  logic [DMA_CLIENTS-1:0] resp;
  logic                   bus_error_r;

  // -------------------------------------------------------------------------
  // Client buffers
  // -------------------------------------------------------------------------
  for (genvar c = 0; c < DMA_CLIENTS; c++) begin : g_buffer
    assign accept[c]        = i_req[c].valid && accepting[c] && buf_in_ready[c] && i_rst_n;
    assign buf_out_ready[c] = (w_move && w_select_r[c]) || drop[c];

    if (c == DMA_STREAM) begin : g_stream
      wgx_dma_stream_fifo #(
          .WIDTH(AXI_DATA_W),
          .DEPTH(STREAM_DEPTH)
      ) u_buffer (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(accept[c]),
          .o_ready(buf_in_ready[c]),
          .i_data (i_req[c].data),
          .o_valid(buf_out_valid[c]),
          .i_ready(buf_out_ready[c]),
          .o_data (buf_out_data[c])
      );
    end else begin : g_flop
      localparam int DEPTH = (c == DMA_CAPTURE) ? CAPTURE_DEPTH :
                             (c == DMA_RECORD)  ? RECORD_DEPTH  : RESULT_DEPTH;

      logic [$clog2(DEPTH+1)-1:0] count;

      wgx_fifo #(
          .WIDTH(AXI_DATA_W),
          .DEPTH(DEPTH)
      ) u_buffer (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(accept[c]),
          .o_ready(buf_in_ready[c]),
          .i_data (i_req[c].data),
          .o_valid(buf_out_valid[c]),
          .i_ready(buf_out_ready[c]),
          .o_data (buf_out_data[c]),
          .o_count(count)
      );

      assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_out_valid[c] == (count != '0));
    end
  end

  // -------------------------------------------------------------------------
  // Data client regions
  // -------------------------------------------------------------------------
  for (genvar c = 0; c < DMA_RECORD; c++) begin : g_region
    localparam int DEPTH = (c == DMA_STREAM)  ? STREAM_DEPTH  :
                           (c == DMA_CAPTURE) ? CAPTURE_DEPTH : RESULT_DEPTH;
    localparam int UNMOVED_W = $clog2(DEPTH + 1);

    // Beats of granted bursts still in the buffer sit ahead of the beats a
    // discard drops, so dropping waits until none is left.
    logic [UNMOVED_W-1:0] unmoved_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        unmoved_r <= '0;
      end else begin
        unmoved_r <= unmoved_r + (grant[c] ? UNMOVED_W'(burst_len[c]) : '0) -
                     UNMOVED_W'(w_move && w_select_r[c]);
      end
    end

    assign drop[c] = dropping[c] && (unmoved_r == '0) && buf_out_valid[c];

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(w_move && w_select_r[c] && drop[c]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) unmoved_r <= UNMOVED_W'(DEPTH));

    wgx_dma_region #(
        .DEPTH(DEPTH)
    ) u_region (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_window     (i_windows[c]),
        .i_open       (i_req[c].open),
        .i_offset     (i_req[c].offset),
        .i_length     (i_req[c].length),
        .i_close      (i_req[c].close),
        .i_discard    (i_req[c].discard),
        .i_accept     (accept[c]),
        .o_accepting  (accepting[c]),
        .o_dropping   (dropping[c]),
        .i_drop       (drop[c]),
        .o_burst_valid(burst_valid[c]),
        .o_burst_addr (burst_addr[c]),
        .o_burst_len  (burst_len[c]),
        .i_grant      (grant[c]),
        .i_resp       (resp[c]),
        .i_resp_len   (b_len),
        .i_resp_error (b_error),
        .o_done       (o_rsp[c].done),
        .o_full       (o_rsp[c].full),
        .o_error      (o_rsp[c].error),
        .o_bytes      (o_rsp[c].bytes)
    );

    assign o_rsp[c].ready = accepting[c] && buf_in_ready[c] && i_rst_n;
  end

  // -------------------------------------------------------------------------
  // Record ring
  // -------------------------------------------------------------------------
  wgx_dma_ring #(
      .DEPTH(RECORD_DEPTH)
  ) u_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_window     (i_windows[DMA_RECORD]),
      .i_ring_rd    (i_ring_rd),
      .i_accept     (accept[DMA_RECORD]),
      .o_accepting  (accepting[DMA_RECORD]),
      .o_burst_valid(burst_valid[DMA_RECORD]),
      .o_burst_addr (burst_addr[DMA_RECORD]),
      .o_burst_len  (burst_len[DMA_RECORD]),
      .i_grant      (grant[DMA_RECORD]),
      .i_resp       (resp[DMA_RECORD]),
      .i_resp_error (b_error),
      .o_ring_wr    (o_ring_wr),
      .o_ring_full  (o_ring_full),
      .o_done       (o_rsp[DMA_RECORD].done),
      .o_error      (o_rsp[DMA_RECORD].error),
      .o_bytes      (o_rsp[DMA_RECORD].bytes)
  );

  assign o_rsp[DMA_RECORD].ready = accepting[DMA_RECORD] && buf_in_ready[DMA_RECORD] && i_rst_n;
  assign drop[DMA_RECORD]        = 1'b0;
  assign o_rsp[DMA_RECORD].full  = o_ring_full;
  assign o_record_written        = o_rsp[DMA_RECORD].done;

  // -------------------------------------------------------------------------
  // Arbitration
  // -------------------------------------------------------------------------
  // The address stage takes a new burst only when it is empty. This costs a
  // cycle between bursts, which the 16-beat data phase hides.
  assign can_issue               = !aw_valid_r && (inflight_r < INFLIGHT_W'(AXI_MAX_OUTSTANDING));

  always_comb begin
    grant        = '0;
    grant_any    = 1'b0;
    grant_client = CLIENT_W'(DMA_STREAM);
    rr_index     = '0;
    if (can_issue) begin
      if (burst_valid[DMA_STREAM]) begin
        grant_any    = 1'b1;
        grant_client = CLIENT_W'(DMA_STREAM);
      end else begin
        for (int k = 0; k < RR_CLIENTS; k++) begin
          rr_index = rr_r + RR_W'(k);
          if (!grant_any && burst_valid[rr_index+1]) begin
            grant_any    = 1'b1;
            grant_client = CLIENT_W'(rr_index) + 1'b1;
          end
        end
      end
    end
    if (grant_any) begin
      grant[grant_client] = 1'b1;
    end
  end

  always_comb begin
    grant_addr = '0;
    grant_len  = '0;
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (grant[c]) begin
        grant_addr = grant_addr | burst_addr[c];
        grant_len  = grant_len | burst_len[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (grant_any && grant_client != CLIENT_W'(DMA_STREAM)) begin
      rr_r <= RR_W'(grant_client);
    end
  end

  // -------------------------------------------------------------------------
  // Write address
  // -------------------------------------------------------------------------
  assign aw_handshake = o_axi_awvalid && i_axi_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r  <= 1'b0;
      aw_addr_r   <= '0;
      aw_len_r    <= '0;
      aw_client_r <= '0;
    end else if (grant_any) begin
      aw_valid_r  <= 1'b1;
      aw_addr_r   <= grant_addr;
      aw_len_r    <= LEN_W'(grant_len - 1'b1);
      aw_client_r <= grant_client;
    end else if (aw_handshake) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else if (grant_any && !b_handshake) begin
      inflight_r <= inflight_r + 1'b1;
    end else if (b_handshake && !grant_any) begin
      inflight_r <= inflight_r - 1'b1;
    end
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awlen   = {{(8 - LEN_W) {1'b0}}, aw_len_r};
  assign o_axi_awsize  = AWSIZE_16B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AWCACHE_NCB;
  assign o_axi_awprot  = AWPROT_DATA;

  // -------------------------------------------------------------------------
  // Write data
  // -------------------------------------------------------------------------
  wgx_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_handshake),
      .o_ready(w_order_ready),
      .i_data ({aw_client_r, aw_len_r}),
      .o_valid(w_order_valid),
      .i_ready(w_load),
      .o_data (w_order_data),
      .o_count(w_order_count)
  );

  assign w_move      = w_busy_r && ((buf_out_valid & w_select_r) != '0) && w_out_ready;
  assign w_last_move = w_move && (w_left_r == '0);
  assign w_load      = w_order_valid && (!w_busy_r || w_last_move);

  always_comb begin
    w_beat       = '0;
    w_select_nxt = '0;
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (w_select_r[c]) begin
        w_beat = w_beat | buf_out_data[c];
      end
      if (w_order_data[ORDER_W-1:LEN_W] == CLIENT_W'(c)) begin
        w_select_nxt[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_busy_r   <= 1'b0;
      w_select_r <= '0;
      w_left_r   <= '0;
    end else if (w_load) begin
      w_busy_r   <= 1'b1;
      w_select_r <= w_select_nxt;
      w_left_r   <= w_order_data[LEN_W-1:0];
    end else if (w_last_move) begin
      w_busy_r <= 1'b0;
    end else if (w_move) begin
      w_left_r <= w_left_r - 1'b1;
    end
  end

  // Output stage, so that wready reaches no client buffer.
  wgx_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(2)
  ) u_w_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_move),
      .o_ready(w_out_ready),
      .i_data ({w_left_r == '0, w_beat}),
      .o_valid(w_out_valid),
      .i_ready(i_axi_wready),
      .o_data (w_out_data),
      .o_count(w_out_count)
  );

  assign o_axi_wvalid = w_out_valid && i_rst_n;
  assign o_axi_wdata  = w_out_data[AXI_DATA_W-1:0];
  assign o_axi_wlast  = w_out_data[AXI_DATA_W];
  assign o_axi_wstrb  = '1;

  // -------------------------------------------------------------------------
  // Write response
  // -------------------------------------------------------------------------
  wgx_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_b_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_handshake),
      .o_ready(b_order_ready),
      .i_data ({aw_client_r, aw_len_r}),
      .o_valid(b_order_valid),
      .i_ready(b_handshake),
      .o_data (b_order_data),
      .o_count(b_order_count)
  );

  // bready follows the reset input, so it is high from the first cycle out
  // of reset. A response with no burst outstanding is ignored.
  assign o_axi_bready = i_rst_n;
  assign b_handshake  = i_axi_bvalid && o_axi_bready && b_order_valid;
  assign b_client     = b_order_data[ORDER_W-1:LEN_W];
  assign b_len        = {1'b0, b_order_data[LEN_W-1:0]} + 1'b1;
  assign b_error      = (i_axi_bresp == AXI_RESP_SLVERR) || (i_axi_bresp == RESP_DECERR);

  for (genvar c = 0; c < DMA_CLIENTS; c++) begin : g_resp
    assign resp[c] = b_handshake && (b_client == CLIENT_W'(c));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_error_r <= 1'b0;
    end else begin
      bus_error_r <= b_handshake && b_error;
    end
  end

  assign o_bus_error = bus_error_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  logic [  AXI_ADDR_W:0] window_lo;
  logic [  AXI_ADDR_W:0] window_hi;
  logic [  AXI_ADDR_W:0] burst_end;
  logic [     LEN_W-1:0] port_len_r         [AXI_MAX_OUTSTANDING];
  logic [           2:0] port_wr_r;
  logic [           2:0] port_rd_r;
  logic [INFLIGHT_W-1:0] port_aw_bursts_r;
  logic [INFLIGHT_W-1:0] port_outstanding_r;
  logic [       LEN_W:0] port_beat_r;
  logic                  w_handshake;

  always_comb begin
    window_lo = '0;
    window_hi = '0;
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (aw_client_r == CLIENT_W'(c)) begin
        window_lo = {1'b0, i_windows[c].base[AXI_ADDR_W-1:8], 8'h00};
        window_hi = window_lo + {9'b0, i_windows[c].size[31:8], 8'h00};
      end
    end
  end
  assign burst_end   = {1'b0, aw_addr_r} + {{(AXI_ADDR_W - LEN_W - 4) {1'b0}}, {1'b0, aw_len_r} + 1'b1, 4'h0};
  assign w_handshake = o_axi_wvalid && i_axi_wready;

  // Port-side bookkeeping of bursts awaiting their data and response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_wr_r          <= '0;
      port_rd_r          <= '0;
      port_aw_bursts_r   <= '0;
      port_outstanding_r <= '0;
      port_beat_r        <= '0;
    end else begin
      if (aw_handshake) begin
        port_len_r[port_wr_r] <= aw_len_r;
        port_wr_r             <= port_wr_r + 1'b1;
      end
      if (w_handshake && o_axi_wlast) begin
        port_rd_r   <= port_rd_r + 1'b1;
        port_beat_r <= '0;
      end else if (w_handshake) begin
        port_beat_r <= port_beat_r + 1'b1;
      end
      port_aw_bursts_r <= port_aw_bursts_r + INFLIGHT_W'(aw_handshake)
                          - INFLIGHT_W'(w_handshake && o_axi_wlast);
      port_outstanding_r <= port_outstanding_r + INFLIGHT_W'(aw_handshake) - INFLIGHT_W'(b_handshake);
    end
  end

  // Burst rules and window
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> aw_addr_r[3:0] == 4'h0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid |-> {1'b0, aw_addr_r[7:4]} + {1'b0, aw_len_r} < 5'(AXI_MAX_BEATS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid |-> {1'b0, aw_addr_r} >= window_lo && burst_end <= window_hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awaddr, o_axi_awlen}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid |-> o_axi_awsize == AWSIZE_16B && o_axi_awburst == 2'b01 &&
                                     o_axi_awcache == AWCACHE_NCB && o_axi_awprot == AWPROT_DATA);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> o_axi_wstrb == '1);

  // Outstanding bursts
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   port_outstanding_r <= INFLIGHT_W'(AXI_MAX_OUTSTANDING));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= INFLIGHT_W'(AXI_MAX_OUTSTANDING));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_handshake |-> w_order_ready && b_order_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> b_order_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_order_count == port_outstanding_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_order_count <= port_aw_bursts_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_out_valid == (w_out_count != '0));

  // Data beats follow their address in order and match its length
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> port_aw_bursts_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_handshake |-> o_axi_wlast == (port_beat_r[LEN_W-1:0] == port_len_r[port_rd_r]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wlast}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_move |-> w_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_busy_r |-> $onehot(w_select_r));

  // Client handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~burst_valid) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grant_any && burst_valid[DMA_STREAM] |-> grant[DMA_STREAM]);

endmodule
