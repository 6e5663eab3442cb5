// ---------------------------------------------------------------------------
// tb_timing_bench.svh  Timing unit hookup, stimulus and stand-ins
// ---------------------------------------------------------------------------

  localparam int MAX_LINES = 400000;
  localparam int MAX_BITS = 2000000;
  localparam int MAX_GATES = 256;
  localparam int EQ_TAPS_TB = 10;
  localparam int TED_DELAY = 4;
  localparam int REACH = 64;
  localparam int SETTLE_T = 300;
  localparam int AVERAGE_T = 16;
  localparam real PHASE_LIMIT = 0.03;

  // -------------------------------------------------------------------------
  // Clock, reset and the unit
  // -------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n;
  fvec_t               fe;
  gate_ctx_t           ctx;
  yblk_t               ted_main;
  logic          [1:0] avg_quarter;
  tvec_t               tv_main;
  timing_probe_t       probe_main;

  always #1.0415 clk = ~clk;

  wgx_timing dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_fe         (fe),
      .i_ctx        (ctx),
      .i_ted        (ted_main),
      .i_avg_quarter(avg_quarter),
      .o_tv         (tv_main),
      .o_probe      (probe_main)
  );

  // -------------------------------------------------------------------------
  // Stimulus files
  // -------------------------------------------------------------------------
  logic  [83:0] line_mem   [MAX_LINES];
  logic         bit_mem    [ MAX_BITS];
  int           lines;
  int           gate_count;
  string        build;

  // Fields that a gate list leaves out stay zero.
  typedef struct {
    int first;
    int last;
    int mode;
    longint step;
    int kp_acq, ki_acq, kp_trk, ki_trk, acq_len;
    int zps_enable, fit_start, fit_len, quarter, phase_offset;
    bit average;
    real period;
    real start_phase;
    int bit_offset;
    int nbits;
    real amplitude;
    real pw50;
    real rate;
    real freq_offset;
    real start_fraction;
    int lead;
    int first_block;
    int last_block;
    int seed;
    int gaps;
    int taps[EQ_TAPS_TB];
    int target[TGT_TAPS];
    real shift;
    int preamble;
  } gate_t;

  gate_t gates[MAX_GATES];

  // Gate list of the build folder, its count line read
  task automatic open_gates(input string name, output int fd);
    int n;
    fd = $fopen({build, "/", name}, "r");
    if (fd == 0) begin
      $error("cannot open %s/%s", build, name);
      $display("TEST FAILED");
      $finish;
    end
    n = $fscanf(fd, "%d %d", lines, gate_count);
  endtask

  // Bounds, mode, step and loop setup that open a gate's first line
  task automatic read_gate_start(int fd, int g);
    int n;
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        gates[g].first,
        gates[g].last,
        gates[g].mode,
        gates[g].step,
        gates[g].kp_acq,
        gates[g].ki_acq,
        gates[g].kp_trk,
        gates[g].ki_trk,
        gates[g].acq_len
    );
  endtask

  // Bit period, starting phase and written bits that open its second line
  task automatic read_gate_bits(int fd, int g);
    int n;
    n = $fscanf(
        fd, "%f %f %d %d", gates[g].period, gates[g].start_phase, gates[g].bit_offset, gates[g].nbits
    );
  endtask

  // Equalizer taps, target, sampling shift and preamble length ending a gate
  task automatic read_gate_end(int fd, int g);
    int n;
    for (int i = 0; i < EQ_TAPS_TB; i++) n = $fscanf(fd, "%d", gates[g].taps[i]);
    for (int i = 0; i < TGT_TAPS; i++) n = $fscanf(fd, "%d", gates[g].target[i]);
    n = $fscanf(fd, "%f %d", gates[g].shift, gates[g].preamble);
  endtask

  task automatic read_streams();
    $readmemh({build, "/stream.hex"}, line_mem, 0, lines - 1);
    $readmemb({build, "/bits.hex"}, bit_mem);
  endtask

  // -------------------------------------------------------------------------
  // Stand-in repacker and equalizer, one per copy of the unit
  // -------------------------------------------------------------------------
  typedef struct {
    int    queue[$];
    int    history[$];
    logic  first_pending;
    logic  tag;
    yblk_t line[TED_DELAY+1];
  } standin_t;

  standin_t chain[2];

  task automatic standin_reset(int c);
    chain[c].queue.delete();
    chain[c].history.delete();
    chain[c].first_pending = 1'b0;
    chain[c].tag = 1'b0;
    for (int i = 0; i <= TED_DELAY; i++) chain[c].line[i] = '0;
  endtask

  function automatic y_t equalize(int c, int g, int x);
    int acc;
    chain[c].history.push_front(x);
    if (chain[c].history.size() > EQ_TAPS_TB) void'(chain[c].history.pop_back());
    acc = 0;
    for (int i = 0; i < chain[c].history.size(); i++) begin
      acc += gates[g].taps[i] * chain[c].history[i];
    end
    acc = (acc + 128) >>> 8;
    if (acc > 511) acc = 511;
    if (acc < -512) acc = -512;
    return y_t'(acc);
  endfunction

  task automatic standin_step(int c, tvec_t tv, int g);
    yblk_t blk;
    int    take;
    blk = '0;
    if (tv.start) begin
      chain[c].queue.delete();
      chain[c].history.delete();
      chain[c].first_pending = 1'b1;
      chain[c].tag = !chain[c].tag;
    end
    for (int k = 0; k < int'(tv.count); k++) chain[c].queue.push_back(int'(tv.main[k]));
    take = -1;
    if (chain[c].queue.size() >= LANES) take = LANES;
    else if (tv.stop) take = chain[c].queue.size();
    if (take >= 0) begin
      blk.hdr.valid = 1'b1;
      blk.hdr.first = chain[c].first_pending;
      blk.hdr.last  = tv.stop && take < LANES;
      blk.hdr.tag   = chain[c].tag;
      blk.hdr.count = COUNT_W'(take);
      for (int k = 0; k < take; k++) begin
        blk.lane[k] = equalize(c, g, chain[c].queue.pop_front());
      end
      chain[c].first_pending = 1'b0;
    end
    for (int i = 0; i < TED_DELAY; i++) chain[c].line[i] = chain[c].line[i+1];
    chain[c].line[TED_DELAY] = blk;
  endtask

  // -------------------------------------------------------------------------
  // Stimulus of one cycle and the gate records
  // -------------------------------------------------------------------------
  int  cycle;
  int  line_index;
  int  failures;
  int  nco_gate;
  int  nco_block;
  real instants[$];

  // Reset with the unit idle, released after eight cycles
  task automatic start_unit();
    rst_n       = 1'b0;
    fe          = '0;
    ctx         = '0;
    ted_main    = '0;
    avg_quarter = '0;
    standin_reset(0);
    standin_reset(1);
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Samples of the next line, and the setup of a gate from its first line on
  task automatic drive_line();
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
          ctx.average    = gates[i].average;
          for (int t = 0; t < TGT_TAPS; t++) ctx.target[t] = tgt_t'(gates[i].target[t]);
          ctx.setup.nco_step       = gates[i].step[31:0];
          ctx.setup.kp_acq         = 5'(gates[i].kp_acq);
          ctx.setup.ki_acq         = 5'(gates[i].ki_acq);
          ctx.setup.kp_trk         = 5'(gates[i].kp_trk);
          ctx.setup.ki_trk         = 5'(gates[i].ki_trk);
          ctx.setup.acq_len        = 16'(gates[i].acq_len);
          ctx.setup.zps_enable     = gates[i].zps_enable[0];
          ctx.setup.fit_start      = 12'(gates[i].fit_start);
          ctx.setup.fit_len        = 10'(gates[i].fit_len);
          ctx.setup.offset_quarter = 2'(gates[i].quarter);
          ctx.setup.phase_offset   = 16'(gates[i].phase_offset);
          ctx.setup.gear_end       = 16'd1024;
        end
      end
      line_index++;
    end else begin
      fe = '0;
    end
  endtask

  // T-instant k of the NCO's output in this cycle, in samples from the first
  function automatic real nco_instant(int k);
    return real'(nco_block * LANES) + real'(hot_index(dut.u_nco.o_base_hot[k])) +
        real'(dut.u_nco.o_mu[k]) / 1024.0;
  endfunction

  // The NCO output that carries start belongs to the latest gate whose
  // first cycle has been driven.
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

  // -------------------------------------------------------------------------
  // Slips and residual phase against the written bit cells
  // -------------------------------------------------------------------------
  // Position of a T-instant in bit cells from the target's sampling instant
  // of the first preamble bit. PR4 samples the bit centres, EPR4 the
  // transitions.
  function automatic real truth_position(int g, real instant);
    return (instant - gates[g].start_phase) / gates[g].period + gates[g].shift;
  endfunction

  // Mean error of count T-instants from k on against their nearest bit cells
  function automatic real group_mean(int g, int k, int count);
    real mean;
    mean = 0.0;
    for (int i = 0; i < count; i++) begin
      real position;
      position = truth_position(g, instants[k+i]);
      mean += position - $floor(position + 0.5);
    end
    return mean / count;
  endfunction

  // Slips after T-instant after, and the first T-instant from bit cell 300
  task automatic count_slips(input int g, input int after, output int slips,
                             output int settle_from);
    int prev_bit;
    slips       = 0;
    prev_bit    = 0;
    settle_from = -1;
    for (int k = 0; k < instants.size(); k++) begin
      int b;
      b = $rtoi($floor(truth_position(g, instants[k]) + 0.5));
      if (k > after && b - prev_bit != 1) slips++;
      prev_bit = b;
      if (settle_from < 0 && b >= SETTLE_T) settle_from = k;
    end
  endtask

  // Groups of 16 T-instants from settle_from on, the worst group mean and
  // the sum of the squared means
  task automatic residual_groups(input int g, input int settle_from, output real worst,
                                 output int worst_at, output real sum_sq, output int windows);
    worst    = 0.0;
    worst_at = 0;
    sum_sq   = 0.0;
    windows  = 0;
    for (int k = settle_from; k + AVERAGE_T <= instants.size(); k += AVERAGE_T) begin
      real mean;
      mean = group_mean(g, k, AVERAGE_T);
      sum_sq += mean * mean;
      windows++;
      if ((mean < 0 ? -mean : mean) > worst) begin
        worst    = mean < 0 ? -mean : mean;
        worst_at = k;
      end
    end
  endtask
