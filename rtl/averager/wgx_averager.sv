// ---------------------------------------------------------------------------
// wgx_averager.sv  Average command: passes, correlation, results and output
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

  localparam int LIMIT_W = 8;
  localparam int FLAG_NO_PEAK = 3;
  localparam int GATES_W = 32;
  localparam int COUNTS = 2 ** COUNT_W;
  localparam logic [PERIOD_W-1:0] PERIOD_PRBS7 = PERIOD_W'(127);
  localparam logic [PERIOD_W-1:0] PERIOD_PRBS9 = PERIOD_W'(511);
  localparam logic [PERIOD_W-1:0] PERIOD_PRBS11 = PERIOD_W'(2047);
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

  // Input block with its lane summary and gate context
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [1:0]            pass;
    logic [COUNT_W-1:0]    data_count;
    logic [LANE_IDX_W-1:0] data_first;
    logic                  found;
    logic                  average;
    logic                  cmd_first;
    logic [USER_LEN_W-1:0] user_len;
    logic [LIMIT_W-1:0]    sync_fail;
    logic [LIMIT_W-1:0]    no_progress;
    logic [GAIN_W-1:0]     gain;
    tsamp_t [LANES-1:0]    offs;
  } in_t;

  state_e                   state_r;
  in_t                      in_nxt;
  in_t                      in_r;

  // Command
  pattern_e                 pattern_r;
  logic     [PERIODS_W-1:0] periods_r;
  logic     [PERIODS_W-1:0] periods_last_r;
  logic     [          2:0] phases_r;
  logic     [          1:0] phase_shift_r;
  logic     [         31:0] offset_r;
  logic     [         31:0] length_r;
  logic     [ PERIOD_W-1:0] period_r;
  logic     [  LIMIT_W-1:0] sync_limit_r;
  logic     [  LIMIT_W-1:0] progress_limit_r;
  logic     [   GAIN_W-1:0] gain_r;
  status_e                  status_r;
  logic                     abort;

  // Pass control
  logic                     started_r;
  logic                     ours_r;
  logic     [   PASS_W-1:0] pass_r;
  logic     [          1:0] quarter_r;
  logic     [PERIODS_W-1:0] periods_done_r;
  logic     [    POS_W-1:0] due_r;
  logic     [ PERIOD_W-1:0] room_r;
  logic     [    POS_W-1:0] dist_r;
  logic                     engaged_r;
  logic     [  GATES_W-1:0] gates_r;
  logic                     gate_found_r;
  logic                     gate_added_r;
  logic     [  LIMIT_W-1:0] sync_run_r;
  logic     [  LIMIT_W-1:0] progress_run_r;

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
  logic                      accumulating;
  logic                      gate_ours;
  logic                      active;
  logic                      first_gate;
  logic       [PERIOD_W-1:0] period_now;
  logic       [   POS_W-1:0] dist_now;
  logic                      tag_ok;
  logic                      take;
  logic       [ COUNT_W-1:0] avail;
  logic                      last_period;
  logic       [ COUNT_W-1:0] add_count;
  logic       [ COUNT_W-1:0] before_count;
  logic                      wrap;
  logic                      pass_end;
  logic                      all_passes;
  logic       [ COUNT_W-1:0] extra;
  logic       [  PERIOD_W:0] dist_less;
  logic       [   POS_W-1:0] dist_after;
  logic                      found_now;
  logic                      added_now;
  logic       [ LIMIT_W-1:0] sync_run_nxt;
  logic       [ LIMIT_W-1:0] progress_run_nxt;
  logic                      sync_fail;
  logic                      progress_fail;
  logic                      push_nxt;
  avg_entry_t                entry_nxt;
  logic                      push_r;
  avg_entry_t                entry_r;

  assign accumulating = (state_r == S_ACCUM);
  assign first_gate   = in_r.first && in_r.average && in_r.cmd_first && !started_r;
  assign gate_ours    = in_r.first ? (in_r.average && (in_r.cmd_first || started_r)) : ours_r;
  assign active       = in_r.valid && accumulating && gate_ours;

  always_comb begin
    case (pattern_r)
      PAT_PRBS7:  period_now = PERIOD_PRBS7;
      PAT_PRBS9:  period_now = PERIOD_PRBS9;
      PAT_PRBS11: period_now = PERIOD_PRBS11;
      default:    period_now = PERIOD_W'(in_r.user_len);
    endcase
  end

  // Distance from the first data lane to the position due
  always_comb begin
    if (engaged_r) begin
      dist_now = '0;
    end else if (in_r.first) begin
      dist_now = due_r;
    end else begin
      dist_now = dist_r;
    end
  end

  assign tag_ok = (in_r.pass == quarter_r);
  assign take = active && tag_ok && (dist_now < POS_W'(in_r.data_count));
  assign avail = in_r.data_count - COUNT_W'(dist_now);
  assign last_period = (periods_done_r == periods_last_r);
  assign add_count = (last_period && room_r < PERIOD_W'(avail)) ? COUNT_W'(room_r) : avail;
  assign wrap = (PERIOD_W'(add_count) >= room_r);
  assign before_count = wrap ? COUNT_W'(room_r) : add_count;
  assign pass_end = take && last_period && wrap;
  assign all_passes = pass_end && ({1'b0, pass_r} == phases_r - 3'd1);
  assign extra = avail - add_count;

  // Next room and position for every count of lanes added, formed from
  // registers alone and selected late. The tables cover every value of a
  // count, and the entries past LANES repeat the last one, so that no read
  // passes the end.
  logic [COUNTS-1:0][PERIOD_W-1:0] room_less;
  logic [COUNTS-1:0][PERIOD_W-1:0] room_wrap;
  logic [COUNTS-1:0][   POS_W-1:0] due_plus;

  always_comb begin
    logic [COUNT_W-1:0] added;
    for (int k = 0; k < COUNTS; k++) begin
      added        = (k > LANES) ? COUNT_W'(LANES) : COUNT_W'(k);
      room_less[k] = room_r - PERIOD_W'(added);
      room_wrap[k] = period_r + room_r - PERIOD_W'(added);
      due_plus[k]  = due_r + POS_W'(added);
    end
  end

  // Position of the next data lane against the one due, modulo P
  assign dist_less = {1'b0, PERIOD_W'(dist_now)} - (PERIOD_W + 1)'(in_r.data_count);
  assign dist_after = dist_less[PERIOD_W] ? POS_W'(dist_less[PERIOD_W-1:0] + period_r) :
                                            POS_W'(dist_less);

  always_comb begin
    entry_nxt          = '0;
    entry_nxt.phase    = pass_r;
    entry_nxt.start    = due_r;
    entry_nxt.first    = in_r.data_first + LANE_IDX_W'(dist_now);
    entry_nxt.n_before = before_count;
    entry_nxt.n_after  = add_count - before_count;
    entry_nxt.offs     = in_r.offs;
    push_nxt           = take;
  end

  // Gate outcome
  assign found_now = (gate_found_r && !in_r.first) || in_r.found;
  assign added_now = (gate_added_r && !in_r.first) || take;
  assign sync_run_nxt = found_now ? '0 : (sync_run_r == '1) ? sync_run_r : sync_run_r + 1'b1;
  assign progress_run_nxt = added_now ? '0 :
                            (progress_run_r == '1) ? progress_run_r : progress_run_r + 1'b1;
  assign sync_fail = active && in_r.last && !all_passes && (sync_limit_r != '0) &&
                     (sync_run_nxt >= sync_limit_r);
  assign progress_fail = active && in_r.last && !all_passes && (progress_limit_r != '0) &&
                         (progress_run_nxt >= progress_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r        <= 1'b0;
      ours_r           <= 1'b0;
      pass_r           <= '0;
      quarter_r        <= '0;
      periods_done_r   <= '0;
      due_r            <= '0;
      room_r           <= '0;
      dist_r           <= '0;
      engaged_r        <= 1'b0;
      gates_r          <= '0;
      gate_found_r     <= 1'b0;
      gate_added_r     <= 1'b0;
      sync_run_r       <= '0;
      progress_run_r   <= '0;
      period_r         <= '0;
      sync_limit_r     <= '0;
      progress_limit_r <= '0;
      gain_r           <= '0;
      push_r           <= 1'b0;
      entry_r          <= '0;
    end else begin
      push_r  <= push_nxt;
      entry_r <= entry_nxt;

      if (state_r == S_IDLE && i_cmd.arm) begin
        started_r      <= 1'b0;
        ours_r         <= 1'b0;
        pass_r         <= '0;
        quarter_r      <= '0;
        periods_done_r <= '0;
        due_r          <= '0;
        dist_r         <= '0;
        engaged_r      <= 1'b0;
        gates_r        <= '0;
        sync_run_r     <= '0;
        progress_run_r <= '0;
      end

      // context of the command's first gate
      if (accumulating && in_r.valid && first_gate) begin
        period_r         <= period_now;
        room_r           <= period_now;
        sync_limit_r     <= in_r.sync_fail;
        progress_limit_r <= in_r.no_progress;
        gain_r           <= in_r.gain;
        started_r        <= 1'b1;
      end

      if (accumulating && in_r.valid && in_r.first) begin
        ours_r <= gate_ours;
        if (gate_ours) begin
          gates_r <= gates_r + 1'b1;
        end
      end

      if (active) begin
        gate_found_r <= found_now;
        gate_added_r <= added_now;

        if (take) begin
          engaged_r <= !in_r.last;
          dist_r    <= '0;
          if (wrap) begin
            due_r          <= POS_W'(add_count - COUNT_W'(room_r));
            room_r         <= room_wrap[add_count];
            periods_done_r <= periods_done_r + 1'b1;
          end else begin
            due_r  <= due_plus[add_count];
            room_r <= room_less[add_count];
          end
          if (pass_end) begin
            engaged_r      <= 1'b0;
            pass_r         <= pass_r + 1'b1;
            periods_done_r <= '0;
            due_r          <= '0;
            room_r         <= period_r;
            dist_r         <= (extra == '0) ? '0 : POS_W'(room_wrap[avail]);
            if (!all_passes) begin
              quarter_r <= quarter_r + (2'd1 << (2'd2 - phase_shift_r));
            end
          end
        end else begin
          engaged_r <= 1'b0;
          dist_r    <= dist_after;
        end

        if (in_r.last) begin
          engaged_r      <= 1'b0;
          sync_run_r     <= sync_run_nxt;
          progress_run_r <= progress_run_nxt;
        end
      end
    end
  end

  assign o_quarter = quarter_r;

  // -------------------------------------------------------------------------
  // Accumulator banks
  // -------------------------------------------------------------------------
  logic              banks_idle;
  logic              banks_clear;
  logic              banks_clearing;
  logic              rd_valid;
  logic [PASS_W-1:0] rd_phase;
  logic [ POS_W-1:0] rd_pos;
  logic [ ACC_W-1:0] rd_data;

  assign banks_clear = (state_r == S_IDLE) && i_cmd.arm;

  wgx_avg_banks u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_period_low(period_r[BANK_W-1:0]),
      .i_push      (push_r),
      .i_entry     (entry_r),
      .o_idle      (banks_idle),
      .i_clear     (banks_clear),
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
      .i_period    (period_r),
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
      .i_period    (period_r),
      .i_phases    (phases_r),
      .i_shift     (phase_shift_r),
      .i_gain      (gain_r),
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
      .i_period   (period_r),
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
      o_rsp.result[4] = gates_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> avail >= add_count);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> avail <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_ACCUM && started_r |-> room_r != '0 && room_r <= period_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_ACCUM && started_r |-> PERIOD_W'(due_r) + room_r == period_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp.done |=> !o_rsp.busy);

endmodule
