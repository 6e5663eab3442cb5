// ---------------------------------------------------------------------------
// tb_equalizer_fir.sv  Filter, error stage and alignment over random gates
// ---------------------------------------------------------------------------

module tb;

  localparam int WATCHDOG = 60000;
  localparam int GATES    = 80;

  `include "tb_eq_harness.svh"

  initial begin
    gate_cfg_t cfg;
    int        reset_gate;

    rst_n = 1'b0;
    blk   = '0;
    ctx   = plain_ctx();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    reset_gate = GATES / 2;
    for (int g = 0; g < GATES; g++) begin
      cfg     = '{default: 0};
      cfg.ctx = plain_ctx();
      for (int i = 0; i < EQ_TAPS; i++) begin
        case (g % 3)
          0: cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 1023));
          1: cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 64) - 32);
          default: cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 256) - 128);
        endcase
      end
      if (g % 3 == 1) begin
        cfg.ctx.setup.eq_taps[4] = tap_t'(256);
      end
      for (int j = 0; j < TGT_TAPS; j++) begin
        cfg.ctx.target[j] = tgt_t'($signed(TGT_REG_W'($urandom_range(0, 1023))));
      end
      // Adaptation is asked for but no command owns the gate
      cfg.ctx.eq_adapt     = 1'($urandom);
      cfg.samples          = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 9) : $urandom_range(10, 400);
      cfg.density          = $urandom_range(40, 100);
      cfg.amplitude        = (g % 4 == 0) ? 511 : ((g % 4 == 1) ? 20 : 200);
      cfg.gap              = $urandom_range(0, 20);
      cfg.lock_percent     = 50;
      if (g == reset_gate) begin
        cfg.samples = 300;
        run_gate(cfg, $urandom_range(40, 260));
        repeat (3) @(posedge clk);
      end else begin
        run_gate(cfg);
      end
    end

    drain();
    finish();
  end

endmodule
