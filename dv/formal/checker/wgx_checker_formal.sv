// ---------------------------------------------------------------------------
// wgx_checker_formal.sv  PRBS7 lock bound and lock-up proof harness
// ---------------------------------------------------------------------------

module wgx_checker_formal
  import wgx_pkg::*;
#(
    parameter bit ZEROS = 1'b0
) (
    input logic                  i_clk,
    input logic                  i_valid,
    input logic [LANE_IDX_W-1:0] i_offset
);

  localparam int N = 7;
  localparam int M = 6;
  localparam int VERIFY = 8;
  localparam int BOUND = N + VERIFY;
  localparam int POS_W = 8;

  // -------------------------------------------------------------------------
  // Reset and gate
  // -------------------------------------------------------------------------
  // Block 0 opens the gate, and the mark leaves position 0 at lane
  // i_offset of block 1, as sampled with block 0.
  logic                       started_r = 1'b0;
  logic                       rst_n;
  logic      [           1:0] block_r;
  logic      [LANE_IDX_W-1:0] offset_r;
  logic      [         N-1:0] gen_r;
  logic      [     POS_W-1:0] out_pos_r;
  sblk_t                      sync_in;
  gate_ctx_t                  ctx;
  cblk_t                      chk;

  assign rst_n = started_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    ctx                      = '0;
    ctx.measure              = 1'b1;
    ctx.cmd_first            = 1'b1;
    ctx.pattern              = PAT_PRBS7;
    ctx.setup.verify_len     = 16'(VERIFY);
    ctx.setup.slip_window    = 16'd1024;
    ctx.setup.slip_threshold = 16'd64;
  end

  // -------------------------------------------------------------------------
  // PRBS7 data from the all-ones state
  // -------------------------------------------------------------------------
  logic [N-1:0] gen_nxt;

  always_comb begin
    logic [N-1:0] state;
    sync_in           = '0;
    sync_in.hdr.valid = i_valid;
    sync_in.hdr.first = block_r == 2'd0;
    sync_in.hdr.count = COUNT_W'(LANES);
    state             = gen_r;
    for (int j = 0; j < LANES; j++) begin
      if ((block_r == 2'd2) || ((block_r == 2'd1) && (LANE_IDX_W'(j) >= offset_r))) begin
        sync_in.data[j] = 1'b1;
        sync_in.bits[j] = ZEROS ? 1'b0 : state[N-1];
        state           = {state[N-2:0], state[N-1] ^ state[M-1]};
      end
    end
    sync_in.sync_found = block_r == 2'd1;
    gen_nxt            = state;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      block_r  <= '0;
      offset_r <= '0;
      gen_r    <= '1;
    end else if (i_valid) begin
      if (block_r == 2'd0) begin
        offset_r <= i_offset;
      end
      if (block_r != 2'd2) begin
        block_r <= block_r + 2'd1;
      end
      gen_r <= gen_nxt;
    end
  end

  wgx_checker u_checker (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_sync      (sync_in),
      .i_ctx       (ctx),
      .i_user_we   (1'b0),
      .i_user_addr ('0),
      .i_user_wdata('0),
      .i_user_raddr('0),
      .o_user_rdata(),
      .o_chk       (chk)
  );

  // -------------------------------------------------------------------------
  // Checks on the output blocks
  // -------------------------------------------------------------------------
  logic             lanes_ok;
  logic [POS_W-1:0] seen;

  always_comb begin
    logic [POS_W-1:0] pos;
    lanes_ok = 1'b1;
    pos      = out_pos_r;
    seen     = '0;
    for (int j = 0; j < LANES; j++) begin
      if (chk.data[j]) begin
        lanes_ok = lanes_ok && (chk.checked[j] == (pos >= POS_W'(BOUND))) && !chk.error[j];
        pos      = pos + POS_W'(1);
        seen     = seen + POS_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_pos_r <= '0;
    end else if (chk.hdr.valid && (out_pos_r < POS_W'(64))) begin
      out_pos_r <= out_pos_r + seen;
    end
  end

  if (ZEROS) begin : g_zeros
    assert property (@(posedge i_clk) disable iff (!rst_n) !chk.locked);
  end else begin : g_clean
    assert property (@(posedge i_clk) disable iff (!rst_n) !chk.hdr.valid || lanes_ok);
  end

endmodule
