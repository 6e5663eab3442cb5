// ---------------------------------------------------------------------------
// wgx_timing_nco.sv  T-instant generator for eight samples a cycle
// ---------------------------------------------------------------------------

module wgx_timing_nco
  import wgx_pkg::*;
#(
    parameter int OSEL_W  = 4,
    parameter int OLEAD   = 2,
    parameter int OWINDOW = 14,
    parameter int INDEX_W = 16
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_fire,
    input  logic                                   i_gate,
    input  logic                                   i_start,
    input  logic        [ STEP_W-1:0]              i_step,
    input  logic signed [ STEP_W-1:0]              i_integrator,
    input  logic signed [PHASE_W-1:0]              i_correction,
    input  logic                                   i_fit_move,
    input  logic signed [PHASE_W-1:0]              i_offset,
    output logic                                   o_valid,
    output logic                                   o_gate,
    output logic                                   o_start,
    output logic                                   o_stop,
    output logic        [COUNT_W-1:0]              o_count,
    output logic        [  LANES-1:0][  LANES-1:0] o_base_hot,
    output logic        [  LANES-1:0][  LANES-1:0] o_base_ahead,
    output logic        [  LANES-1:0][   MU_W-1:0] o_mu,
    output logic        [  LANES-1:0][OWINDOW-1:0] o_offs_hot,
    output logic        [  LANES-1:0][   MU_W-1:0] o_offs_mu,
    output logic        [INDEX_W-1:0]              o_index,
    output logic        [INDEX_W-1:0]              o_index_next,
    output logic                                   o_skip,
    output logic signed [PHASE_W-1:0]              o_phase,
    output logic signed [PHASE_W+1:0]              o_multiple,
    output logic        [ STEP_W-1:0]              o_period,
    output logic                                   o_open
);

  // Phases are Q6.28 in input samples from the first sample of the block.
  // The step is clamped to 1.0 .. 3.0 samples so that nine candidates always
  // reach 8.0 and every multiple stays inside the phase range.

  localparam int FRAC_W = STEP_FRAC_W;
  localparam int CAND_W = PHASE_W + 2;
  localparam int MULT = LANES + 1;
  localparam int MU_LSB = FRAC_W - MU_W;

  localparam logic [STEP_W-1:0] STEP_MIN = STEP_W'(1) << FRAC_W;
  localparam logic [STEP_W-1:0] STEP_MAX = STEP_W'(3) << FRAC_W;
  localparam logic signed [CAND_W-1:0] BLOCK_SPAN = CAND_W'(LANES) << FRAC_W;
  localparam logic signed [CAND_W-1:0] OFFS_LEAD = CAND_W'(OLEAD) << FRAC_W;

  logic signed [ STEP_W+1:0] period_sum;
  logic        [ STEP_W-1:0] period_r;
  logic signed [ CAND_W-1:0] multiple_r   [ MULT];
  logic signed [ CAND_W-1:0] reach_r      [ MULT];
  logic signed [ CAND_W-1:0] offs_mult_r  [ MULT];
  logic signed [ CAND_W-1:0] offs_mult_nxt[ MULT];
  logic signed [PHASE_W-1:0] phase_r;
  logic        [INDEX_W-1:0] index_r;
  logic                      gate_seen_r;

  logic signed [ CAND_W-1:0] offset_lead;
  logic signed [ CAND_W-1:0] base_phase;
  logic signed [ CAND_W-1:0] correction;
  logic                      clamp;
  logic                      skip;
  logic signed [ CAND_W-1:0] past         [ MULT];
  logic signed [ CAND_W-1:0] lane_past    [LANES];
  logic signed [ CAND_W-1:0] offs_cand    [ MULT];
  logic signed [ CAND_W-1:0] offs_lane    [LANES];
  logic        [   MULT-1:0] reached;
  logic        [   MULT-1:0] first;
  logic        [COUNT_W-1:0] count;
  logic signed [PHASE_W-1:0] next_phase;
  logic                      active;
  logic        [INDEX_W-1:0] index_base;
  logic        [INDEX_W-1:0] index_step   [ MULT];
  logic        [INDEX_W-1:0] index_skip   [ MULT];
  logic        [INDEX_W-1:0] index_next;

  // -------------------------------------------------------------------------
  // Period and registered multiples
  // -------------------------------------------------------------------------
  assign period_sum = $signed({2'b00, i_step}) + (STEP_W + 2)'(i_integrator);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= STEP_MAX;
    end else if (period_sum > $signed({2'b00, STEP_MAX})) begin
      period_r <= STEP_MAX;
    end else if (period_sum < $signed({2'b00, STEP_MIN})) begin
      period_r <= STEP_MIN;
    end else begin
      period_r <= period_sum[STEP_W-1:0];
    end
  end

  // The lead is added to the offset once for all lanes, so each lane add
  // has two inputs.
  assign offset_lead = CAND_W'(i_offset) + OFFS_LEAD;

  // The loop compares each candidate with 8.0 by its sign, so the multiples
  // are also kept less 8.0. The offset multiples carry the lead of the offset
  // window, which leaves the fraction bits as they are.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MULT; i++) begin
      multiple_r[i] <= CAND_W'(i) * $signed({4'b0000, period_r});
      reach_r[i]    <= CAND_W'(i) * $signed({4'b0000, period_r}) - BLOCK_SPAN;
    end
    for (int i = 0; i < MULT; i++) begin
      offs_mult_r[i] <= offs_mult_nxt[i];
    end
  end

  for (genvar i = 0; i < MULT; i++) begin : g_offset
    wgx_add_fast #(
        .WIDTH(CAND_W)
    ) u_add (
        .i_a    (multiple_r[i]),
        .i_b    (offset_lead),
        .i_carry(1'b0),
        .o_sum  (offs_mult_nxt[i])
    );
  end

  // -------------------------------------------------------------------------
  // Candidates
  // -------------------------------------------------------------------------
  // A gate counts only from its start block, so a gate already open when
  // reset ends emits nothing.
  assign active     = i_fire && i_gate && (i_start || gate_seen_r);
  assign base_phase = i_start ? '0 : CAND_W'(phase_r);
  assign correction = i_start ? '0 : CAND_W'(i_correction);

  // Candidate i less 8.0 is P + D + i * T - 8.0, one three-input sum each.
  // Its sign tells whether the candidate reached the next block, and the
  // candidates rise with i, so the first one that did is found without a
  // priority chain.
  always_comb begin
    for (int i = 0; i < MULT; i++) begin
      past[i] = base_phase + correction + reach_r[i];
    end
    for (int i = 0; i < LANES; i++) begin
      reached[i] = !past[i][CAND_W-1];
    end
    reached[MULT-1] = 1'b1;
    first[0] = reached[0];
    for (int i = 1; i < MULT; i++) begin
      first[i] = reached[i] && !reached[i-1];
    end
  end

  // The first candidate is P + D clamped at zero. A late correction that
  // lands before the block start is taken at sample zero, and the later
  // candidates keep the full correction so no T-instant is lost or doubled.
  assign clamp = past[0] < -BLOCK_SPAN;

  // A correction of the zero-phase start that would leave P + D below zero
  // is applied as D + T instead. The candidate before the block start is
  // dropped, every lane takes the next candidate, and the block counts one
  // T-instant less, so the fit never loses part of its correction to the
  // clamp.
  assign skip  = i_fit_move && !i_start && clamp;

  always_comb begin
    for (int i = 0; i < MULT; i++) begin
      offs_cand[i] = base_phase + correction + offs_mult_r[i];
    end
    if (clamp && !skip) offs_cand[0] = offs_mult_r[0];
    for (int k = 0; k < LANES; k++) begin
      lane_past[k] = skip ? past[k+1] : past[k];
      offs_lane[k] = skip ? offs_cand[k+1] : offs_cand[k];
    end
  end

  // First candidate at or above 8.0, less 8.0
  always_comb begin
    next_phase = '0;
    count      = '0;
    for (int i = 0; i < LANES; i++) begin
      if (first[i]) begin
        next_phase = next_phase | PHASE_W'(past[i]);
        count      = count | COUNT_W'(i);
      end
    end
    if (first[LANES]) begin
      count = count | COUNT_W'(LANES);
      if (!past[LANES][CAND_W-1]) next_phase = next_phase | PHASE_W'(past[LANES]);
    end
    if (skip) count = count - 1'b1;
  end

  // -------------------------------------------------------------------------
  // Phase and T-sample index
  // -------------------------------------------------------------------------
  // A correction that arrives in a cycle without samples is added to the
  // held phase, so it is applied with the next block instead of being lost.
  // The held phase may then be negative, and the first candidate's clamp
  // takes care of it.
  assign index_base = i_start ? '0 : index_r;

  // The index after the block is picked from nine precomputed sums by the
  // same one-hot word, with the hold folded into the pick.
  always_comb begin
    index_next = active ? '0 : index_r;
    for (int i = 0; i < MULT; i++) begin
      logic [INDEX_W:0] sum;
      sum = (INDEX_W + 1)'(index_base) + (INDEX_W + 1)'(i);
      index_step[i] = sum[INDEX_W] ? '1 : sum[INDEX_W-1:0];
      index_skip[i] = i == 0 ? index_base : index_step[i] - 1'b1;
      if (first[i] && active) index_next = index_next | (skip ? index_skip[i] : index_step[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= '0;
      index_r     <= '0;
      gate_seen_r <= 1'b0;
    end else if (i_fire) begin
      gate_seen_r <= active;
      if (active) phase_r <= next_phase;
      index_r <= index_next;
    end else if (gate_seen_r) begin
      phase_r <= phase_r + i_correction;
    end
  end

  // -------------------------------------------------------------------------
  // Lane outputs
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid      <= 1'b0;
      o_gate       <= 1'b0;
      o_start      <= 1'b0;
      o_stop       <= 1'b0;
      o_count      <= '0;
      o_skip       <= 1'b0;
      o_index      <= '0;
      o_index_next <= '0;
    end else begin
      o_valid      <= i_fire;
      o_gate       <= active;
      o_start      <= active && i_start;
      o_stop       <= i_fire && !i_gate && gate_seen_r;
      o_count      <= active ? count : '0;
      o_skip       <= active && skip;
      o_index      <= index_base;
      o_index_next <= index_next;
    end
  end

  // Horner selects leave as one-hot words, which spares the interpolators a
  // decoder in front of their first multiply. The main selects also leave
  // unregistered, so the main interpolator can pick its first words in this
  // cycle.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [LANE_IDX_W-1:0] base;
      base            = clamp && !skip && k == 0 ? '0 : lane_past[k][FRAC_W+LANE_IDX_W-1:FRAC_W];
      o_base_ahead[k] = LANES'(1) << base;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic [OSEL_W-1:0] offs_sel;
      offs_sel = offs_lane[k][FRAC_W+OSEL_W-1:FRAC_W];
      o_base_hot[k] <= o_base_ahead[k];
      o_mu[k]       <= clamp && !skip && k == 0 ? '0 : lane_past[k][FRAC_W-1:MU_LSB];
      o_offs_hot[k] <= OWINDOW'(1) << offs_sel;
      o_offs_mu[k]  <= offs_lane[k][FRAC_W-1:MU_LSB];
    end
  end

  assign o_phase    = phase_r;
  assign o_multiple = multiple_r[1];
  assign o_period = period_r;
  assign o_open   = gate_seen_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active |-> count <= COUNT_W'(LANES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active |-> $onehot(first));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active && skip |-> !first[0]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fit_move |-> i_fire);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active |-> past[1] + BLOCK_SPAN >= 0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active && !reached[LANES-1] |-> !past[LANES][CAND_W-1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    period_r >= STEP_MIN && period_r <= STEP_MAX);

endmodule
