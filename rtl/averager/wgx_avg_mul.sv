// ---------------------------------------------------------------------------
// wgx_avg_mul.sv  Sequential carry-save multiplier, product scaled down
// ---------------------------------------------------------------------------

module wgx_avg_mul
  import wgx_avg_pkg::*;
#(
    parameter int CHUNK = 21
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                       i_start,
    input  logic signed [ MCAND_W-1:0] i_mcand,
    input  logic        [MPLIER_W-1:0] i_mplier,
    input  logic                       i_long,
    output logic                       o_done,
    output logic signed [  WIDE_W-1:0] o_product
);

  // The product is floor(mcand * mplier / 2^steps), with 24 steps when
  // i_long is set and 16 otherwise. The multiplier must fit in the steps.
  localparam int PROD_W = MCAND_W + MPLIER_W;
  localparam int STEP_W = $clog2(MPLIER_W + 1);
  localparam int SHORT_STEPS = 16;

  logic [  PROD_W-1:0] sum_r;
  logic [  PROD_W-1:0] carry_r;
  logic [  PROD_W-1:0] addend_r;
  logic [MPLIER_W-1:0] mplier_r;
  logic [  STEP_W-1:0] left_r;
  logic                long_r;
  logic                add_start;
  logic                add_done;
  logic [  PROD_W-1:0] add_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r     <= '0;
      carry_r   <= '0;
      addend_r  <= '0;
      mplier_r  <= '0;
      left_r    <= '0;
      long_r    <= 1'b0;
      add_start <= 1'b0;
    end else begin
      add_start <= 1'b0;
      if (i_start) begin
        sum_r    <= '0;
        carry_r  <= '0;
        addend_r <= PROD_W'(i_mcand);
        mplier_r <= i_mplier;
        left_r   <= i_long ? STEP_W'(MPLIER_W) : STEP_W'(SHORT_STEPS);
        long_r   <= i_long;
      end else if (left_r != '0) begin
        if (mplier_r[0]) begin
          sum_r   <= sum_r ^ carry_r ^ addend_r;
          carry_r <= ((sum_r & carry_r) | (sum_r & addend_r) | (carry_r & addend_r)) << 1;
        end
        addend_r  <= addend_r << 1;
        mplier_r  <= mplier_r >> 1;
        left_r    <= left_r - 1'b1;
        add_start <= (left_r == STEP_W'(1));
      end
    end
  end

  // -------------------------------------------------------------------------
  // Carry resolution
  // -------------------------------------------------------------------------
  wgx_avg_wadd #(
      .WIDTH(PROD_W),
      .CHUNK(CHUNK)
  ) u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(add_start),
      .i_a    (sum_r),
      .i_b    (carry_r),
      .i_carry(1'b0),
      .o_done (add_done),
      .o_sum  (add_sum)
  );

  assign o_done = add_done;
  assign o_product = long_r ? WIDE_W'($signed(
      add_sum
  ) >>> MPLIER_W) : WIDE_W'($signed(
      add_sum
  ) >>> SHORT_STEPS);

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (PROD_W % CHUNK != 0) begin : g_bad_chunk
    $error("wgx_avg_mul: product width %0d is not a multiple of CHUNK %0d", PROD_W, CHUNK);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start && !i_long |-> i_mplier < MPLIER_W'(2 ** SHORT_STEPS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> left_r == '0);

endmodule
