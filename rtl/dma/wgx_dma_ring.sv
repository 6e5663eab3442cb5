// ---------------------------------------------------------------------------
// wgx_dma_ring.sv  Record ring slots, fill level and write index
// ---------------------------------------------------------------------------

module wgx_dma_ring
  import wgx_pkg::*;
#(
    parameter int DEPTH = RECORD_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    input dma_window_t        i_window,
    input logic        [15:0] i_ring_rd,

    // Record beats
    input  logic i_accept,
    output logic o_accepting,

    // Burst candidate
    output logic                  o_burst_valid,
    output logic [AXI_ADDR_W-1:0] o_burst_addr,
    output logic [           4:0] o_burst_len,
    input  logic                  i_grant,

    // Write response of a record burst
    input logic i_resp,
    input logic i_resp_error,

    // Ring status
    output logic [15:0] o_ring_wr,
    output logic        o_ring_full,
    output logic        o_done,
    output logic        o_error,
    output logic [31:0] o_bytes
);

  localparam int BLOCK_W = AXI_ADDR_W - 8;
  localparam int PENDING_W = $clog2(DEPTH + 1);
  localparam int BEAT_W = $clog2(RECORD_BEATS);

  // The slot address is two registers behind the record number.
  localparam logic [1:0] SETTLE_GRANT = 2'd2;

  logic [   BEAT_W-1:0] beat_r;
  logic [         15:0] claim_r;
  logic [         15:0] issue_r;
  logic [         15:0] ring_wr_r;
  logic [         15:0] fill_r;
  logic [         23:0] slots_r;
  logic [         15:0] mask_r;
  logic [         15:0] slot_r;
  logic [  BLOCK_W-1:0] base_r;
  logic [  BLOCK_W-1:0] block_r;
  logic                 full_r;
  logic [PENDING_W-1:0] pending_r;
  logic [          1:0] settle_r;
  logic                 done_r;
  logic                 error_r;
  logic [         31:0] bytes_r;

  // -------------------------------------------------------------------------
  // Fill level
  // -------------------------------------------------------------------------
  // A record counts against the ring from its first beat, so a record being
  // buffered holds its slot. The level is two cycles late, which is shorter
  // than the 16 beats between two record starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
      fill_r  <= '0;
      full_r  <= 1'b1;
    end else begin
      slots_r <= i_window.size[31:8];
      fill_r  <= claim_r - i_ring_rd;
      full_r  <= (slots_r == '0) || ({8'b0, fill_r} >= slots_r);
    end
  end

  // -------------------------------------------------------------------------
  // Slot address
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    base_r <= i_window.base[AXI_ADDR_W-1:8];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r  <= '0;
      slot_r  <= '0;
      block_r <= '0;
    end else begin
      mask_r  <= slots_r[15:0] - 1'b1;
      slot_r  <= issue_r & mask_r;
      block_r <= base_r + BLOCK_W'(slot_r);
    end
  end

  // -------------------------------------------------------------------------
  // Beats, bursts and write index
  // -------------------------------------------------------------------------
  // Only the first beat of a record waits for a free slot. The later beats
  // are taken even though the record's own claim shows the ring as full.
  assign o_accepting   = (beat_r != '0) || !full_r;

  assign o_burst_valid = (pending_r >= PENDING_W'(RECORD_BEATS)) && (settle_r == '0);
  assign o_burst_addr  = {block_r, 8'h00};
  assign o_burst_len   = 5'(RECORD_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r    <= '0;
      claim_r   <= '0;
      issue_r   <= '0;
      ring_wr_r <= '0;
      pending_r <= '0;
      settle_r  <= SETTLE_GRANT;
      done_r    <= 1'b0;
      error_r   <= 1'b0;
      bytes_r   <= '0;
    end else begin
      if (i_accept) begin
        beat_r <= beat_r + 1'b1;
        if (beat_r == '0) begin
          claim_r <= claim_r + 1'b1;
        end
      end

      case ({
        i_accept, i_grant
      })
        2'b10:   pending_r <= pending_r + 1'b1;
        2'b01:   pending_r <= pending_r - PENDING_W'(RECORD_BEATS);
        2'b11:   pending_r <= pending_r + 1'b1 - PENDING_W'(RECORD_BEATS);
        default: pending_r <= pending_r;
      endcase

      if (i_grant) begin
        issue_r  <= issue_r + 1'b1;
        settle_r <= SETTLE_GRANT;
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end

      done_r  <= i_resp;
      error_r <= i_resp && i_resp_error;
      if (i_resp) begin
        ring_wr_r <= ring_wr_r + 1'b1;
        bytes_r   <= bytes_r + 32'(RECORD_BEATS * AXI_STRB_W);
      end
    end
  end

  assign o_ring_wr   = ring_wr_r;
  assign o_ring_full = full_r;
  assign o_done      = done_r;
  assign o_error     = error_r;
  assign o_bytes     = bytes_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_accepting);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_burst_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= PENDING_W'(DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp |-> issue_r != ring_wr_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ring_wr_r != $past(
      ring_wr_r
  ) |-> $past(
      i_resp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 
                   (claim_r - ring_wr_r) <= 16'(AXI_MAX_OUTSTANDING + 1));

endmodule
