// ---------------------------------------------------------------------------
// wgx_det_trace.sv  Survivor banks, best final state and traceback
// ---------------------------------------------------------------------------

module wgx_det_trace
  import wgx_pkg::*;
#(
    parameter int BLOCK = DET_BLOCK,
    parameter int WARMUP = DET_WARMUP,
    parameter int TAIL = DET_TAIL,
    parameter int PM_W = 23,
    parameter int STEPS = WARMUP + BLOCK + TAIL,
    parameter int STEP_IDX_W = $clog2(STEPS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_valid,
    input logic [STEP_IDX_W-1:0]           i_step,
    input logic                            i_lap,
    input logic [           7:0]           i_pick,
    input logic [           7:0][PM_W-1:0] i_pm,

    output logic             o_decided,
    output logic             o_decided_lap,
    output logic [BLOCK-1:0] o_decisions
);

  localparam int STATES = 8;

  localparam logic [STEP_IDX_W-1:0] HEAD_STEP = STEP_IDX_W'(WARMUP);
  localparam logic [STEP_IDX_W-1:0] LAST_STEP = STEP_IDX_W'(STEPS - 1);

  typedef logic signed [PM_W-1:0] pm_t;

  // -------------------------------------------------------------------------
  // Window end
  // -------------------------------------------------------------------------
  logic acs_end_r;
  logic acs_end_lap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acs_end_r <= 1'b0;
    end else begin
      acs_end_r <= i_valid && (i_step == LAST_STEP);
    end
  end

  always_ff @(posedge i_clk) begin
    acs_end_lap_r <= i_lap;
  end

  // -------------------------------------------------------------------------
  // Survivor banks
  // -------------------------------------------------------------------------
  // Register the decisions before the write, since their fan-out into the
  // flop array does not fit the ACS cycle. The first traceback read still
  // comes three cycles after the last write.
  logic                  tb_read_r;
  logic [STEP_IDX_W-1:0] tb_row_r;
  logic                  tb_lap_r;
  logic [    STATES-1:0] surv_data;
  logic                  surv_wen_r;
  logic                  surv_lap_r;
  logic [STEP_IDX_W-1:0] surv_step_r;
  logic [    STATES-1:0] surv_pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      surv_wen_r <= 1'b0;
    end else begin
      surv_wen_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    surv_lap_r  <= i_lap;
    surv_step_r <= i_step;
    surv_pick_r <= i_pick;
  end

  wgx_ram_1r1w #(
      .WIDTH(STATES),
      .DEPTH(2 * STEPS)
  ) u_survivors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (surv_wen_r),
      .i_waddr({surv_lap_r, surv_step_r}),
      .i_wdata(surv_pick_r),
      .i_wmask('1),
      .i_ren  (tb_read_r),
      .i_raddr({tb_lap_r, tb_row_r}),
      .o_rdata(surv_data)
  );

  // -------------------------------------------------------------------------
  // Best final state
  // -------------------------------------------------------------------------
  // Three rounds of pairwise compares. The lower state wins a tie.
  logic       best1_valid_r;
  logic       best2_valid_r;
  logic       best1_lap_r;
  logic       best2_lap_r;
  pm_t        best1_pm_r    [4];
  logic [2:0] best1_idx_r   [4];
  pm_t        best2_pm_r    [2];
  logic [2:0] best2_idx_r   [2];
  pm_t        final_diff;
  pm_t        round1_diff   [4];
  pm_t        round2_diff   [2];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      round1_diff[i] = i_pm[2*i+1] - i_pm[2*i];
    end
    for (int i = 0; i < 2; i++) begin
      round2_diff[i] = best1_pm_r[2*i+1] - best1_pm_r[2*i];
    end
    final_diff = best2_pm_r[1] - best2_pm_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best1_valid_r <= 1'b0;
      best2_valid_r <= 1'b0;
    end else begin
      best1_valid_r <= acs_end_r;
      best2_valid_r <= best1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    best1_lap_r <= acs_end_lap_r;
    best2_lap_r <= best1_lap_r;
    for (int i = 0; i < 4; i++) begin
      best1_pm_r[i]  <= round1_diff[i][PM_W-1] ? i_pm[2*i+1] : i_pm[2*i];
      best1_idx_r[i] <= round1_diff[i][PM_W-1] ? 3'(2 * i + 1) : 3'(2 * i);
    end
    for (int i = 0; i < 2; i++) begin
      best2_pm_r[i]  <= round2_diff[i][PM_W-1] ? best1_pm_r[2*i+1] : best1_pm_r[2*i];
      best2_idx_r[i] <= round2_diff[i][PM_W-1] ? best1_idx_r[2*i+1] : best1_idx_r[2*i];
    end
  end

  // -------------------------------------------------------------------------
  // Traceback
  // -------------------------------------------------------------------------
  logic             tb_data_r;
  logic             tb_data_last_r;
  logic [      2:0] tb_state_r;
  logic             tb_bit;
  logic [BLOCK-2:0] tb_shift_r;
  logic             decided_r;
  logic             decided_lap_r;
  logic [BLOCK-1:0] decisions_r;

  assign tb_bit = tb_state_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_read_r      <= 1'b0;
      tb_data_r      <= 1'b0;
      tb_data_last_r <= 1'b0;
      tb_row_r       <= '0;
      tb_lap_r       <= 1'b0;
      decided_r      <= 1'b0;
      decided_lap_r  <= 1'b0;
    end else begin
      tb_data_r      <= tb_read_r;
      tb_data_last_r <= tb_read_r && (tb_row_r == HEAD_STEP);
      if (best2_valid_r) begin
        tb_read_r <= 1'b1;
        tb_row_r  <= LAST_STEP;
        tb_lap_r  <= best2_lap_r;
      end else if (tb_read_r) begin
        tb_row_r <= tb_row_r - 1'b1;
        if (tb_row_r == HEAD_STEP) begin
          tb_read_r <= 1'b0;
        end
      end
      if (tb_data_r && tb_data_last_r) begin
        decided_r     <= 1'b1;
        decided_lap_r <= tb_lap_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (best2_valid_r) begin
      tb_state_r <= final_diff[PM_W-1] ? best2_idx_r[1] : best2_idx_r[0];
    end else if (tb_data_r) begin
      tb_state_r <= {tb_state_r[1:0], surv_data[tb_state_r]};
    end
    if (tb_data_r) begin
      tb_shift_r <= {tb_shift_r[BLOCK-3:0], tb_bit};
    end
    if (tb_data_r && tb_data_last_r) begin
      decisions_r <= {tb_shift_r[BLOCK-2:0], tb_bit};
    end
  end

  assign o_decided     = decided_r;
  assign o_decided_lap = decided_lap_r;
  assign o_decisions   = decisions_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // The survivor write never reaches the bank under traceback.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(surv_wen_r && tb_read_r) || (surv_lap_r != tb_lap_r));

  // A new traceback waits for the previous one.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !best2_valid_r || !tb_read_r);

endmodule
