// ---------------------------------------------------------------------------
// tb_cmdq_ctx_queue.sv  Gate contexts against a pipeline of gates
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;
  import tb_unit_pkg::*;

  localparam int GATES = 400;
  localparam int PATH_CYCLES = 271;
  localparam int JITTER = 3;
  localparam int PERIOD_MIN = 40;
  localparam int PERIOD_MAX = 700;
  localparam int CTX_W = $bits(gate_ctx_t);

  logic      clk;
  logic      rst_n;
  logic      start;
  gate_ctx_t ctx;
  blk_hdr_t  det_hdr;
  gate_ctx_t det_ctx;

  tb_unit_clock u_clock (.clk(clk));

  wgx_cmd_ctx_queue u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .i_ctx    (ctx),
      .i_det_hdr(det_hdr),
      .o_det_ctx(det_ctx)
  );

  // -------------------------------------------------------------------------
  // Stimulus helpers
  // -------------------------------------------------------------------------
  function automatic gate_ctx_t random_ctx();
    logic [CTX_W-1:0] raw;
    for (int k = 0; k < CTX_W; k += 32) begin
      raw[k+:32] = $urandom;
    end
    return gate_ctx_t'(raw);
  endfunction

  // Command fields and the setup read behind the detector, kept per gate
  function automatic gate_ctx_t gate_part(gate_ctx_t value);
    gate_ctx_t part;
    part                         = value;
    part.setup                   = '0;
    part.setup.nco_step          = value.setup.nco_step;
    part.setup.sync_mark         = value.setup.sync_mark;
    part.setup.sync_tolerance    = value.setup.sync_tolerance;
    part.setup.sync_start        = value.setup.sync_start;
    part.setup.sync_length       = value.setup.sync_length;
    part.setup.verify_len        = value.setup.verify_len;
    part.setup.slip_window       = value.setup.slip_window;
    part.setup.slip_threshold    = value.setup.slip_threshold;
    part.setup.sync_fail_gates   = value.setup.sync_fail_gates;
    part.setup.no_progress_gates = value.setup.no_progress_gates;
    part.setup.lock_fail_bits    = value.setup.lock_fail_bits;
    part.setup.user_len          = value.setup.user_len;
    part.setup.event_gap         = value.setup.event_gap;
    return part;
  endfunction

  // Setup that no unit behind the detector reads
  function automatic setup_t live_part(gate_ctx_t value);
    return value.setup ^ gate_part(value).setup;
  endfunction

  // -------------------------------------------------------------------------
  // Gates and their first blocks
  // -------------------------------------------------------------------------
  // Every start is followed by its first block at the detector output
  // PATH_CYCLES to PATH_CYCLES + JITTER cycles later, with other blocks in
  // between. The dispatcher context, setup included, changes in every cycle,
  // so only the values taken at the start can match, and the output must
  // hold them until the next first block. A gate whose successor starts
  // before its first block arrives is the short gate ahead of a new commit.
  gate_ctx_t expected        [$];
  int        due             [$];
  gate_ctx_t current;
  int        gate = -1;
  int        started = 0;
  int        released = 0;
  int        overtaken = 0;
  int        next_start = 20;
  logic      tag = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        expected.push_back(ctx);
        due.push_back(cycle + PATH_CYCLES + int'($urandom % (JITTER + 1)));
        started <= started + 1;
      end
      if (det_hdr.valid && det_hdr.first) begin
        if (expected.size() > 1 + int'(start) && gate_part(
                expected[0]
            ).setup != gate_part(
                ctx
            ).setup) begin
          overtaken <= overtaken + 1;
        end
        current = expected.pop_front();
        gate    = gate + 1;
        released <= released + 1;
      end
      if (gate >= 0 && gate_part(det_ctx) != gate_part(current)) begin
        fail($sformatf("gate %0d: context %h", gate, gate_part(det_ctx)));
      end
      if (live_part(det_ctx) != live_part(ctx)) begin
        fail("unread setup not passed through");
      end
    end
  end

  always @(negedge clk) begin
    ctx     <= random_ctx();
    start   <= 1'b0;
    det_hdr <= '0;
    if (rst_n && started < GATES && cycle + 1 == next_start) begin
      start      <= 1'b1;
      next_start <= next_start + PERIOD_MIN + int'($urandom % (PERIOD_MAX - PERIOD_MIN + 1));
    end
    if (due.size() > 0 && cycle + 1 >= due[0]) begin
      void'(due.pop_front());
      det_hdr.valid <= 1'b1;
      det_hdr.first <= 1'b1;
      det_hdr.tag   <= tag;
      det_hdr.count <= COUNT_W'(LANES);
      tag           <= !tag;
    end else if ($urandom % 2 == 1) begin
      det_hdr.valid <= 1'b1;
      det_hdr.tag   <= !tag;
      det_hdr.count <= COUNT_W'(LANES);
    end
  end

  initial begin
    rst_n          = 1'b0;
    watchdog_limit = GATES * PERIOD_MAX + 2000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (released == GATES);
    repeat (20) @(posedge clk);
    if (expected.size() != 0) begin
      fail("contexts left in the queue");
    end
    if (overtaken < GATES / 10) begin
      fail($sformatf("only %0d gates released after the next start", overtaken));
    end
    $display("%0d gates, %0d released, %0d after the next start", started, released, overtaken);
    finish_test();
  end

endmodule
