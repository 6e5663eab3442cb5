// ---------------------------------------------------------------------------
// wgx_repack_formal.sv  Sample conservation and order proof wrapper
// ---------------------------------------------------------------------------

module wgx_repack_formal #(
  parameter int LANES = 4
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_start,
  input  logic                          i_stop,
  input  logic [wgx_pkg::COUNT_W-1:0]   i_count,
  input  logic [LANES-1:0]              i_junk,
  input  logic [1:0]                    i_pass
);

  // Every sample carries its number in main and its gate number beside it
  // in offs. The repacker never looks at sample values, so numbered samples
  // stand for any data. Numbers wrap at 32, which is safe because fewer than
  // 2 * LANES samples are ever in flight. Lanes past count carry junk.
  localparam int COUNT_W = wgx_pkg::COUNT_W;
  localparam int TS_W    = wgx_pkg::TS_W;
  localparam int IDX_W   = 5;
  localparam int GATE_W  = 3;

  logic                 init_r = 1'b1;
  logic                 open_r;
  logic                 start;
  logic                 stop;
  logic [COUNT_W-1:0]   count;
  wgx_pkg::tvec_t       tv;
  wgx_pkg::rblk_t       blk;

  logic [IDX_W-1:0]     in_idx_r;
  logic [IDX_W-1:0]     out_idx_r;
  logic [GATE_W-1:0]    in_gates_r;
  logic [GATE_W-1:0]    out_gates_r;
  logic [GATE_W-1:0]    in_gate;
  logic [GATE_W-1:0]    out_gate;
  logic [IDX_W-1:0]     held;
  logic [LANES-1:0][IDX_W-1:0] in_num;
  logic [LANES-1:0][IDX_W-1:0] out_num;
  logic [1:0]           pass_of_r [2**IDX_W];

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // -------------------------------------------------------------------------
  // Legal T-sample stream
  // -------------------------------------------------------------------------
  assign start   = i_start && !open_r;
  assign stop    = i_stop && open_r && !i_start;
  assign count   = ((open_r || start) && !stop && i_count <= COUNT_W'(LANES)) ? i_count : '0;
  assign in_gate = in_gates_r + GATE_W'(start);

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      in_num[j]  = in_idx_r + IDX_W'(j);
      out_num[j] = out_idx_r + IDX_W'(j);
    end
  end

  always_comb begin
    tv       = '0;
    tv.start = start;
    tv.stop  = stop;
    tv.count = count;
    tv.pass  = i_pass;
    for (int j = 0; j < LANES; j++) begin
      if (COUNT_W'(j) < count) begin
        tv.main[j] = TS_W'(in_num[j]);
        tv.offs[j] = TS_W'(in_gate);
      end else begin
        tv.main[j] = {TS_W{i_junk[j]}};
        tv.offs[j] = {TS_W{!i_junk[j]}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= start || (open_r && !stop);
    end
  end

  wgx_repack #(
    .LANES(LANES)
  ) u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_tv   (tv),
    .o_blk  (blk)
  );

  // -------------------------------------------------------------------------
  // Sample and gate numbering
  // -------------------------------------------------------------------------
  assign out_gate = out_gates_r + GATE_W'(blk.hdr.valid && blk.hdr.first);
  assign held     = in_idx_r - out_idx_r - (blk.hdr.valid ? IDX_W'(blk.hdr.count) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_idx_r    <= '0;
      out_idx_r   <= '0;
      in_gates_r  <= '0;
      out_gates_r <= '0;
    end else begin
      in_idx_r   <= in_idx_r + IDX_W'(count);
      in_gates_r <= in_gate;
      if (blk.hdr.valid) begin
        out_idx_r   <= out_idx_r + IDX_W'(blk.hdr.count);
        out_gates_r <= out_gate;
      end
    end
  end

  // Pass of each numbered sample, as its tvec carried it
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      if (COUNT_W'(j) < count) begin
        pass_of_r[in_num[j]] <= i_pass;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  // Each lane holds the next sample in order, from its own gate
  always_comb begin
    if (!init_r && i_rst_n && blk.hdr.valid) begin
      for (int j = 0; j < LANES; j++) begin
        if (COUNT_W'(j) < blk.hdr.count) begin
          assert (blk.main[j] == TS_W'(out_num[j]));
          assert (blk.offs[j] == TS_W'(out_gate));
        end else begin
          assert (blk.main[j] == '0 && blk.offs[j] == '0);
        end
      end
    end
  end

  // A block carries the pass of the tvec that gave its lane 0
  always_comb begin
    if (!init_r && i_rst_n && blk.hdr.valid && blk.hdr.count != '0) begin
      assert (blk.pass == pass_of_r[out_num[0]]);
    end
  end

  // Every sample of a gate has left with its last block, and every gate that
  // started has produced its first block
  always_comb begin
    if (!init_r && i_rst_n && blk.hdr.valid && blk.hdr.last) begin
      assert (held == '0);
      assert (out_gate == in_gates_r);
    end
  end

  // Output never runs ahead of the input, and less than a block waits
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (held < IDX_W'(LANES));
      assert (held == IDX_W'(u_dut.fill_r));
    end
  end

endmodule
