// ---------------------------------------------------------------------------
// wgx_avg_corr.sv  Correlation with the pattern and transition response
// ---------------------------------------------------------------------------

module wgx_avg_corr
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
  import wgx_avg_gain_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_start,
    input  logic                i_abort,
    input  logic [PERIOD_W-1:0] i_period,
    input  logic [         2:0] i_phases,
    input  logic [         1:0] i_shift,
    input  logic [  GAIN_W-1:0] i_gain,
    output logic                o_done,

    // Pattern bits
    output logic o_pat_start,
    output logic o_pat_ready,
    input  logic i_pat_valid,
    input  logic i_pat_bit,

    // Accumulator readout, data three cycles after the request
    output logic              o_rd_valid,
    output logic [PASS_W-1:0] o_rd_phase,
    output logic [ POS_W-1:0] o_rd_pos,
    input  logic [ ACC_W-1:0] i_rd_data,

    // Transition response, data three cycles after the read request
    output logic                       o_h_wen,
    output logic        [H_ADDR_W-1:0] o_h_addr,
    output logic        [   ACC_W-1:0] o_h_data,
    output logic                       o_h_ren,
    output logic        [H_ADDR_W-1:0] o_h_raddr,
    input  logic        [   ACC_W-1:0] i_h_data,
    output logic signed [   ACC_W-1:0] o_peak_value,
    output logic        [H_ADDR_W-1:0] o_peak_index
);

  localparam int LAG_W = $clog2(LAGS + 1);

  // An average is below 2^25 in magnitude (65,535 periods of 10-bit samples),
  // so a lag sum over at most 2,047 of them stays below 2^36. The lag sums
  // are therefore kept in 40 bits, which gives the same values as 48 and a
  // shorter add.
  localparam int LAG_SUM_W = 40;
  localparam int LOW_W = 14;
  localparam int MID_W = 13;
  localparam int HIGH_W = LAG_SUM_W - LOW_W - MID_W;
  localparam int READ_LATENCY = 3;
  localparam int SHARP_W = ACC_W + 3;
  localparam int SCALED_W = SHARP_W + GAIN_W;

  typedef enum logic [3:0] {
    C_IDLE,
    C_PRELOAD,
    C_RUN,
    C_FLUSH,
    C_CARRY,
    C_SUM,
    C_SUM_END,
    C_TAIL,
    C_SHARPEN,
    C_SHARPEN_END
  } corr_state_e;

  corr_state_e                                  state_r;
  logic        [      PASS_W-1:0]               phase_r;
  logic        [       LAG_W-1:0]               count_r;
  logic        [       POS_W-1:0]               pos_r;
  logic        [        LAGS-1:0]               window_r;
  logic        [        LAGS-1:0][   LOW_W-1:0] low_r;
  logic        [        LAGS-1:0][   MID_W-1:0] mid_r;
  logic        [        LAGS-1:0][  HIGH_W-1:0] high_r;
  logic        [        LAGS-1:0]               carry_low_r;
  logic        [        LAGS-1:0]               carry_mid_r;
  logic        [READ_LATENCY-1:0]               rd_valid_r;
  logic        [READ_LATENCY-1:0]               rd_bit_r;
  logic        [   LAG_SUM_W-1:0]               value_r;
  logic                                         step_valid_r;
  logic                                         step_bit_r;
  logic                                         issue;
  logic                                         shift_in;
  logic                                         summing;
  logic                                         last_pos;
  logic                                         in_flight;
  logic signed [       SUM_W-1:0]               run_r;
  logic                                         run_valid_r;
  logic        [    H_ADDR_W-1:0]               run_index_r;
  logic        [    H_ADDR_W-1:0]               index_r;
  logic signed [       ACC_W-1:0]               h_value;
  logic                                         h_valid_r;
  logic signed [       ACC_W-1:0]               h_r;
  logic        [    H_ADDR_W-1:0]               h_index_r;
  logic                                         peak_seen_r;
  logic                                         better;

  // Sharpening
  logic        [    H_ADDR_W-1:0]               h_last_r;
  logic        [             1:0]               sharp_shift_r;
  logic        [      GAIN_W-1:0]               gain_r;
  logic        [      GAIN_W-1:0][SCALED_W-1:0] scaled_rows;
  logic        [    SCALED_W-1:0]               scaled_tree_sum;
  logic        [    SCALED_W-1:0]               scaled_tree_carry;
  logic signed [    SCALED_W-1:0]               scaled;
  logic signed [       ACC_W+1:0]               scaled_shifted;
  logic        [    H_ADDR_W-1:0]               issue_count_r;
  logic        [    H_ADDR_W-1:0]               raddr_r;
  logic                                         issue_last;
  logic        [READ_LATENCY-1:0]               sharp_rd_r;
  logic                                         arrival;
  logic        [             1:0]               seen_r;
  logic signed [       ACC_W-1:0]               next_r;
  logic signed [       ACC_W-1:0]               this_r;
  logic                                         diff_valid_r;
  logic signed [     SHARP_W-1:0]               diff_r;
  logic signed [       ACC_W-1:0]               diff_h_r;
  logic                                         scaled_valid_r;
  logic signed [       ACC_W+1:0]               scaled_r;
  logic signed [       ACC_W-1:0]               scaled_h_r;
  logic signed [       ACC_W+1:0]               sharp_sum;
  logic                                         sharp_over;
  logic                                         sharp_valid_r;
  logic signed [       ACC_W-1:0]               sharp_r;
  logic        [    H_ADDR_W-1:0]               sharp_index_r;
  logic        [    H_ADDR_W-1:0]               sharp_next_r;
  logic                                         sharp_busy;

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  // Each phase loads 65 pattern bits, a(P - 32) to a(32), then reads its P
  // averages. Every read takes the pattern bit that enters the window after
  // that average has been added, and the 65 sums then leave one a cycle into
  // the running sum.
  assign last_pos = (PERIOD_W'(pos_r) == i_period - 1'b1);
  assign issue = (state_r == C_RUN) && i_pat_valid;
  assign shift_in = (state_r == C_PRELOAD) && i_pat_valid;
  assign summing = (state_r == C_SUM);
  assign in_flight = (rd_valid_r != '0) || step_valid_r;

  assign o_pat_ready = issue || shift_in;
  assign o_pat_start = (i_start || (state_r == C_SUM_END && {1'b0, phase_r} != i_phases - 3'd1)) &&
                       !i_abort;
  assign o_rd_valid = issue;
  assign o_rd_phase = phase_r;
  assign o_rd_pos = pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
      phase_r <= '0;
      count_r <= '0;
      pos_r   <= '0;
    end else if (i_abort) begin
      state_r <= C_IDLE;
    end else begin
      case (state_r)
        C_IDLE: begin
          if (i_start) begin
            state_r <= C_PRELOAD;
            phase_r <= '0;
            count_r <= '0;
          end
        end
        C_PRELOAD: begin
          if (shift_in) begin
            count_r <= count_r + 1'b1;
            if (count_r == LAG_W'(LAGS - 1)) begin
              state_r <= C_RUN;
              pos_r   <= '0;
            end
          end
        end
        C_RUN: begin
          if (issue) begin
            pos_r <= pos_r + 1'b1;
            if (last_pos) begin
              state_r <= C_FLUSH;
            end
          end
        end
        C_FLUSH: begin
          if (!in_flight) begin
            state_r <= C_CARRY;
          end
        end
        C_CARRY: begin
          state_r <= C_SUM;
          count_r <= '0;
        end
        C_SUM: begin
          count_r <= count_r + 1'b1;
          if (count_r == LAG_W'(LAGS - 1)) begin
            state_r <= C_SUM_END;
          end
        end
        C_TAIL: begin
          if (!run_valid_r && !h_valid_r) begin
            state_r <= C_SHARPEN;
          end
        end
        C_SHARPEN: begin
          if (issue_last) begin
            state_r <= C_SHARPEN_END;
          end
        end
        C_SHARPEN_END: begin
          if (!sharp_busy) begin
            state_r <= C_IDLE;
          end
        end
        default: begin
          if ({1'b0, phase_r} == i_phases - 3'd1) begin
            state_r <= C_TAIL;
          end else begin
            state_r <= C_PRELOAD;
            phase_r <= phase_r + 1'b1;
            count_r <= '0;
          end
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Lag sums
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r   <= '0;
      rd_bit_r     <= '0;
      value_r      <= '0;
      step_valid_r <= 1'b0;
      step_bit_r   <= 1'b0;
    end else begin
      rd_valid_r   <= {rd_valid_r[READ_LATENCY-2:0], issue};
      rd_bit_r     <= {rd_bit_r[READ_LATENCY-2:0], i_pat_bit};
      step_valid_r <= rd_valid_r[READ_LATENCY-1] && !i_abort;
      step_bit_r   <= rd_bit_r[READ_LATENCY-1];
      value_r      <= LAG_SUM_W'($signed(i_rd_data));
    end
  end

  // Bit k of the window is a(p + 32 - k), the pattern bit of lag k - 32.
  // Each lag sum is kept in three parts. A step adds the low part, and the
  // carries of the low and middle parts of the step before into the parts
  // above them, which keeps each add short. After the last step the two
  // cycles that leave the flush add the carries still held.
  logic flush_end;
  logic carry_end;

  assign flush_end = (state_r == C_FLUSH) && !in_flight;
  assign carry_end = (state_r == C_CARRY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r    <= '0;
      low_r       <= '0;
      mid_r       <= '0;
      high_r      <= '0;
      carry_low_r <= '0;
      carry_mid_r <= '0;
    end else if (i_start) begin
      window_r    <= '0;
      low_r       <= '0;
      mid_r       <= '0;
      high_r      <= '0;
      carry_low_r <= '0;
      carry_mid_r <= '0;
    end else begin
      if (shift_in) begin
        window_r <= {window_r[LAGS-2:0], i_pat_bit};
      end
      if (step_valid_r) begin
        window_r <= {window_r[LAGS-2:0], step_bit_r};
        for (int k = 0; k < LAGS; k++) begin
          logic [LAG_SUM_W-1:0] addend;
          logic [      LOW_W:0] low_sum;
          logic [      MID_W:0] mid_sum;
          addend = value_r ^ {LAG_SUM_W{!window_r[k]}};
          low_sum = {1'b0, low_r[k]} + {1'b0, addend[LOW_W-1:0]} + (LOW_W + 1)'(!window_r[k]);
          mid_sum = {1'b0, mid_r[k]} + {1'b0, addend[LOW_W+MID_W-1:LOW_W]} +
                    (MID_W + 1)'(carry_low_r[k]);
          low_r[k]       <= low_sum[LOW_W-1:0];
          mid_r[k]       <= mid_sum[MID_W-1:0];
          carry_low_r[k] <= low_sum[LOW_W];
          carry_mid_r[k] <= mid_sum[MID_W];
          high_r[k]      <= high_r[k] + addend[LAG_SUM_W-1:LOW_W+MID_W] + HIGH_W'(carry_mid_r[k]);
        end
      end else if (flush_end) begin
        for (int k = 0; k < LAGS; k++) begin
          logic [MID_W:0] mid_sum;
          mid_sum = {1'b0, mid_r[k]} + (MID_W + 1)'(carry_low_r[k]);
          mid_r[k]       <= mid_sum[MID_W-1:0];
          carry_mid_r[k] <= mid_sum[MID_W];
          high_r[k]      <= high_r[k] + HIGH_W'(carry_mid_r[k]);
        end
        carry_low_r <= '0;
      end else if (carry_end) begin
        for (int k = 0; k < LAGS; k++) begin
          high_r[k] <= high_r[k] + HIGH_W'(carry_mid_r[k]);
        end
        carry_mid_r <= '0;
      end else if (summing) begin
        for (int k = 0; k < LAGS - 1; k++) begin
          low_r[k]  <= low_r[k+1];
          mid_r[k]  <= mid_r[k+1];
          high_r[k] <= high_r[k+1];
        end
        low_r[LAGS-1]  <= '0;
        mid_r[LAGS-1]  <= '0;
        high_r[LAGS-1] <= '0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Running sum and peak
  // -------------------------------------------------------------------------
  localparam logic signed [SUM_W-1:0] H_MAX = SUM_W'({1'b0, {(ACC_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] H_MIN = -H_MAX - 1;

  assign h_value = (run_r > H_MAX) ? ACC_W'(H_MAX) : (run_r < H_MIN) ? ACC_W'(H_MIN) : ACC_W'(run_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= '0;
      run_valid_r <= 1'b0;
      run_index_r <= '0;
      index_r     <= '0;
      h_valid_r   <= 1'b0;
      h_r         <= '0;
      h_index_r   <= '0;
    end else begin
      run_valid_r <= summing;
      h_valid_r   <= run_valid_r;
      h_r         <= h_value;
      h_index_r   <= run_index_r;

      if (i_start || state_r == C_FLUSH || state_r == C_CARRY) begin
        run_r   <= '0;
        index_r <= H_ADDR_W'(phase_r);
      end else if (summing) begin
        run_r       <= run_r + SUM_W'($signed({high_r[0], mid_r[0], low_r[0]}));
        run_index_r <= index_r;
        index_r     <= index_r + H_ADDR_W'(i_phases);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Sharpening and peak
  // -------------------------------------------------------------------------
  // h is read back as h[0], h[0], h[1], ..., h[N-1], h[N-1], so the ends
  // repeat without a case of their own. Each word is written over in place
  // six cycles or more after its last read, so no read sees a sharpened word.
  assign issue_last = (issue_count_r == h_last_r + H_ADDR_W'(2));
  assign arrival    = sharp_rd_r[READ_LATENCY-1];
  assign sharp_busy = (sharp_rd_r != '0) || diff_valid_r || scaled_valid_r || sharp_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_last_r      <= '0;
      sharp_shift_r <= '0;
      gain_r        <= '0;
      issue_count_r <= '0;
      raddr_r       <= '0;
    end else if (i_start) begin
      h_last_r      <= H_ADDR_W'((LAGS << i_shift) - 1);
      sharp_shift_r <= i_shift;
      gain_r        <= i_gain;
      issue_count_r <= '0;
      raddr_r       <= '0;
    end else if (state_r == C_SHARPEN) begin
      issue_count_r <= issue_count_r + 1'b1;
      if (issue_count_r != '0 && raddr_r != h_last_r) begin
        raddr_r <= raddr_r + 1'b1;
      end
    end
  end

  // h + floor(gain (2 h - h_before - h_after) / 2^(10 - 2 shift))
  for (genvar b = 0; b < GAIN_W; b++) begin : g_scaled_row
    assign scaled_rows[b] = gain_r[b] ? SCALED_W'(diff_r) <<< b : '0;
  end

  wgx_csa_tree #(
      .ROWS (GAIN_W),
      .WIDTH(SCALED_W)
  ) u_scaled_tree (
      .i_rows (scaled_rows),
      .o_sum  (scaled_tree_sum),
      .o_carry(scaled_tree_carry)
  );

  wgx_add_fast #(
      .WIDTH(SCALED_W)
  ) u_scaled_add (
      .i_a    (scaled_tree_sum),
      .i_b    (scaled_tree_carry),
      .i_carry(1'b0),
      .o_sum  (scaled)
  );

  // The shift is one of three constants for the whole pass, so it is a
  // select here rather than a shifter in front of the add below.
  always_comb begin
    case (sharp_shift_r)
      2'd0:    scaled_shifted = (ACC_W + 2)'(scaled >>> 10);
      2'd1:    scaled_shifted = (ACC_W + 2)'(scaled >>> 8);
      default: scaled_shifted = (ACC_W + 2)'(scaled >>> 6);
    endcase
  end

  assign sharp_sum  = $signed({scaled_h_r[ACC_W-1], scaled_h_r[ACC_W-1], scaled_h_r}) + scaled_r;
  assign sharp_over = (sharp_sum[ACC_W+1:ACC_W-1] != '0) && (sharp_sum[ACC_W+1:ACC_W-1] != '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sharp_rd_r     <= '0;
      seen_r         <= '0;
      next_r         <= '0;
      this_r         <= '0;
      diff_valid_r   <= 1'b0;
      diff_r         <= '0;
      diff_h_r       <= '0;
      scaled_valid_r <= 1'b0;
      scaled_r       <= '0;
      scaled_h_r     <= '0;
      sharp_valid_r  <= 1'b0;
      sharp_r        <= '0;
      sharp_index_r  <= '0;
      sharp_next_r   <= '0;
    end else if (i_start || i_abort) begin
      sharp_rd_r     <= '0;
      seen_r         <= '0;
      diff_valid_r   <= 1'b0;
      scaled_valid_r <= 1'b0;
      sharp_valid_r  <= 1'b0;
      sharp_next_r   <= '0;
    end else begin
      sharp_rd_r <= {sharp_rd_r[READ_LATENCY-2:0], o_h_ren};

      if (arrival) begin
        next_r <= $signed(i_h_data);
        this_r <= next_r;
        seen_r <= {seen_r[0], 1'b1};
      end
      diff_valid_r <= arrival && seen_r[1];
      diff_r <= (SHARP_W'(next_r) <<< 1) - SHARP_W'(this_r) - SHARP_W'($signed(i_h_data));
      diff_h_r <= next_r;

      scaled_valid_r <= diff_valid_r;
      scaled_r <= scaled_shifted;
      scaled_h_r <= diff_h_r;

      sharp_valid_r <= scaled_valid_r;
      if (sharp_over) sharp_r <= sharp_sum[ACC_W+1] ? ACC_W'(H_MIN) : ACC_W'(H_MAX);
      else sharp_r <= ACC_W'(sharp_sum);
      if (scaled_valid_r) begin
        sharp_index_r <= sharp_next_r;
        sharp_next_r  <= sharp_next_r + 1'b1;
      end
    end
  end

  assign better = !peak_seen_r || (sharp_r > o_peak_value) ||
                  (sharp_r == o_peak_value && sharp_index_r < o_peak_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_seen_r  <= 1'b0;
      o_peak_value <= '0;
      o_peak_index <= '0;
    end else if (i_start) begin
      peak_seen_r <= 1'b0;
    end else if (sharp_valid_r && better) begin
      peak_seen_r  <= 1'b1;
      o_peak_value <= sharp_r;
      o_peak_index <= sharp_index_r;
    end
  end

  assign o_h_ren   = (state_r == C_SHARPEN);
  assign o_h_raddr = raddr_r;
  assign o_h_wen   = h_valid_r || sharp_valid_r;
  assign o_h_addr  = sharp_valid_r ? sharp_index_r : h_index_r;
  assign o_h_data  = sharp_valid_r ? sharp_r : h_r;
  assign o_done    = (state_r == C_SHARPEN_END) && !sharp_busy;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> !summing);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_in |-> !step_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == C_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(h_valid_r && sharp_valid_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_h_ren |-> !h_valid_r && !run_valid_r);

endmodule
