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

  typedef struct packed {
    logic             saturated;
    logic [WIDTH-1:0] value;
  } count_t;

  logic   [WIDTH-1:0] value_r;
  logic               saturated_r;
  count_t             counted;
  count_t             restarted;
  count_t             count_nxt;
  logic   [   LO-1:0] inc_lo;
  logic   [     LO:0] counted_lo;

  // -------------------------------------------------------------------------
  // One step from a base value
  // -------------------------------------------------------------------------
  // The high part only moves by one, so its incremented and decremented
  // values are formed beside the low add and chosen by the carry.
  function automatic count_t advance(logic [WIDTH-1:0] base, logic saturated_in,
                                     logic [INC_W-1:0] inc, logic [LO:0] lo_sum);
    logic                  inc_neg;
    logic                  carry;
    logic   [    HI_W-1:0] hi;
    logic   [    HI_W-1:0] hi_up;
    logic   [    HI_W-1:0] hi_down;
    logic   [INC_HI_W-1:0] inc_hi;
    logic   [SUM_HI_W-1:0] hi_sum;
    count_t                result;

    inc_hi = '0;
    if (SIGNED) begin
      inc_neg = inc[INC_W-1];
    end else begin
      inc_neg = 1'b0;
      if (WIDE_INC) begin
        inc_hi = INC_HI_W'(inc >> LO);
      end
    end

    carry            = lo_sum[LO];
    hi               = base[WIDTH-1:LO];
    hi_up            = hi + HI_W'(1);
    hi_down          = hi - HI_W'(1);
    hi_sum           = SUM_HI_W'(hi) + SUM_HI_W'(inc_hi) + SUM_HI_W'(carry);

    result.value     = {hi, lo_sum[LO-1:0]};
    result.saturated = saturated_in;
    if (saturated_in) begin
      result.value = base;
    end else if (!SIGNED && WIDE_INC) begin
      if ((hi_sum >> HI_W) != '0) begin
        result.value     = '1;
        result.saturated = 1'b1;
      end else begin
        result.value = {hi_sum[HI_W-1:0], lo_sum[LO-1:0]};
      end
    end else if (!SIGNED) begin
      if (carry && (hi == HI_ONES)) begin
        result.value     = '1;
        result.saturated = 1'b1;
      end else if (carry) begin
        result.value = {hi_up, lo_sum[LO-1:0]};
      end
    end else begin
      if (carry && !inc_neg) begin
        if (hi == HI_MAX_POS) begin
          result.value     = {HI_MAX_POS, {LO{1'b1}}};
          result.saturated = 1'b1;
        end else begin
          result.value = {hi_up, lo_sum[LO-1:0]};
        end
      end else if (!carry && inc_neg) begin
        if (hi == HI_MIN_NEG) begin
          result.value     = {HI_MIN_NEG, {LO{1'b0}}};
          result.saturated = 1'b1;
        end else begin
          result.value = {hi_down, lo_sum[LO-1:0]};
        end
      end
    end
    return result;
  endfunction

  // -------------------------------------------------------------------------
  // Low add
  // -------------------------------------------------------------------------
  if (SIGNED) begin : g_signed_inc
    assign inc_lo = LO'($signed(i_inc));
  end else begin : g_unsigned_inc
    assign inc_lo = LO'(i_inc);
  end

  wgx_add_fast #(
      .WIDTH(LO + 1)
  ) u_lo_add (
      .i_a    ({1'b0, value_r[LO-1:0]}),
      .i_b    ({1'b0, inc_lo}),
      .i_carry(1'b0),
      .o_sum  (counted_lo)
  );

  // -------------------------------------------------------------------------
  // Next value
  // -------------------------------------------------------------------------
  // The step from zero is formed beside the step from the register, and the
  // clear picks between them at the end. i_clear has a wide fan-out and
  // i_hold arrives late, so neither sits in front of the adders.
  assign counted   = advance(value_r, saturated_r, i_inc, counted_lo);
  assign restarted = advance('0, 1'b0, i_inc, {1'b0, inc_lo});

  always_comb begin
    count_nxt = i_clear ? restarted : counted;
    if (i_hold) begin
      count_nxt = i_clear ? '0 : {saturated_r, value_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r     <= '0;
      saturated_r <= 1'b0;
    end else begin
      value_r     <= count_nxt.value;
      saturated_r <= count_nxt.saturated;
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
