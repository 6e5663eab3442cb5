// ---------------------------------------------------------------------------
// wgx_det_formal.sv  Small detector with block order properties
// ---------------------------------------------------------------------------

module wgx_det_formal
  import wgx_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_valid,
    input logic                   i_first,
    input logic                   i_last,
    input logic                   i_tag,
    input logic    [ COUNT_W-1:0] i_count,
    input y_t      [   LANES-1:0] i_lane,
    input tgt_t    [TGT_TAPS-1:0] i_target,
    input logic                   i_mode,
    input np_tap_t [         1:0] i_np_taps
);

  localparam int ENGINES = 4;
  localparam int BLOCK = 16;
  localparam int WARMUP = 8;
  localparam int TAIL = 8;
  localparam int LATENCY = 77;
  localparam int SPACING = 5;
  localparam int STRETCH = 8;
  localparam int GATE_GAP = 9;
  localparam int GATE_RISE = 16;
  localparam int ENGINE_W = $clog2(ENGINES);

  // -------------------------------------------------------------------------
  // Reset and stimulus
  // -------------------------------------------------------------------------
  logic      [1:0] reset_count_r = '0;
  logic            rst_n;
  logic            gate_open_r;
  logic      [5:0] quiet_r;
  logic      [5:0] since_rise_r;
  yblk_t           y;
  gate_ctx_t       ctx;
  bblk_t           bits;

  assign rst_n = (reset_count_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reset_count_r <= reset_count_r + 1'b1;
    end
  end

  always_comb begin
    y            = '0;
    y.hdr        = '{valid: i_valid, first: i_first, last: i_last, tag: i_tag, count: i_count};
    y.lane       = i_lane;
    ctx          = '0;
    ctx.target   = i_target;
    ctx.det_mode = det_mode_e'(i_mode);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gate_open_r  <= 1'b0;
      quiet_r      <= 6'(GATE_GAP);
      since_rise_r <= 6'(GATE_RISE);
    end else begin
      if (i_valid) begin
        gate_open_r <= !i_last;
      end
      quiet_r <= i_valid ? 6'd1 : ((quiet_r == 6'(GATE_GAP)) ? quiet_r : quiet_r + 1'b1);
      if (i_valid && i_first) begin
        since_rise_r <= 6'd1;
      end else if (since_rise_r != 6'(GATE_RISE)) begin
        since_rise_r <= since_rise_r + 1'b1;
      end
    end
  end

  // Gates of consecutive blocks with eight samples but in the last block.
  // Blocks of a gate come SPACING to STRETCH cycles apart. A gate starts
  // GATE_GAP cycles after the last block of the previous one and GATE_RISE
  // cycles after its first block, the small-size image of the channel's rate
  // and of the read gate rule, with the least margin of the engine rotation.
  assume property (@(posedge i_clk) rst_n || !i_valid);
  assume property (@(posedge i_clk) !i_valid || (i_first == !gate_open_r));
  assume property (@(posedge i_clk) !i_valid || (i_last ? (i_count < 4'd8) : (i_count == 4'd8)));
  assume property (@(posedge i_clk) !i_valid || (quiet_r >= 6'(SPACING)));
  assume property (@(posedge i_clk) !(i_valid && i_first) || (quiet_r == 6'(GATE_GAP)));
  assume property (@(posedge i_clk) !(i_valid && i_first) || (since_rise_r == 6'(GATE_RISE)));
  assume property (@(posedge i_clk) !gate_open_r || i_valid || (quiet_r < 6'(STRETCH)));

  wgx_detector #(
      .ENGINES(ENGINES),
      .BLOCK  (BLOCK),
      .WARMUP (WARMUP),
      .TAIL   (TAIL),
      .LATENCY(LATENCY)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_y      (y),
      .i_ctx    (ctx),
      .i_np_taps(i_np_taps),
      .o_bits   (bits)
  );

  // -------------------------------------------------------------------------
  // Reference order
  // -------------------------------------------------------------------------
  blk_hdr_t                         sent_r        [LATENCY];
  logic     [$clog2(LATENCY+1)-1:0] age_r;
  blk_hdr_t                         due;
  logic     [         ENGINE_W-1:0] next_engine_r;

  always_ff @(posedge i_clk) begin
    sent_r[0] <= y.hdr;
    for (int k = 1; k < LATENCY; k++) begin
      sent_r[k] <= sent_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      age_r         <= '0;
      next_engine_r <= '0;
    end else begin
      if (age_r != LATENCY) begin
        age_r <= age_r + 1'b1;
      end
      if (u_dut.start != '0) begin
        next_engine_r <= next_engine_r + 1'b1;
      end
    end
  end

  assign due = sent_r[LATENCY-1];

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  // Each window goes to exactly one engine, the next in the rotation.
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (u_dut.start == '0) || (u_dut.start == ENGINES'(1 << next_engine_r)));

  // Blocks leave LATENCY cycles after they entered, in order, unchanged.
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (age_r != LATENCY) || (bits.hdr.valid == due.valid));
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (age_r != LATENCY) || !due.valid || (bits.hdr == due));
  assert property (@(posedge i_clk) disable iff (!rst_n) (age_r == LATENCY) || !bits.hdr.valid);

endmodule
