// ---------------------------------------------------------------------------
// tb_equalizer_edges.sv  Gate contexts at their edges, predictor included
// ---------------------------------------------------------------------------

module tb;

  localparam int WATCHDOG = 60000;
  localparam int SPACING = 40;
  localparam int RUN = 40;

  `include "tb_eq_harness.svh"

  // What the predictor must use for a gate without adaptation
  typedef struct {
    bit            np;
    bit            loads;
    np_tap_t [1:0] taps;
  } np_gate_t;

  typedef struct {
    int    due;
    pblk_t blk;
  } eps_due_t;

  np_gate_t       np_before_filter   [$];
  np_gate_t       np_before_error    [$];
  np_gate_t       np_error_gate;
  np_tap_t  [1:0] np_set = '0;
  np_tap_t  [1:0] np_shown = '0;
  np_tap_t  [1:0] np_next = '0;
  int             np_due = -1;
  err_t     [1:0] e_hist = '0;
  eps_due_t       exp_eps            [$];

  int             samples_of         [6] = '{0, 3, 7, 8, 36, 36};

  int             taps_checked = 0;
  int             tap_changes = 0;
  int             eps_checked = 0;
  int             np_eps_checked = 0;
  int             in_flight = 0;
  int             most_in_flight = 0;

  // -------------------------------------------------------------------------
  // Predictor taps shown to the detector
  // -------------------------------------------------------------------------
  // Without adaptation the taps on o_np_taps are those of the last loading
  // gate whose first block left the filter on o_y, two cycles after it
  // reached the filter.
  always @(posedge clk) begin
    if (rst_n) begin
      if (np_due >= 0 && cycle >= np_due) begin
        if (np_shown != np_next) begin
          tap_changes++;
        end
        np_shown = np_next;
        np_due   = -1;
      end
      if (u_dut.o_np_taps != np_shown) begin
        fail($sformatf(
             "o_np_taps %0d %0d, expected %0d %0d",
             u_dut.o_np_taps[0],
             u_dut.o_np_taps[1],
             np_shown[0],
             np_shown[1]
             ));
      end
      taps_checked++;
      if (blk.hdr.valid && blk.hdr.first) begin
        if (np_before_filter.size() == 0) begin
          fail("first block at the filter without a gate");
        end else begin
          np_gate_t g;
          g = np_before_filter.pop_front();
          if (g.loads) begin
            np_next = g.taps;
            np_due  = cycle + 2;
          end
          np_before_error.push_back(g);
        end
        in_flight++;
        most_in_flight = (in_flight > most_in_flight) ? in_flight : most_in_flight;
      end
      if (chk.hdr.valid && chk.hdr.first) begin
        in_flight--;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Prediction error, PRED_LATENCY cycles after the error block
  // -------------------------------------------------------------------------
  // eps(k) = e(k) - floor((p1 e(k-1) + p2 e(k-2)) / 128) with the taps of the
  // block's own gate, and eps = e in a gate of ML mode.
  always @(posedge clk) begin
    if (rst_n) begin
      if (exp_eps.size() != 0 && exp_eps[0].due < cycle) begin
        fail("prediction error block missing");
        void'(exp_eps.pop_front());
      end
      if (u_dut.o_eps.hdr.valid) begin
        if (exp_eps.size() == 0 || exp_eps[0].due != cycle) begin
          fail("unexpected prediction error block");
        end else begin
          eps_due_t d;
          d = exp_eps.pop_front();
          if (u_dut.o_eps.hdr != d.blk.hdr || u_dut.o_eps.checked != d.blk.checked) begin
            fail($sformatf("eps header %p, expected %p", u_dut.o_eps.hdr, d.blk.hdr));
          end
          for (int k = 0; k < LANES; k++) begin
            if (u_dut.o_eps.eps[k] != d.blk.eps[k]) begin
              fail($sformatf(
                   "eps lane %0d is %0d, expected %0d",
                   k,
                   $signed(
                       u_dut.o_eps.eps[k]
                   ),
                   $signed(
                       d.blk.eps[k]
                   )
                   ));
            end
          end
          eps_checked++;
        end
      end
      if (err.hdr.valid) begin
        pblk_t p;
        if (err.hdr.first) begin
          if (np_before_error.size() == 0) begin
            fail("first error block without a gate");
          end else begin
            np_error_gate = np_before_error.pop_front();
          end
          e_hist = '0;
        end
        p         = '0;
        p.hdr     = err.hdr;
        p.checked = err.checked;
        for (int k = 0; k < int'(err.hdr.count); k++) begin
          int e1;
          int e2;
          int predicted;
          e1 = (k >= 1) ? int'(err.error[k-1]) : int'(e_hist[1]);
          e2 = (k >= 2) ? int'(err.error[k-2]) : (k == 1) ? int'(e_hist[1]) : int'(e_hist[0]);
          predicted = 0;
          if (np_error_gate.np) begin
            predicted = (int'(np_error_gate.taps[0]) * e1 + int'(np_error_gate.taps[1]) * e2) >>> 7;
          end
          p.eps[k] = eps_t'(int'(err.error[k]) - predicted);
        end
        e_hist = {err.error[7], err.error[6]};
        if (np_error_gate.np) begin
          np_eps_checked++;
        end
        exp_eps.push_back('{due: cycle + PRED_LATENCY, blk: p});
      end
    end
  end

  // -------------------------------------------------------------------------
  // Gates
  // -------------------------------------------------------------------------
  function automatic bit coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic int short_samples();
    return samples_of[$urandom_range(0, 5)];
  endfunction

  function automatic np_tap_t [1:0] some_taps();
    np_tap_t [1:0] t;
    int            pick;
    for (int i = 0; i < 2; i++) begin
      pick = $urandom_range(0, 4);
      if (pick == 0) begin
        t[i] = np_tap_t'(-256);
      end else if (pick == 1) begin
        t[i] = np_tap_t'(255);
      end else begin
        t[i] = np_tap_t'($urandom_range(0, 200) - 100);
      end
    end
    return t;
  endfunction

  function automatic gate_cfg_t gate(bit measure, bit cmd_first, bit np, int samples);
    gate_cfg_t cfg;
    cfg                       = '{default: 0};
    cfg.ctx                   = plain_ctx();
    cfg.ctx.measure           = measure;
    cfg.ctx.cmd_first         = cmd_first;
    cfg.ctx.det_mode          = np ? DET_NP : DET_ML;
    cfg.ctx.setup.mu_shift    = 5'($urandom_range(8, 14));
    cfg.ctx.setup.main_tap    = 4'($urandom_range(2, 6));
    cfg.ctx.setup.np_taps     = some_taps();
    cfg.ctx.setup.np_mu_shift = 5'($urandom_range(0, 6));
    // Either no adaptation is asked for, or it is frozen, or the gate is ML
    cfg.ctx.setup.np_adapt    = coin();
    cfg.ctx.setup.np_freeze   = np ? cfg.ctx.setup.np_adapt : coin();
    for (int i = 0; i < EQ_TAPS; i++) begin
      cfg.ctx.setup.eq_taps[i] = tap_t'($urandom_range(0, 60) - 30);
    end
    cfg.ctx.setup.eq_taps[cfg.ctx.setup.main_tap] = tap_t'(200 + $urandom_range(0, 100));
    for (int j = 0; j < TGT_TAPS; j++) begin
      cfg.ctx.target[j] = tgt_t'($urandom_range(0, 240) - 120);
    end
    cfg.samples      = samples;
    cfg.density      = 100;
    // First blocks SPACING cycles apart, as those of gates rising so
    cfg.gap          = SPACING - 4 - (samples / LANES + 1);
    cfg.lead         = 4;
    cfg.lock_percent = 60;
    cfg.channel      = 1'b1;
    cfg.close        = 1'b1;
    return cfg;
  endfunction

  // A context unlike the gate's in every field the filter reads
  function automatic gate_ctx_t decoy(gate_ctx_t c);
    gate_ctx_t d;
    d                 = c;
    d.measure         = !c.measure;
    d.cmd_first       = !c.cmd_first;
    d.eq_adapt        = !c.eq_adapt;
    d.det_mode        = (c.det_mode == DET_NP) ? DET_ML : DET_NP;
    d.setup.np_adapt  = 1'b1;
    d.setup.np_freeze = 1'b0;
    d.setup.eq_freeze = 1'b0;
    d.setup.mu_shift  = 5'd2;
    d.setup.np_taps   = ~c.setup.np_taps;
    for (int i = 0; i < EQ_TAPS; i++) begin
      d.setup.eq_taps[i] = ~c.setup.eq_taps[i];
    end
    for (int j = 0; j < TGT_TAPS; j++) begin
      d.target[j] = ~c.target[j];
    end
    return d;
  endfunction

  function automatic np_gate_t np_gate(gate_ctx_t c);
    np_gate_t g;
    g.np    = (c.det_mode == DET_NP);
    g.loads = loads(c);
    if (g.loads) begin
      np_set = c.setup.np_taps;
    end
    g.taps = np_set;
    return g;
  endfunction

  // The gate's own context arrives in the cycle before its first block
  // reaches the filter, and the next gate's one in the cycle after it. The
  // first block of run_gate is driven on the fourth edge after the call.
  task automatic edge_gate(gate_cfg_t cfg, int reset_at = -1);
    np_before_filter.push_back(np_gate(cfg.ctx));
    fork
      run_gate(cfg, reset_at);
      begin
        @(negedge clk);
        ctx = decoy(cfg.ctx);
        repeat (3) @(negedge clk);
        ctx = cfg.ctx;
        repeat (2) @(negedge clk);
        ctx = decoy(cfg.ctx);
      end
    join
  endtask

  // The reset has dropped every gate in flight. The model is cleared here,
  // by the thread that drives the gates, because a monitor that cleared on
  // rst_n would race with the push of the next gate in the edge that ends
  // the reset.
  task automatic reset_model();
    np_set = '0;
    np_shown = '0;
    np_due = -1;
    in_flight = 0;
    np_before_filter.delete();
    np_before_error.delete();
    exp_eps.delete();
  endtask

  initial begin
    gate_cfg_t cfg;

    rst_n = 1'b0;
    blk   = '0;
    ctx   = plain_ctx();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    chan_taps  = '{64, 40, -30};
    chan_noise = 2;

    // Close gates with the context changing around each first block: gates
    // of a last block with count 0 only, single short blocks, loads in a
    // row past the wrap of the load epoch, carried taps, ML and NP mixed
    for (int g = 0; g < RUN; g++) begin
      bit measure;
      bit cmd_first;
      measure   = ($urandom_range(0, 2) != 0);
      cmd_first = (g == 0) || (g >= 8 && g < 28) || ($urandom_range(0, 2) == 0);
      edge_gate(gate(measure, cmd_first, ($urandom_range(0, 3) != 0), short_samples()));
    end
    drain();

    // A reset in the middle of a close run, then loading gates again
    for (int g = 0; g < 10; g++) begin
      cfg = gate(1'b1, (g != 3), 1'b1, 36);
      if (g == 6) begin
        cfg.samples = 200;
        edge_gate(cfg, 100);
        reset_model();
      end else begin
        edge_gate(cfg);
      end
    end
    for (int g = 0; g < 12; g++) begin
      edge_gate(gate(coin(), (g == 0) || coin(), coin(), short_samples()));
    end
    drain();

    // An adapting gate whose steps land while later gates pass the filter.
    // Two of them load, and the others carry the loaded taps, which no step
    // of the adapting gate may reach.
    cfg                    = gate(1'b1, 1'b1, 1'b1, 600);
    cfg.ctx.eq_adapt       = 1'b1;
    cfg.ctx.setup.mu_shift = 5'd8;
    cfg.gap                = SPACING - 4 - 1;
    edge_gate(cfg);
    for (int g = 0; g < 10; g++) begin
      edge_gate(gate(1'b1, (g == 0) || (g == 5), coin(), 36));
    end
    drain();

    $display("o_np_taps checked in %0d cycles, %0d changes, eps blocks %0d (%0d NP)", taps_checked,
             tap_changes, eps_checked, np_eps_checked);
    $display("most gates between filter and error stage: %0d", most_in_flight);
    if (most_in_flight < 7) begin
      fail($sformatf("only %0d gates were in flight at once", most_in_flight));
    end
    if (tap_changes < 20 || np_eps_checked < 100) begin
      fail("too few tap changes or NP blocks");
    end
    finish();
  end

endmodule
