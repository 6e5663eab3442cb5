// ---------------------------------------------------------------------------
// tb_frontend_loops.sv  Front end against its fixed-point model
// ---------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb;
  import wgx_pkg::*;

  localparam int LATENCY = 6;
  localparam int SEED = 7;
  localparam int WATCHDOG = 20000;
  localparam real PI = 3.14159265358979;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  sample_valid;
  adc_t      [LANES-1:0] sample;
  logic                  read_gate;
  logic                  index;
  gate_ctx_t             ctx;
  fvec_t                 fe;

  always #1.0415 clk = ~clk;

  wgx_frontend dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_read_gate   (read_gate),
      .i_index       (index),
      .i_ctx         (ctx),
      .o_fe          (fe)
  );

  // -------------------------------------------------------------------------
  // Model of the static path, from the Sample Path Arithmetic document
  // -------------------------------------------------------------------------
  function automatic int floor_shift(longint value, int bits);
    return int'((value + (longint'(1) <<< (bits - 1))) >>> bits);
  endfunction

  function automatic int clip(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int model_out(int x, int asym, int gain);
    int xq;
    int y;
    xq = clip(4 * x, -512, 511);
    y  = clip(xq + floor_shift(longint'(asym) * xq * xq, 18), -1024, 1023);
    return clip(floor_shift(longint'(y) * gain, 8), -512, 511);
  endfunction

  // -------------------------------------------------------------------------
  // Input history, output checking
  // -------------------------------------------------------------------------
  int cycle;
  int failures;
  int hist_x         [int] [LANES];
  bit hist_valid     [int];
  bit hist_gate      [int];
  bit hist_index     [int];
  bit compare_on     [int];
  int hist_asym      [int];
  int hist_gain      [int];
  int compared;
  int start_seen;
  int start_expected;
  int reset_cycle;

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  task automatic drive(bit valid, bit gate, bit idx, int x[LANES], bit check, int asym, int gain);
    sample_valid = valid;
    read_gate    = gate;
    index        = idx;
    for (int k = 0; k < LANES; k++) sample[k] = adc_t'(x[k]);
    hist_valid[cycle] = valid;
    hist_gate[cycle]  = gate;
    hist_index[cycle] = idx;
    compare_on[cycle] = check;
    hist_asym[cycle]  = asym;
    hist_gain[cycle]  = gain;
    for (int k = 0; k < LANES; k++) hist_x[cycle][k] = x[k];
  endtask

  // Outputs of cycle c belong to the inputs of cycle c - LATENCY.
  always @(negedge clk) begin
    int src;
    src = cycle - LATENCY;
    if (!rst_n) reset_cycle = cycle;
    if (rst_n && hist_valid.exists(src) && src > reset_cycle) begin
      if (fe.valid !== hist_valid[src]) fail("valid not delayed with the samples");
      if (fe.index !== hist_index[src]) fail("index not delayed with the samples");
      if (compare_on[src]) begin
        for (int k = 0; k < LANES; k++) begin
          int want;
          want = model_out(hist_x[src][k], hist_asym[src], hist_gain[src]);
          if (int'(fe.lane[k]) != want) begin
            fail($sformatf(
                 "lane %0d cycle %0d: %0d, model %0d (x %0d)",
                 k,
                 src,
                 int'(fe.lane[k]),
                 want,
                 hist_x[src][k]
                 ));
          end
        end
        compared++;
      end
    end
    if (rst_n && fe.start) start_seen++;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fail("watchdog");
    $display("TEST FAILED");
    $finish;
  end

  // -------------------------------------------------------------------------
  // Stimulus helpers
  // -------------------------------------------------------------------------
  int x[LANES];

  task automatic random_block(int span, int offset);
    for (int k = 0; k < LANES; k++)
      x[k] = clip(int'($urandom_range(2 * span)) - span + offset, -128, 127);
  endtask

  task automatic tone_block(int n, real amplitude, real period, int offset);
    for (int k = 0; k < LANES; k++) begin
      int  jitter;
      real level;
      jitter = int'($urandom_range(4)) - 2;
      level  = amplitude * $sin(2.0 * PI * real'(n * LANES + k) / period) + real'(offset);
      x[k]   = clip($rtoi($floor(level + 0.5)) + jitter, -128, 127);
    end
  endtask

  function automatic real mean_abs_out();
    real total;
    total = 0.0;
    for (int k = 0; k < LANES; k++)
    total += fe.lane[k] < 0 ? -real'(fe.lane[k]) : real'(fe.lane[k]);
    return total / LANES;
  endfunction

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  initial begin
    real dc_before;
    real dc_after;
    real agc_level;
    real frozen_ratio;
    int  frozen_gain;
    int  n;
    bit  gain_moved;

    failures = 0;
    compared = 0;
    start_seen = 0;
    start_expected = 0;
    cycle = 0;
    reset_cycle = 0;
    void'($urandom(SEED));
    ctx = '0;
    ctx.setup.fe_gain = 12'd256;
    for (int k = 0; k < LANES; k++) x[k] = 0;
    rst_n = 1'b0;
    // The gate is high through reset and must not start a gate.
    drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
    repeat (6) begin
      @(negedge clk);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
    end
    rst_n = 1'b1;
    repeat (20) begin
      @(negedge clk);
      random_block(100, 0);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
    end
    if (start_seen != 0) fail("gate open through reset started a gate");

    // -----------------------------------------------------------------------
    // Asymmetry and gain against the model, loops off
    // -----------------------------------------------------------------------
    for (int run = 0; run < 6; run++) begin
      int asym;
      int gain;
      asym = int'($urandom_range(1023)) - 512;
      gain = run == 0 ? 256 : int'($urandom_range(1000)) + 64;
      @(negedge clk);
      random_block(128, 0);
      drive(1'b1, 1'b0, 1'b0, x, 1'b0, asym, gain);
      ctx.setup.dc_enable  = 1'b0;
      ctx.setup.agc_enable = 1'b0;
      ctx.setup.asym       = 10'(asym);
      ctx.setup.fe_gain    = 12'(gain);
      repeat (3) begin
        @(negedge clk);
        drive(1'b1, 1'b0, 1'b0, x, 1'b0, asym, gain);
      end
      start_expected++;
      for (n = 0; n < 150; n++) begin
        @(negedge clk);
        random_block(128, 0);
        drive(n % 37 != 5, 1'b1, n % 50 == 3, x, 1'b1, asym, gain);
      end
      repeat (8) begin
        @(negedge clk);
        drive(1'b1, 1'b0, 1'b0, x, 1'b0, asym, gain);
      end
    end
    $display("static path: %0d cycles compared with the model", compared);
    if (compared < 800) fail("too few cycles compared");

    // -----------------------------------------------------------------------
    // DC loop convergence
    // -----------------------------------------------------------------------
    ctx.setup.asym       = '0;
    ctx.setup.fe_gain    = 12'd256;
    ctx.setup.dc_enable  = 1'b1;
    ctx.setup.dc_shift   = 5'd8;
    ctx.setup.agc_enable = 1'b0;
    for (int k = 0; k < LANES; k++) x[k] = 0;
    repeat (8) begin
      @(negedge clk);
      drive(1'b1, 1'b0, 1'b0, x, 1'b0, 0, 256);
    end
    start_expected++;
    dc_before = 0.0;
    dc_after  = 0.0;
    for (n = 0; n < 600; n++) begin
      real mean;
      @(negedge clk);
      random_block(10, 20);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
      mean = 0.0;
      for (int k = 0; k < LANES; k++) mean += real'(fe.lane[k]) / LANES;
      if (n >= LATENCY && n < LATENCY + 4) dc_before += mean / 4.0;
      if (n >= 472) dc_after += mean / 128.0;
    end
    $display("DC loop: output mean %0.2f at the step, %0.2f after 470 cycles (offset 20 ADC = 80)",
             dc_before, dc_after);
    if (dc_before < 50.0) fail("DC offset not visible before the loop settles");
    if (dc_after > 1.5 || dc_after < -1.5) fail("DC loop did not converge");

    // -----------------------------------------------------------------------
    // Gain loop on a preamble tone, then frozen
    // -----------------------------------------------------------------------
    ctx.setup.dc_enable  = 1'b0;
    ctx.setup.agc_enable = 1'b1;
    ctx.setup.agc_shift  = 5'd8;
    ctx.setup.agc_target = 10'd200;
    ctx.setup.agc_cycles = 16'd256;
    ctx.setup.fe_gain    = 12'd256;
    repeat (4) begin
      @(negedge clk);
      drive(1'b1, 1'b0, 1'b0, x, 1'b0, 0, 256);
    end
    start_expected++;
    agc_level = 0.0;
    frozen_gain = -1;
    frozen_ratio = 0.0;
    gain_moved = 1'b0;
    for (n = 0; n < 700; n++) begin
      real amplitude;
      @(negedge clk);
      amplitude = n < 400 ? 40.0 : 20.0;
      tone_block(n, amplitude, 8.533, 0);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
      // output of gate cycle n - LATENCY
      if (n >= 200 + LATENCY && n < 256 + LATENCY) agc_level += mean_abs_out() / 56.0;
      if (n == 256 + LATENCY + 4) frozen_gain = int'(dut.gain_r[23:12]);
      if (n > 256 + LATENCY + 4 && int'(dut.gain_r[23:12]) != frozen_gain) gain_moved = 1'b1;
      if (n > 270 + LATENCY) compare_on[cycle] = 1'b1;
      if (n > 270 + LATENCY) hist_gain[cycle] = frozen_gain;
    end
    for (n = 0; n < 10; n++) begin
      @(negedge clk);
      drive(1'b1, 1'b0, 1'b0, x, 1'b0, 0, 256);
    end
    $display(
        "gain loop: mean |output| %0.1f over cycles 200 to 255 for target 200, gain frozen at %0d",
        agc_level, frozen_gain);
    if (agc_level < 185.0 || agc_level > 215.0) fail("gain loop did not reach its target");
    if (gain_moved) fail("gain moved after agc_cycles");
    if (frozen_gain == 256) fail("gain loop never moved the gain");

    // -----------------------------------------------------------------------
    // Reset in mid-gate
    // -----------------------------------------------------------------------
    start_expected++;
    for (n = 0; n < 40; n++) begin
      @(negedge clk);
      random_block(50, 0);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
      if (n == 20) rst_n = 1'b0;
      if (n == 23) rst_n = 1'b1;
    end
    n = start_seen;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
    end
    if (start_seen != n) fail("gate open through reset started a gate");
    start_expected++;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      drive(1'b1, 1'b0, 1'b0, x, 1'b0, 0, 256);
    end
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      drive(1'b1, 1'b1, 1'b0, x, 1'b0, 0, 256);
    end
    repeat (10) @(negedge clk);
    $display("gate starts seen %0d, expected %0d", start_seen, start_expected);
    if (start_seen != start_expected) fail("gate start count");

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d checks)", failures);
    $finish;
  end

endmodule
