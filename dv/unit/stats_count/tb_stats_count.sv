// ---------------------------------------------------------------------------
// tb_stats_count.sv  Statistics counters against the model, two widths
// ---------------------------------------------------------------------------

module tb;

  import wgx_pkg::*;
  import tb_unit_pkg::*;

  localparam int MAX_CYCLES = 65536;
  localparam int MAX_EXP = 65536;
  localparam int MAX_GATES = 256;
  localparam int NARROW = 12;
  localparam int EXP_W = 32 + 8 + 8 + 32 + NUM_LIVE_COUNTERS * CNT_W;
  localparam int CBLK_W = $bits(cblk_t);
  localparam int EBLK_W = $bits(eblk_t);
  localparam int PBLK_W = $bits(pblk_t);

  logic                             clk;
  logic                             rst_n;
  cblk_t                            chk;
  eblk_t                            err;
  pblk_t                            eps;
  gate_ctx_t                        ctx;
  logic                             stop;

  counters_t                        counters  [         2];
  logic          [NUM_COUNTERS-1:0] saturated [         2];
  logic                             meas_done [         2];
  gate_summary_t                    summary   [         2];
  logic                             unresolved[         2];
  cnt_t                             pred_err  [         2];
  logic                             pred_sat  [         2];

  logic          [           107:0] stim      [MAX_CYCLES];
  logic          [           255:0] eblk_mem  [MAX_CYCLES];
  logic          [           159:0] pblk_mem  [MAX_CYCLES];
  logic          [           255:0] ctx_mem   [ MAX_GATES];
  logic          [       EXP_W-1:0] exp_wide  [   MAX_EXP];
  logic          [       EXP_W-1:0] exp_narrow[   MAX_EXP];
  logic          [            31:0] meta      [         4];

  string                            build;

  // -------------------------------------------------------------------------
  // Clock and watchdog
  // -------------------------------------------------------------------------
  tb_unit_clock u_clock (.clk(clk));

  // -------------------------------------------------------------------------
  // Design, full width and narrow counters
  // -------------------------------------------------------------------------
  wgx_stats u_wide (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_chk               (chk),
      .i_err               (err),
      .i_eps               (eps),
      .i_ctx               (ctx),
      .i_stop              (stop),
      .o_counters          (counters[0]),
      .o_saturated         (saturated[0]),
      .o_pred_err          (pred_err[0]),
      .o_pred_err_saturated(pred_sat[0]),
      .o_meas_done         (meas_done[0]),
      .o_slip_unresolved   (unresolved[0]),
      .o_gate_summary      (summary[0])
  );

  wgx_stats #(
      .WIDTH(NARROW)
  ) u_narrow (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_chk               (chk),
      .i_err               (err),
      .i_eps               (eps),
      .i_ctx               (ctx),
      .i_stop              (stop),
      .o_counters          (counters[1]),
      .o_saturated         (saturated[1]),
      .o_pred_err          (pred_err[1]),
      .o_pred_err_saturated(pred_sat[1]),
      .o_meas_done         (meas_done[1]),
      .o_slip_unresolved   (unresolved[1]),
      .o_gate_summary      (summary[1])
  );

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  function automatic gate_ctx_t unpack_ctx(logic [255:0] w);
    gate_ctx_t c;
    c                 = '0;
    c.average         = w[220];
    c.pattern         = pattern_e'(w[219:217]);
    c.cmd_first       = w[136];
    c.measure         = w[53];
    c.bits_limit      = w[52:5];
    c.setup.event_gap = w[4:0];
    return c;
  endfunction

  // expected outputs in the cycle t, from the last record at or before t
  int next_rec[2] = '{0, 0};
  logic [EXP_W-1:0] current[2];
  logic done_before[2] = '{1'b0, 1'b0};

  task automatic check(int k, int t);
    logic [EXP_W-1:0] rec;
    logic             pulse;
    int               count;
    count = (k == 0) ? int'(meta[1]) : int'(meta[2]);
    pulse = 1'b0;
    while (next_rec[k] < count) begin
      rec = (k == 0) ? exp_wide[next_rec[k]] : exp_narrow[next_rec[k]];
      if (int'(rec[EXP_W-1-:32]) > t) break;
      current[k] = rec;
      pulse      = int'(rec[EXP_W-1-:32]) == t;
      next_rec[k]++;
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (counters[k][i] != current[k][i*CNT_W+:CNT_W]) begin
        fail($sformatf(
             "width %0d counter %0d is %0d, expected %0d",
             k ? NARROW : CNT_W,
             i,
             counters[k][i],
             current[k][i*CNT_W+:CNT_W]
             ));
      end
    end
    if (pred_err[k] != current[k][CNT_PRED_ERR*CNT_W+:CNT_W]) begin
      fail($sformatf(
           "width %0d PRED_ERR is %0d, expected %0d",
           k ? NARROW : CNT_W,
           pred_err[k],
           current[k][CNT_PRED_ERR*CNT_W+:CNT_W]
           ));
    end
    if ({pred_sat[k], saturated[k]} != current[k][NUM_LIVE_COUNTERS*CNT_W+:NUM_LIVE_COUNTERS]) begin
      fail($sformatf(
           "width %0d saturated %h, expected %h",
           k ? NARROW : CNT_W,
           {
             pred_sat[k], saturated[k]
           },
           current[k][NUM_LIVE_COUNTERS*CNT_W+:NUM_LIVE_COUNTERS]
           ));
    end
    // meas_done comes in the cycle of the last increment, one cycle ahead of
    // the counter value that holds it, and never in any other cycle.
    if (done_before[k] != (pulse && current[k][NUM_LIVE_COUNTERS*CNT_W+40])) begin
      fail($sformatf("width %0d meas_done %0d", k ? NARROW : CNT_W, done_before[k]));
    end
    done_before[k] = meas_done[k];
    if (unresolved[k] != current[k][NUM_LIVE_COUNTERS*CNT_W+41]) begin
      fail($sformatf("width %0d slip unresolved flag %0d", k ? NARROW : CNT_W, unresolved[k]));
    end
    if (summary[k] != (pulse ? gate_summary_t'(current[k][NUM_LIVE_COUNTERS*CNT_W+32+:5]) : '0)) begin
      fail($sformatf("width %0d gate summary %b", k ? NARROW : CNT_W, summary[k]));
    end
  endtask

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  initial begin
    rst_n      = 1'b0;
    chk        = '0;
    err        = '0;
    eps        = '0;
    ctx        = '0;
    stop       = 1'b0;
    current[0] = '0;
    current[1] = '0;
    build      = build_folder();
    $readmemh({build, "/meta.hex"}, meta);
    $readmemh({build, "/stim.hex"}, stim, 0, meta[0] - 1);
    $readmemh({build, "/eblk.hex"}, eblk_mem, 0, meta[0] - 1);
    $readmemh({build, "/pblk.hex"}, pblk_mem, 0, meta[0] - 1);
    $readmemh({build, "/ctx.hex"}, ctx_mem, 0, meta[3] - 1);
    $readmemh({build, "/exp48.hex"}, exp_wide, 0, meta[1] - 1);
    $readmemh({build, "/exp12.hex"}, exp_narrow, 0, meta[2] - 1);
    watchdog_limit = int'(meta[0]) + 1000;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int c = 0; c <= int'(meta[0]) + 12; c++) begin
      @(posedge clk);
      if (c > 0) begin
        check(0, c - 1);
        check(1, c - 1);
      end
      if (c < int'(meta[0])) begin
        chk  <= cblk_t'(stim[c][CBLK_W-1:0]);
        stop <= stim[c][96];
        ctx  <= unpack_ctx(ctx_mem[stim[c][107:100]]);
        err  <= eblk_t'(eblk_mem[c][EBLK_W-1:0]);
        eps  <= pblk_t'(pblk_mem[c][PBLK_W-1:0]);
      end else begin
        chk  <= '0;
        err  <= '0;
        eps  <= '0;
        stop <= 1'b0;
      end
    end

    if (next_rec[0] != int'(meta[1]) || next_rec[1] != int'(meta[2])) begin
      fail($sformatf(
           "%0d and %0d records reached, %0d and %0d expected",
           next_rec[0],
           next_rec[1],
           meta[1],
           meta[2]
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d and %0d counter records", next_rec[0], next_rec[1]);
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
  end

endmodule
