// ---------------------------------------------------------------------------
// tb_timing_ted.sv  Target slicer and MM products over the gain range
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam int MM_W = Y_W + YHAT_W + 1;
  localparam int LEVELS = 1 << TGT_TAPS;
  localparam int CASES = 120;
  localparam int BLOCKS = 24;
  localparam int READY_LIMIT = 64;
  localparam int GAIN_MAX = 1023;
  localparam int CUSTOM_HALF = 512;
  localparam int Y_MAX = 2 ** (Y_W - 1) - 1;
  localparam int LEVEL_HIGH = 511;
  localparam int LEVEL_LOW = -512;
  localparam int MAX_REPORTS = 20;

  logic                                clk;
  logic                                rst_n;
  logic                                start;
  tgt_t  [TGT_TAPS-1:0]                target;
  yblk_t                               y;
  logic                                ready;
  logic                                valid;
  logic  [   LANES-1:0][1:0][MM_W-1:0] mm;
  logic                                noisy;

  int                                  errors;
  int                                  checked;
  int                                  nonzero;
  int                                  clipped_cases;
  int                                  clipped_nonzero;
  bit                                  clipped_now;

  // Model state
  int                                  level     [  LEVELS];
  int                                  expected  [       $];
  int                                  hold_y;
  int                                  hold_yhat;
  bit                                  hold_ok;
  int                                  taps_now  [TGT_TAPS];

  // -------------------------------------------------------------------------
  // Device
  // -------------------------------------------------------------------------
  wgx_timing_ted #(
      .MM_W(MM_W)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_start (start),
      .i_target(target),
      .i_y     (y),
      .i_track (1'b1),
      .o_ready (ready),
      .o_valid (valid),
      .o_mm    (mm),
      .o_noisy (noisy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Model
  // -------------------------------------------------------------------------
  // Levels +-g0 +-g1 +-g2 +-g3 clipped to the range of the equalizer
  // output, sorted
  task automatic set_levels(int taps[TGT_TAPS]);
    clipped_now = 1'b0;
    for (int s = 0; s < LEVELS; s++) begin
      int sum;
      sum = 0;
      for (int t = 0; t < TGT_TAPS; t++) begin
        sum += s[t] ? taps[t] : -taps[t];
      end
      if (sum > LEVEL_HIGH || sum < LEVEL_LOW) clipped_now = 1'b1;
      level[s] = sum > LEVEL_HIGH ? LEVEL_HIGH : (sum < LEVEL_LOW ? LEVEL_LOW : sum);
    end
    for (int i = 1; i < LEVELS; i++) begin
      for (int j = i; j > 0 && level[j-1] > level[j]; j--) begin
        int swap;
        swap       = level[j];
        level[j]   = level[j-1];
        level[j-1] = swap;
      end
    end
  endtask

  // Nearest level, thresholds at the mid-points, ties to the lower level
  function automatic int slice(int sample);
    int pick;
    pick = 0;
    for (int i = 0; i + 1 < LEVELS; i++) begin
      if (2 * sample > level[i] + level[i+1]) pick = i + 1;
    end
    return level[pick];
  endfunction

  // Two products a lane, y(k) yhat(k-1) and -y(k-1) yhat(k), zero where the
  // lane has no predecessor in the gate
  task automatic expect_block(int samples[LANES], int count, bit first);
    int yhat[LANES];
    for (int k = 0; k < LANES; k++) begin
      yhat[k] = slice(samples[k]);
    end
    for (int k = 0; k < LANES; k++) begin
      bit ok;
      int prev_y;
      int prev_yhat;
      ok        = (k == 0) ? (!first && hold_ok && count != 0) : (count > k);
      prev_y    = (k == 0) ? hold_y : samples[k-1];
      prev_yhat = (k == 0) ? hold_yhat : yhat[k-1];
      expected.push_back(ok ? samples[k] * prev_yhat : 0);
      expected.push_back(ok ? -prev_y * yhat[k] : 0);
    end
    hold_ok   = (count == LANES);
    hold_y    = samples[LANES-1];
    hold_yhat = yhat[LANES-1];
  endtask

  // -------------------------------------------------------------------------
  // Check
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && valid) begin
      for (int k = 0; k < LANES; k++) begin
        for (int p = 0; p < 2; p++) begin
          int want;
          int got;
          got = int'($signed(mm[k][p]));
          if (expected.size() == 0) begin
            want = 0;
            errors++;
            $display("ERROR: product without a block");
          end else begin
            want = expected.pop_front();
          end
          checked++;
          if (got != 0) nonzero++;
          if (got != 0 && clipped_now) clipped_nonzero++;
          if (got != want) begin
            errors++;
            if (errors <= MAX_REPORTS) begin
              $display("ERROR: target %0d %0d %0d %0d lane %0d product %0d is %0d, expected %0d",
                       taps_now[0], taps_now[1], taps_now[2], taps_now[3], k, p, got, want);
            end
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Cases
  // -------------------------------------------------------------------------
  task automatic run_case(int taps[TGT_TAPS]);
    int waited;

    @(negedge clk);
    start = 1'b1;
    for (int t = 0; t < TGT_TAPS; t++) begin
      target[t] = tgt_t'(taps[t]);
    end
    set_levels(taps);
    taps_now = taps;
    @(negedge clk);
    start  = 1'b0;
    waited = 0;
    while (!ready && waited < READY_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!ready) begin
      errors++;
      $display("ERROR: levels not sorted after %0d cycles", READY_LIMIT);
    end

    // The thresholds follow the sorted levels one cycle later
    @(negedge clk);

    for (int b = 0; b < BLOCKS; b++) begin
      int samples[LANES];
      int count;
      count = ($urandom_range(0, 5) == 0) ? $urandom_range(1, LANES - 1) : LANES;
      y     = '0;
      for (int k = 0; k < LANES; k++) begin
        samples[k] = (k < count) ? $urandom_range(0, 2 * Y_MAX + 1) - Y_MAX - 1 : 0;
        y.lane[k]  = y_t'(samples[k]);
      end
      y.hdr.valid = 1'b1;
      y.hdr.first = (b == 0);
      y.hdr.last  = (b == BLOCKS - 1);
      y.hdr.count = COUNT_W'(count);
      expect_block(samples, count, b == 0);
      @(negedge clk);
      y = '0;
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    int taps [TGT_TAPS];
    int gain;

    errors  = 0;
    checked = 0;
    nonzero = 0;
    clipped_cases = 0;
    clipped_nonzero = 0;
    clipped_now = 1'b0;
    hold_ok = 1'b0;
    rst_n   = 1'b0;
    start   = 1'b0;
    target  = '0;
    y       = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CASES; c++) begin
      case (c % 4)
        0: gain = $urandom_range(0, GAIN_MAX / 2);
        1: gain = (c % 8 == 1) ? GAIN_MAX : $urandom_range(GAIN_MAX / 2 + 1, GAIN_MAX);
        default: gain = $urandom_range(GAIN_MAX / 2 + 1, GAIN_MAX);
      endcase
      case (c % 3)
        0: taps = '{gain, 0, -gain, 0};
        1: taps = '{gain, gain, -gain, -gain};
        default: begin
          for (int t = 0; t < TGT_TAPS; t++) begin
            taps[t] = $urandom_range(0, 2 * CUSTOM_HALF - 1) - CUSTOM_HALF;
          end
        end
      endcase
      run_case(taps);
      if (clipped_now) clipped_cases++;
    end

    $display("timing_ted: %0d cases, %0d products checked, %0d nonzero, %0d mismatches", CASES,
             checked, nonzero, errors);
    $display("timing_ted: %0d cases with clipped levels, %0d nonzero products in them",
             clipped_cases, clipped_nonzero);
    if (errors == 0 && expected.size() == 0 && checked > 0 && clipped_nonzero > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("products differ from the model");
    end
    $finish;
  end

endmodule
