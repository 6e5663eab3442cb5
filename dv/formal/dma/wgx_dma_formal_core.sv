// ---------------------------------------------------------------------------
// wgx_dma_formal_core.sv  DMA with capture, free clients and port-side checks
// ---------------------------------------------------------------------------

module wgx_dma_formal_core
  import wgx_pkg::*;
  import wgx_dma_formal_pkg::*;
#(
    parameter int SETTING = 0,
    parameter int ACTIVE  = 31
) (
    input  logic  i_clk,
    input  free_t i_free,
    output logic  o_aligned,
    output logic  o_boundary,
    output logic  o_fixed,
    output logic  o_window,
    output logic  o_outstanding,
    output logic  o_w_after_aw,
    output logic  o_w_length,
    output logic  o_wstrb,
    output logic  o_aw_held,
    output logic  o_w_held,
    output logic  o_priority,
    output logic  o_cap_open,
    output logic  o_cap_beats,
    output logic  o_cap_abort,
    output logic  o_cap_done,
    output logic  o_cap_region,
    output logic  o_region,
    output logic  o_beat_source,
    output logic  o_discard_beats,
    output logic  o_discard_grant,
    output logic  o_done_beats,
    output logic  o_done_bytes,
    output logic  o_ring,
    output logic  o_reach_outstanding,
    output logic  o_reach_full,
    output logic  o_reach_capture,
    output logic  o_reach_priority,
    output logic  o_reach_scope,
    output logic  o_reach_discard,
    output logic  o_reach_discard_done,
    output logic  o_reach_cap_discard
);

  localparam int LEN_SLOTS = 16;
  // Settings: 0 free clients, 1 the capture alone, 2 the deep run
  localparam bit CAPTURE = SETTING != 0;
  localparam bit ALONE = SETTING == 1;
  localparam bit DEEP = SETTING == 2;
  localparam int BUFFER_DEPTH = DEEP ? 32 : 16;
  localparam int DEEP_BEATS = 17;
  localparam int COUNT_W = 5;
  localparam int CLIENT_SLOTS = 8;
  localparam int BASE_W = 16;
  localparam int SIZE_W = 13;
  localparam int SPAN_W = 14;

  logic                          started_r;
  logic                          rst_n;
  dma_req_t    [DMA_CLIENTS-1:0] req;
  logic        [           15:0] ring_rd;
  logic                          awready;
  logic                          wready;
  logic        [            1:0] bresp;
  dma_window_t [DMA_CLIENTS-1:0] windows;
  dma_rsp_t    [DMA_CLIENTS-1:0] rsp;
  logic        [           15:0] ring_wr;
  logic                          ring_full;
  logic                          record_written;
  logic                          bus_error;
  logic                          awvalid;
  logic        [ AXI_ADDR_W-1:0] awaddr;
  logic        [            7:0] awlen;
  logic        [            2:0] awsize;
  logic        [            1:0] awburst;
  logic        [            3:0] awcache;
  logic        [            2:0] awprot;
  logic                          wvalid;
  logic        [ AXI_DATA_W-1:0] wdata;
  logic        [ AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          bvalid;
  logic                          bready;

  // Reset in the first cycle, and at will later when the capture runs
  // alone. Elsewhere a reset in a later cycle is left out, because the
  // registers without reset and the buffer RAMs start free, so every run
  // after such a reset is a prefix of a run from the first reset. Free
  // windows are taken in the first cycle and the DMA copies them a cycle
  // later, so with free windows the reset lasts two cycles, as windows are
  // set up before any command uses them.
  logic                          settled_r;

  initial started_r = 1'b0;
  initial settled_r = 1'b0;
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    settled_r <= started_r;
  end
  assign rst_n = (DEEP ? started_r : settled_r) && (!ALONE || i_free.rst_n);

  // -------------------------------------------------------------------------
  // Capture client at small size
  // -------------------------------------------------------------------------
  // Scopes on the ADC probe with its own triggers (rise, fall, level). pre and
  // post keep within the 16-cycle ring, and the region comes from the free
  // offset and length of client 1.
  localparam int CAP_CYCLES = 16;

  eng_cmd_t                  cap_cmd;
  eng_rsp_t                  cap_rsp;
  dma_req_t                  cap_req;
  gate_ctx_t                 cap_ctx;
  adc_t          [LANES-1:0] cap_sample;
  fvec_t                     cap_fe;
  rblk_t                     cap_rblk;
  ablk_t                     cap_align;
  eblk_t                     cap_err;
  cblk_t                     cap_chk;
  timing_probe_t             cap_timing;
  logic          [      2:0] cap_trigger;
  logic          [      3:0] cap_post;

  assign cap_trigger = i_free.cap.trigger[1] ? 3'd5 : {2'b00, i_free.cap.trigger[0]};
  assign cap_post    = {1'b0, i_free.cap.post} + 4'd1;

  always_comb begin
    cap_cmd = '0;
    cap_cmd.arm = i_free.cap.arm && !cap_rsp.busy && rst_n;
    cap_cmd.abort = i_free.cap.abort && cap_rsp.busy && rst_n;
    cap_cmd.desc[0] = 32'(OP_SCOPE);
    cap_cmd.desc[1] = {23'b0, i_free.cap.falling, 1'b0, cap_trigger, 4'b0};
    cap_cmd.desc[2] = {26'b0, i_free.cap.pre, 3'b0};
    cap_cmd.desc[3] = {25'b0, cap_post, 3'b0};
    cap_cmd.desc[4] = DEEP ? '0 : 32'(i_free.req[DMA_CAPTURE].offset[SPAN_W-1:0]);
    cap_cmd.desc[5] = DEEP ? {20'h00000, i_free.req[DMA_CAPTURE].length[11:0]} :
        32'(i_free.req[DMA_CAPTURE].length[SPAN_W-1:0]);
    cap_cmd.desc[6] = 32'($signed(i_free.cap.level));
    for (int i = 0; i < LANES; i++) cap_sample[i] = i_free.cap.sample;
  end

  assign cap_ctx    = '0;
  assign cap_fe     = '0;
  assign cap_rblk   = '0;
  assign cap_align  = '0;
  assign cap_err    = '0;
  assign cap_chk    = '0;
  assign cap_timing = '0;

  wgx_capture #(
      .CYCLES(CAP_CYCLES)
  ) u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_ctx         (cap_ctx),
      .i_sample_valid(i_free.cap.sample_valid),
      .i_sample      (cap_sample),
      .i_read_gate   (i_free.cap.read_gate),
      .i_fe          (cap_fe),
      .i_rblk        (cap_rblk),
      .i_align       (cap_align),
      .i_err         (cap_err),
      .i_chk         (cap_chk),
      .i_timing      (cap_timing),
      .i_cmd         (cap_cmd),
      .o_rsp         (cap_rsp),
      .o_dma_req     (cap_req),
      .i_dma_rsp     (rsp[DMA_CAPTURE])
  );

  // Offsets and lengths reach just past the largest window. With the
  // capture, it drives client 1, and when it runs alone the other clients
  // stay idle. A client outside ACTIVE never opens a region or offers a
  // beat. Every beat carries its tag (client, region number and beat
  // number), so the port side can tell where each written beat came from.
  //
  // In the deep run the stream, histogram and averager clients each open a
  // 17-beat region at offset 0, offer a beat every cycle, close and open
  // again after done, and the record client offers a beat every cycle. So
  // each of them has a 16-beat burst and a 1-beat tail in flight early.
  //
  // A free client discards at most once in a region, at any time from the
  // cycle after its open to its done, also after a close, but never in the
  // cycle of an open, a close or a beat. The capture unit drives its own
  // discard.
  logic [DMA_CLIENTS-1:0] deep_active_r;
  logic [DMA_CLIENTS-1:0] deep_closed_r;
  logic [            4:0] deep_beats_r  [ DMA_CLIENTS];

  logic [DMA_CLIENTS-1:0] region_r;
  logic [DMA_CLIENTS-1:0] discarded_r;
  logic [  TAG_GEN_W-1:0] gen_r         [CLIENT_SLOTS];
  logic [TAG_INDEX_W-1:0] accepted_r    [CLIENT_SLOTS];

  always_comb begin
    beat_tag_t tag;
    req = i_free.req;
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      req[c].offset = DEEP ? '0 : 32'(i_free.req[c].offset[SPAN_W-1:0]);
      req[c].length = DEEP ? {20'h00000, i_free.req[c].length[11:0]} :
          32'(i_free.req[c].length[SPAN_W-1:0]);
      if (DEEP && c != DMA_CAPTURE && c != DMA_RECORD) begin
        req[c].open   = started_r && !deep_active_r[c];
        req[c].length = 32'(16 * DEEP_BEATS);
        req[c].valid  = deep_active_r[c] && deep_beats_r[c] < 5'(DEEP_BEATS);
        req[c].close  = deep_active_r[c] && deep_beats_r[c] == 5'(DEEP_BEATS) && !deep_closed_r[c];
      end
    end
    if (DEEP) begin
      req[DMA_RECORD].valid = 1'b1;
    end
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (!ACTIVE[c]) begin
        req[c].open  = 1'b0;
        req[c].valid = 1'b0;
        req[c].close = 1'b0;
      end
    end
    if (ALONE) begin
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        req[c].open  = 1'b0;
        req[c].valid = 1'b0;
        req[c].close = 1'b0;
      end
    end
    if (CAPTURE) begin
      req[DMA_CAPTURE] = cap_req;
    end

    // discard of the free clients
    for (int c = 0; c < DMA_RECORD; c++) begin
      if (!(CAPTURE && c == DMA_CAPTURE)) begin
        req[c].discard = ACTIVE[c] && i_free.req[c].discard && region_r[c] && !discarded_r[c];
        if (req[c].discard) begin
          req[c].open  = 1'b0;
          req[c].close = 1'b0;
          req[c].valid = 1'b0;
        end
      end
    end
    req[DMA_RECORD].discard = 1'b0;

    // tagged data
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      tag         = '{client: 3'(c), gen: gen_r[c], index: accepted_r[c]};
      req[c].data = AXI_DATA_W'(tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      deep_active_r <= '0;
      deep_closed_r <= '0;
      for (int c = 0; c < DMA_CLIENTS; c++) deep_beats_r[c] <= '0;
    end else begin
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (req[c].open) begin
          deep_active_r[c] <= 1'b1;
          deep_closed_r[c] <= 1'b0;
          deep_beats_r[c]  <= '0;
        end else if (rsp[c].done) begin
          deep_active_r[c] <= 1'b0;
        end
        if (req[c].close) deep_closed_r[c] <= 1'b1;
        if (req[c].valid && rsp[c].ready) deep_beats_r[c] <= deep_beats_r[c] + 1'b1;
      end
    end
  end

  assign ring_rd = i_free.ring_rd;
  assign awready = DEEP || i_free.awready;
  assign wready  = DEEP || i_free.wready;
  assign bresp   = i_free.bresp;

  // Windows are taken in the first cycle and then stay put. A base lies
  // below 64 KiB and a window holds less than 8 KiB. The deep run
  // gives client c the 4 KiB window at 4 KiB * c, and its regions start at
  // offset 0, so its address arithmetic folds to constants.
  if (DEEP) begin : g_deep_windows
    for (genvar c = 0; c < DMA_CLIENTS; c++) begin : g_window
      assign windows[c].base = AXI_ADDR_W'(c) << 12;
      assign windows[c].size = 32'h0000_1000;
    end
  end else begin : g_free_windows
    always_ff @(posedge i_clk) begin
      if (!started_r) begin
        for (int c = 0; c < DMA_CLIENTS; c++) begin
          windows[c].base <= AXI_ADDR_W'(i_free.windows[c].base[BASE_W-1:0]);
          windows[c].size <= 32'(i_free.windows[c].size[SIZE_W-1:0]);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Device at small size
  // -------------------------------------------------------------------------
  wgx_dma #(
      .STREAM_DEPTH (BUFFER_DEPTH),
      .CAPTURE_DEPTH(BUFFER_DEPTH),
      .RESULT_DEPTH (BUFFER_DEPTH)
  ) u_dma (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_windows       (windows),
      .i_req           (req),
      .o_rsp           (rsp),
      .i_ring_rd       (ring_rd),
      .o_ring_wr       (ring_wr),
      .o_ring_full     (ring_full),
      .o_record_written(record_written),
      .o_bus_error     (bus_error),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bresp     (bresp)
  );

  // -------------------------------------------------------------------------
  // Port bookkeeping
  // -------------------------------------------------------------------------
  logic                    aw_handshake;
  logic                    w_handshake;
  logic                    b_handshake;
  logic [             3:0] len_r         [LEN_SLOTS];
  logic [             3:0] len_wr_r;
  logic [             3:0] len_rd_r;
  logic [             2:0] client_r      [LEN_SLOTS];
  logic [             3:0] b_rd_r;
  logic [     COUNT_W-1:0] awaiting_w_r;
  logic [     COUNT_W-1:0] awaiting_b_r;
  logic [     COUNT_W-1:0] outstanding_r;
  logic [             4:0] beat_r;
  logic                    aw_stall_r;
  logic [AXI_ADDR_W+8-1:0] aw_held_r;
  logic                    w_stall_r;
  logic                    w_held_r;
  logic [    AXI_ADDR_W:0] burst_end;
  logic [ DMA_CLIENTS-1:0] in_window;

  // The subordinate answers only bursts whose data it has taken.
  assign bvalid       = i_free.bvalid && (awaiting_b_r != '0);
  assign aw_handshake = awvalid && awready;
  assign w_handshake  = wvalid && wready;
  assign b_handshake  = bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      len_wr_r      <= '0;
      len_rd_r      <= '0;
      b_rd_r        <= '0;
      awaiting_w_r  <= '0;
      awaiting_b_r  <= '0;
      outstanding_r <= '0;
      beat_r        <= '0;
      aw_stall_r    <= 1'b0;
      w_stall_r     <= 1'b0;
    end else begin
      if (aw_handshake) begin
        len_r[len_wr_r]    <= awlen[3:0];
        client_r[len_wr_r] <= u_dma.aw_client_r;
        len_wr_r           <= len_wr_r + 1'b1;
      end
      if (b_handshake) begin
        b_rd_r <= b_rd_r + 1'b1;
      end
      if (w_handshake && wlast) begin
        len_rd_r <= len_rd_r + 1'b1;
        beat_r   <= '0;
      end else if (w_handshake) begin
        beat_r <= beat_r + 1'b1;
      end
      awaiting_w_r  <= awaiting_w_r + COUNT_W'(aw_handshake) - COUNT_W'(w_handshake && wlast);
      awaiting_b_r  <= awaiting_b_r + COUNT_W'(w_handshake && wlast) - COUNT_W'(b_handshake);
      outstanding_r <= outstanding_r + COUNT_W'(aw_handshake) - COUNT_W'(b_handshake);
      aw_stall_r    <= awvalid && !awready;
      w_stall_r     <= wvalid && !wready;
    end
    aw_held_r <= {awaddr, awlen};
    w_held_r  <= wlast;
  end

  assign burst_end = {1'b0, awaddr} + {{(AXI_ADDR_W - 8) {1'b0}}, awlen[3:0] + 5'd1, 4'h0};

  for (genvar c = 0; c < DMA_CLIENTS; c++) begin : g_window
    logic [AXI_ADDR_W:0] lo;
    logic [AXI_ADDR_W:0] hi;
    assign lo           = {1'b0, windows[c].base[AXI_ADDR_W-1:8], 8'h00};
    assign hi           = lo + {9'b0, windows[c].size[31:8], 8'h00};
    assign in_window[c] = ({1'b0, awaddr} >= lo) && (burst_end <= hi);
  end

  // -------------------------------------------------------------------------
  // Regions and tagged beats
  // -------------------------------------------------------------------------
  // Beats are counted per client as accepted, granted and written, and a
  // discard freezes the granted count as the beats the region may still
  // write. A region lasts from an open the device takes to its done.
  logic      [DMA_CLIENTS-1:0] open_now;
  logic      [DMA_CLIENTS-1:0] discard_now;
  logic      [TAG_INDEX_W-1:0] granted_r     [CLIENT_SLOTS];
  logic      [TAG_INDEX_W-1:0] allowed_r     [CLIENT_SLOTS];
  logic      [TAG_INDEX_W-1:0] written_r     [CLIENT_SLOTS];
  logic      [    COUNT_W-1:0] client_out_r  [CLIENT_SLOTS];
  logic      [   AXI_ADDR_W:0] region_lo_r   [CLIENT_SLOTS];
  logic      [   AXI_ADDR_W:0] region_hi_r   [CLIENT_SLOTS];
  logic      [   AXI_ADDR_W:0] open_lo       [ DMA_CLIENTS];
  logic      [   AXI_ADDR_W:0] open_hi       [ DMA_CLIENTS];
  logic      [   AXI_ADDR_W:0] open_window_hi[ DMA_CLIENTS];
  logic      [            2:0] aw_client;
  logic      [            2:0] w_client;
  logic      [            2:0] b_client;
  beat_tag_t                   w_expected;

  assign aw_client = u_dma.aw_client_r;
  assign w_client  = client_r[len_rd_r];
  assign b_client  = client_r[b_rd_r];

  always_comb begin
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      open_now[c] = c != DMA_RECORD && req[c].open && !region_r[c];
      discard_now[c] = c != DMA_RECORD && req[c].discard && region_r[c];

      // region limits as the device cuts them, in beats
      open_window_hi[c] = {1'b0, windows[c].base[AXI_ADDR_W-1:8], 8'h00} +
          {9'b0, windows[c].size[31:8], 8'h00};
      open_lo[c] = {1'b0, windows[c].base[AXI_ADDR_W-1:8], 8'h00} + {9'b0, req[c].offset[31:8], 8'h00};
      open_hi[c] = open_lo[c] + {9'b0, req[c].length[31:4], 4'h0};
      if (req[c].length[31:4] == '0 || open_hi[c] > open_window_hi[c]) begin
        open_hi[c] = open_window_hi[c];
      end
    end
  end

  // Tracking arrays have a slot for every client code, so that a code past
  // the last client reads zero.
  always_ff @(posedge i_clk) begin
    for (int c = DMA_CLIENTS; c < CLIENT_SLOTS; c++) begin
      gen_r[c]        <= '0;
      accepted_r[c]   <= '0;
      granted_r[c]    <= '0;
      allowed_r[c]    <= '0;
      written_r[c]    <= '0;
      client_out_r[c] <= '0;
      region_lo_r[c]  <= '0;
      region_hi_r[c]  <= '0;
    end
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (!rst_n) begin
        region_r[c]     <= 1'b0;
        discarded_r[c]  <= 1'b0;
        gen_r[c]        <= '0;
        accepted_r[c]   <= '0;
        granted_r[c]    <= '0;
        allowed_r[c]    <= '0;
        written_r[c]    <= '0;
        client_out_r[c] <= '0;
        region_lo_r[c]  <= '0;
        region_hi_r[c]  <= '0;
      end else begin
        if (open_now[c]) begin
          region_r[c]    <= 1'b1;
          discarded_r[c] <= 1'b0;
          gen_r[c]       <= gen_r[c] + 1'b1;
          accepted_r[c]  <= '0;
          granted_r[c]   <= '0;
          allowed_r[c]   <= '0;
          written_r[c]   <= '0;
          region_lo_r[c] <= open_lo[c];
          region_hi_r[c] <= open_hi[c];
        end else begin
          if (c != DMA_RECORD && rsp[c].done) begin
            region_r[c] <= 1'b0;
          end
          if (discard_now[c]) begin
            discarded_r[c] <= 1'b1;
            allowed_r[c]   <= granted_r[c];
          end
          if (req[c].valid && rsp[c].ready) begin
            accepted_r[c] <= accepted_r[c] + 1'b1;
          end
          if (u_dma.grant[c]) begin
            granted_r[c] <= granted_r[c] + TAG_INDEX_W'(u_dma.grant_len);
          end
          if (w_handshake && w_client == 3'(c)) begin
            written_r[c] <= written_r[c] + 1'b1;
          end
        end
        client_out_r[c] <= client_out_r[c] + COUNT_W'(aw_handshake && aw_client == 3'(c)) -
            COUNT_W'(b_handshake && b_client == 3'(c));
      end
    end
  end

  assign w_expected = '{client: w_client, gen: gen_r[w_client], index: written_r[w_client]};

  // Record ring index, one step in the cycle after each record response
  logic        ring_checked_r;
  logic        ring_step_r;
  logic [15:0] ring_wr_r;

  always_ff @(posedge i_clk) begin
    ring_checked_r <= rst_n;
    ring_step_r    <= b_handshake && b_client == 3'(DMA_RECORD);
    ring_wr_r      <= ring_wr;
  end

  // Capture region, beats and aborts
  logic                cap_open_r;
  logic                cap_aborted_r;
  logic                cap_dma_done_r;
  logic [         4:0] cap_beats_r;
  logic [         4:0] cap_limit_r;
  logic [AXI_ADDR_W:0] cap_lo_r;
  logic [AXI_ADDR_W:0] cap_hi_r;
  logic [AXI_ADDR_W:0] cap_window_lo;
  logic [AXI_ADDR_W:0] cap_window_hi;
  logic [AXI_ADDR_W:0] cap_open_lo;
  logic [AXI_ADDR_W:0] cap_open_hi;

  assign cap_window_lo = {1'b0, windows[DMA_CAPTURE].base[AXI_ADDR_W-1:8], 8'h00};
  assign cap_window_hi = cap_window_lo + {9'b0, windows[DMA_CAPTURE].size[31:8], 8'h00};
  assign cap_open_lo = cap_window_lo + {9'b0, cap_req.offset[31:8], 8'h00};
  assign cap_open_hi   = (cap_req.length == '0 ||
                          cap_open_lo + {9'b0, cap_req.length} > cap_window_hi) ?
      cap_window_hi : cap_open_lo + {9'b0, cap_req.length};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cap_open_r     <= 1'b0;
      cap_aborted_r  <= 1'b0;
      cap_dma_done_r <= 1'b0;
      cap_beats_r    <= '0;
      cap_limit_r    <= '0;
      cap_lo_r       <= '0;
      cap_hi_r       <= '0;
    end else begin
      if (cap_req.open) begin
        cap_open_r  <= 1'b1;
        cap_beats_r <= '0;
        cap_lo_r    <= cap_open_lo;
        cap_hi_r    <= cap_open_hi;
      end else if (rsp[DMA_CAPTURE].done) begin
        cap_open_r <= 1'b0;
      end
      if (cap_req.valid && rsp[DMA_CAPTURE].ready) begin
        cap_beats_r <= cap_beats_r + 1'b1;
      end
      if (cap_cmd.arm) begin
        cap_aborted_r <= 1'b0;
        cap_beats_r   <= '0;
        cap_limit_r   <= 5'(i_free.cap.pre) + 5'(cap_post);
      end else if (cap_cmd.abort) begin
        cap_aborted_r <= 1'b1;
      end
      cap_dma_done_r <= rsp[DMA_CAPTURE].done;
    end
  end

  // -------------------------------------------------------------------------
  // Checks, each true when it holds
  // -------------------------------------------------------------------------
  always_comb begin
    // burst rules
    o_aligned = !(rst_n && awvalid) || (awaddr[3:0] == 4'h0 && awlen[7:4] == 4'h0);
    o_boundary = !(rst_n && awvalid) || ({1'b0, awaddr[7:4]} + {1'b0, awlen[3:0]} <= 5'd15);
    o_fixed = !(rst_n && awvalid) || (awsize == 3'b100 && awburst == 2'b01 && awcache == 4'b0011 &&
                                      awprot == 3'b000);
    // own window, and for a data client its own region
    o_window = !(rst_n && awvalid) || (aw_client < 3'(DMA_CLIENTS) && in_window[aw_client]);
    o_region = !(rst_n && awvalid && aw_client < 3'(DMA_RECORD)) ||
               ({1'b0, awaddr} >= region_lo_r[aw_client] && burst_end <= region_hi_r[aw_client]);
    // outstanding bursts
    o_outstanding = !rst_n || (outstanding_r <= COUNT_W'(AXI_MAX_OUTSTANDING));
    // data after its address, and as long as it
    o_w_after_aw = !(rst_n && wvalid) || (awaiting_w_r != '0);
    o_w_length = !(rst_n && w_handshake) || (wlast == (beat_r[3:0] == len_r[len_rd_r]) && beat_r[4] == 1'b0);
    o_wstrb = !(rst_n && wvalid) || (wstrb == '1);
    // held under backpressure
    o_aw_held = !(rst_n && aw_stall_r) || (awvalid && {awaddr, awlen} == aw_held_r);
    o_w_held = !(rst_n && w_stall_r) || (wvalid && wlast == w_held_r);
    // the stream client goes first
    o_priority = !(rst_n && u_dma.grant_any && u_dma.burst_valid[DMA_STREAM]) ||
                 u_dma.grant[DMA_STREAM];
    // capture drain: beats only into its open region, no more than pre + post,
    // none after an abort, done only after the region is done
    o_cap_open = !CAPTURE || !rst_n ||
                 !(cap_req.valid && !cap_open_r) && !(cap_req.open && cap_open_r);
    o_cap_beats = !CAPTURE || !rst_n || cap_beats_r <= cap_limit_r;
    o_cap_abort = !CAPTURE || !(rst_n && cap_aborted_r && cap_req.valid);
    o_cap_done = !CAPTURE || !(rst_n && cap_rsp.done) || cap_dma_done_r;
    o_cap_region = !CAPTURE || !(rst_n && awvalid && u_dma.aw_client_r == 3'(DMA_CAPTURE)) ||
                   ({1'b0, awaddr} >= cap_lo_r && burst_end <= cap_hi_r);
    // every written beat is the next beat of its burst's client and region,
    // and after a discard only beats of earlier grants are written
    o_beat_source = !(rst_n && w_handshake) ||
                    (w_client < 3'(DMA_CLIENTS) && wdata == AXI_DATA_W'(w_expected));
    o_discard_beats = !(rst_n && w_handshake && w_client < 3'(DMA_RECORD) && discarded_r[w_client]) ||
                      written_r[w_client] < allowed_r[w_client];
    o_discard_grant = 1'b1;
    o_done_beats = 1'b1;
    o_done_bytes = 1'b1;
    for (int c = 0; c < DMA_RECORD; c++) begin
      if (rst_n && u_dma.grant[c] && (discarded_r[c] || discard_now[c])) begin
        o_discard_grant = 1'b0;
      end
      // done after the last response, with every beat written or dropped
      if (rst_n && rsp[c].done) begin
        if (client_out_r[c] != '0 ||
            written_r[c] != (discarded_r[c] ? allowed_r[c] : accepted_r[c])) begin
          o_done_beats = 1'b0;
        end
        if (rsp[c].bytes != {20'b0, written_r[c], 4'h0}) begin
          o_done_bytes = 1'b0;
        end
      end
    end
    // the record ring moves only on record responses
    o_ring = !(rst_n && ring_checked_r) || ring_wr == ring_wr_r + 16'(ring_step_r);
  end

  // -------------------------------------------------------------------------
  // Reached states, for the covers
  // -------------------------------------------------------------------------
  assign o_reach_outstanding = rst_n && outstanding_r == COUNT_W'(AXI_MAX_OUTSTANDING);
  assign o_reach_full = rst_n && aw_handshake && awlen == 8'(AXI_MAX_BEATS - 1);
  assign o_reach_capture = CAPTURE && rst_n && aw_handshake && u_dma.aw_client_r == 3'(DMA_CAPTURE);
  assign o_reach_priority = rst_n && u_dma.grant[DMA_STREAM] &&
                            (u_dma.burst_valid & ~(DMA_CLIENTS'(1) << DMA_STREAM)) != '0;
  assign o_reach_scope = CAPTURE && rst_n && cap_rsp.done && cap_rsp.status == ST_DONE &&
                         cap_rsp.result[1] != '0;

  // A discard with bursts outstanding and beats to drop, and the done of a
  // discarded region that dropped beats
  always_comb begin
    o_reach_discard      = 1'b0;
    o_reach_discard_done = 1'b0;
    for (int c = 0; c < DMA_RECORD; c++) begin
      if (rst_n && discard_now[c] && client_out_r[c] != '0 && accepted_r[c] != granted_r[c]) begin
        o_reach_discard = 1'b1;
      end
      if (rst_n && rsp[c].done && discarded_r[c] && accepted_r[c] != allowed_r[c]) begin
        o_reach_discard_done = 1'b1;
      end
    end
  end

  assign o_reach_cap_discard = CAPTURE && rst_n && discard_now[DMA_CAPTURE] &&
                               client_out_r[DMA_CAPTURE] != '0;

endmodule
