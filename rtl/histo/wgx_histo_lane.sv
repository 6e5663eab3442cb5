// ---------------------------------------------------------------------------
// wgx_histo_lane.sv  Bin memory and read-modify-write of one lane
// ---------------------------------------------------------------------------

module wgx_histo_lane #(
    parameter int BIN_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row flags
    input logic i_clear,

    // Sample bins
    input logic       i_bin_valid,
    input logic [7:0] i_bin,

    // Readout
    input  logic               i_read,
    input  logic [        6:0] i_read_row,
    output logic [2*BIN_W-1:0] o_row
);

  localparam int ROW_W = 2 * BIN_W;
  localparam int ROWS = 128;
  localparam int ROW_IDX_W = 7;
  localparam logic [BIN_W-1:0] BIN_MAX = '1;

  // -------------------------------------------------------------------------
  // Read stage
  // -------------------------------------------------------------------------
  logic                 ren;
  logic [ROW_IDX_W-1:0] raddr;
  logic                 rd_count_r;
  logic [ROW_IDX_W-1:0] rd_row_r;
  logic                 rd_half_r;
  logic                 rd_written_r;
  logic [     ROWS-1:0] written_r;
  logic [    ROW_W-1:0] rdata;

  assign ren   = i_bin_valid || i_read;
  assign raddr = i_bin_valid ? i_bin[7:1] : i_read_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r   <= 1'b0;
      rd_row_r     <= '0;
      rd_half_r    <= 1'b0;
      rd_written_r <= 1'b0;
    end else begin
      rd_count_r <= i_bin_valid;
      if (ren) begin
        rd_row_r     <= raddr;
        rd_half_r    <= i_bin[0];
        rd_written_r <= written_r[raddr];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Update stage
  // -------------------------------------------------------------------------
  // Two writes are still in flight when a read returns: the one in the write
  // register now and the one written in the cycle of the read, which the RAM
  // does not show. The newest of them that hits the row replaces the RAM word.
  logic                 wr_valid_r;
  logic [ROW_IDX_W-1:0] wr_row_r;
  logic [    ROW_W-1:0] wr_data_r;
  logic                 old_valid_r;
  logic [ROW_IDX_W-1:0] old_row_r;
  logic [    ROW_W-1:0] old_data_r;
  logic [    ROW_W-1:0] row_now;
  logic [    BIN_W-1:0] bin_now;
  logic [    BIN_W-1:0] bin_next;
  logic [    ROW_W-1:0] row_next;

  always_comb begin
    if (wr_valid_r && wr_row_r == rd_row_r) begin
      row_now = wr_data_r;
    end else if (old_valid_r && old_row_r == rd_row_r) begin
      row_now = old_data_r;
    end else if (rd_written_r) begin
      row_now = rdata;
    end else begin
      row_now = '0;
    end
  end

  assign bin_now  = rd_half_r ? row_now[BIN_W+:BIN_W] : row_now[BIN_W-1:0];
  assign bin_next = (bin_now == BIN_MAX) ? bin_now : bin_now + 1'b1;
  assign row_next = rd_half_r ? {bin_next, row_now[BIN_W-1:0]} : {row_now[BIN_W+:BIN_W], bin_next};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= 1'b0;
      wr_row_r    <= '0;
      wr_data_r   <= '0;
      old_valid_r <= 1'b0;
      old_row_r   <= '0;
      old_data_r  <= '0;
    end else begin
      wr_valid_r  <= rd_count_r;
      old_valid_r <= wr_valid_r;
      if (rd_count_r) begin
        wr_row_r  <= rd_row_r;
        wr_data_r <= row_next;
      end
      if (wr_valid_r) begin
        old_row_r  <= wr_row_r;
        old_data_r <= wr_data_r;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Row flags
  // -------------------------------------------------------------------------
  // A row counts as zero until its first write after a clear, so the RAM is
  // never swept. Every write carries the whole row.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      written_r <= '0;
    end else if (wr_valid_r) begin
      written_r[wr_row_r] <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Bin memory
  // -------------------------------------------------------------------------
  wgx_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (wr_valid_r),
      .i_waddr(wr_row_r),
      .i_wdata(wr_data_r),
      .i_wmask('1),
      .i_ren  (ren),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  assign o_row = row_now;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bin_valid && i_read));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !wr_valid_r && !rd_count_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(row_now) || !rd_count_r);

endmodule
