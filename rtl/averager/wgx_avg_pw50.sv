// ---------------------------------------------------------------------------
// wgx_avg_pw50.sv  PW50 crossing search and cubic bisection
// ---------------------------------------------------------------------------

module wgx_avg_pw50
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sequence of the calculation
    input  logic                       i_start,
    input  logic                       i_abort,
    input  calc_state_e                i_state,
    input  logic                       i_launch,
    output logic                       o_active,
    output calc_state_e                o_state,
    input  logic        [         1:0] i_shift,
    input  logic        [H_ADDR_W-1:0] i_last_index,
    input  logic        [H_ADDR_W-1:0] i_peak_index,
    input  logic signed [  WIDE_W-1:0] i_half,
    input  logic signed [  WIDE_W-1:0] i_triple,

    // Transition response reads
    output logic                o_h_ren,
    output logic [H_ADDR_W-1:0] o_h_addr,
    input  logic                i_rd_done,
    input  logic [   ACC_W-1:0] i_h_data,

    // Shared multiplier and adder
    output logic                       o_mul_start,
    output logic signed [ MCAND_W-1:0] o_mul_mcand,
    output logic        [MPLIER_W-1:0] o_mul_mplier,
    input  logic                       i_mul_done,
    input  logic signed [  WIDE_W-1:0] i_mul_product,
    output logic                       o_add_start,
    output logic        [  WIDE_W-1:0] o_add_a,
    output logic        [  WIDE_W-1:0] o_add_b,
    output logic                       o_add_carry,
    input  logic                       i_add_done,
    input  logic        [  WIDE_W-1:0] i_add_sum,

    output logic [ACC_W-1:0] o_width
);

  localparam int BIT_IDX_W = 4;

  // Reads
  logic        [               1:0] point_r;
  logic signed [         ACC_W-1:0] sample_r;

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

  logic signed [        WIDE_W-1:0] sum;
  logic                             negative;
  logic                             keep_probe;

  assign probe      = low_r | (FRAC_W'(1) << bit_r);
  assign sum        = $signed(i_add_sum);
  assign negative   = i_add_sum[WIDE_W-1];
  assign keep_probe = (negative != right_r);
  assign o_active   = (i_state >= K_SCAN_LEFT) && (i_state <= K_WIDTH);

  // -------------------------------------------------------------------------
  // Reads
  // -------------------------------------------------------------------------
  always_comb begin
    o_h_ren  = 1'b0;
    o_h_addr = '0;
    case (i_state)
      K_SCAN_LEFT, K_SCAN_RIGHT: begin
        o_h_ren  = 1'b1;
        o_h_addr = scan_r;
      end
      K_POINTS: begin
        o_h_ren = 1'b1;
        case (point_r)
          2'd0: o_h_addr = (scan_r == '0) ? '0 : scan_r - 1'b1;
          2'd1: o_h_addr = scan_r;
          2'd2: o_h_addr = scan_r + 1'b1;
          default:
          o_h_addr = (scan_r == i_last_index - 1'b1) ? i_last_index : scan_r + H_ADDR_W'(2);
        endcase
      end
      default: begin
        o_h_ren = 1'b0;
      end
    endcase
  end

  // -------------------------------------------------------------------------
  // Operation launch
  // -------------------------------------------------------------------------
  always_comb begin
    o_mul_start  = 1'b0;
    o_mul_mcand  = '0;
    o_mul_mplier = '0;
    o_add_start  = i_launch;
    o_add_a      = '0;
    o_add_b      = '0;
    o_add_carry  = 1'b0;
    case (i_state)
      K_TEST_LEFT, K_TEST_RIGHT: begin
        o_add_a     = WIDE_W'(sample_r);
        o_add_b     = ~i_half;
        o_add_carry = 1'b1;
      end
      K_D0: begin
        o_add_a     = WIDE_W'(pt_r[1]);
        o_add_b     = ~WIDE_W'(pt_r[0]);
        o_add_carry = 1'b1;
      end
      K_D1: begin
        o_add_a     = WIDE_W'(pt_r[2]);
        o_add_b     = ~WIDE_W'(pt_r[1]);
        o_add_carry = 1'b1;
      end
      K_D2: begin
        o_add_a     = WIDE_W'(pt_r[3]);
        o_add_b     = ~WIDE_W'(pt_r[2]);
        o_add_carry = 1'b1;
      end
      K_Y0_FOUR: begin
        o_add_a = WIDE_W'(pt_r[1]) <<< 1;
        o_add_b = WIDE_W'(pt_r[1]) <<< 1;
      end
      K_Y0_SIX: begin
        o_add_a = y0_six_r;
        o_add_b = WIDE_W'(pt_r[1]) <<< 1;
      end
      K_E: begin
        o_add_a     = d1_r;
        o_add_b     = ~d0_r;
        o_add_carry = 1'b1;
      end
      K_F: begin
        o_add_a     = d2_r;
        o_add_b     = ~d1_r;
        o_add_carry = 1'b1;
      end
      K_D1_FOUR: begin
        o_add_a = d1_r <<< 1;
        o_add_b = d1_r <<< 1;
      end
      K_D1_SIX: begin
        o_add_a = d1_six_r;
        o_add_b = d1_r <<< 1;
      end
      K_B2: begin
        o_add_a = e_r;
        o_add_b = e_r <<< 1;
      end
      K_B3: begin
        o_add_a     = f_r;
        o_add_b     = ~e_r;
        o_add_carry = 1'b1;
      end
      K_B1_HALF: begin
        o_add_a     = d1_six_r;
        o_add_b     = ~f_r;
        o_add_carry = 1'b1;
      end
      K_B1: begin
        o_add_a     = b1_r;
        o_add_b     = ~(e_r <<< 1);
        o_add_carry = 1'b1;
      end
      K_MUL3: begin
        o_add_start  = 1'b0;
        o_mul_start  = i_launch;
        o_mul_mcand  = MCAND_W'(b3_r) <<< FRAC_W;
        o_mul_mplier = MPLIER_W'(probe);
      end
      K_ADD2: begin
        o_add_a = b2_r <<< FRAC_W;
        o_add_b = i_mul_product;
      end
      K_MUL2, K_MUL1: begin
        o_add_start  = 1'b0;
        o_mul_start  = i_launch;
        o_mul_mcand  = MCAND_W'(value_r);
        o_mul_mplier = MPLIER_W'(probe);
      end
      K_ADD1: begin
        o_add_a = b1_r <<< FRAC_W;
        o_add_b = i_mul_product;
      end
      K_ADD0: begin
        o_add_a = y0_six_r <<< FRAC_W;
        o_add_b = i_mul_product;
      end
      K_COMPARE: begin
        o_add_a     = value_r <<< 1;
        o_add_b     = ~i_triple;
        o_add_carry = 1'b1;
      end
      K_WIDTH: begin
        o_add_a     = WIDE_W'({scan_r, low_r});
        o_add_b     = ~left_x_r;
        o_add_carry = 1'b1;
      end
      default: begin
        o_add_start = 1'b0;
      end
    endcase
  end

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  always_comb begin
    o_state = i_state;
    case (i_state)
      K_SCAN_LEFT: begin
        if (i_rd_done) begin
          o_state = K_TEST_LEFT;
        end
      end
      K_TEST_LEFT: begin
        if (i_add_done) begin
          o_state = (negative || scan_r == '0) ? K_SCAN_RIGHT : K_SCAN_LEFT;
        end
      end
      K_SCAN_RIGHT: begin
        if (i_rd_done) begin
          o_state = K_TEST_RIGHT;
        end
      end
      K_TEST_RIGHT: begin
        if (i_add_done) begin
          o_state = (negative || scan_r == i_last_index) ? K_CROSS_SELECT : K_SCAN_RIGHT;
        end
      end
      K_CROSS_SELECT: begin
        if (!right_r) begin
          if (left_found_r) begin
            o_state = K_POINTS;
          end
        end else begin
          o_state = right_found_r ? K_POINTS : K_WIDTH;
        end
      end
      K_POINTS: begin
        if (i_rd_done && point_r == 2'd3) begin
          o_state = K_D0;
        end
      end
      K_D0: begin
        if (i_add_done) begin
          o_state = K_D1;
        end
      end
      K_D1: begin
        if (i_add_done) begin
          o_state = K_D2;
        end
      end
      K_D2: begin
        if (i_add_done) begin
          o_state = K_Y0_FOUR;
        end
      end
      K_Y0_FOUR: begin
        if (i_add_done) begin
          o_state = K_Y0_SIX;
        end
      end
      K_Y0_SIX: begin
        if (i_add_done) begin
          o_state = K_E;
        end
      end
      K_E: begin
        if (i_add_done) begin
          o_state = K_F;
        end
      end
      K_F: begin
        if (i_add_done) begin
          o_state = K_D1_FOUR;
        end
      end
      K_D1_FOUR: begin
        if (i_add_done) begin
          o_state = K_D1_SIX;
        end
      end
      K_D1_SIX: begin
        if (i_add_done) begin
          o_state = K_B2;
        end
      end
      K_B2: begin
        if (i_add_done) begin
          o_state = K_B3;
        end
      end
      K_B3: begin
        if (i_add_done) begin
          o_state = K_B1_HALF;
        end
      end
      K_B1_HALF: begin
        if (i_add_done) begin
          o_state = K_B1;
        end
      end
      K_B1: begin
        if (i_add_done) begin
          o_state = K_MUL3;
        end
      end
      K_MUL3: begin
        if (i_mul_done) begin
          o_state = K_ADD2;
        end
      end
      K_ADD2: begin
        if (i_add_done) begin
          o_state = K_MUL2;
        end
      end
      K_MUL2: begin
        if (i_mul_done) begin
          o_state = K_ADD1;
        end
      end
      K_ADD1: begin
        if (i_add_done) begin
          o_state = K_MUL1;
        end
      end
      K_MUL1: begin
        if (i_mul_done) begin
          o_state = K_ADD0;
        end
      end
      K_ADD0: begin
        if (i_add_done) begin
          o_state = K_COMPARE;
        end
      end
      K_COMPARE: begin
        if (i_add_done) begin
          if (bit_r != '0) begin
            o_state = K_MUL3;
          end else if (right_r) begin
            o_state = K_WIDTH;
          end else begin
            o_state = K_CROSS_SELECT;
          end
        end
      end
      K_WIDTH: begin
        if (i_add_done) begin
          o_state = K_DONE;
        end
      end
      default: begin
        o_state = i_state;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_r       <= '0;
      sample_r      <= '0;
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
      d0_r     <= '0;
      d1_r     <= '0;
      d2_r     <= '0;
      e_r      <= '0;
      f_r      <= '0;
      y0_six_r <= '0;
      d1_six_r <= '0;
      b1_r     <= '0;
      b2_r     <= '0;
      b3_r     <= '0;
      low_r    <= '0;
      bit_r    <= '0;
      value_r  <= '0;
      o_width  <= '0;
    end else if (!i_abort) begin
      if (i_rd_done) begin
        sample_r <= $signed(i_h_data);
      end

      case (i_state)
        K_IDLE: begin
          if (i_start) begin
            o_width <= '0;
          end
        end
        K_TIME: begin
          if (i_add_done) begin
            scan_r <= i_peak_index - 1'b1;
          end
        end

        // last sample below H/2 on each side
        K_TEST_LEFT: begin
          if (i_add_done) begin
            if (negative || scan_r == '0) begin
              left_found_r <= negative;
              left_n_r     <= scan_r;
              scan_r       <= i_peak_index + 1'b1;
            end else begin
              scan_r <= scan_r - 1'b1;
            end
          end
        end
        K_TEST_RIGHT: begin
          if (i_add_done) begin
            if (negative || scan_r == i_last_index) begin
              right_found_r <= negative;
              right_n_r     <= scan_r - 1'b1;
              right_r       <= 1'b0;
            end else begin
              scan_r <= scan_r + 1'b1;
            end
          end
        end

        // a side without a crossing takes the end of h
        K_CROSS_SELECT: begin
          point_r <= '0;
          low_r   <= '0;
          if (!right_r) begin
            if (left_found_r) begin
              scan_r <= left_n_r;
            end else begin
              left_x_r <= '0;
              right_r  <= 1'b1;
            end
          end else if (right_found_r) begin
            scan_r <= right_n_r;
          end else begin
            scan_r <= i_last_index;
          end
        end

        // cubic through the four points around the crossing
        K_POINTS: begin
          if (i_rd_done) begin
            pt_r[point_r] <= $signed(i_h_data);
            point_r       <= point_r + 1'b1;
          end
        end
        K_D0: begin
          if (i_add_done) begin
            d0_r <= sum;
          end
        end
        K_D1: begin
          if (i_add_done) begin
            d1_r <= sum;
          end
        end
        K_D2: begin
          if (i_add_done) begin
            d2_r <= sum;
          end
        end
        K_Y0_FOUR, K_Y0_SIX: begin
          if (i_add_done) begin
            y0_six_r <= sum;
          end
        end
        K_E: begin
          if (i_add_done) begin
            e_r <= sum;
          end
        end
        K_F: begin
          if (i_add_done) begin
            f_r <= sum;
          end
        end
        K_D1_FOUR, K_D1_SIX: begin
          if (i_add_done) begin
            d1_six_r <= sum;
          end
        end
        K_B2: begin
          if (i_add_done) begin
            b2_r <= sum;
          end
        end
        K_B3: begin
          if (i_add_done) begin
            b3_r <= (MCAND_W - FRAC_W)'(sum);
          end
        end
        K_B1_HALF: begin
          if (i_add_done) begin
            b1_r <= sum;
          end
        end
        K_B1: begin
          if (i_add_done) begin
            b1_r  <= sum;
            low_r <= '0;
            bit_r <= BIT_IDX_W'(FRAC_W - 1);
          end
        end

        // 6 c(x) by Horner at the probe x, then against 3 H
        K_ADD2, K_ADD1, K_ADD0: begin
          if (i_add_done) begin
            value_r <= sum;
          end
        end
        K_COMPARE: begin
          if (i_add_done) begin
            // rising edge: keep the probe while below, falling: while above
            if (keep_probe) begin
              low_r <= probe;
            end
            if (bit_r == '0) begin
              if (!right_r) begin
                left_x_r <= WIDE_W'({scan_r, keep_probe ? probe : low_r});
                right_r  <= 1'b1;
              end
            end else begin
              bit_r <= bit_r - 1'b1;
            end
          end
        end

        K_WIDTH: begin
          if (i_add_done) begin
            o_width <= ACC_W'(sum >>> i_shift);
          end
        end

        default: ;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_mul_start && o_add_start));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_h_ren |-> o_active);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_active || (o_state == i_state));

endmodule
