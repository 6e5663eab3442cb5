// ---------------------------------------------------------------------------
// tb_dma_random.sv  Random five-client DMA traffic against a checking memory
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  // -------------------------------------------------------------------------
  // Settings
  // -------------------------------------------------------------------------
  localparam int CYCLE_LIMIT = 300000;
  localparam int QUIET_LIMIT = 30000;
  localparam int DATA_CLIENTS = DMA_RECORD;
  localparam int READY_PERCENT = 60;
  localparam int ERROR_PERCENT = 4;
  localparam int B_DELAY_MAX = 24;
  localparam int STATE_IDLE = 0;
  localparam int STATE_SEND = 1;
  localparam int STATE_CLOSE = 2;
  localparam int STATE_WAIT = 3;
  localparam int KIND_STANDALONE = 15;

  typedef struct {
    longint addr;
    int     len;
    int     client;
    int     record;
  } burst_t;

  typedef struct {
    int         client;
    int         len;
    int         record;
    longint     due;
    logic [1:0] resp;
  } resp_t;

  // -------------------------------------------------------------------------
  // Clock, reset and device
  // -------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  dma_window_t [DMA_CLIENTS-1:0] windows;
  dma_req_t    [DMA_CLIENTS-1:0] req;
  dma_rsp_t    [DMA_CLIENTS-1:0] rsp;
  logic        [           15:0] ring_rd;
  logic        [           15:0] ring_wr;
  logic                          ring_full;
  logic                          record_written;
  logic                          bus_error;

  logic                          awvalid;
  logic                          awready;
  logic        [ AXI_ADDR_W-1:0] awaddr;
  logic        [            7:0] awlen;
  logic        [            2:0] awsize;
  logic        [            1:0] awburst;
  logic        [            3:0] awcache;
  logic        [            2:0] awprot;
  logic                          wvalid;
  logic                          wready;
  logic        [ AXI_DATA_W-1:0] wdata;
  logic        [ AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          bvalid;
  logic                          bready;
  logic        [            1:0] bresp;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  wgx_dma u_dut (
      .i_clk           (clk),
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
  // Model state
  // -------------------------------------------------------------------------
  int                      errors;
  longint                  cycle;
  longint                  data_serial;

  // Knobs set by the phase sequence
  bit                      traffic_on;
  bit                      host_slow;

  // Memory
  logic   [AXI_DATA_W-1:0] mem               [longint];
  logic   [AXI_DATA_W-1:0] expected          [longint];

  // Data clients
  int                      state             [DATA_CLIENTS];
  int                      delay             [DATA_CLIENTS];
  longint                  next_start        [DATA_CLIENTS];
  int                      next_size         [DATA_CLIENTS];
  longint                  reg_start         [DATA_CLIENTS];
  int                      reg_size          [DATA_CLIENTS];
  int                      target            [DATA_CLIENTS];
  int                      sent              [DATA_CLIENTS];
  int                      written           [DATA_CLIENTS];
  bit                      closed            [DATA_CLIENTS];
  bit                      discarded         [DATA_CLIENTS];
  int                      aw_beats          [DATA_CLIENTS];
  longint                  aw_allowed        [DATA_CLIENTS];
  int                      discards;
  bit                      reg_error         [DATA_CLIENTS];
  logic   [          31:0] reg_bytes         [DATA_CLIENTS];
  int                      regions           [DATA_CLIENTS];
  logic   [AXI_DATA_W-1:0] reg_data          [DATA_CLIENTS] [$];

  // Record client and host
  logic   [AXI_DATA_W-1:0] rec_beats         [longint];
  int                      rec_created;
  int                      rec_beat;
  int                      rec_claimed;
  int                      rec_aw;
  int                      rec_done_count;
  int                      host_delay;
  logic   [          15:0] ring_wr_model;
  bit                      ring_b_prev;
  bit                      ring_b_error_prev;
  bit                      bus_error_prev;
  bit                      full_hist         [           2];

  // Subordinate
  burst_t                  aw_q              [           $];
  resp_t                   b_q               [           $];
  int                      w_burst;
  int                      w_beat;
  int                      outstanding;
  int                      bursts_seen;
  int                      error_resps;
  int                      full_refusals;
  int                      most_outstanding;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  function automatic longint window_base(int c);
    return longint'({windows[c].base[AXI_ADDR_W-1:8], 8'h00});
  endfunction

  function automatic longint window_size(int c);
    return longint'({windows[c].size[31:8], 8'h00});
  endfunction

  function automatic longint ring_slots();
    return window_size(DMA_RECORD) / 256;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] fresh_data();
    data_serial++;
    return {$urandom, $urandom, $urandom, data_serial[31:0]};
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Region of a data client: beat address of the first beat and beat count
  task automatic plan_region(int c);
    longint size;
    longint offset;
    longint length;
    size = window_size(c);
    offset = 256 * longint'($urandom_range(0, int'(size / 256) - 1));
    length = ($urandom_range(0, 1) == 0) ? 0 :
        16 * longint'($urandom_range(1, int'((size - offset) / 16)));
    req[c].offset <= 32'(offset);
    req[c].length <= 32'(length);
    next_start[c] = (window_base(c) + offset) / 16;
    next_size[c]  = int'(((length == 0) ? size - offset : length) / 16);
  endtask

  task automatic queue_record(int kind, logic [31:0] bytes, bit error);
    rec_beats[longint'(rec_created)*16] = {32'(error), bytes, 32'(kind), 32'(rec_created)};
    for (int b = 1; b < RECORD_BEATS; b++) begin
      rec_beats[longint'(rec_created)*16+b] = fresh_data();
    end
    rec_created++;
  endtask

  // Ring full as specified, from the record claims and the host's index
  function automatic bit ring_full_model();
    logic [15:0] fill;
    fill = 16'(rec_claimed) - ring_rd;
    return (ring_slots() == 0) || (longint'(fill) >= ring_slots());
  endfunction

  // -------------------------------------------------------------------------
  // Reset of the models
  // -------------------------------------------------------------------------
  task automatic reset_models();
    for (int c = 0; c < DATA_CLIENTS; c++) begin
      state[c]     = STATE_IDLE;
      delay[c]     = 0;
      reg_size[c]  = -1;
      sent[c]      = 0;
      written[c]   = 0;
      closed[c]    = 1'b0;
      discarded[c] = 1'b0;
      aw_beats[c]  = 0;
      aw_allowed[c] = -1;
      reg_error[c] = 1'b0;
      reg_bytes[c] = '0;
      reg_data[c].delete();
    end
    rec_beats.delete();
    rec_created       = 0;
    rec_beat          = 0;
    rec_claimed       = 0;
    rec_aw            = 0;
    rec_done_count    = 0;
    host_delay        = 0;
    ring_wr_model     = '0;
    ring_b_prev       = 1'b0;
    ring_b_error_prev = 1'b0;
    bus_error_prev    = 1'b0;
    full_hist         = '{1'b1, 1'b1};
    aw_q.delete();
    b_q.delete();
    w_burst     = 0;
    w_beat      = 0;
    outstanding = 0;
  endtask

  // -------------------------------------------------------------------------
  // Checks of the outputs against the models
  // -------------------------------------------------------------------------
  task automatic check_outputs();
    if (!rst_n) begin
      if (awvalid || wvalid || bready) begin
        fail("AXI4 valid or bready high in reset");
      end
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (rsp[c].ready) begin
          fail($sformatf("client %0d ready in reset", c));
        end
      end
      return;
    end

    if (!bready) begin
      fail("bready low out of reset");
    end
    if (awvalid && (awsize != 3'b100 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000)) begin
      fail("fixed AW signal wrong");
    end
    if (wvalid && wstrb != '1) begin
      fail("wstrb not all ones");
    end

    for (int c = 0; c < DATA_CLIENTS; c++) begin
      bit done_model;
      done_model = (state[c] == STATE_WAIT) && closed[c] && (written[c] == sent[c]);
      // After a discard the dropping of unissued beats sets the cycle of done
      if (discarded[c]) begin
        done_model = rsp[c].done;
        if (rsp[c].done && (written[c] != aw_beats[c] || aw_allowed[c] >= 0)) begin
          fail($sformatf("client %0d done after a discard with %0d of %0d issued beats written",
                         c, written[c], aw_beats[c]));
        end
      end
      if (rsp[c].done != done_model) begin
        fail($sformatf(
             "client %0d done %0b, model %0b (sent %0d written %0d)",
             c,
             rsp[c].done,
             done_model,
             sent[c],
             written[c]
             ));
      end
      if (rsp[c].full != (reg_size[c] >= 0 && sent[c] == reg_size[c])) begin
        fail($sformatf(
             "client %0d full %0b with %0d of %0d beats", c, rsp[c].full, sent[c], reg_size[c]));
      end
      if (rsp[c].ready && (state[c] == STATE_IDLE || closed[c] || sent[c] >= reg_size[c])) begin
        fail($sformatf("client %0d ready outside an open region with room", c));
      end
      if (rsp[c].bytes != reg_bytes[c]) begin
        fail($sformatf("client %0d bytes %0d, model %0d", c, rsp[c].bytes, reg_bytes[c]));
      end
      if (rsp[c].error != reg_error[c]) begin
        fail($sformatf("client %0d error %0b, model %0b", c, rsp[c].error, reg_error[c]));
      end
    end

    if (rsp[DMA_RECORD].done != ring_b_prev || record_written != ring_b_prev) begin
      fail("record done or record_written not in the cycle after the record's write response");
    end
    if (ring_b_prev && rsp[DMA_RECORD].error != ring_b_error_prev) begin
      fail("record error flag wrong");
    end
    if (ring_wr != ring_wr_model) begin
      fail($sformatf("ring_wr %0d, model %0d", ring_wr, ring_wr_model));
    end
    if (bus_error != bus_error_prev) begin
      fail("bus_error pulse wrong");
    end
    if (ring_full != full_hist[1]) begin
      fail($sformatf("ring_full %0b, model two cycles ago %0b", ring_full, full_hist[1]));
    end
    if (rsp[DMA_RECORD].full != ring_full) begin
      fail("record client full differs from ring_full");
    end
    if (rsp[DMA_RECORD].ready && rec_beat % RECORD_BEATS == 0 && ring_full_model()) begin
      fail("record client ready for a new record while the ring is full");
    end
  endtask

  // -------------------------------------------------------------------------
  // Subordinate: address, data and response channels
  // -------------------------------------------------------------------------
  task automatic sample_axi();
    burst_t burst;
    resp_t  response;
    longint end_addr;

    if (wvalid && wready) begin
      if (w_burst >= aw_q.size()) begin
        fail("W beat before its AW");
      end else begin
        longint addr;
        burst = aw_q[w_burst];
        addr = burst.addr + w_beat;
        mem[addr] = wdata;
        if (burst.client == DMA_RECORD) begin
          if (wdata != rec_beats[longint'(burst.record)*16+w_beat]) begin
            fail($sformatf("record %0d beat %0d data wrong", burst.record, w_beat));
          end
        end else if (burst.client >= 0) begin
          if (!expected.exists(addr) || expected[addr] != wdata) begin
            fail($sformatf("client %0d beat at %h has wrong data", burst.client, addr * 16));
          end
        end
        if (wlast != (w_beat == burst.len - 1)) begin
          fail($sformatf("wlast %0b at beat %0d of %0d", wlast, w_beat, burst.len));
        end
        w_beat++;
        if (wlast || w_beat == burst.len) begin
          response.client = burst.client;
          response.len    = burst.len;
          response.record = burst.record;
          response.due    = cycle + $urandom_range(0, B_DELAY_MAX);
          response.resp   = AXI_RESP_OKAY;
          if ($urandom_range(0, 99) < ERROR_PERCENT) begin
            response.resp = $urandom_range(0, 1) ? 2'b10 : 2'b11;
          end
          if (b_q.size() > 0 && b_q[$].due > response.due) begin
            response.due = b_q[$].due;
          end
          b_q.push_back(response);
          w_burst++;
          w_beat = 0;
        end
      end
    end

    ring_b_prev       = 1'b0;
    ring_b_error_prev = 1'b0;
    bus_error_prev    = 1'b0;
    if (bvalid && bready) begin
      response = b_q.pop_front();
      void'(aw_q.pop_front());
      w_burst--;
      outstanding--;
      bus_error_prev = bresp[1];
      if (bresp[1]) begin
        error_resps++;
      end
      if (response.client == DMA_RECORD) begin
        ring_b_prev       = 1'b1;
        ring_b_error_prev = bresp[1];
        ring_wr_model++;
      end else if (response.client >= 0) begin
        written[response.client] += response.len;
        reg_bytes[response.client] += 32'(16 * response.len);
        if (bresp[1]) begin
          reg_error[response.client] = 1'b1;
        end
      end
    end

    if (awvalid && awready) begin
      burst.addr   = longint'(awaddr) / 16;
      burst.len    = int'(awlen) + 1;
      burst.client = -1;
      burst.record = -1;
      end_addr     = longint'(awaddr) + 16 * burst.len;
      bursts_seen++;
      if (awaddr[3:0] != 4'h0 || awlen > 8'd15) begin
        fail($sformatf("AW address %h or length %0d breaks the burst rules", awaddr, awlen));
      end
      if ((awaddr >> 8) != ((end_addr - 1) >> 8)) begin
        fail($sformatf("AW %h length %0d crosses 256 bytes", awaddr, burst.len));
      end
      if ((awaddr >> 12) != ((end_addr - 1) >> 12)) begin
        fail($sformatf("AW %h length %0d crosses 4 KiB", awaddr, burst.len));
      end
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (longint'(awaddr) >= window_base(
                c
            ) && longint'(awaddr) < window_base(
                c
            ) + window_size(
                c
            )) begin
          burst.client = c;
        end
      end
      if (burst.client < 0) begin
        fail($sformatf("AW %h in no window", awaddr));
      end else if (end_addr > window_base(burst.client) + window_size(burst.client)) begin
        fail($sformatf("AW %h length %0d leaves window %0d", awaddr, burst.len, burst.client));
      end else if (burst.client == DMA_RECORD) begin
        burst.record = rec_aw;
        if (burst.len != RECORD_BEATS || burst.addr * 16 != window_base(
                DMA_RECORD
            ) + 256 * (longint'(rec_aw) % ring_slots())) begin
          fail($sformatf("record %0d burst at %h length %0d", rec_aw, awaddr, burst.len));
        end
        if ((rec_aw + 1) * RECORD_BEATS > rec_beat) begin
          fail($sformatf("record %0d issued before all its beats were taken", rec_aw));
        end
        rec_aw++;
      end else begin
        if (discarded[burst.client]) begin
          if (longint'(awaddr) != aw_allowed[burst.client]) begin
            fail($sformatf("client %0d burst %h issued after its discard", burst.client, awaddr));
          end
          aw_allowed[burst.client] = -1;
        end
        aw_beats[burst.client] += burst.len;
        if (state[burst.client] == STATE_IDLE || burst.addr < reg_start[burst.client] ||
            burst.addr + burst.len > reg_start[burst.client] + sent[burst.client]) begin
          fail($sformatf(
               "client %0d burst %h length %0d outside its taken beats",
               burst.client,
               awaddr,
               burst.len
               ));
        end
      end
      aw_q.push_back(burst);
      outstanding++;
      if (outstanding > most_outstanding) begin
        most_outstanding = outstanding;
      end
      if (outstanding > AXI_MAX_OUTSTANDING) begin
        fail($sformatf("%0d bursts outstanding", outstanding));
      end
    end
  endtask

  task automatic drive_axi();
    awready <= ($urandom_range(0, 99) < READY_PERCENT);
    wready  <= ($urandom_range(0, 99) < READY_PERCENT);
    if (b_q.size() > 0 && b_q[0].due <= cycle) begin
      bvalid <= 1'b1;
      bresp  <= b_q[0].resp;
    end else begin
      bvalid <= 1'b0;
      bresp  <= $urandom_range(0, 3);
    end
  endtask

  // -------------------------------------------------------------------------
  // Data clients
  // -------------------------------------------------------------------------
  task automatic sample_clients();
    for (int c = 0; c < DATA_CLIENTS; c++) begin
      if (req[c].open) begin
        reg_start[c] = next_start[c];
        reg_size[c]  = next_size[c];
        sent[c]      = 0;
        written[c]   = 0;
        closed[c]    = 1'b0;
        discarded[c] = 1'b0;
        aw_beats[c]  = 0;
        aw_allowed[c] = -1;
        reg_error[c] = 1'b0;
        reg_bytes[c] = '0;
        reg_data[c].delete();
      end
      if (req[c].valid && rsp[c].ready) begin
        reg_data[c].push_back(req[c].data);
        sent[c]++;
      end
      if (req[c].close) begin
        closed[c] = 1'b1;
      end
      // A burst already in the address stage may still go out
      if (req[c].discard) begin
        closed[c]     = 1'b1;
        discarded[c]  = 1'b1;
        aw_allowed[c] = -1;
        if (awvalid && !awready && longint'(awaddr) >= window_base(c) &&
            longint'(awaddr) < window_base(c) + window_size(c)) begin
          aw_allowed[c] = longint'(awaddr);
        end
        discards++;
      end
      if (rsp[c].done) begin
        for (int k = 0; k < (discarded[c] ? written[c] : sent[c]); k++) begin
          longint addr;
          addr = reg_start[c] + k;
          if (!mem.exists(addr) || mem[addr] != reg_data[c][k]) begin
            fail($sformatf(
                 "client %0d region beat %0d at %h missing or wrong at done", c, k, addr * 16));
          end
        end
        if (!discarded[c] && rsp[c].bytes != 32'(16 * sent[c])) begin
          fail($sformatf("client %0d done with %0d bytes for %0d beats", c, rsp[c].bytes, sent[c]));
        end
        regions[c]++;
        if ($urandom_range(0, 99) < 70) begin
          queue_record(c, rsp[c].bytes, rsp[c].error);
        end
        state[c] = STATE_IDLE;
        delay[c] = $urandom_range(0, 40);
      end
    end
  endtask

  task automatic drive_clients();
    for (int c = 0; c < DATA_CLIENTS; c++) begin
      req[c].open    <= 1'b0;
      req[c].close   <= 1'b0;
      req[c].discard <= 1'b0;
      case (state[c])
        STATE_IDLE: begin
          if (delay[c] > 0) begin
            delay[c]--;
          end else if (traffic_on) begin
            plan_region(c);
            req[c].open <= 1'b1;
            target[c] = ($urandom_range(0, 3) == 0) ? next_size[c] :
                $urandom_range(0, (next_size[c] < 96) ? next_size[c] : 96);
            state[c] = STATE_SEND;
          end
        end
        STATE_SEND: begin
          if (req[c].valid && !rsp[c].ready && !rsp[c].full) begin
            // holds the offered beat until it is taken
          end else if (sent[c] >= target[c] || rsp[c].full) begin
            req[c].valid <= 1'b0;
            delay[c] = $urandom_range(0, 3);
            state[c] = STATE_CLOSE;
          end else if ($urandom_range(0, 99) < ((c == DMA_STREAM) ? 85 : 50)) begin
            logic [AXI_DATA_W-1:0] data;
            data = fresh_data();
            expected[reg_start[c]+sent[c]] = data;
            req[c].valid <= 1'b1;
            req[c].data  <= data;
          end else begin
            req[c].valid <= 1'b0;
          end
        end
        STATE_CLOSE: begin
          if (delay[c] > 0) begin
            delay[c]--;
          end else if ($urandom_range(0, 99) < 20) begin
            req[c].discard <= 1'b1;
            state[c] = STATE_WAIT;
          end else begin
            req[c].close <= 1'b1;
            state[c] = STATE_WAIT;
          end
        end
        default: begin
        end
      endcase
    end
  endtask

  // -------------------------------------------------------------------------
  // Record client and host
  // -------------------------------------------------------------------------
  task automatic sample_record();
    if (req[DMA_RECORD].valid && rsp[DMA_RECORD].ready) begin
      if (rec_beat % RECORD_BEATS == 0) begin
        if (ring_full_model()) begin
          fail($sformatf("record %0d taken while the ring is full", rec_beat / RECORD_BEATS));
        end
        rec_claimed++;
      end
      rec_beat++;
    end else if (req[DMA_RECORD].valid && rec_beat % RECORD_BEATS == 0 && ring_full_model()) begin
      full_refusals++;
    end
    if (rsp[DMA_RECORD].done) begin
      rec_done_count++;
    end
  endtask

  task automatic drive_record();
    if (traffic_on && $urandom_range(0, 999) < 3) begin
      queue_record(KIND_STANDALONE, '0, 1'b0);
    end
    if (req[DMA_RECORD].valid && !rsp[DMA_RECORD].ready) begin
      // holds the offered beat until it is taken
    end else if (rec_beat < rec_created * RECORD_BEATS && $urandom_range(0, 99) < 80) begin
      req[DMA_RECORD].valid <= 1'b1;
      req[DMA_RECORD].data  <= rec_beats[longint'(rec_beat)];
    end else begin
      req[DMA_RECORD].valid <= 1'b0;
    end
  endtask

  // The host reads each record from its slot and then frees it.
  task automatic run_host();
    if (ring_rd == ring_wr) begin
      return;
    end
    if (host_delay > 0) begin
      host_delay--;
      return;
    end
    for (int b = 0; b < RECORD_BEATS; b++) begin
      longint addr;
      addr = window_base(DMA_RECORD) / 16 + 16 * (longint'(ring_rd) % ring_slots()) + b;
      if (!mem.exists(addr) || mem[addr] != rec_beats[longint'(ring_rd)*16+b]) begin
        fail($sformatf("record %0d beat %0d in its slot is wrong", ring_rd, b));
      end
    end
    ring_rd <= ring_rd + 1'b1;
    host_delay = host_slow ? $urandom_range(0, 150) : $urandom_range(0, 6);
  endtask

  // -------------------------------------------------------------------------
  // Model loop
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    check_outputs();

    if (!rst_n) begin
      reset_models();
      ring_rd <= '0;
      bvalid  <= 1'b0;
      awready <= $urandom_range(0, 1);
      wready  <= $urandom_range(0, 1);
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        req[c] <= '0;
      end
      // Drive an access for the first cycle after reset.
      if (traffic_on) begin
        for (int c = 0; c < DATA_CLIENTS; c++) begin
          plan_region(c);
          req[c].open <= (c == DMA_STREAM || $urandom_range(0, 1) == 1);
          target[c] = $urandom_range(1, (next_size[c] < 24) ? next_size[c] : 24);
          state[c]  = STATE_SEND;
        end
        queue_record(KIND_STANDALONE, '0, 1'b0);
        req[DMA_RECORD].valid <= 1'b1;
        req[DMA_RECORD].data  <= rec_beats[0];
      end
    end else begin
      full_hist[1] = full_hist[0];
      full_hist[0] = ring_full_model();
      sample_axi();
      sample_clients();
      sample_record();
      // A client whose open was not driven stays idle.
      for (int c = 0; c < DATA_CLIENTS; c++) begin
        if (state[c] == STATE_SEND && reg_size[c] < 0 && !req[c].open) begin
          state[c] = STATE_IDLE;
        end
      end
      drive_axi();
      drive_clients();
      drive_record();
      run_host();
    end
  end

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------
  task automatic set_windows(bit high, bit dirty, int slots);
    longint cursor;
    longint sizes  [DMA_CLIENTS];
    sizes[DMA_STREAM] = 256 * longint'($urandom_range(8, 64));
    sizes[DMA_CAPTURE] = 256 * longint'($urandom_range(4, 32));
    sizes[DMA_HISTO] = 256 * longint'($urandom_range(1, 8));
    sizes[DMA_AVERAGE] = 256 * longint'($urandom_range(1, 16));
    sizes[DMA_RECORD] = 256 * longint'(slots);
    cursor = high ? (64'h100_0000_0000 - 64'h4_0000) :
        256 * longint'($urandom_range(0, 32'h7FFF_FFFF));
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      windows[c].base <= AXI_ADDR_W'(cursor) | (dirty ? AXI_ADDR_W'($urandom_range(0, 255)) : '0);
      windows[c].size <= 32'(sizes[c]) | (dirty ? 32'($urandom_range(0, 255)) : '0);
      cursor += sizes[c] + 256 * longint'($urandom_range(0, 20));
    end
    @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_quiet(string phase);
    int waited;
    traffic_on = 1'b0;
    waited     = 0;
    while (waited < QUIET_LIMIT) begin
      bit busy;
      @(posedge clk);
      waited++;
      busy = (aw_q.size() != 0) || (rec_beat != rec_created * RECORD_BEATS) ||
             (ring_wr_model != 16'(rec_created)) || (ring_rd != ring_wr_model) || req[DMA_RECORD].valid;
      for (int c = 0; c < DATA_CLIENTS; c++) begin
        busy |= (state[c] != STATE_IDLE);
      end
      if (!busy) begin
        $display("phase %s quiet after %0d cycles: regions %0d/%0d/%0d/%0d records %0d", phase,
                 waited, regions[0], regions[1], regions[2], regions[3], rec_created);
        return;
      end
    end
    fail($sformatf(
         "phase %s did not drain: records %0d, beats %0d, ring_wr %0d, ring_rd %0d, bursts %0d, states %0d%0d%0d%0d",
         phase,
         rec_created,
         rec_beat,
         ring_wr_model,
         ring_rd,
         aw_q.size(),
         state[0],
         state[1],
         state[2],
         state[3]
         ));
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors           = 0;
    cycle            = 0;
    data_serial      = 0;
    bursts_seen      = 0;
    error_resps      = 0;
    full_refusals    = 0;
    most_outstanding = 0;
    discards         = 0;
    regions          = '{0, 0, 0, 0};
    traffic_on       = 1'b0;
    host_slow        = 1'b0;
    rst_n <= 1'b0;
    reset_models();
    set_windows(1'b0, 1'b0, 4);

    // Mixed traffic, with accesses in the first cycle after reset
    traffic_on = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_traffic(12000);
    wait_quiet("mixed");

    // Small ring and a slow host
    apply_reset(2);
    traffic_on = 1'b0;
    set_windows(1'b0, 1'b1, 1);
    host_slow = 1'b1;
    run_traffic(4000);
    wait_quiet("ring of one");
    traffic_on = 1'b0;
    set_windows(1'b0, 1'b0, 2);
    run_traffic(4000);
    wait_quiet("ring of two");
    host_slow = 1'b0;

    // Reset in the middle of a burst, then traffic again at once
    set_windows(1'b0, 1'b0, 8);
    traffic_on = 1'b1;
    repeat ($urandom_range(2000, 4000)) @(posedge clk);
    while (!(wvalid && !wlast && w_beat > 0)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_traffic(6000);
    wait_quiet("after reset");

    // A record ring of size zero takes nothing
    apply_reset(2);
    traffic_on = 1'b0;
    set_windows(1'b0, 1'b0, 0);
    @(posedge clk);
    queue_record(KIND_STANDALONE, '0, 1'b0);
    repeat (200) @(posedge clk);
    if (rec_beat != 0 || !ring_full) begin
      fail("record ring of size zero took a beat or is not full");
    end
    apply_reset(2);
    traffic_on = 1'b0;

    // Windows at the top of the address space, with ignored low bits set
    set_windows(1'b1, 1'b1, 16);
    run_traffic(12000);
    wait_quiet("high windows");

    $display(
        "bursts %0d, most outstanding %0d, error responses %0d, record refusals while full %0d, discards %0d",
        bursts_seen, most_outstanding, error_resps, full_refusals, discards);
    if (bursts_seen < 1000 || most_outstanding < AXI_MAX_OUTSTANDING || error_resps == 0 ||
        full_refusals == 0 || discards < 20) begin
      fail("traffic too thin to be a test");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // -------------------------------------------------------------------------
  // Watchdog
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
  end

endmodule
