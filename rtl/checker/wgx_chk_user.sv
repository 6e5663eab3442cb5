// ---------------------------------------------------------------------------
// wgx_chk_user.sv  User pattern memory and reference bit fetch
// ---------------------------------------------------------------------------

module wgx_chk_user
  import wgx_pkg::*;
#(
    parameter int CHUNK_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_user_we,
    input  logic [           6:0] i_user_addr,
    input  logic [          31:0] i_user_wdata,
    input  logic [           6:0] i_user_raddr,
    output logic [          31:0] o_user_rdata,
    input  logic                  i_start,
    input  logic                  i_stop,
    input  logic [USER_LEN_W-1:0] i_user_len,
    output logic                  o_chunk_valid,
    output logic [   CHUNK_W-1:0] o_chunk,
    input  logic                  i_chunk_take
);

  localparam int WORDS = USER_BITS / 32;
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int SHORT_LEN = CHUNK_W;
  localparam int SHORT_W = 3 * CHUNK_W;
  localparam int POS_W = USER_LEN_W;

  // -------------------------------------------------------------------------
  // Pattern memory
  // -------------------------------------------------------------------------
  // The memory keeps its contents through reset, as the register map asks.
  logic [31:0] mem_r[WORDS];

  always_ff @(posedge i_clk) begin
    if (i_user_we) begin
      mem_r[i_user_addr] <= i_user_wdata;
    end
  end

  // read port for the averager, apart from the fetch
  always_ff @(posedge i_clk) begin
    o_user_rdata <= mem_r[i_user_raddr];
  end

  // -------------------------------------------------------------------------
  // Stream geometry
  // -------------------------------------------------------------------------
  // The stream is the pattern repeated. A pattern shorter than one chunk is
  // unrolled into a short copy whose length is a whole number of patterns of
  // at least one chunk, so a chunk never wraps twice.
  logic [USER_LEN_W-1:0] len_in;
  logic [     POS_W-1:0] period_in;
  logic                  short_in;
  logic [USER_LEN_W-1:0] len_r;
  logic [     POS_W-1:0] period_r;
  logic                  short_r;
  logic [USER_LEN_W-1:0] len_cur;
  logic [   SHORT_W-1:0] short_bits;

  assign len_in   = (i_user_len == '0) ? USER_LEN_W'(1) : i_user_len;
  assign short_in = len_in < USER_LEN_W'(SHORT_LEN);
  assign len_cur  = i_start ? len_in : len_r;

  always_comb begin
    period_in = POS_W'(len_in);
    for (int l = 1; l < SHORT_LEN; l++) begin
      if (len_in == USER_LEN_W'(l)) begin
        period_in = POS_W'(l * ((SHORT_LEN + l - 1) / l));
      end
    end
  end

  always_comb begin
    short_bits = '0;
    for (int x = 0; x < SHORT_W; x++) begin
      for (int l = 1; l < SHORT_LEN; l++) begin
        if (len_cur == USER_LEN_W'(l)) begin
          short_bits[x] = mem_r[0][x%l];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Fetch pipeline
  // -------------------------------------------------------------------------
  // Stage 1 reads two words around the fetch position, stage 2 aligns them
  // and wraps to the pattern head. Both stages hold while the chunk waits.
  logic                  running_r;
  logic [     POS_W-1:0] fetch_r;
  logic [     POS_W-1:0] issue_pos;
  logic [     POS_W-1:0] issue_next;
  logic [       POS_W:0] issue_sum;
  logic                  issue;
  logic                  advance1;
  logic                  advance2;

  logic                  f1_valid_r;
  logic [          63:0] f1_words_r;
  logic [           4:0] f1_offset_r;
  logic [   CHUNK_W-1:0] f1_short_r;
  logic                  f1_short_sel_r;
  logic                  f1_wrap_r;
  logic [           4:0] f1_keep_r;

  logic                  f2_valid_r;
  logic [   CHUNK_W-1:0] f2_chunk_r;
  logic [   CHUNK_W-1:0] f2_chunk_nxt;

  logic [WORD_IDX_W-1:0] word_lo;
  logic [WORD_IDX_W-1:0] word_hi;
  logic [       POS_W:0] room;

  // The first chunk of a stream is the last chunk of the period, so the
  // fetch after it is at position 0 and the chunk has room for all its bits.
  assign issue_pos = i_start ? period_in - POS_W'(CHUNK_W) : fetch_r;
  assign issue_sum = (POS_W + 1)'(fetch_r) + (POS_W + 1)'(CHUNK_W);
  always_comb begin
    if (i_start) begin
      issue_next = '0;
    end else if (issue_sum >= (POS_W + 1)'(period_r)) begin
      issue_next = POS_W'(issue_sum - (POS_W + 1)'(period_r));
    end else begin
      issue_next = POS_W'(issue_sum);
    end
  end

  assign room = i_start ? (POS_W + 1)'(CHUNK_W) : (POS_W + 1)'(period_r) - (POS_W + 1)'(fetch_r);

  assign advance2 = !f2_valid_r || i_chunk_take;
  assign advance1 = !f1_valid_r || advance2;
  assign issue = i_start || (running_r && !i_stop && advance1);

  assign word_lo = WORD_IDX_W'(issue_pos >> 5);
  assign word_hi = word_lo + WORD_IDX_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      fetch_r   <= '0;
      len_r     <= USER_LEN_W'(1);
      period_r  <= POS_W'(SHORT_LEN);
      short_r   <= 1'b1;
    end else begin
      if (i_start) begin
        running_r <= 1'b1;
        len_r     <= len_in;
        period_r  <= period_in;
        short_r   <= short_in;
      end else if (i_stop) begin
        running_r <= 1'b0;
      end
      if (issue) begin
        fetch_r <= issue_next;
      end
    end
  end

  // stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r     <= 1'b0;
      f1_words_r     <= '0;
      f1_offset_r    <= '0;
      f1_short_r     <= '0;
      f1_short_sel_r <= 1'b0;
      f1_wrap_r      <= 1'b0;
      f1_keep_r      <= '0;
    end else if (i_start || i_stop || advance1) begin
      f1_valid_r <= issue;
      if (issue) begin
        f1_words_r     <= {mem_r[word_hi], mem_r[word_lo]};
        f1_offset_r    <= issue_pos[4:0];
        f1_short_r     <= CHUNK_W'(short_bits >> issue_pos);
        f1_short_sel_r <= i_start ? short_in : short_r;
        f1_wrap_r      <= room < (POS_W + 1)'(CHUNK_W);
        f1_keep_r      <= 5'(room);
      end
    end
  end

  // stage 2
  always_comb begin
    logic [CHUNK_W-1:0] aligned;
    logic [CHUNK_W-1:0] head;
    logic [        3:0] back;
    back    = '0;
    aligned = CHUNK_W'(f1_words_r >> f1_offset_r);
    head    = mem_r[0][CHUNK_W-1:0];
    if (f1_short_sel_r) begin
      f2_chunk_nxt = f1_short_r;
    end else begin
      f2_chunk_nxt = aligned;
      if (f1_wrap_r) begin
        for (int i = 0; i < CHUNK_W; i++) begin
          back = 4'(5'(i) - f1_keep_r);
          if (5'(i) >= f1_keep_r) begin
            f2_chunk_nxt[i] = head[back];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f2_valid_r <= 1'b0;
      f2_chunk_r <= '0;
    end else if (i_start || i_stop) begin
      f2_valid_r <= 1'b0;
    end else if (advance2) begin
      f2_valid_r <= f1_valid_r;
      f2_chunk_r <= f2_chunk_nxt;
    end
  end

  assign o_chunk_valid = f2_valid_r;
  assign o_chunk       = f2_chunk_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_chunk_take || o_chunk_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running_r || (fetch_r < period_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !running_r || (period_r >= POS_W'(CHUNK_W)));

endmodule
