// ---------------------------------------------------------------------------
// wgx_capture_trigger.sv  Trigger events and their ring positions
// ---------------------------------------------------------------------------

module wgx_capture_trigger
  import wgx_pkg::*;
  import wgx_capture_pkg::*;
#(
    parameter int CYCLES = RING_CYCLES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Scope setup, held while a scope runs
    input logic            i_clear,
    input logic            i_record,
    input probe_e          i_probe,
    input trigger_e        i_trigger,
    input logic            i_falling,
    input sample_t         i_level,
    input logic     [31:0] i_position,

    // Probe cycle and its ring position
    input logic                     i_valid,
    input sample_t [     LANES-1:0] i_sample,
    input logic    [     LANES-1:0] i_present,
    input logic                     i_in_gate,
    input logic                     i_rise,
    input logic                     i_fall_here,
    input logic    [LANE_IDX_W-1:0] i_fall_lane,
    input logic                     i_fall_prev,
    input ptr_t                     i_ptr,

    // Checker output and its gate context
    input cblk_t     i_chk,
    input gate_ctx_t i_ctx,

    // Events of the selected trigger
    output logic                  o_event,
    output logic                  o_ok,
    output logic [   COUNT_W-1:0] o_count,
    output logic [LANE_IDX_W-1:0] o_lane,
    output ptr_t                  o_ptr
);

  localparam int GAP_W = 5;
  localparam logic [GAP_W-1:0] GAP_CLOSED = '1;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  function automatic ptr_t ring_sub(ptr_t a, ptr_t b);
    logic [PTR_W:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    if (diff[PTR_W]) begin
      diff = diff + (PTR_W + 1)'(CYCLES);
    end
    return diff[PTR_W-1:0];
  endfunction

  function automatic logic [LANE_IDX_W-1:0] lowest(logic [LANES-1:0] mask);
    logic [LANE_IDX_W-1:0] lane;
    lane = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (mask[i]) lane = LANE_IDX_W'(i);
    end
    return lane;
  endfunction

  function automatic logic [COUNT_W-1:0] ones(logic [LANES-1:0] mask);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < LANES; i++) begin
      sum = sum + COUNT_W'(mask[i]);
    end
    return sum;
  endfunction

  // -------------------------------------------------------------------------
  // Ring writes over the tap latency
  // -------------------------------------------------------------------------
  // An event of the checker output lies LAT cycles after the probe cycle
  // that carried its samples. The ring writes of those LAT cycles are
  // counted, so the event is placed that many writes back whatever the rate.
  logic               write;
  logic [LAT_MAX-1:0] history_r;
  logic [  AGE_W-1:0] window_r;
  logic [  AGE_W-1:0] age_r;
  logic [  AGE_W-1:0] latency;
  logic               leaving;
  ptr_t               base_s2_r;
  logic               base_ok_s2_r;

  assign write = i_valid && i_record;

  always_comb begin
    case (i_probe)
      PROBE_ADC: begin
        latency = AGE_W'(LAT_ADC);
        leaving = history_r[LAT_ADC-1];
      end
      PROBE_FRONTEND: begin
        latency = AGE_W'(LAT_FE);
        leaving = history_r[LAT_FE-1];
      end
      PROBE_TIMING: begin
        latency = AGE_W'(LAT_TIMING);
        leaving = history_r[LAT_TIMING-1];
      end
      PROBE_INTERP: begin
        latency = AGE_W'(LAT_INTERP);
        leaving = history_r[LAT_INTERP-1];
      end
      default: begin
        latency = '0;
        leaving = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      history_r <= '0;
      window_r  <= '0;
      age_r     <= '0;
    end else begin
      history_r <= {history_r[LAT_MAX-2:0], write};
      if (latency != '0) begin
        window_r <= window_r + AGE_W'(write) - AGE_W'(leaving);
      end
      if (i_record && age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_s2_r    <= '0;
      base_ok_s2_r <= 1'b0;
    end else begin
      base_s2_r    <= ring_sub(i_ptr, PTR_W'(window_r));
      base_ok_s2_r <= i_record && age_r >= latency;
    end
  end

  // -------------------------------------------------------------------------
  // Probe events, stage 2
  // -------------------------------------------------------------------------
  logic [     LANES-1:0] above_s2_r;
  logic [     LANES-1:0] below_s2_r;
  logic [     LANES-1:0] present_s2_r;
  logic                  valid_s2_r;
  logic                  write_s2_r;
  logic                  clear_s2_r;
  logic                  rise_s2_r;
  logic                  fall_here_s2_r;
  logic                  fall_prev_s2_r;
  logic                  fall_prev_ok_s2_r;
  logic [LANE_IDX_W-1:0] fall_lane_s2_r;
  ptr_t                  ptr_s2_r;
  ptr_t                  fall_ptr_s2_r;
  ptr_t                  gate_ptr_r;
  logic                  gate_ptr_ok_r;

  // last ring position that held a sample of a gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      gate_ptr_r    <= '0;
      gate_ptr_ok_r <= 1'b0;
    end else if (write && i_in_gate) begin
      gate_ptr_r    <= i_ptr;
      gate_ptr_ok_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_s2_r      <= '0;
      valid_s2_r        <= 1'b0;
      write_s2_r        <= 1'b0;
      clear_s2_r        <= 1'b1;
      rise_s2_r         <= 1'b0;
      fall_here_s2_r    <= 1'b0;
      fall_prev_s2_r    <= 1'b0;
      fall_prev_ok_s2_r <= 1'b0;
    end else begin
      present_s2_r      <= i_present;
      valid_s2_r        <= i_valid;
      write_s2_r        <= write;
      clear_s2_r        <= i_clear;
      rise_s2_r         <= i_rise;
      fall_here_s2_r    <= i_fall_here;
      fall_prev_s2_r    <= i_fall_prev;
      fall_prev_ok_s2_r <= gate_ptr_ok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      above_s2_r[i] <= i_sample[i] >= i_level;
      below_s2_r[i] <= i_sample[i] <= i_level;
    end
    fall_lane_s2_r <= i_fall_lane;
    ptr_s2_r       <= i_ptr;
    fall_ptr_s2_r  <= gate_ptr_r;
  end

  // -------------------------------------------------------------------------
  // Level crossings
  // -------------------------------------------------------------------------
  logic                  prev_ok_r;
  logic                  prev_above_r;
  logic                  prev_below_r;
  logic [     LANES-1:0] crossing;
  logic [     LANES-1:0] before_above;
  logic [     LANES-1:0] before_below;
  logic [LANE_IDX_W-1:0] last_lane;

  always_comb begin
    before_above = {above_s2_r[LANES-2:0], prev_above_r};
    before_below = {below_s2_r[LANES-2:0], prev_below_r};
    for (int i = 0; i < LANES; i++) begin
      if (i_falling) begin
        crossing[i] = present_s2_r[i] && below_s2_r[i] && !before_below[i];
      end else begin
        crossing[i] = present_s2_r[i] && above_s2_r[i] && !before_above[i];
      end
    end
    if (!prev_ok_r) begin
      crossing[0] = 1'b0;
    end
    last_lane = '0;
    for (int i = 0; i < LANES; i++) begin
      if (present_s2_r[i]) last_lane = LANE_IDX_W'(i);
    end
  end

  // sample before the next probe cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_s2_r) begin
      prev_ok_r    <= 1'b0;
      prev_above_r <= 1'b0;
      prev_below_r <= 1'b0;
    end else if (valid_s2_r && present_s2_r[0]) begin
      prev_ok_r    <= 1'b1;
      prev_above_r <= above_s2_r[last_lane];
      prev_below_r <= below_s2_r[last_lane];
    end
  end

  // -------------------------------------------------------------------------
  // Checker events, stage 1
  // -------------------------------------------------------------------------
  logic             c1_valid_r;
  logic             c1_first_r;
  logic             c1_close_r;
  logic [LANES-1:0] c1_checked_r;
  logic [LANES-1:0] c1_error_r;
  logic [LANES-1:0] c1_data_r;
  logic             c1_sync_r;
  logic [     31:0] c1_position_r;
  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c1_first_r <= 1'b0;
      c1_close_r <= 1'b0;
      c1_sync_r  <= 1'b0;
      gap_r      <= '0;
    end else begin
      c1_valid_r <= i_chk.hdr.valid;
      c1_first_r <= i_chk.hdr.first;
      c1_close_r <= i_chk.hdr.last || i_chk.lock_loss;
      c1_sync_r  <= i_chk.sync_found;
      if (i_chk.hdr.valid && i_chk.hdr.first) begin
        gap_r <= i_ctx.setup.event_gap;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c1_checked_r  <= i_chk.checked;
    c1_error_r    <= i_chk.error & i_chk.checked;
    c1_data_r     <= i_chk.data;
    c1_position_r <= i_chk.position;
  end

  // -------------------------------------------------------------------------
  // Checker events, stage 2
  // -------------------------------------------------------------------------
  // run_r counts the correct checked bits since the last error, and an event
  // is open while it is below event_gap. GAP_CLOSED stands for no event.
  logic [     GAP_W-1:0] run_r;
  logic [     GAP_W-1:0] run_start;
  logic [     GAP_W-1:0] run_after;
  logic [       GAP_W:0] run_sum;
  logic                  any_error;
  logic                  c2_valid_r;
  logic [     LANES-1:0] c2_checked_r;
  logic [     LANES-1:0] c2_error_r;
  logic [     GAP_W-1:0] c2_run_r;
  logic [     GAP_W-1:0] c2_gap_r;
  logic                  c2_sync_r;
  logic [LANE_IDX_W-1:0] c2_sync_lane_r;
  logic [          16:0] c2_distance_low_r;
  logic [          15:0] c2_distance_high_r;

  always_comb begin
    run_start = c1_first_r ? GAP_CLOSED : run_r;
    any_error = c1_error_r != '0;
    run_after = '0;
    for (int i = 0; i < LANES; i++) begin
      if (c1_error_r[i]) begin
        run_after = '0;
      end else if (c1_checked_r[i]) begin
        run_after = run_after + 1'b1;
      end
    end
    run_sum = {1'b0, run_start} + (GAP_W + 1)'(ones(c1_checked_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      run_r <= GAP_CLOSED;
    end else if (c1_valid_r) begin
      if (c1_close_r) begin
        run_r <= GAP_CLOSED;
      end else if (any_error) begin
        run_r <= run_after;
      end else if (run_sum[GAP_W]) begin
        run_r <= GAP_CLOSED;
      end else begin
        run_r <= run_sum[GAP_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
      c2_sync_r  <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid_r;
      c2_sync_r  <= c1_valid_r && c1_sync_r && c1_data_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_checked_r       <= c1_checked_r;
    c2_error_r         <= c1_error_r;
    c2_run_r           <= run_start;
    c2_gap_r           <= gap_r;
    c2_sync_lane_r     <= lowest(c1_data_r);
    c2_distance_low_r  <= {1'b0, i_position[15:0]} - {1'b0, c1_position_r[15:0]};
    c2_distance_high_r <= i_position[31:16] - c1_position_r[31:16];
  end

  // -------------------------------------------------------------------------
  // Checker events, stage 3 (combinational)
  // -------------------------------------------------------------------------
  logic [      LANES-1:0] event_start;
  logic [        GAP_W:0] run_lane;
  logic                   error_seen;
  logic                   position_hit;
  logic                   position_high_zero;
  logic                   chk_event;
  logic [    COUNT_W-1:0] chk_count;
  logic [ LANE_IDX_W-1:0] chk_lane;
  logic [ERR_LATENCY-1:0] delay_event_r;
  logic [    COUNT_W-1:0] delay_count_r      [ERR_LATENCY];
  logic [ LANE_IDX_W-1:0] delay_lane_r       [ERR_LATENCY];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      error_seen = 1'b0;
      run_lane   = '0;
      for (int k = i - 1; k >= 0; k--) begin
        if (!error_seen) begin
          if (c2_error_r[k]) begin
            error_seen = 1'b1;
          end else if (c2_checked_r[k]) begin
            run_lane = run_lane + 1'b1;
          end
        end
      end
      if (!error_seen) begin
        run_lane = run_lane + {1'b0, c2_run_r};
      end
      event_start[i] = c2_valid_r && c2_error_r[i] && run_lane >= {1'b0, c2_gap_r};
    end
  end

  // The distance is taken in two halves, and the borrow of the low half is
  // applied in the compare, to keep the subtraction within the clock.
  assign position_high_zero = c2_distance_low_r[16] ? c2_distance_high_r == 16'd1 :
      c2_distance_high_r == 16'd0;
  assign position_hit = c2_valid_r && position_high_zero &&
                        c2_distance_low_r[15:LANE_IDX_W] == '0 &&
                        c2_checked_r[c2_distance_low_r[LANE_IDX_W-1:0]];

  always_comb begin
    case (i_trigger)
      TRIG_SYNC: begin
        chk_event = c2_sync_r;
        chk_count = COUNT_W'(1);
        chk_lane  = c2_sync_lane_r;
      end
      TRIG_POSITION: begin
        chk_event = position_hit;
        chk_count = COUNT_W'(1);
        chk_lane  = c2_distance_low_r[LANE_IDX_W-1:0];
      end
      default: begin
        chk_event = event_start != '0;
        chk_count = ones(event_start);
        chk_lane  = lowest(event_start);
      end
    endcase
  end

  // The error probe shows a block ERR_LATENCY cycles after the checker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_event_r <= '0;
    end else begin
      delay_event_r <= {delay_event_r[ERR_LATENCY-2:0], chk_event};
    end
  end

  always_ff @(posedge i_clk) begin
    delay_count_r[0] <= chk_count;
    delay_lane_r[0]  <= chk_lane;
    for (int k = 1; k < ERR_LATENCY; k++) begin
      delay_count_r[k] <= delay_count_r[k-1];
      delay_lane_r[k]  <= delay_lane_r[k-1];
    end
  end

  // -------------------------------------------------------------------------
  // Event of the selected trigger
  // -------------------------------------------------------------------------
  logic                  event_nxt;
  logic                  ok_nxt;
  logic [   COUNT_W-1:0] count_nxt;
  logic [LANE_IDX_W-1:0] lane_nxt;
  ptr_t                  ptr_nxt;

  always_comb begin
    event_nxt = 1'b0;
    ok_nxt    = 1'b0;
    count_nxt = COUNT_W'(1);
    lane_nxt  = '0;
    ptr_nxt   = ptr_s2_r;
    case (i_trigger)
      TRIG_RISE: begin
        event_nxt = rise_s2_r;
        ok_nxt    = write_s2_r;
      end
      TRIG_FALL: begin
        event_nxt = fall_here_s2_r || fall_prev_s2_r;
        if (fall_here_s2_r) begin
          ok_nxt   = write_s2_r;
          lane_nxt = fall_lane_s2_r;
        end else begin
          ok_nxt   = fall_prev_ok_s2_r;
          lane_nxt = LANE_IDX_W'(LANES - 1);
          ptr_nxt  = fall_ptr_s2_r;
        end
      end
      TRIG_LEVEL: begin
        event_nxt = valid_s2_r && crossing != '0;
        ok_nxt    = write_s2_r;
        count_nxt = ones(crossing);
        lane_nxt  = lowest(crossing);
      end
      default: begin
        ptr_nxt = base_s2_r;
        ok_nxt  = base_ok_s2_r;
        if (i_probe == PROBE_ERROR) begin
          event_nxt = delay_event_r[ERR_LATENCY-1];
          count_nxt = delay_count_r[ERR_LATENCY-1];
          lane_nxt  = delay_lane_r[ERR_LATENCY-1];
        end else begin
          event_nxt = chk_event;
          count_nxt = chk_count;
          lane_nxt  = chk_lane;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event <= 1'b0;
      o_ok    <= 1'b0;
      o_count <= '0;
      o_lane  <= '0;
      o_ptr   <= '0;
    end else begin
      o_event <= event_nxt;
      o_ok    <= ok_nxt;
      o_count <= count_nxt;
      o_lane  <= lane_nxt;
      o_ptr   <= ptr_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_r <= AGE_W'(LAT_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event |-> o_count != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ptr < PTR_W'(CYCLES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ptr < PTR_W'(CYCLES));

endmodule
