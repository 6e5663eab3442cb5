// ---------------------------------------------------------------------------
// tb_equalizer_close.sv  Up to eight gates between filter and error stage
// ---------------------------------------------------------------------------

module tb;

  localparam int WATCHDOG = 60000;
  localparam int FULL_RATE = 94;
  localparam int SHORT_GAP = 28;
  localparam int CLOSE_RUN = 12;

  `include "tb_eq_harness.svh"

  // Most gates seen in flight, counted from first block at the filter to
  // first block at the checker input
  int in_flight = 0;
  int most_in_flight = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight = 0;
    end else begin
      if (blk.hdr.valid && blk.hdr.first) begin
        in_flight++;
      end
      if (chk.hdr.valid && chk.hdr.first) begin
        in_flight--;
      end
      if (in_flight > most_in_flight) begin
        most_in_flight = in_flight;
      end
    end
  end

  function automatic gate_cfg_t gate(bit measure, bit cmd_first, bit adapt, int samples);
    gate_cfg_t cfg;
    cfg                    = '{default: 0};
    cfg.ctx                = plain_ctx();
    cfg.ctx.measure        = measure;
    cfg.ctx.cmd_first      = cmd_first;
    cfg.ctx.eq_adapt       = adapt;
    cfg.ctx.setup.mu_shift = 5'($urandom_range(8, 14));
    cfg.ctx.setup.main_tap = 4'($urandom_range(2, 6));
    for (int i = 0; i < EQ_TAPS; i++) begin
      cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 60) - 30);
    end
    cfg.ctx.setup.eq_taps[cfg.ctx.setup.main_tap] = tap_t'(200 + $urandom_range(0, 100));
    for (int j = 0; j < TGT_TAPS; j++) begin
      cfg.ctx.target[j] = tgt_t'($urandom_range(0, 240) - 120);
    end
    cfg.samples      = samples;
    cfg.density      = 100;
    cfg.gap          = SHORT_GAP;
    cfg.lead         = 4;
    cfg.lock_percent = 60;
    cfg.channel      = 1'b1;
    cfg.close        = 1'b1;
    return cfg;
  endfunction

  initial begin
    gate_cfg_t cfg;

    rst_n = 1'b0;
    blk   = '0;
    ctx   = plain_ctx();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    chan_taps   = '{64, 40, -30};
    chan_noise  = 2;

    // A long adapting gate, then two loading gates and one that carries
    // the taps over. A's late steps must reach neither loaded set.
    cfg         = gate(1'b1, 1'b1, 1'b1, 4600);
    cfg.density = FULL_RATE;
    cfg.gap     = 64;
    run_gate(cfg);
    cfg     = gate(1'b1, 1'b1, 1'b0, 150);
    cfg.gap = 64;
    run_gate(cfg);
    run_gate(gate(1'b0, 1'b0, 1'b0, 300));
    run_gate(gate(1'b1, 1'b0, 1'b0, 200));
    drain();

    // Runs of short gates that rise 37 cycles apart, which puts eight gates
    // in flight, each with its own target and taps, some loading and some
    // carrying the taps over
    for (int run = 0; run < 3; run++) begin
      for (int g = 0; g < CLOSE_RUN; g++) begin
        bit measure;
        bit cmd_first;
        measure   = ($urandom_range(0, 2) != 0);
        cmd_first = (g == 0) || ($urandom_range(0, 1) == 1);
        run_gate(gate(measure, cmd_first, 1'b0, 36));
      end
      drain();
    end

    // A close run whose first gate adapts and whose later gates load
    cfg         = gate(1'b1, 1'b1, 1'b1, 400);
    cfg.density = FULL_RATE;
    run_gate(cfg);
    for (int g = 0; g < CLOSE_RUN; g++) begin
      run_gate(gate(1'b1, (g % 3 == 0), 1'b0, 36));
    end
    drain();

    $display("most gates between filter and error stage: %0d", most_in_flight);
    if (most_in_flight < 8) begin
      fail($sformatf("only %0d gates were in flight at once", most_in_flight));
    end
    finish();
  end

endmodule
