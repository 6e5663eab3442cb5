// ---------------------------------------------------------------------------
// tb_cmdq_csr.sv  Registers, queue and dispatcher together
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam int WATCHDOG_CYCLES = 1000000;

  // -------------------------------------------------------------------------
  // Clock, reset and watchdog
  // -------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // -------------------------------------------------------------------------
  // Device under test
  // -------------------------------------------------------------------------
  wgx_axil_host u_host (.clk(clk));

  logic                             read_gate = 0;
  logic                             index = 0;

  setup_t                           setup;
  logic                             commit_pending;
  logic          [  USER_LEN_W-1:0] shadow_user_len;
  logic                             commit;
  logic          [             1:0] channel_id;
  gate_ctx_t                        ctx;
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
  logic                             irq;
  dma_window_t   [ DMA_CLIENTS-1:0] windows;
  dma_req_t                         rec_req;
  dma_rsp_t                         rec_rsp;
  dma_req_t      [   DMA_AVERAGE:0] data_req;
  dma_rsp_t      [   DMA_AVERAGE:0] data_rsp;
  logic          [            15:0] ring_wr = 0;
  logic          [            15:0] ring_rd;
  logic                             ring_full = 0;
  logic                             user_we;
  logic          [             6:0] user_addr;
  logic          [            31:0] user_wdata;
  counters_t                        counters;
  logic          [NUM_COUNTERS-1:0] saturated = '0;
  cnt_t                             pred_err;
  logic                             pred_sat = 0;
  np_tap_t       [             1:0] np_taps = '0;
  np_tap_t       [             1:0] exp_end_taps = '0;
  logic                             slip_unresolved = 0;
  logic                             meas_done = 0;
  gate_summary_t                    summary = '0;
  logic                             count_stop;
  logic          [  IRQ_CAUSES-1:0] tb_irq_set = '0;
  blk_hdr_t                         chk_hdr = '0;
  logic                             chk_lock_fail = 0;
  gate_ctx_t                        chk_ctx = '0;
  eng_cmd_t      [ CMD_ENGINES-1:0] eng_cmd;
  eng_rsp_t      [ CMD_ENGINES-1:0] eng_rsp;
  logic          [ CMD_ENGINES-1:0] eng_open;

  assign irq_set = ctrl_irq_set | tb_irq_set;

  wgx_csr u_csr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (u_host.awvalid),
      .o_axil_awready   (u_host.awready),
      .i_axil_awaddr    (u_host.awaddr),
      .i_axil_awprot    (3'b000),
      .i_axil_wvalid    (u_host.wvalid),
      .o_axil_wready    (u_host.wready),
      .i_axil_wdata     (u_host.wdata),
      .i_axil_wstrb     (4'hF),
      .o_axil_bvalid    (u_host.bvalid),
      .i_axil_bready    (u_host.bready),
      .o_axil_bresp     (u_host.bresp),
      .i_axil_arvalid   (u_host.arvalid),
      .o_axil_arready   (u_host.arready),
      .i_axil_araddr    (u_host.araddr),
      .i_axil_arprot    (3'b000),
      .o_axil_rvalid    (u_host.rvalid),
      .i_axil_rready    (u_host.rready),
      .o_axil_rdata     (u_host.rdata),
      .o_axil_rresp     (u_host.rresp),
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
      .i_clk       (clk),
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
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_read_gate         (read_gate),
      .i_index             (index),
      .i_head_valid        (head_valid),
      .i_head              (head_desc),
      .o_pop               (pop),
      .i_queue_empty       (queue_empty),
      .i_queue_count       (queue_count),
      .i_abort             (abort),
      .i_abort_desc        (push_desc),
      .i_setup             (setup),
      .i_commit_pending    (commit_pending),
      .i_shadow_user_len   (shadow_user_len),
      .o_commit            (commit),
      .i_channel_id        (channel_id),
      .i_windows           (windows),
      .o_ctx               (ctx),
      .i_counters          (counters),
      .i_saturated         (saturated),
      .i_meas_done         (meas_done),
      .i_gate_summary      (summary),
      .i_slip_unresolved   (slip_unresolved),
      .i_pred_err          (pred_err),
      .i_pred_err_saturated(pred_sat),
      .i_np_taps           (np_taps),
      .o_count_stop        (count_stop),
      .i_chk_valid         (chk_hdr.valid),
      .i_chk_first         (chk_hdr.first),
      .i_chk_tag           (chk_hdr.tag),
      .i_chk_lock_fail     (chk_lock_fail),
      .i_chk_measure       (chk_ctx.measure),
      .i_chk_measure_tag   (chk_ctx.engine[ENG_PRIMARY].tag),
      .o_eng_cmd           (eng_cmd),
      .i_eng_rsp           (eng_rsp),
      .o_rec_req           (rec_req),
      .i_rec_rsp           (rec_rsp),
      .i_ring_full         (ring_full),
      .i_data_req          (data_req),
      .i_data_rsp          (data_rsp),
      .o_status            (status_word),
      .o_irq_set           (ctrl_irq_set)
  );

  // -------------------------------------------------------------------------
  // Engine stand-ins and their DMA clients
  // -------------------------------------------------------------------------
  tb_engine_stub u_primary_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .i_cmd (eng_cmd[ENG_PRIMARY]),
      .o_rsp (eng_rsp[ENG_PRIMARY]),
      .o_open(eng_open[ENG_PRIMARY])
  );

  tb_engine_stub u_capture_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .i_cmd (eng_cmd[ENG_CAPTURE]),
      .o_rsp (eng_rsp[ENG_CAPTURE]),
      .o_open(eng_open[ENG_CAPTURE])
  );

  tb_engine_stub u_stream_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .i_cmd (eng_cmd[ENG_STREAM]),
      .o_rsp (eng_rsp[ENG_STREAM]),
      .o_open(eng_open[ENG_STREAM])
  );

  tb_engine_stub u_histo_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .i_cmd (eng_cmd[ENG_HISTO]),
      .o_rsp (eng_rsp[ENG_HISTO]),
      .o_open(eng_open[ENG_HISTO])
  );

  // Bytes and error of each data client as the DMA would report them
  logic [31:0] client_bytes[DMA_AVERAGE+1] = '{default: '0};
  logic        client_error[DMA_AVERAGE+1] = '{default: 1'b0};

  function automatic int client_of(int engine);
    case (engine)
      ENG_PRIMARY: return DMA_AVERAGE;
      ENG_CAPTURE: return DMA_CAPTURE;
      ENG_STREAM:  return DMA_STREAM;
      default:     return DMA_HISTO;
    endcase
  endfunction

  always_comb begin
    data_req = '0;
    data_rsp = '0;
    for (int e = 0; e < CMD_ENGINES; e++) data_req[client_of(e)].open = eng_open[e];
    for (int c = 0; c <= DMA_AVERAGE; c++) begin
      data_rsp[c].bytes = client_bytes[c];
      data_rsp[c].error = client_error[c];
    end
  end

  task automatic stub_config(int engine, bit manual, int delay = 20, status_e status = ST_DONE,
                             int abort_delay = 6, bit keep_status = 0, bit open_region = 0,
                             logic [3:0] flags = '0);
    case (engine)
      ENG_PRIMARY:
      u_primary_unit.configure(manual, delay, status, abort_delay, keep_status, open_region, flags);
      ENG_CAPTURE:
      u_capture_unit.configure(manual, delay, status, abort_delay, keep_status, open_region, flags);
      ENG_STREAM:
      u_stream_unit.configure(manual, delay, status, abort_delay, keep_status, open_region, flags);
      default:
      u_histo_unit.configure(manual, delay, status, abort_delay, keep_status, open_region, flags);
    endcase
  endtask

  task automatic stub_defaults();
    for (int e = 0; e < CMD_ENGINES; e++) stub_config(e, 0);
    u_primary_unit.restart(32'hA000_0000);
    u_capture_unit.restart(32'hC000_0000);
    u_stream_unit.restart(32'h5000_0000);
    u_histo_unit.restart(32'hB000_0000);
    for (int c = 0; c <= DMA_AVERAGE; c++) begin
      client_bytes[c] = '0;
      client_error[c] = 1'b0;
    end
  endtask

  task automatic stub_finish(int engine);
    case (engine)
      ENG_PRIMARY: u_primary_unit.finish();
      ENG_CAPTURE: u_capture_unit.finish();
      ENG_STREAM:  u_stream_unit.finish();
      default:     u_histo_unit.finish();
    endcase
  endtask

  function automatic result_t stub_result(int engine);
    case (engine)
      ENG_PRIMARY: return u_primary_unit.result;
      ENG_CAPTURE: return u_capture_unit.result;
      ENG_STREAM:  return u_stream_unit.result;
      default:     return u_histo_unit.result;
    endcase
  endfunction

  function automatic int stub_arms(int engine);
    case (engine)
      ENG_PRIMARY: return u_primary_unit.arms;
      ENG_CAPTURE: return u_capture_unit.arms;
      ENG_STREAM:  return u_stream_unit.arms;
      default:     return u_histo_unit.arms;
    endcase
  endfunction

  function automatic int stub_aborts(int engine);
    case (engine)
      ENG_PRIMARY: return u_primary_unit.aborts;
      ENG_CAPTURE: return u_capture_unit.aborts;
      ENG_STREAM:  return u_stream_unit.aborts;
      default:     return u_histo_unit.aborts;
    endcase
  endfunction

  function automatic bit stub_busy(int engine);
    case (engine)
      ENG_PRIMARY: return u_primary_unit.busy;
      ENG_CAPTURE: return u_capture_unit.busy;
      ENG_STREAM:  return u_stream_unit.busy;
      default:     return u_histo_unit.busy;
    endcase
  endfunction

  function automatic int stub_protocol_errors();
    return u_primary_unit.protocol_errors + u_capture_unit.protocol_errors +
           u_stream_unit.protocol_errors + u_histo_unit.protocol_errors;
  endfunction

  function automatic logic stub_tag(int engine);
    case (engine)
      ENG_PRIMARY: return u_primary_unit.tag;
      ENG_CAPTURE: return u_capture_unit.tag;
      ENG_STREAM:  return u_stream_unit.tag;
      default:     return u_histo_unit.tag;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Statistics stand-in
  // -------------------------------------------------------------------------
  // Counter i advances by i + 1 each cycle while a measure counts. It clears
  // and starts a few cycles after a context with cmd_first appears, and stops
  // at once on the stop pulse or an exact stop.
  logic counting = 0;
  logic cnt_manual = 0;
  logic first_seen = 0;
  int   start_delay = -1;
  int   stop_pulses = 0;
  cnt_t cnt_r            [NUM_LIVE_COUNTERS];

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) counters[i] = cnt_r[i];
    pred_err = cnt_r[CNT_PRED_ERR];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_LIVE_COUNTERS; i++) cnt_r[i] <= '0;
      counting    <= 1'b0;
      first_seen  <= 1'b0;
      start_delay <= -1;
    end else if (!cnt_manual) begin
      first_seen <= ctx.measure && ctx.cmd_first;
      if (ctx.measure && ctx.cmd_first && !first_seen) start_delay <= 8;
      else if (start_delay > 0) start_delay <= start_delay - 1;
      if (start_delay == 1) begin
        for (int i = 0; i < NUM_LIVE_COUNTERS; i++) cnt_r[i] <= '0;
        counting <= 1'b1;
      end else if (counting && !count_stop && !meas_done) begin
        for (int i = 0; i < NUM_LIVE_COUNTERS; i++) cnt_r[i] <= cnt_r[i] + cnt_t'(i) + 1'b1;
      end
      if (count_stop || meas_done) begin
        counting    <= 1'b0;
        start_delay <= -1;
      end
    end
    if (rst_n && count_stop) stop_pulses <= stop_pulses + 1;
  end

  // -------------------------------------------------------------------------
  // Record client stand-in and scoreboard
  // -------------------------------------------------------------------------
  typedef struct {
    logic [7:0]            opcode;
    logic [7:0]            status;
    logic [15:0]           cookie;
    logic [3:0]            cause;
    bit                    with_counters;
    bit                    det_mode;
    logic [3:0]            flags;
    logic [AXI_ADDR_W-1:0] address;
    logic [31:0]           length;
    result_t               result;
  } exp_record_t;

  exp_record_t        expected           [           $];
  logic        [31:0] rec_words          [RECORD_WORDS];
  int                 rec_beat = 0;
  int                 records_seen = 0;
  int                 rec_ready_pct = 60;
  logic               rec_ready_r = 0;

  assign rec_rsp = '{ready: rec_ready_r, done: 1'b0, full: 1'b0, error: 1'b0, bytes: '0};

  function automatic void expect_record(logic [7:0] opcode, status_e status, logic [15:0] cookie,
                                        desc_error_e cause = DERR_NONE, bit with_counters = 0);
    exp_record_t e;
    e.opcode        = opcode;
    e.status        = status;
    e.cookie        = cookie;
    e.cause         = cause;
    e.with_counters = with_counters;
    e.det_mode      = 1'b0;
    e.flags         = '0;
    e.address       = '0;
    e.length        = '0;
    e.result        = '0;
    expected.push_back(e);
  endfunction

  // Window bases as written by the host, for the ADDRESS words
  logic [AXI_ADDR_W-1:0] win_base[DMA_CLIENTS] = '{default: '0};

  function automatic void expect_engine(logic [7:0] opcode, status_e status, logic [15:0] cookie,
                                        int engine, logic [31:0] offset, logic [31:0] length = 0,
                                        logic [3:0] flags = 0, bit with_result = 1);
    exp_record_t e;
    e.opcode        = opcode;
    e.status        = status;
    e.cookie        = cookie;
    e.cause         = DERR_NONE;
    e.with_counters = 0;
    e.det_mode      = 1'b0;
    e.flags         = flags;
    e.address       = win_base[client_of(engine)] + AXI_ADDR_W'({offset[31:8], 8'h00});
    e.length        = length;
    e.result        = with_result ? stub_result(engine) : '0;
    expected.push_back(e);
  endfunction

  task automatic check_record();
    exp_record_t e;
    logic [31:0] exp_word;
    if (expected.size() == 0) begin
      $error("record %0d arrived with none expected (head %h)", records_seen, rec_words[0]);
      errors++;
      return;
    end
    e = expected.pop_front();
    exp_word = {e.cookie, e.status, e.opcode};
    if (rec_words[0] !== exp_word) begin
      $error("record %0d head %h, expected %h", records_seen, rec_words[0], exp_word);
      errors++;
    end
    exp_word = {20'h0, e.cause, 4'h0, e.flags};
    if (e.with_counters) begin
      exp_word[0] = |{pred_sat, saturated};
      exp_word[2] = exp_word[2] | slip_unresolved;
    end
    if (rec_words[1] !== exp_word) begin
      $error("record %0d flags %h, expected %h", records_seen, rec_words[1], exp_word);
      errors++;
    end
    if (rec_words[2] !== 32'(records_seen)) begin
      $error("record %0d sequence %0d", records_seen, rec_words[2]);
      errors++;
    end
    exp_word = e.with_counters ? 32'({pred_sat, saturated}) : 32'h0;
    if (rec_words[3] !== exp_word) begin
      $error("record %0d saturated %h, expected %h", records_seen, rec_words[3], exp_word);
      errors++;
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      cnt_t exp_cnt;
      exp_cnt = e.with_counters ? cnt_r[i] : '0;
      if ({rec_words[5+2*i], rec_words[4+2*i]} !== {16'h0, exp_cnt}) begin
        $error("record %0d counter %0d %h_%h, expected %h", records_seen, i, rec_words[5+2*i],
               rec_words[4+2*i], exp_cnt);
        errors++;
      end
    end
    if ({rec_words[57], rec_words[56]} !== {24'h0, e.address}) begin
      $error("record %0d address %h_%h, expected %h", records_seen, rec_words[57], rec_words[56],
             e.address);
      errors++;
    end
    if (rec_words[58] !== e.length) begin
      $error("record %0d length %h, expected %h", records_seen, rec_words[58], e.length);
      errors++;
    end
    // A measure gives its mode, the taps at its end and PRED_ERR
    if (e.opcode == OP_MEASURE && e.cause == DERR_NONE && e.status != ST_FLUSHED) begin
      e.result[0] = 32'(e.det_mode);
      e.result[1] = {7'h0, exp_end_taps[1], 7'h0, exp_end_taps[0]};
    end
    if (e.with_counters) begin
      e.result[2] = cnt_r[CNT_PRED_ERR][31:0];
      e.result[3] = 32'(cnt_r[CNT_PRED_ERR][CNT_W-1:32]);
    end
    for (int w = 0; w < RESULT_WORDS; w++) begin
      if (rec_words[59+w] !== e.result[w]) begin
        $error("record %0d result word %0d is %h, expected %h", records_seen, 59 + w,
               rec_words[59+w], e.result[w]);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_beat    <= 0;
      rec_ready_r <= 1'b0;
    end else begin
      if (rec_req.valid && rec_ready_r) begin
        for (int k = 0; k < 4; k++) rec_words[4*rec_beat+k] = rec_req.data[32*k+:32];
        if (rec_beat == RECORD_BEATS - 1) begin
          check_record();
          records_seen = records_seen + 1;
          rec_beat <= 0;
        end else begin
          rec_beat <= rec_beat + 1;
        end
      end
      rec_ready_r <= !ring_full && (($urandom % 100) < rec_ready_pct);
    end
  end

  // -------------------------------------------------------------------------
  // Host access
  // -------------------------------------------------------------------------
  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [1:0] exp_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    u_host.write(addr, data, resp);
    @(negedge clk);
    if (resp !== exp_resp) begin
      $error("write %h = %h answered %0d, expected %0d", addr, data, resp, exp_resp);
      errors++;
    end
    if (resp == AXI_RESP_OKAY && addr >= 12'h200 && addr < 12'h250) begin
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (addr == 12'(12'h200 + 16 * c)) win_base[c][31:8] = data[31:8];
        if (addr == 12'(12'h204 + 16 * c)) win_base[c][AXI_ADDR_W-1:32] = data[7:0];
      end
    end
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp_data,
                          input logic [1:0] exp_resp = AXI_RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    u_host.read(addr, data, resp);
    @(negedge clk);
    if (data !== exp_data || resp !== exp_resp) begin
      $error("read %h = %h resp %0d, expected %h resp %0d", addr, data, resp, exp_data, exp_resp);
      errors++;
    end
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_host.read(addr, data, resp);
    @(negedge clk);
  endtask

  // A write whose AW and W both handshake at the next rising edge
  task automatic axil_write_now(input logic [11:0] addr, input logic [31:0] data);
    bit taken;
    u_host.write_offer(addr, data, taken);
    @(negedge clk);
    if (!taken) begin
      $error("write to %h not taken in the planned cycle", addr);
      errors++;
    end
  endtask

  task automatic axil_finish_b(output logic [1:0] resp);
    u_host.finish_write(resp);
    @(negedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Register model
  // -------------------------------------------------------------------------
  typedef enum {
    K_NONE,
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_CONTROL,
    K_USER,
    K_COUNTER
  } kind_e;

  function automatic kind_e reg_kind(logic [11:0] a);
    if (a inside {12'h000, 12'h004, 12'h00C, 12'h01C, 12'h040, 12'h250}) return K_RO;
    if (a == 12'h008) return K_CONTROL;
    if (a == 12'h010) return K_W1C;
    if (a inside {12'h014, 12'h018, 12'h254}) return K_RW;
    if (a >= 12'h020 && a <= 12'h03C) return K_WO;
    if (a >= 12'h100 && a < 12'h200 && setup_mask(a) != 0) return K_RW;
    if (a >= 12'h200 && a < 12'h250 && a[3:0] != 4'hC) return K_RW;
    if (a >= 12'h300 && a < 12'h300 + 8 * NUM_LIVE_COUNTERS) return K_COUNTER;
    if (a >= 12'h800 && a <= 12'h9FC) return K_USER;
    return K_NONE;
  endfunction

  function automatic logic [31:0] setup_mask(logic [11:0] a);
    case (a)
      12'h100: return 32'h0000_1F01;
      12'h104: return 32'h0000_0FFF;
      12'h108: return 32'h03FF_1F01;
      12'h10C: return 32'h0000_FFFF;
      12'h110: return 32'h0000_03FF;
      12'h114: return 32'hFFFF_FFFF;
      12'h118: return 32'h1F1F_1F1F;
      12'h11C: return 32'h0001_FFFF;
      12'h120: return 32'h03FF_0FFF;
      12'h124: return 32'h0003_FFFF;
      12'h128: return 32'h0000_FFFF;
      12'h158: return 32'h0001_1F0F;
      12'h15C: return 32'h0000_03FF;
      12'h170: return 32'hFFFF_FFFF;
      12'h174: return 32'h0000_001F;
      12'h178: return 32'hFFFF_FFFF;
      12'h180: return 32'h0000_FFFF;
      12'h184: return 32'hFFFF_FFFF;
      12'h188: return 32'h00FF_FFFF;
      12'h18C: return 32'hFFFF_FFFF;
      12'h190: return 32'h0000_001F;
      12'h194: return 32'h0000_1FFF;
      12'h198: return 32'h0000_0337;
      12'h19C: return 32'h01FF_01FF;
      12'h1A0: return 32'h0000_1F03;
      default: begin
        if (a >= 12'h130 && a <= 12'h154) return 32'h0000_03FF;
        if (a >= 12'h160 && a <= 12'h16C) return 32'h0000_03FF;
        return 32'h0;
      end
    endcase
  endfunction

  function automatic logic [31:0] rw_mask(logic [11:0] a);
    if (a == 12'h014) return 32'h3F;
    if (a == 12'h018) return 32'h3;
    if (a == 12'h254) return 32'hFFFF;
    if (a >= 12'h200 && a < 12'h250) begin
      if (a[3:0] == 4'h4) return 32'hFF;
      return 32'hFFFF_FF00;
    end
    return setup_mask(a);
  endfunction

  function automatic logic [31:0] reset_value(logic [11:0] a);
    case (a)
      12'h000: return 32'h5747_5844;
      12'h004: return 32'h0001_0001;
      12'h01C: return 32'd256;
      12'h040: return 32'h200;
      12'h100: return 32'h0000_0C01;
      12'h104: return 32'h0000_0100;
      12'h108: return 32'h00C8_0801;
      12'h10C: return 32'h0000_0100;
      12'h114: return 32'h2000_0000;
      12'h118: return 32'h1006_0E06;
      12'h11C: return 32'h0001_0100;
      12'h120: return 32'h00F0_0008;
      12'h128: return 32'h0000_0400;
      12'h140: return 32'd256;
      12'h158: return 32'h0000_0D04;
      12'h15C: return 32'd64;
      12'h160: return 32'd64;
      12'h164: return 32'd64;
      12'h168: return 32'h3C0;
      12'h16C: return 32'h3C0;
      12'h170: return 32'h1ACF_FC1D;
      12'h174: return 32'd3;
      12'h178: return 32'h0800_0000;
      12'h180: return 32'd64;
      12'h184: return 32'h0040_0400;
      12'h188: return 32'h0004_0404;
      12'h18C: return 32'd100000;
      12'h190: return 32'd4;
      12'h194: return 32'd4096;
      12'h198: return 32'h13;
      12'h1A0: return 32'h800;
      default: return 32'h0;
    endcase
  endfunction

  logic [31:0] model[1024];

  task automatic model_reset();
    for (int i = 0; i < 1024; i++) model[i] = reset_value(12'(4 * i));
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  task automatic do_reset(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    expected.delete();
    records_seen = 0;
    stub_defaults();
    win_base = '{default: '0};
    slip_unresolved = 1'b0;
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic gate_pulse(int high_cycles, int low_cycles = 64);
    @(negedge clk);
    read_gate = 1'b1;
    repeat (high_cycles) @(negedge clk);
    read_gate = 1'b0;
    repeat (low_cycles) @(negedge clk);
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_records(int timeout = 4000);
    int t;
    t = 0;
    while (expected.size() != 0 && t < timeout) begin
      @(negedge clk);
      t++;
    end
    if (expected.size() != 0) begin
      $error("%0d records still missing", expected.size());
      errors++;
      expected.delete();
    end
    idle(4);
  endtask

  function automatic desc_t make_desc(opcode_e op, logic [15:0] cookie, logic [1:0] channel = 0,
                                      bit commit_flag = 0, bit wait_index = 0);
    desc_t d;
    d    = '0;
    d[0] = {cookie, 2'b00, commit_flag, wait_index, 2'b00, channel, op};
    return d;
  endfunction

  task automatic push_desc_words(desc_t d, logic [1:0] exp_resp = AXI_RESP_OKAY);
    for (int i = 0; i < DESC_WORDS - 1; i++) wr(12'(12'h020 + 4 * i), d[i]);
    wr(12'h03C, d[7], exp_resp);
  endtask

  task automatic abort_cmd(logic [15:0] cookie);
    wr(12'h020, make_desc(OP_ABORT, cookie) [0]);
    wr(12'h03C, 32'h0);
  endtask

  function automatic desc_t measure_desc(logic [15:0] cookie, logic [47:0] bits,
                                         pattern_e pat = PAT_PRBS7, target_e tgt = TGT_PR4,
                                         bit commit_flag = 0, bit wait_index = 0);
    desc_t d;
    d    = make_desc(OP_MEASURE, cookie, 0, commit_flag, wait_index);
    d[1] = {23'h0, 1'b1, 2'b00, tgt, 1'b0, pat};
    d[2] = bits[31:0];
    d[3] = {16'h0, bits[47:32]};
    return d;
  endfunction

  task automatic exact_stop();
    @(negedge clk);
    meas_done = 1'b1;
    @(negedge clk);
    meas_done = 1'b0;
  endtask

  task automatic send_summary(bit sync_found, bit locked, bit lock_fail);
    @(negedge clk);
    summary = '{
        valid: 1'b1,
        measured: 1'b1,
        sync_found: sync_found,
        locked: locked,
        lock_fail: lock_fail
    };
    @(negedge clk);
    summary = '0;
  endtask

  // Checker stand-in: one block of a gate, with the context that the gate
  // had at its rise
  task automatic chk_block(gate_ctx_t gate_ctx, bit tag, bit first, bit last, bit lock_fail);
    @(negedge clk);
    chk_hdr       = '{valid: 1'b1, first: first, last: last, tag: tag, count: '0};
    chk_ctx       = gate_ctx;
    chk_lock_fail = lock_fail;
    @(negedge clk);
    chk_hdr       = '0;
    chk_lock_fail = 1'b0;
  endtask

  task automatic check(bit cond, string what);
    if (!cond) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  // -------------------------------------------------------------------------
  // Monitors for the tests
  // -------------------------------------------------------------------------
  int commits = 0;
  int user_writes = 0;
  logic [6:0] last_user_addr;
  logic [31:0] last_user_data;
  logic ramp = 0;
  cnt_t ar_counter_sample;

  always @(posedge clk) begin
    if (rst_n && commit) commits <= commits + 1;
    if (rst_n && user_we) begin
      user_writes    <= user_writes + 1;
      last_user_addr <= user_addr;
      last_user_data <= user_wdata;
    end
    if (u_host.arvalid && u_host.arready) ar_counter_sample <= cnt_r[3];
    if (cnt_manual && ramp) cnt_r[3] <= cnt_r[3] + 1'b1;
  end

  task automatic wait_status(int bit_index, bit value, int timeout = 2000);
    logic [31:0] data;
    logic [1:0] resp;
    int t;
    t = 0;
    do begin
      rd(12'h00C, data);
      t++;
    end while (data[bit_index] !== value && t < timeout);
    check(data[bit_index] === value, $sformatf("STATUS bit %0d never became %0d", bit_index, value
          ));
  endtask

  // Gate rise at the next negedge, returning in cycle g + 2 of that gate
  task automatic gate_rise();
    @(negedge clk);
    read_gate = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic gate_fall(int low_cycles = 16);
    @(negedge clk);
    read_gate = 1'b0;
    repeat (low_cycles) @(negedge clk);
  endtask

  task automatic stage_abort(logic [15:0] cookie);
    wr(12'h020, make_desc(OP_ABORT, cookie) [0]);
  endtask

  // Writes QUEUE_WORD7 and fails if the write has no response within 200
  // cycles. The ring is then freed, so that a held write can finish.
  task automatic abort_answered(logic [1:0] exp_resp, string what);
    bit answered;
    answered = 1'b0;
    fork
      begin
        wr(12'h03C, 32'h0, exp_resp);
        answered = 1'b1;
      end
      begin
        idle(200);
        if (!answered) begin
          $error("%s: no write response within 200 cycles", what);
          errors++;
          ring_full = 1'b0;
        end
      end
    join
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------
  // Holds AW, W and AR valid through reset and checks that all three are
  // taken at the first rising edge after reset ends.
  task automatic access_first_cycle(logic [11:0] waddr, logic [31:0] wdata_value,
                                    logic [11:0] raddr, logic [31:0] exp_rdata, int cycles = 3);
    logic [1:0] resp;
    @(negedge clk);
    rst_n          = 1'b0;
    u_host.awvalid = 1'b1;
    u_host.awaddr  = waddr;
    u_host.wvalid  = 1'b1;
    u_host.wdata   = wdata_value;
    u_host.arvalid = 1'b1;
    u_host.araddr  = raddr;
    repeat (cycles) begin
      @(posedge clk);
      check(!u_host.awready && !u_host.wready && !u_host.arready, "ready high in reset");
    end
    @(negedge clk);
    check(!u_host.bvalid && !u_host.rvalid && !irq, "valid or irq high in reset");
    check(!rec_req.valid && eng_cmd == '0, "record or engine command in reset");
    expected.delete();
    records_seen = 0;
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
    check(u_host.awready && u_host.wready && u_host.arready,
          "no handshake in the first cycle after reset");
    @(negedge clk);
    u_host.awvalid = 1'b0;
    u_host.wvalid  = 1'b0;
    u_host.arvalid = 1'b0;
    u_host.rready  = 1'b1;
    @(posedge clk);
    while (!u_host.rvalid) @(posedge clk);
    check(u_host.rdata == exp_rdata && u_host.rresp == AXI_RESP_OKAY, "read in the first cycle");
    @(negedge clk);
    u_host.rready = 1'b0;
    axil_finish_b(resp);
    check(resp == AXI_RESP_OKAY, "write in the first cycle");
  endtask

  task automatic test_first_cycle_after_reset();
    $display("test: first cycle after reset");
    access_first_cycle(12'h014, 32'h15, 12'h000, BLOCK_ID);
    model[12'h014>>2] = 32'h15;
    rd_check(12'h014, 32'h15);
    wr(12'h014, 32'h0);
    model[12'h014>>2] = 32'h0;
  endtask

  task automatic read_all_mapped();
    for (int i = 0; i < 1024; i++) begin
      logic [11:0] a;
      kind_e k;
      a = 12'(4 * i);
      k = reg_kind(a);
      case (k)
        K_NONE:       rd_check(a, 32'h0, AXI_RESP_SLVERR);
        K_WO, K_USER: rd_check(a, 32'h0);
        K_COUNTER:    rd_check(a, 32'h0);
        default:      rd_check(a, model[i]);
      endcase
    end
  endtask

  task automatic test_register_map();
    $display("test: register map");
    read_all_mapped();
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 1024; i++) begin
        logic [11:0] a;
        logic [31:0] d;
        a = 12'(4 * i);
        if (reg_kind(a) != K_RW || a == 12'h018) continue;
        d = (pass == 0) ? $urandom : 32'hFFFF_FFFF;
        wr(a, d);
        model[i] = d & rw_mask(a);
      end
      read_all_mapped();
    end
    check(windows[2].base == {8'hFF, 32'hFFFF_FF00} && windows[4].size == 32'hFFFF_FF00,
          "window outputs");
    check(setup.fe_gain == 12'd256, "shadow write reached the committed setup");
    rd_check(12'h001, BLOCK_ID);
    wr(12'h018, 32'h3);
    rd_check(12'h018, 32'h3);
    check(channel_id == 2'd3, "channel output");
    do_reset();
    read_all_mapped();
  endtask

  task automatic test_unmapped_and_readonly();
    $display("test: read-only and unmapped writes");
    foreach (model[i]) begin
      logic [11:0] a;
      kind_e k;
      a = 12'(4 * i);
      k = reg_kind(a);
      if (k == K_RO || k == K_COUNTER) wr(a, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
      if (k == K_NONE && (a < 12'h400 || a[5:0] == 6'h0)) wr(a, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    end
    check(expected.size() == 0 && queue_empty, "a refused write had an effect");
    read_all_mapped();
    wr(12'h804, 32'hCAFE_0001);
    idle(2);
    check(user_writes == 1 && last_user_addr == 7'd1 && last_user_data == 32'hCAFE_0001,
          "user pattern write");
  endtask

  task automatic test_irq();
    logic [1:0] resp;
    $display("test: interrupts");
    wr(12'h014, 32'h3F);
    @(negedge clk);
    tb_irq_set = 6'b000001;
    @(negedge clk);
    tb_irq_set = '0;
    check(!irq, "irq ahead of its status bit");
    @(negedge clk);
    check(irq, "irq not one cycle after the status bit");
    rd_check(12'h010, 32'h1);
    wr(12'h010, 32'h1);
    rd_check(12'h010, 32'h0);
    check(!irq, "irq after clear");
    // Set and clear in one cycle
    @(negedge clk);
    tb_irq_set = 6'b001000;
    @(negedge clk);
    tb_irq_set = 6'b001000;
    axil_write_now(12'h010, 32'h8);
    tb_irq_set = '0;
    axil_finish_b(resp);
    rd_check(12'h010, 32'h8);
    wr(12'h010, 32'h8);
    rd_check(12'h010, 32'h0);
    // Enable masks the line
    wr(12'h014, 32'h0);
    @(negedge clk);
    tb_irq_set = 6'b100000;
    @(negedge clk);
    tb_irq_set = '0;
    idle(3);
    check(!irq, "masked cause raised irq");
    wr(12'h014, 32'h20);
    idle(2);
    check(irq, "enable did not raise irq");
    wr(12'h010, 32'h20);
    wr(12'h014, 32'h0);
    idle(2);
    check(!irq, "irq stuck");
  endtask

  task automatic test_counter_reads();
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    cnt_t        sampled;
    $display("test: counter reads while counting");
    @(negedge clk);
    cnt_manual = 1'b1;
    cnt_r[3]   = 48'h0000_FFFF_FFE0;
    cnt_r[4]   = 48'h1234_5678_9ABC;
    ramp       = 1'b1;
    for (int n = 0; n < 12; n++) begin
      rd(12'h318, low);
      sampled = ar_counter_sample;
      check(low == sampled[31:0], $sformatf("low word %h, counter was %h", low, sampled));
      idle($urandom % 4);
      rd(12'h31C, high);
      check(high == {16'h0, sampled[47:32]}, $sformatf(
            "high word %h, pair taken at %h", high, sampled));
    end
    // High word without a preceding low read returns the live value
    rd(12'h31C, high);
    sampled = ar_counter_sample;
    check(high == {16'h0, sampled[47:32]}, "live high word");
    rd(12'h318, low);
    rd(12'h320, low);
    check(low == 32'h5678_9ABC, "counter 4 low");
    rd(12'h31C, high);
    sampled = ar_counter_sample;
    check(high == {16'h0, sampled[47:32]}, "high word after another counter's low read");
    rd(12'h324, high);
    check(high == 32'h1234, "counter 4 high");
    // Counter 26, PRED_ERR, follows the same capture rule
    cnt_r[CNT_PRED_ERR] = 48'hA5A5_0000_0001;
    rd(12'h3D0, low);
    check(low == 32'h0000_0001, "PRED_ERR low");
    cnt_r[CNT_PRED_ERR] = 48'h5A5A_FFFF_FFFF;
    rd(12'h3D4, high);
    check(high == 32'hA5A5, "PRED_ERR high word captured by its low read");
    rd(12'h3D4, high);
    check(high == 32'h5A5A, "PRED_ERR high word live after the pair");
    rd_check(12'h3D8, 32'h0, AXI_RESP_SLVERR);
    ramp       = 1'b0;
    cnt_manual = 1'b0;
    do_reset();
  endtask

  task automatic test_np_results();
    desc_t d;
    $display("test: noise-predictive mode, PRED_ERR and measure result words");
    // NP_TAPS and NP_CTRL reach the committed setup
    wr(12'h19C, 32'h0100_00FF);
    wr(12'h1A0, 32'h0000_1503);
    rd_check(12'h19C, 32'h0100_00FF);
    rd_check(12'h1A0, 32'h0000_1503);
    wr(12'h008, 32'h1);
    d    = measure_desc(16'h5C00, 48'd0, PAT_PRBS7, TGT_EPR4, 1);
    d[1] = d[1] | 32'h200;
    push_desc_words(d);
    wait_status(0, 1);
    gate_rise();
    check(ctx.measure && ctx.det_mode == DET_NP, "NP measure gate");
    check(
        setup.np_taps[0] == 9'sd255 && setup.np_taps[1] == -9'sd256 && setup.np_adapt &&
          setup.np_freeze && setup.np_mu_shift == 5'd21,
        "NP setup committed");
    gate_fall();
    // The taps of the end are kept, later ones are not
    np_taps      = {-9'sd7, 9'sd100};
    exp_end_taps = np_taps;
    pred_sat     = 1'b1;
    idle(20);
    exact_stop();
    np_taps = {9'sd3, -9'sd1};
    expected.push_back('{opcode: OP_MEASURE, status: ST_DONE, cookie: 16'h5C00,
                       cause: DERR_NONE, with_counters: 1, det_mode: 1, flags: '0, address: '0,
                       length: '0, result: '0});
    wait_records();
    check(cnt_r[CNT_PRED_ERR] != '0, "PRED_ERR stand-in counted");
    // The measure's end is an abort here
    d = measure_desc(16'h5C01, 48'd0);
    push_desc_words(d);
    wait_status(0, 1);
    gate_rise();
    check(ctx.det_mode == DET_ML, "ML measure gate");
    gate_fall();
    exp_end_taps = np_taps;
    stage_abort(16'h5C02);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h5C01, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h5C02);
    wr(12'h03C, 32'h0);
    wait_records();
    pred_sat     = 1'b0;
    np_taps      = '0;
    exp_end_taps = '0;
    do_reset();
  endtask

  task automatic test_setup_commit();
    logic [1:0] resp;
    int         commits_before;
    int         stops;
    $display("test: setup commit");
    stops = stop_pulses;
    wr(12'h104, 32'h123);
    check(setup.fe_gain == 12'd256, "shadow leaked before commit");
    wr(12'h008, 32'h1);
    rd_check(12'h008, 32'h1);
    rd_check(12'h00C, 32'h80);
    wr(12'h104, 32'h456, AXI_RESP_SLVERR);
    rd_check(12'h104, 32'h123);
    wr(12'h008, 32'h0);
    rd_check(12'h008, 32'h1);

    // A gate that starts nothing commits nothing
    gate_rise();
    gate_fall();
    check(commits == 0 && setup.fe_gain == 12'd256 && !ctx.measure, "commit without command");

    // A command without the flag commits nothing
    push_desc_words(measure_desc(16'hA001, 48'd0));
    wait_status(0, 1);
    gate_rise();
    check(ctx.measure && ctx.cmd_first && ctx.bits_limit == '0, "context of a started measure");
    check(commits == 0 && setup.fe_gain == 12'd256, "commit without the flag");
    gate_fall();
    stage_abort(16'hB001);
    expect_record(OP_MEASURE, ST_ABORTED, 16'hA001, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'hB001);
    wr(12'h03C, 32'h0);
    wait_records();
    check(stop_pulses == stops + 1, "abort of an active measure sent no stop");
    rd_check(12'h008, 32'h1);

    // Commit at the first gate, with a refused write in the commit cycle
    push_desc_words(measure_desc(16'hA002, 48'd1000, PAT_PRBS9, TGT_EPR4, 1));
    wait_status(0, 1);
    commits_before = commits;
    @(negedge clk);
    read_gate = 1'b1;
    @(negedge clk);
    axil_write_now(12'h15C, 32'd100);
    check(ctx.measure && ctx.cmd_first && ctx.pattern == PAT_PRBS9 && ctx.target_sel == TGT_EPR4,
          "context after commit");
    check(ctx.setup.fe_gain == 12'h123 && ctx.bits_limit == 48'd1000, "committed setup in context");
    check(
        ctx.target[0] == 10'sd64 && ctx.target[1] == 10'sd64 && ctx.target[2] == -10'sd64 &&
          ctx.target[3] == -10'sd64,
        "EPR4 target");
    check(commits == commits_before + 1, "commit count");
    axil_finish_b(resp);
    check(resp == AXI_RESP_SLVERR, "setup write in the commit cycle accepted");
    rd_check(12'h008, 32'h0);
    rd_check(12'h15C, 32'd64);
    wr(12'h15C, 32'd100);
    rd_check(12'h15C, 32'd100);
    check(ctx.setup.target_gain == 10'd64, "shadow write reached the running command");
    gate_fall();
    gate_rise();
    check(ctx.measure && !ctx.cmd_first, "second gate of a measure");
    expect_record(OP_MEASURE, ST_DONE, 16'hA002, DERR_NONE, 1);
    idle(10);
    exact_stop();
    gate_fall();
    wait_records();
    gate_rise();
    check(!ctx.measure && !ctx.cmd_first, "gate after the measure");
    gate_fall();
    do_reset();
  endtask

  task automatic push_check(desc_t d, status_e status, desc_error_e cause);
    push_desc_words(d);
    expect_record(d[0][7:0], status, d[0][31:16], cause);
    wait_records();
  endtask

  function automatic int engine_of(logic [7:0] opcode);
    case (opcode)
      OP_SCOPE:  return ENG_CAPTURE;
      OP_STREAM: return ENG_STREAM;
      OP_HISTO:  return ENG_HISTO;
      default:   return ENG_PRIMARY;
    endcase
  endfunction

  // A valid data command runs on its stand-in and ends with DONE
  task automatic push_ok(desc_t d);
    push_desc_words(d);
    expect_engine(d[0][7:0], ST_DONE, d[0][31:16], engine_of(d[0][7:0]), d[4]);
    wait_records();
  endtask

  // A valid measure is armed and then aborted before its first gate
  task automatic measure_ok(desc_t d);
    push_desc_words(d);
    wait_status(0, 1);
    stage_abort(16'hFFFF);
    expect_record(OP_MEASURE, ST_ABORTED, d[0][31:16]);
    expect_record(OP_ABORT, ST_DONE, 16'hFFFF);
    wr(12'h03C, 32'h0);
    wait_records();
  endtask

  // USER_LEN reaches the committed setup through a measure with commit_setup
  task automatic commit_user_len(logic [12:0] length);
    desc_t d;
    wr(12'h194, 32'(length));
    wr(12'h008, 32'h1);
    d = measure_desc(16'hD0FF, 48'd0, PAT_PRBS7, TGT_PR4, 1);
    d[0][9:8] = channel_id;
    push_desc_words(d);
    wait_status(0, 1);
    gate_rise();
    gate_fall();
    check(setup.user_len == length, "USER_LEN commit");
    stage_abort(16'hD0FE);
    expect_record(OP_MEASURE, ST_ABORTED, 16'hD0FF, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'hD0FE);
    wr(12'h03C, 32'h0);
    wait_records();
  endtask

  function automatic desc_t average_desc(logic [15:0] cookie, pattern_e pat, int phases,
                                         int periods, logic [31:0] offset, logic [31:0] length);
    desc_t d;
    d    = make_desc(OP_AVERAGE, cookie, 2);
    d[1] = {23'h0, 1'b0, 2'b00, TGT_PR4, 1'b0, pat};
    d[2] = {13'h0, 3'(phases), 16'(periods)};
    d[4] = offset;
    d[5] = length;
    return d;
  endfunction

  function automatic desc_t scope_desc(logic [15:0] cookie, int pre, int post, int trigger,
                                       logic [31:0] offset, logic [31:0] length);
    desc_t d;
    d    = make_desc(OP_SCOPE, cookie, 2);
    d[1] = {25'h0, 3'(trigger), 1'b0, 3'd7};
    d[2] = 32'(pre);
    d[3] = 32'(post);
    d[4] = offset;
    d[5] = length;
    return d;
  endfunction

  function automatic desc_t stream_desc(logic [15:0] cookie, int gates, logic [31:0] offset,
                                        logic [31:0] length, logic [1:0] channel = 2);
    desc_t d;
    d    = make_desc(OP_STREAM, cookie, channel);
    d[1] = 32'h1;
    d[2] = 32'(gates);
    d[4] = offset;
    d[5] = length;
    return d;
  endfunction

  function automatic desc_t histo_desc(logic [15:0] cookie, int source, int gates,
                                       logic [31:0] offset, logic [31:0] length,
                                       logic [1:0] channel = 2);
    desc_t d;
    d    = make_desc(OP_HISTO, cookie, channel);
    d[1] = {6'h0, 10'h3F0, 4'h0, 4'd3, 5'h0, 3'(source)};
    d[2] = 32'(gates);
    d[4] = offset;
    d[5] = length;
    return d;
  endfunction

  // Windows for the validation tests: stream 8 KiB, capture 64 KiB, histogram
  // 4 KiB, averager 36 KiB, record ring 4 KiB, each with its own base
  task automatic set_windows();
    logic [31:0] sizes[DMA_CLIENTS] = '{32'h2000, 32'h1_0000, 32'h1000, 32'h9000, 32'h1000};
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      wr(12'(12'h200 + 16 * c), 32'(32'h1000_0000 * c + 32'h0012_3400));
      wr(12'(12'h204 + 16 * c), 32'(c + 1));
      wr(12'(12'h208 + 16 * c), sizes[c]);
    end
  endtask

  task automatic test_desc_errors();
    desc_t d;
    $display("test: descriptor validation");
    wr(12'h018, 32'h2);
    wr(12'h014, 32'h4);
    set_windows();

    // Rule 1, opcode
    d = make_desc(opcode_e'(8'd0), 16'hD000, 2);
    push_check(d, ST_DESC_ERROR, DERR_OPCODE);
    check(irq, "DESC_ERROR did not raise irq");
    rd_check(12'h010, 32'h4);
    wr(12'h010, 32'h4);
    d = make_desc(opcode_e'(8'd7), 16'hD001, 2);
    push_check(d, ST_DESC_ERROR, DERR_OPCODE);
    d = make_desc(opcode_e'(8'hFF), 16'hD002, 1);
    push_check(d, ST_DESC_ERROR, DERR_OPCODE);

    // Rule 2, channel, ahead of every later rule
    d = measure_desc(16'hD003, 48'd5);
    d[0][9:8] = 2'd1;
    d[1][2:0] = 3'd7;
    push_check(d, ST_DESC_ERROR, DERR_CHANNEL);
    d = stream_desc(16'hD004, 0, 32'h80, 32'h10, 2'd3);
    push_check(d, ST_DESC_ERROR, DERR_CHANNEL);

    // Rules 3 and 4, pattern and target
    d = measure_desc(16'hD005, 48'd5);
    d[0][9:8] = 2'd2;
    d[1][2:0] = 3'd7;
    push_check(d, ST_DESC_ERROR, DERR_PATTERN);
    d[1][2:0] = 3'd6;
    d[1][5:4] = 2'd3;
    push_check(d, ST_DESC_ERROR, DERR_TARGET);
    d[1][5:4] = 2'd2;
    measure_ok(d);
    d = average_desc(16'hD006, PAT_PRBS7, 1, 1, 32'h0, 32'h0);
    d[1][2:0] = 3'd7;
    push_check(d, ST_DESC_ERROR, DERR_PATTERN);
    d[1][2:0] = 3'd0;
    d[1][5:4] = 2'd3;
    push_check(d, ST_DESC_ERROR, DERR_TARGET);

    // Rule 5, average pattern period
    for (int p = 0; p < 6; p++) begin
      d = average_desc(16'(16'hD010 + p), pattern_e'(p), 1, 1, 32'h0, 32'h0);
      if (p <= 2) push_ok(d);
      else push_check(d, ST_DESC_ERROR, DERR_PERIOD);
    end

    // Rule 6
    d = average_desc(16'hD020, PAT_PRBS9, 1, 0, 32'h0, 32'h0);
    push_check(d, ST_DESC_ERROR, DERR_RANGE);
    for (int phases = 0; phases < 8; phases++) begin
      d = average_desc(16'(16'hD021 + phases), PAT_PRBS9, phases, 65535, 32'h0, 32'h0);
      if (phases == 1 || phases == 2 || phases == 4) push_ok(d);
      else push_check(d, ST_DESC_ERROR, DERR_RANGE);
    end
    push_check(scope_desc(16'hD030, 4, 8, 0, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(scope_desc(16'hD031, 8, 0, 0, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(scope_desc(16'hD032, 0, 4, 0, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(scope_desc(16'hD033, 0, 12, 0, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_ok(scope_desc(16'hD034, 0, 8, 0, 32'h0, 32'h0));
    push_ok(scope_desc(16'hD035, 16384, 16384, 5, 32'h0, 32'h0));
    push_check(scope_desc(16'hD036, 16384, 16392, 5, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(scope_desc(16'hD037, 8, 32768, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(scope_desc(16'hD038, 8, 8, 6, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(scope_desc(16'hD039, 8, 8, 7, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_ok(histo_desc(16'hD040, 4, 1, 32'h0, 32'h0));
    push_check(histo_desc(16'hD041, 5, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_check(histo_desc(16'hD042, 0, 0, 32'h0, 32'h0), ST_DESC_ERROR, DERR_RANGE);
    push_ok(histo_desc(16'hD043, 0, 65535, 32'h0, 32'h0));

    // Rule 7, region place and size
    push_check(stream_desc(16'hD050, 0, 32'h80, 32'h20), ST_DESC_ERROR, DERR_WINDOW);
    push_check(stream_desc(16'hD051, 0, 32'h100, 32'h10), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(stream_desc(16'hD052, 0, 32'h100, 32'h20));
    push_ok(stream_desc(16'hD053, 0, 32'h1F00, 32'h0));
    push_check(stream_desc(16'hD054, 0, 32'h2000, 32'h0), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(stream_desc(16'hD055, 0, 32'h1F00, 32'h100));
    push_check(stream_desc(16'hD056, 0, 32'h1F00, 32'h110), ST_DESC_ERROR, DERR_WINDOW);
    push_check(stream_desc(16'hD057, 0, 32'h100, 32'hFFFF_FF00), ST_DESC_ERROR, DERR_WINDOW);
    push_check(stream_desc(16'hD058, 0, 32'hFFFF_FF00, 32'h0), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(histo_desc(16'hD060, 2, 3, 32'h200, 32'h400));
    push_check(histo_desc(16'hD061, 2, 3, 32'h200, 32'h3F0), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(histo_desc(16'hD062, 2, 3, 32'hC00, 32'h0));
    push_check(histo_desc(16'hD063, 2, 3, 32'hD00, 32'h0), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(scope_desc(16'hD070, 8, 8, 0, 32'h300, 32'h20));
    push_check(scope_desc(16'hD071, 8, 8, 0, 32'h300, 32'h10), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(scope_desc(16'hD072, 16384, 16384, 0, 32'h0, 32'h0));
    push_check(scope_desc(16'hD073, 16384, 16384, 0, 32'h100, 32'h0), ST_DESC_ERROR, DERR_WINDOW);
    push_ok(average_desc(16'hD080, PAT_PRBS7, 1, 1, 32'h100, 32'd784));
    push_check(average_desc(16'hD081, PAT_PRBS7, 1, 1, 32'h100, 32'd768), ST_DESC_ERROR,
               DERR_WINDOW);
    push_ok(average_desc(16'hD082, PAT_PRBS9, 2, 1, 32'h0, 32'd4624));
    push_check(average_desc(16'hD083, PAT_PRBS9, 2, 1, 32'h0, 32'd4608), ST_DESC_ERROR,
               DERR_WINDOW);
    push_ok(average_desc(16'hD084, PAT_PRBS11, 4, 1, 32'h0C00, 32'h0));
    push_check(average_desc(16'hD085, PAT_PRBS11, 4, 1, 32'h0D00, 32'h0), ST_DESC_ERROR,
               DERR_WINDOW);
    push_ok(average_desc(16'hD086, PAT_PRBS11, 2, 1, 32'h0, 32'd16912));
    push_check(average_desc(16'hD087, PAT_PRBS11, 2, 1, 32'h0, 32'd16896), ST_DESC_ERROR,
               DERR_WINDOW);

    // Rule 8, commit_setup outside measure and average, after rule 7
    d = scope_desc(16'hD090, 8, 8, 0, 32'h0, 32'h0);
    d[0][13] = 1'b1;
    push_check(d, ST_DESC_ERROR, DERR_COMMIT);
    d = stream_desc(16'hD091, 1, 32'h0, 32'h0);
    d[0][13] = 1'b1;
    push_check(d, ST_DESC_ERROR, DERR_COMMIT);
    d[5] = 32'h10;
    push_check(d, ST_DESC_ERROR, DERR_WINDOW);
    d = histo_desc(16'hD092, 0, 1, 32'h0, 32'h0);
    d[0][13] = 1'b1;
    push_check(d, ST_DESC_ERROR, DERR_COMMIT);
    d[2] = 32'h0;
    push_check(d, ST_DESC_ERROR, DERR_RANGE);
    d = average_desc(16'hD093, PAT_PRBS7, 1, 1, 32'h0, 32'h0);
    d[0][13] = 1'b1;
    push_ok(d);

    // User pattern lengths come from the committed setup
    commit_user_len(13'd0);
    d = measure_desc(16'hD0A0, 48'd0, PAT_USER);
    d[0][9:8] = 2'd2;
    push_check(d, ST_DESC_ERROR, DERR_PATTERN);
    push_check(average_desc(16'hD0A1, PAT_USER, 1, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_PATTERN);
    commit_user_len(13'd4097);
    push_check(d, ST_DESC_ERROR, DERR_PATTERN);
    commit_user_len(13'd4096);
    measure_ok(d);
    push_check(average_desc(16'hD0A2, PAT_USER, 1, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_PERIOD);
    commit_user_len(13'd126);
    push_check(average_desc(16'hD0A3, PAT_USER, 1, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_PERIOD);
    commit_user_len(13'd127);
    push_ok(average_desc(16'hD0A4, PAT_USER, 1, 1, 32'h0, 32'h0));
    commit_user_len(13'd2048);
    push_check(average_desc(16'hD0A5, PAT_USER, 1, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_PERIOD);
    commit_user_len(13'd2047);
    push_ok(average_desc(16'hD0A6, PAT_USER, 1, 7, 32'h0, 32'd8464));
    push_check(average_desc(16'hD0A7, PAT_USER, 1, 7, 32'h0, 32'd8448), ST_DESC_ERROR, DERR_WINDOW);
    commit_user_len(13'd200);
    push_ok(average_desc(16'hD0A8, PAT_USER, 4, 3, 32'h0, 32'd4240));
    push_check(average_desc(16'hD0A9, PAT_USER, 4, 3, 32'h0, 32'd4224), ST_DESC_ERROR, DERR_WINDOW);

    // A command that will commit a pending setup is checked with its shadow
    // USER_LEN, any other with the committed one
    commit_user_len(13'd4096);
    wr(12'h194, 32'd135);
    wr(12'h008, 32'h1);
    push_check(average_desc(16'hD0B0, PAT_USER, 1, 1, 32'h0, 32'h0), ST_DESC_ERROR, DERR_PERIOD);
    d = average_desc(16'hD0B1, PAT_USER, 1, 1, 32'h0, 32'h0);
    d[0][13] = 1'b1;
    push_ok(d);
    wr(12'h008, 32'h0);
    rd_check(12'h008, 32'h1);
    d = measure_desc(16'hD0B2, 48'd0, PAT_USER, TGT_PR4, 1);
    d[0][9:8] = 2'd2;
    push_desc_words(d);
    wait_status(0, 1);
    gate_rise();
    gate_fall();
    check(setup.user_len == 13'd135 && !commit_pending, "commit of the checked USER_LEN");
    stage_abort(16'hD0B3);
    expect_record(OP_MEASURE, ST_ABORTED, 16'hD0B2, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'hD0B3);
    wr(12'h03C, 32'h0);
    wait_records();
    check(stub_protocol_errors() == 0, "engine protocol");
    do_reset();
  endtask

  task automatic test_measure_ends();
    desc_t     d;
    int        stops;
    gate_ctx_t gate_ctx;
    $display("test: measure endings");
    stops = stop_pulses;
    // Sync fail after four gates without a mark, with stale summaries of an
    // earlier measure skipped
    push_desc_words(measure_desc(16'hE000, 48'd64));
    wait_status(0, 1);
    gate_rise();
    gate_fall();
    gate_rise();
    gate_fall();
    expect_record(OP_MEASURE, ST_DONE, 16'hE000, DERR_NONE, 1);
    exact_stop();
    wait_records();
    push_desc_words(measure_desc(16'hE001, 48'd0));
    wait_status(0, 1);
    gate_rise();
    send_summary(0, 0, 0);
    send_summary(0, 0, 0);
    gate_fall();
    send_summary(1, 1, 0);
    for (int g = 0; g < 3; g++) begin
      gate_rise();
      gate_fall();
      send_summary(g != 1, 1, 0);
    end
    gate_rise();
    gate_fall();
    send_summary(1, 1, 0);
    for (int g = 0; g < 3; g++) begin
      gate_rise();
      gate_fall();
      send_summary(0, 1, 0);
    end
    check(status_word[0], "sync fail one gate early");
    gate_rise();
    gate_fall();
    expect_record(OP_MEASURE, ST_SYNC_FAIL, 16'hE001, DERR_NONE, 1);
    send_summary(0, 0, 0);
    wait_records();
    check(stop_pulses == stops + 1, "no stop at sync fail");

    // Lock fail by gates. Gates without a mark neither count toward the run
    // of gates without lock nor end it.
    push_desc_words(measure_desc(16'hE002, 48'd0));
    wait_status(0, 1);
    for (int g = 0; g < 7; g++) begin
      gate_rise();
      gate_fall();
      send_summary(g inside {0, 2, 5}, 0, 0);
    end
    check(status_word[0], "gate without a mark counted toward lock fail");
    gate_rise();
    gate_fall();
    send_summary(1, 1, 0);
    for (int g = 0; g < 3; g++) begin
      gate_rise();
      gate_fall();
      send_summary(1, 0, 0);
    end
    check(status_word[0], "lock fail one gate early");
    gate_rise();
    gate_fall();
    expect_record(OP_MEASURE, ST_LOCK_FAIL, 16'hE002, DERR_NONE, 1);
    send_summary(1, 0, 0);
    wait_records();

    // Lock fail by bits, with an unresolved slip flagged by statistics
    push_desc_words(measure_desc(16'hE003, 48'd0));
    wait_status(0, 1);
    gate_rise();
    gate_ctx = ctx;
    gate_fall();
    slip_unresolved = 1'b1;
    expect_record(OP_MEASURE, ST_LOCK_FAIL, 16'hE003, DERR_NONE, 1);
    chk_block(gate_ctx, 1'b0, 1'b1, 1'b0, 1'b0);
    chk_block(gate_ctx, 1'b0, 1'b0, 1'b1, 1'b1);
    send_summary(1, 1, 1);
    wait_records();
    slip_unresolved = 1'b0;
    check(stop_pulses == stops + 3, "stop pulses");

    // Start after an index pulse, with saturation flags
    saturated = 26'h000_0105;
    push_desc_words(measure_desc(16'hE004, 48'd10, PAT_PRBS7, TGT_CUSTOM, 0, 1));
    wait_status(0, 1);
    gate_rise();
    check(!ctx.measure, "started without an index pulse");
    gate_fall();
    @(negedge clk);
    index = 1'b1;
    @(negedge clk);
    index = 1'b0;
    gate_rise();
    check(ctx.measure && ctx.cmd_first && ctx.target == setup.custom_target, "index start");
    idle(20);
    expect_record(OP_MEASURE, ST_DONE, 16'hE004, DERR_NONE, 1);
    exact_stop();
    gate_fall();
    wait_records();
    saturated = '0;
    do_reset();
  endtask

  task automatic test_queue_full();
    desc_t       d;
    logic  [1:0] resp;
    $display("test: queue full");
    wr(12'h014, 32'h2);
    push_desc_words(measure_desc(16'hF000, 48'd10));
    wait_status(0, 1);
    for (int i = 1; i <= QUEUE_DEPTH; i++) begin
      d = measure_desc(16'(16'hF000 + i), 48'd10);
      push_desc_words(d);
    end
    rd_check(12'h040, 32'h110);
    check(!irq, "overflow early");
    wr(12'h03C, 32'h0, AXI_RESP_SLVERR);
    rd_check(12'h010, 32'h2);
    check(irq, "overflow irq");
    wr(12'h010, 32'h2);

    // Push in the cycle of a pop from the full queue
    gate_rise();
    gate_fall();
    expect_record(OP_MEASURE, ST_DONE, 16'hF000, DERR_NONE, 1);
    exact_stop();
    while (!u_cmd_ctrl.src_grant[ENG_PRIMARY]) @(negedge clk);
    for (int wait_cycles = 0; wait_cycles < 200 && !pop; wait_cycles++) @(negedge clk);
    check(pop, "no pop where planned");
    axil_write_now(12'h03C, 32'h0);
    axil_finish_b(resp);
    check(resp == AXI_RESP_SLVERR, "push in the pop cycle of a full queue accepted");
    rd_check(12'h010, 32'h2);
    rd_check(12'h040, 32'h00F);
    wait_records();

    // Abort with one measure armed and a full queue behind it
    push_desc_words(measure_desc(16'hF011, 48'd10));
    rd_check(12'h040, 32'h110);
    rd_check(12'h00C, 32'h1);
    stage_abort(16'hF100);
    expect_record(OP_MEASURE, ST_ABORTED, 16'hF001);
    for (int i = 2; i <= QUEUE_DEPTH + 1; i++) begin
      expect_record(OP_MEASURE, ST_FLUSHED, 16'(16'hF000 + i));
    end
    expect_record(OP_ABORT, ST_DONE, 16'hF100);
    wr(12'h03C, 32'h0);
    wait_records();
    rd_check(12'h040, 32'h200);
    rd_check(12'h00C, 32'h0);
    do_reset();
  endtask

  task automatic test_aborts();
    desc_t       d;
    logic  [1:0] resp;
    int          commits_before;
    $display("test: abort in every state");
    // Idle
    stage_abort(16'h0A00);
    expect_record(OP_ABORT, ST_DONE, 16'h0A00);
    wr(12'h03C, 32'h0);
    wait_records();

    // Armed with a commit, which the abort leaves pending, and the user
    // pattern refused while busy
    commits_before = commits;
    wr(12'h008, 32'h1);
    push_desc_words(measure_desc(16'h0A01, 48'd0, PAT_PRBS7, TGT_PR4, 1));
    wait_status(0, 1);
    idle(50);
    rd_check(12'h00C, 32'h81);
    wr(12'h800, 32'h1, AXI_RESP_SLVERR);
    stage_abort(16'h0A02);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h0A01);
    expect_record(OP_ABORT, ST_DONE, 16'h0A02);
    wr(12'h03C, 32'h0);
    wait_records();
    check(commits == commits_before, "an aborted armed measure committed");
    rd_check(12'h008, 32'h1);
    rd_check(12'h00C, 32'h80);
    wr(12'h800, 32'h1);

    // Active with queued commands, then a push after the abort runs
    push_desc_words(measure_desc(16'h0A03, 48'd0));
    wait_status(0, 1);
    gate_rise();
    push_desc_words(measure_desc(16'h0A04, 48'd0));
    d = make_desc(OP_SCOPE, 16'h0A05);
    push_desc_words(d);
    d = make_desc(opcode_e'(8'd0), 16'h0A06);
    push_desc_words(d);
    stage_abort(16'h0A07);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h0A03, DERR_NONE, 1);
    expect_record(OP_MEASURE, ST_FLUSHED, 16'h0A04);
    expect_record(OP_SCOPE, ST_FLUSHED, 16'h0A05);
    expect_record(8'd0, ST_FLUSHED, 16'h0A06);
    expect_record(OP_ABORT, ST_DONE, 16'h0A07);
    wr(12'h03C, 32'h0);
    push_desc_words(measure_desc(16'h0A08, 48'd0));
    gate_fall();
    wait_records();
    wait_status(0, 1);
    stage_abort(16'h0A09);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h0A08);
    expect_record(OP_ABORT, ST_DONE, 16'h0A09);
    wr(12'h03C, 32'h0);
    wait_records();

    // Record waiting for ring space
    ring_full = 1'b1;
    push_desc_words(measure_desc(16'h0A10, 48'd100));
    wait_status(0, 1);
    gate_rise();
    idle(10);
    exact_stop();
    gate_fall();
    wait_status(6, 1);
    stage_abort(16'h0A11);
    wr(12'h03C, 32'h0);
    push_desc_words(measure_desc(16'h0A12, 48'd0));
    idle(100);
    check(records_seen == 0 || expected.size() == 0, "record written into a full ring");
    rd_check(12'h040, 32'h001);
    expect_record(OP_MEASURE, ST_DONE, 16'h0A10, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h0A11);
    ring_full = 1'b0;
    wait_records();
    wait_status(6, 0);
    wait_status(0, 1);
    stage_abort(16'h0A13);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h0A12);
    expect_record(OP_ABORT, ST_DONE, 16'h0A13);
    wr(12'h03C, 32'h0);
    wait_records();

    // Abort while a measure waits behind a pending record
    ring_full = 1'b1;
    stage_abort(16'h0A20);
    wr(12'h03C, 32'h0);
    push_desc_words(measure_desc(16'h0A21, 48'd0));
    d = make_desc(opcode_e'(8'd9), 16'h0A22);
    push_desc_words(d);
    idle(10);
    stage_abort(16'h0A23);
    wr(12'h03C, 32'h0);
    expect_record(OP_ABORT, ST_DONE, 16'h0A20);
    expect_record(OP_MEASURE, ST_FLUSHED, 16'h0A21);
    expect_record(8'd9, ST_FLUSHED, 16'h0A22);
    expect_record(OP_ABORT, ST_DONE, 16'h0A23);
    idle(20);
    ring_full = 1'b0;
    wait_records();
    ring_full = 1'b1;
    stage_abort(16'h0A24);
    wr(12'h03C, 32'h0);
    d = make_desc(opcode_e'(8'd9), 16'h0A25);
    push_desc_words(d);
    idle(10);
    stage_abort(16'h0A26);
    wr(12'h03C, 32'h0);
    // A descriptor behind a pending record stays queued, so it is flushed
    expect_record(OP_ABORT, ST_DONE, 16'h0A24);
    expect_record(8'd9, ST_FLUSHED, 16'h0A25);
    expect_record(OP_ABORT, ST_DONE, 16'h0A26);
    idle(20);
    ring_full = 1'b0;
    wait_records();

    // Abort in the cycle the dispatcher pops a descriptor
    ring_full = 1'b1;
    stage_abort(16'h0A30);
    wr(12'h03C, 32'h0);
    push_desc_words(make_desc(OP_SCOPE, 16'h0A31));
    push_desc_words(make_desc(OP_SCOPE, 16'h0A32));
    push_desc_words(make_desc(OP_SCOPE, 16'h0A33));
    stage_abort(16'h0A34);
    expect_record(OP_ABORT, ST_DONE, 16'h0A30);
    expect_record(OP_SCOPE, ST_DESC_ERROR, 16'h0A31, DERR_RANGE);
    expect_record(OP_SCOPE, ST_FLUSHED, 16'h0A32);
    expect_record(OP_SCOPE, ST_FLUSHED, 16'h0A33);
    expect_record(OP_ABORT, ST_DONE, 16'h0A34);
    ring_full = 1'b0;
    while (!pop) @(negedge clk);
    axil_write_now(12'h03C, 32'h0);
    axil_finish_b(resp);
    check(resp == AXI_RESP_OKAY, "abort refused");
    wait_records();

    // One abort with the record writer and four counted refuse the sixth
    ring_full = 1'b1;
    for (int i = 0; i < 5; i++) expect_record(OP_ABORT, ST_DONE, 16'(16'h0B00 + i));
    for (int i = 0; i < 5; i++) begin
      stage_abort(16'(16'h0B00 + i));
      wr(12'h03C, 32'h0);
    end
    stage_abort(16'h0B05);
    abort_answered(AXI_RESP_SLVERR, "sixth abort");
    ring_full = 1'b0;
    wait_records();
    do_reset();
  endtask

  task automatic test_abort_timing();
    logic [1:0] resp;
    $display("test: abort against a completing command");
    for (int offset = -1; offset <= 1; offset++) begin
      push_desc_words(measure_desc(16'(16'hC000 + offset + 1), 48'd500));
      wait_status(0, 1);
      gate_rise();
      idle(12);
      // The abort reaches the dispatcher in the cycle after the handshake,
      // and the end is placed one cycle before, in or after that cycle.
      stage_abort(16'(16'hC010 + offset + 1));
      @(negedge clk);
      if (offset == 1) meas_done = 1'b1;
      axil_write_now(12'h03C, 32'h0);
      meas_done = 1'b0;
      if (offset == 0) begin
        meas_done = 1'b1;
        @(negedge clk);
        meas_done = 1'b0;
      end
      if (offset == -1) begin
        @(negedge clk);
        meas_done = 1'b1;
        @(negedge clk);
        meas_done = 1'b0;
      end
      axil_finish_b(resp);
      expect_record(OP_MEASURE, (offset >= 0) ? ST_DONE : ST_ABORTED, 16'(16'hC000 + offset + 1),
                    DERR_NONE, 1);
      expect_record(OP_ABORT, ST_DONE, 16'(16'hC010 + offset + 1));
      gate_fall();
      wait_records();
    end
    // Failing gate summary in the abort cycle
    do_reset();
    push_desc_words(measure_desc(16'hC100, 48'd0));
    wait_status(0, 1);
    for (int g = 0; g < 4; g++) begin
      gate_rise();
      gate_fall();
    end
    for (int g = 0; g < 3; g++) send_summary(0, 0, 0);
    stage_abort(16'hC101);
    @(negedge clk);
    axil_write_now(12'h03C, 32'h0);
    summary = '{valid: 1'b1, measured: 1'b1, sync_found: 1'b0, locked: 1'b0, lock_fail: 1'b0};
    @(negedge clk);
    summary = '0;
    axil_finish_b(resp);
    expect_record(OP_MEASURE, ST_SYNC_FAIL, 16'hC100, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'hC101);
    wait_records();
    do_reset();
  endtask

  task automatic test_reset_mid_traffic();
    $display("test: reset in mid-traffic");
    wr(12'h014, 32'h3F);
    wr(12'h104, 32'h77);
    push_desc_words(measure_desc(16'h5000, 48'd0));
    wait_status(0, 1);
    gate_rise();
    push_desc_words(measure_desc(16'h5001, 48'd0));
    rec_ready_pct = 5;
    stage_abort(16'h5002);
    wr(12'h03C, 32'h0);
    idle(12);
    check(rec_req.valid, "no record in flight at the reset");
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    expected.delete();
    records_seen = 0;
    model_reset();
    rst_n = 1'b1;
    rec_ready_pct = 60;
    check(!irq && !rec_req.valid && queue_empty && !ctx.measure && !count_stop,
          "state after reset");
    rd_check(12'h040, 32'h200);
    rd_check(12'h00C, 32'h10);
    rd_check(12'h104, 32'h100);
    rd_check(12'h010, 32'h0);
    idle(200);
    check(records_seen == 0, "record after reset");

    // The gate open through reset starts nothing
    push_desc_words(measure_desc(16'h5003, 48'd0));
    wait_status(0, 1);
    idle(5);
    check(!ctx.measure, "gate open through reset was taken");
    gate_fall();
    gate_rise();
    check(ctx.measure && ctx.cmd_first, "first gate after reset");
    gate_fall();
    stage_abort(16'h5004);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h5003, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h5004);
    wr(12'h03C, 32'h0);
    wait_records();
  endtask


  // -------------------------------------------------------------------------
  // Push and abort timing
  // -------------------------------------------------------------------------
  // Offers a write to QUEUE_WORD7 or QUEUE_WORD0 from the negedge the caller
  // has reached until it is taken, and returns the cycle of the handshake at
  // the next negedge. BREADY stays high throughout.
  task automatic offer_write(logic [11:0] addr, logic [31:0] data, output int unsigned handshake);
    u_host.bready  = 1'b1;
    u_host.awaddr  = addr;
    u_host.wdata   = data;
    u_host.awvalid = 1'b1;
    u_host.wvalid  = 1'b1;
    @(posedge clk);
    while (!(u_host.awready && u_host.wready)) @(posedge clk);
    handshake = cycle;
    @(negedge clk);
    u_host.awvalid = 1'b0;
    u_host.wvalid  = 1'b0;
  endtask

  // Reads QUEUE_STATUS with its AR handshake at the next rising edge
  task automatic read_queue_now(output logic [31:0] data, output int unsigned handshake);
    u_host.araddr  = 12'h040;
    u_host.arvalid = 1'b1;
    u_host.rready  = 1'b1;
    @(posedge clk);
    check(u_host.arready, "queue status read not taken at once");
    if (u_host.awvalid) check(u_host.awready && u_host.wready, "write beside the read not taken");
    handshake = cycle;
    @(negedge clk);
    u_host.arvalid = 1'b0;
    u_host.awvalid = 1'b0;
    u_host.wvalid  = 1'b0;
    while (!u_host.rvalid) @(negedge clk);
    data = u_host.rdata;
    @(negedge clk);
    u_host.rready = 1'b0;
  endtask

  // BREADY is dropped after the edge that takes the last response
  task automatic release_host();
    @(negedge clk);
    u_host.bready = 1'b0;
    idle(2);
  endtask

  task automatic stage_words(desc_t d);
    for (int i = 0; i < DESC_WORDS - 1; i++) wr(12'(12'h020 + 4 * i), d[i]);
  endtask

  task automatic test_push_abort_timing();
    int unsigned        w;
    int unsigned        w2;
    int unsigned        r;
    logic        [31:0] data;
    desc_t              d;
    $display("test: push and abort against the next accesses");
    do_reset();

    // The measure stays armed, so later descriptors stay queued
    push_desc_words(measure_desc(16'hD000, 48'd0));
    wait_status(0, 1);
    rd_check(12'h040, 32'h200);

    // Queue status read in cycle w, w + 1 and w + 2 of a push
    for (int lag = 0; lag <= 2; lag++) begin
      d = measure_desc(16'(16'hD001 + lag), 48'd0);
      stage_words(d);
      if (lag == 0) begin
        u_host.bready  = 1'b1;
        u_host.awaddr  = 12'h03C;
        u_host.wdata   = d[7];
        u_host.awvalid = 1'b1;
        u_host.wvalid  = 1'b1;
        read_queue_now(data, r);
        w = r;
      end else begin
        offer_write(12'h03C, d[7], w);
        repeat (lag - 1) @(negedge clk);
        read_queue_now(data, r);
      end
      check(r == w + lag, $sformatf("read %0d cycles after the push, planned %0d", r - w, lag));
      check(data == ((lag == 0) ? 32'h200 : (lag == 1) ? 32'h001 : 32'h003), $sformatf(
            "queue status %h read %0d cycles after a push", data, lag));
      release_host();
    end
    rd_check(12'h040, 32'h003);

    // Abort, a queue status read in cycle w + 1 that still counts the
    // queued descriptors, and a push staged straight behind it that runs
    stage_abort(16'hD100);
    expect_record(OP_MEASURE, ST_ABORTED, 16'hD000);
    for (int i = 1; i <= 3; i++) expect_record(OP_MEASURE, ST_FLUSHED, 16'(16'hD000 + i));
    expect_record(OP_ABORT, ST_DONE, 16'hD100);
    d = measure_desc(16'hD101, 48'd0);
    offer_write(12'h03C, 32'h0, w);
    read_queue_now(data, r);
    check(r == w + 1 && data == 32'h003, $sformatf(
          "queue status %h in the cycle after an abort", data));
    release_host();
    stage_abort(16'hD102);
    offer_write(12'h03C, 32'h0, w);
    offer_write(12'h020, d[0], w2);
    check(w2 == w + 2, $sformatf("staging write %0d cycles after an abort", w2 - w));
    offer_write(12'h03C, d[7], w2);
    check(w2 == w + 4 && u_host.bresp == AXI_RESP_OKAY, "push behind an abort");
    release_host();
    expect_record(OP_ABORT, ST_DONE, 16'hD102);
    wait_records();
    rd_check(12'h040, 32'h200);
    rd_check(12'h00C, 32'h1);

    // A second push straight behind a push is taken two cycles later, and
    // the push that fills the queue refuses it
    for (int i = 1; i < QUEUE_DEPTH; i++) push_desc_words(measure_desc(16'(16'hD110 + i), 48'd0));
    rd_check(12'h040, 32'h00F);
    d = measure_desc(16'hD130, 48'd0);
    stage_words(d);
    offer_write(12'h03C, d[7], w);
    check(u_host.bvalid && u_host.bresp == AXI_RESP_OKAY, "push into the last entry refused");
    offer_write(12'h03C, d[7], w2);
    check(w2 == w + 2, $sformatf("second push taken %0d cycles after the first", w2 - w));
    check(u_host.bvalid && u_host.bresp == AXI_RESP_SLVERR, "push to a full queue accepted");
    release_host();
    rd_check(12'h040, 32'h110);
    rd_check(12'h010, 32'h2);
    do_reset();

    // Reset in cycle w + 1 or w + 2 of a push or an abort
    for (int variant = 0; variant < 4; variant++) begin
      push_desc_words(measure_desc(16'hD200, 48'd0));
      wait_status(0, 1);
      if (variant < 2) begin
        d = measure_desc(16'(16'hD201 + variant), 48'd0);
        stage_words(d);
      end else begin
        stage_abort(16'(16'hD201 + variant));
        d[7] = 32'h0;
      end
      offer_write(12'h03C, d[7], w);
      if (variant % 2 == 1) @(negedge clk);
      rst_n         = 1'b0;
      u_host.bready = 1'b0;
      idle(3);
      expected.delete();
      records_seen = 0;
      model_reset();
      stub_defaults();
      rst_n = 1'b1;
      rd_check(12'h040, 32'h200);
      rd_check(12'h00C, 32'h0);
      idle(100);
      check(records_seen == 0 && stub_arms(ENG_PRIMARY) == 0, $sformatf(
            "record or arm after a reset behind a push or abort (variant %0d)", variant));
    end
    do_reset();
  endtask

  // -------------------------------------------------------------------------
  // Engine tests
  // -------------------------------------------------------------------------
  task automatic wait_arms(int engine, int count, int timeout = 400);
    int t;
    t = 0;
    while (stub_arms(
        engine
    ) < count && t < timeout) begin
      @(negedge clk);
      t++;
    end
    check(stub_arms(engine) == count, $sformatf(
          "engine %0d armed %0d times, expected %0d", engine, stub_arms(engine), count));
  endtask

  task automatic check_status_busy(logic [3:0] busy);
    logic [31:0] data;
    rd(12'h00C, data);
    check(data[3:0] == busy, $sformatf("STATUS busy bits %b, expected %b", data[3:0], busy));
  endtask

  task automatic finish_together(int first, int second);
    @(negedge clk);
    stub_finish(first);
    stub_finish(second);
  endtask

  task automatic test_engine_dispatch();
    desc_t stream_a;
    desc_t stream_b;
    desc_t scope_c;
    desc_t histo_d;
    desc_t average_e;
    logic  tag_a;
    $display("test: four-engine dispatch and record order");
    do_reset();
    wr(12'h018, 32'h2);
    set_windows();
    for (int e = 0; e < CMD_ENGINES; e++) stub_config(e, 1);

    // A busy engine holds the head and everything behind it
    stream_a = stream_desc(16'h1A00, 0, 32'h0, 32'h0);
    stream_b = stream_desc(16'h1B00, 4, 32'h100, 32'h0);
    scope_c  = scope_desc(16'h1C00, 8, 8, 0, 32'h200, 32'h0);
    push_desc_words(stream_a);
    wait_arms(ENG_STREAM, 1);
    tag_a = stub_tag(ENG_STREAM);
    check(u_stream_unit.desc == stream_a, "stream descriptor at arm");
    push_desc_words(stream_b);
    push_desc_words(scope_c);
    idle(60);
    check(stub_arms(ENG_CAPTURE) == 0, "scope started past a blocked head");
    rd_check(12'h040, 32'h2);
    check_status_busy(4'b0100);
    check(u_stream_unit.desc == stream_a && eng_cmd[ENG_STREAM].desc == stream_a,
          "descriptor not held while running");

    // Queue order once the stream engine is free, then both run at once
    expect_engine(OP_STREAM, ST_DONE, 16'h1A00, ENG_STREAM, 32'h0);
    stub_finish(ENG_STREAM);
    wait_arms(ENG_STREAM, 2);
    wait_arms(ENG_CAPTURE, 1);
    check(stub_tag(ENG_STREAM) != tag_a, "stream tag did not toggle");
    check(u_capture_unit.arm_cycle > u_stream_unit.arm_cycle, "scope armed before the stream");
    check(expected.size() == 0, "record of the first stream missing");

    // All four engines at once
    histo_d   = histo_desc(16'h1D00, 1, 2, 32'h0, 32'h0);
    average_e = average_desc(16'h1E00, PAT_PRBS9, 2, 3, 32'h100, 32'h0);
    push_desc_words(histo_d);
    push_desc_words(average_e);
    wait_arms(ENG_HISTO, 1);
    wait_arms(ENG_PRIMARY, 1);
    check_status_busy(4'b1111);
    check(u_histo_unit.desc == histo_d && u_primary_unit.desc == average_e,
          "descriptors of the running commands");

    // Records in the order the commands end, engine order within a cycle
    expect_engine(OP_HISTO, ST_DONE, 16'h1D00, ENG_HISTO, 32'h0);
    stub_finish(ENG_HISTO);
    idle(5);
    expect_engine(OP_AVERAGE, ST_DONE, 16'h1E00, ENG_PRIMARY, 32'h100);
    stub_finish(ENG_PRIMARY);
    idle(5);
    expect_engine(OP_SCOPE, ST_DONE, 16'h1C00, ENG_CAPTURE, 32'h200);
    expect_engine(OP_STREAM, ST_DONE, 16'h1B00, ENG_STREAM, 32'h100);
    finish_together(ENG_STREAM, ENG_CAPTURE);
    wait_records();
    check(u_stream_unit.done_cycle == u_capture_unit.done_cycle, "ends not in one cycle");
    check_status_busy(4'b0000);

    // Three engines end in one cycle, with a slow record port
    push_desc_words(histo_desc(16'h1F00, 1, 2, 32'h0, 32'h0));
    push_desc_words(stream_desc(16'h1F01, 1, 32'h0, 32'h0));
    push_desc_words(scope_desc(16'h1F02, 8, 8, 0, 32'h0, 32'h0));
    wait_arms(ENG_CAPTURE, 2);
    rec_ready_pct = 3;
    expect_engine(OP_SCOPE, ST_DONE, 16'h1F02, ENG_CAPTURE, 32'h0);
    expect_engine(OP_STREAM, ST_DONE, 16'h1F01, ENG_STREAM, 32'h0);
    expect_engine(OP_HISTO, ST_DONE, 16'h1F00, ENG_HISTO, 32'h0);
    @(negedge clk);
    stub_finish(ENG_HISTO);
    stub_finish(ENG_STREAM);
    stub_finish(ENG_CAPTURE);
    wait_records(20000);
    rec_ready_pct = 60;
    do_reset();
  endtask

  // Gate log: own and tag of every engine in the context of each gate
  task automatic check_own(int engine, bit own, string what);
    check(ctx.engine[engine].own == own, $sformatf(
          "%s: engine %0d own is %0d", what, engine, ctx.engine[engine].own));
    if (own) begin
      check(ctx.engine[engine].tag == stub_tag(engine), $sformatf("%s: engine %0d tag", what, engine
            ));
    end
  endtask

  task automatic index_pulse();
    @(negedge clk);
    index = 1'b1;
    @(negedge clk);
    index = 1'b0;
    idle(2);
  endtask

  task automatic test_gate_ownership();
    $display("test: gate ownership of stream, histogram and capture");
    do_reset();
    wr(12'h018, 32'h2);
    set_windows();
    for (int e = 0; e < CMD_ENGINES; e++) stub_config(e, 1);

    // A stream of three gates, armed while a gate is open
    @(negedge clk);
    read_gate = 1'b1;
    push_desc_words(stream_desc(16'h2A00, 3, 32'h0, 32'h0));
    wait_arms(ENG_STREAM, 1);
    gate_fall();
    check_own(ENG_STREAM, 0, "gate open at arm");
    for (int g = 0; g < 5; g++) begin
      gate_rise();
      check_own(ENG_STREAM, g < 3, $sformatf("stream gate %0d", g));
      check_own(ENG_HISTO, 0, "idle histogram");
      check_own(ENG_CAPTURE, 0, "idle capture");
      gate_fall();
    end
    expect_engine(OP_STREAM, ST_DONE, 16'h2A00, ENG_STREAM, 32'h0);
    stub_finish(ENG_STREAM);
    wait_records();

    // A histogram of two gates from an index pulse, beside a stream of every
    // gate until an abort
    push_desc_words(histo_desc(16'h2B00, 0, 2, 32'h0, 32'h0, 2'd2) | 256'h1000);
    push_desc_words(stream_desc(16'h2B01, 0, 32'h0, 32'h0));
    wait_arms(ENG_HISTO, 1);
    wait_arms(ENG_STREAM, 2);
    for (int g = 0; g < 2; g++) begin
      gate_rise();
      check_own(ENG_HISTO, 0, "histogram gate before the index pulse");
      check_own(ENG_STREAM, 1, "stream of every gate");
      gate_fall();
    end
    index_pulse();
    for (int g = 0; g < 4; g++) begin
      gate_rise();
      check_own(ENG_HISTO, g < 2, $sformatf("histogram gate %0d after the index", g));
      check_own(ENG_STREAM, 1, "stream of every gate");
      gate_fall();
    end
    expect_engine(OP_HISTO, ST_DONE, 16'h2B00, ENG_HISTO, 32'h0);
    stub_finish(ENG_HISTO);
    wait_records();
    stage_abort(16'h2B02);
    expect_engine(OP_STREAM, ST_ABORTED, 16'h2B01, ENG_STREAM, 32'h0);
    expect_record(OP_ABORT, ST_DONE, 16'h2B02);
    wr(12'h03C, 32'h0);
    gate_rise();
    check_own(ENG_STREAM, 0, "stream gate after the abort");
    gate_fall();
    wait_records();
    check(stub_aborts(ENG_STREAM) == 1, "stream abort pulses");

    // A scope with wait_index is armed at once, because its unit waits for
    // the index pulse itself, and owns the gates that rise while it runs
    push_desc_words(scope_desc(16'h2C00, 8, 8, 0, 32'h0, 32'h0) | 256'h1000);
    wait_arms(ENG_CAPTURE, 1);
    check(u_capture_unit.desc[0][12], "wait_index of the scope");
    check_status_busy(4'b0010);
    gate_rise();
    check_own(ENG_CAPTURE, 1, "scope gate");
    gate_fall();
    expect_engine(OP_SCOPE, ST_DONE, 16'h2C00, ENG_CAPTURE, 32'h0);
    stub_finish(ENG_CAPTURE);
    wait_records();
    gate_rise();
    check_own(ENG_CAPTURE, 0, "gate after the scope");
    gate_fall();

    // An abort reaches a scope that still waits for its index pulse
    push_desc_words(scope_desc(16'h2C01, 8, 8, 0, 32'h0, 32'h0) | 256'h1000);
    wait_arms(ENG_CAPTURE, 2);
    stage_abort(16'h2C02);
    expect_engine(OP_SCOPE, ST_ABORTED, 16'h2C01, ENG_CAPTURE, 32'h0);
    expect_record(OP_ABORT, ST_DONE, 16'h2C02);
    wr(12'h03C, 32'h0);
    wait_records();
    check(stub_aborts(ENG_CAPTURE) == 1, "scope abort pulses");

    // The primary owns measure gates under its own tag
    push_desc_words(measure_desc(16'h2D00, 48'd0, PAT_PRBS9, TGT_PR4) | 256'h200);
    wait_status(0, 1);
    gate_rise();
    check(ctx.engine[ENG_PRIMARY].own && ctx.measure && !ctx.average, "measure gate");
    gate_fall();
    stage_abort(16'h2D01);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h2D00, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h2D01);
    wr(12'h03C, 32'h0);
    wait_records();
    do_reset();
  endtask

  task automatic check_defaults(pattern_e pattern, target_e target, bit adapt, string what);
    check(
        !ctx.measure && !ctx.average && !ctx.cmd_first && ctx.bits_limit == '0 &&
          !ctx.engine[ENG_PRIMARY].own,
        {what, ": unowned gate flags"});
    check(ctx.pattern == pattern && ctx.target_sel == target && ctx.eq_adapt == adapt, $sformatf(
          "%s: pattern %0d target %0d adapt %0d", what, ctx.pattern, ctx.target_sel, ctx.eq_adapt));
  endtask

  task automatic test_defaults();
    desc_t d;
    $display("test: defaults in unowned gates");
    rd_check(12'h198, 32'h13);
    gate_rise();
    check_defaults(PAT_PRBS15, TGT_EPR4, 0, "first gate after reset");
    check(ctx.det_mode == DET_ML, "ML mode in unowned gates after reset");
    check(
        ctx.target[0] == 10'sd64 && ctx.target[1] == 10'sd64 && ctx.target[2] == -10'sd64 &&
          ctx.target[3] == -10'sd64,
        "EPR4 taps of the defaults");
    gate_fall();

    // New defaults take effect with the commit of a measure
    wr(12'h198, 32'hFFFF_FFE5);
    rd_check(12'h198, 32'h325);
    wr(12'h008, 32'h1);
    push_desc_words(measure_desc(16'h3A00, 48'd0, PAT_PRBS11, TGT_PR4, 1));
    wait_status(0, 1);
    gate_rise();
    check(ctx.measure && ctx.pattern == PAT_PRBS11 && ctx.target_sel == TGT_PR4 && ctx.eq_adapt,
          "measure gate takes its descriptor");
    check(ctx.det_mode == DET_ML, "measure gate takes det_mode of its descriptor");
    check(setup.default_pattern == PAT_PRBS31, "DEFAULTS commit");
    gate_fall();
    stage_abort(16'h3A01);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h3A00, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h3A01);
    wr(12'h03C, 32'h0);
    wait_records();
    gate_rise();
    check_defaults(PAT_PRBS31, TGT_CUSTOM, 1, "gate after the measure");
    check(ctx.det_mode == DET_NP, "DEFAULTS det_mode in an unowned gate");
    check(ctx.target == setup.custom_target, "custom taps of the defaults");
    gate_fall();

    // An average owns its gates until its unit reports done
    wr(12'h018, 32'h2);
    set_windows();
    stub_config(ENG_PRIMARY, 1);
    d    = average_desc(16'h3B00, PAT_PRBS9, 4, 2, 32'h0, 32'h0);
    d[1] = {22'h0, 1'b1, 1'b0, 2'b00, TGT_PR4, 1'b0, PAT_PRBS9};
    push_desc_words(d);
    wait_arms(ENG_PRIMARY, 1);
    gate_rise();
    check(
        ctx.average && !ctx.measure && ctx.cmd_first && ctx.pattern == PAT_PRBS9 &&
          ctx.target_sel == TGT_PR4 && !ctx.eq_adapt && ctx.engine[ENG_PRIMARY].own,
        "first average gate");
    check(ctx.det_mode == DET_NP, "average gate takes det_mode of its descriptor");
    gate_fall();
    gate_rise();
    check(ctx.average && !ctx.cmd_first, "second average gate");
    gate_fall();
    expect_engine(OP_AVERAGE, ST_DONE, 16'h3B00, ENG_PRIMARY, 32'h0);
    stub_finish(ENG_PRIMARY);
    wait_records();
    gate_rise();
    check_defaults(PAT_PRBS31, TGT_CUSTOM, 1, "gate after the average");
    gate_fall();
    do_reset();
  endtask

  task automatic test_abort_all_engines();
    int aborts_before[CMD_ENGINES];
    $display("test: abort with all four engines busy");
    do_reset();
    for (int variant = 0; variant < 2; variant++) begin
      wr(12'h018, 32'h2);
      set_windows();
      for (int e = 0; e < CMD_ENGINES; e++) stub_config(e, 1);
      // Units finish their aborts in reverse engine order
      stub_config(ENG_PRIMARY, 1, 20, ST_DONE, 45);
      stub_config(ENG_CAPTURE, 1, 20, ST_DONE, 30);
      stub_config(ENG_STREAM, 1, 20, ST_DONE, 15, 0, 1);
      stub_config(ENG_HISTO, 1, 20, ST_DONE, 2, variant == 1);
      client_bytes[DMA_STREAM] = 32'h60;
      for (int e = 0; e < CMD_ENGINES; e++) aborts_before[e] = stub_aborts(e);
      if (variant == 0) begin
        push_desc_words(measure_desc(16'h4A00, 48'd0) | 256'h200);
      end else begin
        push_desc_words(average_desc(16'h4A00, PAT_PRBS7, 1, 1, 32'h0, 32'h0));
      end
      push_desc_words(scope_desc(16'h4A01, 8, 8, 0, 32'h0, 32'h0));
      push_desc_words(stream_desc(16'h4A02, 0, 32'h0, 32'h0));
      push_desc_words(histo_desc(16'h4A03, 0, 4, 32'h0, 32'h0));
      push_desc_words(stream_desc(16'h4A04, 0, 32'h0, 32'h0));
      push_desc_words(make_desc(OP_SCOPE, 16'h4A05));
      wait_arms(ENG_HISTO, 1);
      gate_rise();
      check(
          ctx.engine[ENG_STREAM].own && ctx.engine[ENG_HISTO].own &&
            ctx.engine[ENG_CAPTURE].own && (ctx.measure || ctx.average),
          "all four own the gate");
      check_status_busy(4'b1111);
      stage_abort(16'h4A06);
      if (variant == 0) begin
        expect_record(OP_MEASURE, ST_ABORTED, 16'h4A00, DERR_NONE, 1);
      end else begin
        expect_engine(OP_AVERAGE, ST_ABORTED, 16'h4A00, ENG_PRIMARY, 32'h0);
      end
      expect_engine(OP_SCOPE, ST_ABORTED, 16'h4A01, ENG_CAPTURE, 32'h0);
      expect_engine(OP_STREAM, ST_ABORTED, 16'h4A02, ENG_STREAM, 32'h0, 32'h60);
      if (variant == 0) begin
        expect_engine(OP_HISTO, ST_ABORTED, 16'h4A03, ENG_HISTO, 32'h0);
      end else begin
        expect_engine(OP_HISTO, ST_DONE, 16'h4A03, ENG_HISTO, 32'h0);
      end
      expect_record(OP_STREAM, ST_FLUSHED, 16'h4A04);
      expect_record(OP_SCOPE, ST_FLUSHED, 16'h4A05);
      expect_record(OP_ABORT, ST_DONE, 16'h4A06);
      wr(12'h03C, 32'h0);
      if (variant == 1) begin
        // The histogram's own end is met only after the abort
        idle(1);
        stub_finish(ENG_HISTO);
      end
      gate_fall();
      wait_records();
      for (int e = 0; e < CMD_ENGINES; e++) begin
        check(stub_aborts(e) == aborts_before[e] + ((variant == 0 && e == ENG_PRIMARY) ? 0 : 1),
              $sformatf("engine %0d abort pulses", e));
      end
      check_status_busy(4'b0000);
      rd_check(12'h040, 32'h200);
      do_reset();
    end

    // An armed average whose unit is still finishing its abort takes no gate
    // and commits nothing
    begin
      desc_t d;
      int    commits_before;
      wr(12'h018, 32'h2);
      set_windows();
      stub_config(ENG_PRIMARY, 1, 20, ST_DONE, 80);
      wr(12'h008, 32'h1);
      d = average_desc(16'h4B00, PAT_PRBS7, 1, 1, 32'h0, 32'h0);
      d[0][13] = 1'b1;
      push_desc_words(d);
      wait_arms(ENG_PRIMARY, 1);
      commits_before = commits;
      stage_abort(16'h4B01);
      expect_engine(OP_AVERAGE, ST_ABORTED, 16'h4B00, ENG_PRIMARY, 32'h0);
      expect_record(OP_ABORT, ST_DONE, 16'h4B01);
      wr(12'h03C, 32'h0);
      gate_rise();
      check(!ctx.average && !ctx.engine[ENG_PRIMARY].own && commits == commits_before,
            "aborted average took a gate");
      gate_fall();
      wait_records();
      rd_check(12'h008, 32'h1);
      do_reset();
    end
  endtask

  task automatic test_ring_full();
    logic [31:0] data;
    $display("test: record ring full");
    do_reset();
    wr(12'h018, 32'h2);
    set_windows();
    ring_full = 1'b1;
    stub_config(ENG_STREAM, 0, 200);
    stub_config(ENG_CAPTURE, 0, 260);
    push_desc_words(stream_desc(16'h6A00, 1, 32'h0, 32'h0));
    push_desc_words(scope_desc(16'h6A01, 8, 8, 0, 32'h0, 32'h0));
    wait_arms(ENG_CAPTURE, 1);
    idle(300);
    push_desc_words(histo_desc(16'h6A02, 0, 1, 32'h0, 32'h0));
    idle(100);
    rd(12'h00C, data);
    check(data[6] && data[3:0] == 4'b0010, $sformatf("STATUS %h with records waiting", data));
    check(stub_arms(ENG_HISTO) == 0, "armed while the ring is full");
    rd_check(12'h040, 32'h1);
    check(records_seen == 0, "record written into a full ring");
    expect_engine(OP_STREAM, ST_DONE, 16'h6A00, ENG_STREAM, 32'h0);
    expect_engine(OP_SCOPE, ST_DONE, 16'h6A01, ENG_CAPTURE, 32'h0);
    expect_engine(OP_HISTO, ST_DONE, 16'h6A02, ENG_HISTO, 32'h0);
    ring_full = 1'b0;
    wait_records();
    check(stub_arms(ENG_HISTO) == 1, "histogram not armed after the ring drained");
    do_reset();
  endtask

  task automatic test_record_fields();
    $display("test: bus error, lengths, result flags and stream interrupts");
    do_reset();
    wr(12'h018, 32'h2);
    wr(12'h014, 32'h30);
    set_windows();

    // A stream whose region saw an error response ends with BUS_ERROR
    stub_config(ENG_STREAM, 0, 20, ST_DONE, 6, 0, 1);
    client_bytes[DMA_STREAM] = 32'h340;
    client_error[DMA_STREAM] = 1'b1;
    push_desc_words(stream_desc(16'h7A00, 2, 32'h400, 32'h0));
    expect_engine(OP_STREAM, ST_BUS_ERROR, 16'h7A00, ENG_STREAM, 32'h400, 32'h340, 4'b0010);
    wait_records();

    // A unit that never opened its region has no bytes and no error
    client_bytes[DMA_HISTO] = 32'h999;
    client_error[DMA_HISTO] = 1'b1;
    push_desc_words(histo_desc(16'h7A01, 3, 1, 32'h100, 32'h0));
    expect_engine(OP_HISTO, ST_DONE, 16'h7A01, ENG_HISTO, 32'h100);
    wait_records();

    // The averager's no-peak flag
    stub_config(ENG_PRIMARY, 0, 20, ST_DONE, 6, 0, 1, 4'b1000);
    client_bytes[DMA_AVERAGE] = 32'h1230;
    push_desc_words(average_desc(16'h7A02, PAT_PRBS11, 1, 2, 32'h800, 32'h0));
    expect_engine(OP_AVERAGE, ST_DONE, 16'h7A02, ENG_PRIMARY, 32'h800, 32'h1230, 4'b1000);
    wait_records();
    stub_config(ENG_PRIMARY, 0, 20, ST_NO_PROGRESS);
    push_desc_words(average_desc(16'h7A03, PAT_PRBS11, 1, 2, 32'h800, 32'h0));
    expect_engine(OP_AVERAGE, ST_NO_PROGRESS, 16'h7A03, ENG_PRIMARY, 32'h800);
    wait_records();

    // Stream ends that raise interrupts, and one that must not
    client_error[DMA_STREAM] = 1'b0;
    stub_config(ENG_STREAM, 0, 20, ST_TRUNCATED, 6, 0, 1);
    push_desc_words(stream_desc(16'h7A04, 2, 32'h0, 32'h0));
    expect_engine(OP_STREAM, ST_TRUNCATED, 16'h7A04, ENG_STREAM, 32'h0, 32'h340);
    wait_records();
    rd_check(12'h010, 32'h10);
    check(irq, "TRUNCATED irq");
    wr(12'h010, 32'h10);
    stub_config(ENG_STREAM, 0, 20, ST_OVERRUN, 6, 0, 1);
    push_desc_words(stream_desc(16'h7A05, 2, 32'h0, 32'h0));
    expect_engine(OP_STREAM, ST_OVERRUN, 16'h7A05, ENG_STREAM, 32'h0, 32'h340);
    wait_records();
    rd_check(12'h010, 32'h20);
    wr(12'h010, 32'h20);
    stub_config(ENG_HISTO, 0, 20, ST_TRUNCATED);
    client_error[DMA_HISTO] = 1'b0;
    push_desc_words(histo_desc(16'h7A06, 3, 1, 32'h100, 32'h0));
    expect_engine(OP_HISTO, ST_TRUNCATED, 16'h7A06, ENG_HISTO, 32'h100);
    wait_records();
    rd_check(12'h010, 32'h0);
    do_reset();
  endtask

  task automatic test_reset_all_active();
    $display("test: reset with all four engines active, access in the first cycle after");
    do_reset();
    wr(12'h018, 32'h2);
    set_windows();
    for (int e = 0; e < CMD_ENGINES; e++) stub_config(e, 1);
    push_desc_words(average_desc(16'h8A00, PAT_PRBS7, 1, 1, 32'h0, 32'h0));
    push_desc_words(scope_desc(16'h8A01, 8, 8, 0, 32'h0, 32'h0));
    push_desc_words(stream_desc(16'h8A02, 0, 32'h0, 32'h0));
    push_desc_words(histo_desc(16'h8A03, 0, 4, 32'h0, 32'h0));
    push_desc_words(stream_desc(16'h8A04, 0, 32'h0, 32'h0));
    wait_arms(ENG_HISTO, 1);
    @(negedge clk);
    read_gate = 1'b1;
    idle(3);
    check(ctx.average && ctx.engine[ENG_STREAM].own, "gate owned before the reset");
    rec_ready_pct = 5;
    stub_finish(ENG_CAPTURE);
    idle(8);
    check(rec_req.valid, "no record in flight at the reset");
    access_first_cycle(12'h018, 32'h1, 12'h018, 32'h0, 5);
    rec_ready_pct = 60;
    stub_defaults();
    win_base = '{default: '0};
    check(!irq && !rec_req.valid && queue_empty && !ctx.average && !count_stop && ctx.engine == '0,
          "state after reset");
    check(channel_id == 2'd1, "write in the first cycle after reset");
    rd_check(12'h00C, 32'h10);
    rd_check(12'h040, 32'h200);
    idle(100);
    check(records_seen == 0 && eng_cmd == '0, "record or command after reset");
    gate_fall();

    // Commands run as usual afterwards
    wr(12'h018, 32'h2);
    set_windows();
    push_desc_words(stream_desc(16'h8B00, 1, 32'h0, 32'h0));
    expect_engine(OP_STREAM, ST_DONE, 16'h8B00, ENG_STREAM, 32'h0);
    wait_records();
    do_reset();
  endtask

  // -------------------------------------------------------------------------
  // Abort limit
  // -------------------------------------------------------------------------
  task automatic test_abort_limit();
    logic [1:0] resp;
    $display("test: abort refused while four are counted, RING_RD still written");
    wr(12'h014, 32'h2);
    push_check(make_desc(opcode_e'(8'd0), 16'h6E0), ST_DESC_ERROR, DERR_OPCODE);
    rd_check(12'h010, 32'h4);
    wr(12'h010, 32'h4);

    // The ring holds the DESC_ERROR record. The first abort's record goes to
    // the record writer, which waits, and the next four are counted.
    ring_full = 1'b1;
    for (int i = 0; i < 5; i++) begin
      stage_abort(16'(16'h6A0 + i));
      wr(12'h03C, 32'h0);
    end
    rd_check(12'h010, 32'h0);
    rd_check(12'h00C, 32'h40);
    stage_abort(16'h6AF);
    abort_answered(AXI_RESP_SLVERR, "abort beyond four");
    rd_check(12'h010, 32'h2);
    idle(2);
    check(irq, "QUEUE_OVERFLOW of a refused abort raised no irq");
    wr(12'h010, 32'h2);
    rd_check(12'h040, 32'h200);
    check(stub_aborts(ENG_PRIMARY) == 0, "a refused abort reached an engine");

    // RING_RD is accepted at once and frees the ring
    wr(12'h254, 32'h1);
    check(ring_rd == 16'h1, "RING_RD write");
    for (int i = 0; i < 5; i++) expect_record(OP_ABORT, ST_DONE, 16'(16'h6A0 + i));
    ring_full = 1'b0;
    wait_records();
    rd_check(12'h00C, 32'h0);

    // An abort is counted through the cycle its record is handed over, so
    // a write decided in that cycle is refused and one in the next is taken.
    for (int offset = 0; offset < 2; offset++) begin
      ring_full = 1'b1;
      for (int i = 0; i < 5; i++) begin
        stage_abort(16'(16'h6C0 + 8 * offset + i));
        wr(12'h03C, 32'h0);
      end
      stage_abort(16'(16'h6C5 + 8 * offset));
      for (int i = 0; i < 5; i++) expect_record(OP_ABORT, ST_DONE, 16'(16'h6C0 + 8 * offset + i));
      if (offset == 1) expect_record(OP_ABORT, ST_DONE, 16'(16'h6C5 + 8 * offset));
      ring_full = 1'b0;
      while (!u_cmd_ctrl.abt_fifo_pop) @(negedge clk);
      if (offset == 1) @(negedge clk);
      axil_write_now(12'h03C, 32'h0);
      axil_finish_b(resp);
      check(resp == ((offset == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY), $sformatf(
            "abort decided %0d cycles after the hand-over answered %0d", offset, resp));
      wait_records();
    end
    rd_check(12'h010, 32'h2);
    do_reset();
  endtask

  // -------------------------------------------------------------------------
  // Lock failure by bits
  // -------------------------------------------------------------------------
  // The end is met COUNT_LATENCY cycles after the failing block leaves the
  // checker, and an abort that reaches the dispatcher in that cycle or later
  // leaves it LOCK_FAIL.
  localparam int FAIL_END = ERR_LATENCY + 5;

  task automatic lock_fail_abort(logic [15:0] cookie, int abort_after, status_e status);
    gate_ctx_t       gate_ctx;
    logic      [1:0] resp;
    int              stops;
    stops = stop_pulses;
    push_desc_words(measure_desc(cookie, 48'd0));
    wait_status(0, 1);
    gate_rise();
    gate_ctx = ctx;
    idle(20);
    stage_abort(16'(cookie + 16'h100));
    expect_record(OP_MEASURE, status, cookie, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'(cookie + 16'h100));
    chk_block(gate_ctx, 1'b1, 1'b1, 1'b0, 1'b0);
    idle(5);
    // The failing block leaves the checker in cycle c, and the abort
    // reaches the dispatcher in cycle c + abort_after.
    chk_block(gate_ctx, 1'b1, 1'b0, 1'b0, 1'b1);
    idle(abort_after - 2);
    axil_write_now(12'h03C, 32'h0);
    axil_finish_b(resp);
    check(resp == AXI_RESP_OKAY, "abort refused");
    wait_records();
    check(stop_pulses == stops + 1, "stop pulses of a lock failure");
    gate_fall();
    chk_block(gate_ctx, 1'b1, 1'b0, 1'b1, 1'b0);
    send_summary(1, 0, 1);
  endtask

  task automatic test_lock_fail_bits();
    gate_ctx_t gate_ctx;
    gate_ctx_t open_ctx;
    int        stops;
    $display("test: lock failure by bits against an abort");
    lock_fail_abort(16'h7D0, 250, ST_LOCK_FAIL);
    lock_fail_abort(16'h7D2, FAIL_END, ST_LOCK_FAIL);
    lock_fail_abort(16'h7D4, FAIL_END - 1, ST_ABORTED);

    // Failures in a gate of the measure before and in a gate that no
    // measure owns leave the measure running.
    push_desc_words(measure_desc(16'h7E0, 48'd0));
    wait_status(0, 1);
    gate_rise();
    gate_ctx = ctx;
    gate_fall();
    stage_abort(16'h7E1);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h7E0, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h7E1);
    wr(12'h03C, 32'h0);
    wait_records();
    stops = stop_pulses;
    @(negedge clk);
    read_gate = 1'b1;
    idle(2);
    open_ctx = ctx;
    check(!open_ctx.measure, "gate open before the measure is owned");
    push_desc_words(measure_desc(16'h7E2, 48'd0));
    wait_status(0, 1);
    @(negedge clk);
    read_gate = 1'b0;
    idle(4);
    gate_rise();
    check(ctx.measure && ctx.cmd_first, "measure started");
    chk_block(gate_ctx, 1'b0, 1'b1, 1'b0, 1'b1);
    chk_block(gate_ctx, 1'b0, 1'b0, 1'b1, 1'b0);
    send_summary(1, 0, 1);
    chk_block(open_ctx, 1'b1, 1'b1, 1'b0, 1'b1);
    chk_block(open_ctx, 1'b1, 1'b0, 1'b1, 1'b0);
    idle(2 * FAIL_END);
    check(status_word[0] && stop_pulses == stops, "a failure of another gate ended the measure");
    stage_abort(16'h7E3);
    expect_record(OP_MEASURE, ST_ABORTED, 16'h7E2, DERR_NONE, 1);
    expect_record(OP_ABORT, ST_DONE, 16'h7E3);
    wr(12'h03C, 32'h0);
    wait_records();
    gate_fall();
    do_reset();
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  initial begin
    model_reset();
    stub_defaults();
    for (int i = 0; i < NUM_COUNTERS; i++) cnt_r[i] = '0;
    idle(2);
    test_first_cycle_after_reset();
    test_register_map();
    test_unmapped_and_readonly();
    test_irq();
    test_counter_reads();
    test_setup_commit();
    test_desc_errors();
    test_measure_ends();
    test_queue_full();
    test_aborts();
    test_abort_timing();
    test_reset_mid_traffic();
    test_push_abort_timing();
    test_engine_dispatch();
    test_gate_ownership();
    test_defaults();
    test_np_results();
    test_abort_all_engines();
    test_ring_full();
    test_record_fields();
    test_reset_all_active();
    test_abort_limit();
    test_lock_fail_bits();
    idle(20);
    errors += stub_protocol_errors();
    if (errors == 0 && expected.size() == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
