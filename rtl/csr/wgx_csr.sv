// ---------------------------------------------------------------------------
// wgx_csr.sv  AXI4-Lite registers and command staging
// ---------------------------------------------------------------------------

module wgx_csr
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [              2:0] i_axil_awprot,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [              2:0] i_axil_arprot,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,

    // Setup
    output setup_t                  o_setup,
    output logic                    o_commit_pending,
    output logic   [USER_LEN_W-1:0] o_shadow_user_len,
    input  logic                    i_commit,
    output logic   [           1:0] o_channel_id,

    // Queue
    output logic        o_push,
    output desc_t       o_push_desc,
    output logic        o_abort,
    input  logic        i_queue_full,
    input  logic  [4:0] i_queue_count,

    // Status and interrupts
    input  logic [          31:0] i_status,
    input  logic [IRQ_CAUSES-1:0] i_irq_set,
    output logic                  o_irq,

    // Counters, DMA and user pattern
    input  counters_t                     i_counters,
    input  cnt_t                          i_pred_err,
    output dma_window_t [DMA_CLIENTS-1:0] o_windows,
    input  logic        [           15:0] i_ring_wr,
    output logic        [           15:0] o_ring_rd,
    output logic                          o_user_we,
    output logic        [            6:0] o_user_addr,
    output logic        [           31:0] o_user_wdata
);

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam int STATUS_PRIMARY_BUSY = 0;
  localparam int STATUS_SETUP_COMMIT = 7;
  localparam int STATUS_ABORT_FULL = 8;
  localparam logic [31:0] STATUS_HOST_MASK = 32'h0000_005F;

  localparam logic [3:0] PAGE_CONTROL = 4'h0;
  localparam logic [3:0] PAGE_SETUP = 4'h1;
  localparam logic [3:0] PAGE_DMA = 4'h2;
  localparam logic [3:0] PAGE_COUNTER = 4'h3;
  localparam logic [3:0] PAGE_USER_LO = 4'h8;
  localparam logic [3:0] PAGE_USER_HI = 4'h9;

  localparam int STAGE_WORDS = DESC_WORDS - 1;

  typedef logic [7:0] offset_t;

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------
  logic                                      aw_held_r;
  logic    [AXIL_ADDR_W-1:0]                 awaddr_r;
  logic                                      w_held_r;
  logic    [AXIL_DATA_W-1:0]                 wdata_r;
  logic                                      bvalid_r;
  logic    [            1:0]                 bresp_r;

  logic                                      rd_busy_r;
  logic                                      rd_stage_r;
  logic    [            3:0]                 rd_page_r;
  logic    [           31:0]                 rd_control_r;
  logic                                      rd_control_hit_r;
  logic    [           31:0]                 rd_setup_r;
  logic                                      rd_setup_hit_r;
  logic    [           31:0]                 rd_dma_r;
  logic                                      rd_dma_hit_r;
  logic    [           31:0]                 rd_counter_r;
  logic                                      rd_counter_hit_r;
  logic                                      rvalid_r;
  logic    [           31:0]                 rdata_r;
  logic    [            1:0]                 rresp_r;

  logic                                      snap_valid_r;
  logic    [            4:0]                 snap_index_r;
  logic    [     CNT_W-33:0]                 snap_high_r;

  logic                                      commit_pending_r;
  logic    [ IRQ_CAUSES-1:0]                 irq_status_r;
  logic    [ IRQ_CAUSES-1:0]                 irq_enable_r;
  logic                                      irq_r;
  logic    [            1:0]                 channel_id_r;
  logic    [STAGE_WORDS-1:0][          31:0] stage_r;
  logic    [DMA_CLIENTS-1:0][AXI_ADDR_W-1:8] window_base_r;
  logic    [DMA_CLIENTS-1:0][          31:8] window_size_r;
  logic    [           15:0]                 ring_rd_r;
  logic                                      user_we_r;
  logic    [            6:0]                 user_addr_r;
  logic    [           31:0]                 user_wdata_r;

  // -------------------------------------------------------------------------
  // Write channel
  // -------------------------------------------------------------------------
  logic                                      aw_hs;
  logic                                      w_hs;
  logic                                      have_aw;
  logic                                      have_w;
  logic    [AXIL_ADDR_W-1:0]                 wr_addr;
  logic    [           31:0]                 wr_data;
  logic    [            3:0]                 wr_page;
  offset_t                                   wr_offset;
  logic                                      wr_is_word7;
  logic                                      wr_is_abort;
  logic                                      wr_fire;

  assign o_axil_awready = i_rst_n && !aw_held_r && !bvalid_r;
  assign o_axil_wready  = i_rst_n && !w_held_r && !bvalid_r;
  assign o_axil_bvalid  = bvalid_r;
  assign o_axil_bresp   = bresp_r;

  assign aw_hs          = i_axil_awvalid && o_axil_awready;
  assign w_hs           = i_axil_wvalid && o_axil_wready;
  assign have_aw        = aw_held_r || aw_hs;
  assign have_w         = w_held_r || w_hs;
  assign wr_addr        = aw_held_r ? awaddr_r : i_axil_awaddr;
  assign wr_data        = w_held_r ? wdata_r : i_axil_wdata;
  assign wr_page        = wr_addr[11:8];
  assign wr_offset      = {wr_addr[7:2], 2'b00};

  assign wr_is_word7    = (wr_page == PAGE_CONTROL) && (wr_offset == REG_QUEUE_WORD7[7:0]);
  assign wr_is_abort    = wr_is_word7 && (stage_r[0][7:0] == OP_ABORT);

  assign wr_fire        = have_aw && have_w;

  // -------------------------------------------------------------------------
  // Write decode
  // -------------------------------------------------------------------------
  logic                   wr_slverr;
  logic                   commit_set;
  logic [ IRQ_CAUSES-1:0] irq_clear;
  logic                   irq_enable_we;
  logic                   channel_we;
  logic [STAGE_WORDS-1:0] stage_we;
  logic                   push;
  logic                   abort;
  logic                   queue_refused;
  logic                   shadow_we;
  logic                   setup_write_hit;
  logic [DMA_CLIENTS-1:0] base_lo_we;
  logic [DMA_CLIENTS-1:0] base_hi_we;
  logic [DMA_CLIENTS-1:0] size_we;
  logic                   ring_rd_we;
  logic                   user_we;

  always_comb begin
    wr_slverr     = 1'b0;
    commit_set    = 1'b0;
    irq_clear     = '0;
    irq_enable_we = 1'b0;
    channel_we    = 1'b0;
    stage_we      = '0;
    push          = 1'b0;
    abort         = 1'b0;
    queue_refused = 1'b0;
    shadow_we     = 1'b0;
    base_lo_we    = '0;
    base_hi_we    = '0;
    size_we       = '0;
    ring_rd_we    = 1'b0;
    user_we       = 1'b0;

    if (wr_fire) begin
      case (wr_page)
        PAGE_CONTROL: begin
          case (wr_offset)
            REG_CONTROL[7:0]:    commit_set = wr_data[0];
            REG_IRQ_STATUS[7:0]: irq_clear = wr_data[IRQ_CAUSES-1:0];
            REG_IRQ_ENABLE[7:0]: irq_enable_we = 1'b1;
            REG_CHANNEL_ID[7:0]: channel_we = 1'b1;
            REG_QUEUE_WORD7[7:0]: begin
              // An abort that finds four unfinished is refused like a push to
              // a full queue, so the write channel stays free for RING_RD.
              if (wr_is_abort && i_status[STATUS_ABORT_FULL]) begin
                queue_refused = 1'b1;
                wr_slverr    = 1'b1;
              end else if (wr_is_abort) begin
                abort = 1'b1;
              end else if (i_queue_full) begin
                queue_refused = 1'b1;
                wr_slverr    = 1'b1;
              end else begin
                push = 1'b1;
              end
            end
            default: begin
              wr_slverr = 1'b1;
              for (int i = 0; i < STAGE_WORDS; i++) begin
                if (wr_offset == offset_t'(32'(REG_QUEUE_WORD0[7:0]) + 4 * i)) begin
                  stage_we[i] = 1'b1;
                  wr_slverr   = 1'b0;
                end
              end
            end
          endcase
        end

        PAGE_SETUP: begin
          if (!setup_write_hit || commit_pending_r) begin
            wr_slverr = 1'b1;
          end else begin
            shadow_we = 1'b1;
          end
        end

        PAGE_DMA: begin
          wr_slverr = 1'b1;
          for (int c = 0; c < DMA_CLIENTS; c++) begin
            if (wr_offset == offset_t'(16 * c)) begin
              base_lo_we[c] = 1'b1;
              wr_slverr     = 1'b0;
            end
            if (wr_offset == offset_t'(16 * c + 4)) begin
              base_hi_we[c] = 1'b1;
              wr_slverr     = 1'b0;
            end
            if (wr_offset == offset_t'(16 * c + 8)) begin
              size_we[c] = 1'b1;
              wr_slverr  = 1'b0;
            end
          end
          if (wr_offset == REG_RING_RD[7:0]) begin
            ring_rd_we = 1'b1;
            wr_slverr  = 1'b0;
          end
        end

        PAGE_USER_LO, PAGE_USER_HI: begin
          if (i_status[STATUS_PRIMARY_BUSY]) begin
            wr_slverr = 1'b1;
          end else begin
            user_we = 1'b1;
          end
        end

        default: wr_slverr = 1'b1;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Push and abort
  // -------------------------------------------------------------------------
  // Both leave through a register to keep the AXI4-Lite write ports off the
  // queue and the engines. The staging words are taken one cycle after the
  // handshake, which is safe because the B response holds off every write
  // in that cycle.
  logic        push_r;
  logic        abort_r;
  logic [31:0] push_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r      <= 1'b0;
      abort_r     <= 1'b0;
      push_word_r <= '0;
    end else begin
      push_r  <= push;
      abort_r <= abort;
      if (push) begin
        push_word_r <= wr_data;
      end
    end
  end

  assign o_push  = push_r;
  assign o_abort = abort_r;

  always_comb begin
    for (int i = 0; i < STAGE_WORDS; i++) begin
      o_push_desc[i] = stage_r[i];
    end
    o_push_desc[DESC_WORDS-1] = push_word_r;
  end

  // -------------------------------------------------------------------------
  // Write handshake registers
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      awaddr_r  <= '0;
      w_held_r  <= 1'b0;
      wdata_r   <= '0;
      bvalid_r  <= 1'b0;
      bresp_r   <= AXI_RESP_OKAY;
    end else begin
      if (wr_fire) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        bvalid_r  <= 1'b1;
        bresp_r   <= wr_slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        aw_held_r <= have_aw;
        w_held_r  <= have_w;
        if (bvalid_r && i_axil_bready) begin
          bvalid_r <= 1'b0;
        end
      end
      if (aw_hs) begin
        awaddr_r <= i_axil_awaddr;
      end
      if (w_hs) begin
        wdata_r <= i_axil_wdata;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Control registers
  // -------------------------------------------------------------------------
  logic [IRQ_CAUSES-1:0] irq_cause;

  always_comb begin
    irq_cause               = i_irq_set;
    irq_cause[IRQ_OVERFLOW] = i_irq_set[IRQ_OVERFLOW] | queue_refused;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pending_r <= 1'b0;
      irq_status_r     <= '0;
      irq_enable_r     <= '0;
      irq_r            <= 1'b0;
      channel_id_r     <= '0;
      stage_r          <= '0;
      ring_rd_r        <= '0;
      window_base_r    <= '0;
      window_size_r    <= '0;
    end else begin
      // A commit clears the request even if a write sets it again in that
      // cycle, since the shadow cannot have changed while it was set.
      if (i_commit) begin
        commit_pending_r <= 1'b0;
      end else if (commit_set) begin
        commit_pending_r <= 1'b1;
      end

      irq_status_r <= (irq_status_r & ~irq_clear) | irq_cause;
      irq_r        <= |(irq_status_r & irq_enable_r);
      if (irq_enable_we) begin
        irq_enable_r <= wr_data[IRQ_CAUSES-1:0];
      end
      if (channel_we) begin
        channel_id_r <= wr_data[1:0];
      end

      for (int i = 0; i < STAGE_WORDS; i++) begin
        if (stage_we[i]) begin
          stage_r[i] <= wr_data;
        end
      end

      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (base_lo_we[c]) begin
          window_base_r[c][31:8] <= wr_data[31:8];
        end
        if (base_hi_we[c]) begin
          window_base_r[c][AXI_ADDR_W-1:32] <= wr_data[AXI_ADDR_W-33:0];
        end
        if (size_we[c]) begin
          window_size_r[c] <= wr_data[31:8];
        end
      end
      if (ring_rd_we) begin
        ring_rd_r <= wr_data[15:0];
      end
    end
  end

  // -------------------------------------------------------------------------
  // User pattern port
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      user_we_r    <= 1'b0;
      user_addr_r  <= '0;
      user_wdata_r <= '0;
    end else begin
      user_we_r <= user_we;
      if (user_we) begin
        user_addr_r  <= wr_addr[8:2];
        user_wdata_r <= wr_data;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Read channel
  // -------------------------------------------------------------------------
  logic           ar_hs;
  logic    [ 3:0] ar_page;
  offset_t        ar_offset;
  logic    [31:0] status_word;
  logic    [31:0] ar_control;
  logic           ar_control_hit;
  logic    [31:0] ar_dma;
  logic           ar_dma_hit;
  logic    [ 4:0] ar_counter_index;
  logic           ar_counter_high;
  logic           ar_counter_hit;
  cnt_t           ar_counter_value;
  logic    [31:0] ar_counter;
  logic    [31:0] rd_data;
  logic           rd_hit;
  logic    [31:0] setup_read_data;
  logic           setup_read_hit;

  assign o_axil_arready = i_rst_n && !rd_busy_r;
  assign o_axil_rvalid  = rvalid_r;
  assign o_axil_rdata   = rdata_r;
  assign o_axil_rresp   = rresp_r;

  assign ar_hs          = i_axil_arvalid && o_axil_arready;
  assign ar_page        = i_axil_araddr[11:8];
  assign ar_offset      = {i_axil_araddr[7:2], 2'b00};

  always_comb begin
    status_word                      = i_status & STATUS_HOST_MASK;
    status_word[STATUS_SETUP_COMMIT] = commit_pending_r;
  end

  // First stage, one word for each page
  always_comb begin
    ar_control     = '0;
    ar_control_hit = 1'b1;
    case (ar_offset)
      REG_ID[7:0]:          ar_control = BLOCK_ID;
      REG_VERSION[7:0]:     ar_control = BLOCK_VERSION;
      REG_CONTROL[7:0]:     ar_control[0] = commit_pending_r;
      REG_STATUS[7:0]:      ar_control = status_word;
      REG_IRQ_STATUS[7:0]:  ar_control[IRQ_CAUSES-1:0] = irq_status_r;
      REG_IRQ_ENABLE[7:0]:  ar_control[IRQ_CAUSES-1:0] = irq_enable_r;
      REG_CHANNEL_ID[7:0]:  ar_control[1:0] = channel_id_r;
      REG_DET_LATENCY[7:0]: ar_control = 32'(DET_LATENCY);
      REG_QUEUE_STATUS[7:0]: begin
        ar_control[4:0] = i_queue_count;
        ar_control[8]   = i_queue_full;
        ar_control[9]   = (i_queue_count == '0);
      end
      default: begin
        // Staging words are write-only and read as zero
        ar_control_hit = (ar_offset >= REG_QUEUE_WORD0[7:0]) && (ar_offset <= REG_QUEUE_WORD7[7:0]);
      end
    endcase
  end

  always_comb begin
    ar_dma     = '0;
    ar_dma_hit = 1'b0;
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (ar_offset == offset_t'(16 * c)) begin
        ar_dma     = {window_base_r[c][31:8], 8'h00};
        ar_dma_hit = 1'b1;
      end
      if (ar_offset == offset_t'(16 * c + 4)) begin
        ar_dma[AXI_ADDR_W-33:0] = window_base_r[c][AXI_ADDR_W-1:32];
        ar_dma_hit              = 1'b1;
      end
      if (ar_offset == offset_t'(16 * c + 8)) begin
        ar_dma     = {window_size_r[c], 8'h00};
        ar_dma_hit = 1'b1;
      end
    end
    if (ar_offset == REG_RING_WR[7:0]) begin
      ar_dma     = {16'h0000, i_ring_wr};
      ar_dma_hit = 1'b1;
    end
    if (ar_offset == REG_RING_RD[7:0]) begin
      ar_dma     = {16'h0000, ring_rd_r};
      ar_dma_hit = 1'b1;
    end
  end

  always_comb begin
    ar_counter_index = i_axil_araddr[7:3];
    ar_counter_high  = i_axil_araddr[2];
    ar_counter_hit   = (ar_counter_index < 5'(NUM_LIVE_COUNTERS));
    ar_counter_value = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (ar_counter_index == 5'(i)) ar_counter_value = i_counters[i];
    end
    if (ar_counter_index == 5'(CNT_PRED_ERR)) ar_counter_value = i_pred_err;
    ar_counter = '0;
    if (!ar_counter_high) begin
      ar_counter = ar_counter_value[31:0];
    end else if (snap_valid_r && snap_index_r == ar_counter_index) begin
      ar_counter[CNT_W-33:0] = snap_high_r;
    end else begin
      ar_counter[CNT_W-33:0] = ar_counter_value[CNT_W-1:32];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_stage_r       <= 1'b0;
      rd_page_r        <= '0;
      rd_control_r     <= '0;
      rd_control_hit_r <= 1'b0;
      rd_setup_r       <= '0;
      rd_setup_hit_r   <= 1'b0;
      rd_dma_r         <= '0;
      rd_dma_hit_r     <= 1'b0;
      rd_counter_r     <= '0;
      rd_counter_hit_r <= 1'b0;
      snap_valid_r     <= 1'b0;
      snap_index_r     <= '0;
      snap_high_r      <= '0;
    end else begin
      rd_stage_r <= ar_hs;
      if (ar_hs) begin
        rd_page_r        <= ar_page;
        rd_control_r     <= ar_control;
        rd_control_hit_r <= ar_control_hit;
        rd_setup_r       <= setup_read_data;
        rd_setup_hit_r   <= setup_read_hit;
        rd_dma_r         <= ar_dma;
        rd_dma_hit_r     <= ar_dma_hit;
        rd_counter_r     <= ar_counter;
        rd_counter_hit_r <= ar_counter_hit;
        // A low-word read holds the high bits for the matching high read
        if (ar_page == PAGE_COUNTER && ar_counter_hit) begin
          if (!ar_counter_high) begin
            snap_valid_r <= 1'b1;
            snap_index_r <= ar_counter_index;
            snap_high_r  <= ar_counter_value[CNT_W-1:32];
          end else if (snap_index_r == ar_counter_index) begin
            snap_valid_r <= 1'b0;
          end
        end
      end
    end
  end

  // Second stage, page select
  always_comb begin
    rd_data = '0;
    rd_hit  = 1'b0;
    case (rd_page_r)
      PAGE_CONTROL: begin
        rd_data = rd_control_r;
        rd_hit  = rd_control_hit_r;
      end
      PAGE_SETUP: begin
        rd_data = rd_setup_r;
        rd_hit  = rd_setup_hit_r;
      end
      PAGE_DMA: begin
        rd_data = rd_dma_r;
        rd_hit  = rd_dma_hit_r;
      end
      PAGE_COUNTER: begin
        rd_data = rd_counter_r;
        rd_hit  = rd_counter_hit_r;
      end
      PAGE_USER_LO, PAGE_USER_HI: rd_hit = 1'b1;
      default: rd_hit = 1'b0;
    endcase
    if (!rd_hit) begin
      rd_data = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= 1'b0;
      rvalid_r  <= 1'b0;
      rdata_r   <= '0;
      rresp_r   <= AXI_RESP_OKAY;
    end else begin
      if (ar_hs) begin
        rd_busy_r <= 1'b1;
      end else if (rvalid_r && i_axil_rready) begin
        rd_busy_r <= 1'b0;
      end
      if (rd_stage_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= rd_data;
        rresp_r  <= rd_hit ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (rvalid_r && i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Shadow and committed setup
  // -------------------------------------------------------------------------
  wgx_csr_setup u_setup (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (shadow_we),
      .i_write_offset   (wr_offset),
      .i_write_data     (wr_data),
      .o_write_hit      (setup_write_hit),
      .i_read_offset    (ar_offset),
      .o_read_hit       (setup_read_hit),
      .o_read_data      (setup_read_data),
      .i_commit         (i_commit),
      .o_setup          (o_setup),
      .o_shadow_user_len(o_shadow_user_len)
  );

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign o_commit_pending = commit_pending_r;
  assign o_channel_id     = channel_id_r;
  assign o_irq            = irq_r;
  assign o_ring_rd        = ring_rd_r;
  assign o_user_we        = user_we_r;
  assign o_user_addr      = user_addr_r;
  assign o_user_wdata     = user_wdata_r;

  always_comb begin
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      o_windows[c].base = {window_base_r[c], 8'h00};
      o_windows[c].size = {window_size_r[c], 8'h00};
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_rvalid && !i_axil_rready |=>
                   o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push && abort));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |-> !i_status[STATUS_ABORT_FULL]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push_r || abort_r) |-> !wr_fire);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> commit_pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> rd_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> !bvalid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_rvalid && o_axil_rresp != AXI_RESP_OKAY |-> o_axil_rdata == '0);

endmodule
