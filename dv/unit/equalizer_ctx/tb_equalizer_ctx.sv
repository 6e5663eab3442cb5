// ---------------------------------------------------------------------------
// tb_equalizer_ctx.sv  Context switch between back-to-back gates
// ---------------------------------------------------------------------------

module tb;

  localparam int WATCHDOG  = 60000;
  localparam int FULL_RATE = 94;
  localparam int GAP       = 64;

  `include "tb_eq_harness.svh"

  // EPR4 blocks of gate A still in the error stage when gate B has started
  int a_blocks_after_b = 0;
  int a_last_checked = 0;
  bit b_started = 0;

  always @(posedge clk) begin
    if (blk.hdr.valid && blk.hdr.first && gates == 2) begin
      b_started = 1;
    end
    if (chk.hdr.valid && chk.hdr.tag == 1'b0 && b_started && gates == 2) begin
      a_blocks_after_b++;
      if (chk.hdr.last) begin
        a_last_checked = 1;
      end
    end
  end

  function automatic gate_cfg_t sector(bit measure, bit cmd_first, bit adapt, target_e target);
    gate_cfg_t cfg;
    cfg                    = '{default: 0};
    cfg.ctx                = plain_ctx();
    cfg.ctx.measure        = measure;
    cfg.ctx.cmd_first      = cmd_first;
    cfg.ctx.eq_adapt       = adapt;
    cfg.ctx.target_sel     = target;
    cfg.ctx.setup.mu_shift = 5'd13;
    case (target)
      TGT_PR4: cfg.ctx.target = {tgt_t'(0), tgt_t'(-64), tgt_t'(0), tgt_t'(64)};
      TGT_EPR4: cfg.ctx.target = {tgt_t'(-64), tgt_t'(-64), tgt_t'(64), tgt_t'(64)};
      default: cfg.ctx.target = {tgt_t'(-20), tgt_t'(-50), tgt_t'(30), tgt_t'(90)};
    endcase
    for (int i = 0; i < EQ_TAPS; i++) begin
      cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 40) - 20);
    end
    cfg.ctx.setup.eq_taps[4] = tap_t'(256);
    cfg.samples              = $urandom_range(4097, 4160);
    cfg.density              = FULL_RATE;
    cfg.gap                  = GAP;
    cfg.lead                 = 4;
    cfg.lock_percent         = 60;
    cfg.channel              = 1'b1;
    return cfg;
  endfunction

  initial begin
    rst_n = 1'b0;
    blk   = '0;
    ctx   = plain_ctx();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    chan_taps  = '{64, 40, -30};
    chan_noise = 2;

    // A adapts on EPR4. B is a new command on PR4 with fixed taps, so late
    // steps of A must not reach B's taps. C1 and C2 have no command and load
    // the committed taps, C2 adapting on the default eq_adapt. D and E are
    // one adapting command whose taps carry over.
    run_gate(sector(1'b1, 1'b1, 1'b1, TGT_EPR4));
    run_gate(sector(1'b1, 1'b1, 1'b0, TGT_PR4));
    run_gate(sector(1'b0, 1'b0, 1'b0, TGT_CUSTOM));
    run_gate(sector(1'b0, 1'b0, 1'b1, TGT_CUSTOM));
    run_gate(sector(1'b1, 1'b1, 1'b1, TGT_EPR4));
    run_gate(sector(1'b1, 1'b0, 1'b1, TGT_PR4));
    run_gate(sector(1'b1, 1'b1, 1'b0, TGT_CUSTOM));

    drain();
    $display("blocks of A checked on EPR4 after B started: %0d", a_blocks_after_b);
    if (a_blocks_after_b < 100 || !a_last_checked) begin
      fail("gate B did not start while A was in the error stage");
    end
    finish();
  end

endmodule
