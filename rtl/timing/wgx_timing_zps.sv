// ---------------------------------------------------------------------------
// wgx_timing_zps.sv  Zero-phase start on the 2T preamble
// ---------------------------------------------------------------------------

module wgx_timing_zps
  import wgx_pkg::*;
  import wgx_timing_coef_pkg::*;
#(
    parameter int INDEX_W = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_gate,
    input  logic                       i_enable,
    input  logic        [        11:0] i_first,
    input  logic        [         7:0] i_length,
    input  logic        [        11:0] i_spacing,
    input  logic        [ COUNT_W-1:0] i_blk_count,
    input  logic        [ INDEX_W-1:0] i_blk_index,
    input  tsamp_t      [   LANES-1:0] i_sample,
    input  logic        [ INDEX_W-1:0] i_nco_index,
    input  logic        [ COUNT_W-1:0] i_nco_count,
    input  logic        [  STEP_W-1:0] i_period,
    input  logic        [  STEP_W-1:0] i_step,
    input  tgt_t        [TGT_TAPS-1:0] i_target,
    output logic                       o_busy,
    output logic                       o_load,
    output logic signed [ PHASE_W-1:0] o_load_late,
    output logic                       o_preload,
    output logic signed [  STEP_W-1:0] o_preload_late
);

  // Errors are in T with 16 fraction bits, positive when the T-instants are
  // late. The frequency estimate nu is in T per T-sample with 32 fraction
  // bits. The setup inputs hold for the whole gate. The loads leave as the
  // lateness in samples and in step units, and the loop filter negates them
  // beside its clip.

  localparam int IQ_W = 18;
  localparam int E_W = 17;
  localparam int W_W = 16;
  localparam int OFF_W = INDEX_W + 2;
  localparam int NU_W = 25;
  localparam int NU_MAX = (1 << (NU_W - 1)) - 1;
  localparam int SP_RECIP_W = 12;
  localparam int NU_FULL_W = NU_W + SP_RECIP_W + 16;
  localparam logic signed [NU_FULL_W-1:0] NU_LIMIT = NU_FULL_W'(NU_MAX);
  localparam int NU_PROD_W = W_W + SP_RECIP_W + 1;
  localparam int NU_DROP = 12 - (RECIP_W - SP_RECIP_W);
  localparam int NU_TRIM = 11;
  localparam int NU_USE_W = NU_W - NU_TRIM;
  localparam int DRIFT_DROP = 17 - NU_TRIM;
  localparam int HALF_W = INDEX_W + 3;
  localparam int SP_LZ_W = 4;
  localparam int IDX_W = $clog2(RECIP_ENTRIES);
  localparam int AHEAD = 3;
  localparam int EARLY = 2;
  localparam int WINDOWS = 2;
  localparam int LOAD_W = 13;
  localparam int T_DROP = 18;
  localparam int STEP_DROP = 18;
  localparam int STEP_TOP = STEP_FRAC_W + 2;
  localparam int PHASE_PROD_W = LOAD_W + STEP_W - T_DROP + 1;
  localparam int PRELOAD_PROD_W = NU_USE_W + STEP_TOP - STEP_DROP + 1;
  localparam int FLAG_STAGES = 2;
  localparam int TP_W = TGT_W + 2;
  localparam int TP_PROD_W = TP_W + 7;

  // The goal is half a T unless the target's own preamble phasor lies within
  // 22.5 degrees of the PR4 phase, tested as min >= tan(22.5) * max with
  // tan(22.5) taken as 53 / 128.
  localparam int TAN_NUM = 53;
  localparam int TAN_SHIFT = 7;

  localparam int NU_FRAC = 32;
  localparam int PRELOAD_DROP = NU_FRAC - NU_TRIM - STEP_DROP;
  localparam int LOAD_LIFT = T_DROP - LOAD_W;

  // The early load extrapolates with r = n / zps_spacing, formed before the
  // second error arrives. n runs from the second window's centre to the
  // middle of the blocks that only the early load corrects, nine blocks
  // after the block in which the second window completes.
  localparam int RATIO_FRAC = 8;
  localparam int RATIO_W = 11;
  localparam int RATIO_MAX = (1 << RATIO_W) - 1;
  localparam int SPAN_W = 11;
  localparam int SPAN_MAX = (1 << SPAN_W) - 1;
  localparam int RATIO_PROD_W = SPAN_W + SP_RECIP_W;
  localparam int SP_LEAD_MAX = 11;
  localparam int RATIO_FULL_W = RATIO_PROD_W + SP_LEAD_MAX;
  localparam int RATIO_DROP = 1 + SP_LEAD_MAX + SP_RECIP_W - RATIO_FRAC;
  localparam int GAIN_W = RATIO_W + 2;
  localparam int EARLY_HALF_BLOCKS = 18;
  localparam int EARLY_STAGES = 3;
  localparam int E_HIGH_W = 12;
  localparam int EARLY_PROD_W = E_HIGH_W + GAIN_W;
  localparam int EARLY_FRAC = E_HIGH_W + RATIO_FRAC;
  localparam int SHIFT_PROD_W = W_W + RATIO_W + 1;
  localparam int SHIFT_DROP = W_W + RATIO_FRAC - LOAD_W;
  localparam int PERIOD_FRAC = STEP_FRAC_W - T_DROP;
  localparam int GAIN_T_FRAC = 12;
  localparam int GAIN_T_W = 18;
  localparam int EARLY_LOAD_FRAC = E_HIGH_W + GAIN_T_FRAC;
  localparam int EARLY_LOAD_W = E_HIGH_W + GAIN_T_W;
  localparam int TURNS_W = EARLY_PROD_W - EARLY_FRAC;
  localparam int TURNS_MAX = 2;
  localparam int GAIN_PROD_W = GAIN_W + STEP_W - T_DROP + 1;
  localparam int WRAPPED_W = PHASE_W - (STEP_FRAC_W - EARLY_LOAD_FRAC);

  typedef enum logic [2:0] {
    ZPS_IDLE,
    ZPS_MEASURE,
    ZPS_NU_PRODUCT,
    ZPS_NU,
    ZPS_EXTRAPOLATE,
    ZPS_PRELOAD,
    ZPS_LOAD,
    ZPS_DONE
  } zps_state_e;

  // Lane roles in a window
  typedef struct packed {
    logic add_i;
    logic sub_i;
    logic add_q;
    logic sub_q;
  } role_t;

  // Carry-save sum
  localparam int SUM_ROWS = LANES + 2;

  typedef logic [IQ_W-1:0] sum_word_t;
  typedef sum_word_t [1:0] sum_pair_t;

  function automatic sum_word_t lane_term(input tsamp_t sample, input logic add, input logic sub);
    if (add) return IQ_W'(sample);
    if (sub) return ~IQ_W'(sample);
    return '0;
  endfunction

  function automatic sum_pair_t add_three(input sum_word_t a, input sum_word_t b,
                                          input sum_word_t c);
    sum_pair_t pair;
    pair[0] = a ^ b ^ c;
    pair[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // The count row enters last, since it waits on its own small adder.
  function automatic sum_pair_t compress(input sum_word_t [SUM_ROWS-1:0] rows);
    sum_pair_t level1_a;
    sum_pair_t level1_b;
    sum_pair_t level1_c;
    sum_pair_t level2_a;
    sum_pair_t level2_b;
    sum_pair_t level3;
    sum_pair_t level4;
    level1_a = add_three(rows[0], rows[1], rows[2]);
    level1_b = add_three(rows[3], rows[4], rows[5]);
    level1_c = add_three(rows[6], rows[7], rows[8]);
    level2_a = add_three(level1_a[0], level1_a[1], level1_b[0]);
    level2_b = add_three(level1_b[1], level1_c[0], level1_c[1]);
    level3   = add_three(level2_a[0], level2_a[1], level2_b[0]);
    level4   = add_three(level3[0], level3[1], level2_b[1]);
    return add_three(level4[0], level4[1], rows[9]);
  endfunction

  function automatic sum_word_t add_pair(input sum_pair_t pair);
    return pair[0] + pair[1];
  endfunction

  // Multiply-adds in carry-save form
  localparam int MAC_W = EARLY_LOAD_W > NU_PROD_W ? EARLY_LOAD_W : NU_PROD_W;
  localparam int MAC_PART_W = MAC_W / 3;
  localparam int MAC_HIGH_W = MAC_W - 2 * MAC_PART_W;
  localparam int NU_ROWS = SP_RECIP_W;
  localparam int EARLY_ROWS = E_HIGH_W + 1;

  typedef logic [MAC_W-1:0] mac_word_t;
  typedef mac_word_t [1:0] mac_pair_t;

  function automatic mac_pair_t mac_add_three(input mac_word_t a, input mac_word_t b,
                                              input mac_word_t c);
    mac_pair_t pair;
    pair[0] = a ^ b ^ c;
    pair[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Carry-select adder of a carry-save pair in three parts
  function automatic mac_word_t mac_add_pair(input mac_pair_t pair);
    logic [  MAC_PART_W:0] low;
    logic [  MAC_PART_W:0] middle_carry;
    logic [  MAC_PART_W:0] middle_plain;
    logic [MAC_HIGH_W-1:0] high_carry;
    logic [MAC_HIGH_W-1:0] high_plain;
    logic                  middle_out;
    low = {1'b0, pair[0][MAC_PART_W-1:0]} + {1'b0, pair[1][MAC_PART_W-1:0]};
    middle_plain = {1'b0, pair[0][2*MAC_PART_W-1:MAC_PART_W]}
                   + {1'b0, pair[1][2*MAC_PART_W-1:MAC_PART_W]};
    middle_carry = {1'b0, pair[0][2*MAC_PART_W-1:MAC_PART_W]}
                   + {1'b0, pair[1][2*MAC_PART_W-1:MAC_PART_W]} + 1'b1;
    high_plain = pair[0][MAC_W-1:2*MAC_PART_W] + pair[1][MAC_W-1:2*MAC_PART_W];
    high_carry = pair[0][MAC_W-1:2*MAC_PART_W] + pair[1][MAC_W-1:2*MAC_PART_W] + 1'b1;
    middle_out = low[MAC_PART_W] ? middle_carry[MAC_PART_W] : middle_plain[MAC_PART_W];
    return {
      middle_out ? high_carry : high_plain,
      low[MAC_PART_W] ? middle_carry[MAC_PART_W-1:0] : middle_plain[MAC_PART_W-1:0],
      low[MAC_PART_W-1:0]
    };
  endfunction

  // Drift product rows, one for each bit of the reciprocal
  function automatic mac_word_t nu_product(input logic signed [W_W-1:0] difference_value,
                                           input logic [SP_RECIP_W-1:0] recip);
    mac_word_t [NU_ROWS-1:0] rows;
    mac_pair_t level1_a;
    mac_pair_t level1_b;
    mac_pair_t level1_c;
    mac_pair_t level1_d;
    mac_pair_t level2_a;
    mac_pair_t level2_b;
    mac_pair_t level3_a;
    mac_pair_t level3_b;
    mac_pair_t level4;
    for (int j = 0; j < NU_ROWS; j++) begin
      rows[j] = recip[j] ? MAC_W'(difference_value) << j : '0;
    end
    level1_a = mac_add_three(rows[0], rows[1], rows[2]);
    level1_b = mac_add_three(rows[3], rows[4], rows[5]);
    level1_c = mac_add_three(rows[6], rows[7], rows[8]);
    level1_d = mac_add_three(rows[9], rows[10], rows[11]);
    level2_a = mac_add_three(level1_a[0], level1_a[1], level1_b[0]);
    level2_b = mac_add_three(level1_b[1], level1_c[0], level1_c[1]);
    level3_a = mac_add_three(level2_a[0], level2_a[1], level2_b[0]);
    level3_b = mac_add_three(level2_b[1], level1_d[0], level1_d[1]);
    level4   = mac_add_three(level3_a[0], level3_a[1], level3_b[0]);
    return mac_add_pair(mac_add_three(level4[0], level4[1], level3_b[1]));
  endfunction

  // Error times gain plus an addend, with a row for each error bit.
  // The sign bit's row is negated as its complement, and the one that
  // completes the negation sits in the free lowest bit of row 1.
  function automatic mac_word_t early_product(input logic signed [E_HIGH_W-1:0] error_high,
                                              input logic signed [GAIN_T_W-1:0] gain,
                                              input mac_word_t addend);
    mac_word_t [EARLY_ROWS-1:0] rows;
    mac_pair_t level1_a;
    mac_pair_t level1_b;
    mac_pair_t level1_c;
    mac_pair_t level1_d;
    mac_pair_t level2_a;
    mac_pair_t level2_b;
    mac_pair_t level2_c;
    mac_pair_t level3_a;
    mac_pair_t level3_b;
    mac_pair_t level4;
    for (int j = 0; j < E_HIGH_W - 1; j++) begin
      rows[j] = error_high[j] ? MAC_W'(gain) << j : '0;
    end
    rows[E_HIGH_W-1] = error_high[E_HIGH_W-1] ? ~(MAC_W'(gain) << (E_HIGH_W - 1)) : '0;
    rows[1][0] = error_high[E_HIGH_W-1];
    rows[E_HIGH_W] = addend;
    level1_a = mac_add_three(rows[0], rows[1], rows[2]);
    level1_b = mac_add_three(rows[3], rows[4], rows[5]);
    level1_c = mac_add_three(rows[6], rows[7], rows[8]);
    level1_d = mac_add_three(rows[9], rows[10], rows[11]);
    level2_a = mac_add_three(level1_a[0], level1_a[1], level1_b[0]);
    level2_b = mac_add_three(level1_b[1], level1_c[0], level1_c[1]);
    level2_c = mac_add_three(level1_d[0], level1_d[1], rows[12]);
    level3_a = mac_add_three(level2_a[0], level2_a[1], level2_b[0]);
    level3_b = mac_add_three(level2_b[1], level2_c[0], level2_c[1]);
    level4 = mac_add_three(level3_a[0], level3_a[1], level3_b[0]);
    return mac_add_pair(mac_add_three(level4[0], level4[1], level3_b[1]));
  endfunction

  zps_state_e                                               state_r;
  logic        [       WINDOWS-1:0]                         complete_r;
  logic signed [          IQ_W-1:0]                         acc_i_r           [WINDOWS];
  logic signed [          IQ_W-1:0]                         acc_q_r           [WINDOWS];
  logic                                                     pend_r;
  logic        [               1:0]                         results_r;
  logic signed [           W_W-1:0]                         first_error_r;
  logic signed [           W_W-1:0]                         second_error_r;
  logic signed [           W_W-1:0]                         difference_r;
  logic signed [     NU_PROD_W-1:0]                         nu_product_r;
  logic signed [      NU_USE_W-1:0]                         nu_r;
  logic signed [          NU_W-1:0]                         nu_full;
  logic signed [PRELOAD_PROD_W-1:0]                         preload_product_r;
  logic signed [        HALF_W-1:0]                         elapsed_half_r;
  logic        [       COUNT_W-1:0]                         block_count_r;
  logic        [ STEP_W-T_DROP-1:0]                         period_r;
  logic signed [        LOAD_W-1:0]                         load_error_r;
  logic signed [  PHASE_PROD_W-1:0]                         load_product_r;
  logic        [        SPAN_W-1:0]                         early_half_r;
  logic        [  RATIO_PROD_W-1:0]                         ratio_product_r;
  logic        [       RATIO_W-1:0]                         ratio_r;
  logic                                                     ratio_over_r;
  logic signed [  EARLY_PROD_W-1:0]                         shift_half_r;
  logic signed [        GAIN_W-1:0]                         gain_r;
  logic signed [        LOAD_W-1:0]                         shift_r;
  logic        [  EARLY_STAGES-1:0]                         ratio_stage_r;
  logic                                                     early_ready_r;
  logic                                                     early_step_r;
  logic                                                     early_used_r;
  logic signed [      GAIN_T_W-1:0]                         gain_t_r;
  logic signed [  PHASE_PROD_W-1:0]                         shift_t_r;
  logic signed [           W_W-1:0]                         early_error_r;
  logic signed [  EARLY_LOAD_W-1:0]                         early_load_r;
  logic signed [       TURNS_W-1:0]                         turns_r;
  logic signed [           W_W-1:0]                         residual_error_r;
  logic        [         OFF_W-1:0]                         window_start_r    [WINDOWS];
  logic        [       SP_LZ_W-1:0]                         sp_lead_r;
  logic        [    SP_RECIP_W-1:0]                         sp_recip_r;
  logic        [    SP_RECIP_W-1:0]                         ratio_recip_r;
  logic signed [        HALF_W-1:0]                         half_base_r;
  logic        [               2:0]                         blend_r;
  logic signed [          TP_W-1:0]                         target_i_r;
  logic signed [          TP_W-1:0]                         target_q_r;
  logic        [          TP_W-1:0]                         target_min_r;
  logic        [          TP_W-1:0]                         target_max_r;
  logic                                                     half_r;
  logic signed [         OFF_W-1:0]                         rel_r             [WINDOWS];
  logic        [       COUNT_W-1:0]                         rel_count_r;
  role_t       [   FLAG_STAGES-1:0][WINDOWS-1:0][LANES-1:0] role_r;
  logic        [   FLAG_STAGES-1:0][WINDOWS-1:0]            last_r;

  role_t       [       WINDOWS-1:0][  LANES-1:0]            role_nxt;
  logic        [       WINDOWS-1:0]                         last_nxt;
  logic signed [          IQ_W-1:0]                         sum_i_nxt         [WINDOWS];
  logic signed [          IQ_W-1:0]                         sum_q_nxt         [WINDOWS];
  logic                                                     angle_go;
  logic signed [          IQ_W-1:0]                         issue_real;
  logic signed [          IQ_W-1:0]                         issue_imag;
  logic                                                     angle_valid;
  logic signed [           E_W-1:0]                         angle_error;
  logic        [       SP_LZ_W-1:0]                         sp_lead;
  logic        [              11:0]                         sp_norm;
  logic signed [     NU_FULL_W-1:0]                         nu_shifted;
  logic signed [           W_W-1:0]                         difference;
  logic signed [        HALF_W-1:0]                         early_half;
  logic        [  RATIO_FULL_W-1:0]                         ratio_shifted;
  logic        [       RATIO_W-1:0]                         ratio;
  logic                                                     ratio_over;
  logic signed [  SHIFT_PROD_W-1:0]                         shift_product;
  logic signed [      E_HIGH_W-1:0]                         second_high;
  logic signed [      E_HIGH_W-1:0]                         second_high_dup;
  logic signed [   STEP_W-T_DROP:0]                         period_signed;
  logic signed [  EARLY_PROD_W-1:0]                         early_round;
  logic signed [       TURNS_W-1:0]                         turns;
  logic signed [  EARLY_LOAD_W-1:0]                         early_load;
  logic signed [     WRAPPED_W-1:0]                         early_wrapped;
  logic                                                     early_go;

  // -------------------------------------------------------------------------
  // Per-gate constants
  // -------------------------------------------------------------------------
  always_comb begin
    sp_lead = SP_LZ_W'(11);
    for (int i = 0; i < 12; i++) begin
      if (i_spacing[i]) sp_lead = SP_LZ_W'(11 - i);
    end
    sp_norm = i_spacing << sp_lead;
  end

  always_ff @(posedge i_clk) begin
    window_start_r[0] <= OFF_W'(i_first);
    window_start_r[1] <= OFF_W'(i_first) + OFF_W'(i_spacing);
    half_base_r <= HALF_W'(1) - HALF_W'(i_length) - HALF_W'({window_start_r[1], 1'b0});
    sp_lead_r <= sp_lead;
    sp_recip_r <= RECIP_TABLE[sp_norm[10-:IDX_W]][RECIP_W-1-:SP_RECIP_W];
    // A copy of the reciprocal feeds the early load's ratio, so that the
    // drift multiply keeps the fan-out it was timed with.
    ratio_recip_r <= RECIP_TABLE[sp_norm[10-:IDX_W]][RECIP_W-1-:SP_RECIP_W];
    blend_r           <= 3'(i_step >= BLEND_STEP[0]) + 3'(i_step >= BLEND_STEP[1])
                         + 3'(i_step >= BLEND_STEP[2]) + 3'(i_step >= BLEND_STEP[3]);
  end

  // -------------------------------------------------------------------------
  // Phase goal from the target
  // -------------------------------------------------------------------------
  // The preamble 1100 through taps g0 to g3 gives the 1/(4T) phasor
  // I = g0 - g1 - g2 + g3, Q = g0 + g1 - g2 - g3. PR4 puts it at 45 degrees,
  // where the T-instants sit between the transitions. EPR4 puts it at
  // 90 degrees, where they sit on the transitions, half a T away.
  always_ff @(posedge i_clk) begin
    logic [TP_W-1:0] magnitude_i;
    logic [TP_W-1:0] magnitude_q;
    target_i_r <= TP_W'(i_target[0]) - TP_W'(i_target[1]) - TP_W'(i_target[2]) + TP_W'(i_target[3]);
    target_q_r <= TP_W'(i_target[0]) + TP_W'(i_target[1]) - TP_W'(i_target[2]) - TP_W'(i_target[3]);
    magnitude_i = target_i_r[TP_W-1] ? TP_W'(-target_i_r) : TP_W'(target_i_r);
    magnitude_q = target_q_r[TP_W-1] ? TP_W'(-target_q_r) : TP_W'(target_q_r);
    target_min_r <= magnitude_i < magnitude_q ? magnitude_i : magnitude_q;
    target_max_r <= magnitude_i < magnitude_q ? magnitude_q : magnitude_i;
    half_r <= (TP_PROD_W'(target_min_r) << TAN_SHIFT) < TP_PROD_W'(target_max_r) * TP_PROD_W'(TAN_NUM);
  end

  // -------------------------------------------------------------------------
  // Window roles, worked out from the NCO index ahead of the samples
  // -------------------------------------------------------------------------
  // Lane k of a block holds T-sample index + k. Its place in a window decides
  // whether it adds to or subtracts from I or Q. The roles follow the NCO
  // output through the interpolator delay, so the sums take the samples in
  // the cycle that they leave the unit.
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      rel_r[w] <= OFF_W'(i_blk_index) - window_start_r[w];
    end
  end

  // The lane count is reset with the roles, so a lane with a role always
  // lies below the count of its T-samples and the samples need no mask.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rel_count_r <= '0;
    else rel_count_r <= i_blk_count;
  end

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      last_nxt[w] = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        logic signed [OFF_W-1:0] offset;
        logic                    in_window;
        offset = rel_r[w] + OFF_W'(k);
        in_window = (k < rel_count_r) && !offset[OFF_W-1] && offset < OFF_W'(i_length);
        role_nxt[w][k].add_i = in_window && offset[1:0] == 2'd0;
        role_nxt[w][k].add_q = in_window && offset[1:0] == 2'd1;
        role_nxt[w][k].sub_i = in_window && offset[1:0] == 2'd2;
        role_nxt[w][k].sub_q = in_window && offset[1:0] == 2'd3;
        if (in_window && offset == OFF_W'(i_length) - 1'b1) last_nxt[w] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      role_r <= '0;
      last_r <= '0;
    end else begin
      role_r <= {role_r[FLAG_STAGES-2:0], role_nxt};
      last_r <= {last_r[FLAG_STAGES-2:0], last_nxt};
    end
  end

  // -------------------------------------------------------------------------
  // Window sums at 1/(4T)
  // -------------------------------------------------------------------------
  // A subtracted sample enters inverted, and the ones it lacks are added back
  // as one count. The ten rows of each sum meet in a carry-save tree ahead of
  // a single adder, because a chain of adds misses the clock.
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      sum_word_t [SUM_ROWS-1:0] rows_i;
      sum_word_t [SUM_ROWS-1:0] rows_q;
      logic      [LANE_IDX_W:0] negated_i;
      logic      [LANE_IDX_W:0] negated_q;
      negated_i = '0;
      negated_q = '0;
      for (int k = 0; k < LANES; k++) begin
        role_t role;
        role = role_r[FLAG_STAGES-1][w][k];
        rows_i[k] = lane_term(i_sample[k], role.add_i, role.sub_i);
        rows_q[k] = lane_term(i_sample[k], role.add_q, role.sub_q);
        negated_i = negated_i + (LANE_IDX_W + 1)'(role.sub_i);
        negated_q = negated_q + (LANE_IDX_W + 1)'(role.sub_q);
      end
      rows_i[LANES]   = acc_i_r[w];
      rows_q[LANES]   = acc_q_r[w];
      rows_i[LANES+1] = IQ_W'(negated_i);
      rows_q[LANES+1] = IQ_W'(negated_q);
      sum_i_nxt[w]    = add_pair(compress(rows_i));
      sum_q_nxt[w]    = add_pair(compress(rows_q));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      complete_r <= '0;
      for (int w = 0; w < WINDOWS; w++) begin
        acc_i_r[w] <= '0;
        acc_q_r[w] <= '0;
      end
    end else begin
      complete_r <= last_r[FLAG_STAGES-1];
      for (int w = 0; w < WINDOWS; w++) begin
        acc_i_r[w] <= sum_i_nxt[w];
        acc_q_r[w] <= sum_q_nxt[w];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Phase of each window, in window order
  // -------------------------------------------------------------------------
  always_comb begin
    angle_go   = 1'b0;
    issue_real = acc_i_r[0];
    issue_imag = acc_q_r[0];
    if (complete_r[0]) begin
      angle_go = 1'b1;
    end else if (complete_r[1] || pend_r) begin
      angle_go   = 1'b1;
      issue_real = acc_i_r[1];
      issue_imag = acc_q_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) pend_r <= 1'b0;
    else if (complete_r[1] && complete_r[0]) pend_r <= 1'b1;
    else if (pend_r) pend_r <= 1'b0;
  end

  wgx_timing_angle #(
      .IQ_W  (IQ_W),
      .E_W   (E_W),
      .HIGH_W(E_HIGH_W)
  ) u_angle (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (angle_go && state_r == ZPS_MEASURE),
      .i_blend         (blend_r),
      .i_half          (half_r),
      .i_i             (issue_real),
      .i_q             (issue_imag),
      .o_valid         (angle_valid),
      .o_error         (angle_error),
      .o_error_high    (second_high),
      .o_error_high_dup(second_high_dup)
  );

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  // The NCO runs free over both windows, so the harmonic bias, which
  // follows the sampling phase, is nearly the same in both and drops out of
  // the drift. Loading the first phase between the windows let the bias of
  // two different phases reach the drift instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r        <= (i_rst_n && i_enable && i_length != '0) ? ZPS_MEASURE : ZPS_DONE;
      results_r      <= '0;
      first_error_r  <= '0;
      second_error_r <= '0;
    end else if (!i_gate) begin
      state_r <= ZPS_IDLE;
    end else begin
      case (state_r)
        ZPS_MEASURE: begin
          if (angle_valid) begin
            results_r <= results_r + 1'b1;
            if (results_r == 2'd0) begin
              first_error_r <= W_W'(angle_error);
            end else begin
              second_error_r <= W_W'(angle_error);
              state_r        <= ZPS_NU_PRODUCT;
            end
          end
        end
        ZPS_NU_PRODUCT:  state_r <= ZPS_NU;
        ZPS_NU:          state_r <= ZPS_EXTRAPOLATE;
        ZPS_EXTRAPOLATE: state_r <= ZPS_PRELOAD;
        ZPS_PRELOAD:     state_r <= ZPS_LOAD;
        ZPS_LOAD:        state_r <= ZPS_DONE;
        default:         state_r <= state_r;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Arithmetic, one multiply or one wide add a stage
  // -------------------------------------------------------------------------
  // The difference of the two errors is taken as the second one arrives.
  // Its product with the reciprocal is shifted up by the spacing's leading
  // zeros a stage later, beside the clip, which keeps the multiply narrow.
  // Each stage runs every cycle on inputs that hold still while the sequence
  // waits on it. The products take the period to 2^-10 samples, the step to 2^-10, the
  // load error to 2^-13 T, the drift to 2^-21 T per T-sample and the
  // reciprocal to 12 bits, all well below what the phase and drift
  // estimates resolve, which keeps the multiplies short.
  always_ff @(posedge i_clk) begin
    period_r <= i_period[STEP_W-1:T_DROP];
  end

  assign difference = W_W'(angle_error) - first_error_r;
  assign nu_shifted = (NU_FULL_W'(nu_product_r) <<< sp_lead_r) >>> NU_DROP;

  always_comb begin
    if (nu_shifted > NU_LIMIT) nu_full = NU_W'(NU_MAX);
    else if (nu_shifted < -NU_LIMIT) nu_full = -NU_W'(NU_MAX);
    else nu_full = NU_W'(nu_shifted);
  end

  always_ff @(posedge i_clk) begin
    difference_r <= difference;
    nu_product_r <= NU_PROD_W'(nu_product(difference_r, sp_recip_r));
    nu_r <= NU_USE_W'(nu_full >>> NU_TRIM);
  end

  // The drift runs to the cycle in which the new step takes effect, AHEAD
  // blocks after the preload. The index is taken EARLY blocks before the
  // preload, so the drift and the second error are summed in the multiply
  // that forms the drift. The blocks to come are counted at the size of the
  // last block with samples, so a cycle without samples does not cut the
  // estimate short.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_count_r <= '0;
    else if (i_nco_count != '0) block_count_r <= i_nco_count;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ZPS_NU) begin
      elapsed_half_r <= HALF_W'({i_nco_index, 1'b0})
                        + HALF_W'(2 * (AHEAD + EARLY)) * HALF_W'(block_count_r) + half_base_r;
    end
    preload_product_r <= PRELOAD_PROD_W'(nu_r) * $signed({1'b0, i_step[STEP_TOP-1:STEP_DROP]});
    load_error_r <= LOAD_W'(((NU_USE_W + HALF_W)'(nu_r) * (NU_USE_W + HALF_W)'(elapsed_half_r)
                             + ((NU_USE_W + HALF_W)'(residual_error_r) <<< DRIFT_DROP))
                            >>> (DRIFT_DROP + W_W - LOAD_W));
    load_product_r <= PHASE_PROD_W'(load_error_r) * $signed({1'b0, period_r});
  end

  // -------------------------------------------------------------------------
  // Early phase load
  // -------------------------------------------------------------------------
  // The phase n T-samples past the second window's centre is
  // e2 + r (e2 - e1) = (1 + r) e2 - r e1, with r = n / zps_spacing. The gain
  // 1 + r and the shift -r e1 are formed, also times the period, before the
  // second error arrives, so a single multiply-add gives the load in samples
  // and the load lands four cycles ahead of the exact one. The whole turns
  // of T are taken off in the next cycle, so the early load moves the phase
  // by at most half a T. The exact load then adds only what the early one
  // left out, and the two end where a single exact load would. The shift in
  // T carries half a turn, so its sum with the gain product rounds to whole
  // turns by truncation.
  assign early_half = HALF_W'({i_nco_index, 1'b0})
                      + HALF_W'(EARLY_HALF_BLOCKS) * HALF_W'(block_count_r) + half_base_r;

  always_comb begin
    ratio_shifted = (RATIO_FULL_W'(ratio_product_r) << sp_lead_r) >> RATIO_DROP;
    ratio_over    = ratio_shifted > RATIO_FULL_W'(RATIO_MAX);
    ratio         = ratio_over ? RATIO_W'(RATIO_MAX) : RATIO_W'(ratio_shifted);
  end

  assign shift_product = SHIFT_PROD_W'(first_error_r) * $signed({1'b0, ratio_r});
  assign early_round = EARLY_PROD_W'(early_product(
      second_high, GAIN_T_W'(gain_r), MAC_W'(shift_half_r)
  ));
  assign turns = TURNS_W'(early_round >>> EARLY_FRAC);
  assign early_load = EARLY_LOAD_W'(early_product(
      second_high_dup,
      gain_t_r,
      MAC_W'(EARLY_LOAD_W'(shift_t_r) <<< (EARLY_LOAD_FRAC - LOAD_W - PERIOD_FRAC))
  ));

  always_ff @(posedge i_clk) begin
    if (complete_r[1]) begin
      if (early_half < 0) early_half_r <= '0;
      else if (early_half > HALF_W'(SPAN_MAX)) early_half_r <= SPAN_W'(SPAN_MAX);
      else early_half_r <= SPAN_W'(early_half);
    end
    ratio_product_r <= RATIO_PROD_W'(early_half_r) * RATIO_PROD_W'(ratio_recip_r);
    ratio_r <= ratio;
    ratio_over_r <= ratio_over;
    gain_r <= GAIN_W'(ratio) + GAIN_W'(1 << RATIO_FRAC);
    shift_r <= -LOAD_W'(shift_product >>> SHIFT_DROP);
    shift_half_r <= (EARLY_PROD_W'(shift_r) <<< (EARLY_FRAC - LOAD_W))
                    + EARLY_PROD_W'(1 << (EARLY_FRAC - 1));
    gain_t_r <= GAIN_T_W'((GAIN_PROD_W'(gain_r) * GAIN_PROD_W'(period_signed))
                          >>> (RATIO_FRAC + PERIOD_FRAC - GAIN_T_FRAC));
    shift_t_r <= PHASE_PROD_W'(shift_r) * PHASE_PROD_W'(period_signed);
    if (state_r == ZPS_MEASURE && angle_valid) begin
      early_error_r <= W_W'(early_round >>> (EARLY_FRAC - W_W)) - W_W'(1 << (W_W - 1));
      early_load_r  <= early_load;
      turns_r       <= turns;
    end
    residual_error_r <= second_error_r - (early_used_r ? early_error_r : W_W'(0));
  end

  assign period_signed = {1'b0, period_r};
  assign early_wrapped = WRAPPED_W'(early_load_r
                                    - ((EARLY_LOAD_W'(turns_r) * EARLY_LOAD_W'(period_signed))
                                       <<< (EARLY_LOAD_FRAC - PERIOD_FRAC)));

  // The early load needs the first error before the shift is formed, which
  // a spacing of a block or two would not give, r below 8, and a phase
  // within two and a half turns. The exact load then applies the whole
  // phase alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ratio_stage_r <= '0;
      early_ready_r <= 1'b0;
      early_step_r  <= 1'b0;
      early_used_r  <= 1'b0;
    end else begin
      ratio_stage_r <= {ratio_stage_r[EARLY_STAGES-2:0], complete_r[1]};
      early_step_r  <= i_gate && state_r == ZPS_MEASURE && angle_valid && results_r != '0;
      if (ratio_stage_r[EARLY_STAGES-1] && results_r != '0 && !ratio_over_r) begin
        early_ready_r <= 1'b1;
      end
      if (early_step_r) early_used_r <= early_go;
    end
  end

  assign early_go = early_ready_r && turns_r <= TURNS_W'(TURNS_MAX)
                    && turns_r >= -TURNS_W'(TURNS_MAX);

  always_comb begin
    o_load = state_r == ZPS_LOAD || (early_step_r && early_go);
    if (early_step_r) begin
      o_load_late = PHASE_W'(early_wrapped) <<< (STEP_FRAC_W - EARLY_LOAD_FRAC);
    end else begin
      o_load_late = PHASE_W'(load_product_r) <<< LOAD_LIFT;
    end
    o_preload      = state_r == ZPS_PRELOAD;
    o_preload_late = STEP_W'(preload_product_r >>> PRELOAD_DROP);
  end

  assign o_busy = state_r != ZPS_DONE && state_r != ZPS_IDLE;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid |-> results_r < 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load |-> i_gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_preload |=> !o_preload);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load |=> !o_load);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early_used_r |-> early_ready_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    early_step_r |-> state_r == ZPS_NU_PRODUCT);

  // A lane takes one role at most, which the lane terms rely on
  for (genvar w = 0; w < WINDOWS; w++) begin : g_role_check
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      role_t role;
      assign role = role_r[FLAG_STAGES-1][w][k];
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(role));
    end
  end

  // -------------------------------------------------------------------------
  // Elaboration checks
  // -------------------------------------------------------------------------
  if (SUM_ROWS != 10) begin : g_rows_check
    $error("the window sums' carry-save tree takes ten rows");
  end

  if (NU_ROWS != 12 || EARLY_ROWS != 13 || GAIN_W > GAIN_T_W) begin : g_mac_rows_check
    $error("the multiply-add trees take twelve and thirteen rows and an 18-bit gain");
  end

endmodule
