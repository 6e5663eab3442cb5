// ---------------------------------------------------------------------------
// tb_equalizer_gain.sv  Error stage over the whole target gain range
// ---------------------------------------------------------------------------

module tb;

  localparam int WATCHDOG = 60000;
  localparam int GATES = 60;

  `include "tb_eq_harness.svh"

  localparam int GAIN_MAX = 2 ** TGT_REG_W - 1;
  localparam int GAIN_HALF = 2 ** (TGT_REG_W - 1);

  // Taps of PR4, EPR4 and a custom target, as the command controller
  // resolves them for gain g
  function automatic gate_cfg_t with_target(gate_cfg_t cfg, int shape, int gain);
    cfg.target_set = 1'b1;
    case (shape)
      0: cfg.target = '{gain, 0, -gain, 0};
      1: cfg.target = '{gain, gain, -gain, -gain};
      default: begin
        for (int j = 0; j < TGT_TAPS; j++) begin
          cfg.target[j] = int'($urandom_range(0, GAIN_MAX)) - GAIN_HALF;
        end
      end
    endcase
    return cfg;
  endfunction

  initial begin
    gate_cfg_t cfg;
    int        gain;

    rst_n = 1'b0;
    blk   = '0;
    ctx   = plain_ctx();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int g = 0; g < GATES; g++) begin
      cfg     = '{default: 0};
      cfg.ctx = plain_ctx();
      for (int i = 0; i < EQ_TAPS; i++) begin
        cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 256) - 128);
      end
      cfg.ctx.setup.eq_taps[4] = tap_t'(256);

      // Mostly gains above the signed tap range, the ends of the field included
      case (g % 8)
        0: gain = GAIN_MAX;
        1: gain = GAIN_HALF;
        2: gain = $urandom_range(0, GAIN_HALF - 1);
        default: gain = $urandom_range(GAIN_HALF, GAIN_MAX);
      endcase
      cfg              = with_target(cfg, (g % 7 == 6) ? 2 : g % 2, gain);

      cfg.ctx.eq_adapt = 1'($urandom);
      cfg.samples      = $urandom_range(10, 400);
      cfg.density      = $urandom_range(40, 100);
      cfg.amplitude    = (g % 3 == 0) ? 511 : 200;
      cfg.gap          = $urandom_range(0, 20);
      cfg.lock_percent = 50;
      run_gate(cfg);
    end

    drain();

    // Clipped levels, and among them lanes met by a saturated output
    $display("clipped yhat lanes %0d, met by a saturated y %0d", yhat_clipped, yhat_clipped_met);
    if (yhat_clipped == 0 || yhat_clipped_met == 0) begin
      fail("no clipped yhat lane, or none met by a saturated y");
    end
    finish();
  end

endmodule
