// ---------------------------------------------------------------------------
// wgx_avg_banks.sv  Sixteen accumulator banks with read-modify-write
// ---------------------------------------------------------------------------

module wgx_avg_banks
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [BANK_W-1:0] i_period_low,

    // Entries from the pass control
    input  logic       i_push,
    input  avg_entry_t i_entry,
    output logic       o_idle,

    // Clear of every word
    input  logic i_clear,
    output logic o_clearing,

    // Readout, data three cycles after the request
    input  logic              i_rd_valid,
    input  logic [PASS_W-1:0] i_rd_phase,
    input  logic [ POS_W-1:0] i_rd_pos,
    output logic [ ACC_W-1:0] o_rd_data
);

  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int RMW_STAGES = 3;
  localparam int HALF_W = 2 * ACC_W;

  // -------------------------------------------------------------------------
  // Entry FIFO
  // -------------------------------------------------------------------------
  logic                          fifo_ready;
  logic                          fifo_valid;
  logic                          fifo_pop;
  avg_entry_t                    head;
  logic       [FIFO_COUNT_W-1:0] fifo_count;

  wgx_fifo #(
      .WIDTH($bits(avg_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(fifo_ready),
      .i_data (i_entry),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (head),
      .o_count(fifo_count)
  );

  // -------------------------------------------------------------------------
  // Lane to bank crossbar
  // -------------------------------------------------------------------------
  logic                 split;
  logic                 second_r;
  logic                 clearing_r;
  logic                 issue;
  bank_op_t [BANKS-1:0] op_nxt;
  bank_op_t [BANKS-1:0] op_r       [RMW_STAGES];

  assign issue    = fifo_valid && !clearing_r;
  assign fifo_pop = issue && (!split || second_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else if (issue && split) begin
      second_r <= !second_r;
    end
  end

  wgx_avg_xbar u_xbar (
      .i_valid     (issue),
      .i_second    (second_r),
      .i_period_low(i_period_low),
      .i_entry     (head),
      .o_split     (split),
      .o_ops       (op_nxt)
  );

  // -------------------------------------------------------------------------
  // Read-modify-write pipeline
  // -------------------------------------------------------------------------
  // Stage 0 reads, stage 1 takes the word and stage 2 adds into the write
  // registers, which write in the next cycle. An accumulator comes back
  // only after P >= 127 samples, at least 15 cycles later, so no row is ever
  // in flight twice.
  logic [BANKS-1:0][HALF_W-1:0] old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < RMW_STAGES; s++) begin
        op_r[s] <= '0;
      end
    end else begin
      op_r[0] <= op_nxt;
      for (int s = 1; s < RMW_STAGES; s++) begin
        op_r[s] <= op_r[s-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Clear
  // -------------------------------------------------------------------------
  logic [WORD_ADDR_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b0;
      clear_addr_r <= '0;
    end else if (i_clear) begin
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
    end else if (clearing_r) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == WORD_ADDR_W'(BANK_WORDS - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Readout request
  // -------------------------------------------------------------------------
  logic              rd_req_valid_r;
  logic [PASS_W-1:0] rd_req_phase_r;
  logic [ POS_W-1:0] rd_req_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_valid_r <= 1'b0;
      rd_req_phase_r <= '0;
      rd_req_pos_r   <= '0;
    end else begin
      rd_req_valid_r <= i_rd_valid;
      rd_req_phase_r <= i_rd_phase;
      rd_req_pos_r   <= i_rd_pos;
    end
  end

  // -------------------------------------------------------------------------
  // Banks
  // -------------------------------------------------------------------------
  // A word holds the accumulators of phases 2k and 2k + 1 at one position.
  // Only one phase is accumulated at a time, so the other half of a word read
  // for an update is never in flight and whole words are written back. This
  // keeps the write mask constant.
  logic [BANKS-1:0][HALF_W-1:0] rdata;
  logic [BANKS-1:0]             wen_r;

  function automatic logic [WORD_ADDR_W-1:0] word_of(input logic [ROW_W-1:0] row);
    return {row[ROW_W-1], row[ROW_W-3:0]};
  endfunction

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                   ren;
    logic [WORD_ADDR_W-1:0] raddr;
    logic [WORD_ADDR_W-1:0] waddr_r;
    logic [     HALF_W-1:0] wdata_r;
    logic [      ACC_W-1:0] sum;
    logic                   high;

    always_comb begin
      if (rd_req_valid_r) begin
        ren   = (rd_req_pos_r[BANK_W-1:0] == BANK_W'(b));
        raddr = {rd_req_phase_r[PASS_W-1], rd_req_pos_r[POS_W-1:BANK_W]};
      end else begin
        ren   = op_r[0][b].valid;
        raddr = word_of(op_r[0][b].row);
      end
    end

    assign high = op_r[2][b].row[ROW_W-2];
    assign sum  = (high ? old_r[b][HALF_W-1:ACC_W] : old_r[b][ACC_W-1:0]) +
                  ACC_W'(op_r[2][b].sample);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        old_r[b] <= '0;
        wen_r[b] <= 1'b0;
        waddr_r  <= '0;
        wdata_r  <= '0;
      end else begin
        if (op_r[1][b].valid) begin
          old_r[b] <= rdata[b];
        end
        if (clearing_r) begin
          wen_r[b] <= 1'b1;
          waddr_r  <= clear_addr_r;
          wdata_r  <= '0;
        end else begin
          wen_r[b] <= op_r[2][b].valid;
          waddr_r  <= word_of(op_r[2][b].row);
          wdata_r  <= high ? {sum, old_r[b][ACC_W-1:0]} : {old_r[b][HALF_W-1:ACC_W], sum};
        end
      end
    end

    wgx_ram_1r1w #(
        .WIDTH(HALF_W),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_wen  (wen_r[b]),
        .i_waddr(waddr_r),
        .i_wdata(wdata_r),
        .i_wmask('1),
        .i_ren  (ren),
        .i_raddr(raddr),
        .o_rdata(rdata[b])
    );
  end

  // -------------------------------------------------------------------------
  // Readout
  // -------------------------------------------------------------------------
  logic [BANK_W-1:0] rd_bank_r;
  logic              rd_half_r;
  logic [HALF_W-1:0] rd_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= '0;
      rd_half_r <= 1'b0;
      o_rd_data <= '0;
    end else begin
      if (rd_req_valid_r) begin
        rd_bank_r <= rd_req_pos_r[BANK_W-1:0];
        rd_half_r <= rd_req_phase_r[0];
      end
      o_rd_data <= rd_half_r ? rd_word[HALF_W-1:ACC_W] : rd_word[ACC_W-1:0];
    end
  end

  assign rd_word = rdata[rd_bank_r];

  // -------------------------------------------------------------------------
  // Status
  // -------------------------------------------------------------------------
  always_comb begin
    o_idle = !fifo_valid && !clearing_r && (wen_r == '0);
    for (int s = 0; s < RMW_STAGES; s++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (op_r[s][b].valid) begin
          o_idle = 1'b0;
        end
      end
    end
  end

  assign o_clearing = clearing_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> fifo_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !clearing_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_idle);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fifo_valid |-> head.n_before + head.n_after <= COUNT_W'(LANES));

  // No word is read while an update of it is still in flight
  for (genvar b = 0; b < BANKS; b++) begin : g_hazard
    for (genvar s = 1; s < RMW_STAGES; s++) begin : g_stage
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       op_r[0][b].valid && op_r[s][b].valid |->
                       word_of(
          op_r[0][b].row
      ) != word_of(
          op_r[s][b].row
      ));
    end
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     op_r[0][b].valid && wen_r[b] |-> word_of(
        op_r[0][b].row
    ) != g_bank[b].waddr_r);
  end

endmodule
