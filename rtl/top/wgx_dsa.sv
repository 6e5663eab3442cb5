// ---------------------------------------------------------------------------
// wgx_dsa.sv  Read-channel signal analyzer instance
// ---------------------------------------------------------------------------

module wgx_dsa
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC and servo
    input logic             i_sample_valid,
    input adc_t [LANES-1:0] i_sample,
    input logic             i_read_gate,
    input logic             i_index,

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

    // AXI4 write manager
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [           1:0] i_axi_bresp,

    output logic o_irq
);

  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  setup_t                           setup;
  logic                             commit_pending;
  logic          [  USER_LEN_W-1:0] shadow_user_len;
  logic                             commit;
  logic          [             1:0] channel_id;
  gate_ctx_t                        ctx;
  gate_ctx_t                        det_ctx;

  logic                             push;
  desc_t                            push_desc;
  logic                             abort;
  logic                             queue_full;
  logic                             queue_empty;
  logic          [             4:0] queue_count;
  logic                             head_valid;
  desc_t                            head_desc;
  logic                             pop;

  logic          [            31:0] status_word;
  logic          [  IRQ_CAUSES-1:0] ctrl_irq_set;
  logic          [  IRQ_CAUSES-1:0] irq_set;

  dma_window_t   [ DMA_CLIENTS-1:0] windows;
  dma_req_t                         rec_req;
  dma_req_t      [ DMA_CLIENTS-1:0] dma_req;
  dma_rsp_t      [ DMA_CLIENTS-1:0] dma_rsp;
  logic          [            15:0] ring_wr;
  logic          [            15:0] ring_rd;
  logic                             ring_full;
  logic                             record_written;
  logic                             bus_error;

  logic                             user_we;
  logic          [             6:0] user_addr;
  logic          [            31:0] user_wdata;

  counters_t                        counters;
  logic          [NUM_COUNTERS-1:0] saturated;
  logic                             meas_done;
  gate_summary_t                    gate_summary;
  logic                             count_stop;
  logic                             slip_unresolved;
  cnt_t                             pred_err;
  logic                             pred_err_saturated;
  np_tap_t       [             1:0] np_taps;
  pblk_t                            pblk;

  eng_cmd_t      [ CMD_ENGINES-1:0] eng_cmd;
  eng_rsp_t      [ CMD_ENGINES-1:0] eng_rsp;
  logic          [             1:0] avg_quarter;
  logic          [             6:0] user_raddr;
  logic          [            31:0] user_rdata;

  fvec_t                            fe;
  tvec_t                            tv;
  timing_probe_t                    timing_probe;
  rblk_t                            rblk;
  yblk_t                            yblk;
  eblk_t                            eblk;
  ablk_t                            ablk;
  bblk_t                            bblk;
  sblk_t                            sblk;
  cblk_t                            cblk;

  // -------------------------------------------------------------------------
  // Reset register
  // -------------------------------------------------------------------------
  // The reset port drives this one register, so that the reset tree starts
  // behind the clock tree and its paths meet hold without delay on every
  // control register.
  logic                             rst_n;

  always_ff @(posedge i_clk) begin
    rst_n <= i_rst_n;
  end

  // Handshakes and the interrupt follow the reset port itself, so that both
  // AXI ports are quiet from the first cycle of a reset although the registers
  // behind them take it one cycle later.
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_arready;
  logic axil_rvalid;
  logic irq;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;

  assign o_axil_awready = axil_awready && i_rst_n;
  assign o_axil_wready  = axil_wready && i_rst_n;
  assign o_axil_bvalid  = axil_bvalid && i_rst_n;
  assign o_axil_arready = axil_arready && i_rst_n;
  assign o_axil_rvalid  = axil_rvalid && i_rst_n;
  assign o_irq          = irq && i_rst_n;
  assign o_axi_awvalid  = axi_awvalid && i_rst_n;
  assign o_axi_wvalid   = axi_wvalid && i_rst_n;
  assign o_axi_bready   = axi_bready && i_rst_n;

  // -------------------------------------------------------------------------
  // Read gate
  // -------------------------------------------------------------------------
  // Every unit takes the qualified gate, which holds gates to the spacing
  // that the detector and the gate context queue are built for.
  logic read_gate;

  wgx_gate_qual u_gate_qual (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_read_gate(i_read_gate),
      .o_read_gate(read_gate)
  );

  // -------------------------------------------------------------------------
  // Registers, queue and dispatch
  // -------------------------------------------------------------------------
  wgx_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_setup          (setup),
      .o_commit_pending (commit_pending),
      .o_shadow_user_len(shadow_user_len),
      .i_commit         (commit),
      .o_channel_id     (channel_id),
      .o_push           (push),
      .o_push_desc      (push_desc),
      .o_abort          (abort),
      .i_queue_full     (queue_full),
      .i_queue_count    (queue_count),
      .i_status         (status_word),
      .i_irq_set        (irq_set),
      .o_irq            (irq),
      .i_counters       (counters),
      .i_pred_err       (pred_err),
      .o_windows        (windows),
      .i_ring_wr        (ring_wr),
      .o_ring_rd        (ring_rd),
      .o_user_we        (user_we),
      .o_user_addr      (user_addr),
      .o_user_wdata     (user_wdata)
  );

  wgx_cmd_queue u_cmd_queue (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push      (push),
      .i_push_desc (push_desc),
      .o_full      (queue_full),
      .o_empty     (queue_empty),
      .o_count     (queue_count),
      .o_head_valid(head_valid),
      .o_head      (head_desc),
      .i_pop       (pop)
  );

  wgx_cmd_ctrl u_cmd_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_read_gate         (read_gate),
      .i_index             (i_index),
      .i_head_valid        (head_valid),
      .i_head              (head_desc),
      .o_pop               (pop),
      .i_queue_count       (queue_count),
      .i_abort_desc        (push_desc),
      .i_windows           (windows),
      .i_queue_empty       (queue_empty),
      .i_abort             (abort),
      .i_setup             (setup),
      .i_commit_pending    (commit_pending),
      .i_shadow_user_len   (shadow_user_len),
      .o_commit            (commit),
      .i_channel_id        (channel_id),
      .o_ctx               (ctx),
      .i_counters          (counters),
      .i_saturated         (saturated),
      .i_meas_done         (meas_done),
      .i_gate_summary      (gate_summary),
      .o_count_stop        (count_stop),
      .i_chk_valid         (cblk.hdr.valid),
      .i_chk_first         (cblk.hdr.first),
      .i_chk_tag           (cblk.hdr.tag),
      .i_chk_lock_fail     (cblk.lock_fail),
      .i_chk_measure       (det_ctx.measure),
      .i_chk_measure_tag   (det_ctx.engine[ENG_PRIMARY].tag),
      .o_rec_req           (rec_req),
      .i_rec_rsp           (dma_rsp[DMA_RECORD]),
      .i_ring_full         (ring_full),
      .i_data_req          (dma_req[DMA_AVERAGE:DMA_STREAM]),
      .i_data_rsp          (dma_rsp[DMA_AVERAGE:DMA_STREAM]),
      .i_slip_unresolved   (slip_unresolved),
      .i_pred_err          (pred_err),
      .i_pred_err_saturated(pred_err_saturated),
      .i_np_taps           (np_taps),
      .o_eng_cmd           (eng_cmd),
      .i_eng_rsp           (eng_rsp),
      .o_status            (status_word),
      .o_irq_set           (ctrl_irq_set)
  );

  // -------------------------------------------------------------------------
  // Sample path
  // -------------------------------------------------------------------------
  wgx_frontend u_frontend (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_read_gate   (read_gate),
      .i_index       (i_index),
      .i_ctx         (ctx),
      .o_fe          (fe)
  );

  wgx_timing u_timing (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_fe   (fe),
      .i_ctx  (ctx),
      .i_ted  (yblk),
      .i_avg_quarter(avg_quarter),
      .o_tv   (tv),
      .o_probe(timing_probe)
  );

  wgx_repack u_repack (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_tv   (tv),
      .o_blk  (rblk)
  );

  wgx_equalizer u_equalizer (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_blk    (rblk),
      .i_ctx    (ctx),
      .i_chk    (cblk),
      .o_y      (yblk),
      .o_err    (eblk),
      .o_align  (ablk),
      .o_np_taps(np_taps),
      .o_eps    (pblk)
  );

  wgx_detector u_detector (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_y      (yblk),
      .i_ctx    (ctx),
      .i_np_taps(np_taps),
      .o_bits   (bblk)
  );

  // Units behind the detector take the context of the gate whose blocks
  // they see, which the dispatcher may have replaced by then.
  wgx_cmd_ctx_queue u_ctx_queue (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_start  (fe.start),
      .i_ctx    (ctx),
      .i_det_hdr(bblk.hdr),
      .o_det_ctx(det_ctx)
  );

  wgx_sync u_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_bits (bblk),
      .i_ctx  (det_ctx),
      .o_sync (sblk)
  );

  wgx_checker u_checker (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_sync      (sblk),
      .i_ctx       (det_ctx),
      .i_user_we   (user_we),
      .i_user_addr (user_addr),
      .i_user_wdata(user_wdata),
      .i_user_raddr(user_raddr),
      .o_user_rdata(user_rdata),
      .o_chk       (cblk)
  );

  wgx_stats u_stats (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_chk               (cblk),
      .i_err               (eblk),
      .i_eps               (pblk),
      .i_ctx               (det_ctx),
      .i_stop              (count_stop),
      .o_counters          (counters),
      .o_saturated         (saturated),
      .o_pred_err          (pred_err),
      .o_pred_err_saturated(pred_err_saturated),
      .o_meas_done         (meas_done),
      .o_gate_summary      (gate_summary),
      .o_slip_unresolved   (slip_unresolved)
  );

  // -------------------------------------------------------------------------
  // Engines
  // -------------------------------------------------------------------------
  wgx_averager u_averager (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_ctx       (det_ctx),
      .i_align     (ablk),
      .i_chk       (cblk),
      .i_cmd       (eng_cmd[ENG_PRIMARY]),
      .o_rsp       (eng_rsp[ENG_PRIMARY]),
      .o_quarter   (avg_quarter),
      .o_user_raddr(user_raddr),
      .i_user_rdata(user_rdata),
      .o_dma_req   (dma_req[DMA_AVERAGE]),
      .i_dma_rsp   (dma_rsp[DMA_AVERAGE])
  );

  wgx_capture u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_ctx         (det_ctx),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_read_gate   (read_gate),
      .i_fe          (fe),
      .i_rblk        (rblk),
      .i_align       (ablk),
      .i_err         (eblk),
      .i_chk         (cblk),
      .i_timing      (timing_probe),
      .i_cmd         (eng_cmd[ENG_CAPTURE]),
      .o_rsp         (eng_rsp[ENG_CAPTURE]),
      .o_dma_req     (dma_req[DMA_CAPTURE]),
      .i_dma_rsp     (dma_rsp[DMA_CAPTURE])
  );

  wgx_stream u_stream (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_ctx    (det_ctx),
      .i_chk    (cblk),
      .i_cmd    (eng_cmd[ENG_STREAM]),
      .i_window (windows[DMA_STREAM]),
      .o_rsp    (eng_rsp[ENG_STREAM]),
      .o_dma_req(dma_req[DMA_STREAM]),
      .i_dma_rsp(dma_rsp[DMA_STREAM])
  );

  wgx_histo u_histo (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_det_ctx     (det_ctx),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_read_gate   (read_gate),
      .i_fe          (fe),
      .i_rblk        (rblk),
      .i_yblk        (yblk),
      .i_err         (eblk),
      .i_cmd         (eng_cmd[ENG_HISTO]),
      .o_rsp         (eng_rsp[ENG_HISTO]),
      .o_dma_req     (dma_req[DMA_HISTO]),
      .i_dma_rsp     (dma_rsp[DMA_HISTO])
  );

  // -------------------------------------------------------------------------
  // DMA
  // -------------------------------------------------------------------------
  assign dma_req[DMA_RECORD] = rec_req;

  wgx_dma u_dma (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_windows       (windows),
      .i_req           (dma_req),
      .o_rsp           (dma_rsp),
      .i_ring_rd       (ring_rd),
      .o_ring_wr       (ring_wr),
      .o_ring_full     (ring_full),
      .o_record_written(record_written),
      .o_bus_error     (bus_error),
      .o_axi_awvalid   (axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_wvalid    (axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (axi_bready),
      .i_axi_bresp     (i_axi_bresp)
  );

  // -------------------------------------------------------------------------
  // Interrupt causes
  // -------------------------------------------------------------------------
  always_comb begin
    irq_set                = ctrl_irq_set;
    irq_set[IRQ_RECORD]    = ctrl_irq_set[IRQ_RECORD] | record_written;
    irq_set[IRQ_BUS_ERROR] = ctrl_irq_set[IRQ_BUS_ERROR] | bus_error;
  end

endmodule
