// ---------------------------------------------------------------------------
// wgx_det_sched.sv  Detector window rotation and buffer writes
// ---------------------------------------------------------------------------

module wgx_det_sched
  import wgx_pkg::*;
#(
    parameter int ENGINES  = DET_ENGINES,
    parameter int BLOCK    = DET_BLOCK,
    parameter int WARMUP   = DET_WARMUP,
    parameter int TAIL     = DET_TAIL,
    parameter int YQ_W     = 7,
    parameter int ROWS     = (WARMUP + BLOCK + TAIL) / LANES,
    parameter int ROW_W    = $clog2(ROWS),
    parameter int ENGINE_W = $clog2(ENGINES),
    parameter int WINDOW_W = ENGINE_W + 1,
    parameter int SUB_W    = $clog2(BLOCK / LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input yblk_t i_y,

    output logic [ENGINES-1:0]            o_wr_en,
    output logic [ENGINES-1:0][ROW_W-1:0] o_wr_row,
    output logic [  LANES-1:0][ YQ_W-1:0] o_wr_samples,
    output logic [  LANES-1:0]            o_wr_mask,

    output logic [ENGINES-1:0]           o_start,
    output logic                         o_start_first,
    output logic                         o_start_lap,
    output logic                         o_start_tag,
    output logic [        1:0][YQ_W-1:0] o_start_history,

    output blk_hdr_t                o_entry_hdr,
    output logic     [WINDOW_W-1:0] o_entry_window,
    output logic     [   SUB_W-1:0] o_entry_sub
);

  localparam int SUBS = BLOCK / LANES;
  localparam int WARM_ROWS = WARMUP / LANES;
  localparam int TAIL_ROWS = TAIL / LANES;
  localparam int Y_SHIFT = Y_W - YQ_W;
  localparam int PORT_DELAY = 2;

  localparam logic signed [YQ_W:0] YQ_HIGH = (YQ_W + 1)'(2 ** (YQ_W - 1) - 1);
  localparam logic signed [YQ_W:0] YQ_LOW = -YQ_HIGH;

  localparam logic [SUB_W-1:0] LAST_SUB = SUB_W'(SUBS - 1);
  localparam logic [SUB_W-1:0] NEXT_SUB = SUB_W'(SUBS - WARM_ROWS);
  localparam logic [SUB_W-1:0] TAIL_SUBS = SUB_W'(TAIL_ROWS);
  localparam logic [SUB_W-1:0] HISTORY_SUB = SUB_W'(SUBS - WARM_ROWS - 1);

  typedef logic [WINDOW_W-1:0] window_t;

  // -------------------------------------------------------------------------
  // Input quantization
  // -------------------------------------------------------------------------
  // Round half up to the detector step, then clip symmetrically so that the
  // metric spread bound holds for any target.
  logic     [LANES-1:0][YQ_W-1:0] quantized;
  blk_hdr_t                       in_hdr_r;
  logic     [LANES-1:0][YQ_W-1:0] in_samples_r;
  logic     [LANES-1:0]           in_mask_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [ Y_W:0] rounded;
      logic signed [YQ_W:0] scaled;
      rounded = (Y_W + 1)'($signed(i_y.lane[l])) + (Y_W + 1)'(2 ** (Y_SHIFT - 1));
      scaled  = (YQ_W + 1)'(rounded >>> Y_SHIFT);
      if (scaled > YQ_HIGH) begin
        quantized[l] = YQ_W'(YQ_HIGH);
      end else if (scaled < YQ_LOW) begin
        quantized[l] = YQ_W'(YQ_LOW);
      end else begin
        quantized[l] = YQ_W'(scaled);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_hdr_r <= '0;
    end else begin
      in_hdr_r <= i_y.hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    in_samples_r <= quantized;
    for (int l = 0; l < LANES; l++) begin
      in_mask_r[l] <= (COUNT_W'(l) < i_y.hdr.count);
    end
  end

  // -------------------------------------------------------------------------
  // Gate position and window rotation
  // -------------------------------------------------------------------------
  // Block k of a gate is decided by window k, which holds input blocks
  // SUBS*k - WARM_ROWS to SUBS*k + SUBS + TAIL_ROWS - 1. Window k starts with
  // the first input block of block k, so a window starts only when it has
  // bits to decide. Its warm-up rows arrive earlier and are written ahead to
  // the next engine of the rotation, which has fetched those rows of its
  // previous window by then. The rotation runs on across gates.
  logic                   in_gate_r;
  logic    [   SUB_W-1:0] sub_r;
  logic                   head_r;
  window_t                window_r;
  window_t                free_r;

  logic                   accept;
  logic                   in_gate_nxt;
  logic                   has_samples;
  logic    [   SUB_W-1:0] sub_nxt;
  logic                   head_nxt;
  window_t                window_nxt;
  logic                   start;
  logic                   write_prev;
  logic                   write_next;
  logic    [ENGINE_W-1:0] other_engine;
  logic    [   ROW_W-1:0] own_row;
  logic    [   ROW_W-1:0] other_row;

  always_comb begin
    accept      = in_hdr_r.valid && (in_hdr_r.first || in_gate_r);
    has_samples = (in_hdr_r.count != '0);
    in_gate_nxt = accept ? !in_hdr_r.last : in_gate_r;

    if (in_hdr_r.first) begin
      sub_nxt    = '0;
      head_nxt   = 1'b1;
      window_nxt = free_r;
    end else begin
      sub_nxt    = (sub_r == LAST_SUB) ? '0 : sub_r + 1'b1;
      head_nxt   = head_r && (sub_r != LAST_SUB);
      window_nxt = (sub_r == LAST_SUB) ? window_r + 1'b1 : window_r;
    end

    start = accept && has_samples && (sub_nxt == '0);
    write_prev = accept && has_samples && !head_nxt && (sub_nxt < TAIL_SUBS);
    write_next = accept && has_samples && (sub_nxt >= NEXT_SUB);

    own_row = ROW_W'(sub_nxt) + ROW_W'(WARM_ROWS);
    other_engine = write_prev ? window_nxt[ENGINE_W-1:0] - 1'b1 : window_nxt[ENGINE_W-1:0] + 1'b1;
    other_row    = write_prev ? ROW_W'(sub_nxt) + ROW_W'(WARM_ROWS + SUBS)
                              : ROW_W'(sub_nxt - NEXT_SUB);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_gate_r <= 1'b0;
      sub_r     <= '0;
      head_r    <= 1'b0;
      window_r  <= '0;
      free_r    <= '0;
    end else if (accept) begin
      in_gate_r <= in_gate_nxt;
      sub_r     <= sub_nxt;
      head_r    <= head_nxt;
      window_r  <= window_nxt;
      if (start) begin
        free_r <= free_r + 1'b1;
      end
    end
  end

  assign o_entry_hdr    = in_hdr_r;
  assign o_entry_window = window_nxt;
  assign o_entry_sub    = sub_nxt;

  // -------------------------------------------------------------------------
  // Commands
  // -------------------------------------------------------------------------
  logic                             cmd_own_r;
  logic                             cmd_other_r;
  logic                             cmd_start_r;
  logic    [ENGINE_W-1:0]           cmd_own_engine_r;
  logic    [ENGINE_W-1:0]           cmd_other_engine_r;
  window_t                          cmd_start_window_r;
  logic    [   ROW_W-1:0]           cmd_own_row_r;
  logic    [   ROW_W-1:0]           cmd_other_row_r;
  logic                             cmd_first_r;
  logic                             cmd_tag_r;
  logic    [   LANES-1:0][YQ_W-1:0] cmd_samples_r;
  logic    [   LANES-1:0]           cmd_mask_r;
  logic    [         1:0][YQ_W-1:0] cmd_history_r;
  logic    [         1:0][YQ_W-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_own_r   <= 1'b0;
      cmd_other_r <= 1'b0;
      cmd_start_r <= 1'b0;
    end else begin
      cmd_own_r   <= accept && has_samples;
      cmd_other_r <= write_prev || write_next;
      cmd_start_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_own_engine_r   <= window_nxt[ENGINE_W-1:0];
    cmd_other_engine_r <= other_engine;
    cmd_start_window_r <= free_r;
    cmd_own_row_r      <= own_row;
    cmd_other_row_r    <= other_row;
    cmd_first_r        <= in_hdr_r.first;
    cmd_tag_r          <= in_hdr_r.tag;
    cmd_samples_r      <= in_samples_r;
    cmd_mask_r         <= in_mask_r;
    cmd_history_r      <= in_hdr_r.first ? '0 : tail_r;
  end

  // The last two samples of the input block ahead of a window's warm-up are
  // its history.
  always_ff @(posedge i_clk) begin
    if (accept && has_samples && (sub_nxt == HISTORY_SUB)) begin
      tail_r <= in_samples_r[LANES-1-:2];
    end
  end

  // -------------------------------------------------------------------------
  // Engine ports
  // -------------------------------------------------------------------------
  // The ports trail the commands by three stages, so that the level unit has
  // built a new gate's table from the taps of the start block's cycle before
  // its first window starts.
  logic [PORT_DELAY:0][ENGINES-1:0]            wr_en_r;
  logic [PORT_DELAY:0][ENGINES-1:0][ROW_W-1:0] wr_row_r;
  logic [PORT_DELAY:0][ENGINES-1:0]            start_r;
  logic [PORT_DELAY:0]                         start_first_r;
  logic [PORT_DELAY:0]                         start_lap_r;
  logic [PORT_DELAY:0]                         start_tag_r;
  logic [PORT_DELAY:0][        1:0][ YQ_W-1:0] start_history_r;
  logic [PORT_DELAY:0][  LANES-1:0][ YQ_W-1:0] samples_r;
  logic [PORT_DELAY:0][  LANES-1:0]            mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
      start_r <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        wr_en_r[0][e] <= (cmd_own_r && (cmd_own_engine_r == ENGINE_W'(e)))
                      || (cmd_other_r && (cmd_other_engine_r == ENGINE_W'(e)));
        start_r[0][e] <= cmd_start_r && (cmd_start_window_r[ENGINE_W-1:0] == ENGINE_W'(e));
      end
      for (int d = 1; d <= PORT_DELAY; d++) begin
        wr_en_r[d] <= wr_en_r[d-1];
        start_r[d] <= start_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      wr_row_r[0][e] <= (cmd_own_engine_r == ENGINE_W'(e)) ? cmd_own_row_r : cmd_other_row_r;
    end
    start_first_r[0]   <= cmd_first_r;
    start_lap_r[0]     <= cmd_start_window_r[ENGINE_W];
    start_tag_r[0]     <= cmd_tag_r;
    start_history_r[0] <= cmd_history_r;
    samples_r[0]       <= cmd_samples_r;
    mask_r[0]          <= cmd_mask_r;
    for (int d = 1; d <= PORT_DELAY; d++) begin
      wr_row_r[d]        <= wr_row_r[d-1];
      start_first_r[d]   <= start_first_r[d-1];
      start_lap_r[d]     <= start_lap_r[d-1];
      start_tag_r[d]     <= start_tag_r[d-1];
      start_history_r[d] <= start_history_r[d-1];
      samples_r[d]       <= samples_r[d-1];
      mask_r[d]          <= mask_r[d-1];
    end
  end

  assign o_wr_en         = wr_en_r[PORT_DELAY];
  assign o_wr_row        = wr_row_r[PORT_DELAY];
  assign o_wr_samples    = samples_r[PORT_DELAY];
  assign o_wr_mask       = mask_r[PORT_DELAY];
  assign o_start         = start_r[PORT_DELAY];
  assign o_start_first   = start_first_r[PORT_DELAY];
  assign o_start_lap     = start_lap_r[PORT_DELAY];
  assign o_start_tag     = start_tag_r[PORT_DELAY];
  assign o_start_history = start_history_r[PORT_DELAY];

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (ENGINES != 2 ** ENGINE_W || SUBS != 2 ** SUB_W || SUBS < 2) begin : g_bad_count
    $error("wgx_det_sched: ENGINES and BLOCK / LANES must be powers of two");
  end

  if (WARM_ROWS < 1 || TAIL_ROWS < 1 || WARM_ROWS + TAIL_ROWS > SUBS) begin : g_bad_overlap
    $error("wgx_det_sched: warm-up and tail must be nonzero and fit one block");
  end

  // Blocks of a gate are consecutive and open with a first block.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_y.hdr.valid || (i_y.hdr.first != in_gate_nxt));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_y.hdr.valid || i_y.hdr.count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_y.hdr.valid || i_y.hdr.last || i_y.hdr.count == COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_y.hdr.valid || !i_y.hdr.last || i_y.hdr.count < COUNT_W'(LANES));

  // Windows go to the engines in strict rotation, one at a time, and a block
  // belongs to the window started last.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(start_r[0]) <= 1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start || (window_nxt == free_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && has_samples) || start
                                                            || (window_nxt + 1'b1 == free_r));

  // A block feeds at most two windows, on different engines.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_prev && write_next));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(wr_en_r[0]) <= 2);

endmodule
