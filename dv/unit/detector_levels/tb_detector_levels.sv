// ---------------------------------------------------------------------------
// tb_detector_levels.sv  Level unit tables against the detector model
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam int YQ_W = 7;
  localparam int Q_W = 8;
  localparam int SQ_W = 20;
  localparam int SETTLE = 8;
  localparam int MAX_REPORTS = 20;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     load;
  logic                                     tag;
  tgt_t      [TGT_TAPS-1:0]                 target;
  det_mode_e                                mode;
  np_tap_t   [         1:0]                 taps;
  np_tap_t   [         1:0][ 1:0]           dut_taps;
  logic      [         1:0][ 7:0][YQ_W-1:0] dut_levels;
  logic      [         1:0][ 4:0][ Q_W-1:0] dut_pred;
  logic      [         1:0][31:0][SQ_W-1:0] dut_squares;

  int                                       errors;
  int                                       checked;

  // -------------------------------------------------------------------------
  // Device
  // -------------------------------------------------------------------------
  wgx_det_levels u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_load   (load),
      .i_tag    (tag),
      .i_target (target),
      .i_mode   (mode),
      .i_taps   (taps),
      .o_taps   (dut_taps),
      .o_levels (dut_levels),
      .o_pred   (dut_pred),
      .o_squares(dut_squares)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Compare
  // -------------------------------------------------------------------------
  task automatic compare(input int index, input int copy, input int actual, input int expected,
                         input string what);
    checked++;
    if (actual != expected) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("ERROR: case %0d copy %0d %s is %0d, expected %0d", index, copy, what, actual,
                 expected);
      end
    end
  endtask

  task automatic check_copy(input int fd, input int index, input int copy);
    int value;
    int n;
    for (int i = 0; i < 2; i++) begin
      n = $fscanf(fd, "%d", value);
      compare(index, copy, int'(dut_taps[copy][i]), value, $sformatf("tap %0d", i + 1));
    end
    for (int p = 0; p < 8; p++) begin
      n = $fscanf(fd, "%d", value);
      compare(index, copy, int'($signed(dut_levels[copy][p])), value, $sformatf("level %0d", p));
    end
    for (int j = 0; j < 5; j++) begin
      n = $fscanf(fd, "%d", value);
      compare(index, copy, int'($signed(dut_pred[copy][j])), value, $sformatf("q(%0d)", j + 1));
    end
    for (int m = 0; m < 32; m++) begin
      n = $fscanf(fd, "%d", value);
      compare(index, copy, int'(dut_squares[copy][m]), value, $sformatf("square %0d", m));
    end
  endtask

  // -------------------------------------------------------------------------
  // Cases
  // -------------------------------------------------------------------------
  initial begin
    string build;
    int    fd;
    int    count;
    int    n;
    int    field_tag;
    int    field_mode;
    int    field_taps  [2];
    int    field_target[TGT_TAPS];

    errors  = 0;
    checked = 0;
    rst_n   = 1'b0;
    load    = 1'b0;
    tag     = 1'b0;
    target  = '0;
    mode    = DET_ML;
    taps    = '0;

    if (!$value$plusargs("build=%s", build)) begin
      $display("TEST FAILED");
      $fatal(1, "missing +build=DIR");
    end
    fd = $fopen({build, "/cases.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot open %s/cases.txt", build);
    end
    n = $fscanf(fd, "%d", count);
    if (n != 1 || count <= 0) begin
      $display("TEST FAILED");
      $fatal(1, "bad case count in %s/cases.txt", build);
    end

    // Both copies start as EPR4 at a gain of 64 in ML mode
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < 2; c++) begin
      load   = 1'b1;
      tag    = 1'(c);
      target = {tgt_t'(-64), tgt_t'(-64), tgt_t'(64), tgt_t'(64)};
      @(negedge clk);
    end
    load = 1'b0;

    for (int index = 0; index < count; index++) begin
      n = $fscanf(fd, "%d %d %d %d", field_tag, field_mode, field_taps[0], field_taps[1]);
      for (int t = 0; t < TGT_TAPS; t++) begin
        n = $fscanf(fd, "%d", field_target[t]);
      end
      if (n != 1) begin
        $display("TEST FAILED");
        $fatal(1, "case %0d is short", index);
      end
      load = 1'b1;
      tag  = 1'(field_tag);
      mode = det_mode_e'(field_mode);
      for (int i = 0; i < 2; i++) begin
        taps[i] = np_tap_t'(field_taps[i]);
      end
      for (int t = 0; t < TGT_TAPS; t++) begin
        target[t] = tgt_t'(field_target[t]);
      end
      @(negedge clk);
      load = 1'b0;
      repeat (SETTLE) @(negedge clk);
      for (int c = 0; c < 2; c++) begin
        check_copy(fd, index, c);
      end
    end
    $fclose(fd);

    $display("detector_levels: %0d cases, %0d values checked, %0d mismatches", count, checked,
             errors);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("level tables differ from the model");
    end
    $finish;
  end

endmodule
