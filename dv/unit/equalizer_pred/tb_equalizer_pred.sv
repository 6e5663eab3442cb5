// ---------------------------------------------------------------------------
// tb_equalizer_pred.sv  Noise predictor against its model, cycle by cycle
// ---------------------------------------------------------------------------

module tb;

  import wgx_pkg::*;
  import tb_unit_pkg::*;

  localparam int MAX_CYCLES = 32768;
  localparam int PBLK_W = $bits(pblk_t);

  logic                  clk;
  logic                  rst_n;
  logic                  first;
  logic                  load;
  np_tap_t   [      1:0] load_taps;
  det_mode_e             det_mode;
  logic                  adapt;
  logic                  freeze;
  logic      [      4:0] mu_shift;
  blk_hdr_t              err_hdr;
  logic      [LANES-1:0] err_checked;
  err_t      [LANES-1:0] err_error;
  np_tap_t   [      1:0] taps;
  pblk_t                 eps;

  logic      [    159:0] stim            [MAX_CYCLES];
  logic      [    191:0] expected        [MAX_CYCLES];
  logic      [     31:0] meta            [         1];

  string                 build;
  int                    eps_checked = 0;
  int                    tap_moves = 0;
  np_tap_t   [      1:0] last_taps = '0;

  // -------------------------------------------------------------------------
  // Clock, watchdog and design
  // -------------------------------------------------------------------------
  tb_unit_clock u_clock (.clk(clk));

  wgx_eq_pred u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_first      (first),
      .i_load       (load),
      .i_load_taps  (load_taps),
      .i_det_mode   (det_mode),
      .i_adapt      (adapt),
      .i_freeze     (freeze),
      .i_mu_shift   (mu_shift),
      .i_err_hdr    (err_hdr),
      .i_err_checked(err_checked),
      .i_err_error  (err_error),
      .o_taps       (taps),
      .o_eps        (eps)
  );

  // -------------------------------------------------------------------------
  // Stimulus and checks, both at the falling edge
  // -------------------------------------------------------------------------
  task automatic drive(logic [159:0] s);
    first       = s[156];
    load        = s[156] && s[154];
    det_mode    = det_mode_e'(s[153]);
    adapt       = s[152];
    freeze      = s[151];
    mu_shift    = s[150:146];
    load_taps   = {np_tap_t'(s[145:137]), np_tap_t'(s[136:128])};
    err_hdr     = blk_hdr_t'(s[111:104]);
    err_checked = s[103:96];
    for (int k = 0; k < LANES; k++) begin
      err_error[k] = err_t'(s[12*k+:12]);
    end
  endtask

  task automatic check(int c);
    logic    [191:0] x;
    np_tap_t [  1:0] want_taps;
    pblk_t           want_eps;
    x            = expected[c];
    want_taps[0] = np_tap_t'(x[168:160]);
    want_taps[1] = np_tap_t'(x[184:176]);
    want_eps     = pblk_t'(x[PBLK_W-1:0]);
    if (taps != want_taps) begin
      fail($sformatf(
           "cycle %0d taps %0d %0d, expected %0d %0d",
           c,
           taps[0],
           taps[1],
           want_taps[0],
           want_taps[1]
           ));
    end
    if (want_eps.hdr.valid) begin
      eps_checked++;
      if (eps != want_eps) begin
        for (int k = 0; k < LANES; k++) begin
          if (eps.eps[k] != want_eps.eps[k]) begin
            fail($sformatf(
                 "cycle %0d eps lane %0d is %0d, expected %0d", c, k, eps.eps[k], want_eps.eps[k]));
          end
        end
        if (eps.hdr != want_eps.hdr || eps.checked != want_eps.checked) begin
          fail($sformatf(
               "cycle %0d eps header %p checked %h, expected %p %h",
               c,
               eps.hdr,
               eps.checked,
               want_eps.hdr,
               want_eps.checked
               ));
        end
      end
    end else if (eps.hdr.valid) begin
      fail($sformatf("cycle %0d eps block not expected", c));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    drive('0);
    build = build_folder();
    $readmemh({build, "/meta.hex"}, meta);
    $readmemh({build, "/stim.hex"}, stim, 0, meta[0] - 1);
    $readmemh({build, "/exp.hex"}, expected, 0, meta[0] - 1);
    watchdog_limit = int'(meta[0]) + 1000;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Cycle c holds the state after edge c and the inputs before edge c + 1
    for (int c = 0; c < int'(meta[0]); c++) begin
      @(posedge clk);
      @(negedge clk);
      check(c);
      if (taps != last_taps) begin
        tap_moves++;
      end
      last_taps = taps;
      drive(stim[c]);
    end

    $display("%0d cycles, %0d eps blocks checked, %0d tap changes seen", meta[0], eps_checked,
             tap_moves);
    finish_test();
  end

endmodule
