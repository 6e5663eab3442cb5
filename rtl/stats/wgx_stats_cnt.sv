// ---------------------------------------------------------------------------
// wgx_stats_cnt.sv  Saturating statistics counter with split carry
// ---------------------------------------------------------------------------

module wgx_stats_cnt
  import wgx_pkg::*;
#(
    parameter int WIDTH  = CNT_W,
    parameter int INC_W  = 4,
    parameter int LO_W   = 8,
    parameter bit SIGNED = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_hold,
    input  logic [INC_W-1:0] i_inc,
    output logic [CNT_W-1:0] o_value,
    output logic             o_saturated
);

  // A counter narrower than its low part keeps one high bit, and takes the
  // increment bits above the low part into the high part.
  localparam int LO = (LO_W < WIDTH) ? LO_W : WIDTH - 1;
  localparam int HI_W = WIDTH - LO;
  localparam bit WIDE_INC = INC_W > LO;
  localparam int INC_HI_W = WIDE_INC ? INC_W - LO : 1;
  localparam int SUM_HI_W = ((HI_W > INC_HI_W) ? HI_W : INC_HI_W) + 1;

  localparam logic [HI_W-1:0] HI_ONES = '1;
  localparam logic [HI_W-1:0] HI_MAX_POS = {1'b0, {(HI_W - 1) {1'b1}}};
  localparam logic [HI_W-1:0] HI_MIN_NEG = {1'b1, {(HI_W - 1) {1'b0}}};

  logic [   WIDTH-1:0] value_r;
  logic                saturated_r;
  logic [   WIDTH-1:0] base;
  logic                saturated_in;
  logic [      LO-1:0] inc_lo;
  logic                inc_neg;
  logic [        LO:0] lo_sum;
  logic                carry;
  logic [    HI_W-1:0] hi;
  logic [    HI_W-1:0] hi_up;
  logic [    HI_W-1:0] hi_down;
  logic [INC_HI_W-1:0] inc_hi;
  logic [SUM_HI_W-1:0] hi_sum;
  logic [   WIDTH-1:0] value_nxt;
  logic                saturated_nxt;

  assign base         = i_clear ? '0 : value_r;
  assign saturated_in = !i_clear && saturated_r;

  // -------------------------------------------------------------------------
  // Low part and carry into the high part
  // -------------------------------------------------------------------------
  // The high part only moves by one, so its incremented and decremented
  // values are formed beside the low add and chosen by the carry. i_hold
  // arrives late, so it picks the unchanged value at the end instead of
  // clearing the increment.
  always_comb begin
    inc_hi = '0;
    if (SIGNED) begin
      inc_lo  = LO'($signed(i_inc));
      inc_neg = i_inc[INC_W-1];
    end else begin
      inc_lo  = LO'(i_inc);
      inc_neg = 1'b0;
      if (WIDE_INC) begin
        inc_hi = INC_HI_W'(i_inc >> LO);
      end
    end
  end

  assign lo_sum  = {1'b0, base[LO-1:0]} + {1'b0, inc_lo};
  assign carry   = lo_sum[LO];
  assign hi      = base[WIDTH-1:LO];
  assign hi_up   = hi + HI_W'(1);
  assign hi_down = hi - HI_W'(1);
  assign hi_sum  = SUM_HI_W'(hi) + SUM_HI_W'(inc_hi) + SUM_HI_W'(carry);

  always_comb begin
    value_nxt     = {hi, lo_sum[LO-1:0]};
    saturated_nxt = saturated_in;
    if (saturated_in) begin
      value_nxt = base;
    end else if (!SIGNED && WIDE_INC) begin
      if ((hi_sum >> HI_W) != '0) begin
        value_nxt     = '1;
        saturated_nxt = 1'b1;
      end else begin
        value_nxt = {hi_sum[HI_W-1:0], lo_sum[LO-1:0]};
      end
    end else if (!SIGNED) begin
      if (carry && (hi == HI_ONES)) begin
        value_nxt     = '1;
        saturated_nxt = 1'b1;
      end else if (carry) begin
        value_nxt = {hi_up, lo_sum[LO-1:0]};
      end
    end else begin
      if (carry && !inc_neg) begin
        if (hi == HI_MAX_POS) begin
          value_nxt     = {HI_MAX_POS, {LO{1'b1}}};
          saturated_nxt = 1'b1;
        end else begin
          value_nxt = {hi_up, lo_sum[LO-1:0]};
        end
      end else if (!carry && inc_neg) begin
        if (hi == HI_MIN_NEG) begin
          value_nxt     = {HI_MIN_NEG, {LO{1'b0}}};
          saturated_nxt = 1'b1;
        end else begin
          value_nxt = {hi_down, lo_sum[LO-1:0]};
        end
      end
    end
    if (i_hold) begin
      value_nxt     = base;
      saturated_nxt = saturated_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r     <= '0;
      saturated_r <= 1'b0;
    end else begin
      value_r     <= value_nxt;
      saturated_r <= saturated_nxt;
    end
  end

  if (SIGNED) begin : g_signed
    assign o_value = CNT_W'($signed(value_r));
  end else begin : g_unsigned
    assign o_value = CNT_W'(value_r);
  end

  assign o_saturated = saturated_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (saturated_r && !i_clear) |=> $stable(
      value_r
  ));

endmodule
