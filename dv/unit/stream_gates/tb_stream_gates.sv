// ---------------------------------------------------------------------------
// tb_stream_gates.sv  Stream engine against the model, memory and records
// ---------------------------------------------------------------------------

module tb;

  import wgx_pkg::*;
  import tb_unit_pkg::*;

  localparam int MAX_CYCLES = 262144;
  localparam int MAX_CMDS = 64;
  localparam int MAX_BEATS = 131072;
  localparam int REC_W = 8 + 48 + 32 + 32 + 32 + 4;
  localparam int CMD_W = 4 * 32 + 4 + 4 + 8;
  localparam logic [AXI_DATA_W-1:0] SENTINEL = ~128'h5A5A;

  logic                         clk;
  logic                         rst_n;
  gate_ctx_t                    ctx;
  cblk_t                        chk;
  eng_cmd_t                     cmd;
  eng_rsp_t                     rsp;
  dma_req_t                     dma_req;
  dma_rsp_t                     dma_rsp;
  dma_window_t                  window;
  logic                         stall;
  logic                         inject;
  logic        [           7:0] done_delay;
  logic                         write;
  logic        [          31:0] write_beat;
  logic        [AXI_DATA_W-1:0] write_data;
  int                           violations;

  logic        [          39:0] stim                        [MAX_CYCLES];
  logic        [     CMD_W-1:0] cmds                        [  MAX_CMDS];
  logic        [     REC_W-1:0] records                     [  MAX_CMDS];
  logic        [AXI_DATA_W-1:0] image                       [ MAX_BEATS];
  logic        [AXI_DATA_W-1:0] mem                         [ MAX_BEATS];
  logic        [          31:0] meta                        [         4];

  int                           records_seen = 0;
  int                           armed_cycle = -1;
  string                        build;

  // -------------------------------------------------------------------------
  // Clock and watchdog
  // -------------------------------------------------------------------------
  tb_unit_clock u_clock (.clk(clk));

  // -------------------------------------------------------------------------
  // Design and DMA model
  // -------------------------------------------------------------------------
  wgx_stream u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_ctx    (ctx),
      .i_chk    (chk),
      .i_cmd    (cmd),
      .i_window (window),
      .o_rsp    (rsp),
      .o_dma_req(dma_req),
      .i_dma_rsp(dma_rsp)
  );

  tb_dma_stub u_dma (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (dma_req),
      .o_rsp        (dma_rsp),
      .i_window_size(window.size),
      .i_stall      (stall),
      .i_error      (inject),
      .i_done_delay (done_delay),
      .o_write      (write),
      .o_write_beat (write_beat),
      .o_write_data (write_data),
      .o_violations (violations)
  );

  // -------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------
  // Memory
  always @(posedge clk) begin
    if (write) begin
      if (write_beat >= MAX_BEATS) begin
        fail($sformatf("beat written outside the window at %0d", write_beat));
      end else begin
        mem[write_beat] <= write_data;
      end
    end
  end

  // Busy from the cycle after arm, and arm only while idle
  logic arm_d;

  always @(posedge clk) begin
    arm_d <= rst_n && cmd.arm;
    if (arm_d && !rsp.busy) begin
      fail("busy low in the cycle after arm");
    end
    if (rst_n && cmd.arm && rsp.busy && !rsp.done) begin
      fail("command armed while the engine is busy");
    end
  end

  // Records
  always @(posedge clk) begin
    if (rst_n && rsp.done) begin
      logic [REC_W-1:0] r;
      if (records_seen >= int'(meta[2])) begin
        fail("more records than expected");
      end else begin
        r = records[records_seen];
        if (rsp.status != status_e'(r[REC_W-1-:8])) begin
          fail($sformatf(
               "record %0d status %0d, expected %0d", records_seen, rsp.status, r[REC_W-1-:8]));
        end
        if ({rsp.result[1][15:0], rsp.result[0]} != r[REC_W-9-:48]) begin
          fail($sformatf(
               "record %0d bits %0d, expected %0d",
               records_seen,
               {
                 rsp.result[1][15:0], rsp.result[0]
               },
               r[REC_W-9-:48]
               ));
        end
        if (rsp.result[1][31:16] != '0 || rsp.result[4] != '0) begin
          fail($sformatf("record %0d unused result bits set", records_seen));
        end
        if (rsp.result[2] != r[REC_W-57-:32]) begin
          fail($sformatf(
               "record %0d gates %0d, expected %0d", records_seen, rsp.result[2], r[REC_W-57-:32]));
        end
        if (rsp.result[3] != r[REC_W-89-:32]) begin
          fail($sformatf(
               "record %0d beats %0d, expected %0d", records_seen, rsp.result[3], r[REC_W-89-:32]));
        end
        if (dma_rsp.bytes != r[REC_W-121-:32]) begin
          fail($sformatf(
               "record %0d bytes %0d, expected %0d", records_seen, dma_rsp.bytes, r[REC_W-121-:32]
               ));
        end
        if (rsp.flags[1] != r[0]) begin
          fail($sformatf("record %0d bus error flag %0d", records_seen, rsp.flags[1]));
        end
        if (!rsp.busy) begin
          fail("busy low in the done cycle");
        end
      end
      records_seen <= records_seen + 1;
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  initial begin
    logic [CMD_W-1:0] c;
    rst_n  = 1'b0;
    ctx    = '0;
    chk    = '0;
    cmd    = '0;
    stall  = 1'b0;
    inject = 1'b0;
    done_delay = 8'd1;
    window = '0;
    build = build_folder();
    $readmemh({build, "/meta.hex"}, meta);
    $readmemh({build, "/stim.hex"}, stim, 0, meta[0] - 1);
    $readmemh({build, "/cmds.hex"}, cmds, 0, meta[1] - 1);
    $readmemh({build, "/records.hex"}, records, 0, meta[2] - 1);
    $readmemh({build, "/image.hex"}, image, 0, meta[3] / 16 - 1);
    for (int a = 0; a < MAX_BEATS; a++) begin
      mem[a] = SENTINEL;
    end
    window.size    = meta[3];
    watchdog_limit = int'(meta[0]) + 1000;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int t = 0; t < int'(meta[0]); t++) begin
      @(posedge clk);
      rst_n                      <= !stim[t][29];
      chk                        <= '0;
      chk.hdr.valid              <= stim[t][20];
      chk.hdr.first              <= stim[t][21];
      chk.hdr.last               <= stim[t][22];
      chk.hdr.tag                <= stim[t][23];
      chk.hdr.count              <= stim[t][19:16];
      chk.bits                   <= stim[t][7:0];
      chk.error                  <= stim[t][15:8];
      chk.position               <= 32'(t);
      ctx.engine[ENG_STREAM].own <= stim[t][24];
      ctx.engine[ENG_STREAM].tag <= stim[t][25];
      cmd.arm                    <= stim[t][26];
      cmd.abort                  <= stim[t][27];
      stall                      <= stim[t][28];
      if (stim[t][26]) begin
        c = cmds[stim[t][39:32]];
        cmd.tag     <= c[12];
        cmd.desc    <= '0;
        cmd.desc[1] <= c[CMD_W-1-:32];
        cmd.desc[2] <= c[CMD_W-33-:32];
        cmd.desc[4] <= c[CMD_W-65-:32];
        cmd.desc[5] <= c[CMD_W-97-:32];
        inject      <= c[8];
        done_delay  <= c[7:0];
      end
    end
    @(posedge clk);
    chk <= '0;
    cmd.arm <= 1'b0;
    cmd.abort <= 1'b0;
    repeat (50) @(posedge clk);

    for (int a = 0; a < int'(meta[3]) / 16; a++) begin
      if (mem[a] !== image[a]) begin
        fail($sformatf("beat %0d is %h, expected %h", a, mem[a], image[a]));
      end
    end
    if (records_seen != int'(meta[2])) begin
      fail($sformatf("%0d records seen, %0d expected", records_seen, meta[2]));
    end
    if (violations != 0) begin
      fail($sformatf("%0d DMA protocol violations", violations));
    end
    if (rsp.busy) begin
      fail("engine still busy at the end");
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d records, %0d beats compared", records_seen, meta[3] / 16);
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
  end

endmodule
