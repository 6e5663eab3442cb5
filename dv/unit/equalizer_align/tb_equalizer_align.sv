// ---------------------------------------------------------------------------
// tb_equalizer_align.sv  Alignment line latency under dense and sparse traffic
// ---------------------------------------------------------------------------

module tb;

  localparam int WATCHDOG = 40000;
  localparam int GATES    = 24;

  `include "tb_eq_harness.svh"

  // Cycles at which blocks left the filter and the alignment line
  int y_cycles[$];
  int latency_min = 1 << 30;
  int latency_max = 0;
  int latency_count = 0;
  int blk_cycles[$];
  int y_latency_min = 1 << 30;
  int y_latency_max = 0;
  logic [1:0] blk_pass[$];
  int pass_checks = 0;
  int pass_nonzero = 0;

  // The harness leaves the pass tag at zero, so it is replaced here in the
  // middle of each cycle that holds a block.
  always @(negedge clk) begin
    if (blk.hdr.valid) begin
      blk.pass = 2'($urandom);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      y_cycles.delete();
      blk_cycles.delete();
      blk_pass.delete();
    end else begin
      if (blk.hdr.valid) begin
        blk_cycles.push_back(cycle);
        blk_pass.push_back(blk.pass);
      end
      if (y.hdr.valid) begin
        int lat;
        lat = cycle - blk_cycles.pop_front();
        y_latency_min = (lat < y_latency_min) ? lat : y_latency_min;
        y_latency_max = (lat > y_latency_max) ? lat : y_latency_max;
        y_cycles.push_back(cycle);
      end
      if (align.hdr.valid) begin
        int lat;
        if (y_cycles.size() == 0) begin
          fail("aligned block before its equalized block");
        end else begin
          lat = cycle - y_cycles.pop_front();
          latency_min = (lat < latency_min) ? lat : latency_min;
          latency_max = (lat > latency_max) ? lat : latency_max;
          latency_count++;
          if (lat != ALIGN_DELAY) begin
            fail($sformatf("alignment latency %0d, expected %0d", lat, ALIGN_DELAY));
          end
          if (blk_pass.size() != 0) begin
            logic [1:0] want;
            want = blk_pass.pop_front();
            pass_checks++;
            if (want != '0) begin
              pass_nonzero++;
            end
            if (align.pass != want) begin
              fail($sformatf("aligned pass %0d, expected %0d", align.pass, want));
            end
          end
        end
      end
    end
  end

  initial begin
    gate_cfg_t cfg;

    rst_n = 1'b0;
    blk   = '0;
    ctx   = plain_ctx();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int g = 0; g < GATES; g++) begin
      cfg         = '{default: 0};
      cfg.ctx     = plain_ctx();
      cfg.samples = $urandom_range(200, 1200);
      // Every cycle, random, sparse, then every other cycle
      case (g % 4)
        0: cfg.density = 100;
        1: cfg.density = $urandom_range(50, 99);
        2: cfg.density = 10;
        default: begin
          cfg.density = 100;
          cfg.spacing = 1;
        end
      endcase
      cfg.amplitude    = 300;
      cfg.gap          = (g % 2 == 0) ? 0 : $urandom_range(1, 70);
      cfg.lock_percent = 50;
      for (int i = 0; i < EQ_TAPS; i++) begin
        cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 160) - 80);
      end
      if (g == GATES / 2) begin
        run_gate(cfg, cfg.samples / 2);
        repeat (2) @(posedge clk);
      end else begin
        run_gate(cfg);
      end
    end

    drain();
    $display("filter latency %0d to %0d cycles, alignment latency %0d to %0d cycles over %0d blocks",
             y_latency_min, y_latency_max, latency_min, latency_max, latency_count);
    if (y_latency_min != 2 || y_latency_max != 2) begin
      fail("filter latency is not 2 cycles");
    end
    $display("pass tags checked %0d, nonzero %0d", pass_checks, pass_nonzero);
    if (pass_checks == 0 || pass_nonzero == 0) begin
      fail("no pass tag checked");
    end
    if (latency_count == 0) begin
      fail("no aligned block seen");
    end
    finish();
  end

endmodule
