// ---------------------------------------------------------------------------
// wgx_histo.sv  Sample histogram engine with DMA readout
// ---------------------------------------------------------------------------

module wgx_histo
  import wgx_pkg::*;
#(
    parameter int BIN_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input gate_ctx_t i_ctx,
    input gate_ctx_t i_det_ctx,

    // Sample sources
    input logic              i_sample_valid,
    input adc_t  [LANES-1:0] i_sample,
    input logic              i_read_gate,
    input fvec_t             i_fe,
    input rblk_t             i_rblk,
    input yblk_t             i_yblk,
    input eblk_t             i_err,

    // Dispatcher
    input  eng_cmd_t i_cmd,
    output eng_rsp_t o_rsp,

    // DMA client
    output dma_req_t o_dma_req,
    input  dma_rsp_t i_dma_rsp
);

  localparam int SAMPLE_W = ERR_W;
  localparam int SUM_W = SAMPLE_W + 1;
  localparam int BIN_IDX_W = 8;
  localparam int ROW_IDX_W = 7;
  localparam int ROW_W = 2 * BIN_W;
  localparam int OUT_BIN_W = 32;
  localparam int BEATS = 64;
  localparam int BEAT_IDX_W = 7;
  localparam int GATE_W = 16;
  localparam int COUNT_ADD_W = 4;
  localparam int OUT_DEPTH = 4;
  localparam int CREDIT_W = 3;
  localparam int DRAIN_CYCLES = 4;
  localparam int FLUSH_CYCLES = 8;
  localparam int WAIT_W = 4;

  localparam logic [2:0] SRC_ADC = 3'd0;
  localparam logic [2:0] SRC_FE = 3'd1;
  localparam logic [2:0] SRC_INTERP = 3'd2;
  localparam logic [2:0] SRC_EQ = 3'd3;
  localparam logic [2:0] SRC_ERROR = 3'd4;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  localparam logic [BIN_W-1:0] BIN_MAX = '1;

  typedef enum logic [2:0] {
    HS_IDLE,
    HS_COUNT,
    HS_DRAIN,
    HS_READ,
    HS_FLUSH,
    HS_CLOSE,
    HS_FINISH
  } histo_state_e;

  histo_state_e state_r;
  logic         arm;
  logic         abort;
  logic         aborted_r;
  logic         read_all;

  // The command has met its end once the DMA has taken the last beat, so an
  // abort from the next cycle on leaves it DONE, as for a scope.
  assign arm = i_cmd.arm && state_r == HS_IDLE;
  assign abort = i_cmd.abort &&
                 (state_r == HS_COUNT || state_r == HS_DRAIN || (state_r == HS_READ && !read_all));

  // -------------------------------------------------------------------------
  // Command fields
  // -------------------------------------------------------------------------
  logic        [       2:0]      source_r;
  logic signed [       9:0]      offset_r;
  logic        [GATE_W-1:0]      gates_r;
  logic        [      31:0]      region_offset_r;
  logic        [      31:0]      region_length_r;
  logic                          open_r;
  logic                          clear_r;

  // Each lane has its own copy of the shift, so that no register drives the
  // shifters of all lanes. Synthesis joins equal registers, so the copies
  // carry the keep attribute.
  (* keep *)
  logic        [ LANES-1:0][3:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r        <= '0;
      shift_r         <= '0;
      offset_r        <= '0;
      gates_r         <= '0;
      region_offset_r <= '0;
      region_length_r <= '0;
      open_r          <= 1'b0;
      clear_r         <= 1'b0;
    end else begin
      open_r  <= arm;
      clear_r <= arm;
      if (arm) begin
        source_r        <= i_cmd.desc[1][2:0];
        shift_r         <= {LANES{i_cmd.desc[1][11:8]}};
        offset_r        <= i_cmd.desc[1][25:16];
        gates_r         <= i_cmd.desc[2][GATE_W-1:0];
        region_offset_r <= {i_cmd.desc[4][31:8], 8'h00};
        region_length_r <= {i_cmd.desc[5][31:4], 4'h0};
      end
    end
  end

  // -------------------------------------------------------------------------
  // ADC samples
  // -------------------------------------------------------------------------
  // The samples are delayed by two cycles, so that a gate's first sample
  // meets the gate context presented two cycles after the gate rises.
  logic             armed_r;
  logic             adc_gate;
  logic             adc_gate_d1_r;
  logic             adc_start_d1_r;
  logic             adc_end_d1_r;
  logic             adc_valid_d1_r;
  adc_t [LANES-1:0] adc_d1_r;
  logic             adc_gate_d2_r;
  logic             adc_start_d2_r;
  logic             adc_end_d2_r;
  logic             adc_valid_d2_r;
  adc_t [LANES-1:0] adc_d2_r;
  logic             fe_gate_r;

  // A gate that is high when reset ends counts only after it has been low.
  assign adc_gate = i_read_gate && armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r        <= 1'b0;
      adc_gate_d1_r  <= 1'b0;
      adc_start_d1_r <= 1'b0;
      adc_end_d1_r   <= 1'b0;
      adc_valid_d1_r <= 1'b0;
      adc_gate_d2_r  <= 1'b0;
      adc_start_d2_r <= 1'b0;
      adc_end_d2_r   <= 1'b0;
      adc_valid_d2_r <= 1'b0;
      fe_gate_r      <= 1'b0;
    end else begin
      if (!i_read_gate) begin
        armed_r <= 1'b1;
      end
      adc_gate_d1_r  <= adc_gate;
      adc_start_d1_r <= adc_gate && !adc_gate_d1_r;
      adc_end_d1_r   <= !adc_gate && adc_gate_d1_r;
      adc_valid_d1_r <= i_sample_valid;
      adc_gate_d2_r  <= adc_gate_d1_r;
      adc_start_d2_r <= adc_start_d1_r;
      adc_end_d2_r   <= adc_end_d1_r;
      adc_valid_d2_r <= adc_valid_d1_r;
      fe_gate_r      <= i_fe.gate;
    end
  end

  always_ff @(posedge i_clk) begin
    adc_d1_r <= i_sample;
    adc_d2_r <= adc_d1_r;
  end

  // -------------------------------------------------------------------------
  // Source select
  // -------------------------------------------------------------------------
  logic                src_start;
  logic                src_end;
  logic    [LANES-1:0] src_mask;
  sample_t [LANES-1:0] src_sample;

  function automatic logic [LANES-1:0] lanes_below(logic [COUNT_W-1:0] count);
    logic [LANES-1:0] mask;
    for (int l = 0; l < LANES; l++) begin
      mask[l] = COUNT_W'(l) < count;
    end
    return mask;
  endfunction

  always_comb begin
    src_start = 1'b0;
    src_end   = 1'b0;
    src_mask  = '0;
    for (int l = 0; l < LANES; l++) begin
      src_sample[l] = '0;
    end
    case (source_r)
      SRC_ADC: begin
        src_start = adc_start_d2_r;
        src_end   = adc_end_d2_r;
        src_mask  = {LANES{adc_valid_d2_r && adc_gate_d2_r}};
        for (int l = 0; l < LANES; l++) begin
          src_sample[l] = SAMPLE_W'(adc_d2_r[l]);
        end
      end
      SRC_FE: begin
        src_start = i_fe.start;
        src_end   = fe_gate_r && !i_fe.gate;
        src_mask  = {LANES{i_fe.valid && i_fe.gate}};
        for (int l = 0; l < LANES; l++) begin
          src_sample[l] = SAMPLE_W'(i_fe.lane[l]);
        end
      end
      SRC_INTERP: begin
        src_start = i_rblk.hdr.valid && i_rblk.hdr.first;
        src_end   = i_rblk.hdr.valid && i_rblk.hdr.last;
        src_mask  = i_rblk.hdr.valid ? lanes_below(i_rblk.hdr.count) : '0;
        for (int l = 0; l < LANES; l++) begin
          src_sample[l] = SAMPLE_W'(i_rblk.main[l]);
        end
      end
      SRC_EQ: begin
        src_start = i_yblk.hdr.valid && i_yblk.hdr.first;
        src_end   = i_yblk.hdr.valid && i_yblk.hdr.last;
        src_mask  = i_yblk.hdr.valid ? lanes_below(i_yblk.hdr.count) : '0;
        for (int l = 0; l < LANES; l++) begin
          src_sample[l] = SAMPLE_W'(i_yblk.lane[l]);
        end
      end
      SRC_ERROR: begin
        src_start = i_err.hdr.valid && i_err.hdr.first;
        src_end   = i_err.hdr.valid && i_err.hdr.last;
        src_mask  = i_err.hdr.valid ? lanes_below(i_err.hdr.count) : '0;
        for (int l = 0; l < LANES; l++) begin
          src_sample[l] = SAMPLE_W'(i_err.error[l]);
        end
      end
      default: ;
    endcase
  end

  // -------------------------------------------------------------------------
  // Stage 0, registered source and gate ownership
  // -------------------------------------------------------------------------
  eng_gate_t             src_gate;
  logic                  s0_start_r;
  logic                  s0_end_r;
  logic                  s0_own_r;
  logic      [LANES-1:0] s0_mask_r;
  sample_t   [LANES-1:0] s0_sample_r;

  // Error blocks come after the detector, where the gate context may
  // already belong to a later gate.
  assign src_gate = (source_r == SRC_ERROR) ? i_det_ctx.engine[ENG_HISTO] : i_ctx.engine[ENG_HISTO];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_start_r <= 1'b0;
      s0_end_r   <= 1'b0;
      s0_own_r   <= 1'b0;
      s0_mask_r  <= '0;
    end else begin
      s0_start_r <= src_start;
      s0_end_r   <= src_end;
      s0_own_r   <= src_gate.own && (src_gate.tag == i_cmd.tag);
      s0_mask_r  <= src_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_sample_r <= src_sample;
  end

  // -------------------------------------------------------------------------
  // Gates taken
  // -------------------------------------------------------------------------
  logic                   counting;
  logic                   start_ok;
  logic                   take;
  logic                   gate_done;
  logic                   last_gate;
  logic                   taking_r;
  logic [     GATE_W-1:0] gates_ended_r;
  logic [           31:0] gates_started_r;
  logic [      LANES-1:0] take_mask;
  logic [COUNT_ADD_W-1:0] count_add;
  logic [COUNT_ADD_W-1:0] count_add_r;
  logic [      CNT_W-1:0] samples_r;

  assign counting  = state_r == HS_COUNT;
  assign start_ok  = counting && s0_start_r && s0_own_r;
  assign take      = counting && (s0_start_r ? start_ok : taking_r);
  assign gate_done = take && s0_end_r;
  assign last_gate = gate_done && (gates_ended_r + 1'b1 == gates_r);
  assign take_mask = s0_mask_r & {LANES{take}};

  always_comb begin
    count_add = '0;
    for (int l = 0; l < LANES; l++) begin
      count_add = count_add + COUNT_ADD_W'(take_mask[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taking_r        <= 1'b0;
      gates_ended_r   <= '0;
      gates_started_r <= '0;
      count_add_r     <= '0;
      samples_r       <= '0;
    end else begin
      taking_r    <= take && !s0_end_r;
      count_add_r <= count_add;
      if (arm) begin
        gates_ended_r   <= '0;
        gates_started_r <= '0;
        samples_r       <= '0;
      end else begin
        samples_r <= samples_r + CNT_W'(count_add_r);
        if (start_ok) begin
          gates_started_r <= gates_started_r + 1'b1;
        end
        if (gate_done) begin
          gates_ended_r <= gates_ended_r + 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1, bins
  // -------------------------------------------------------------------------
  logic    [LANES-1:0]                s1_valid_r;
  logic    [LANES-1:0][BIN_IDX_W-1:0] s1_bin_r;
  logic    [LANES-1:0][BIN_IDX_W-1:0] bin;
  sample_t [LANES-1:0]                shifted;
  logic    [LANES-1:0][    SUM_W-1:0] sum;

  for (genvar l = 0; l < LANES; l++) begin : g_bin
    assign shifted[l] = s0_sample_r[l] >>> shift_r[l];

    wgx_add_fast #(
        .WIDTH(SUM_W)
    ) u_offset (
        .i_a    (SUM_W'(shifted[l])),
        .i_b    (SUM_W'(offset_r)),
        .i_carry(1'b0),
        .o_sum  (sum[l])
    );

    // clamp to the bins
    always_comb begin
      if (sum[l][SUM_W-1]) begin
        bin[l] = '0;
      end else if (sum[l][SUM_W-2:BIN_IDX_W] != '0) begin
        bin[l] = '1;
      end else begin
        bin[l] = sum[l][BIN_IDX_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
    end else begin
      s1_valid_r <= take_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_bin_r <= bin;
  end

  // -------------------------------------------------------------------------
  // Lanes
  // -------------------------------------------------------------------------
  logic                            rd_issue;
  logic [ROW_IDX_W-1:0]            rd_row_r;
  logic [    LANES-1:0][ROW_W-1:0] lane_row;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    wgx_histo_lane #(
        .BIN_W(BIN_W)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (clear_r),
        .i_bin_valid(s1_valid_r[l]),
        .i_bin      (s1_bin_r[l]),
        .i_read     (rd_issue),
        .i_read_row (rd_row_r),
        .o_row      (lane_row[l])
    );
  end

  // -------------------------------------------------------------------------
  // Readout issue
  // -------------------------------------------------------------------------
  // Each beat holds two rows. A beat's place in the output FIFO is claimed
  // as its first row is read, so a beat never waits in the adder tree.
  logic                rd_done_r;
  logic [CREDIT_W-1:0] credit_r;
  logic                out_pop;
  logic [  WAIT_W-1:0] wait_r;

  assign rd_issue = state_r == HS_READ && !rd_done_r && (rd_row_r[0] || credit_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r  <= '0;
      rd_done_r <= 1'b0;
      credit_r  <= '0;
    end else begin
      if (arm) begin
        rd_row_r  <= '0;
        rd_done_r <= 1'b0;
        credit_r  <= CREDIT_W'(OUT_DEPTH);
      end else begin
        if (rd_issue) begin
          rd_row_r <= rd_row_r + 1'b1;
          if (rd_row_r == '1) begin
            rd_done_r <= 1'b1;
          end
        end
        credit_r <= credit_r - CREDIT_W'(rd_issue && !rd_row_r[0]) + CREDIT_W'(out_pop);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Lane sums
  // -------------------------------------------------------------------------
  logic                                 rp0_valid_r;
  logic                                 rp0_odd_r;
  logic                                 rp1_valid_r;
  logic                                 rp1_odd_r;
  logic [1:0][          3:0][  BIN_W:0] rp1_sum_r;
  logic                                 rp2_valid_r;
  logic                                 rp2_odd_r;
  logic [1:0][          1:0][BIN_W+1:0] rp2_sum_r;
  logic                                 rp3_valid_r;
  logic                                 rp3_odd_r;
  logic [1:0][    BIN_W-1:0]            rp3_bin_r;
  logic [1:0][    BIN_W+2:0]            total;
  logic [1:0][          1:0][BIN_W+1:0] rp2_sum;
  logic [1:0][OUT_BIN_W-1:0]            low_bins_r;

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar k = 0; k < 2; k++) begin : g_pair
      wgx_add_fast #(
          .WIDTH(BIN_W + 2)
      ) u_pair (
          .i_a    ((BIN_W + 2)'(rp1_sum_r[h][2*k])),
          .i_b    ((BIN_W + 2)'(rp1_sum_r[h][2*k+1])),
          .i_carry(1'b0),
          .o_sum  (rp2_sum[h][k])
      );
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      total[h] = (BIN_W + 3)'(rp2_sum_r[h][0]) + (BIN_W + 3)'(rp2_sum_r[h][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp0_valid_r <= 1'b0;
      rp1_valid_r <= 1'b0;
      rp2_valid_r <= 1'b0;
      rp3_valid_r <= 1'b0;
    end else begin
      rp0_valid_r <= rd_issue;
      rp1_valid_r <= rp0_valid_r;
      rp2_valid_r <= rp1_valid_r;
      rp3_valid_r <= rp2_valid_r;
    end
  end

  // The sums move only with a row, so they stay still while samples count.
  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rp0_odd_r <= rd_row_r[0];
    end
    if (rp0_valid_r) begin
      rp1_odd_r <= rp0_odd_r;
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < 4; k++) begin
          rp1_sum_r[h][k] <= (BIN_W + 1)'(lane_row[2*k][h*BIN_W+:BIN_W]) +
                             (BIN_W + 1)'(lane_row[2*k+1][h*BIN_W+:BIN_W]);
        end
      end
    end
    if (rp1_valid_r) begin
      rp2_odd_r <= rp1_odd_r;
      rp2_sum_r <= rp2_sum;
    end
    if (rp2_valid_r) begin
      rp3_odd_r <= rp2_odd_r;
      for (int h = 0; h < 2; h++) begin
        rp3_bin_r[h] <= (total[h][BIN_W+2:BIN_W] != '0) ? BIN_MAX : total[h][BIN_W-1:0];
      end
    end
    if (rp3_valid_r && !rp3_odd_r) begin
      low_bins_r[0] <= OUT_BIN_W'(rp3_bin_r[0]);
      low_bins_r[1] <= OUT_BIN_W'(rp3_bin_r[1]);
    end
  end

  // -------------------------------------------------------------------------
  // Output FIFO and DMA
  // -------------------------------------------------------------------------
  logic                  out_push;
  logic                  out_ready;
  logic [AXI_DATA_W-1:0] out_beat;
  logic                  out_valid;
  logic [AXI_DATA_W-1:0] out_data;
  logic                  out_take;
  logic [  CREDIT_W-1:0] out_count;
  logic [BEAT_IDX_W-1:0] beats_sent_r;
  logic                  discard;

  assign out_push = rp3_valid_r && rp3_odd_r;
  assign out_beat = {
    OUT_BIN_W'(rp3_bin_r[1]), OUT_BIN_W'(rp3_bin_r[0]), low_bins_r[1], low_bins_r[0]
  };
  assign discard = state_r == HS_FLUSH;
  assign out_take = discard || i_dma_rsp.ready;
  assign out_pop = out_valid && out_take;

  wgx_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_beat),
      .o_valid(out_valid),
      .i_ready(out_take),
      .o_data (out_data),
      .o_count(out_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_sent_r <= '0;
    end else if (arm) begin
      beats_sent_r <= '0;
    end else if (out_pop && !discard) begin
      beats_sent_r <= beats_sent_r + 1'b1;
    end
  end

  assign read_all = beats_sent_r == BEAT_IDX_W'(BEATS);

  // An abort discards an open region in its own cycle, so the DMA grants no
  // burst from then on and drops the beats it holds. A region opened in the
  // abort cycle would miss it, and is discarded on the way out instead.
  logic early_discard;
  logic discarded_r;

  assign early_discard = abort && !open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      discarded_r <= 1'b0;
    end else if (early_discard) begin
      discarded_r <= 1'b1;
    end
  end

  always_comb begin
    o_dma_req         = '0;
    o_dma_req.open    = open_r;
    o_dma_req.offset  = region_offset_r;
    o_dma_req.length  = region_length_r;
    o_dma_req.valid   = out_valid && !discard;
    o_dma_req.data    = out_data;
    o_dma_req.close   = state_r == HS_CLOSE && !aborted_r;
    o_dma_req.discard = early_discard || (state_r == HS_CLOSE && aborted_r && !discarded_r);
  end

  // -------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------
  logic    done_r;
  status_e status_r;
  logic    error_r;
  logic    region_done;
  logic    region_done_r;

  // The region can finish before the readout is flushed after an abort, so
  // its done pulse is kept until the engine waits for it.
  assign region_done = i_dma_rsp.done || region_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      region_done_r <= 1'b0;
    end else if (i_dma_rsp.done) begin
      region_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= HS_IDLE;
      wait_r    <= '0;
      aborted_r <= 1'b0;
      done_r    <= 1'b0;
      status_r  <= ST_DONE;
      error_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        HS_IDLE: begin
          if (arm) begin
            state_r   <= HS_COUNT;
            aborted_r <= 1'b0;
            error_r   <= 1'b0;
          end
        end
        HS_COUNT: begin
          if (last_gate) begin
            state_r <= HS_DRAIN;
            wait_r  <= WAIT_W'(DRAIN_CYCLES - 1);
          end
        end
        HS_DRAIN: begin
          if (wait_r == '0) begin
            state_r <= HS_READ;
          end else begin
            wait_r <= wait_r - 1'b1;
          end
        end
        HS_READ: begin
          if (read_all) begin
            state_r <= HS_CLOSE;
          end
        end
        HS_FLUSH: begin
          if (wait_r != '0) begin
            wait_r <= wait_r - 1'b1;
          end else if (!out_valid) begin
            state_r <= HS_CLOSE;
          end
        end
        HS_CLOSE: begin
          state_r <= HS_FINISH;
        end
        HS_FINISH: begin
          if (region_done) begin
            state_r  <= HS_IDLE;
            done_r   <= 1'b1;
            error_r  <= i_dma_rsp.error;
            status_r <= aborted_r ? ST_ABORTED : (i_dma_rsp.error ? ST_BUS_ERROR : ST_DONE);
          end
        end
        default: state_r <= HS_IDLE;
      endcase

      // An abort wins over the step above, so the engine flushes at once.
      if (abort) begin
        state_r   <= HS_FLUSH;
        wait_r    <= WAIT_W'(FLUSH_CYCLES - 1);
        aborted_r <= 1'b1;
      end
    end
  end

  always_comb begin
    o_rsp           = '0;
    o_rsp.busy      = state_r != HS_IDLE || done_r;
    o_rsp.done      = done_r;
    o_rsp.status    = status_r;
    o_rsp.flags[1]  = error_r;
    o_rsp.result[0] = samples_r[31:0];
    o_rsp.result[1] = {16'h0000, samples_r[CNT_W-1:32]};
    o_rsp.result[2] = gates_started_r;
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (BIN_W < 2 || BIN_W > OUT_BIN_W) begin : g_bad_width
    $error("wgx_histo: BIN_W %0d must lie between 2 and %0d", BIN_W, OUT_BIN_W);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(OUT_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   int'(out_count) + int'(credit_r) <= OUT_DEPTH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.valid |-> state_r == HS_READ);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.valid && !i_dma_rsp.ready && !abort
                   |=> o_dma_req.valid && $stable(
      o_dma_req.data
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_req.open |-> state_r == HS_COUNT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.arm |-> state_r == HS_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_sent_r <= BEAT_IDX_W'(BEATS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rblk.hdr.valid |-> i_rblk.hdr.count <= 4'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err.hdr.valid |-> i_err.hdr.count <= 4'(LANES));

endmodule
