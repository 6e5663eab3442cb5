// ---------------------------------------------------------------------------
// wgx_avg_calc.sv  Peak by parabola and PW50 by cubic bisection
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
  localparam int BIT_IDX_W = 4;
  localparam int DIV_STEP_W = 5;
  localparam int READ_LATENCY = 3;
  localparam logic [ACC_W-1:0] PEAK_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [WIDE_W-1:0] PEAK_LIMIT = WIDE_W'(PEAK_MAX);

  typedef enum logic [5:0] {
    K_IDLE,
    K_CHECK,
    K_READ_BELOW,
    K_READ_ABOVE,
    K_NUM,
    K_PAIR,
    K_DEN,
    K_DIVIDE,
    K_PEAK_MUL,
    K_PEAK_ADD,
    K_PEAK_ROUND,
    K_THRESHOLD,
    K_TRIPLE,
    K_POSITION,
    K_ROUND,
    K_TIME,
    K_SCAN_LEFT,
    K_TEST_LEFT,
    K_SCAN_RIGHT,
    K_TEST_RIGHT,
    K_CROSS_SELECT,
    K_POINTS,
    K_D0,
    K_D1,
    K_D2,
    K_Y0_FOUR,
    K_Y0_SIX,
    K_E,
    K_F,
    K_D1_FOUR,
    K_D1_SIX,
    K_B2,
    K_B3,
    K_B1_HALF,
    K_B1,
    K_MUL3,
    K_ADD2,
    K_MUL2,
    K_ADD1,
    K_MUL1,
    K_ADD0,
    K_COMPARE,
    K_WIDTH,
    K_DONE
  } calc_state_e;

  calc_state_e                      state_r;
  logic                             op_busy_r;
  logic        [               1:0] shift;
  logic        [      H_ADDR_W-1:0] last_index;

  // Reads
  logic        [  READ_LATENCY-1:0] rd_pipe_r;
  logic                             rd_done;
  logic        [               1:0] point_r;
  logic signed [         ACC_W-1:0] sample_r;

  // Peak
  logic signed [         ACC_W-1:0] below_r;
  logic signed [         ACC_W-1:0] above_r;
  logic signed [        WIDE_W-1:0] num_r;
  logic signed [        WIDE_W-1:0] pair_r;
  logic signed [        WIDE_W-1:0] den_r;
  logic signed [        WIDE_W-1:0] rem_r;
  logic        [       DELTA_W-1:0] delta_r;
  logic        [    DIV_STEP_W-1:0] div_left_r;
  logic signed [        WIDE_W-1:0] peak_q17_r;
  logic signed [        WIDE_W-1:0] triple_r;
  logic signed [        WIDE_W-1:0] half_r;
  logic signed [        WIDE_W-1:0] position_r;

  // Crossings
  logic        [      H_ADDR_W-1:0] scan_r;
  logic                             right_r;
  logic        [      H_ADDR_W-1:0] left_n_r;
  logic        [      H_ADDR_W-1:0] right_n_r;
  logic                             left_found_r;
  logic                             right_found_r;
  logic signed [        WIDE_W-1:0] left_x_r;
  logic signed [         ACC_W-1:0] pt_r          [4];
  logic signed [        WIDE_W-1:0] d0_r;
  logic signed [        WIDE_W-1:0] d1_r;
  logic signed [        WIDE_W-1:0] d2_r;
  logic signed [        WIDE_W-1:0] e_r;
  logic signed [        WIDE_W-1:0] f_r;
  logic signed [        WIDE_W-1:0] y0_six_r;
  logic signed [        WIDE_W-1:0] d1_six_r;
  logic signed [        WIDE_W-1:0] b1_r;
  logic signed [        WIDE_W-1:0] b2_r;
  logic signed [MCAND_W-FRAC_W-1:0] b3_r;
  logic        [        FRAC_W-1:0] low_r;
  logic        [     BIT_IDX_W-1:0] bit_r;
  logic        [        FRAC_W-1:0] probe;
  logic signed [        WIDE_W-1:0] value_r;

  // Arithmetic units
  logic                             mul_start;
  logic signed [       MCAND_W-1:0] mul_mcand;
  logic        [      MPLIER_W-1:0] mul_mplier;
  logic                             mul_long;
  logic                             mul_done;
  logic signed [        WIDE_W-1:0] mul_product;
  logic                             add_start;
  logic        [        WIDE_W-1:0] add_a;
  logic        [        WIDE_W-1:0] add_b;
  logic                             add_carry;
  logic                             add_done;
  logic        [        WIDE_W-1:0] add_sum;
  logic signed [        WIDE_W-1:0] sum;
  logic                             negative;
  logic                             launch;
  logic                             negative_num;

  assign shift = i_shift;
  assign last_index = (i_shift == 2'd2) ? H_ADDR_W'(4 * LAGS - 1) :
                      (i_shift == 2'd1) ? H_ADDR_W'(2 * LAGS - 1) : H_ADDR_W'(LAGS - 1);
  assign probe = low_r | (FRAC_W'(1) << bit_r);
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
        K_SCAN_LEFT, K_SCAN_RIGHT: begin
          o_h_ren  = 1'b1;
          o_h_addr = scan_r;
        end
        K_POINTS: begin
          o_h_ren = 1'b1;
          case (point_r)
            2'd0:    o_h_addr = (scan_r == '0) ? '0 : scan_r - 1'b1;
            2'd1:    o_h_addr = scan_r;
            2'd2:    o_h_addr = scan_r + 1'b1;
            default: o_h_addr = (scan_r == last_index - 1'b1) ? last_index : scan_r + H_ADDR_W'(2);
          endcase
        end
        default: begin
          o_h_ren = 1'b0;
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
      K_TEST_LEFT, K_TEST_RIGHT: begin
        add_a     = WIDE_W'(sample_r);
        add_b     = ~half_r;
        add_carry = 1'b1;
      end
      K_D0: begin
        add_a     = WIDE_W'(pt_r[1]);
        add_b     = ~WIDE_W'(pt_r[0]);
        add_carry = 1'b1;
      end
      K_D1: begin
        add_a     = WIDE_W'(pt_r[2]);
        add_b     = ~WIDE_W'(pt_r[1]);
        add_carry = 1'b1;
      end
      K_D2: begin
        add_a     = WIDE_W'(pt_r[3]);
        add_b     = ~WIDE_W'(pt_r[2]);
        add_carry = 1'b1;
      end
      K_Y0_FOUR: begin
        add_a = WIDE_W'(pt_r[1]) <<< 1;
        add_b = WIDE_W'(pt_r[1]) <<< 1;
      end
      K_Y0_SIX: begin
        add_a = y0_six_r;
        add_b = WIDE_W'(pt_r[1]) <<< 1;
      end
      K_E: begin
        add_a     = d1_r;
        add_b     = ~d0_r;
        add_carry = 1'b1;
      end
      K_F: begin
        add_a     = d2_r;
        add_b     = ~d1_r;
        add_carry = 1'b1;
      end
      K_D1_FOUR: begin
        add_a = d1_r <<< 1;
        add_b = d1_r <<< 1;
      end
      K_D1_SIX: begin
        add_a = d1_six_r;
        add_b = d1_r <<< 1;
      end
      K_B2: begin
        add_a = e_r;
        add_b = e_r <<< 1;
      end
      K_B3: begin
        add_a     = f_r;
        add_b     = ~e_r;
        add_carry = 1'b1;
      end
      K_B1_HALF: begin
        add_a     = d1_six_r;
        add_b     = ~f_r;
        add_carry = 1'b1;
      end
      K_B1: begin
        add_a     = b1_r;
        add_b     = ~(e_r <<< 1);
        add_carry = 1'b1;
      end
      K_MUL3: begin
        add_start  = 1'b0;
        mul_start  = launch;
        mul_mcand  = MCAND_W'(b3_r) <<< FRAC_W;
        mul_mplier = MPLIER_W'(probe);
      end
      K_ADD2: begin
        add_a = b2_r <<< FRAC_W;
        add_b = mul_product;
      end
      K_MUL2, K_MUL1: begin
        add_start  = 1'b0;
        mul_start  = launch;
        mul_mcand  = MCAND_W'(value_r);
        mul_mplier = MPLIER_W'(probe);
      end
      K_ADD1: begin
        add_a = b1_r <<< FRAC_W;
        add_b = mul_product;
      end
      K_ADD0: begin
        add_a = y0_six_r <<< FRAC_W;
        add_b = mul_product;
      end
      K_COMPARE: begin
        add_a     = value_r <<< 1;
        add_b     = ~triple_r;
        add_carry = 1'b1;
      end
      K_WIDTH: begin
        add_a     = WIDE_W'({scan_r, low_r});
        add_b     = ~left_x_r;
        add_carry = 1'b1;
      end
      default: begin
        add_start = 1'b0;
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
  // Sequence
  // -------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] peak_wide;
  logic                     keep_probe;

  assign peak_wide  = sum >>> 17;
  assign keep_probe = (negative != right_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= K_IDLE;
      op_busy_r     <= 1'b0;
      rd_pipe_r     <= '0;
      point_r       <= '0;
      sample_r      <= '0;
      below_r       <= '0;
      above_r       <= '0;
      num_r         <= '0;
      pair_r        <= '0;
      den_r         <= '0;
      rem_r         <= '0;
      delta_r       <= '0;
      div_left_r    <= '0;
      peak_q17_r    <= '0;
      triple_r      <= '0;
      half_r        <= '0;
      position_r    <= '0;
      scan_r        <= '0;
      right_r       <= 1'b0;
      left_n_r      <= '0;
      right_n_r     <= '0;
      left_found_r  <= 1'b0;
      right_found_r <= 1'b0;
      left_x_r      <= '0;
      for (int i = 0; i < 4; i++) begin
        pt_r[i] <= '0;
      end
      d0_r      <= '0;
      d1_r      <= '0;
      d2_r      <= '0;
      e_r       <= '0;
      f_r       <= '0;
      y0_six_r  <= '0;
      d1_six_r  <= '0;
      b1_r      <= '0;
      b2_r      <= '0;
      b3_r      <= '0;
      low_r     <= '0;
      bit_r     <= '0;
      value_r   <= '0;
      o_done    <= 1'b0;
      o_peak    <= '0;
      o_time    <= '0;
      o_width   <= '0;
      o_no_peak <= 1'b0;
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
      if (rd_done) begin
        sample_r <= $signed(i_h_data);
      end

      case (state_r)
        K_IDLE: begin
          if (i_start) begin
            state_r   <= K_CHECK;
            o_peak    <= '0;
            o_time    <= '0;
            o_width   <= '0;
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
            scan_r  <= i_peak_index - 1'b1;
            state_r <= K_SCAN_LEFT;
          end
        end

        // last sample below H/2 on each side
        K_SCAN_LEFT: begin
          if (rd_done) begin
            state_r <= K_TEST_LEFT;
          end
        end
        K_TEST_LEFT: begin
          if (add_done) begin
            if (negative || scan_r == '0) begin
              left_found_r <= negative;
              left_n_r     <= scan_r;
              scan_r       <= i_peak_index + 1'b1;
              state_r      <= K_SCAN_RIGHT;
            end else begin
              scan_r  <= scan_r - 1'b1;
              state_r <= K_SCAN_LEFT;
            end
          end
        end
        K_SCAN_RIGHT: begin
          if (rd_done) begin
            state_r <= K_TEST_RIGHT;
          end
        end
        K_TEST_RIGHT: begin
          if (add_done) begin
            if (negative || scan_r == last_index) begin
              right_found_r <= negative;
              right_n_r     <= scan_r - 1'b1;
              right_r       <= 1'b0;
              state_r       <= K_CROSS_SELECT;
            end else begin
              scan_r  <= scan_r + 1'b1;
              state_r <= K_SCAN_RIGHT;
            end
          end
        end

        // a side without a crossing takes the end of h
        K_CROSS_SELECT: begin
          point_r <= '0;
          low_r   <= '0;
          if (!right_r) begin
            if (left_found_r) begin
              scan_r  <= left_n_r;
              state_r <= K_POINTS;
            end else begin
              left_x_r <= '0;
              right_r  <= 1'b1;
            end
          end else if (right_found_r) begin
            scan_r  <= right_n_r;
            state_r <= K_POINTS;
          end else begin
            scan_r  <= last_index;
            state_r <= K_WIDTH;
          end
        end

        // cubic through the four points around the crossing
        K_POINTS: begin
          if (rd_done) begin
            pt_r[point_r] <= $signed(i_h_data);
            point_r       <= point_r + 1'b1;
            if (point_r == 2'd3) begin
              state_r <= K_D0;
            end
          end
        end
        K_D0: begin
          if (add_done) begin
            d0_r    <= sum;
            state_r <= K_D1;
          end
        end
        K_D1: begin
          if (add_done) begin
            d1_r    <= sum;
            state_r <= K_D2;
          end
        end
        K_D2: begin
          if (add_done) begin
            d2_r    <= sum;
            state_r <= K_Y0_FOUR;
          end
        end
        K_Y0_FOUR: begin
          if (add_done) begin
            y0_six_r <= sum;
            state_r  <= K_Y0_SIX;
          end
        end
        K_Y0_SIX: begin
          if (add_done) begin
            y0_six_r <= sum;
            state_r  <= K_E;
          end
        end
        K_E: begin
          if (add_done) begin
            e_r     <= sum;
            state_r <= K_F;
          end
        end
        K_F: begin
          if (add_done) begin
            f_r     <= sum;
            state_r <= K_D1_FOUR;
          end
        end
        K_D1_FOUR: begin
          if (add_done) begin
            d1_six_r <= sum;
            state_r  <= K_D1_SIX;
          end
        end
        K_D1_SIX: begin
          if (add_done) begin
            d1_six_r <= sum;
            state_r  <= K_B2;
          end
        end
        K_B2: begin
          if (add_done) begin
            b2_r    <= sum;
            state_r <= K_B3;
          end
        end
        K_B3: begin
          if (add_done) begin
            b3_r    <= (MCAND_W - FRAC_W)'(sum);
            state_r <= K_B1_HALF;
          end
        end
        K_B1_HALF: begin
          if (add_done) begin
            b1_r    <= sum;
            state_r <= K_B1;
          end
        end
        K_B1: begin
          if (add_done) begin
            b1_r    <= sum;
            low_r   <= '0;
            bit_r   <= BIT_IDX_W'(FRAC_W - 1);
            state_r <= K_MUL3;
          end
        end

        // 6 c(x) by Horner at the probe x, then against 3 H
        K_MUL3: begin
          if (mul_done) begin
            state_r <= K_ADD2;
          end
        end
        K_ADD2: begin
          if (add_done) begin
            value_r <= sum;
            state_r <= K_MUL2;
          end
        end
        K_MUL2: begin
          if (mul_done) begin
            state_r <= K_ADD1;
          end
        end
        K_ADD1: begin
          if (add_done) begin
            value_r <= sum;
            state_r <= K_MUL1;
          end
        end
        K_MUL1: begin
          if (mul_done) begin
            state_r <= K_ADD0;
          end
        end
        K_ADD0: begin
          if (add_done) begin
            value_r <= sum;
            state_r <= K_COMPARE;
          end
        end
        K_COMPARE: begin
          if (add_done) begin
            // rising edge: keep the probe while below, falling: while above
            if (keep_probe) begin
              low_r <= probe;
            end
            if (bit_r == '0) begin
              if (right_r) begin
                state_r <= K_WIDTH;
              end else begin
                left_x_r <= WIDE_W'({scan_r, keep_probe ? probe : low_r});
                right_r  <= 1'b1;
                state_r  <= K_CROSS_SELECT;
              end
            end else begin
              bit_r   <= bit_r - 1'b1;
              state_r <= K_MUL3;
            end
          end
        end

        K_WIDTH: begin
          if (add_done) begin
            o_width <= ACC_W'(sum >>> shift);
            state_r <= K_DONE;
          end
        end

        default: begin
          o_done  <= 1'b1;
          state_r <= K_IDLE;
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
