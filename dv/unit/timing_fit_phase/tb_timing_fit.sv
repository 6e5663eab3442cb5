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

module tb;
  import wgx_pkg::*;

  localparam int MAX_WINDOWS = 32;
  localparam int WINDOW_T = 16;
  localparam int FIT_FIRST = 2;
  localparam int SPAN_LIMIT = 10;
  localparam real STEP_CHECK_MIN = 0.1;
  localparam real STEP_CHECK_TOL = 0.02;
  localparam int MODE_RESIDUAL = 1;
  localparam int MODE_SPAN = 2;
  localparam int MODE_WINDOWS = 4;

  `include "dv/unit/tb_timing_bench.svh"

  string run_dir;

  task automatic load_files();
    int fd;
    int n;
    if (!$value$plusargs("build=%s", build)) build = "build/timing/timing_fit";
    if (!$value$plusargs("run=%s", run_dir)) run_dir = ".";
    open_gates("fit_gates.txt", fd);
    for (int g = 0; g < gate_count; g++) begin
      read_gate_start(fd, g);
      n = $fscanf(fd, "%d %d", gates[g].fit_start, gates[g].fit_len);
      read_gate_bits(fd, g);
      n = $fscanf(
          fd,
          "%f %f %f %d %d %d",
          gates[g].rate,
          gates[g].freq_offset,
          gates[g].start_fraction,
          gates[g].first_block,
          gates[g].last_block,
          gates[g].seed
      );
      read_gate_end(fd, g);
      gates[g].zps_enable = 1;
    end
    $fclose(fd);
    read_streams();
  endtask

  // -------------------------------------------------------------------------
  // Gate records
  // -------------------------------------------------------------------------
  real period_start;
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
    int    settle_from;
    int    slips;
    real   worst;
    int    worst_at;
    real   sum_sq;
    int    windows;
    string name;
    count_slips(g, fit_end_index, slips, settle_from);
    if (settle_from < 0 || settle_from + AVERAGE_T > instants.size()) begin
      fail($sformatf("gate %0d too short for the residual phase check", g));
      return;
    end
    residual_groups(g, settle_from, worst, worst_at, sum_sq, windows);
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
    start_unit();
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
      drive_line();
      observe();
      standin_step(0, tv_main, nco_gate);
      ted_main = chain[0].line[0];
      cycle++;
      if (line_index >= lines && cycle > lines + 40) finish_test();
    end
  end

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
        instants.push_back(nco_instant(k));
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

    if (tv_main.start) begin
      values.delete();
      tv_cycle.delete();
    end
    for (int k = 0; k < int'(tv_main.count); k++) begin
      values.push_back(int'(tv_main.main[k]));
      tv_cycle.push_back(cycle);
    end
    if (tv_main.stop) evaluate_gate(nco_gate);
  endtask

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
