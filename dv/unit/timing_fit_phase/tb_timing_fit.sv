// ---------------------------------------------------------------------------
// tb_timing_fit.sv  Zero-phase start fit of the timing unit
// ---------------------------------------------------------------------------

`timescale 1ns / 1ps

// ---------------------------------------------------------------------------
// Observed signals of wgx_timing
// ---------------------------------------------------------------------------
// A fit correction leaves the fit in the cycle in which FIT_LOAD is high, and
// the NCO takes it into its candidates in its first active cycle after that.
// A clamp in that cycle cuts the correction, which a skip does not.
`define FIT_NCO dut.u_nco
`define FIT_NCO_ACTIVE dut.u_nco.active
`define FIT_NCO_CLAMP (dut.u_nco.clamp && !dut.u_nco.skip)
`define FIT_NCO_SKIP dut.u_nco.skip
`define FIT_NCO_PHASE dut.u_nco.phase_r
`define FIT_NCO_PERIOD dut.u_nco.period_r
`define FIT_BUSY dut.u_fit.o_busy
`define FIT_LOAD dut.u_fit.o_move_load
`define FIT_LOAD_MOVE dut.u_fit.o_move
// phi(j) of each usable window in the cycle before the line takes it, with
// 65,536 to one T
`define FIT_PHI_VALID dut.u_fit.u_line.usable_r
`define FIT_PHI (real'(dut.u_fit.u_line.phi_r) + real'(dut.u_fit.u_line.step_r))
`define FIT_PHI_ONE 65536.0
`define FIT_SETUP(setup, first, length) \
  setup.fit_start = 12'(first); \
  setup.fit_len = 10'(length)

module tb;
  import wgx_pkg::*;

  localparam int MAX_LINES = 400000;
  localparam int MAX_BITS = 2000000;
  localparam int MAX_GATES = 256;
  localparam int MAX_WINDOWS = 32;
  localparam int WINDOW_T = 16;
  localparam int FIT_FIRST = 2;
  localparam int EQ_TAPS_TB = 10;
  localparam int TED_DELAY = 4;
  localparam int REACH = 64;
  localparam int SETTLE_T = 300;
  localparam int AVERAGE_T = 16;
  localparam real PHASE_LIMIT = 0.03;
  localparam int SPAN_LIMIT = 10;
  localparam real STEP_CHECK_MIN = 0.1;
  localparam real STEP_CHECK_TOL = 0.02;
  localparam int MODE_RESIDUAL = 1;
  localparam int MODE_SPAN = 2;
  localparam int MODE_WINDOWS = 4;

  // -------------------------------------------------------------------------
  // Clock, reset and the unit
  // -------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n;
  fvec_t         fe;
  gate_ctx_t     ctx;
  yblk_t         ted;
  tvec_t         tv;
  timing_probe_t probe;

  always #1.0415 clk = ~clk;

  wgx_timing dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_fe         (fe),
      .i_ctx        (ctx),
      .i_ted        (ted),
      .i_avg_quarter(2'b00),
      .o_tv         (tv),
      .o_probe      (probe)
  );

  // -------------------------------------------------------------------------
  // Stimulus files
  // -------------------------------------------------------------------------
  logic  [83:0] line_mem   [MAX_LINES];
  logic         bit_mem    [ MAX_BITS];
  int           lines;
  int           gate_count;
  string        build;
  string        run_dir;

  typedef struct {
    int first;
    int last;
    int mode;
    longint step;
    int kp_acq, ki_acq, kp_trk, ki_trk, acq_len;
    int fit_start, fit_len;
    real period;
    real start_phase;
    int bit_offset;
    int nbits;
    real rate;
    real freq_offset;
    real start_fraction;
    int first_block;
    int last_block;
    int seed;
    int taps[EQ_TAPS_TB];
    int target[TGT_TAPS];
    real shift;
    int preamble;
  } gate_t;

  gate_t gates[MAX_GATES];

  task automatic load_files();
    int fd;
    int n;
    if (!$value$plusargs("build=%s", build)) build = "build/timing/timing_fit";
    if (!$value$plusargs("run=%s", run_dir)) run_dir = ".";
    fd = $fopen({build, "/fit_gates.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/fit_gates.txt", build);
      $display("TEST FAILED");
      $finish;
    end
    n = $fscanf(fd, "%d %d", lines, gate_count);
    for (int g = 0; g < gate_count; g++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          gates[g].first,
          gates[g].last,
          gates[g].mode,
          gates[g].step,
          gates[g].kp_acq,
          gates[g].ki_acq,
          gates[g].kp_trk,
          gates[g].ki_trk,
          gates[g].acq_len,
          gates[g].fit_start,
          gates[g].fit_len
      );
      n = $fscanf(
          fd,
          "%f %f %d %d %f %f %f %d %d %d",
          gates[g].period,
          gates[g].start_phase,
          gates[g].bit_offset,
          gates[g].nbits,
          gates[g].rate,
          gates[g].freq_offset,
          gates[g].start_fraction,
          gates[g].first_block,
          gates[g].last_block,
          gates[g].seed
      );
      for (int i = 0; i < EQ_TAPS_TB; i++) n = $fscanf(fd, "%d", gates[g].taps[i]);
      for (int i = 0; i < TGT_TAPS; i++) n = $fscanf(fd, "%d", gates[g].target[i]);
      n = $fscanf(fd, "%f %d", gates[g].shift, gates[g].preamble);
    end
    $fclose(fd);
    $readmemh({build, "/stream.hex"}, line_mem, 0, lines - 1);
    $readmemb({build, "/bits.hex"}, bit_mem);
  endtask

  // -------------------------------------------------------------------------
  // Stand-in repacker and equalizer
  // -------------------------------------------------------------------------
  int    queue         [          $];
  int    history       [          $];
  logic  first_pending;
  logic  tag;
  yblk_t ted_line      [TED_DELAY+1];

  task automatic standin_reset();
    queue.delete();
    history.delete();
    first_pending = 1'b0;
    tag = 1'b0;
    for (int i = 0; i <= TED_DELAY; i++) ted_line[i] = '0;
  endtask

  function automatic y_t equalize(int g, int x);
    int acc;
    history.push_front(x);
    if (history.size() > EQ_TAPS_TB) void'(history.pop_back());
    acc = 0;
    for (int i = 0; i < history.size(); i++) acc += gates[g].taps[i] * history[i];
    acc = (acc + 128) >>> 8;
    if (acc > 511) acc = 511;
    if (acc < -512) acc = -512;
    return y_t'(acc);
  endfunction

  task automatic standin_step(int g);
    yblk_t blk;
    int    take;
    blk = '0;
    if (tv.start) begin
      queue.delete();
      history.delete();
      first_pending = 1'b1;
      tag = !tag;
    end
    for (int k = 0; k < int'(tv.count); k++) queue.push_back(int'(tv.main[k]));
    take = -1;
    if (queue.size() >= LANES) take = LANES;
    else if (tv.stop) take = queue.size();
    if (take >= 0) begin
      blk.hdr.valid = 1'b1;
      blk.hdr.first = first_pending;
      blk.hdr.last  = tv.stop && take < LANES;
      blk.hdr.tag   = tag;
      blk.hdr.count = COUNT_W'(take);
      for (int k = 0; k < take; k++) blk.lane[k] = equalize(g, queue.pop_front());
      first_pending = 1'b0;
    end
    for (int i = 0; i < TED_DELAY; i++) ted_line[i] = ted_line[i+1];
    ted_line[TED_DELAY] = blk;
  endtask

  // -------------------------------------------------------------------------
  // Gate records
  // -------------------------------------------------------------------------
  int  cycle;
  int  line_index;
  int  failures;
  int  nco_gate;
  int  nco_block;
  real period_start;
  real instants          [$];
  int  values            [$];
  int  tv_cycle          [$];
  int  moved_index       [$];
  real moved_step        [$];
  real rtl_phi           [$];
  int  load_cycle        [$];
  real load_move         [$];
  bit  load_lands        [$];
  int  tone_skips        [$];
  int  skip_total;
  bit  last_lands;
  int  negative_events;
  int  clamp_events;
  int  skip_events;
  int  late_clamp_events;
  int  late_skip_events;
  int  fit_end_index;

  // measured figures
  int  span_worst;
  int  span_windows;
  int  steps_checked;
  int  span_histogram    [int];
  int  residual_gates;
  int  residual_above;
  real residual_worst;
  int  negative_gates;
  int  late_skip_gates;
  int  slip_gates;
  int  window_gates;
  int  case_gates        [string];
  int  case_above        [string];
  real case_worst        [string];
  int  window_fd;

  task automatic fail(string message);
    failures++;
    $display("check failed: %s", message);
  endtask

  function automatic real truth_position(int g, real instant);
    return (instant - gates[g].start_phase) / gates[g].period + gates[g].shift;
  endfunction

  function automatic int windows_of(int g);
    int n;
    n = gates[g].fit_len / WINDOW_T;
    return n > MAX_WINDOWS ? MAX_WINDOWS : n;
  endfunction

  // -------------------------------------------------------------------------
  // Residual phase, slips and P
  // -------------------------------------------------------------------------
  // Groups of 16 T-samples from the one at bit cell 300 of the preamble,
  // each group's mean error against the written bit cells, as the residual
  // sweeps of the loop testbench take it.
  task automatic check_residual(int g);
    int    n;
    int    settle_from;
    int    slips;
    int    prev_bit;
    real   worst;
    int    worst_at;
    string name;
    n           = instants.size();
    settle_from = -1;
    slips       = 0;
    prev_bit    = 0;
    worst       = 0.0;
    worst_at    = 0;
    for (int k = 0; k < n; k++) begin
      int b;
      b = $rtoi($floor(truth_position(g, instants[k]) + 0.5));
      if (k > fit_end_index && b - prev_bit != 1) slips++;
      prev_bit = b;
      if (settle_from < 0 && b >= SETTLE_T) settle_from = k;
    end
    if (settle_from < 0 || settle_from + AVERAGE_T > n) begin
      fail($sformatf("gate %0d too short for the residual phase check", g));
      return;
    end
    for (int k = settle_from; k + AVERAGE_T <= n; k += AVERAGE_T) begin
      real mean;
      mean = 0.0;
      for (int i = 0; i < AVERAGE_T; i++) begin
        real position;
        position = truth_position(g, instants[k+i]);
        mean += position - $floor(position + 0.5);
      end
      mean = mean / AVERAGE_T;
      if ((mean < 0 ? -mean : mean) > worst) begin
        worst    = mean < 0 ? -mean : mean;
        worst_at = k;
      end
    end
    $display(
        "phase %0.2f Gb/s %0.2f %% start %0.4f T: %0d corrections, %0d skips, %0d clamped, %0d with P negative, %0d clamped and %0d skipped after the windows, %0d slips after the fit, residual max %0.4f T at T %0d",
        gates[g].rate, 100.0 * gates[g].freq_offset, gates[g].start_fraction, moved_index.size(),
        skip_events, clamp_events, negative_events, late_clamp_events, late_skip_events, slips,
        worst, worst_at);
    name = $sformatf("%0.2f Gb/s %0.2f %%", gates[g].rate, 100.0 * gates[g].freq_offset);
    if (!case_gates.exists(name)) begin
      case_gates[name] = 0;
      case_above[name] = 0;
      case_worst[name] = 0.0;
    end
    case_gates[name]++;
    residual_gates++;
    if (worst > case_worst[name]) case_worst[name] = worst;
    if (worst > residual_worst) residual_worst = worst;
    if (worst > PHASE_LIMIT) begin
      case_above[name]++;
      residual_above++;
      fail($sformatf("gate %0d residual phase error %0.4f T above %0.2f T", g, worst, PHASE_LIMIT));
    end
    if (clamp_events != 0 || negative_events != 0) begin
      negative_gates++;
      fail($sformatf("gate %0d: a fit correction landing on the windows left P negative", g));
    end
    if (late_skip_events != 0) begin
      late_skip_gates++;
      fail($sformatf("gate %0d: a fit correction after the windows skipped a T-instant", g));
    end
    if (slips != 0) begin
      slip_gates++;
      fail($sformatf("gate %0d: T-sample dropped or repeated after the fit", g));
    end
  endtask

  // -------------------------------------------------------------------------
  // Span of each correction
  // -------------------------------------------------------------------------
  // The i-th correction of a gate follows window i + 2. Its span runs from
  // the cycle in which the window's last T-sample leaves the unit to the
  // cycle of the first T-sample that it moves.
  task automatic check_span(int g);
    string line;
    int    expected;
    expected = windows_of(g) - FIT_FIRST;
    if (expected < 1) expected = 0;
    if (moved_index.size() != expected) begin
      fail($sformatf(
           "gate %0d: %0d corrections for %0d windows", g, moved_index.size(), windows_of(g)));
    end
    line = "";
    foreach (moved_index[i]) begin
      int last_t;
      int span;
      last_t = gates[g].fit_start + (i + FIT_FIRST + 1) * WINDOW_T - 1;
      if (last_t >= tv_cycle.size() || moved_index[i] >= tv_cycle.size()) begin
        fail($sformatf("gate %0d: correction %0d beyond the gate's T-samples", g, i));
        continue;
      end
      span = tv_cycle[moved_index[i]] - tv_cycle[last_t];
      line = {line, $sformatf(" %0d", span)};
      span_windows++;
      if (!span_histogram.exists(span)) span_histogram[span] = 0;
      span_histogram[span]++;
      if (span > span_worst) span_worst = span;
      if (span > SPAN_LIMIT) begin
        fail($sformatf(
             "gate %0d window %0d: span %0d cycles above %0d", g, i + FIT_FIRST, span, SPAN_LIMIT));
      end
      check_moved_step(g, i);
    end
    $display("span %0.2f Gb/s %0.2f %% start %0.4f T: cycles per window%s", gates[g].rate,
             100.0 * gates[g].freq_offset, gates[g].start_fraction, line);
  endtask

  // A large correction shows as a step of the T-instants at exactly the
  // T-sample taken as the first one it moved, which checks the count above.
  // Corrections that reach the NCO in one cycle add up, and a skip adds a T.
  task automatic check_moved_step(int g, int i);
    int  m;
    real move;
    real step;
    real skipped;
    real previous;
    m    = moved_index[i];
    move = 0.0;
    foreach (moved_index[other]) if (moved_index[other] == m) move += moved_step[other];
    if ((move < 0 ? -move : move) < STEP_CHECK_MIN * period_start) return;
    if (m < 2 || m >= instants.size()) return;
    steps_checked++;
    step     = instants[m] - instants[m-1] - period_start - move;
    skipped  = step - period_start;
    previous = instants[m-1] - instants[m-2] - period_start;
    if (skipped < 0) skipped = -skipped;
    if (step < 0) step = -step;
    if (previous < 0) previous = -previous;
    if ((step > STEP_CHECK_TOL && skipped > STEP_CHECK_TOL) || previous > STEP_CHECK_TOL) begin
      fail($sformatf(
           "gate %0d window %0d: correction of %0.4f samples not seen at T-sample %0d (%0.4f, %0.4f)",
           g,
           i + FIT_FIRST,
           move,
           m,
           step,
           previous
           ));
    end
  endtask

  // -------------------------------------------------------------------------
  // Window log for the model comparison
  // -------------------------------------------------------------------------
  // The correction in force at T-sample x is c(x) = x + k(x) - t(x) / nco_step,
  // with t(x) its T-instant from the gate's first sample and k(x) the
  // T-instants skipped up to and including its block. A T-instant placed
  // later lowers it, and a skip leaves it on the same turn.
  task automatic log_windows(int g);
    int  windows;
    int  goal_half;
    real step;
    real origin;
    windows   = windows_of(g);
    goal_half = gates[g].shift > 0.25 ? 1 : 0;
    step      = real'(gates[g].step) / real'(1 << STEP_FRAC_W);
    origin    = real'(gates[g].first_block * LANES);
    window_gates++;
    $fdisplay(window_fd, "gate %0d %0.2f %0.4f %0.4f %0d %0d %0d %0.12f", g, gates[g].rate,
              gates[g].freq_offset, gates[g].start_fraction, goal_half, windows, rtl_phi.size(),
              step);
    for (int j = 0; j < windows; j++) begin
      string samples;
      string moves;
      string skipped;
      samples = "";
      moves   = "";
      skipped = "";
      for (int i = 0; i < WINDOW_T; i++) begin
        int k;
        k = gates[g].fit_start + j * WINDOW_T + i;
        if (k >= values.size() || k >= instants.size()) begin
          fail($sformatf("gate %0d ends inside window %0d", g, j));
          return;
        end
        samples = {samples, $sformatf(" %0d", values[k])};
        moves = {
          moves, $sformatf(" %0.6f", real'(k + tone_skips[k]) - (instants[k] - origin) / step)
        };
        skipped = {skipped, $sformatf(" %0d", tone_skips[k])};
      end
      $fdisplay(window_fd, "window %0d %0.6f", j, j < rtl_phi.size() ? rtl_phi[j] : 0.0);
      $fdisplay(window_fd, "samples%s", samples);
      $fdisplay(window_fd, "corrections%s", moves);
      $fdisplay(window_fd, "skips%s", skipped);
    end
  endtask

  task automatic compare_windows();
    int    rc;
    string command;
    $fclose(window_fd);
    command = $sformatf("python3 dv/unit/timing_fit_windows/compare.py %s/windows.txt", run_dir);
    rc = $system(command);
    if (rc != 0) fail($sformatf("model comparison of phi(j) exited with %0d", rc));
  endtask

  task automatic evaluate_gate(int g);
    if ((gates[g].mode & MODE_RESIDUAL) != 0) check_residual(g);
    if ((gates[g].mode & MODE_SPAN) != 0) check_span(g);
    if ((gates[g].mode & MODE_WINDOWS) != 0) log_windows(g);
  endtask

  // -------------------------------------------------------------------------
  // Main sequence
  // -------------------------------------------------------------------------
  initial begin
    failures        = 0;
    span_worst      = 0;
    span_windows    = 0;
    steps_checked   = 0;
    residual_gates  = 0;
    residual_above  = 0;
    residual_worst  = 0.0;
    negative_gates  = 0;
    late_skip_gates = 0;
    slip_gates      = 0;
    window_gates    = 0;
    load_files();
    window_fd = $fopen({run_dir, "/windows.txt"}, "w");
    rst_n = 1'b0;
    fe    = '0;
    ctx   = '0;
    ted   = '0;
    standin_reset();
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    #1;
    repeat (lines + 420) @(negedge clk);
    fail("watchdog: stimulus did not finish");
    $display("TEST FAILED");
    $finish;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      drive();
      observe();
      standin_step(nco_gate);
      ted = ted_line[0];
      cycle++;
      if (line_index >= lines && cycle > lines + 40) finish_test();
    end
  end

  task automatic drive();
    if (line_index < lines) begin
      logic [83:0] word;
      word     = line_mem[line_index];
      fe.valid = word[80];
      fe.gate  = word[81];
      fe.start = word[82];
      fe.index = 1'b0;
      for (int k = 0; k < LANES; k++) fe.lane[k] = fe_t'(word[10*k+:10]);
      for (int i = 0; i < gate_count; i++) begin
        if (gates[i].first == line_index) begin
          ctx            = '0;
          ctx.target_sel = gates[i].target[1] == 0 ? TGT_PR4 : TGT_EPR4;
          for (int t = 0; t < TGT_TAPS; t++) ctx.target[t] = tgt_t'(gates[i].target[t]);
          ctx.setup.nco_step   = gates[i].step[31:0];
          ctx.setup.kp_acq     = 5'(gates[i].kp_acq);
          ctx.setup.ki_acq     = 5'(gates[i].ki_acq);
          ctx.setup.kp_trk     = 5'(gates[i].kp_trk);
          ctx.setup.ki_trk     = 5'(gates[i].ki_trk);
          ctx.setup.acq_len    = 16'(gates[i].acq_len);
          ctx.setup.zps_enable = 1'b1;
          `FIT_SETUP(ctx.setup, gates[i].fit_start, gates[i].fit_len);
          ctx.setup.gear_end = 16'd1024;
        end
      end
      line_index++;
    end else begin
      fe = '0;
    end
  endtask

  // T-instants leave the NCO, T-samples leave the unit, and fit corrections
  // are followed into the NCO.
  task automatic observe();
    if (`FIT_NCO.o_valid) begin
      if (`FIT_NCO.o_start) begin
        nco_gate  = find_gate_started();
        nco_block = gates[nco_gate].first_block;
        instants.delete();
        moved_index.delete();
        moved_step.delete();
        rtl_phi.delete();
        load_cycle.delete();
        load_move.delete();
        load_lands.delete();
        tone_skips.delete();
        skip_total        = 0;
        last_lands        = 1'b1;
        negative_events   = 0;
        clamp_events      = 0;
        skip_events       = 0;
        late_clamp_events = 0;
        late_skip_events  = 0;
        fit_end_index     = 0;
      end else begin
        nco_block++;
      end
      if (`FIT_NCO.o_skip) skip_total++;
      for (int k = 0; k < int'(`FIT_NCO.o_count); k++) begin
        instants.push_back(real'(nco_block * LANES) + real'(hot_index(`FIT_NCO.o_base_hot[k]
                           )) + real'(`FIT_NCO.o_mu[k]) / 1024.0);
        tone_skips.push_back(skip_total);
      end
    end
    if (`FIT_NCO.o_start) period_start = real'(`FIT_NCO_PERIOD) / real'(1 << STEP_FRAC_W);

    // The candidates of this cycle carry every correction issued before it,
    // and their T-instants leave the NCO next cycle. Only a move that lands
    // on the windows may skip, and it must never be clamped. A later move
    // keeps the clamp and must never skip.
    if ((`FIT_BUSY || load_cycle.size() != 0) && `FIT_NCO_ACTIVE && `FIT_NCO_PHASE < 0 &&
        (last_lands || (load_lands.size() != 0 && load_lands[0])))
      negative_events++;
    if (load_cycle.size() != 0 && `FIT_NCO_ACTIVE) begin
      bit lands;
      lands = 1'b0;
      while (load_cycle.size() != 0 && load_cycle[0] < cycle) begin
        moved_index.push_back(instants.size());
        moved_step.push_back(load_move[0]);
        lands = lands || load_lands[0];
        void'(load_cycle.pop_front());
        void'(load_move.pop_front());
        void'(load_lands.pop_front());
      end
      last_lands = lands;
      if (lands) begin
        if (`FIT_NCO_CLAMP) clamp_events++;
        if (`FIT_NCO_SKIP) skip_events++;
      end else begin
        if (`FIT_NCO_CLAMP) late_clamp_events++;
        if (`FIT_NCO_SKIP) late_skip_events++;
      end
      fit_end_index = instants.size() + LANES;
    end

    // A move lands on the windows when the NCO's T-sample index in its
    // cycle, plus eight, lies below the end of the last window.
    if (`FIT_LOAD) begin
      load_cycle.push_back(cycle);
      load_move.push_back(real'(`FIT_LOAD_MOVE) / real'(1 << STEP_FRAC_W));
      load_lands.push_back(
          instants.size() + LANES < gates[nco_gate].fit_start + WINDOW_T * windows_of(nco_gate));
    end
    if (`FIT_PHI_VALID) rtl_phi.push_back(`FIT_PHI / `FIT_PHI_ONE);

    if (tv.start) begin
      values.delete();
      tv_cycle.delete();
    end
    for (int k = 0; k < int'(tv.count); k++) begin
      values.push_back(int'(tv.main[k]));
      tv_cycle.push_back(cycle);
    end
    if (tv.stop) evaluate_gate(nco_gate);
  endtask

  function automatic int find_gate_started();
    int found;
    found = 0;
    for (int i = 0; i < gate_count; i++) if (gates[i].first < line_index) found = i;
    return found;
  endfunction

  function automatic int hot_index(logic [LANES-1:0] hot);
    for (int i = 0; i < LANES; i++) if (hot[i]) return i;
    return -1;
  endfunction

  task automatic finish_test();
    foreach (case_gates[name]) begin
      $display("phase sweep %s: %0d gates, worst residual %0.4f T, %0d above %0.2f T", name,
               case_gates[name], case_worst[name], case_above[name], PHASE_LIMIT);
    end
    if (residual_gates != 0) begin
      $display(
          "phase sweep summary: %0d gates, worst %0.4f T, %0d above %0.2f T, %0d with P negative, %0d skipped after the windows, %0d with slips",
          residual_gates, residual_worst, residual_above, PHASE_LIMIT, negative_gates,
          late_skip_gates, slip_gates);
    end
    if (span_windows != 0) begin
      string line;
      line = "";
      foreach (span_histogram[span])
      line = {line, $sformatf(" %0d:%0d", span, span_histogram[span])};
      $display(
          "span summary: %0d windows, worst %0d cycles (limit %0d), cycles:windows%s, %0d corrections seen as a step of the T-instants",
          span_windows, span_worst, SPAN_LIMIT, line, steps_checked);
      if (steps_checked == 0) fail("no correction large enough to check the moved T-sample");
    end
    if (window_gates != 0) compare_windows();
    else $fclose(window_fd);
    if (residual_gates + span_windows + window_gates == 0) fail("no gate was evaluated");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d checks)", failures);
    $finish;
  endtask

endmodule
