// ---------------------------------------------------------------------------
// wgx_capture_ring.sv  Sample ring of nine macros and its drain
// ---------------------------------------------------------------------------

module wgx_capture_ring
  import wgx_pkg::*;
  import wgx_capture_pkg::*;
#(
    parameter int CYCLES       = RING_CYCLES,
    parameter int BUFFER_WORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fill
    input  logic              i_clear,
    input  logic              i_write,
    input  logic [BEAT_W-1:0] i_data,
    input  logic              i_flush,
    output ptr_t              o_ptr,
    output ptr_t              o_total,

    // Drain
    input  logic              i_drain,
    input  ptr_t              i_drain_ptr,
    input  ptr_t              i_drain_beats,
    input  logic              i_discard,
    output logic              o_beat_valid,
    output logic [BEAT_W-1:0] o_beat_data,
    input  logic              i_beat_ready,
    output logic              o_idle
);

  localparam int READ_STAGES = 3;
  localparam int ENTRY_W = WORD_W + 2;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_WORDS + 1);
  localparam int CREDIT_W = BUFFER_COUNT_W + 1;

  // -------------------------------------------------------------------------
  // Write pointer and held half word
  // -------------------------------------------------------------------------
  ptr_t              ptr_r;
  ptr_t              total_r;
  logic [BEAT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ptr_r   <= '0;
      total_r <= '0;
    end else if (i_write) begin
      ptr_r <= (ptr_r == PTR_W'(CYCLES - 1)) ? '0 : ptr_r + 1'b1;
      if (total_r != PTR_W'(TOTAL_MAX)) begin
        total_r <= total_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && !ptr_r[0]) begin
      held_r <= i_data;
    end
  end

  assign o_ptr   = ptr_r;
  assign o_total = total_r;

  // -------------------------------------------------------------------------
  // Read issue
  // -------------------------------------------------------------------------
  ptr_t                      read_ptr_r;
  ptr_t                      read_left_r;
  logic                      read_go;
  logic                      read_one;
  logic [   READ_STAGES-1:0] stage_valid_r;
  logic [   READ_STAGES-1:0] stage_skip_r;
  logic [   READ_STAGES-1:0] stage_high_r;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic [      CREDIT_W-1:0] in_flight;

  always_comb begin
    in_flight = CREDIT_W'(buffer_count);
    for (int k = 0; k < READ_STAGES; k++) begin
      in_flight = in_flight + CREDIT_W'(stage_valid_r[k]);
    end
  end

  assign read_go  = read_left_r != '0 && !i_discard && in_flight < CREDIT_W'(BUFFER_WORDS);
  assign read_one = read_ptr_r[0] || read_left_r == PTR_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_discard) begin
      read_ptr_r  <= '0;
      read_left_r <= '0;
    end else if (i_drain) begin
      read_ptr_r  <= i_drain_ptr;
      read_left_r <= i_drain_beats;
    end else if (read_go) begin
      if (read_one) begin
        read_ptr_r  <= (read_ptr_r == PTR_W'(CYCLES - 1)) ? '0 : read_ptr_r + 1'b1;
        read_left_r <= read_left_r - 1'b1;
      end else begin
        read_ptr_r  <= (read_ptr_r == PTR_W'(CYCLES - 2)) ? '0 : read_ptr_r + PTR_W'(2);
        read_left_r <= read_left_r - PTR_W'(2);
      end
    end
  end

  // -------------------------------------------------------------------------
  // RAM port
  // -------------------------------------------------------------------------
  logic                   ram_ce_r;
  logic                   ram_we_r;
  logic [WORD_ADDR_W-1:0] ram_addr_r;
  logic [     WORD_W-1:0] ram_wdata_r;
  logic [     WORD_W-1:0] ram_rdata;
  logic                   write_word;
  logic                   flush_word;

  assign write_word = i_write && ptr_r[0];
  assign flush_word = i_flush && ptr_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_ce_r <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      ram_ce_r <= write_word || flush_word || read_go;
      ram_we_r <= write_word || flush_word;
    end
  end

  // The write data register loads every cycle, because a hold multiplexer
  // on its nine macro loads misses the clock.
  always_ff @(posedge i_clk) begin
    if (write_word || flush_word) begin
      ram_addr_r <= ptr_r[PTR_W-1:1];
    end else if (read_go) begin
      ram_addr_r <= read_ptr_r[PTR_W-1:1];
    end
    ram_wdata_r <= {write_word ? i_data : '0, held_r};
  end

  wgx_ram_sp #(
      .WIDTH     (WORD_W),
      .DEPTH     (CYCLES / 2),
      .ADDR_WIDTH(WORD_ADDR_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ce   (ram_ce_r),
      .i_we   (ram_we_r),
      .i_addr (ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(ram_rdata)
  );

  // -------------------------------------------------------------------------
  // Read pipeline
  // -------------------------------------------------------------------------
  // Stage 0 holds the address in the port register, stage 1 the macro
  // output, stage 2 the registered word.
  logic [WORD_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_discard) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[READ_STAGES-2:0], read_go};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_skip_r <= {stage_skip_r[READ_STAGES-2:0], read_ptr_r[0]};
    stage_high_r <= {stage_high_r[READ_STAGES-2:0], !(read_one && !read_ptr_r[0])};
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[READ_STAGES-2]) begin
      word_r <= ram_rdata;
    end
  end

  // -------------------------------------------------------------------------
  // Word buffer and beat output
  // -------------------------------------------------------------------------
  logic               push_ready;
  logic               entry_valid;
  logic               entry_pop;
  logic [ENTRY_W-1:0] entry;
  logic               entry_skip;
  logic               entry_high;
  logic               half_r;
  logic               beat_high;
  logic               beat_last;

  wgx_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage_valid_r[READ_STAGES-1]),
      .o_ready(push_ready),
      .i_data ({stage_skip_r[READ_STAGES-1], stage_high_r[READ_STAGES-1], word_r}),
      .o_valid(entry_valid),
      .i_ready(entry_pop),
      .o_data (entry),
      .o_count(buffer_count)
  );

  assign entry_skip   = entry[ENTRY_W-1];
  assign entry_high   = entry[ENTRY_W-2];
  assign beat_high    = entry_skip || half_r;
  assign beat_last    = beat_high || !entry_high;
  assign o_beat_valid = entry_valid && !i_discard;
  assign o_beat_data  = beat_high ? entry[WORD_W-1:BEAT_W] : entry[BEAT_W-1:0];
  assign entry_pop    = entry_valid && (i_discard || (i_beat_ready && beat_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_discard) begin
      half_r <= 1'b0;
    end else if (o_beat_valid && i_beat_ready) begin
      half_r <= !beat_last;
    end
  end

  assign o_idle = read_left_r == '0 && stage_valid_r == '0 && !entry_valid;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r[READ_STAGES-1] |-> push_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight <= CREDIT_W'(BUFFER_WORDS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && (i_flush || read_left_r != '0)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_r < PTR_W'(CYCLES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ptr_r < PTR_W'(CYCLES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> o_idle && !i_write);

endmodule
