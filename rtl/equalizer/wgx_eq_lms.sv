// ---------------------------------------------------------------------------
// wgx_eq_lms.sv  Tap registers with block sign-error LMS
// ---------------------------------------------------------------------------

module wgx_eq_lms
  import wgx_pkg::*;
#(
    parameter int GRAD_W  = TS_W + $clog2(LANES) + 1,
    parameter int FRAC_W  = 16,
    parameter int EPOCH_W = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_first,
    input  logic                                i_load,
    input  tap_t [     EQ_TAPS-1:0]             i_load_taps,
    input  logic [     EPOCH_W-1:0]             i_epoch,
    input  logic                                i_grad_valid,
    input  logic                                i_grad_adapt,
    input  logic [             4:0]             i_grad_mu_shift,
    input  logic [EQ_TAP_IDX_W-1:0]             i_grad_main_tap,
    input  logic [     EPOCH_W-1:0]             i_grad_epoch,
    input  logic [     EQ_TAPS-1:0][GRAD_W-1:0] i_grad,
    output tap_t [     EQ_TAPS-1:0]             o_taps
);

  localparam int ACC_W = TAP_W + FRAC_W;
  localparam int DELTA_W = GRAD_W + FRAC_W;
  localparam int CLAMP_W = ACC_W + 1;
  localparam int NEXT_W = ACC_W + 2;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [CLAMP_W-1:0] step_t;
  typedef logic signed [NEXT_W-1:0] next_t;

  localparam acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam step_t CLAMP_MAX = {1'b0, {(CLAMP_W - 1) {1'b1}}};
  localparam step_t CLAMP_MIN = {1'b1, {(CLAMP_W - 1) {1'b0}}};

  acc_t   [EQ_TAPS-1:0] acc_r;
  acc_t   [EQ_TAPS-1:0] acc_nxt;
  next_t  [EQ_TAPS-1:0] acc_sum;
  delta_t [EQ_TAPS-1:0] delta;
  step_t  [EQ_TAPS-1:0] step_nxt;
  step_t  [EQ_TAPS-1:0] step_r;
  logic   [EQ_TAPS-1:0] apply_r;
  logic   [EPOCH_W-1:0] step_epoch_r;
  logic                 discard;

  // -------------------------------------------------------------------------
  // Step scaling
  // -------------------------------------------------------------------------
  // A step is clamped to one bit more than the accumulator, which keeps the
  // accumulator add short. Any step the clamp changes saturates the tap anyway.
  always_comb begin
    for (int i = 0; i < EQ_TAPS; i++) begin
      delta[i] = (DELTA_W'($signed(i_grad[i])) <<< FRAC_W) >>> i_grad_mu_shift;
      if (delta[i][DELTA_W-1:CLAMP_W-1] == '0 || delta[i][DELTA_W-1:CLAMP_W-1] == '1) begin
        step_nxt[i] = delta[i][CLAMP_W-1:0];
      end else begin
        step_nxt[i] = delta[i][DELTA_W-1] ? CLAMP_MIN : CLAMP_MAX;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= step_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r      <= '0;
      step_epoch_r <= '0;
    end else begin
      step_epoch_r <= i_grad_epoch;
      for (int i = 0; i < EQ_TAPS; i++) begin
        apply_r[i] <= i_grad_valid && i_grad_adapt && (EQ_TAP_IDX_W'(i) != i_grad_main_tap);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Steps of gates before the last load
  // -------------------------------------------------------------------------
  // A load at the filter moves i_epoch on, and steps of gates that entered
  // before it are dropped. Without a load the taps carry over, and so do
  // those steps.
  assign discard = (step_epoch_r != i_epoch);

  // -------------------------------------------------------------------------
  // Tap accumulators
  // -------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < EQ_TAPS; i++) begin
      acc_sum[i] = NEXT_W'(acc_r[i]) + NEXT_W'(step_r[i]);
      acc_nxt[i] = acc_r[i];
      if (i_load) begin
        acc_nxt[i] = {i_load_taps[i], FRAC_W'(0)};
      end else if (apply_r[i] && !discard) begin
        if (acc_sum[i][NEXT_W-1:ACC_W-1] == '0 || acc_sum[i][NEXT_W-1:ACC_W-1] == '1) begin
          acc_nxt[i] = acc_sum[i][ACC_W-1:0];
        end else begin
          acc_nxt[i] = acc_sum[i][NEXT_W-1] ? ACC_MIN : ACC_MAX;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= acc_nxt;
    end
  end

  always_comb begin
    for (int i = 0; i < EQ_TAPS; i++) begin
      o_taps[i] = acc_r[i][ACC_W-1:FRAC_W];
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load || i_first);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_first || !$isunknown(i_load));

endmodule
