// ---------------------------------------------------------------------------
// wgx_cmd_check.sv  Descriptor validation pipeline
// ---------------------------------------------------------------------------

module wgx_cmd_check
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                          i_valid,
    input desc_t                         i_desc,
    input logic        [            1:0] i_channel_id,
    input logic        [ USER_LEN_W-1:0] i_user_len,
    input dma_window_t [DMA_CLIENTS-1:0] i_windows,

    output logic        o_valid,
    output desc_error_e o_cause
);

  localparam int PERIOD_MIN = 127;
  localparam int PERIOD_MAX = 2047;
  localparam int CAPTURE_MAX = 32768;
  localparam int TRIGGER_MAX = 5;
  localparam int HISTO_SOURCE_MAX = 4;
  localparam int REGION_W = 33;
  localparam int BEATS_W = REGION_W - 4;
  localparam int NEED_W = 15;

  // Region sizes in 16-byte beats
  localparam int HISTO_BEATS = 64;
  localparam int STREAM_BEATS = 2;
  localparam int PERIOD_PRBS7 = 127;
  localparam int PERIOD_PRBS9 = 511;
  localparam int PERIOD_PRBS11 = 2047;

  // -------------------------------------------------------------------------
  // Stage 0, descriptor
  // -------------------------------------------------------------------------
  localparam int CHECK_WORDS = 6;

  logic                         s0_valid_r;
  logic [CHECK_WORDS-1:0][31:0] s0_desc_r;
  logic [            1:0]       s0_channel_r;
  logic [ USER_LEN_W-1:0]       s0_user_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r    <= 1'b0;
      s0_desc_r     <= '0;
      s0_channel_r  <= '0;
      s0_user_len_r <= '0;
    end else begin
      s0_valid_r <= i_valid;
      if (i_valid) begin
        s0_desc_r     <= i_desc[CHECK_WORDS-1:0];
        s0_channel_r  <= i_channel_id;
        s0_user_len_r <= i_user_len;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1, field rules, region sums and output size
  // -------------------------------------------------------------------------
  desc_head_t                     head;
  desc_channel_t                  chan;
  opcode_e                        opcode;
  logic                           is_measure;
  logic                           is_average;
  logic                           is_scope;
  logic                           is_stream;
  logic                           is_histo;
  logic                           opcode_ok;
  logic                           channel_ok;
  logic                           pattern_ok;
  logic                           target_ok;
  logic                           period_ok;
  logic                           param_ok;
  logic                           commit_ok;
  logic                           has_region;
  logic          [          31:0] region_offset;
  logic          [          31:0] region_length;
  logic          [          31:8] window_size;
  logic          [          15:0] periods;
  logic          [           2:0] phases;
  logic          [          15:0] pre;
  logic          [          15:0] post;
  logic          [          16:0] capture_len;
  logic          [           2:0] trigger;
  logic          [           2:0] histo_source;
  logic          [          15:0] histo_gates;
  logic          [USER_LEN_W-1:0] period;
  logic          [    NEED_W-1:0] phase_samples;
  logic          [    NEED_W-1:0] result_beats;
  logic          [    NEED_W-1:0] need_beats;

  assign head   = desc_head_t'(s0_desc_r[0]);
  assign chan   = desc_channel_t'(s0_desc_r[1]);
  assign opcode = head.opcode;

  always_comb begin
    is_measure = (opcode == OP_MEASURE);
    is_average = (opcode == OP_AVERAGE);
    is_scope   = (opcode == OP_SCOPE);
    is_stream  = (opcode == OP_STREAM);
    is_histo   = (opcode == OP_HISTO);
    opcode_ok  = is_measure || is_average || is_scope || is_stream || is_histo;
    channel_ok = (head.channel == s0_channel_r);

    // rules 3 to 5
    pattern_ok = 1'b1;
    target_ok  = 1'b1;
    period_ok  = 1'b1;
    period     = s0_user_len_r;
    if (is_measure || is_average) begin
      pattern_ok = (chan.pattern <= PAT_USER);
      if (chan.pattern == PAT_USER) begin
        pattern_ok = (s0_user_len_r != '0) && (s0_user_len_r <= USER_LEN_W'(USER_BITS));
      end
      target_ok = (chan.target <= TGT_CUSTOM);
    end
    case (chan.pattern)
      PAT_PRBS7:  period = USER_LEN_W'(PERIOD_PRBS7);
      PAT_PRBS9:  period = USER_LEN_W'(PERIOD_PRBS9);
      PAT_PRBS11: period = USER_LEN_W'(PERIOD_PRBS11);
      default:    period = s0_user_len_r;
    endcase
    if (is_average) begin
      case (chan.pattern)
        PAT_PRBS7, PAT_PRBS9, PAT_PRBS11: period_ok = 1'b1;
        PAT_USER: begin
          period_ok = (s0_user_len_r >= USER_LEN_W'(PERIOD_MIN)) &&
                      (s0_user_len_r <= USER_LEN_W'(PERIOD_MAX));
        end
        default: period_ok = 1'b0;
      endcase
    end

    // rule 6
    periods      = s0_desc_r[2][15:0];
    phases       = s0_desc_r[2][18:16];
    pre          = s0_desc_r[2][15:0];
    post         = s0_desc_r[3][15:0];
    capture_len  = {1'b0, pre} + {1'b0, post};
    trigger      = s0_desc_r[1][6:4];
    histo_source = s0_desc_r[1][2:0];
    histo_gates  = s0_desc_r[2][15:0];
    param_ok     = 1'b1;
    if (is_average) begin
      param_ok = (periods != '0) && (phases == 3'd1 || phases == 3'd2 || phases == 3'd4);
    end
    if (is_scope) begin
      param_ok = (pre[2:0] == '0) && (post[2:0] == '0) && (post != '0) &&
                 (capture_len <= 17'(CAPTURE_MAX)) && (trigger <= 3'(TRIGGER_MAX));
    end
    if (is_histo) begin
      param_ok = (histo_source <= 3'(HISTO_SOURCE_MAX)) && (histo_gates != '0);
    end

    // rule 8
    commit_ok = !((is_scope || is_stream || is_histo) && head.commit_setup);

    // Output size in beats. An average writes ceil(phases * P / 4) beats of
    // averages and ceil(65 * phases / 4) beats of transition response.
    phase_samples = NEED_W'(period);
    if (phases == 3'd2) phase_samples = NEED_W'({period, 1'b0});
    if (phases == 3'd4) phase_samples = NEED_W'({period, 2'b00});
    case (phases)
      3'd2:    result_beats = NEED_W'(33);
      3'd4:    result_beats = NEED_W'(65);
      default: result_beats = NEED_W'(17);
    endcase
    need_beats = '0;
    case (opcode)
      OP_AVERAGE: need_beats = NEED_W'((phase_samples + NEED_W'(3)) >> 2) + result_beats;
      OP_SCOPE:   need_beats = NEED_W'(capture_len[16:3]);
      OP_STREAM:  need_beats = NEED_W'(STREAM_BEATS);
      OP_HISTO:   need_beats = NEED_W'(HISTO_BEATS);
      default:    need_beats = '0;
    endcase

    has_region    = is_average || is_scope || is_stream || is_histo;
    region_offset = s0_desc_r[4];
    region_length = s0_desc_r[5];
    window_size   = '0;
    case (opcode)
      OP_AVERAGE: window_size = i_windows[DMA_AVERAGE].size[31:8];
      OP_SCOPE:   window_size = i_windows[DMA_CAPTURE].size[31:8];
      OP_STREAM:  window_size = i_windows[DMA_STREAM].size[31:8];
      OP_HISTO:   window_size = i_windows[DMA_HISTO].size[31:8];
      default:    window_size = '0;
    endcase
  end

  logic                s1_valid_r;
  logic                s1_opcode_ok_r;
  logic                s1_channel_ok_r;
  logic                s1_pattern_ok_r;
  logic                s1_target_ok_r;
  logic                s1_period_ok_r;
  logic                s1_param_ok_r;
  logic                s1_commit_ok_r;
  logic                s1_has_region_r;
  logic                s1_aligned_r;
  logic                s1_to_end_r;
  logic [REGION_W-1:0] s1_offset_r;
  logic [REGION_W-1:0] s1_end_r;
  logic [REGION_W-1:0] s1_size_r;
  logic [REGION_W-1:0] s1_left_r;
  logic [ BEATS_W-1:0] s1_length_beats_r;
  logic [  NEED_W-1:0] s1_need_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r        <= 1'b0;
      s1_opcode_ok_r    <= 1'b0;
      s1_channel_ok_r   <= 1'b0;
      s1_pattern_ok_r   <= 1'b0;
      s1_target_ok_r    <= 1'b0;
      s1_period_ok_r    <= 1'b0;
      s1_param_ok_r     <= 1'b0;
      s1_commit_ok_r    <= 1'b0;
      s1_has_region_r   <= 1'b0;
      s1_aligned_r      <= 1'b0;
      s1_to_end_r       <= 1'b0;
      s1_offset_r       <= '0;
      s1_end_r          <= '0;
      s1_size_r         <= '0;
      s1_left_r         <= '0;
      s1_length_beats_r <= '0;
      s1_need_r         <= '0;
    end else begin
      s1_valid_r <= s0_valid_r;
      if (s0_valid_r) begin
        s1_opcode_ok_r    <= opcode_ok;
        s1_channel_ok_r   <= channel_ok;
        s1_pattern_ok_r   <= pattern_ok;
        s1_target_ok_r    <= target_ok;
        s1_period_ok_r    <= period_ok;
        s1_param_ok_r     <= param_ok;
        s1_commit_ok_r    <= commit_ok;
        s1_has_region_r   <= has_region;
        s1_aligned_r      <= (region_offset[7:0] == '0);
        s1_to_end_r       <= (region_length == '0);
        s1_offset_r       <= {1'b0, region_offset};
        s1_end_r          <= {1'b0, region_offset} + {1'b0, region_length};
        s1_size_r         <= {1'b0, window_size, 8'h00};
        s1_left_r         <= {1'b0, window_size, 8'h00} - {1'b0, region_offset};
        s1_length_beats_r <= BEATS_W'(region_length[31:4]);
        s1_need_r         <= need_beats;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2, region bounds and first failing rule
  // -------------------------------------------------------------------------
  logic                      region_ok;
  logic        [BEATS_W-1:0] region_beats;
  desc_error_e               cause;

  always_comb begin
    if (s1_to_end_r) begin
      region_ok    = s1_offset_r < s1_size_r;
      region_beats = s1_left_r[REGION_W-1:4];
    end else begin
      region_ok    = s1_end_r <= s1_size_r;
      region_beats = s1_length_beats_r;
    end
    region_ok = region_ok && s1_aligned_r && (region_beats >= BEATS_W'(s1_need_r));

    if (!s1_opcode_ok_r) begin
      cause = DERR_OPCODE;
    end else if (!s1_channel_ok_r) begin
      cause = DERR_CHANNEL;
    end else if (!s1_pattern_ok_r) begin
      cause = DERR_PATTERN;
    end else if (!s1_target_ok_r) begin
      cause = DERR_TARGET;
    end else if (!s1_period_ok_r) begin
      cause = DERR_PERIOD;
    end else if (!s1_param_ok_r) begin
      cause = DERR_RANGE;
    end else if (s1_has_region_r && !region_ok) begin
      cause = DERR_WINDOW;
    end else if (!s1_commit_ok_r) begin
      cause = DERR_COMMIT;
    end else begin
      cause = DERR_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_cause <= DERR_NONE;
    end else begin
      o_valid <= s1_valid_r;
      if (s1_valid_r) begin
        o_cause <= cause;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##3 o_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_valid_r && s1_to_end_r && s1_offset_r < s1_size_r |-> !s1_left_r[REGION_W-1]);

endmodule
