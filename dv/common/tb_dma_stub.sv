// ---------------------------------------------------------------------------
// tb_dma_stub.sv  DMA data client model for the engine benches
// ---------------------------------------------------------------------------

// Follows the client protocol of the DMA unit note: ready is low in the
// cycle after an open, a region is cut at the window end, and done is a
// one-cycle pulse i_done_delay + 2 cycles after the close or discard is
// offered. Accepted beats are reported to the bench, which keeps the memory.
// The violation count survives a reset, so a bench that resets the unit in
// mid-traffic still sees what went wrong before.
module tb_dma_stub
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  dma_req_t i_req,
    output dma_rsp_t o_rsp,

    input logic [31:0] i_window_size,
    input logic        i_stall,
    input logic        i_error,
    input logic [ 7:0] i_done_delay,

    output logic                  o_write,
    output logic [          31:0] o_write_beat,
    output logic [AXI_DATA_W-1:0] o_write_data,
    output int                    o_violations
);

  logic        active_r;
  logic        calc_r;
  logic        closing_r;
  logic [31:0] base_r;
  logic [31:0] limit_r;
  logic [31:0] accepted_r;
  logic [ 7:0] delay_r;
  logic        done_r;
  logic [31:0] bytes_r;
  logic        error_r;
  logic        ready;
  logic        ending;
  int          left;
  int          length_beats;
  int          violations = 0;

  assign ready  = i_rst_n && active_r && !calc_r && !closing_r && accepted_r < limit_r && !i_stall;
  assign ending = i_req.close || i_req.discard;

  always_comb begin
    o_rsp       = '0;
    o_rsp.ready = ready;
    o_rsp.done  = done_r;
    o_rsp.full  = active_r && !calc_r && accepted_r == limit_r;
    o_rsp.error = error_r;
    o_rsp.bytes = bytes_r;
  end

  assign o_write      = i_req.valid && ready;
  assign o_write_beat = base_r + accepted_r;
  assign o_write_data = i_req.data;
  assign o_violations = violations;

  // -------------------------------------------------------------------------
  // Protocol checks
  // -------------------------------------------------------------------------
  task automatic violation(string what);
    violations++;
    $display("MISMATCH: DMA %s", what);
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_req.open && active_r) violation("region opened while active");
      if (i_req.valid && (!active_r || closing_r)) violation("beat offered with no region open");
      if (ending && !i_req.open && (!active_r || closing_r)) begin
        violation("region closed with none open");
      end
      if (i_req.close && i_req.discard) violation("close and discard together");
    end
  end

  // -------------------------------------------------------------------------
  // Region state
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      calc_r     <= 1'b0;
      closing_r  <= 1'b0;
      base_r     <= '0;
      limit_r    <= '0;
      accepted_r <= '0;
      delay_r    <= '0;
      done_r     <= 1'b0;
      bytes_r    <= '0;
      error_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_req.open) begin
        left         = int'(i_window_size[31:8]) - int'(i_req.offset[31:8]);
        length_beats = int'(i_req.length[31:4]);
        active_r <= 1'b1;
        calc_r <= 1'b1;
        closing_r <= ending;
        base_r <= {4'h0, i_req.offset[31:8], 4'h0};
        limit_r      <= (left <= 0) ? 0 :
                        (length_beats != 0 && length_beats < left * 16) ? length_beats : left * 16;
        accepted_r <= '0;
        bytes_r <= '0;
        error_r <= 1'b0;
        delay_r <= i_done_delay;
      end
      if (calc_r) begin
        calc_r <= 1'b0;
      end
      if (o_write) begin
        accepted_r <= accepted_r + 1;
      end
      if (ending && active_r) begin
        closing_r <= 1'b1;
      end
      if (active_r && closing_r && !calc_r) begin
        if (delay_r == '0) begin
          active_r  <= 1'b0;
          closing_r <= 1'b0;
          done_r    <= 1'b1;
          bytes_r   <= accepted_r * 16;
          error_r   <= i_error;
        end else begin
          delay_r <= delay_r - 1'b1;
        end
      end
    end
  end

endmodule
