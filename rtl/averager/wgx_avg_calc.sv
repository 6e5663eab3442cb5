// ---------------------------------------------------------------------------
// wgx_avg_calc.sv  Peak by parabola and calculation sequence
// ---------------------------------------------------------------------------

module wgx_avg_calc
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_start,
    input logic                       i_abort,
    input logic        [         1:0] i_shift,
    input logic signed [   ACC_W-1:0] i_peak_value,
    input logic        [H_ADDR_W-1:0] i_peak_index,

    // Transition response, data three cycles after the request
    output logic                o_h_ren,
    output logic [H_ADDR_W-1:0] o_h_addr,
    input  logic [   ACC_W-1:0] i_h_data,

    output logic             o_done,
    output logic [ACC_W-1:0] o_peak,
    output logic [ACC_W-1:0] o_time,
    output logic [ACC_W-1:0] o_width,
    output logic             o_no_peak
);

  // All values are integers in units of h, with the named number of fraction
  // bits. Every add and compare goes through the chunked adder, and every
  // product through the sequential multiplier, so no stage holds more than a
  // 21-bit add. A crossing is found on 6 times the cubic, compared with 3
  // times the peak value.
  localparam int DIV_STEP_W = 5;
  localparam int READ_LATENCY = 3;
  localparam logic [ACC_W-1:0] PEAK_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [WIDE_W-1:0] PEAK_LIMIT = WIDE_W'(PEAK_MAX);

  calc_state_e                    state_r;
  logic                           op_busy_r;
  logic        [             1:0] shift;
  logic        [    H_ADDR_W-1:0] last_index;

  // Reads
  logic        [READ_LATENCY-1:0] rd_pipe_r;
  logic                           rd_done;

  // Peak
  logic signed [       ACC_W-1:0] below_r;
  logic signed [       ACC_W-1:0] above_r;
  logic signed [      WIDE_W-1:0] num_r;
  logic signed [      WIDE_W-1:0] pair_r;
  logic signed [      WIDE_W-1:0] den_r;
  logic signed [      WIDE_W-1:0] rem_r;
  logic        [     DELTA_W-1:0] delta_r;
  logic        [  DIV_STEP_W-1:0] div_left_r;
  logic signed [      WIDE_W-1:0] peak_q17_r;
  logic signed [      WIDE_W-1:0] triple_r;
  logic signed [      WIDE_W-1:0] half_r;
  logic signed [      WIDE_W-1:0] position_r;

  // Arithmetic units
  logic                           mul_start;
  logic signed [     MCAND_W-1:0] mul_mcand;
  logic        [    MPLIER_W-1:0] mul_mplier;
  logic                           mul_long;
  logic                           mul_done;
  logic signed [      WIDE_W-1:0] mul_product;
  logic                           add_start;
  logic        [      WIDE_W-1:0] add_a;
  logic        [      WIDE_W-1:0] add_b;
  logic                           add_carry;
  logic                           add_done;
  logic        [      WIDE_W-1:0] add_sum;
  logic signed [      WIDE_W-1:0] sum;
  logic                           negative;
  logic                           launch;
  logic                           negative_num;

  // PW50 sequencer
  logic                           pw50_active;
  calc_state_e                    pw50_state;
  logic                           pw50_h_ren;
  logic        [    H_ADDR_W-1:0] pw50_h_addr;
  logic                           pw50_mul_start;
  logic signed [     MCAND_W-1:0] pw50_mul_mcand;
  logic        [    MPLIER_W-1:0] pw50_mul_mplier;
  logic                           pw50_add_start;
  logic        [      WIDE_W-1:0] pw50_add_a;
  logic        [      WIDE_W-1:0] pw50_add_b;
  logic                           pw50_add_carry;

  assign shift = i_shift;
  assign last_index = (i_shift == 2'd2) ? H_ADDR_W'(4 * LAGS - 1) :
                      (i_shift == 2'd1) ? H_ADDR_W'(2 * LAGS - 1) : H_ADDR_W'(LAGS - 1);
  assign launch = !op_busy_r;
  assign sum = $signed(add_sum);
  assign negative = add_sum[WIDE_W-1];
  assign negative_num = num_r[WIDE_W-1];

  // -------------------------------------------------------------------------
  // Reads
  // -------------------------------------------------------------------------
  always_comb begin
    o_h_ren  = 1'b0;
    o_h_addr = '0;
    if (launch) begin
      case (state_r)
        K_READ_BELOW: begin
          o_h_ren  = 1'b1;
          o_h_addr = i_peak_index - 1'b1;
        end
        K_READ_ABOVE: begin
          o_h_ren  = 1'b1;
          o_h_addr = i_peak_index + 1'b1;
        end
        default: begin
          o_h_ren  = pw50_h_ren;
          o_h_addr = pw50_h_addr;
        end
      endcase
    end
  end

  assign rd_done = rd_pipe_r[READ_LATENCY-1];

  // -------------------------------------------------------------------------
  // Operation launch
  // -------------------------------------------------------------------------
  // Subtractions add the complement with a carry in
  always_comb begin
    mul_start  = 1'b0;
    mul_mcand  = '0;
    mul_mplier = '0;
    mul_long   = 1'b0;
    add_start  = launch;
    add_a      = '0;
    add_b      = '0;
    add_carry  = 1'b0;
    case (state_r)
      K_NUM: begin
        add_a     = WIDE_W'(above_r);
        add_b     = ~WIDE_W'(below_r);
        add_carry = 1'b1;
      end
      K_PAIR: begin
        add_a = WIDE_W'(above_r);
        add_b = WIDE_W'(below_r);
      end
      K_DEN: begin
        add_a     = WIDE_W'(i_peak_value) <<< 2;
        add_b     = ~(pair_r <<< 1);
        add_carry = 1'b1;
      end
      K_DIVIDE: begin
        add_start = launch && div_left_r != '0 && den_r != '0;
        add_a     = rem_r <<< 1;
        add_b     = ~den_r;
        add_carry = 1'b1;
      end
      K_PEAK_MUL: begin
        add_start  = 1'b0;
        mul_start  = launch;
        mul_mcand  = MCAND_W'(negative_num ? -num_r : num_r) <<< 15;
        mul_mplier = delta_r;
        mul_long   = 1'b1;
      end
      K_PEAK_ADD: begin
        add_a = WIDE_W'(i_peak_value) <<< 17;
        add_b = mul_product;
      end
      K_PEAK_ROUND: begin
        add_a = peak_q17_r;
        add_b = WIDE_W'(1) << 16;
      end
      K_THRESHOLD: begin
        add_a = peak_q17_r;
        add_b = (WIDE_W'(1) << 18) - 1'b1;
      end
      K_TRIPLE: begin
        add_a = peak_q17_r;
        add_b = peak_q17_r <<< 1;
      end
      K_POSITION: begin
        add_a     = WIDE_W'(i_peak_index) << DELTA_W;
        add_b     = negative_num ? ~WIDE_W'(delta_r) : WIDE_W'(delta_r);
        add_carry = negative_num;
      end
      K_ROUND: begin
        add_a = position_r;
        add_b = WIDE_W'(1) << (DELTA_W - FRAC_W - 1 + int'(shift));
      end
      K_TIME: begin
        add_a     = position_r >>> (DELTA_W - FRAC_W + int'(shift));
        add_b     = ~(WIDE_W'(LAG_REACH) << FRAC_W);
        add_carry = 1'b1;
      end
      default: begin
        mul_start  = pw50_mul_start;
        mul_mcand  = pw50_mul_mcand;
        mul_mplier = pw50_mul_mplier;
        add_start  = pw50_add_start;
        add_a      = pw50_add_a;
        add_b      = pw50_add_b;
        add_carry  = pw50_add_carry;
      end
    endcase
  end

  wgx_avg_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_mcand  (mul_mcand),
      .i_mplier (mul_mplier),
      .i_long   (mul_long),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  wgx_avg_wadd #(
      .WIDTH(WIDE_W),
      .CHUNK(16)
  ) u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(add_start),
      .i_a    (add_a),
      .i_b    (add_b),
      .i_carry(add_carry),
      .o_done (add_done),
      .o_sum  (add_sum)
  );

  // -------------------------------------------------------------------------
  // PW50
  // -------------------------------------------------------------------------
  wgx_avg_pw50 u_pw50 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_abort      (i_abort),
      .i_state      (state_r),
      .i_launch     (launch),
      .o_active     (pw50_active),
      .o_state      (pw50_state),
      .i_shift      (shift),
      .i_last_index (last_index),
      .i_peak_index (i_peak_index),
      .i_half       (half_r),
      .i_triple     (triple_r),
      .o_h_ren      (pw50_h_ren),
      .o_h_addr     (pw50_h_addr),
      .i_rd_done    (rd_done),
      .i_h_data     (i_h_data),
      .o_mul_start  (pw50_mul_start),
      .o_mul_mcand  (pw50_mul_mcand),
      .o_mul_mplier (pw50_mul_mplier),
      .i_mul_done   (mul_done),
      .i_mul_product(mul_product),
      .o_add_start  (pw50_add_start),
      .o_add_a      (pw50_add_a),
      .o_add_b      (pw50_add_b),
      .o_add_carry  (pw50_add_carry),
      .i_add_done   (add_done),
      .i_add_sum    (add_sum),
      .o_width      (o_width)
  );

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] peak_wide;

  assign peak_wide = sum >>> 17;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= K_IDLE;
      op_busy_r  <= 1'b0;
      rd_pipe_r  <= '0;
      below_r    <= '0;
      above_r    <= '0;
      num_r      <= '0;
      pair_r     <= '0;
      den_r      <= '0;
      rem_r      <= '0;
      delta_r    <= '0;
      div_left_r <= '0;
      peak_q17_r <= '0;
      triple_r   <= '0;
      half_r     <= '0;
      position_r <= '0;
      o_done     <= 1'b0;
      o_peak     <= '0;
      o_time     <= '0;
      o_no_peak  <= 1'b0;
    end else if (i_abort) begin
      state_r   <= K_IDLE;
      op_busy_r <= 1'b0;
      rd_pipe_r <= '0;
      o_done    <= 1'b0;
    end else begin
      o_done    <= 1'b0;
      rd_pipe_r <= {rd_pipe_r[READ_LATENCY-2:0], o_h_ren};
      if (o_h_ren || mul_start || add_start) begin
        op_busy_r <= 1'b1;
      end
      if (rd_done || mul_done || add_done) begin
        op_busy_r <= 1'b0;
      end
      case (state_r)
        K_IDLE: begin
          if (i_start) begin
            state_r   <= K_CHECK;
            o_peak    <= '0;
            o_time    <= '0;
            o_no_peak <= 1'b0;
          end
        end

        // peak away from both ends
        K_CHECK: begin
          if (i_peak_index == '0 || i_peak_index == last_index) begin
            o_no_peak <= 1'b1;
            state_r   <= K_DONE;
          end else begin
            state_r <= K_READ_BELOW;
          end
        end
        K_READ_BELOW: begin
          if (rd_done) begin
            below_r <= $signed(i_h_data);
            state_r <= K_READ_ABOVE;
          end
        end
        K_READ_ABOVE: begin
          if (rd_done) begin
            above_r <= $signed(i_h_data);
            state_r <= K_NUM;
          end
        end

        // parabola offset delta = num / den, den = 2 (2 y0 - y+ - y-)
        K_NUM: begin
          if (add_done) begin
            num_r   <= sum;
            state_r <= K_PAIR;
          end
        end
        K_PAIR: begin
          if (add_done) begin
            pair_r  <= sum;
            rem_r   <= negative_num ? -num_r : num_r;
            state_r <= K_DEN;
          end
        end
        K_DEN: begin
          if (add_done) begin
            den_r      <= sum;
            delta_r    <= '0;
            div_left_r <= DIV_STEP_W'(DELTA_W);
            state_r    <= K_DIVIDE;
          end
        end
        K_DIVIDE: begin
          if (div_left_r == '0 || den_r == '0) begin
            state_r <= K_PEAK_MUL;
          end else if (add_done) begin
            div_left_r <= div_left_r - 1'b1;
            delta_r    <= {delta_r[DELTA_W-2:0], !negative};
            rem_r      <= negative ? rem_r <<< 1 : sum;
          end
        end

        // peak value H in 17 fraction bits, its rounding, threshold and 3 H
        K_PEAK_MUL: begin
          if (mul_done) begin
            state_r <= K_PEAK_ADD;
          end
        end
        K_PEAK_ADD: begin
          if (add_done) begin
            peak_q17_r <= sum;
            state_r    <= K_PEAK_ROUND;
          end
        end
        K_PEAK_ROUND: begin
          if (add_done) begin
            // H lies above y0, so only the upper limit can be passed
            o_peak  <= (peak_wide > PEAK_LIMIT) ? PEAK_MAX : ACC_W'(peak_wide);
            state_r <= K_THRESHOLD;
          end
        end
        K_THRESHOLD: begin
          if (add_done) begin
            half_r  <= sum >>> 18;
            state_r <= K_TRIPLE;
          end
        end
        K_TRIPLE: begin
          if (add_done) begin
            triple_r <= sum;
            state_r  <= K_POSITION;
          end
        end

        // peak time, rounded to 16 fraction bits of T
        K_POSITION: begin
          if (add_done) begin
            position_r <= sum;
            state_r    <= K_ROUND;
          end
        end
        K_ROUND: begin
          if (add_done) begin
            position_r <= sum;
            state_r    <= K_TIME;
          end
        end
        K_TIME: begin
          if (add_done) begin
            o_time  <= ACC_W'(sum);
            state_r <= K_SCAN_LEFT;
          end
        end

        default: begin
          if (pw50_active) begin
            state_r <= pw50_state;
          end else begin
            o_done  <= 1'b1;
            state_r <= K_IDLE;
          end
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mul_start && add_start));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mul_start || add_start) |-> !o_h_ren);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == K_DIVIDE && den_r != '0 |-> rem_r < den_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == K_DIVIDE |-> !den_r[WIDE_W-1]);

endmodule
