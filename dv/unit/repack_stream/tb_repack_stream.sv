// ---------------------------------------------------------------------------
// tb_repack_stream.sv  Random T-sample stream test of wgx_repack
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam int GATES      = 1000;
  localparam int WATCHDOG   = 200000;
  localparam int MAX_ERRORS = 10;
  localparam int MODES      = 6;

  typedef struct {
    int       due;
    blk_hdr_t hdr;
    tsamp_t   main[LANES];
    tsamp_t   offs[LANES];
    int       born[LANES];
    logic [1:0] pass;
    int       mode;
  } block_t;

  logic   clk;
  logic   rst_n;
  tvec_t  tv;
  rblk_t  blk;
  int     cycle = 0;
  int     errors = 0;

  // Model state
  block_t expected[$];
  bit     open = 0;
  bit     tag = 0;
  bit     first_pending = 0;
  int     gate_cycles_left = 0;
  int     gate_cycle = 0;
  int     gap_left = 3;
  int     mode = 0;
  int     gates_started = 0;
  int     blocks_seen = 0;
  int     resets = 0;
  int     reset_left = 0;
  tsamp_t held_main[$];
  tsamp_t held_offs[$];
  int     held_born[$];
  logic [1:0] held_pass[$];
  logic [1:0] pass = '0;
  int     pass_checks = 0;
  int     flush_fill[LANES];
  int     max_latency[MODES];

  // -------------------------------------------------------------------------
  // Clock and watchdog
  // -------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle >= WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  wgx_repack u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_tv   (tv),
    .o_blk  (blk)
  );

  task automatic fail(string what);
    errors++;
    $error("MISMATCH at cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  // Samples a cycle in each rate mode. Mode 2 is the lowest rate less 0.5%,
  // with one cycle of three samples in 50.
  function automatic int draw_count(int m, int gate_cycle);
    case (m)
      0: return $urandom_range(0, 8);
      1: return 4;
      2: return (gate_cycle % 50 == 49) ? 3 : 4;
      3: return $urandom_range(7, 8);
      4: return $urandom_range(4, 5);
      default: return $urandom_range(0, 2);
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Model of the block stream
  // -------------------------------------------------------------------------
  task automatic emit(bit last);
    block_t b;
    int     n;
    n = (held_main.size() < LANES) ? held_main.size() : LANES;
    b.due       = cycle + 2;
    b.hdr       = '0;
    b.hdr.valid = 1'b1;
    b.hdr.first = first_pending;
    b.hdr.last  = last;
    b.hdr.tag   = tag;
    b.hdr.count = COUNT_W'(n);
    b.mode      = mode;
    b.pass      = (n != 0) ? held_pass[0] : '0;
    for (int j = 0; j < LANES; j++) begin
      b.main[j] = '0;
      b.offs[j] = '0;
      b.born[j] = 0;
    end
    for (int j = 0; j < n; j++) begin
      b.main[j] = held_main.pop_front();
      b.offs[j] = held_offs.pop_front();
      b.born[j] = held_born.pop_front();
      void'(held_pass.pop_front());
    end
    first_pending = 1'b0;
    expected.push_back(b);
  endtask

  // -------------------------------------------------------------------------
  // Stimulus, model and check, one step a clock
  // -------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    tv    = '0;
    for (int j = 0; j < LANES; j++) begin
      flush_fill[j] = 0;
    end
    for (int m = 0; m < MODES; m++) begin
      max_latency[m] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (gates_started < GATES || open || expected.size() != 0) begin
      @(posedge clk);
      cycle++;

      // Check the block the design shows in the cycle just ended
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf("block due at %0d missing", expected[0].due));
        void'(expected.pop_front());
      end
      if (blk.hdr.valid) begin
        blocks_seen++;
        if (expected.size() == 0 || expected[0].due != cycle) begin
          fail("unexpected block");
        end else begin
          block_t b;
          b = expected.pop_front();
          if (blk.hdr != b.hdr) begin
            fail($sformatf("header %p, expected %p", blk.hdr, b.hdr));
          end
          if (b.hdr.count != '0) begin
            pass_checks++;
            if (blk.pass != b.pass) begin
              fail($sformatf("pass %0d, expected %0d", blk.pass, b.pass));
            end
          end
          for (int j = 0; j < int'(b.hdr.count); j++) begin
            if (blk.main[j] != b.main[j] || blk.offs[j] != b.offs[j]) begin
              fail($sformatf("lane %0d holds %0d/%0d, expected %0d/%0d", j, blk.main[j], blk.offs[j],
                             b.main[j], b.offs[j]));
            end
            if (cycle - 1 - b.born[j] > max_latency[b.mode]) begin
              max_latency[b.mode] = cycle - 1 - b.born[j];
            end
          end
        end
      end else if (expected.size() != 0 && expected[0].due == cycle) begin
        fail("expected block not shown");
        void'(expected.pop_front());
      end

      // Reset in mid-gate, about once in 40 gates
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n <= 1'b1;
        end
        tv <= '0;
        continue;
      end
      if (open && rst_n && $urandom_range(0, 1199) == 0) begin
        resets++;
        reset_left = $urandom_range(1, 3);
        rst_n <= 1'b0;
        tv    <= '0;
        // Blocks formed before the reset still leave, the rest is lost
        while (expected.size() != 0 && expected[$].due > cycle + 1) begin
          void'(expected.pop_back());
        end
        held_main.delete();
        held_offs.delete();
        held_born.delete();
        held_pass.delete();
        open          = 1'b0;
        tag           = 1'b0;
        first_pending = 1'b0;
        gap_left      = $urandom_range(1, 4);
        continue;
      end

      // Next input cycle
      begin
        tvec_t next;
        int    n;
        next = '0;
        for (int j = 0; j < LANES; j++) begin
          next.main[j] = tsamp_t'($urandom);
          next.offs[j] = tsamp_t'($urandom);
        end
        // The pass tag moves now and then, at any cycle of a gate
        if ($urandom_range(0, 15) == 0) begin
          pass = 2'($urandom);
        end
        next.pass = pass;

        if (!open) begin
          if (gap_left > 0 || gates_started >= GATES) begin
            gap_left--;
          end else begin
            gates_started++;
            mode             = $urandom_range(0, MODES - 1);
            gate_cycles_left = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(0, 120);
            open             = 1'b1;
            first_pending    = 1'b1;
            gate_cycle       = 0;
            next.start       = 1'b1;
            next.count       = COUNT_W'(draw_count(mode, gate_cycle));
          end
        end else if (gate_cycles_left == 0) begin
          next.stop = 1'b1;
        end else begin
          gate_cycles_left--;
          gate_cycle++;
          next.count = COUNT_W'(draw_count(mode, gate_cycle));
        end

        // The timing unit leaves lanes past count as they fall
        tv <= next;
        n = int'(next.count);
        if (next.stop) begin
          flush_fill[held_main.size()]++;
          emit(1'b1);
          open     = 1'b0;
          tag      = !tag;
          gap_left = $urandom_range(0, 4);
        end else if (open) begin
          for (int j = 0; j < n; j++) begin
            held_main.push_back(next.main[j]);
            held_offs.push_back(next.offs[j]);
            held_born.push_back(cycle);
            held_pass.push_back(next.pass);
          end
          if (held_main.size() >= LANES) begin
            emit(1'b0);
          end
        end
      end
    end

    repeat (4) @(posedge clk);
    if (blk.hdr.valid) begin
      fail("block after the end of traffic");
    end

    for (int f = 0; f < LANES; f++) begin
      if (flush_fill[f] == 0) begin
        fail($sformatf("no gate ended with %0d samples held", f));
      end
    end
    if (pass_checks == 0) begin
      fail("no pass tag checked");
    end
    if (resets == 0) begin
      fail("no reset in mid-gate");
    end
    if (max_latency[1] != 2) begin
      fail($sformatf("latency at 4 samples a cycle is %0d, expected 2", max_latency[1]));
    end
    if (max_latency[2] > 3 || max_latency[4] > 3) begin
      fail($sformatf("latency near 4 samples a cycle is %0d and %0d, above 3", max_latency[2], max_latency[4]));
    end

    $display("gates %0d, blocks %0d, resets in mid-gate %0d, pass tags checked %0d", gates_started,
             blocks_seen, resets, pass_checks);
    for (int f = 0; f < LANES; f++) begin
      $display("gates ending with %0d samples held: %0d", f, flush_fill[f]);
    end
    $display("most cycles from o_tv to o_blk: 0-8 a cycle %0d, 4 a cycle %0d, 3.98 a cycle %0d, 4-5 a cycle %0d, 7-8 a cycle %0d",
             max_latency[0], max_latency[1], max_latency[2], max_latency[4], max_latency[3]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
