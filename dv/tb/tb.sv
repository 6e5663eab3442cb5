// ---------------------------------------------------------------------------
// tb.sv  Top-level testbench of wgx_dsa driven by a test script
// ---------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb;

  import wgx_pkg::*;
  import tb_pkg::*;

  localparam real CLOCK_PERIOD_NS = 2.083;
  localparam int SCRIPT_ARGS = 12;
  localparam int POLL_CYCLES = 32;

  // -------------------------------------------------------------------------
  // Clock, reset and cycle count
  // -------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_limit;

  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    cycle          = 0;
    watchdog_limit = 64'd2_000_000;
  end

  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      finish_test();
    end
  end

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  logic                  sample_valid;
  adc_t [     LANES-1:0] sample;
  logic                  read_gate;
  logic                  index;

  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [           1:0] axi_bresp;
  logic                  irq;

  initial begin
    sample_valid = 1'b1;
    sample       = '0;
    read_gate    = 1'b0;
    index        = 1'b0;
  end

  wgx_axil_host host (.clk(clk));

  wgx_dsa dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_read_gate   (read_gate),
      .i_index       (index),
      .i_axil_awvalid(host.awvalid),
      .o_axil_awready(host.awready),
      .i_axil_awaddr (host.awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (host.wvalid),
      .o_axil_wready (host.wready),
      .i_axil_wdata  (host.wdata),
      .i_axil_wstrb  (4'hF),
      .o_axil_bvalid (host.bvalid),
      .i_axil_bready (host.bready),
      .o_axil_bresp  (host.bresp),
      .i_axil_arvalid(host.arvalid),
      .o_axil_arready(host.arready),
      .i_axil_araddr (host.araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (host.rvalid),
      .i_axil_rready (host.rready),
      .o_axil_rdata  (host.rdata),
      .o_axil_rresp  (host.rresp),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .i_axi_bresp   (axi_bresp),
      .o_irq         (irq)
  );

`ifdef VERILATOR
  // A two-state start gives the instance's reset register a random value
  // before the first edge, which would enable the assertions on state that no
  // reset has reached yet. The register is held low until that edge loads it
  // from i_rst_n. Four-state runs start it at X, which disables them anyway.
  initial begin
    force dut.rst_n = 1'b0;
    @(posedge clk);
    #1 release dut.rst_n;
  end
`endif

  tb_axi_mem memory_model (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bresp  (axi_bresp)
  );

  // -------------------------------------------------------------------------
  // Port rules in and out of reset
  // -------------------------------------------------------------------------
  // Ports are judged from the second cycle of reset, as a reset takes effect
  // at the first edge that samples it.
  // A test that sets reset_strict has them judged in every cycle with
  // i_rst_n low, the first included, and the AXI4 valid signals as well.
  logic rst_n_seen;
  bit   reset_strict;
  initial begin
    rst_n_seen   = 1'b1;
    reset_strict = 1'b0;
  end

  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    if (!rst_n && (!rst_n_seen || reset_strict)) begin
      if (host.awready || host.wready || host.arready) fail("AXI4-Lite READY high in reset");
      if (host.bvalid || host.rvalid) fail("AXI4-Lite response valid in reset");
      if (axi_bready) fail("AXI4 BREADY high in reset");
      if (irq) fail("o_irq high in reset");
      if (reset_strict && (axi_awvalid || axi_wvalid)) fail("AXI4 AWVALID or WVALID high in reset");
    end else if (rst_n && rst_n_seen && !axi_bready) begin
      fail("AXI4 BREADY low out of reset");
    end
    if (rst_n_seen && rst_n && $isunknown(
            {host.awready, host.wready, host.arready, host.bvalid,
                                            host.rvalid, axi_awvalid, axi_wvalid, axi_bready,
                                            irq}
        )) begin
      fail("control output unknown out of reset");
    end
  end

  // -------------------------------------------------------------------------
  // ADC and servo playback, one file line per cycle
  // -------------------------------------------------------------------------
  string         build_dir;
  string         test_name;
  int            stim_fd;
  bit            playing;
  longint        play_line;
  logic   [67:0] stim_word;

  initial begin
    playing   = 1'b0;
    play_line = 0;
    stim_fd   = 0;
  end

  always @(posedge clk) begin
    if (playing) begin
      if ($fscanf(stim_fd, "%h\n", stim_word) == 1) begin
        sample_valid <= stim_word[64];
        read_gate    <= stim_word[65];
        index        <= stim_word[66];
        sample       <= stim_word[63:0];
        play_line    <= play_line + 1;
      end else begin
        playing      <= 1'b0;
        sample_valid <= 1'b1;
        read_gate    <= 1'b0;
        index        <= 1'b0;
        sample       <= '0;
        $fclose(stim_fd);
      end
    end
  end

  task automatic start_playback();
    string path = {build_dir, "/stim.hex"};
    stim_fd = $fopen(path, "r");
    if (stim_fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_test();
    end
    play_line = 0;
    playing   = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // AXI4-Lite host
  // -------------------------------------------------------------------------
  longint last_write_cycle;

  // A timed write offers AW, W and BREADY at once.
  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                            output logic [1:0] response, input bit timed = 1'b0);
    host.write(address, data, response, timed);
    last_write_cycle = longint'(host.last_write_cycle);
    if (response == AXI_RESP_OKAY) windows_snoop(address, data);
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    host.read(address, data, response);
  endtask

  task automatic judge_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                             input logic [1:0] response, input logic [1:0] expected);
    if (response !== expected) begin
      fail($sformatf(
           "write %03h = %08h answered %0d, expected %0d", address, data, response, expected));
    end else begin
      pass_check();
    end
  endtask

  task automatic judge_read(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                            input logic [1:0] response, input logic [31:0] expected,
                            input logic [31:0] mask, input logic [1:0] expected_response);
    if (response !== expected_response || (data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "read %03h = %08h resp %0d, expected %08h mask %08h resp %0d",
           address,
           data,
           response,
           expected,
           mask,
           expected_response
           ));
    end else begin
      pass_check();
    end
  endtask

  task automatic host_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                            input logic [1:0] expected);
    logic [1:0] response;
    axil_write(address, data, response);
    judge_write(address, data, response, expected);
  endtask

  task automatic host_read(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] expected,
                           input logic [31:0] mask, input logic [1:0] expected_response);
    logic [31:0] data;
    logic [ 1:0] response;
    axil_read(address, data, response);
    judge_read(address, data, response, expected, mask, expected_response);
  endtask

  task automatic read_counter(input int counter, output logic [CNT_W-1:0] value);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] response;
    axil_read(REG_COUNTER0 + AXIL_ADDR_W'(8 * counter), low, response);
    axil_read(REG_COUNTER0 + AXIL_ADDR_W'(8 * counter + 4), high, response);
    value = {high[15:0], low};
  endtask

  // Live state for the log, no check
  task automatic dump_state();
    logic  [     31:0] value;
    logic  [      1:0] response;
    logic  [CNT_W-1:0] count;
    string             text;
    axil_read(REG_STATUS, value, response);
    text = $sformatf("STATUS %02h", value[7:0]);
    axil_read(REG_QUEUE_STATUS, value, response);
    text = {text, $sformatf(" QUEUE_STATUS %03h", value[9:0])};
    axil_read(REG_RING_WR, value, response);
    text = {text, $sformatf(" RING_WR %0d", value[15:0])};
    axil_read(REG_IRQ_STATUS, value, response);
    text = {text, $sformatf(" IRQ_STATUS %02h", value[7:0])};
    $display("tb: cycle %0d line %0d %s", cycle, play_line, text);
    text = "";
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_counter(i, count);
      text = {text, $sformatf(" %0d", count)};
    end
    $display("tb: counters%s", text);
  endtask

  // -------------------------------------------------------------------------
  // Record ring
  // -------------------------------------------------------------------------
  task automatic wait_ring(input int count, input longint timeout);
    logic   [31:0] value;
    logic   [ 1:0] response;
    longint        give_up = cycle + timeout;
    forever begin
      axil_read(REG_RING_WR, value, response);
      // Records the host has consumed may already be overwritten
      for (int r = ring_read; r < int'(value[15:0]); r++) begin
        for (int beat = 0; beat < RECORD_BEATS; beat++) begin
          if (!mem_acked(record_address(r) + AXI_ADDR_W'(16 * beat))) begin
            fail($sformatf(
                 {
                   "RING_WR read %0d, but record %0d is not in memory with its B ",
                   "response (not yet acknowledged, or its slot rewritten)"
                 },
                 value[15:0],
                 r
                 ));
            break;
          end
        end
      end
      if (int'(value[15:0]) >= count) break;
      if (cycle > give_up) begin
        fail($sformatf("RING_WR reached %0d of %0d within %0d cycles", value[15:0], count, timeout
             ));
        dump_state();
        break;
      end
      repeat (POLL_CYCLES) @(posedge clk);
    end
  endtask

  // -------------------------------------------------------------------------
  // Memory images
  // -------------------------------------------------------------------------
  localparam int MISMATCH_LIMIT = 8;

  string run_dir;

  function automatic bit word_written(logic [AXI_ADDR_W-1:0] address);
    return memory.exists(address[AXI_ADDR_W-1:4]);
  endfunction

  function automatic string word_text(logic [AXI_ADDR_W-1:0] address);
    if (!word_written(address)) return "unwritten";
    return $sformatf("%08h", mem_word(address));
  endfunction

  // Lines of FILE are "VALUE" or "VALUE MASK" (mem), "LOW HIGH" (memrange)
  // or "VALUE" or "VALUE MASK" holding two signed 16-bit samples (memtol),
  // where a half of MASK that is zero leaves its sample unjudged.
  task automatic compare_image(input string kind, input logic [AXI_ADDR_W-1:0] base,
                               input int words, input string file, input int tolerance,
                               input bit quiet, output int differ);
    int                     fd;
    string                  line;
    string                  path = {build_dir, "/", file};
    int                     mismatches = 0;
    int                     fields;
    logic  [          31:0] first;
    logic  [          31:0] second;
    logic  [          31:0] seen;
    logic  [AXI_ADDR_W-1:0] address;
    bit                     bad;
    differ = words;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("%s: cannot open %s", kind, path));
      return;
    end
    for (int w = 0; w < words; w++) begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        fail($sformatf("%s: %s holds %0d words, %0d expected", kind, file, w, words));
        break;
      end
      second = 32'hFFFF_FFFF;
      fields = $sscanf(line, "%h %h", first, second);
      if (fields == 0 || line.len() < 2) begin
        fail($sformatf("%s: %s line %0d unreadable", kind, file, w + 1));
        break;
      end
      address = base + AXI_ADDR_W'(4 * w);
      seen    = mem_word(address);
      bad     = !word_written(address);
      case (kind)
        "memrange": bad = bad || $signed(seen) < $signed(first) || $signed(seen) > $signed(second);
        "memtol": begin
          for (int half = 0; half < 2; half++) begin
            int expected_sample = int'($signed(first[16*half+:16]));
            int seen_sample = int'($signed(seen[16*half+:16]));
            if (second[16*half+:16] != 0 && (seen_sample > expected_sample + tolerance ||
                                             seen_sample < expected_sample - tolerance)) begin
              bad = 1'b1;
            end
          end
        end
        default: bad = (bad && second != 0) || ((seen & second) !== (first & second));
      endcase
      if (bad) begin
        mismatches++;
        if (!quiet && mismatches <= MISMATCH_LIMIT) begin
          if (kind == "memrange") begin
            fail($sformatf(
                 "%s: %010h (word %0d of %s) is %s, expected %08h to %08h",
                 kind,
                 address,
                 w,
                 file,
                 word_text(
                     address
                 ),
                 first,
                 second
                 ));
          end else begin
            fail($sformatf(
                 "%s: %010h (word %0d of %s) is %s, expected %08h mask %08h",
                 kind,
                 address,
                 w,
                 file,
                 word_text(
                     address
                 ),
                 first,
                 second
                 ));
          end
        end
      end
    end
    $fclose(fd);
    differ = mismatches;
    if (quiet) return;
    if (mismatches > MISMATCH_LIMIT) begin
      fail($sformatf("%s: %0d of %0d words of %s differ", kind, mismatches, words, file));
    end
    if (mismatches == 0) pass_check();
    $display("tb: %s %010h %0d words against %s, %0d differ", kind, base, words, file, mismatches);
  endtask

  // FILE may list alternatives separated by commas. The memory must match
  // one of them whole, and the closest one is reported when none does.
  task automatic compare_choice(input string kind, input logic [AXI_ADDR_W-1:0] base,
                                input int words, input string files, input int tolerance);
    string choices[$];
    string text = "";
    int    best = -1;
    int    best_differ = 0;
    int    differ;
    for (int i = 0; i < files.len(); i++) begin
      if (files[i] == ",") begin
        choices.push_back(text);
        text = "";
      end else begin
        text = {text, files.substr(i, i)};
      end
    end
    choices.push_back(text);
    if (choices.size() == 1) begin
      compare_image(kind, base, words, files, tolerance, 1'b0, differ);
      return;
    end
    foreach (choices[c]) begin
      compare_image(kind, base, words, choices[c], tolerance, 1'b1, differ);
      $display("tb: %s %010h %0d words against %s, %0d differ", kind, base, words, choices[c],
               differ);
      if (best < 0 || differ < best_differ) begin
        best = c;
        best_differ = differ;
      end
    end
    if (best_differ == 0) begin
      pass_check();
    end else begin
      compare_image(kind, base, words, choices[best], tolerance, 1'b0, differ);
    end
  endtask

  // FILE holds a longer run of expected words. The memory must equal the
  // part of it that starts at probe cycle s (word 4s), for s from LOW to HIGH.
  task automatic slide_image(input logic [AXI_ADDR_W-1:0] base, input int words, input string file,
                             input int low, input int high);
    int           fd;
    string        line;
    string        path = {build_dir, "/", file};
    logic  [31:0] expected                      [$];
    logic  [31:0] value;
    int           found = -1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("memslide: cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0 || line.len() < 2) break;
      void'($sscanf(line, "%h", value));
      expected.push_back(value);
    end
    $fclose(fd);
    for (int shift = 0; 4 * shift + words <= expected.size(); shift++) begin
      bit same = 1'b1;
      for (int w = 0; w < words && same; w++) begin
        logic [AXI_ADDR_W-1:0] address = base + AXI_ADDR_W'(4 * w);
        same = word_written(address) && mem_word(address) == expected[4*shift+w];
      end
      if (same) begin
        found = shift;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("memslide: %010h %0d words match %s at no cycle", base, words, file));
    end else if (found < low || found > high) begin
      fail($sformatf(
           "memslide: %010h %0d words match %s at cycle %0d, expected %0d to %0d",
           base,
           words,
           file,
           found,
           low,
           high
           ));
    end else begin
      pass_check();
    end
    $display("tb: memslide %010h %0d words against %s: cycle %0d, expected %0d to %0d", base,
             words, file, found, low, high);
  endtask

  // Unwritten words are dumped as xxxxxxxx.
  task automatic dump_image(input logic [AXI_ADDR_W-1:0] base, input int words, input string file);
    int    fd;
    string path = {run_dir, "/", file};
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("dump: cannot write %s", path));
      return;
    end
    for (int w = 0; w < words; w++) begin
      logic [AXI_ADDR_W-1:0] address = base + AXI_ADDR_W'(4 * w);
      if (word_written(address)) $fdisplay(fd, "%08h", mem_word(address));
      else $fdisplay(fd, "xxxxxxxx");
    end
    $fclose(fd);
    pass_check();
    $display("tb: dump %010h %0d words into %s", base, words, path);
  endtask

  // Beat granularity, as every beat is written whole
  task automatic check_nowrite(input logic [AXI_ADDR_W-1:0] base, input longint bytes);
    int written = 0;
    logic [AXI_ADDR_W-1:0] first_written = '0;
    for (
        logic [AXI_ADDR_W-1:0] a = {base[AXI_ADDR_W-1:4], 4'h0};
        a < base + AXI_ADDR_W'(bytes);
        a += 16
    ) begin
      if (word_written(a)) begin
        if (written == 0) first_written = a;
        written++;
      end
    end
    if (written != 0) begin
      fail($sformatf(
           "nowrite: %0d beats written in %010h + %0h, the first at %010h",
           written,
           base,
           bytes,
           first_written
           ));
    end else begin
      pass_check();
    end
  endtask

  task automatic forget_range(input logic [AXI_ADDR_W-1:0] base, input longint bytes);
    for (
        logic [AXI_ADDR_W-1:0] a = {base[AXI_ADDR_W-1:4], 4'h0};
        a < base + AXI_ADDR_W'(bytes);
        a += 16
    ) begin
      if (memory.exists(a[AXI_ADDR_W-1:4])) begin
        memory.delete(a[AXI_ADDR_W-1:4]);
        beat_acked.delete(a[AXI_ADDR_W-1:4]);
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Host steps placed on exact cycles
  // -------------------------------------------------------------------------
  // Ready and valid are sampled in the active region of an edge, where they
  // still hold their values of the cycle that edge closes.
  longint timed_write_cycle;
  initial timed_write_cycle = -1;

  // AW, W and BREADY offered for the next edge only
  task automatic write_now(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                           input logic [1:0] expected);
    bit         taken;
    logic [1:0] response;
    host.write_offer(address, data, taken);
    if (!taken) begin
      fail($sformatf("write %03h offered for cycle %0d only was not taken", address, cycle));
      return;
    end
    host.finish_write(response);
    judge_write(address, data, response, expected);
  endtask

  // AR and RREADY offered for the next edge only
  task automatic read_now(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] expected,
                          input logic [31:0] mask, input logic [1:0] expected_response);
    bit taken;
    host.araddr  <= address;
    host.arvalid <= 1'b1;
    host.rready  <= 1'b1;
    @(posedge clk);
    taken = host.arready;
    host.arvalid <= 1'b0;
    if (!taken) begin
      host.rready <= 1'b0;
      fail($sformatf("read %03h offered for cycle %0d only was not taken", address, cycle));
      return;
    end
    do @(posedge clk); while (!host.rvalid);
    host.rready <= 1'b0;
    judge_read(address, host.rdata, host.rresp, expected, mask, expected_response);
  endtask

  // AW, W and BREADY at once. The gap to the previous timed write is
  // logged, and a write accepted before cycle w + 2 of that one fails.
  task automatic write_timed(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                             input logic [1:0] expected);
    logic [1:0] response;
    longint     previous = timed_write_cycle;
    axil_write(address, data, response, 1'b1);
    timed_write_cycle = longint'(host.last_write_cycle);
    $display("tb: timed write %03h at cycle %0d, w + %0d of the previous", address,
             timed_write_cycle, timed_write_cycle - previous);
    if (previous >= 0 && timed_write_cycle - previous < 2) begin
      fail($sformatf("write %03h accepted in cycle w + %0d of the previous write", address,
                     timed_write_cycle - previous));
    end else begin
      judge_write(address, data, response, expected);
    end
  endtask

  // A timed write, and a read whose AR is offered for cycle w + offset of
  // that write (with AW and W for offset 0). The read must return the value
  // before the write if its AR handshake lands in cycle w + 1 or earlier.
  task automatic write_then_read(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                                 input logic [1:0] expected, input logic [AXIL_ADDR_W-1:0] read_address,
                                 input int offset, input logic [31:0] value_before,
                                 input logic [31:0] value_after, input logic [31:0] mask,
                                 input logic [1:0] expected_read);
    bit          address_done = 1'b0;
    bit          data_done = 1'b0;
    bit          read_sent = 1'b0;
    bit          write_answered = 1'b0;
    bit          read_answered = 1'b0;
    longint      write_cycle = -1;
    longint      read_cycle = -1;
    longint      distance;
    logic [ 1:0] response;
    logic [ 1:0] read_response;
    logic [31:0] read_data;
    logic [31:0] want;
    host.awaddr  <= address;
    host.wdata   <= data;
    host.awvalid <= 1'b1;
    host.wvalid  <= 1'b1;
    host.bready  <= 1'b1;
    host.araddr  <= read_address;
    host.rready  <= 1'b1;
    if (offset <= 0) begin
      host.arvalid <= 1'b1;
      read_sent = 1'b1;
    end
    while (!(write_answered && read_answered)) begin
      @(posedge clk);
      if (host.bvalid && host.bready && write_cycle >= 0) begin
        write_answered = 1'b1;
        response = host.bresp;
        host.bready <= 1'b0;
      end
      if (host.rvalid && host.rready && read_cycle >= 0) begin
        read_answered = 1'b1;
        read_response = host.rresp;
        read_data = host.rdata;
        host.rready <= 1'b0;
      end
      host.take_address_data(address_done, data_done);
      if (host.arvalid && host.arready) begin
        read_cycle = cycle;
        host.arvalid <= 1'b0;
      end
      if (address_done && data_done && write_cycle < 0) write_cycle = cycle;
      if (write_cycle >= 0 && !read_sent && cycle + 1 >= write_cycle + offset) begin
        host.arvalid <= 1'b1;
        read_sent = 1'b1;
      end
    end
    host.last_write_cycle = longint'(write_cycle);
    timed_write_cycle = write_cycle;
    distance = read_cycle - write_cycle;
    want = (distance <= 1) ? value_before : value_after;
    $display("tb: write %03h in cycle w, read %03h with its AR in cycle w + %0d (%0d asked)",
             address, read_address, distance, offset);
    if (response !== expected) begin
      fail($sformatf(
           "write %03h = %08h answered %0d, expected %0d", address, data, response, expected));
    end else if (read_response !== expected_read || (read_data & mask) !== (want & mask)) begin
      fail($sformatf(
           "read %03h with AR in cycle w + %0d = %08h resp %0d, expected %08h mask %08h resp %0d",
           read_address,
           distance,
           read_data,
           read_response,
           want,
           mask,
           expected_read
           ));
    end else begin
      pass_check();
    end
  endtask

  // AW and W offered until taken, BREADY left low so the response stays
  // unanswered; the step ends at the handshake edge.
  task automatic write_hold(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    host.awaddr  <= address;
    host.wdata   <= data;
    host.awvalid <= 1'b1;
    host.wvalid  <= 1'b1;
    host.bready  <= 1'b0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      host.take_address_data(address_done, data_done);
    end
    $display("tb: write %03h accepted in cycle %0d, response left unanswered", address, cycle);
    pass_check();
  endtask

  task automatic read_hold(input logic [AXIL_ADDR_W-1:0] address);
    host.araddr  <= address;
    host.arvalid <= 1'b1;
    host.rready  <= 1'b0;
    do @(posedge clk); while (!host.arready);
    host.arvalid <= 1'b0;
    $display("tb: read %03h accepted in cycle %0d, response left unanswered", address, cycle);
    pass_check();
  endtask

  // No AXI4-Lite response presented for the given cycles
  task automatic check_quiet(input int cycles);
    bit seen = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (host.bvalid || host.rvalid) seen = 1'b1;
    end
    if (seen) fail($sformatf("AXI4-Lite response presented within %0d cycles", cycles));
    else pass_check();
  endtask

  // A timed write offered for cycle w = w' + gap only, w' being the cycle of
  // the previous timed write, and a read offered for cycle w + offset only.
  // Their outcome is left to the check after the run, so the gap, the write
  // response and the read go to a line of the run folder's FILE.
  task automatic write_read_at(input int gap, input logic [AXIL_ADDR_W-1:0] address,
                               input logic [31:0] data, input logic [AXIL_ADDR_W-1:0] read_address,
                               input int offset, input string file);
    longint      target = timed_write_cycle + gap;
    longint      read_target = target + offset;
    longint      give_up;
    longint      now;
    bit          write_answered = 1'b0;
    bit          read_answered = 1'b0;
    logic [ 1:0] response;
    logic [ 1:0] read_response;
    logic [31:0] read_data;
    int          fd;
    if (timed_write_cycle < 0 || offset < 0 || longint'(host.cycle) + 1 > target) begin
      fail($sformatf("write %03h cannot be offered for cycle w' + %0d", address, gap));
      return;
    end
    while (longint'(host.cycle) + 1 < target) @(posedge clk);
    give_up      = target + 1000;
    host.awaddr  <= address;
    host.wdata   <= data;
    host.awvalid <= 1'b1;
    host.wvalid  <= 1'b1;
    host.bready  <= 1'b1;
    host.araddr  <= read_address;
    host.rready  <= 1'b1;
    if (offset == 0) host.arvalid <= 1'b1;
    while (!(write_answered && read_answered)) begin
      @(posedge clk);
      now = longint'(host.cycle);

      // Handshakes of this edge
      if (now == target) begin
        if (!(host.awready && host.wready)) begin
          fail($sformatf("write %03h offered for cycle %0d only was not taken", address, now));
          host.idle();
          return;
        end
        host.awvalid <= 1'b0;
        host.wvalid  <= 1'b0;
      end
      if (now == read_target) begin
        if (!host.arready) begin
          fail($sformatf("read %03h offered for cycle %0d only was not taken", read_address, now));
          host.idle();
          return;
        end
        host.arvalid <= 1'b0;
      end
      if (now > target && host.bvalid && host.bready) begin
        write_answered = 1'b1;
        response       = host.bresp;
        host.bready <= 1'b0;
      end
      if (now > read_target && host.rvalid && host.rready) begin
        read_answered = 1'b1;
        read_response = host.rresp;
        read_data     = host.rdata;
        host.rready <= 1'b0;
      end

      // Offers for the next edge
      if (offset > 0 && now + 1 == read_target) host.arvalid <= 1'b1;
      if (now > give_up) begin
        fail($sformatf("write %03h or read %03h unanswered", address, read_address));
        host.idle();
        return;
      end
    end
    host.last_write_cycle = longint'(target);
    last_write_cycle      = target;
    timed_write_cycle     = target;
    if (response == AXI_RESP_OKAY) windows_snoop(address, data);
    fd = $fopen({run_dir, "/", file}, "a");
    if (fd == 0) begin
      fail($sformatf("cannot write %s/%s", run_dir, file));
      return;
    end
    $fdisplay(fd, "%0d %0d %0d %08h %0d", gap, target, response, read_data, read_response);
    $fclose(fd);
    $display("tb: write %03h at cycle %0d (w' + %0d) answered %0d, read %03h at w + %0d = %08h",
             address, target, gap, response, read_address, offset, read_data);
    pass_check();
  endtask

  // -------------------------------------------------------------------------
  // AXI4 handshake log
  // -------------------------------------------------------------------------
  // B responses carry no address. They come in AW order, as the port uses
  // one ID, so the check pairs them with the AW lines in order.
  int bus_log_fd;
  initial bus_log_fd = 0;

  always @(posedge clk) begin
    if (bus_log_fd != 0 && rst_n) begin
      if (axi_awvalid && axi_awready) begin
        $fdisplay(bus_log_fd, "aw %0d %0d %010h %0d", cycle, play_line, axi_awaddr,
                  int'(axi_awlen) + 1);
      end
      if (axi_bvalid && axi_bready) $fdisplay(bus_log_fd, "b %0d %0d", cycle, play_line);
    end
  end

  task automatic bus_log_open(input string file);
    if (bus_log_fd != 0) $fclose(bus_log_fd);
    bus_log_fd = $fopen({run_dir, "/", file}, "a");
    if (bus_log_fd == 0) fail($sformatf("cannot write %s/%s", run_dir, file));
  endtask

  task automatic bus_log_close();
    if (bus_log_fd != 0) $fclose(bus_log_fd);
    bus_log_fd = 0;
  endtask

  // -------------------------------------------------------------------------
  // Script
  // -------------------------------------------------------------------------
  logic [63:0] arg[SCRIPT_ARGS];

  // ADDR N FILE [TOL]
  function automatic int parse_file(string line, output logic [AXI_ADDR_W-1:0] address,
                                    output int words, output string file, output int tolerance);
    string        command;
    logic  [63:0] first;
    logic  [63:0] second;
    logic  [63:0] third;
    int           fields;
    // The count $sscanf returns past the last field differs between
    // simulators, so the fields are judged by what they hold.
    first     = '0;
    second    = '0;
    third     = '0;
    file      = "";
    fields    = $sscanf(line, "%s %h %h %s %h", command, first, second, file, third);
    address   = AXI_ADDR_W'(first);
    words     = int'(second);
    tolerance = int'(third);
    return (fields != 0 && file.len() > 0) ? 4 : 0;
  endfunction

  function automatic int parse(string line, output string command);
    return $sscanf(
        line,
        "%s %h %h %h %h %h %h %h %h %h %h %h %h",
        command,
        arg[0],
        arg[1],
        arg[2],
        arg[3],
        arg[4],
        arg[5],
        arg[6],
        arg[7],
        arg[8],
        arg[9],
        arg[10],
        arg[11]
    );
  endfunction

  task automatic finish_test();
    bus_log_close();
    $display("tb: %0d checks, %0d errors, %0d cycles, %0d bursts, %0d beats", checks, errors,
             cycle, memory_model.bursts_seen, memory_model.beats_seen);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s", test_name);
`ifdef TB_COVERAGE
      // Coverage is written at $finish only, so it is written here before $fatal.
      $c("Verilated::threadContextp()->coveragep()->write();");
`endif
      $fatal(1, "test failed");
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    windows_reset();
  endtask

  task automatic check_counter(input int record, input int counter, input logic [CNT_W-1:0] low,
                               input logic [CNT_W-1:0] high);
    logic [CNT_W-1:0] value = record_counter(record, counter);
    if (value < low || value > high) begin
      if (low == high) begin
        fail($sformatf("record %0d counter %0d = %0d, expected %0d", record, counter, value, low));
      end else begin
        fail($sformatf(
             "record %0d counter %0d = %0d, expected %0d to %0d", record, counter, value, low, high
             ));
      end
    end else begin
      pass_check();
    end
  endtask

  task automatic check_snr(input int record, input longint model_millidb,
                           input longint tolerance_millidb);
    real energy = real'(record_counter(record, CNT_ENERGY));
    real mse = real'(record_counter(record, CNT_MSE));
    real measured;
    if (energy <= 0.0 || mse <= 0.0) begin
      fail($sformatf("record %0d has ENERGY %0.0f and MSE %0.0f", record, energy, mse));
      return;
    end
    measured = 10.0 * $log10(energy / mse);
    $display("tb: record %0d SNR %0.3f dB, model %0.3f dB", record, measured,
             real'(model_millidb) / 1000.0);
    if (measured * 1000.0 > real'(model_millidb + tolerance_millidb) ||
        measured * 1000.0 < real'(model_millidb - tolerance_millidb)) begin
      fail(
          $sformatf(
          "record %0d SNR %0.3f dB, model %0.3f dB", record, measured, real'(model_millidb) / 1000.0
          ));
    end else begin
      pass_check();
    end
  endtask

  task automatic check_ber(input int record, input longint model_errors, input longint percent);
    longint errors_seen = longint'(record_counter(record, CNT_ERRORS));
    longint checked = longint'(record_counter(record, CNT_CHECKED));
    $display("tb: record %0d BER %0d / %0d, model %0d errors, limit %0d%%", record, errors_seen,
             checked, model_errors, percent);
    if (errors_seen * 100 > model_errors * percent) begin
      fail($sformatf(
           "record %0d has %0d errors, model %0d, limit %0d%%",
           record,
           errors_seen,
           model_errors,
           percent
           ));
    end else begin
      pass_check();
    end
  endtask

  // Setup write presented so that it meets the edge at which play line
  // arg[0] is first seen; it is refused up to and including that edge.
  task automatic write_at_line(input longint line, input logic [AXIL_ADDR_W-1:0] address,
                               input logic [31:0] data);
    logic   [1:0] response;
    longint       seen_at;
    while (play_line < line) @(posedge clk);
    seen_at = cycle + 1;
    axil_write(address, data, response, 1'b1);
    if ((last_write_cycle <= seen_at) != (response == AXI_RESP_SLVERR)) begin
      fail($sformatf(
           "setup write at cycle %0d answered %0d, gate rise seen at %0d",
           last_write_cycle,
           response,
           seen_at
           ));
    end else begin
      pass_check();
    end
    $display("tb: setup write %0d cycles after the gate rise, response %0d",
             last_write_cycle - seen_at, response);
  endtask

  task automatic run_script(string path);
    int    fd;
    string line;
    string command;
    int    line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      command = "";
      void'(parse(line, command));
      if (command.len() == 0 || command[0] == "#") continue;
      case (command)
        "timeout": watchdog_limit = longint'(arg[0]);
        "reset": apply_reset(int'(arg[0]));
        "wr": host_write(AXIL_ADDR_W'(arg[0]), arg[1][31:0], arg[2][1:0]);
        "rd": host_read(AXIL_ADDR_W'(arg[0]), arg[1][31:0], arg[2][31:0], arg[3][1:0]);
        "push": begin
          for (int w = 0; w < DESC_WORDS - 1; w++) begin
            host_write(REG_QUEUE_WORD0 + AXIL_ADDR_W'(4 * w), arg[w][31:0], AXI_RESP_OKAY);
          end
          host_write(REG_QUEUE_WORD7, arg[7][31:0], arg[8][1:0]);
        end
        "livecnt": begin
          logic [CNT_W-1:0] value;
          read_counter(int'(arg[1]), value);
          if (value !== record_counter(int'(arg[0]), int'(arg[1]))) begin
            fail($sformatf(
                 "live counter %0d = %0d, record %0d holds %0d",
                 arg[1],
                 value,
                 arg[0],
                 record_counter(
                     int'(arg[0]), int'(arg[1])
                 )
                 ));
          end else begin
            pass_check();
          end
        end
        "live": begin
          logic [CNT_W-1:0] value;
          read_counter(int'(arg[0]), value);
          $display("tb: line %0d counter %0d = %0d", play_line, arg[0], value);
        end
        "rdcnt": begin
          logic [CNT_W-1:0] value;
          read_counter(int'(arg[0]), value);
          if (value !== arg[1][CNT_W-1:0]) begin
            fail($sformatf("live counter %0d = %0d, expected %0d", arg[0], value, arg[1]));
          end else begin
            pass_check();
          end
        end
        "play": start_playback();
        "wait_line": while (play_line < longint'(arg[0])) @(posedge clk);
        "wait_play": while (playing) @(posedge clk);
        "idle": repeat (int'(arg[0])) @(posedge clk);
        "ring": wait_ring(int'(arg[0]), longint'(arg[1]));
        "rec": begin
          logic [31:0] value = record_word(int'(arg[0]), int'(arg[1]));
          if ((value & arg[3][31:0]) !== (arg[2][31:0] & arg[3][31:0])) begin
            fail($sformatf(
                 "record %0d word %0d = %08h, expected %08h mask %08h",
                 arg[0],
                 arg[1],
                 value,
                 arg[2][31:0],
                 arg[3][31:0]
                 ));
          end else begin
            pass_check();
          end
        end
        "recrange": begin
          logic [31:0] value = record_word(int'(arg[0]), int'(arg[1]));
          if ($signed(value) < $signed(arg[2][31:0]) || $signed(value) > $signed(arg[3][31:0])) begin
            fail($sformatf(
                 "record %0d word %0d = %0d, expected %0d to %0d",
                 arg[0],
                 arg[1],
                 value,
                 arg[2][31:0],
                 arg[3][31:0]
                 ));
          end else begin
            pass_check();
          end
        end
        "cnt": check_counter(int'(arg[0]), int'(arg[1]), arg[2][CNT_W-1:0], arg[2][CNT_W-1:0]);
        "cnteq": begin
          logic [CNT_W-1:0] other = record_counter(int'(arg[0]), int'(arg[2]));
          check_counter(int'(arg[0]), int'(arg[1]), other, other);
        end
        "cntrange": check_counter(int'(arg[0]), int'(arg[1]), arg[2][CNT_W-1:0], arg[3][CNT_W-1:0]);
        "snr": check_snr(int'(arg[0]), longint'(arg[1]), longint'(arg[2]));
        "ber": check_ber(int'(arg[0]), longint'(arg[1]), longint'(arg[2]));
        "axi_ready": memory_model.ready_percent = int'(arg[0]);
        "axi_error": memory_model.inject_error(int'(arg[0]));
        "irq": begin
          if (irq !== arg[0][0]) fail($sformatf("o_irq %0b, expected %0b", irq, arg[0][0]));
          else pass_check();
        end
        "wr_line": write_at_line(longint'(arg[0]), AXIL_ADDR_W'(arg[1]), arg[2][31:0]);
        "wr_now": write_now(AXIL_ADDR_W'(arg[0]), arg[1][31:0], arg[2][1:0]);
        "rd_now": read_now(AXIL_ADDR_W'(arg[0]), arg[1][31:0], arg[2][31:0], arg[3][1:0]);
        "wr_timed": write_timed(AXIL_ADDR_W'(arg[0]), arg[1][31:0], arg[2][1:0]);
        "wr_rd":
        write_then_read(AXIL_ADDR_W'(arg[0]), arg[1][31:0], arg[2][1:0], AXIL_ADDR_W'(arg[3]),
                        int'(arg[4]), arg[5][31:0], arg[6][31:0], arg[7][31:0], arg[8][1:0]);
        "wr_hold": write_hold(AXIL_ADDR_W'(arg[0]), arg[1][31:0]);
        "rd_hold": read_hold(AXIL_ADDR_W'(arg[0]));
        "quiet": check_quiet(int'(arg[0]));
        "wr_rd_at": begin
          string        command_text;
          string        file = "";
          logic  [63:0] fields[5];
          foreach (fields[i]) fields[i] = '0;
          void'($sscanf(line, "%s %h %h %h %h %h %s", command_text, fields[0], fields[1], fields[2],
                        fields[3], fields[4], file));
          if (file.len() == 0) begin
            fail($sformatf("%s line %0d: wr_rd_at needs GAP A D RA K FILE", path, line_number));
          end else begin
            write_read_at(int'(fields[0]), AXIL_ADDR_W'(fields[1]), fields[2][31:0],
                          AXIL_ADDR_W'(fields[3]), int'(fields[4]), file);
          end
        end
        "bus_log": begin
          string command_text;
          string file = "";
          void'($sscanf(line, "%s %s", command_text, file));
          if (file.len() == 0) fail($sformatf("%s line %0d: bus_log needs FILE", path, line_number));
          else bus_log_open(file);
        end
        "bus_log_stop": bus_log_close();
        "axi_b_delay": memory_model.b_delay_max = int'(arg[0]);
        "strict_reset": reset_strict = arg[0][0];
        "print": $display("tb: %s", line.substr(6, line.len() - 2));
        "dump": begin
          logic  [AXI_ADDR_W-1:0] address;
          int                     words;
          string                  file;
          int                     tolerance;
          if (parse_file(line, address, words, file, tolerance) >= 4) begin
            dump_image(address, words, file);
          end else begin
            dump_state();
          end
        end
        "mem", "memrange", "memtol": begin
          logic  [AXI_ADDR_W-1:0] address;
          int                     words;
          string                  file;
          int                     tolerance;
          if (parse_file(line, address, words, file, tolerance) < 4) begin
            fail($sformatf("%s line %0d: %s needs ADDR N FILE", path, line_number, command));
          end else begin
            compare_choice(command, address, words, file, tolerance);
          end
        end
        "memslide": begin
          string        command_text;
          string        file = "";
          logic  [63:0] address = '0;
          logic  [63:0] words = '0;
          int           low = 0;
          int           high = 0;
          void'($sscanf(line, "%s %h %h %s %h %h", command_text, address, words, file, low, high));
          if (file.len() == 0) begin
            fail($sformatf("%s line %0d: memslide needs ADDR N FILE LOW HIGH", path, line_number));
          end else begin
            slide_image(AXI_ADDR_W'(address), int'(words), file, low, high);
          end
        end
        "nowrite": check_nowrite(AXI_ADDR_W'(arg[0]), longint'(arg[1]));
        "forget": forget_range(AXI_ADDR_W'(arg[0]), longint'(arg[1]));
        "show":
        $display(
            "tb: record %0d counter %0d = %0d, model %0d",
            arg[0],
            arg[1],
            record_counter(
                int'(arg[0]), int'(arg[1])
            ),
            arg[2]
        );
        "end": break;
        default: fail($sformatf("%s line %0d: unknown command %s", path, line_number, command));
      endcase
    end
    $fclose(fd);
  endtask

  // -------------------------------------------------------------------------
  // Main
  // -------------------------------------------------------------------------
  initial begin
    last_write_cycle = 0;
    windows_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    if (!$value$plusargs("run=%s", run_dir)) run_dir = ".";
    $display("tb: test %s, files in %s", test_name, build_dir);
    repeat (4) @(posedge clk);
    apply_reset(8);
    run_script({build_dir, "/script.txt"});
    finish_test();
  end

endmodule
