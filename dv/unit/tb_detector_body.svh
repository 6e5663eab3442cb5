// ---------------------------------------------------------------------------
// tb_detector_body.svh  Detector playback against the bit-exact model
// ---------------------------------------------------------------------------

  localparam int MAX_CYCLES = 65536;
  localparam int EXPECT_W = $bits(bblk_t);
  localparam int LANE_BASE = 0;
  localparam int HDR_BASE = LANES * Y_W;
  localparam int TARGET_BASE = HDR_BASE + $bits(blk_hdr_t);
  localparam int TAPS_BASE = TARGET_BASE + TGT_TAPS * TGT_REG_W;
  localparam int RESET_BIT = NP_FIELDS ? TAPS_BASE + 2 * NP_TAP_W + 1 : TAPS_BASE;
  localparam int MODE_BIT = RESET_BIT - 1;
  localparam int STIM_W = 4 * ((RESET_BIT + 4) / 4);
  localparam int WATCHDOG = MAX_CYCLES + 1024;
  localparam int MAX_REPORTS = 20;

  logic                     clk;
  logic                     rst_n;
  yblk_t                    y;
  gate_ctx_t                ctx;
  np_tap_t   [         1:0] np_taps;
  bblk_t                    bits;

  logic      [  STIM_W-1:0] stim_mem  [MAX_CYCLES];
  logic      [EXPECT_W-1:0] expect_mem[MAX_CYCLES];
  logic      [        31:0] cycles_mem[         1];

  int                       errors;
  int                       checked;

  // -------------------------------------------------------------------------
  // Device
  // -------------------------------------------------------------------------
  wgx_detector u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_y      (y),
      .i_ctx    (ctx),
      .i_np_taps(np_taps),
      .o_bits   (bits)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Watchdog
  // -------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog expired");
    $finish;
  end

  // -------------------------------------------------------------------------
  // Stimulus and check
  // -------------------------------------------------------------------------
  // Without the noise-predictive fields the mode stays ML and the taps zero.
  task automatic drive(input logic [STIM_W-1:0] word);
    rst_n = word[RESET_BIT];
    ctx   = '0;
    if (NP_FIELDS) begin
      ctx.det_mode = det_mode_e'(word[MODE_BIT]);
      np_taps[0]   = word[MODE_BIT-1-:NP_TAP_W];
      np_taps[1]   = word[MODE_BIT-1-NP_TAP_W-:NP_TAP_W];
    end
    for (int t = 0; t < TGT_TAPS; t++) begin
      ctx.target[t] = tgt_t'($signed(word[TAPS_BASE-1-t*TGT_REG_W-:TGT_REG_W]));
    end
    y.hdr = word[HDR_BASE+:$bits(blk_hdr_t)];
    for (int l = 0; l < LANES; l++) begin
      y.lane[l] = word[LANE_BASE+l*Y_W+:Y_W];
    end
  endtask

  task automatic check(input int cycle, input logic [EXPECT_W-1:0] expected);
    logic mismatch;
    mismatch = expected[EXPECT_W-1] ? (bits !== expected) : (bits.hdr.valid !== 1'b0);
    if (expected[EXPECT_W-1]) begin
      checked++;
    end
    if (mismatch) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("ERROR: cycle %0d: output %h, expected %h", cycle, bits, expected);
      end
    end
  endtask

  initial begin
    string build;
    int    cycles;

    errors  = 0;
    checked = 0;
    rst_n   = 1'b0;
    y       = '0;
    ctx     = '0;
    np_taps = '0;

    if (!$value$plusargs("build=%s", build)) begin
      $display("TEST FAILED");
      $error("missing +build=DIR");
      $finish;
    end
    cycles_mem[0] = '0;
    $readmemh({build, "/stim.hex"}, stim_mem);
    $readmemh({build, "/expect.hex"}, expect_mem);
    $readmemh({build, "/cycles.hex"}, cycles_mem);
    cycles = int'(cycles_mem[0]);
    if (cycles == 0 || cycles > MAX_CYCLES) begin
      $display("TEST FAILED");
      $error("bad cycle count %0d in %s", cycles, build);
      $finish;
    end

    repeat (4) @(posedge clk);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check(c, expect_mem[c]);
      drive(stim_mem[c]);
    end
    @(negedge clk);

    $display("%s: %0d cycles, %0d blocks checked, %0d mismatches", TEST_NAME, cycles, checked,
             errors);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("detector output differs from the model");
    end
    $finish;
  end
