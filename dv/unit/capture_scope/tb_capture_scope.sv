// ---------------------------------------------------------------------------
// tb_capture_scope.sv  Scope engine against the model with a DMA stand-in
// ---------------------------------------------------------------------------

module tb;

  import wgx_pkg::*;

  localparam int MAX_CYCLES = 65536;
  localparam int MAX_SCOPES = 64;
  localparam int MAX_BEATS = 8192;
  localparam int MAX_EVENTS = 32768;
  localparam int MAX_ERRORS = 10;
  localparam int MARGIN = 4;
  localparam int DONE_DELAY = 6;
  localparam logic [31:0] WINDOW_SIZE = 32'hFFFF_FF00;
  localparam int ABORT_DELAY = 20;
  localparam int RESET_CYCLES = 3;

  typedef struct packed {
    logic             stall;
    logic [4:0]       event_gap;
    logic             adc_valid;
    adc_t [LANES-1:0] adc;
    logic             gate;
    logic             index;
    fvec_t            fe;
    rblk_t            rblk;
    ablk_t            ablk;
    eblk_t            eblk;
    cblk_t            cblk;
    timing_probe_t    timing;
  } stim_t;

  typedef struct packed {
    logic [31:0] arm;
    logic [7:0]  mode;
    logic [31:0] arg;
    logic [7:0]  status;
    result_t     result;
    logic [31:0] first_beat;
    logic [31:0] beats;
    logic [31:0] first_event;
    logic [31:0] events;
    logic [31:0] pre;
    logic [31:0] region_beats;
  } scope_t;

  localparam int STIM_W = $bits(stim_t);
  localparam int SCOPE_W = $bits(scope_t);

  logic                        clk;
  logic                        rst_n;
  gate_ctx_t                   ctx;
  logic                        sample_valid;
  adc_t          [  LANES-1:0] sample;
  logic                        read_gate;
  fvec_t                       fe;
  rblk_t                       rblk;
  ablk_t                       align;
  eblk_t                       err;
  cblk_t                       chk;
  timing_probe_t               timing;
  eng_cmd_t                    cmd;
  eng_rsp_t                    rsp;
  dma_req_t                    dma_req;
  dma_rsp_t                    dma_rsp;
  logic                        dma_stall;
  logic                        dma_write;
  logic          [       31:0] dma_write_beat;
  logic          [      127:0] dma_write_data;
  int                          dma_violations;

  logic          [ STIM_W-1:0] stim_mem     [MAX_CYCLES];
  logic          [SCOPE_W-1:0] scope_mem    [MAX_SCOPES];
  logic          [      255:0] desc_mem     [MAX_SCOPES];
  logic          [      127:0] beat_mem     [ MAX_BEATS];
  logic          [       63:0] event_mem    [MAX_EVENTS];
  logic          [       31:0] meta         [         5];
  logic          [      127:0] got          [ MAX_BEATS];

  int                          errors = 0;
  string                       build;

  // -------------------------------------------------------------------------
  // Clock
  // -------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Design
  // -------------------------------------------------------------------------
  wgx_capture u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_read_gate   (read_gate),
      .i_fe          (fe),
      .i_rblk        (rblk),
      .i_align       (align),
      .i_err         (err),
      .i_chk         (chk),
      .i_timing      (timing),
      .i_cmd         (cmd),
      .o_rsp         (rsp),
      .o_dma_req     (dma_req),
      .i_dma_rsp     (dma_rsp)
  );

  // The window is left open so that each region ends at its own length, and
  // the stand-in's done comes DONE_DELAY cycles after the close or discard.
  tb_dma_stub u_dma (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (dma_req),
      .o_rsp        (dma_rsp),
      .i_window_size(WINDOW_SIZE),
      .i_stall      (dma_stall),
      .i_error      (1'b0),
      .i_done_delay (8'(DONE_DELAY - 2)),
      .o_write      (dma_write),
      .o_write_beat (dma_write_beat),
      .o_write_data (dma_write_data),
      .o_violations (dma_violations)
  );

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  task automatic fail(string what);
    errors++;
    $display("MISMATCH: %s", what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  function automatic int ignored_upto(scope_t s, int last);
    int sum;
    sum = 0;
    for (int e = 0; e < int'(s.events); e++) begin
      if (int'(event_mem[int'(s.first_event)+e][63:32]) <= last) begin
        sum += int'(event_mem[int'(s.first_event)+e][31:0]);
      end
    end
    return sum;
  endfunction

  // -------------------------------------------------------------------------
  // Bench state
  // -------------------------------------------------------------------------
  int     cycle = 0;
  int     scope_index = 0;
  int     scopes = 0;
  int     cycles = 0;
  logic   active = 1'b0;
  logic   tag = 1'b0;
  scope_t current;
  int     abort_at = -1;
  int     reset_until = -1;
  logic   started = 1'b0;
  int     abort_cycle = -1;
  logic   force_stall = 1'b0;

  // DMA beats
  int     dma_done_cycle = -1;
  int     beats = 0;
  int     last_beat_cycle = -1;

  task automatic finish_scope(int k);
    int want_beats;
    int early;
    int last;
    int low;
    int high;
    want_beats = int'(current.beats);
    if (current.mode == 8'd1) want_beats = 0;
    if (current.mode == 8'd2) want_beats = int'(current.arg);
    if (rsp.status != status_e'(current.status)) begin
      fail($sformatf("scope %0d status %0d, expected %0d", k, rsp.status, current.status));
    end
    if (beats != want_beats) begin
      fail($sformatf("scope %0d wrote %0d beats, expected %0d", k, beats, want_beats));
    end
    for (int b = 0; b < beats && b < want_beats; b++) begin
      if (got[b] != beat_mem[int'(current.first_beat)+b]) begin
        fail($sformatf(
             "scope %0d beat %0d is %h, expected %h",
             k,
             b,
             got[b],
             beat_mem[int'(current.first_beat)+b]
             ));
        break;
      end
    end
    // Sample counts give the drain window, also when an abort cut the drain
    early = (want_beats < int'(current.pre)) ? want_beats : int'(current.pre);
    if (rsp.result[0] != current.result[0] || rsp.result[1] != current.result[1]) begin
      fail($sformatf(
           "scope %0d samples %0d and %0d, expected %0d and %0d",
           k,
           rsp.result[0],
           rsp.result[1],
           current.result[0],
           current.result[1]
           ));
    end
    if (current.mode == 8'd0 &&
        (rsp.result[0] != 32'(8 * early) || rsp.result[1] != 32'(8 * (want_beats - early)))) begin
      fail(
          $sformatf(
          "scope %0d samples %0d and %0d for %0d beats", k, rsp.result[0], rsp.result[1], want_beats
          ));
    end
    if (current.mode != 8'd1 && rsp.result[3] != current.result[3]) begin
      fail($sformatf("scope %0d lane %0d, expected %0d", k, rsp.result[3], current.result[3]));
    end
    if (rsp.result[4] != '0) begin
      fail($sformatf("scope %0d result word 63 is %0d", k, rsp.result[4]));
    end
    last = (current.mode == 8'd2) ? abort_cycle - 3 : last_beat_cycle - 2;
    low  = (current.mode == 8'd1) ? 0 : ignored_upto(current, last - MARGIN);
    high = (current.mode == 8'd1) ? 0 : ignored_upto(current, last + MARGIN);
    if (int'(rsp.result[2]) < low || int'(rsp.result[2]) > high) begin
      fail($sformatf(
           "scope %0d ignored %0d triggers, expected %0d to %0d", k, rsp.result[2], low, high));
    end
    if (dma_done_cycle < 0 || dma_done_cycle >= cycle) begin
      fail($sformatf("scope %0d done early the DMA region was done", k));
    end
    $display("scope %0d: status %0d, %0d beats, %0d + %0d samples, %0d ignored, lane %0d", k,
             rsp.status, beats, rsp.result[0], rsp.result[1], rsp.result[2], rsp.result[3]);
  endtask

  // A scope ended by a reset writes no record, and the beats it wrote are
  // the first ones of the model's region.
  task automatic reset_scope(int k);
    if (beats == 0 || beats >= int'(current.beats)) begin
      fail($sformatf("scope %0d had %0d of %0d beats at the reset", k, beats, current.beats));
    end
    for (int b = 0; b < beats && b < int'(current.beats); b++) begin
      if (got[b] != beat_mem[int'(current.first_beat)+b]) begin
        fail($sformatf(
             "scope %0d beat %0d is %h, expected %h",
             k,
             b,
             got[b],
             beat_mem[int'(current.first_beat)+b]
             ));
        break;
      end
    end
    $display("scope %0d: reset after %0d of %0d beats", k, beats, current.beats);
  endtask

  // -------------------------------------------------------------------------
  // Stimulus and checks, driven in the middle of each cycle
  // -------------------------------------------------------------------------
  always @(negedge clk) begin
    stim_t s;
    desc_t desc;
    if (started) begin
      s                   = stim_t'(stim_mem[cycle]);
      desc                = desc_t'(desc_mem[scope_index]);

      // taps
      sample_valid        = s.adc_valid;
      sample              = s.adc;
      read_gate           = s.gate;
      fe                  = s.fe;
      rblk                = s.rblk;
      align               = s.ablk;
      err                 = s.eblk;
      chk                 = s.cblk;
      timing              = s.timing;
      ctx                 = '0;
      ctx.setup.event_gap = s.event_gap;

      // reset in the drain of a scope, then idle outputs until it ends
      if (cycle == reset_until) begin
        rst_n = 1'b1;
      end
      if (reset_until >= 0 && cycle > reset_until - RESET_CYCLES && cycle <= reset_until) begin
        if (rsp.busy || rsp.done || dma_req.valid || dma_req.open || dma_req.close ||
            dma_req.discard) begin
          fail($sformatf("unit not idle after the reset in cycle %0d", cycle));
        end
      end
      if (active && current.mode == 8'd3 && cycle == int'(current.arg)) begin
        rst_n       = 1'b0;
        reset_until = cycle + RESET_CYCLES;
        reset_scope(scope_index);
        active      = 1'b0;
        force_stall = 1'b0;
        scope_index++;
      end

      // command
      cmd.arm   = 1'b0;
      cmd.abort = 1'b0;
      if (!active && scope_index < scopes) begin
        current = scope_t'(scope_mem[scope_index]);
        if (cycle == int'(current.arm)) begin
          if (rsp.busy) fail($sformatf("scope %0d armed while busy", scope_index));
          tag             = !tag;
          cmd.arm         = 1'b1;
          cmd.tag         = tag;
          cmd.desc        = desc;
          active          = 1'b1;
          abort_at        = (current.mode == 8'd1) ? cycle + int'(current.arg) : -1;
          abort_cycle     = -1;
          force_stall     = 1'b0;
          beats           = 0;
          dma_done_cycle  = -1;
          last_beat_cycle = -1;
        end
      end else if (active) begin
        if (cycle == abort_at) begin
          cmd.abort   = 1'b1;
          abort_cycle = cycle;
        end
      end

      // DMA region and stall
      dma_stall = s.stall || force_stall;
      if (dma_rsp.done) begin
        dma_done_cycle = cycle;
      end
      if (rst_n && dma_req.open) begin
        if (dma_req.offset != desc[4]) fail("region offset");
        if (dma_req.length != desc[5]) fail("region length");
      end

      // result
      if (rsp.done) begin
        if (!active) begin
          fail("done without a scope");
        end else begin
          finish_scope(scope_index);
          active      = 1'b0;
          force_stall = 1'b0;
          scope_index++;
        end
      end else if (active && !cmd.arm && !rsp.busy) begin
        fail($sformatf("scope %0d not busy ahead of its done in cycle %0d", scope_index, cycle));
      end

      cycle++;
      if (cycle >= cycles) begin
        if (scope_index != scopes) begin
          fail($sformatf("only %0d of %0d scopes ended", scope_index, scopes));
        end
        if (dma_violations != 0) begin
          fail($sformatf("%0d DMA protocol violations", dma_violations));
        end
        if (errors == 0) begin
          $display("TEST PASSED");
        end else begin
          $display("TEST FAILED: %0d mismatches", errors);
        end
        $finish;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Accepted beats
  // -------------------------------------------------------------------------
  // A beat is taken at the rising edge that ends its cycle, so cycle is
  // already one ahead here. A mode 2 scope stalls the port after its beat.
  always @(posedge clk) begin
    if (started && dma_write) begin
      if (beats < MAX_BEATS) got[beats] = dma_write_data;
      beats           = beats + 1;
      last_beat_cycle = cycle - 1;
      if (current.mode == 8'd2 && beats == int'(current.arg)) begin
        force_stall = 1'b1;
        abort_at    = cycle - 1 + ABORT_DELAY;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Files and reset
  // -------------------------------------------------------------------------
  initial begin
    rst_n        = 1'b0;
    ctx          = '0;
    sample_valid = 1'b0;
    sample       = '0;
    read_gate    = 1'b0;
    fe           = '0;
    rblk         = '0;
    align        = '0;
    err          = '0;
    chk          = '0;
    timing       = '0;
    cmd          = '0;
    dma_stall    = 1'b0;
    build = tb_unit_pkg::build_folder();
    $readmemh({build, "/meta.hex"}, meta);
    cycles = int'(meta[0]);
    scopes = int'(meta[1]);
    if (int'(meta[4]) != STIM_W) begin
      $display("TEST FAILED: stimulus is %0d bits wide, the bench takes %0d", meta[4], STIM_W);
      $fatal(1, "stimulus width");
    end
    $readmemh({build, "/stim.hex"}, stim_mem, 0, cycles - 1);
    $readmemh({build, "/scopes.hex"}, scope_mem, 0, scopes - 1);
    $readmemh({build, "/desc.hex"}, desc_mem, 0, scopes - 1);
    $readmemh({build, "/beats.hex"}, beat_mem, 0, int'(meta[2]) - 1);
    $readmemh({build, "/events.hex"}, event_mem, 0, int'(meta[3]) - 1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    started = 1'b1;
  end

endmodule
