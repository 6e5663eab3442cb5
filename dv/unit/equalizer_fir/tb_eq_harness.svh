// ---------------------------------------------------------------------------
// tb_eq_harness.svh  Equalizer stimulus, reference model and checks
// ---------------------------------------------------------------------------

  import wgx_pkg::*;

  localparam int ALIGN_DELAY = DET_LATENCY + CHK_LATENCY;
  localparam int HIST_SLOTS  = 1024;
  localparam int MAX_ERRORS  = 10;
  localparam int HIST        = EQ_TAPS - 1;
  localparam int FRAC_W      = 16;
  localparam int LEVEL_HIGH  = 511;
  localparam int LEVEL_LOW   = -512;

  // Stimulus of one block and everything the model knows about it
  typedef struct {
    blk_hdr_t   hdr;
    int         gate;
    tsamp_t     x[LANES];
    tsamp_t     offs[LANES];
    bit         y_known;
    y_t         y[LANES];
    logic [LANES-1:0] bits;
    logic [LANES-1:0] ref_bits;
    logic [LANES-1:0] checked;
    bit         locked;
    int         target[TGT_TAPS];
    bit         adapt_exact;
    int         mu_shift;
    int         main_tap;
    int         epoch;
  } rec_t;

  typedef struct {
    int   due;
    rec_t rec;
  } due_t;

  typedef struct {
    y_t lane[LANES];
  } lanes_t;

  // Per-gate settings of a scenario
  typedef struct {
    gate_ctx_t ctx;
    int        samples;
    int        density;
    int        amplitude;
    int        lead;
    int        gap;
    int        lock_percent;
    bit        channel;
    int        spacing;
    bit        close;
    bit        target_set;
    int        target[TGT_TAPS];
  } gate_cfg_t;

  logic       clk;
  logic       rst_n;
  rblk_t      blk;
  gate_ctx_t  ctx;
  cblk_t      chk;
  yblk_t      y;
  eblk_t      err;
  ablk_t      align;

  int         cycle = 0;
  int         errors = 0;
  int         gates = 0;
  int         blocks_in = 0;
  int         y_checked = 0;
  int         align_checked = 0;
  int         err_checked = 0;
  int         resets = 0;

  due_t       exp_y[$];
  rec_t       chk_pending[$];
  due_t       exp_align[$];
  due_t       exp_err[$];
  eblk_t      exp_err_blk[$];
  lanes_t     dut_y_q[$];
  bit         gate_tag = 0;
  int         tag_free_at[2] = '{0, 0};
  blk_hdr_t   hdr_hist[HIST_SLOTS];

  // Model state of the filter and the error stage
  tap_t       model_taps[EQ_TAPS];
  int         model_acc[EQ_TAPS];
  int         model_epoch = 0;
  bit         model_taps_known = 0;
  tsamp_t     model_hist[HIST];
  bit [2:0]   model_a_hist;
  tsamp_t     model_err_x_hist[HIST];
  longint     err_power_sum = 0;
  int         err_power_count = 0;
  int         yhat_clipped = 0;
  int         yhat_clipped_met = 0;

  // Channel model state, bits as +-1 in the order written
  int         chan_bits[$];
  int         chan_taps[3] = '{0, 0, 0};
  int         chan_noise = 0;

  // -------------------------------------------------------------------------
  // Clock, watchdog and design
  // -------------------------------------------------------------------------
  initial begin
    for (int s = 0; s < HIST_SLOTS; s++) begin
      hdr_hist[s] = '0;
    end
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  wgx_equalizer u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_blk  (blk),
    .i_ctx  (ctx),
    .i_chk  (chk),
    .o_y    (y),
    .o_err  (err),
    .o_align(align)
  );

  task automatic fail(string what);
    errors++;
    $error("MISMATCH at cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  // -------------------------------------------------------------------------
  // Reference arithmetic
  // -------------------------------------------------------------------------
  function automatic int saturate(int value, int width);
    int top;
    top = (1 << (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // y(k) = sum of tap i times x(k - i), 256 is 1.0, rounded half up
  function automatic y_t fir_lane(tap_t taps[EQ_TAPS], tsamp_t window[HIST+LANES], int k);
    int sum;
    sum = 128;
    for (int i = 0; i < EQ_TAPS; i++) begin
      sum += int'(taps[i]) * int'(window[HIST+k-i]);
    end
    return y_t'(saturate(sum >>> 8, Y_W));
  endfunction

  // Level of the target for bits k to k - 3, before the clip to the range
  // of the equalizer output
  function automatic int level_sum(int target[TGT_TAPS], bit window[TGT_TAPS-1+LANES], int k);
    int sum;
    sum = 0;
    for (int j = 0; j < TGT_TAPS; j++) begin
      sum += window[TGT_TAPS-1+k-j] ? target[j] : -target[j];
    end
    return sum;
  endfunction

  function automatic int clip_level(int level);
    if (level > LEVEL_HIGH) return LEVEL_HIGH;
    if (level < LEVEL_LOW) return LEVEL_LOW;
    return level;
  endfunction

  // Tap i moves by 2^-mu_shift tap units times the sum over the block's lanes
  // of -sign(e(k)) * x(k - i), kept with FRAC_W fraction bits, rounded down
  task automatic lms_update(rec_t r, eblk_t e, tsamp_t xwin[HIST+LANES]);
    longint delta;
    longint next;
    longint top;
    top = (longint'(1) << (TAP_W + FRAC_W - 1)) - 1;
    for (int i = 0; i < EQ_TAPS; i++) begin
      if (i == r.main_tap) begin
        continue;
      end
      delta = 0;
      for (int k = 0; k < int'(r.hdr.count); k++) begin
        if (e.error[k] > 0) begin
          delta -= longint'(xwin[HIST+k-i]);
        end else if (e.error[k] < 0) begin
          delta += longint'(xwin[HIST+k-i]);
        end
      end
      next = longint'(model_acc[i]) + ((delta * (longint'(1) << FRAC_W)) >>> r.mu_shift);
      if (next > top) begin
        next = top;
      end else if (next < -top - 1) begin
        next = -top - 1;
      end
      model_acc[i] = int'(next);
    end
  endtask

  function automatic gate_ctx_t plain_ctx();
    gate_ctx_t c;
    c                  = '0;
    c.setup.eq_taps[4] = tap_t'(256);
    c.setup.main_tap   = 4'd4;
    c.setup.mu_shift   = 5'd10;
    c.target           = {tgt_t'(-64), tgt_t'(-64), tgt_t'(64), tgt_t'(64)};
    return c;
  endfunction

  function automatic bit loads(gate_ctx_t c);
    return c.cmd_first || !(c.measure || c.average);
  endfunction

  // -------------------------------------------------------------------------
  // Reset in mid-traffic drops everything in flight
  // -------------------------------------------------------------------------
  task automatic pulse_reset(int length);
    resets++;
    rst_n <= 1'b0;
    blk   <= '0;
    @(posedge clk);
    gate_tag = 0;
    tag_free_at = '{0, 0};
    exp_y.delete();
    exp_err_blk.delete();
    dut_y_q.delete();
    chk_pending.delete();
    exp_align.delete();
    exp_err.delete();
    for (int s = 0; s < HIST_SLOTS; s++) begin
      hdr_hist[s] = '0;
    end
    model_taps_known = 0;
    repeat (length - 1) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Gate driver
  // -------------------------------------------------------------------------
  // Samples come either uniform in +-amplitude or from the ISI channel of
  // chan_taps, which reads the bit written lead samples later.
  function automatic tsamp_t channel_sample(int index, int lead);
    int value;
    int pos;
    value = 0;
    for (int j = 0; j < 3; j++) begin
      pos = index + lead - j;
      if (pos >= 0 && pos < chan_bits.size()) begin
        value += chan_taps[j] * chan_bits[pos];
      end
    end
    if (chan_noise > 0) begin
      value += $urandom_range(0, 2 * chan_noise) - chan_noise;
    end
    return tsamp_t'(saturate(value, TS_W));
  endfunction

  task automatic run_gate(gate_cfg_t cfg, int reset_at = -1);
    int       left;
    int       index;
    bit       first;
    int       target[TGT_TAPS];
    bit       tag;
    bit       adapt;

    // The model keeps the taps as given, whether or not the context holds them
    for (int j = 0; j < TGT_TAPS; j++) begin
      if (cfg.target_set) begin
        cfg.ctx.target[j] = tgt_t'(cfg.target[j]);
        target[j] = cfg.target[j];
      end else begin
        target[j] = int'(cfg.ctx.target[j]);
      end
    end

    gates++;
    tag = gate_tag;
    gate_tag = !gate_tag;
    ctx <= cfg.ctx;
    repeat (3) @(posedge clk);

    // Unless the gate is a close one, the gate two before has left the
    // error stage. Gates of 4,096 bits always leave it so.
    while (!cfg.close && cycle < tag_free_at[tag]) begin
      @(posedge clk);
    end

    // Sparse blocks let each update land before the next block, so the
    // model follows the adaptation exactly
    adapt = cfg.ctx.eq_adapt && !cfg.ctx.setup.eq_freeze;
    if (loads(cfg.ctx)) begin
      model_epoch++;
      for (int i = 0; i < EQ_TAPS; i++) begin
        model_acc[i] = int'(cfg.ctx.setup.eq_taps[i]) * (1 << FRAC_W);
      end
      model_taps_known = 1;
    end
    if (adapt && cfg.spacing < ALIGN_DELAY + 16) begin
      model_taps_known = 0;
    end

    chan_bits.delete();
    for (int k = 0; k < cfg.samples + cfg.lead + 8; k++) begin
      chan_bits.push_back(($urandom_range(0, 1) == 1) ? 1 : -1);
    end

    left  = cfg.samples;
    index = 0;
    first = 1;
    while (1) begin
      rblk_t  b;
      rec_t   r;
      tsamp_t window[HIST+LANES];
      int     n;

      @(posedge clk);
      if (reset_at >= 0 && index >= reset_at) begin
        pulse_reset($urandom_range(1, 4));
        return;
      end
      if ($urandom_range(1, 100) > cfg.density) begin
        blk <= '0;
        continue;
      end

      n = (left >= LANES) ? LANES : left;
      b = '0;
      b.hdr.valid = 1'b1;
      b.hdr.first = first;
      b.hdr.last  = (left < LANES);
      b.hdr.tag   = tag;
      b.hdr.count = COUNT_W'(n);
      for (int k = 0; k < n; k++) begin
        b.main[k] = cfg.channel ? channel_sample(index + k, cfg.lead)
                                : tsamp_t'($urandom_range(0, 2 * cfg.amplitude) - cfg.amplitude);
        b.offs[k] = tsamp_t'($urandom);
      end
      blk <= b;
      blocks_in++;

      r.hdr         = b.hdr;
      r.gate        = gates;
      r.adapt_exact = adapt && model_taps_known;
      r.mu_shift    = int'(cfg.ctx.setup.mu_shift);
      r.main_tap    = int'(cfg.ctx.setup.main_tap);
      r.epoch       = model_epoch;
      for (int i = 0; i < EQ_TAPS; i++) begin
        model_taps[i] = tap_t'(model_acc[i] >>> FRAC_W);
      end
      r.y_known = model_taps_known;
      r.locked  = ($urandom_range(1, 100) <= cfg.lock_percent);
      r.checked = r.locked ? LANES'($urandom) : '0;
      for (int k = 0; k < LANES; k++) begin
        r.x[k]    = b.main[k];
        r.offs[k] = b.offs[k];
        if (k < n) begin
          r.ref_bits[k] = chan_bits[index + k] > 0;
          r.bits[k]     = cfg.channel ? (r.ref_bits[k] ^ ($urandom_range(0, 99) == 0)) : 1'($urandom);
        end else begin
          r.ref_bits[k] = 1'($urandom);
          r.bits[k]     = 1'($urandom);
        end
      end
      for (int j = 0; j < TGT_TAPS; j++) begin
        r.target[j] = target[j];
      end

      for (int m = 0; m < HIST; m++) begin
        window[m] = first ? tsamp_t'(0) : model_hist[m];
      end
      for (int k = 0; k < LANES; k++) begin
        window[HIST+k] = b.main[k];
      end
      for (int k = 0; k < LANES; k++) begin
        r.y[k] = (k < n) ? fir_lane(model_taps, window, k) : y_t'(0);
      end
      for (int m = 0; m < HIST; m++) begin
        model_hist[m] = window[LANES+m];
      end

      exp_y.push_back('{due: cycle + 3, rec: r});
      chk_pending.push_back(r);

      first = 0;
      index += n;
      left  -= n;
      if (b.hdr.last) begin
        tag_free_at[tag] = cycle + ALIGN_DELAY + ERR_LATENCY + 8;
        break;
      end
      for (int s = 0; s < cfg.spacing; s++) begin
        @(posedge clk);
        blk <= '0;
      end
    end

    @(posedge clk);
    blk <= '0;
    repeat (cfg.gap) @(posedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Equalized output, 2 cycles after the block
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    hdr_hist[cycle % HIST_SLOTS] = rst_n ? y.hdr : '0;
    if (rst_n) begin
      if (exp_y.size() != 0 && exp_y[0].due < cycle) begin
        fail("equalized block missing");
        void'(exp_y.pop_front());
      end
      if (y.hdr.valid) begin
        if (exp_y.size() == 0 || exp_y[0].due != cycle) begin
          fail("unexpected equalized block");
        end else begin
          due_t   d;
          lanes_t lanes;
          d = exp_y.pop_front();
          if (y.hdr != d.rec.hdr) begin
            fail($sformatf("y header %p, expected %p", y.hdr, d.rec.hdr));
          end
          for (int k = 0; k < LANES; k++) begin
            lanes.lane[k] = y.lane[k];
            if (d.rec.y_known && k < int'(d.rec.hdr.count) && y.lane[k] != d.rec.y[k]) begin
              fail($sformatf("gate %0d y lane %0d is %0d, expected %0d", d.rec.gate, k, y.lane[k], d.rec.y[k]));
            end
          end
          if (d.rec.y_known) begin
            y_checked++;
          end
          dut_y_q.push_back(lanes);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Checker output, a delayed copy of the equalized block headers
  // -------------------------------------------------------------------------
  // The tb saw o_y one cycle after it was shown, so a block shown in cycle c
  // comes back on i_chk in cycle c + ALIGN_DELAY.
  always @(posedge clk) begin
    blk_hdr_t h;
    cblk_t    c;
    h = hdr_hist[(cycle - (ALIGN_DELAY - 1) + HIST_SLOTS) % HIST_SLOTS];
    c = '0;
    if (rst_n && h.valid) begin
      if (chk_pending.size() == 0 || dut_y_q.size() == 0) begin
        fail("checker block without a record");
      end else begin
        rec_t   r;
        lanes_t lanes;
        bit     window[TGT_TAPS-1+LANES];
        tsamp_t xwin[HIST+LANES];
        eblk_t  e;
        r     = chk_pending.pop_front();
        lanes = dut_y_q.pop_front();
        if (!r.y_known) begin
          for (int k = 0; k < LANES; k++) begin
            r.y[k] = lanes.lane[k];
          end
        end
        c.hdr      = h;
        c.bits     = r.bits;
        c.ref_bits = r.ref_bits;
        c.checked  = r.checked;
        c.locked   = r.locked;
        c.position = 32'($urandom);

        exp_align.push_back('{due: cycle + 1, rec: r});

        for (int j = 0; j < TGT_TAPS - 1; j++) begin
          window[j] = r.hdr.first ? 1'b0 : model_a_hist[j];
        end
        for (int k = 0; k < LANES; k++) begin
          window[TGT_TAPS-1+k] = r.locked ? r.ref_bits[k] : r.bits[k];
        end
        for (int j = 0; j < TGT_TAPS - 1; j++) begin
          model_a_hist[j] = window[LANES+j];
        end
        e         = '0;
        e.hdr     = r.hdr;
        e.checked = r.checked;
        e.locked  = r.locked;
        for (int k = 0; k < int'(r.hdr.count); k++) begin
          int level;
          int yh;
          level      = level_sum(r.target, window, k);
          yh         = clip_level(level);
          e.yhat[k]  = yhat_t'(yh);
          e.error[k] = err_t'(saturate(int'(r.y[k]) - yh, ERR_W));
          if (level != yh) begin
            yhat_clipped++;
            if (int'(r.y[k]) == yh) yhat_clipped_met++;
          end
        end
        for (int m = 0; m < HIST; m++) begin
          xwin[m] = r.hdr.first ? tsamp_t'(0) : model_err_x_hist[m];
        end
        for (int k = 0; k < LANES; k++) begin
          xwin[HIST+k] = r.x[k];
        end
        for (int m = 0; m < HIST; m++) begin
          model_err_x_hist[m] = xwin[LANES+m];
        end
        // Steps of a gate are dropped once a later gate has loaded
        if (r.adapt_exact && r.epoch == model_epoch) begin
          lms_update(r, e, xwin);
        end
        r.y_known = 1;
        exp_err.push_back('{due: cycle + 4, rec: r});
        exp_err_blk.push_back(e);
      end
    end
    chk <= c;
  end

  // -------------------------------------------------------------------------
  // Aligned stream, in the cycle of the checker block
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (exp_align.size() != 0 && exp_align[0].due < cycle) begin
        fail("aligned block missing");
        void'(exp_align.pop_front());
      end
      if (align.hdr.valid) begin
        if (exp_align.size() == 0 || exp_align[0].due != cycle) begin
          fail("unexpected aligned block");
        end else begin
          due_t d;
          d = exp_align.pop_front();
          if (align.hdr != d.rec.hdr) begin
            fail($sformatf("aligned header %p, expected %p", align.hdr, d.rec.hdr));
          end
          for (int k = 0; k < int'(d.rec.hdr.count); k++) begin
            if (align.x[k] != d.rec.x[k] || align.offs[k] != d.rec.offs[k] || align.y[k] != d.rec.y[k]) begin
              fail($sformatf("aligned lane %0d x/y/offs %0d/%0d/%0d, expected %0d/%0d/%0d", k, align.x[k],
                             align.y[k], align.offs[k], d.rec.x[k], d.rec.y[k], d.rec.offs[k]));
            end
          end
          align_checked++;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Error block, ERR_LATENCY cycles after the checker block
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (exp_err.size() != 0 && exp_err[0].due < cycle) begin
        fail("error block missing");
        void'(exp_err.pop_front());
        void'(exp_err_blk.pop_front());
      end
      if (err.hdr.valid) begin
        if (exp_err.size() == 0 || exp_err[0].due != cycle) begin
          fail("unexpected error block");
        end else begin
          due_t  d;
          eblk_t e;
          d = exp_err.pop_front();
          e = exp_err_blk.pop_front();
          if (err.hdr != e.hdr || err.checked != e.checked || err.locked != e.locked) begin
            fail($sformatf("error block flags %p, expected %p", err.hdr, e.hdr));
          end
          for (int k = 0; k < int'(e.hdr.count); k++) begin
            if (err.yhat[k] != e.yhat[k] || err.error[k] != e.error[k]) begin
              fail($sformatf("gate %0d error lane %0d yhat/e %0d/%0d, expected %0d/%0d", d.rec.gate, k,
                             err.yhat[k], err.error[k], e.yhat[k], e.error[k]));
            end
            err_power_sum += longint'(err.error[k]) * longint'(err.error[k]);
            err_power_count++;
          end
          err_checked++;
        end
      end
    end
  end

  task automatic drain();
    repeat (ALIGN_DELAY + 20) @(posedge clk);
    if (exp_y.size() != 0 || exp_align.size() != 0 || exp_err.size() != 0 || chk_pending.size() != 0) begin
      fail($sformatf("records left: y %0d, align %0d, error %0d, checker %0d", exp_y.size(), exp_align.size(),
                     exp_err.size(), chk_pending.size()));
    end
  endtask

  task automatic finish();
    $display("gates %0d, blocks %0d, resets %0d, y checked %0d, aligned checked %0d, error checked %0d", gates,
             blocks_in, resets, y_checked, align_checked, err_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  endtask
