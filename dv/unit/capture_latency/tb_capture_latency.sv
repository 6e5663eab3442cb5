// ---------------------------------------------------------------------------
// tb_capture_latency.sv  Tap latencies of the capture against the sample path
// ---------------------------------------------------------------------------

module tb;

  import wgx_pkg::*;
  import wgx_capture_pkg::*;

  localparam int IMPULSES = 24;
  localparam int SPACING = 40;
  localparam int BIG = 600;

  logic                      clk;
  logic                      rst_n;
  logic                      sample_valid;
  adc_t          [LANES-1:0] sample;
  logic                      read_gate;
  gate_ctx_t                 ctx;
  fvec_t                     fe;
  tvec_t                     tv;
  timing_probe_t             probe;
  rblk_t                     rblk;
  yblk_t                     ted;

  int                        cycle = 0;
  int                        errors = 0;
  int                        impulse_cycle   [IMPULSES];
  int                        fe_cycle        [IMPULSES];
  int                        tv_cycle        [IMPULSES];
  int                        tv_peak         [IMPULSES];
  int                        tv_lane         [IMPULSES];
  int                        blk_cycle       [IMPULSES];
  int                        probe_rise = -1;
  int                        tv_start = -1;
  int                        blk_level;

  // -------------------------------------------------------------------------
  // Clock and sample path
  // -------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  wgx_frontend u_frontend (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_read_gate   (read_gate),
      .i_index       (1'b0),
      .i_ctx         (ctx),
      .o_fe          (fe)
  );

  wgx_timing u_timing (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_fe   (fe),
      .i_ctx  (ctx),
      .i_ted  (ted),
      .o_tv   (tv),
      .o_probe(probe)
  );

  wgx_repack u_repack (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_tv   (tv),
      .o_blk  (rblk)
  );

  // -------------------------------------------------------------------------
  // Observation
  // -------------------------------------------------------------------------
  // Each impulse is found on the front end, as the largest T-sample of its
  // window, and in the block that carries that T-sample.
  int window_of;

  always @(negedge clk) begin
    if (rst_n) begin
      if (probe.valid && probe_rise < 0) probe_rise = cycle;
      if (tv.start && tv_start < 0) tv_start = cycle;
      for (int k = 0; k < IMPULSES; k++) begin
        if (impulse_cycle[k] >= 0 && cycle >= impulse_cycle[k] && cycle < impulse_cycle[k] + SPACING) begin
          for (int i = 0; i < LANES; i++) begin
            if (fe.valid && fe.lane[i] > 10'sd200 && fe_cycle[k] < 0) fe_cycle[k] = cycle;
            if (i < int'(tv.count) && int'(tv.main[i]) > tv_peak[k]) begin
              tv_peak[k]  = int'(tv.main[i]);
              tv_cycle[k] = cycle;
              tv_lane[k]  = i;
            end
          end
        end
      end
      // the block holding the peak T-sample: blocks count T-samples in order
      if (rblk.hdr.valid) begin
        for (int k = 0; k < IMPULSES; k++) begin
          for (int i = 0; i < LANES; i++) begin
            if (i < int'(rblk.hdr.count) && blk_cycle[k] < 0 && tv_cycle[k] >= 0 &&
                cycle > tv_cycle[k] && int'(rblk.main[i]) == tv_peak[k] && tv_peak[k] > BIG / 8) begin
              blk_cycle[k] = cycle;
            end
          end
        end
      end
    end
  end

  task automatic fail(string what);
    errors++;
    $display("MISMATCH: %s", what);
  endtask

  // -------------------------------------------------------------------------
  // Stimulus and checks
  // -------------------------------------------------------------------------
  initial begin
    int late_min;
    int late_max;
    rst_n             = 1'b0;
    sample_valid      = 1'b0;
    sample            = '0;
    read_gate         = 1'b0;
    ted               = '0;
    ctx               = '0;
    ctx.setup.fe_gain = 12'd256;
    ctx.setup.acq_len = 16'd256;
    ctx.setup.kp_acq  = 5'd31;
    ctx.setup.ki_acq  = 5'd31;
    ctx.setup.kp_trk  = 5'd31;
    ctx.setup.ki_trk  = 5'd31;
    for (int k = 0; k < IMPULSES; k++) begin
      impulse_cycle[k] = -1;
      fe_cycle[k]      = -1;
      tv_cycle[k]      = -1;
      tv_peak[k]       = 0;
      tv_lane[k]       = -1;
      blk_cycle[k]     = -1;
    end

    for (int rate = 0; rate < 2; rate++) begin
      // T of 1.75 and 1.0667 samples
      ctx.setup.nco_step = (rate == 0) ? 32'h1C00_0000 : 32'h1111_1111;
      probe_rise = -1;
      tv_start = -1;
      repeat (4) @(negedge clk);
      rst_n        = 1'b1;
      sample_valid = 1'b1;
      repeat (20) @(negedge clk);
      read_gate = 1'b1;
      repeat (30) @(negedge clk);
      for (int k = rate * IMPULSES / 2; k < (rate + 1) * IMPULSES / 2; k++) begin
        sample           = '0;
        sample[k%LANES]  = 8'sd120;
        impulse_cycle[k] = cycle;
        @(negedge clk);
        sample = '0;
        repeat (SPACING - 1) @(negedge clk);
      end
      read_gate = 1'b0;
      repeat (40) @(negedge clk);
      if (tv_start - probe_rise != LAT_PROBE_TV) begin
        fail($sformatf(
             "timing probe leads the T-samples by %0d cycles, the capture takes %0d",
             tv_start - probe_rise,
             LAT_PROBE_TV
             ));
      end
      rst_n = 1'b0;
    end

    // The capture places T0 by the middle repacker latency, so the front-end
    // to block latency must stay within one cycle of its constants.
    late_min = 1000;
    late_max = -1000;
    for (int k = 0; k < IMPULSES; k++) begin
      if (fe_cycle[k] < 0 || tv_cycle[k] < 0 || blk_cycle[k] < 0) begin
        fail($sformatf(
             "impulse %0d not seen: front end %0d, T-sample %0d, block %0d",
             k,
             fe_cycle[k],
             tv_cycle[k],
             blk_cycle[k]
             ));
        continue;
      end
      if (fe_cycle[k] - impulse_cycle[k] != LAT_FRONTEND) begin
        fail($sformatf(
             "impulse %0d reaches the front end after %0d cycles", k, fe_cycle[k] - impulse_cycle[k]
             ));
      end
      if (tv_cycle[k] - fe_cycle[k] < LAT_TIMING_TV - 1 || tv_cycle[k] - fe_cycle[k] > LAT_TIMING_TV + 1) begin
        fail($sformatf(
             "impulse %0d peaks %0d cycles after the front end", k, tv_cycle[k] - fe_cycle[k]));
      end
      if (blk_cycle[k] - tv_cycle[k] < 1 || blk_cycle[k] - tv_cycle[k] > 3) begin
        fail(
            $sformatf(
            "impulse %0d is in a block %0d cycles after its T-sample", k, blk_cycle[k] - tv_cycle[k]
            ));
      end
      blk_level = blk_cycle[k] - fe_cycle[k] - (LAT_TIMING_TV + LAT_REPACK);
      $display("impulse %0d lane %0d: front end %0d, T-sample lane %0d +%0d, block +%0d", k,
               k % LANES, fe_cycle[k] - impulse_cycle[k], tv_lane[k], tv_cycle[k] - fe_cycle[k],
               blk_cycle[k] - tv_cycle[k]);
      if (blk_level < late_min) late_min = blk_level;
      if (blk_level > late_max) late_max = blk_level;
    end
    $display("front end to block: %0d to %0d cycles off the constants", late_min, late_max);
    if (late_min < -1 || late_max > 1) begin
      fail("front end to block latency more than one cycle off the constants");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
