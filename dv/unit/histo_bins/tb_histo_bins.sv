// ---------------------------------------------------------------------------
// tb_histo_bins.sv  Histogram engine against the model, two bin widths
// ---------------------------------------------------------------------------

module tb;

  import wgx_pkg::*;
  import tb_unit_pkg::*;

  localparam int MAX_CYCLES = 65536;
  localparam int MAX_CMDS = 64;
  localparam int MAX_BEATS = 4096;
  localparam int NARROW = 4;
  localparam int STIM_W = 444;
  localparam int REC_W = 8 + 48 + 32 + 32 + 4;
  localparam int CMD_W = 4 * 32 + 4 + 4 + 8;
  localparam logic [AXI_DATA_W-1:0] SENTINEL = ~128'h5A5A;

  logic                       clk;
  logic                       rst_n;
  gate_ctx_t                  ctx;
  logic                       sample_valid;
  adc_t      [     LANES-1:0] sample;
  logic                       read_gate;
  fvec_t                      fe;
  rblk_t                      rblk;
  yblk_t                      yblk;
  eblk_t                      eblk;
  eng_cmd_t                   cmd;
  logic                       stall;
  logic                       inject;
  logic      [           7:0] done_delay;
  logic      [          31:0] window_size;

  eng_rsp_t                   rsp                         [         2];
  dma_req_t                   dma_req                     [         2];
  dma_rsp_t                   dma_rsp                     [         2];
  logic                       write                       [         2];
  logic      [          31:0] write_beat                  [         2];
  logic      [AXI_DATA_W-1:0] write_data                  [         2];
  int                         violations                  [         2];

  logic      [    STIM_W-1:0] stim                        [MAX_CYCLES];
  logic      [     CMD_W-1:0] cmds                        [  MAX_CMDS];
  logic      [     REC_W-1:0] records                     [  MAX_CMDS];
  logic      [AXI_DATA_W-1:0] image_wide                  [ MAX_BEATS];
  logic      [AXI_DATA_W-1:0] image_narrow                [ MAX_BEATS];
  logic      [AXI_DATA_W-1:0] mem                         [         2]           [MAX_BEATS];
  logic      [          31:0] meta                        [         4];

  int                         records_seen                [         2] = '{0, 0};
  string                      build;

  // -------------------------------------------------------------------------
  // Clock and watchdog
  // -------------------------------------------------------------------------
  tb_unit_clock u_clock (.clk(clk));

  // -------------------------------------------------------------------------
  // Designs and DMA models
  // -------------------------------------------------------------------------
  for (genvar k = 0; k < 2; k++) begin : g_dut
    wgx_histo #(
        .BIN_W(k == 0 ? 32 : NARROW)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_ctx         (ctx),
        .i_det_ctx     (ctx),
        .i_sample_valid(sample_valid),
        .i_sample      (sample),
        .i_read_gate   (read_gate),
        .i_fe          (fe),
        .i_rblk        (rblk),
        .i_yblk        (yblk),
        .i_err         (eblk),
        .i_cmd         (cmd),
        .o_rsp         (rsp[k]),
        .o_dma_req     (dma_req[k]),
        .i_dma_rsp     (dma_rsp[k])
    );

    tb_dma_stub u_dma (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_req        (dma_req[k]),
        .o_rsp        (dma_rsp[k]),
        .i_window_size(window_size),
        .i_stall      (stall),
        .i_error      (inject),
        .i_done_delay (done_delay),
        .o_write      (write[k]),
        .o_write_beat (write_beat[k]),
        .o_write_data (write_data[k]),
        .o_violations (violations[k])
    );
  end

  // -------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------
  // Memory
  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (write[k]) begin
        if (write_beat[k] >= MAX_BEATS) begin
          fail($sformatf("bin width %0d beat written outside the window", (k != 0) ? NARROW : 32));
        end else begin
          mem[k][write_beat[k]] <= write_data[k];
        end
      end
    end
  end

  // Busy from the cycle after arm, and arm only while idle
  logic arm_d;

  always @(posedge clk) begin
    arm_d <= rst_n && cmd.arm;
    for (int k = 0; k < 2; k++) begin
      if (arm_d && !rsp[k].busy) begin
        fail("busy low in the cycle after arm");
      end
      if (rst_n && cmd.arm && rsp[k].busy && !rsp[k].done) begin
        fail("command armed while the engine is busy");
      end
    end
  end

  // Records
  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (rst_n && rsp[k].done) begin
        logic [REC_W-1:0] r;
        if (records_seen[k] >= int'(meta[2])) begin
          fail("more records than expected");
        end else begin
          r = records[records_seen[k]];
          if (rsp[k].status != status_e'(r[REC_W-1-:8])) begin
            fail($sformatf(
                 "width %0d record %0d status %0d, expected %0d",
                 (k != 0) ? NARROW : 32,
                 records_seen[k],
                 rsp[k].status,
                 r[REC_W-1-:8]
                 ));
          end
          if ({rsp[k].result[1], rsp[k].result[0]} != 64'(r[REC_W-9-:48])) begin
            fail($sformatf(
                 "width %0d record %0d samples %0d, expected %0d",
                 (k != 0) ? NARROW : 32,
                 records_seen[k],
                 {
                   rsp[k].result[1][15:0], rsp[k].result[0]
                 },
                 r[REC_W-9-:48]
                 ));
          end
          if (rsp[k].result[2] != r[REC_W-57-:32]) begin
            fail($sformatf(
                 "width %0d record %0d gates %0d, expected %0d",
                 (k != 0) ? NARROW : 32,
                 records_seen[k],
                 rsp[k].result[2],
                 r[REC_W-57-:32]
                 ));
          end
          if (rsp[k].result[3] != '0 || rsp[k].result[4] != '0) begin
            fail("result words 62 and 63 are not zero");
          end
          if (dma_rsp[k].bytes != r[REC_W-89-:32]) begin
            fail($sformatf(
                 "width %0d record %0d bytes %0d, expected %0d",
                 (k != 0) ? NARROW : 32,
                 records_seen[k],
                 dma_rsp[k].bytes,
                 r[REC_W-89-:32]
                 ));
          end
          if (rsp[k].flags[1] != r[0]) begin
            fail($sformatf("record %0d bus error flag %0d", records_seen[k], rsp[k].flags[1]));
          end
        end
        records_seen[k] <= records_seen[k] + 1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  initial begin
    logic [ CMD_W-1:0] c;
    logic [STIM_W-1:0] s;
    rst_n        = 1'b0;
    ctx          = '0;
    sample_valid = 1'b0;
    sample       = '0;
    read_gate    = 1'b0;
    fe           = '0;
    rblk         = '0;
    yblk         = '0;
    eblk         = '0;
    cmd          = '0;
    stall        = 1'b0;
    inject       = 1'b0;
    done_delay   = 8'd1;
    build = build_folder();
    $readmemh({build, "/meta.hex"}, meta);
    $readmemh({build, "/stim.hex"}, stim, 0, meta[0] - 1);
    $readmemh({build, "/cmds.hex"}, cmds, 0, meta[1] - 1);
    $readmemh({build, "/records.hex"}, records, 0, meta[2] - 1);
    $readmemh({build, "/image32.hex"}, image_wide, 0, meta[3] / 16 - 1);
    $readmemh({build, "/image4.hex"}, image_narrow, 0, meta[3] / 16 - 1);
    for (int a = 0; a < MAX_BEATS; a++) begin
      mem[0][a] = SENTINEL;
      mem[1][a] = SENTINEL;
    end
    window_size    = meta[3];
    watchdog_limit = int'(meta[0]) + 2000;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int t = 0; t < int'(meta[0]); t++) begin
      @(posedge clk);
      s = stim[t];
      rst_n                     <= !s[433];
      read_gate                 <= s[443];
      sample_valid              <= s[442];
      fe.valid                  <= s[441];
      fe.gate                   <= s[440];
      fe.start                  <= s[439];
      ctx.engine[ENG_HISTO].own <= s[438];
      ctx.engine[ENG_HISTO].tag <= s[437];
      cmd.arm                   <= s[436];
      cmd.abort                 <= s[435];
      stall                     <= s[434];
      sample                    <= s[423:360];
      fe.lane                   <= s[359:280];
      rblk.hdr                  <= s[279:272];
      rblk.main                 <= s[271:192];
      rblk.offs                 <= ~s[271:192];
      yblk.hdr                  <= s[191:184];
      yblk.lane                 <= s[183:104];
      eblk.hdr                  <= s[103:96];
      eblk.error                <= s[95:0];
      eblk.yhat                 <= ~s[95:0];
      eblk.checked              <= s[7:0];
      if (s[436]) begin
        c = cmds[s[429:424]];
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
    cmd.arm   <= 1'b0;
    cmd.abort <= 1'b0;
    repeat (50) @(posedge clk);

    for (int k = 0; k < 2; k++) begin
      for (int a = 0; a < int'(meta[3]) / 16; a++) begin
        logic [AXI_DATA_W-1:0] expected;
        expected = (k == 0) ? image_wide[a] : image_narrow[a];
        if (mem[k][a] !== expected) begin
          fail($sformatf(
               "width %0d beat %0d is %h, expected %h",
               (k != 0) ? NARROW : 32,
               a,
               mem[k][a],
               expected
               ));
        end
      end
      if (records_seen[k] != int'(meta[2])) begin
        fail($sformatf("%0d records seen, %0d expected", records_seen[k], meta[2]));
      end
      if (violations[k] != 0) begin
        fail($sformatf("%0d DMA protocol violations", violations[k]));
      end
      if (rsp[k].busy) begin
        fail("engine still busy at the end");
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d records of two bin widths", records_seen[0]);
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
  end

endmodule
