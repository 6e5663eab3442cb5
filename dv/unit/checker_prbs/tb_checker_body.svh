// ---------------------------------------------------------------------------
// tb_checker_body.svh  Sync and checker bench driven by model files
// ---------------------------------------------------------------------------

  import wgx_pkg::*;

  localparam int MAX_CYCLES = 262144;
  localparam int MAX_EXP    = 131072;
  localparam int MAX_GATES  = 256;
  localparam int MAX_ERRORS = 10;
  localparam int SBLK_W     = $bits(sblk_t);
  localparam int CBLK_W     = $bits(cblk_t);

  logic             clk;
  logic             rst_n;
  bblk_t            bits_in;
  gate_ctx_t        ctx;
  logic             user_we;
  logic [      6:0] user_addr;
  logic [     31:0] user_wdata;
  logic [      6:0] user_raddr;
  logic [     31:0] user_rdata;
  logic [      6:0] raddr_d;
  logic             read_check;
  sblk_t            sync_out;
  cblk_t            chk_out;

  logic [     31:0] stim     [MAX_CYCLES];
  logic [    255:0] ctx_mem  [MAX_GATES];
  logic [    127:0] exp_sync [MAX_EXP];
  logic [    127:0] exp_chk  [MAX_EXP];
  logic [     31:0] mem_words[128];
  logic [     31:0] meta     [4];

  int               errors = 0;
  int               cycle = 0;
  int               sync_seen = 0;
  int               chk_seen = 0;
  int               watchdog_limit = MAX_CYCLES;
  string            build;

  // -------------------------------------------------------------------------
  // Clock and watchdog
  // -------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // -------------------------------------------------------------------------
  // Design
  // -------------------------------------------------------------------------
  wgx_sync u_sync (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_bits (bits_in),
    .i_ctx  (ctx),
    .o_sync (sync_out)
  );

  wgx_checker u_checker (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_sync      (sync_out),
    .i_ctx       (ctx),
    .i_user_we   (user_we),
    .i_user_addr (user_addr),
    .i_user_wdata(user_wdata),
    .i_user_raddr(user_raddr),
    .o_user_rdata(user_rdata),
    .o_chk       (chk_out)
  );

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  task automatic fail(string what);
    errors++;
    $display("MISMATCH at cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  function automatic gate_ctx_t unpack_ctx(logic [255:0] w);
    gate_ctx_t c;
    c                          = '0;
    c.average                  = w[220];
    c.pattern                  = pattern_e'(w[219:217]);
    c.setup.verify_len         = w[216:201];
    c.setup.slip_window        = w[200:185];
    c.setup.slip_threshold     = w[184:169];
    c.setup.lock_fail_bits     = w[168:137];
    c.cmd_first                = w[136];
    c.setup.user_len           = w[135:123];
    c.setup.sync_mark          = w[122:91];
    c.setup.sync_tolerance     = w[90:86];
    c.setup.sync_start         = w[85:70];
    c.setup.sync_length        = w[69:54];
    c.measure                  = w[53];
    c.bits_limit               = w[52:5];
    c.setup.event_gap          = w[4:0];
    return c;
  endfunction

  function automatic string show_chk(cblk_t b);
    string head;
    string tail;
    head = $sformatf("v%0d f%0d l%0d t%0d n%0d bits %02h ref %02h data %02h chk %02h err %02h",
                     b.hdr.valid, b.hdr.first, b.hdr.last, b.hdr.tag, b.hdr.count, b.bits,
                     b.ref_bits, b.data, b.checked, b.error);
    tail = $sformatf({" lk %0d pos %0d found %0d miss %0d loss %0d fail %0d lane %0d",
                      " slip %0d size %0d unres %0d"}, b.locked, int'(b.position), b.sync_found,
                     b.sync_miss, b.lock_loss, b.lock_fail, b.lock_fail_lane, b.slip,
                     int'(b.slip_size), b.slip_unresolved);
    return {head, tail};
  endfunction

  function automatic string show_sync(sblk_t b);
    return $sformatf("v%0d f%0d l%0d t%0d n%0d bits %02h data %02h found %0d miss %0d",
                     b.hdr.valid, b.hdr.first, b.hdr.last, b.hdr.tag, b.hdr.count, b.bits,
                     b.data, b.sync_found, b.sync_miss);
  endfunction

  // -------------------------------------------------------------------------
  // Output checks, one cycle behind
  // -------------------------------------------------------------------------
  task automatic check_outputs(int t);
    sblk_t s_exp;
    cblk_t c_exp;
    if (sync_out.hdr.valid) begin
      s_exp = sblk_t'(exp_sync[sync_seen][SBLK_W-1:0]);
      if (sync_seen >= int'(meta[1])) begin
        fail($sformatf("unexpected sync block %s", show_sync(sync_out)));
      end else if (int'(exp_sync[sync_seen][127:96]) != t) begin
        fail($sformatf("sync block %0d at cycle %0d, expected %0d", sync_seen, t,
                       exp_sync[sync_seen][127:96]));
      end else if (sync_out != s_exp) begin
        fail($sformatf("sync block %0d\n  got      %s\n  expected %s", sync_seen,
                       show_sync(sync_out), show_sync(s_exp)));
      end
      sync_seen++;
    end
    if (chk_out.hdr.valid) begin
      c_exp = cblk_t'(exp_chk[chk_seen][CBLK_W-1:0]);
      if (chk_seen >= int'(meta[2])) begin
        fail($sformatf("unexpected checker block %s", show_chk(chk_out)));
      end else if (int'(exp_chk[chk_seen][127:96]) != t) begin
        fail($sformatf("checker block %0d at cycle %0d, expected %0d", chk_seen, t,
                       exp_chk[chk_seen][127:96]));
      end else if (chk_out != c_exp) begin
        fail($sformatf("checker block %0d\n  got      %s\n  expected %s", chk_seen,
                       show_chk(chk_out), show_chk(c_exp)));
      end
      chk_seen++;
    end
  endtask

  // -------------------------------------------------------------------------
  // User pattern read port, one cycle from address to data
  // -------------------------------------------------------------------------
  int reads_checked = 0;

  always @(posedge clk) begin
    raddr_d <= user_raddr;
    if (read_check && (user_rdata !== mem_words[raddr_d])) begin
      fail($sformatf("user pattern word %0d read as %h, expected %h", raddr_d, user_rdata,
                     mem_words[raddr_d]));
    end
    if (read_check) begin
      reads_checked++;
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  initial begin
    rst_n      = 1'b0;
    bits_in    = '0;
    ctx        = '0;
    user_we    = 1'b0;
    user_addr  = '0;
    user_wdata = '0;
    user_raddr = '0;
    read_check = 1'b0;
    if (!$value$plusargs("build=%s", build)) begin
      $display("TEST FAILED: no +build=DIR given");
      $fatal(1, "no build folder");
    end
    $readmemh({build, "/meta.hex"}, meta);
    $readmemh({build, "/stim.hex"}, stim, 0, meta[0] - 1);
    $readmemh({build, "/ctx.hex"}, ctx_mem, 0, meta[3] - 1);
    $readmemh({build, "/mem.hex"}, mem_words);
    if (meta[1] != 0) $readmemh({build, "/exp_sync.hex"}, exp_sync, 0, meta[1] - 1);
    if (meta[2] != 0) $readmemh({build, "/exp_chk.hex"}, exp_chk, 0, meta[2] - 1);
    watchdog_limit = int'(meta[0]) + 1000;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int w = 0; w < 128; w++) begin
      @(posedge clk);
      user_we    <= 1'b1;
      user_addr  <= 7'(w);
      user_wdata <= mem_words[w];
    end
    @(posedge clk);
    user_we <= 1'b0;
    repeat (4) @(posedge clk);
    read_check <= 1'b1;

    for (int c = 0; c <= int'(meta[0]); c++) begin
      @(posedge clk);
      if (c > 0) begin
        check_outputs(c - 1);
      end
      if (c < int'(meta[0])) begin
        rst_n                <= stim[c][16];
        bits_in.hdr.valid    <= stim[c][15];
        bits_in.hdr.first    <= stim[c][14];
        bits_in.hdr.last     <= stim[c][13];
        bits_in.hdr.tag      <= stim[c][12];
        bits_in.hdr.count    <= stim[c][11:8];
        bits_in.bits         <= stim[c][7:0];
        ctx                  <= unpack_ctx(ctx_mem[stim[c][31:24]]);
        user_raddr           <= 7'(c * 37 + c / 128);
      end
    end

    if (sync_seen != int'(meta[1])) begin
      fail($sformatf("%0d sync blocks seen, %0d expected", sync_seen, meta[1]));
    end
    if (chk_seen != int'(meta[2])) begin
      fail($sformatf("%0d checker blocks seen, %0d expected", chk_seen, meta[2]));
    end
    if (reads_checked < 128) begin
      fail($sformatf("only %0d user pattern reads checked", reads_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d sync and %0d checker blocks, %0d pattern reads", sync_seen,
               chk_seen, reads_checked);
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
  end
