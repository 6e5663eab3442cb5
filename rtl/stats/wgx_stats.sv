// ---------------------------------------------------------------------------
// wgx_stats.sv  Measurement counters, error events and exact stop
// ---------------------------------------------------------------------------

module wgx_stats
  import wgx_pkg::*;
  import wgx_stats_pkg::*;
#(
    parameter int WIDTH = CNT_W
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  cblk_t                            i_chk,
    input  eblk_t                            i_err,
    input  pblk_t                            i_eps,
    input  gate_ctx_t                        i_ctx,
    input  logic                             i_stop,
    output counters_t                        o_counters,
    output logic          [NUM_COUNTERS-1:0] o_saturated,
    output cnt_t                             o_pred_err,
    output logic                             o_pred_err_saturated,
    output logic                             o_meas_done,
    output logic                             o_slip_unresolved,
    output gate_summary_t                    o_gate_summary
);

  p1_t stage1;
  p3_t stage3;

  // -------------------------------------------------------------------------
  // Gate context and exact stop
  // -------------------------------------------------------------------------
  wgx_stats_gate u_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_chk  (i_chk),
      .i_err  (i_err),
      .i_ctx  (i_ctx),
      .o_stage(stage1)
  );

  // -------------------------------------------------------------------------
  // Counts and error events
  // -------------------------------------------------------------------------
  wgx_stats_event u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_stage(stage1),
      .o_stage(stage3)
  );

  // -------------------------------------------------------------------------
  // Stage 4: event classes and second energy sums
  // -------------------------------------------------------------------------
  p4_t p4_nxt;
  p4_t p4_r;

  always_comb begin
    p4_nxt            = '0;
    p4_nxt.valid      = stage3.valid;
    p4_nxt.clear      = stage3.clear;
    p4_nxt.stop       = stage3.stop;
    p4_nxt.bits       = stage3.bits;
    p4_nxt.checked    = stage3.checked;
    p4_nxt.errors     = stage3.errors;
    p4_nxt.gate       = stage3.gate;
    p4_nxt.sync_miss  = stage3.sync_miss;
    p4_nxt.lock_loss  = stage3.lock_loss;
    p4_nxt.slip       = stage3.slip;
    p4_nxt.slip_net   = stage3.slip_net;
    p4_nxt.unresolved = stage3.unresolved;
    p4_nxt.summary    = stage3.summary;
    for (int k = 0; k < 2; k++) begin
      p4_nxt.energy[k] = stage3.energy[2*k] + stage3.energy[2*k+1];
      p4_nxt.mse[k]    = stage3.mse[2*k] + stage3.mse[2*k+1];
    end
    for (int c = 0; c < EVENT_CLASSES; c++) begin
      if (c < LANES) begin
        p4_nxt.events[c] = stage3.middle[c];
      end
      for (int e = 0; e < 3; e++) begin
        if (stage3.emit[e].valid && (stage3.emit[e].length == LEN_W'(c + 1))) begin
          p4_nxt.events[c] = p4_nxt.events[c] + COUNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_r <= '0;
    end else begin
      p4_r <= p4_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 5: increments
  // -------------------------------------------------------------------------
  p5_t p5_nxt;
  p5_t p5_r;

  always_comb begin
    p5_nxt            = '0;
    p5_nxt.valid      = p4_r.valid;
    p5_nxt.clear      = p4_r.clear;
    p5_nxt.stop       = p4_r.stop;
    p5_nxt.bits       = p4_r.bits;
    p5_nxt.checked    = p4_r.checked;
    p5_nxt.errors     = p4_r.errors;
    p5_nxt.gate       = p4_r.gate;
    p5_nxt.sync_miss  = p4_r.sync_miss;
    p5_nxt.lock_loss  = p4_r.lock_loss;
    p5_nxt.slip       = p4_r.slip;
    p5_nxt.slip_net   = p4_r.slip_net;
    p5_nxt.unresolved = p4_r.unresolved;
    p5_nxt.energy     = p4_r.energy[0] + p4_r.energy[1];
    p5_nxt.mse        = p4_r.mse[0] + p4_r.mse[1];
    p5_nxt.events     = p4_r.events;
    p5_nxt.summary    = p4_r.summary;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p5_r <= '0;
    end else begin
      p5_r <= p5_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Counters
  // -------------------------------------------------------------------------
  // i_stop freezes the counters from the cycle it is seen until the next
  // clear, whatever is still in the pipeline.
  logic halt_r;
  logic hold;

  assign hold = (halt_r && !p5_r.clear) || i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_r <= 1'b0;
    end else if (i_stop) begin
      halt_r <= 1'b1;
    end else if (p5_r.clear) begin
      halt_r <= 1'b0;
    end
  end

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(COUNT_W),
      .LO_W (8)
  ) u_bits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.bits),
      .o_value    (o_counters[CNT_BITS]),
      .o_saturated(o_saturated[CNT_BITS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(COUNT_W),
      .LO_W (8)
  ) u_checked (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.checked),
      .o_value    (o_counters[CNT_CHECKED]),
      .o_saturated(o_saturated[CNT_CHECKED])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(COUNT_W),
      .LO_W (8)
  ) u_errors (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.errors),
      .o_value    (o_counters[CNT_ERRORS]),
      .o_saturated(o_saturated[CNT_ERRORS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_slips (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.slip),
      .o_value    (o_counters[CNT_SLIPS]),
      .o_saturated(o_saturated[CNT_SLIPS])
  );

  wgx_stats_cnt #(
      .WIDTH (WIDTH),
      .INC_W (SLIP_W),
      .LO_W  (8),
      .SIGNED(1'b1)
  ) u_slip_net (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.slip_net),
      .o_value    (o_counters[CNT_SLIP_NET]),
      .o_saturated(o_saturated[CNT_SLIP_NET])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_sync_miss (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.sync_miss),
      .o_value    (o_counters[CNT_SYNC_MISS]),
      .o_saturated(o_saturated[CNT_SYNC_MISS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_lock_loss (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.lock_loss),
      .o_value    (o_counters[CNT_LOCK_LOSS]),
      .o_saturated(o_saturated[CNT_LOCK_LOSS])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(1),
      .LO_W (8)
  ) u_gates (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.gate),
      .o_value    (o_counters[CNT_GATES]),
      .o_saturated(o_saturated[CNT_GATES])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(SUM_W),
      .LO_W (SUM_W + 2)
  ) u_energy (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.energy),
      .o_value    (o_counters[CNT_ENERGY]),
      .o_saturated(o_saturated[CNT_ENERGY])
  );

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(SUM_W),
      .LO_W (SUM_W + 2)
  ) u_mse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (p5_r.mse),
      .o_value    (o_counters[CNT_MSE]),
      .o_saturated(o_saturated[CNT_MSE])
  );

  for (genvar c = 0; c < EVENT_CLASSES; c++) begin : g_event
    wgx_stats_cnt #(
        .WIDTH(WIDTH),
        .INC_W(COUNT_W),
        .LO_W (8)
    ) u_event (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (p5_r.clear),
        .i_hold     (hold),
        .i_inc      (p5_r.events[c]),
        .o_value    (o_counters[CNT_EVENT_1+c]),
        .o_saturated(o_saturated[CNT_EVENT_1+c])
    );
  end

  // -------------------------------------------------------------------------
  // Prediction error sum
  // -------------------------------------------------------------------------
  // eps comes PRED_LATENCY cycles after the error block, one stage behind
  // stage 1, so the counted lanes of stage 1 wait one cycle for it. Its
  // three stages then end beside stage 5.
  logic [ LANES-1:0]                         pred_mask_r;
  logic                                      pred_valid_r;
  logic [ LANES-1:0][PSUM_W-1:0]             pred_sum_r;
  logic [ LANES-1:0][PSUM_W-1:0]             pred_carry_r;
  logic [       1:0][PSUM_W-1:0]             pred_half_r;
  logic [PSUM_W-1:0]                         pred_total_r;
  logic [ LANES-1:0][PSUM_W-1:0]             pred_sum_nxt;
  logic [ LANES-1:0][PSUM_W-1:0]             pred_carry_nxt;
  logic [       1:0][PSUM_W-1:0]             pred_half_nxt;
  logic [       1:0][PSUM_W-1:0]             pred_half_sum;
  logic [       1:0][PSUM_W-1:0]             pred_half_carry;
  logic [       1:0][ LANES-1:0][PSUM_W-1:0] pred_rows;
  logic [PSUM_W-1:0]                         pred_total_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_valid_r <= 1'b0;
      pred_mask_r  <= '0;
    end else begin
      pred_valid_r <= stage1.valid;
      pred_mask_r  <= stage1.checked;
    end
  end

  // Squares of the counted lanes
  // The port budget of eps leaves too little of the cycle for a multiply and
  // its carry-propagate add, so each square is registered in carry-save form
  // and the add joins the half sums of the next stage. The pair is PSUM_W
  // wide, because a narrower pair would wrap before the half sum.
  for (genvar j = 0; j < LANES; j++) begin : g_pred_square
    eps_t eps_in;

    assign eps_in = pred_mask_r[j] ? i_eps.eps[j] : '0;

    wgx_booth_mul #(
        .A_W     (EPS_W),
        .B_W     (EPS_W),
        .P_W     (PSUM_W),
        .B_SIGNED(1'b1)
    ) u_mul (
        .i_a     (eps_in),
        .i_b     (i_eps.eps[j]),
        .i_addend('0),
        .o_sum   (pred_sum_nxt[j]),
        .o_carry (pred_carry_nxt[j])
    );
  end

  // Half sums
  // The wide sums use the prefix adder, as plain adds of this width miss
  // the period.
  for (genvar h = 0; h < 2; h++) begin : g_pred_half
    for (genvar j = 0; j < LANES / 2; j++) begin : g_row
      assign pred_rows[h][2*j]   = pred_sum_r[LANES/2*h+j];
      assign pred_rows[h][2*j+1] = pred_carry_r[LANES/2*h+j];
    end

    wgx_csa_tree #(
        .ROWS (LANES),
        .WIDTH(PSUM_W)
    ) u_tree (
        .i_rows (pred_rows[h]),
        .o_sum  (pred_half_sum[h]),
        .o_carry(pred_half_carry[h])
    );

    wgx_add_fast #(
        .WIDTH(PSUM_W)
    ) u_add (
        .i_a    (pred_half_sum[h]),
        .i_b    (pred_half_carry[h]),
        .i_carry(1'b0),
        .o_sum  (pred_half_nxt[h])
    );
  end

  wgx_add_fast #(
      .WIDTH(PSUM_W)
  ) u_pred_total (
      .i_a    (pred_half_r[0]),
      .i_b    (pred_half_r[1]),
      .i_carry(1'b0),
      .o_sum  (pred_total_nxt)
  );

  // The stages are reset, because a sum left in flight by a reset would
  // reach the counter after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_sum_r   <= '0;
      pred_carry_r <= '0;
      pred_half_r  <= '0;
      pred_total_r <= '0;
    end else begin
      pred_sum_r   <= pred_sum_nxt;
      pred_carry_r <= pred_carry_nxt;
      pred_half_r  <= pred_half_nxt;
      pred_total_r <= pred_total_nxt;
    end
  end

  wgx_stats_cnt #(
      .WIDTH(WIDTH),
      .INC_W(PSUM_W),
      .LO_W (PSUM_W + 2)
  ) u_pred_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (p5_r.clear),
      .i_hold     (hold),
      .i_inc      (pred_total_r),
      .o_value    (o_pred_err),
      .o_saturated(o_pred_err_saturated)
  );

  // -------------------------------------------------------------------------
  // Measure end, unresolved slip and gate summary
  // -------------------------------------------------------------------------
  // The end is given in the cycle of the last increment, not after it, so
  // that an abort reaching the engine in that same cycle loses to it.
  assign o_meas_done = p5_r.stop && !hold;

  // The unresolved slip flag is cleared, held and set like a counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slip_unresolved <= 1'b0;
      o_gate_summary    <= '0;
    end else begin
      o_slip_unresolved <= (o_slip_unresolved && !p5_r.clear) || (p5_r.unresolved && !hold);
      o_gate_summary    <= p5_r.summary;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meas_done |=> !o_meas_done);
  blk_hdr_t [PRED_LATENCY-1:0] eps_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eps_hdr_r <= '0;
    end else begin
      eps_hdr_r <= {eps_hdr_r[PRED_LATENCY-2:0], i_err.hdr};
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eps.hdr.valid == pred_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eps.hdr == eps_hdr_r[PRED_LATENCY-1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pred_mask_r & ~i_eps.checked) == '0);

endmodule
