// ---------------------------------------------------------------------------
// wgx_averager.sv  Average command: input stage, command state, response
// ---------------------------------------------------------------------------

module wgx_averager
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
  import wgx_avg_gain_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  gate_ctx_t        i_ctx,
    input  ablk_t            i_align,
    input  cblk_t            i_chk,
    input  eng_cmd_t         i_cmd,
    output eng_rsp_t         o_rsp,
    output logic      [ 1:0] o_quarter,
    output logic      [ 6:0] o_user_raddr,
    input  logic      [31:0] i_user_rdata,
    output dma_req_t         o_dma_req,
    input  dma_rsp_t         i_dma_rsp
);

  localparam int FLAG_NO_PEAK = 3;
  localparam int GAIN_INDEX_W = $clog2(GAIN_BINS);
  localparam int GAIN_TOP_LSB = GAIN_BIN_LSB + GAIN_INDEX_W;

  typedef enum logic [3:0] {
    S_IDLE,
    S_ACCUM,
    S_DRAIN,
    S_CORR,
    S_OUT,
    S_CALC,
    S_WAIT_DMA,
    S_ABORT_WAIT,
    S_FINISH
  } state_e;

  state_e                     state_r;
  avg_block_t                 in_nxt;
  avg_block_t                 in_r;

  // Command
  pattern_e                   pattern_r;
  logic       [PERIODS_W-1:0] periods_r;
  logic       [PERIODS_W-1:0] periods_last_r;
  logic       [          2:0] phases_r;
  logic       [          1:0] phase_shift_r;
  logic       [         31:0] offset_r;
  logic       [         31:0] length_r;
  status_e                    status_r;
  logic                       abort;

  // -------------------------------------------------------------------------
  // Input stage
  // -------------------------------------------------------------------------
  always_comb begin
    in_nxt             = '0;
    in_nxt.valid       = i_align.hdr.valid;
    in_nxt.first       = i_align.hdr.first;
    in_nxt.last        = i_align.hdr.last;
    in_nxt.pass        = i_align.pass;
    in_nxt.found       = i_chk.sync_found;
    in_nxt.average     = i_ctx.average;
    in_nxt.cmd_first   = i_ctx.cmd_first;
    in_nxt.user_len    = i_ctx.setup.user_len;
    in_nxt.sync_fail   = i_ctx.setup.sync_fail_gates;
    in_nxt.no_progress = i_ctx.setup.no_progress_gates;
    in_nxt.offs        = i_align.offs;

    // sharpening gain of the gate's bit period, zero outside the table
    if (i_ctx.setup.nco_step[31:GAIN_TOP_LSB] == GAIN_FIRST_STEP[31:GAIN_TOP_LSB]) begin
      in_nxt.gain = GAIN_TABLE[i_ctx.setup.nco_step[GAIN_TOP_LSB-1:GAIN_BIN_LSB]];
    end

    // data lanes are one run that ends at the block end
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (i_chk.data[lane]) begin
        in_nxt.data_first = LANE_IDX_W'(lane);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      in_nxt.data_count = in_nxt.data_count + COUNT_W'(i_chk.data[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r <= '0;
    end else begin
      in_r <= in_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Pass control
  // -------------------------------------------------------------------------
  logic                      arm;
  logic                      accumulating;
  logic       [PERIOD_W-1:0] period;
  logic       [  GAIN_W-1:0] gain;
  logic       [ GATES_W-1:0] gates;
  logic                      take;
  logic                      all_passes;
  logic                      sync_fail;
  logic                      progress_fail;
  logic                      push;
  avg_entry_t                entry;

  assign arm          = (state_r == S_IDLE) && i_cmd.arm;
  assign accumulating = (state_r == S_ACCUM);

  wgx_avg_pass u_pass (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_arm          (arm),
      .i_accumulating (accumulating),
      .i_pattern      (pattern_r),
      .i_periods_last (periods_last_r),
      .i_phases       (phases_r),
      .i_shift        (phase_shift_r),
      .i_block        (in_r),
      .o_period       (period),
      .o_gain         (gain),
      .o_quarter      (o_quarter),
      .o_gates        (gates),
      .o_take         (take),
      .o_all_passes   (all_passes),
      .o_sync_fail    (sync_fail),
      .o_progress_fail(progress_fail),
      .o_push         (push),
      .o_entry        (entry)
  );

  // -------------------------------------------------------------------------
  // Accumulator banks
  // -------------------------------------------------------------------------
  logic              banks_idle;
  logic              banks_clearing;
  logic              rd_valid;
  logic [PASS_W-1:0] rd_phase;
  logic [ POS_W-1:0] rd_pos;
  logic [ ACC_W-1:0] rd_data;

  wgx_avg_banks u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_period_low(period[BANK_W-1:0]),
      .i_push      (push),
      .i_entry     (entry),
      .o_idle      (banks_idle),
      .i_clear     (arm),
      .o_clearing  (banks_clearing),
      .i_rd_valid  (rd_valid),
      .i_rd_phase  (rd_phase),
      .i_rd_pos    (rd_pos),
      .o_rd_data   (rd_data)
  );

  // -------------------------------------------------------------------------
  // Pattern bits
  // -------------------------------------------------------------------------
  logic pattern_start;
  logic pattern_ready;
  logic pattern_valid;
  logic pattern_bit;

  wgx_avg_pattern u_pattern (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (pattern_start),
      .i_pattern   (pattern_r),
      .i_period    (period),
      .i_ready     (pattern_ready),
      .o_valid     (pattern_valid),
      .o_bit       (pattern_bit),
      .o_user_raddr(o_user_raddr),
      .i_user_rdata(i_user_rdata)
  );

  // -------------------------------------------------------------------------
  // Transition response memory
  // -------------------------------------------------------------------------
  // Requests are registered before the memory, so a read returns its data
  // three cycles after the request. One word a row keeps the write mask
  // constant.
  logic                h_wen;
  logic [H_ADDR_W-1:0] h_waddr;
  logic [   ACC_W-1:0] h_wdata;
  logic                h_ren;
  logic [H_ADDR_W-1:0] h_raddr;
  logic                h_wen_r;
  logic [H_ADDR_W-1:0] h_waddr_r;
  logic [   ACC_W-1:0] h_wdata_r;
  logic                h_ren_r;
  logic [H_ADDR_W-1:0] h_raddr_r;
  logic [   ACC_W-1:0] h_word;
  logic [   ACC_W-1:0] h_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_wen_r   <= 1'b0;
      h_waddr_r <= '0;
      h_wdata_r <= '0;
      h_ren_r   <= 1'b0;
      h_raddr_r <= '0;
      h_rdata   <= '0;
    end else begin
      h_wen_r   <= h_wen;
      h_waddr_r <= h_waddr;
      h_wdata_r <= h_wdata;
      h_ren_r   <= h_ren;
      h_raddr_r <= h_raddr;
      h_rdata   <= h_word;
    end
  end

  wgx_ram_1r1w #(
      .WIDTH(ACC_W),
      .DEPTH(H_COUNT_MAX)
  ) u_h_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (h_wen_r),
      .i_waddr(h_waddr_r),
      .i_wdata(h_wdata_r),
      .i_wmask('1),
      .i_ren  (h_ren_r),
      .i_raddr(h_raddr_r),
      .o_rdata(h_word)
  );

  // -------------------------------------------------------------------------
  // Correlation
  // -------------------------------------------------------------------------
  logic                       corr_start;
  logic                       corr_done;
  logic                       corr_rd_valid;
  logic        [  PASS_W-1:0] corr_rd_phase;
  logic        [   POS_W-1:0] corr_rd_pos;
  logic                       corr_h_ren;
  logic        [H_ADDR_W-1:0] corr_h_raddr;
  logic signed [   ACC_W-1:0] peak_value;
  logic        [H_ADDR_W-1:0] peak_index;

  assign corr_start = (state_r == S_DRAIN) && banks_idle && !abort;

  wgx_avg_corr u_corr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (corr_start),
      .i_abort     (abort),
      .i_period    (period),
      .i_phases    (phases_r),
      .i_shift     (phase_shift_r),
      .i_gain      (gain),
      .o_done      (corr_done),
      .o_pat_start (pattern_start),
      .o_pat_ready (pattern_ready),
      .i_pat_valid (pattern_valid),
      .i_pat_bit   (pattern_bit),
      .o_rd_valid  (corr_rd_valid),
      .o_rd_phase  (corr_rd_phase),
      .o_rd_pos    (corr_rd_pos),
      .i_rd_data   (rd_data),
      .o_h_wen     (h_wen),
      .o_h_addr    (h_waddr),
      .o_h_data    (h_wdata),
      .o_h_ren     (corr_h_ren),
      .o_h_raddr   (corr_h_raddr),
      .i_h_data    (h_rdata),
      .o_peak_value(peak_value),
      .o_peak_index(peak_index)
  );

  // -------------------------------------------------------------------------
  // Output to the region
  // -------------------------------------------------------------------------
  logic                out_start;
  logic                out_closed;
  logic                out_rd_valid;
  logic [  PASS_W-1:0] out_rd_phase;
  logic [   POS_W-1:0] out_rd_pos;
  logic                out_h_ren;
  logic [H_ADDR_W-1:0] out_h_raddr;
  logic                calc_h_ren;
  logic [H_ADDR_W-1:0] calc_h_raddr;
  logic                dma_done_r;

  assign out_start = (state_r == S_CORR) && corr_done && !abort;

  wgx_avg_out u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (out_start),
      .i_abort    (abort),
      .i_offset   (offset_r),
      .i_length   (length_r),
      .i_period   (period),
      .i_phases   (phases_r),
      .o_closed   (out_closed),
      .o_rd_valid (out_rd_valid),
      .o_rd_phase (out_rd_phase),
      .o_rd_pos   (out_rd_pos),
      .i_rd_data  (rd_data),
      .o_h_ren    (out_h_ren),
      .o_h_addr   (out_h_raddr),
      .i_h_data   (h_rdata),
      .o_dma_req  (o_dma_req),
      .i_dma_ready(i_dma_rsp.ready),
      .i_dma_full (i_dma_rsp.full)
  );

  assign rd_valid = corr_rd_valid || out_rd_valid;
  assign rd_phase = corr_rd_valid ? corr_rd_phase : out_rd_phase;
  assign rd_pos   = corr_rd_valid ? corr_rd_pos : out_rd_pos;
  assign h_ren    = corr_h_ren || out_h_ren || calc_h_ren;
  assign h_raddr  = corr_h_ren ? corr_h_raddr : out_h_ren ? out_h_raddr : calc_h_raddr;

  // -------------------------------------------------------------------------
  // Peak and PW50
  // -------------------------------------------------------------------------
  logic             calc_start;
  logic             calc_done;
  logic [ACC_W-1:0] result_peak;
  logic [ACC_W-1:0] result_time;
  logic [ACC_W-1:0] result_width;
  logic             no_peak;

  assign calc_start = (state_r == S_OUT) && out_closed && !abort;

  wgx_avg_calc u_calc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (calc_start),
      .i_abort     (abort),
      .i_shift     (phase_shift_r),
      .i_peak_value(peak_value),
      .i_peak_index(peak_index),
      .o_h_ren     (calc_h_ren),
      .o_h_addr    (calc_h_raddr),
      .i_h_data    (h_rdata),
      .o_done      (calc_done),
      .o_peak      (result_peak),
      .o_time      (result_time),
      .o_width     (result_width),
      .o_no_peak   (no_peak)
  );

  // -------------------------------------------------------------------------
  // Command state
  // -------------------------------------------------------------------------
  assign abort = i_cmd.abort && (state_r != S_IDLE) && (state_r != S_FINISH) &&
                 (state_r != S_ABORT_WAIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      status_r       <= ST_DONE;
      pattern_r      <= PAT_PRBS7;
      periods_r      <= '0;
      periods_last_r <= '0;
      phases_r       <= 3'd1;
      phase_shift_r  <= '0;
      offset_r       <= '0;
      length_r       <= '0;
      dma_done_r     <= 1'b0;
    end else begin
      if (i_dma_rsp.done) begin
        dma_done_r <= 1'b1;
      end

      case (state_r)
        S_IDLE: begin
          if (i_cmd.arm) begin
            state_r        <= S_ACCUM;
            status_r       <= ST_DONE;
            pattern_r      <= pattern_e'(i_cmd.desc[1][2:0]);
            periods_r      <= i_cmd.desc[2][PERIODS_W-1:0];
            periods_last_r <= i_cmd.desc[2][PERIODS_W-1:0] - 1'b1;
            phases_r       <= i_cmd.desc[2][18:16];
            phase_shift_r  <= i_cmd.desc[2][18] ? 2'd2 : i_cmd.desc[2][17] ? 2'd1 : 2'd0;
            offset_r       <= i_cmd.desc[4];
            length_r       <= {i_cmd.desc[5][31:4], 4'b0000};
            dma_done_r     <= 1'b0;
          end
        end
        S_ACCUM: begin
          // an end met in the cycle of an abort keeps its own status
          if (sync_fail) begin
            status_r <= ST_SYNC_FAIL;
            state_r  <= S_FINISH;
          end else if (progress_fail) begin
            status_r <= ST_NO_PROGRESS;
            state_r  <= S_FINISH;
          end else if (abort) begin
            status_r <= ST_ABORTED;
            state_r  <= S_FINISH;
          end else if (all_passes) begin
            state_r <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (abort) begin
            status_r <= ST_ABORTED;
            state_r  <= S_FINISH;
          end else if (corr_start) begin
            state_r <= S_CORR;
          end
        end
        S_CORR: begin
          if (abort) begin
            status_r <= ST_ABORTED;
            state_r  <= S_FINISH;
          end else if (corr_done) begin
            state_r <= S_OUT;
          end
        end
        S_OUT: begin
          if (abort) begin
            status_r <= ST_ABORTED;
            state_r  <= S_ABORT_WAIT;
          end else if (out_closed) begin
            state_r <= S_CALC;
          end
        end
        S_CALC: begin
          if (abort) begin
            status_r <= ST_ABORTED;
            state_r  <= S_ABORT_WAIT;
          end else if (calc_done) begin
            state_r <= S_WAIT_DMA;
          end
        end
        S_WAIT_DMA: begin
          if (dma_done_r) begin
            state_r <= S_FINISH;
          end else if (abort) begin
            status_r <= ST_ABORTED;
            state_r  <= S_ABORT_WAIT;
          end
        end
        S_ABORT_WAIT: begin
          if (out_closed && dma_done_r) begin
            state_r <= S_FINISH;
          end
        end
        // entries still in the banks drain before done, so that none of them
        // can land after the clear of the next command
        default: begin
          if (banks_idle) begin
            state_r <= S_IDLE;
          end
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Response
  // -------------------------------------------------------------------------
  always_comb begin
    o_rsp        = '0;
    o_rsp.busy   = (state_r != S_IDLE);
    o_rsp.done   = (state_r == S_FINISH) && banks_idle;
    o_rsp.status = status_r;
    if (o_rsp.done) begin
      o_rsp.result[4] = gates;
      if (status_r == ST_DONE) begin
        o_rsp.result[3] = 32'(periods_r);
        if (no_peak) begin
          o_rsp.flags[FLAG_NO_PEAK] = 1'b1;
        end else begin
          o_rsp.result[0] = result_peak;
          o_rsp.result[1] = result_time;
          o_rsp.result[2] = result_width;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_align.hdr.valid == i_chk.hdr.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_align.hdr.valid |-> i_align.hdr.tag == i_chk.hdr.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.arm |-> state_r == S_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !banks_clearing);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.done |=> !o_rsp.busy);

endmodule
