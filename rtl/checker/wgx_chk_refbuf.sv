// ---------------------------------------------------------------------------
// wgx_chk_refbuf.sv  User pattern reference buffer of the lock tracker
// ---------------------------------------------------------------------------

module wgx_chk_refbuf
  import wgx_pkg::*;
#(
    parameter int CHUNK_W  = 16,
    parameter int BUF_W    = 80,
    parameter int MAX_SLIP = 8,
    parameter int ALIGNS   = 2 * MAX_SLIP + 1,
    parameter int FILL_W   = $clog2(BUF_W + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // block and the next one
    input logic               i_first,
    input logic [COUNT_W-1:0] i_count,
    input logic               i_next_first,
    input logic [COUNT_W-1:0] i_next_count,

    // user pattern stream
    input  logic               i_chunk_valid,
    input  logic [CHUNK_W-1:0] i_chunk,
    output logic               o_chunk_take,

    // slice kept, by slip s + MAX_SLIP
    input logic [ALIGNS-1:0] i_slice,

    output logic [ BUF_W-1:0] o_buf,
    output logic [FILL_W-1:0] o_fill
);

  localparam int FILL_LIMIT = BUF_W - CHUNK_W - (MAX_SLIP - 1) - 7;
  localparam int WIDE_W = BUF_W + 2 * MAX_SLIP;

  // -------------------------------------------------------------------------
  // Buffer
  // -------------------------------------------------------------------------
  // The buffer moves by the block's bits less the slip of a relock. The
  // shift by the bit count is taken first, and the late slip only picks one
  // of the slices of the result. The fill is that of the next block, which
  // starts empty when it opens a gate.
  logic [ BUF_W-1:0]             buf_r;
  logic [FILL_W-1:0]             fill_r;
  logic [   LANES:0]             shift_mark_r;
  logic                          take;
  logic [ BUF_W-1:0]             joined;
  logic [FILL_W-1:0]             joined_fill;
  logic [WIDE_W-1:0]             wide;
  logic [ALIGNS-1:0][ BUF_W-1:0] slice;
  logic [ALIGNS-1:0][FILL_W-1:0] slice_fill;
  logic [ BUF_W-1:0]             buf_nxt;
  logic [FILL_W-1:0]             fill_nxt;

  assign take = i_chunk_valid && !i_first && (fill_r <= FILL_W'(FILL_LIMIT));

  always_comb begin
    logic        [ BUF_W-1:0] kept;
    logic        [WIDE_W-1:0] ext;
    logic signed [FILL_W+1:0] left;
    logic signed [FILL_W+1:0] base_fill;
    for (int i = 0; i < BUF_W; i++) begin
      kept[i] = buf_r[i] && (FILL_W'(i) < fill_r);
    end
    joined      = kept | (take ? (BUF_W'(i_chunk) << fill_r) : '0);
    joined_fill = fill_r + (take ? FILL_W'(CHUNK_W) : '0);
    ext         = WIDE_W'(joined) << MAX_SLIP;
    wide        = '0;
    for (int k = 0; k <= LANES; k++) begin
      wide = wide | (shift_mark_r[k] ? (ext >> k) : '0);
    end
    base_fill = (FILL_W + 2)'(joined_fill) - (FILL_W + 2)'(i_count);
    for (int s = -MAX_SLIP; s <= MAX_SLIP; s++) begin
      slice[s+MAX_SLIP] = wide[MAX_SLIP-s+:BUF_W];
      left = base_fill + (FILL_W + 2)'(s);
      slice_fill[s+MAX_SLIP] = (left < 0) ? '0 : FILL_W'(left);
    end
    buf_nxt  = '0;
    fill_nxt = '0;
    for (int s = 0; s < ALIGNS; s++) begin
      buf_nxt  = buf_nxt | (i_slice[s] ? slice[s] : '0);
      fill_nxt = fill_nxt | (i_slice[s] ? slice_fill[s] : '0);
    end
  end

  // The shift by the bit count takes its own one-hot copy of the count, to
  // keep the count's load apart from the lock decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r        <= '0;
      fill_r       <= '0;
      shift_mark_r <= '0;
    end else begin
      buf_r  <= buf_nxt;
      fill_r <= i_next_first ? '0 : fill_nxt;
      for (int k = 0; k <= LANES; k++) begin
        shift_mark_r[k] <= i_next_count == COUNT_W'(k);
      end
    end
  end

  assign o_chunk_take = take;
  assign o_buf        = buf_r;
  assign o_fill       = fill_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(BUF_W));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_slice & (i_slice - 1'b1)) == '0);

endmodule
