// ---------------------------------------------------------------------------
// tb_averager.sv  Averager cases against the bit-exact model
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam int MAX_STIM = 1 << 19;
  localparam int MAX_BEATS = 1 << 15;
  localparam int MAX_CASES = 64;
  localparam int CASE_WORDS = 32;
  localparam int USER_WORDS = 128;
  localparam int STIM_W = 104;
  localparam int MAX_REPORTS = 12;
  localparam int HISTORY = 1 << 12;
  localparam logic [31:0] WINDOW_SIZE = 32'hFFFF_FF00;
  localparam int MAX_DONE_DELAY = 38;

  // Case flags
  localparam int CHECK_RESULT = 1;
  localparam int CHECK_REGION = 2;
  localparam int EXPECT_DONE = 4;
  localparam int RESET_END = 16;
  localparam int NO_GAP = 32;

  logic                  clk;
  logic                  rst_n;
  gate_ctx_t             ctx;
  ablk_t                 align;
  cblk_t                 chk;
  eng_cmd_t              cmd;
  eng_rsp_t              rsp;
  logic      [      1:0] quarter;
  logic      [      6:0] user_raddr;
  logic      [     31:0] user_rdata;
  dma_req_t              dma_req;
  dma_rsp_t              dma_rsp;
  logic                  dma_stall;
  logic      [      7:0] dma_done_delay;
  logic                  dma_write;
  logic      [     31:0] dma_write_beat;
  logic      [    127:0] dma_write_data;
  int                    dma_violations;

  logic      [STIM_W-1:0] stim_mem  [MAX_STIM];
  logic      [     127:0] beat_mem  [MAX_BEATS];
  logic      [      31:0] config_mem[MAX_CASES*CASE_WORDS];
  logic      [      31:0] user_mem  [MAX_CASES*USER_WORDS];
  logic      [      31:0] cases_mem [1];
  logic      [      31:0] umem      [USER_WORDS];
  logic      [      1:0] qhist      [HISTORY];

  int                    errors = 0;
  int                    cycle = 0;
  int                    done_count = 0;
  int                    ready_percent = 100;
  int                    abort_cycle = -1;
  logic      [     127:0] got_beats[$];
  logic      [      31:0] open_offset;
  logic      [      31:0] open_length;
  int                    opens = 0;
  int                    closes = 0;
  eng_rsp_t              last_rsp;

  // -------------------------------------------------------------------------
  // Device
  // -------------------------------------------------------------------------
  wgx_averager u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ctx       (ctx),
      .i_align     (align),
      .i_chk       (chk),
      .i_cmd       (cmd),
      .o_rsp       (rsp),
      .o_quarter   (quarter),
      .o_user_raddr(user_raddr),
      .i_user_rdata(user_rdata),
      .o_dma_req   (dma_req),
      .i_dma_rsp   (dma_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // -------------------------------------------------------------------------
  // User pattern port and quarter history
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    user_rdata <= umem[user_raddr];
    cycle      <= cycle + 1;
  end

  // -------------------------------------------------------------------------
  // DMA client
  // -------------------------------------------------------------------------
  // Ready is high in the case's share of cycles, and done follows a close 2
  // to 40 cycles later. The open window ends each region at its own length.
  tb_dma_stub u_dma (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (dma_req),
      .o_rsp        (dma_rsp),
      .i_window_size(WINDOW_SIZE),
      .i_stall      (dma_stall),
      .i_error      (1'b0),
      .i_done_delay (dma_done_delay),
      .o_write      (dma_write),
      .o_write_beat (dma_write_beat),
      .o_write_data (dma_write_data),
      .o_violations (dma_violations)
  );

  always @(posedge clk) begin
    dma_stall      <= ($urandom_range(1, 100) > ready_percent);
    dma_done_delay <= 8'($urandom_range(0, MAX_DONE_DELAY));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_write) begin
        if (abort_cycle >= 0) begin
          fail("beat taken after the abort");
        end
        got_beats.push_back(dma_write_data);
      end
      if (dma_req.open) begin
        opens++;
        open_offset = dma_req.offset;
        open_length = dma_req.length;
      end
      if (dma_req.close || dma_req.discard) begin
        closes++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rsp.done) begin
      done_count++;
      last_rsp = rsp;
    end
    if (rst_n && rsp.done && !rsp.busy) begin
      fail("done without busy");
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  task automatic drive(input logic [STIM_W-1:0] word, input int delay, input int gcycle);
    rst_n                = word[0];
    cmd.arm              = word[1];
    cmd.abort            = word[2];
    ctx.average          = word[3];
    ctx.cmd_first        = word[4];
    align                = '0;
    chk                  = '0;
    align.hdr.valid      = word[5];
    align.hdr.first      = word[6];
    align.hdr.last       = word[7];
    align.hdr.tag        = word[8];
    align.hdr.count      = word[12:9];
    chk.hdr              = align.hdr;
    chk.data             = word[20:13];
    chk.sync_found       = word[21];
    chk.sync_miss        = word[22];
    align.pass           = (gcycle - delay >= 0) ? qhist[(gcycle-delay)%HISTORY] : 2'd0;
    for (int lane = 0; lane < LANES; lane++) begin
      align.offs[lane] = word[23+10*lane+:10];
      align.x[lane]    = tsamp_t'($urandom);
      align.y[lane]    = y_t'($urandom);
    end
    if (!align.hdr.valid) begin
      align = '0;
      chk   = '0;
    end
  endtask

  task automatic run_case(input int c);
    int base;
    int length;
    int start;
    int flags;
    int delay;
    int abort_open;
    int abort_close;
    int open_seen;
    int close_seen;
    int wait_limit;
    int beat_base;
    int beat_count;
    int gcycle;
    int dones_before;
    base       = c * CASE_WORDS;
    length     = int'(config_mem[base+0]);
    start      = int'(config_mem[base+1]);
    delay      = int'(config_mem[base+8]);
    abort_open = int'(config_mem[base+10]);
    abort_close = int'(config_mem[base+22]);
    beat_count = int'(config_mem[base+17]);
    beat_base  = int'(config_mem[base+18]);
    flags      = int'(config_mem[base+19]);
    wait_limit = int'(config_mem[base+20]);
    for (int w = 0; w < USER_WORDS; w++) begin
      umem[w] = user_mem[int'(config_mem[base+21])*USER_WORDS+w];
    end

    ctx                         = '0;
    ctx.setup.user_len          = USER_LEN_W'(config_mem[base+6]);
    ctx.setup.sync_fail_gates   = config_mem[base+7][7:0];
    ctx.setup.no_progress_gates = config_mem[base+7][15:8];
    ctx.setup.nco_step          = config_mem[base+24];
    cmd                         = '0;
    cmd.desc[0]                 = 32'(OP_AVERAGE);
    cmd.desc[1]                 = config_mem[base+2];
    cmd.desc[2]                 = config_mem[base+3];
    cmd.desc[4]                 = config_mem[base+4];
    cmd.desc[5]                 = config_mem[base+5];
    ready_percent               = int'(config_mem[base+9]);
    got_beats.delete();
    abort_cycle  = -1;
    dones_before = done_count;
    open_seen    = -1;
    close_seen   = -1;
    opens        = 0;
    closes       = 0;

    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      gcycle = cycle + 1;
      qhist[(gcycle-1)%HISTORY] = quarter;
      drive(stim_mem[start+i], delay, gcycle);
      if (cmd.abort) begin
        abort_cycle = gcycle;
      end
    end

    // wait for the end, with an abort after the open if the case asks
    for (int t = 0; t < wait_limit; t++) begin
      @(negedge clk);
      gcycle = cycle + 1;
      qhist[(gcycle-1)%HISTORY] = quarter;
      drive(STIM_W'(1), delay, gcycle);
      if (abort_open != 0 && open_seen < 0 && opens != 0) begin
        open_seen = gcycle;
      end
      if (abort_close != 0 && close_seen < 0 && closes != 0) begin
        close_seen = gcycle;
      end
      if ((abort_open != 0 && open_seen >= 0 && gcycle == open_seen + abort_open) ||
          (abort_close != 0 && close_seen >= 0 && gcycle == close_seen + abort_close)) begin
        cmd.abort   = 1'b1;
        abort_cycle = gcycle;
      end
      if ((flags & RESET_END) != 0 || done_count != dones_before) begin
        break;
      end
    end
    @(negedge clk);
    cmd.abort = 1'b0;
    cmd.arm   = 1'b0;

    if ((flags & RESET_END) != 0) begin
      if (done_count != dones_before) begin
        fail($sformatf("case %0d: done in a case cut by reset", c));
      end
      return;
    end
    if ((flags & EXPECT_DONE) != 0 && done_count != dones_before + 1) begin
      fail($sformatf("case %0d: %0d done pulses, expected one", c, done_count - dones_before));
      return;
    end
    if (last_rsp.status != status_e'(config_mem[base+11][7:0])) begin
      fail($sformatf("case %0d: status %0d, expected %0d", c, last_rsp.status,
                     config_mem[base+11]));
    end
    if ((flags & CHECK_RESULT) != 0) begin
      if (last_rsp.flags !== config_mem[base+23][3:0]) begin
        fail($sformatf("case %0d: flags %h, expected %h", c, last_rsp.flags, config_mem[base+23][3:0]));
      end
      for (int w = 0; w < RESULT_WORDS; w++) begin
        if (last_rsp.result[w] !== config_mem[base+12+w]) begin
          fail($sformatf("case %0d: result word %0d is %h, expected %h", c, w, last_rsp.result[w],
                         config_mem[base+12+w]));
        end
      end
    end
    if ((flags & CHECK_REGION) != 0) begin
      if (open_offset != config_mem[base+4] || open_length != {config_mem[base+5][31:4], 4'b0}) begin
        fail($sformatf("case %0d: region opened at %h length %h", c, open_offset, open_length));
      end
      if (got_beats.size() != beat_count) begin
        fail($sformatf("case %0d: %0d beats written, expected %0d", c, got_beats.size(),
                       beat_count));
      end
      for (int b = 0; b < beat_count && b < got_beats.size(); b++) begin
        if (got_beats[b] !== beat_mem[beat_base+b]) begin
          fail($sformatf("case %0d: beat %0d is %h, expected %h", c, b, got_beats[b],
                         beat_mem[beat_base+b]));
        end
      end
    end
    $display("case %0d: status %0d, results %h %h %h %h %h, beats %0d, cycles %0d", c,
             last_rsp.status, last_rsp.result[0], last_rsp.result[1], last_rsp.result[2],
             last_rsp.result[3], last_rsp.result[4], got_beats.size(), length);
  endtask

  initial begin
    string build;
    int    cases;

    rst_n          = 1'b0;
    ctx            = '0;
    align          = '0;
    chk            = '0;
    cmd            = '0;
    dma_stall      = 1'b0;
    dma_done_delay = '0;
    for (int k = 0; k < HISTORY; k++) begin
      qhist[k] = '0;
    end
    for (int w = 0; w < USER_WORDS; w++) begin
      umem[w] = '0;
    end

    if (!$value$plusargs("build=%s", build)) begin
      $display("TEST FAILED");
      $error("missing +build=DIR");
      $finish;
    end
    cases_mem[0] = '0;
    $readmemh({build, "/stim.hex"}, stim_mem);
    $readmemh({build, "/beats.hex"}, beat_mem);
    $readmemh({build, "/config.hex"}, config_mem);
    $readmemh({build, "/user.hex"}, user_mem);
    $readmemh({build, "/cases.hex"}, cases_mem);
    cases = int'(cases_mem[0]);
    if (cases == 0 || cases > MAX_CASES) begin
      $display("TEST FAILED");
      $error("bad case count %0d in %s", cases, build);
      $finish;
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // A case cut by a reset, or marked so, is followed by an arm in the first
    // cycle after its end
    for (int c = 0; c < cases; c++) begin
      run_case(c);
      if ((config_mem[c*CASE_WORDS+19] & (RESET_END | NO_GAP)) == 0) begin
        repeat (8) @(negedge clk);
      end
    end

    if (dma_violations != 0) begin
      fail($sformatf("%0d DMA protocol violations", dma_violations));
    end
    $display("averager: %0d cases, %0d mismatches", cases, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
