// ---------------------------------------------------------------------------
// wgx_stats_event.sv  Statistics counts, squares and error event chains
// ---------------------------------------------------------------------------

module wgx_stats_event
  import wgx_pkg::*;
  import wgx_stats_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  p1_t  i_stage,
    output p3_t  o_stage
);

  // -------------------------------------------------------------------------
  // Stage 2: counts, squares and event chains
  // -------------------------------------------------------------------------
  p2_t                        p2_nxt;
  p2_t                        p2_r;
  logic [LANES-1:0][SQ_W-1:0] energy_sq;
  logic [LANES-1:0][SQ_W-1:0] mse_sq;

  // Squares of the checked lanes
  // An unchecked lane multiplies by zero, so its square is zero.
  for (genvar j = 0; j < LANES; j++) begin : g_square
    yhat_t            energy_in;
    err_t             mse_in;
    logic  [SQ_W-1:0] energy_sum;
    logic  [SQ_W-1:0] energy_carry;
    logic  [SQ_W-1:0] mse_sum;
    logic  [SQ_W-1:0] mse_carry;

    assign energy_in = i_stage.checked[j] ? i_stage.yhat[j] : '0;
    assign mse_in    = i_stage.checked[j] ? i_stage.err[j] : '0;

    wgx_booth_mul #(
        .A_W     (YHAT_W),
        .B_W     (YHAT_W),
        .P_W     (SQ_W),
        .B_SIGNED(1'b1)
    ) u_energy_mul (
        .i_a     (energy_in),
        .i_b     (i_stage.yhat[j]),
        .i_addend('0),
        .o_sum   (energy_sum),
        .o_carry (energy_carry)
    );

    wgx_add_fast #(
        .WIDTH(SQ_W)
    ) u_energy_add (
        .i_a    (energy_sum),
        .i_b    (energy_carry),
        .i_carry(1'b0),
        .o_sum  (energy_sq[j])
    );

    wgx_booth_mul #(
        .A_W     (ERR_W),
        .B_W     (ERR_W),
        .P_W     (SQ_W),
        .B_SIGNED(1'b1)
    ) u_mse_mul (
        .i_a     (mse_in),
        .i_b     (i_stage.err[j]),
        .i_addend('0),
        .o_sum   (mse_sum),
        .o_carry (mse_carry)
    );

    wgx_add_fast #(
        .WIDTH(SQ_W)
    ) u_mse_add (
        .i_a    (mse_sum),
        .i_b    (mse_carry),
        .i_carry(1'b0),
        .o_sum  (mse_sq[j])
    );
  end

  always_comb begin
    logic [  LANES-1:0] stream;
    logic [COUNT_W-1:0] offset;
    logic [  LANES-1:0] start;
    logic [  LANES-1:0] stop;
    logic               seen;
    logic [COUNT_W-1:0] prev;
    logic [COUNT_W-1:0] begin_lane;
    logic [COUNT_W-1:0] first_err;
    logic [COUNT_W-1:0] last_err;
    logic [COUNT_W-1:0] last_start;
    logic [COUNT_W-1:0] length;

    p2_nxt            = '0;
    p2_nxt.valid      = i_stage.valid;
    p2_nxt.first      = i_stage.first;
    p2_nxt.clear      = i_stage.clear;
    p2_nxt.counting   = i_stage.counting;
    p2_nxt.stop       = i_stage.stop;
    p2_nxt.gate       = i_stage.gate;
    p2_nxt.sync_miss  = i_stage.sync_miss;
    p2_nxt.lock_loss  = i_stage.lock_loss;
    p2_nxt.slip       = i_stage.slip;
    p2_nxt.slip_net   = i_stage.slip_net;
    p2_nxt.unresolved = i_stage.unresolved;
    p2_nxt.close      = i_stage.close;
    p2_nxt.event_gap  = i_stage.event_gap;
    p2_nxt.summary    = i_stage.summary;

    for (int j = 0; j < LANES; j++) begin
      p2_nxt.bits    = p2_nxt.bits + COUNT_W'(i_stage.data[j]);
      p2_nxt.checked = p2_nxt.checked + COUNT_W'(i_stage.checked[j]);
      p2_nxt.errors  = p2_nxt.errors + COUNT_W'(i_stage.error[j]);
    end
    p2_nxt.energy = energy_sq;
    p2_nxt.mse    = mse_sq;

    // checked lanes form one run, taken here from lane 0
    offset = COUNT_W'(LANES);
    for (int j = LANES - 1; j >= 0; j--) begin
      if (i_stage.checked[j]) begin
        offset = COUNT_W'(j);
      end
    end
    stream     = i_stage.error >> offset;

    // chains of errors closer than event_gap correct bits
    start      = '0;
    stop       = '0;
    seen       = 1'b0;
    prev       = '0;
    first_err  = '0;
    last_err   = '0;
    last_start = '0;
    for (int j = 0; j < LANES; j++) begin
      if (stream[j]) begin
        if (!seen) begin
          first_err = COUNT_W'(j);
          start[j]  = 1'b1;
        end else if (GAP_W'(COUNT_W'(j) - prev - COUNT_W'(1)) >= i_stage.event_gap) begin
          start[j] = 1'b1;
          stop[prev[2:0]] = 1'b1;
        end
        if (start[j]) begin
          last_start = COUNT_W'(j);
        end
        seen     = 1'b1;
        prev     = COUNT_W'(j);
        last_err = COUNT_W'(j);
      end
    end
    if (seen) begin
      stop[last_err[2:0]] = 1'b1;
    end

    p2_nxt.any_err   = seen;
    p2_nxt.lead      = seen ? first_err : p2_nxt.checked;
    p2_nxt.trail     = p2_nxt.checked - last_err - COUNT_W'(1);
    p2_nxt.first_end = last_err;
    for (int j = LANES - 1; j >= 0; j--) begin
      if (stop[j]) begin
        p2_nxt.first_end = COUNT_W'(j);
      end
    end
    p2_nxt.single    = p2_nxt.first_end == last_err;
    p2_nxt.first_len = p2_nxt.first_end - first_err + COUNT_W'(1);
    p2_nxt.last_len  = last_err - last_start + COUNT_W'(1);

    begin_lane = '0;
    for (int j = 0; j < LANES; j++) begin
      if (start[j]) begin
        begin_lane = COUNT_W'(j);
      end
      length = COUNT_W'(j) - begin_lane + COUNT_W'(1);
      if (stop[j] && (begin_lane != first_err) && (COUNT_W'(j) != last_err)) begin
        p2_nxt.middle[3'(length-COUNT_W'(1))] = p2_nxt.middle[3'(length-COUNT_W'(1))] + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_r <= '0;
    end else begin
      p2_r <= p2_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: event state and first energy sums
  // -------------------------------------------------------------------------
  logic             open_r;
  logic [LEN_W-1:0] length_r;
  logic [GAP_W-1:0] gap_r;
  logic             open_nxt;
  logic [LEN_W-1:0] length_nxt;
  logic [GAP_W-1:0] gap_nxt;
  p3_t              p3_nxt;
  p3_t              p3_r;

  function automatic logic [LEN_W-1:0] clamp_len(logic [6:0] value);
    return (value > 7'(LEN_MAX)) ? LEN_W'(LEN_MAX) : LEN_W'(value);
  endfunction

  function automatic logic [GAP_W-1:0] clamp_gap(logic [5:0] value);
    return (value > 6'(2 ** GAP_W - 1)) ? '1 : GAP_W'(value);
  endfunction

  always_comb begin
    logic             open_in;
    logic [LEN_W-1:0] length_in;
    logic [GAP_W-1:0] gap_in;
    logic [GAP_W-1:0] gap_sum;
    logic             joined;
    logic [LEN_W-1:0] chain_len;
    logic             ends;

    p3_nxt            = '0;
    p3_nxt.valid      = p2_r.valid;
    p3_nxt.clear      = p2_r.clear;
    p3_nxt.stop       = p2_r.stop;
    p3_nxt.bits       = p2_r.bits;
    p3_nxt.checked    = p2_r.checked;
    p3_nxt.errors     = p2_r.errors;
    p3_nxt.gate       = p2_r.gate;
    p3_nxt.sync_miss  = p2_r.sync_miss;
    p3_nxt.lock_loss  = p2_r.lock_loss;
    p3_nxt.slip       = p2_r.slip;
    p3_nxt.slip_net   = p2_r.slip_net;
    p3_nxt.unresolved = p2_r.unresolved;
    p3_nxt.middle     = p2_r.middle;
    p3_nxt.summary    = p2_r.summary;
    for (int k = 0; k < LANES / 2; k++) begin
      p3_nxt.energy[k] = SUM_W'(p2_r.energy[2*k]) + SUM_W'(p2_r.energy[2*k+1]);
      p3_nxt.mse[k]    = SUM_W'(p2_r.mse[2*k]) + SUM_W'(p2_r.mse[2*k+1]);
    end

    open_in    = !p2_r.first && open_r;
    length_in  = length_r;
    gap_in     = gap_r;
    gap_sum    = clamp_gap(6'(gap_in) + 6'(p2_r.lead));
    ends       = (5'(p2_r.trail) >= p2_r.event_gap) || p2_r.close;

    open_nxt   = open_in;
    length_nxt = length_in;
    gap_nxt    = gap_in;
    joined     = 1'b0;
    chain_len  = '0;

    if (p2_r.valid && p2_r.counting) begin
      if (!p2_r.any_err) begin
        if (open_in && ((gap_sum >= p2_r.event_gap) || p2_r.close)) begin
          p3_nxt.emit[0] = '{valid: 1'b1, length: length_in};
          open_nxt       = 1'b0;
        end
        gap_nxt = gap_sum;
      end else begin
        joined = open_in && (gap_sum < p2_r.event_gap);
        if (open_in && !joined) begin
          p3_nxt.emit[0] = '{valid: 1'b1, length: length_in};
        end
        if (joined) begin
          chain_len = clamp_len(7'(length_in) + 7'(gap_in) + 7'(p2_r.first_end) + 7'd1);
        end else begin
          chain_len = LEN_W'(p2_r.first_len);
        end
        if (!p2_r.single) begin
          p3_nxt.emit[1] = '{valid: 1'b1, length: chain_len};
          chain_len      = LEN_W'(p2_r.last_len);
        end
        if (ends) begin
          p3_nxt.emit[2] = '{valid: 1'b1, length: chain_len};
          open_nxt       = 1'b0;
        end else begin
          open_nxt   = 1'b1;
          length_nxt = chain_len;
          gap_nxt    = GAP_W'(p2_r.trail);
        end
      end
    end else if (p2_r.valid && p2_r.first) begin
      open_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= 1'b0;
      length_r <= '0;
      gap_r    <= '0;
      p3_r     <= '0;
    end else begin
      p3_r <= p3_nxt;
      if (p2_r.valid) begin
        open_r   <= open_nxt;
        length_r <= length_nxt;
        gap_r    <= gap_nxt;
      end
    end
  end

  assign o_stage = p3_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  for (genvar e = 0; e < 3; e++) begin : g_emit_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_r.emit[e].valid |-> (p3_r.emit[e].length >= LEN_W'(1)));
  end

endmodule
