// ---------------------------------------------------------------------------
// wgx_capture_probe.sv  Probe select, sample format and gate edges
// ---------------------------------------------------------------------------

module wgx_capture_probe
  import wgx_pkg::*;
  import wgx_capture_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input probe_e i_probe,

    // Taps
    input logic                      i_sample_valid,
    input adc_t          [LANES-1:0] i_sample,
    input logic                      i_read_gate,
    input fvec_t                     i_fe,
    input rblk_t                     i_rblk,
    input ablk_t                     i_align,
    input eblk_t                     i_err,
    input cblk_t                     i_chk,
    input timing_probe_t             i_timing,

    // Probe cycle
    output logic                     o_valid,
    output sample_t [     LANES-1:0] o_sample,
    output logic    [     LANES-1:0] o_present,
    output logic                     o_in_gate,
    output logic                     o_rise,
    output logic                     o_fall_here,
    output logic    [LANE_IDX_W-1:0] o_fall_lane,
    output logic                     o_fall_prev
);

  localparam int CYCLE_TAPS = 3;
  localparam int CYCLE_SLOTS = 4;
  localparam int BLOCK_TAPS = 4;
  localparam int TAP_SEL_W = 2;
  localparam logic [TAP_SEL_W-1:0] TAP_ADC = 2'd0;
  localparam logic [TAP_SEL_W-1:0] TAP_FE = 2'd1;
  localparam logic [TAP_SEL_W-1:0] TAP_TIMING = 2'd2;
  localparam logic [TAP_SEL_W-1:0] TAP_RBLK = 2'd0;
  localparam logic [TAP_SEL_W-1:0] TAP_ALIGN = 2'd1;
  localparam logic [TAP_SEL_W-1:0] TAP_ERR = 2'd2;
  localparam logic [TAP_SEL_W-1:0] TAP_CHK = 2'd3;

  // -------------------------------------------------------------------------
  // Gate state of every tap
  // -------------------------------------------------------------------------
  // Every tap is followed at all times, so a scope that starts inside a gate
  // sees no edge for it.
  logic                       adc_armed_r;
  logic     [CYCLE_SLOTS-1:0] cycle_valid;
  logic     [CYCLE_SLOTS-1:0] cycle_gate;
  logic     [ CYCLE_TAPS-1:0] cycle_in_gate_r;
  logic     [ CYCLE_TAPS-1:0] cycle_seen_r;
  logic     [CYCLE_SLOTS-1:0] cycle_rise;
  logic     [CYCLE_SLOTS-1:0] cycle_fall;
  blk_hdr_t [ BLOCK_TAPS-1:0] block_hdr;
  logic     [ BLOCK_TAPS-1:0] block_seen_r;
  logic     [ BLOCK_TAPS-1:0] block_fall_prev;

  // The fourth slot is unused, so that the 2-bit select stays in range.
  assign cycle_valid[CYCLE_SLOTS-1] = 1'b0;
  assign cycle_gate[CYCLE_SLOTS-1]  = 1'b0;
  assign cycle_rise[CYCLE_SLOTS-1]  = 1'b0;
  assign cycle_fall[CYCLE_SLOTS-1]  = 1'b0;

  assign cycle_valid[TAP_ADC]       = i_sample_valid;
  assign cycle_gate[TAP_ADC]        = i_read_gate && adc_armed_r;
  assign cycle_valid[TAP_FE]        = i_fe.valid;
  assign cycle_gate[TAP_FE]         = i_fe.gate;
  assign cycle_valid[TAP_TIMING]    = i_timing.valid;
  assign cycle_gate[TAP_TIMING]     = i_timing.valid;

  assign block_hdr[TAP_RBLK]        = i_rblk.hdr;
  assign block_hdr[TAP_ALIGN]       = i_align.hdr;
  assign block_hdr[TAP_ERR]         = i_err.hdr;
  assign block_hdr[TAP_CHK]         = i_chk.hdr;

  for (genvar k = 0; k < CYCLE_TAPS; k++) begin : g_cycle_tap
    assign cycle_rise[k] = cycle_valid[k] && cycle_gate[k] && !cycle_seen_r[k];
    assign cycle_fall[k] = cycle_in_gate_r[k] && !cycle_gate[k] && cycle_seen_r[k];
  end

  for (genvar k = 0; k < BLOCK_TAPS; k++) begin : g_block_tap
    assign block_fall_prev[k] = block_hdr[k].valid && block_hdr[k].last &&
                                block_hdr[k].count == '0 && block_seen_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adc_armed_r     <= 1'b0;
      cycle_in_gate_r <= '0;
      cycle_seen_r    <= '0;
      block_seen_r    <= '0;
    end else begin
      if (!i_read_gate) begin
        adc_armed_r <= 1'b1;
      end
      cycle_in_gate_r <= cycle_gate[CYCLE_TAPS-1:0];
      for (int k = 0; k < CYCLE_TAPS; k++) begin
        if (!cycle_gate[k]) begin
          cycle_seen_r[k] <= 1'b0;
        end else if (cycle_valid[k]) begin
          cycle_seen_r[k] <= 1'b1;
        end
      end
      for (int k = 0; k < BLOCK_TAPS; k++) begin
        if (block_hdr[k].valid && block_hdr[k].last) begin
          block_seen_r[k] <= 1'b0;
        end else if (block_hdr[k].valid && block_hdr[k].count != '0) begin
          block_seen_r[k] <= 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Probe select
  // -------------------------------------------------------------------------
  logic                      valid_nxt;
  sample_t  [     LANES-1:0] sample_nxt;
  logic     [     LANES-1:0] present_nxt;
  logic                      in_gate_nxt;
  logic                      rise_nxt;
  logic                      fall_here_nxt;
  logic     [LANE_IDX_W-1:0] fall_lane_nxt;
  logic                      fall_prev_nxt;
  blk_hdr_t                  hdr;
  logic     [     LANES-1:0] count_mask;
  logic                      block_probe;
  logic     [ TAP_SEL_W-1:0] block_tap;
  logic     [ TAP_SEL_W-1:0] cycle_tap;

  always_comb begin
    block_probe = 1'b1;
    block_tap   = TAP_RBLK;
    cycle_tap   = TAP_ADC;
    sample_nxt  = '0;
    case (i_probe)
      PROBE_ADC: begin
        block_probe = 1'b0;
        cycle_tap   = TAP_ADC;
        for (int i = 0; i < LANES; i++) sample_nxt[i] = SAMPLE_W'($signed(i_sample[i]));
      end
      PROBE_FRONTEND: begin
        block_probe = 1'b0;
        cycle_tap   = TAP_FE;
        for (int i = 0; i < LANES; i++) sample_nxt[i] = SAMPLE_W'($signed(i_fe.lane[i]));
      end
      PROBE_INTERP: begin
        block_tap = TAP_RBLK;
        for (int i = 0; i < LANES; i++) sample_nxt[i] = SAMPLE_W'($signed(i_rblk.main[i]));
      end
      PROBE_EQUAL: begin
        block_tap = TAP_ALIGN;
        for (int i = 0; i < LANES; i++) sample_nxt[i] = SAMPLE_W'($signed(i_align.y[i]));
      end
      PROBE_ERROR: begin
        block_tap = TAP_ERR;
        for (int i = 0; i < LANES; i++) sample_nxt[i] = SAMPLE_W'($signed(i_err.error[i]));
      end
      PROBE_BITS: begin
        block_tap = TAP_CHK;
        for (int i = 0; i < LANES; i++) begin
          sample_nxt[i] = {
            9'b0,
            COUNT_W'(i) < i_chk.hdr.count,
            i_chk.locked,
            i_chk.data[i],
            i_chk.checked[i],
            i_chk.error[i],
            i_chk.ref_bits[i],
            i_chk.bits[i]
          };
        end
      end
      PROBE_TIMING: begin
        block_probe   = 1'b0;
        cycle_tap     = TAP_TIMING;
        sample_nxt[0] = i_timing.phase_error;
        sample_nxt[1] = i_timing.integrator[15:0];
        sample_nxt[2] = i_timing.integrator[31:16];
        sample_nxt[3] = i_timing.nco_phase[15:0];
        sample_nxt[4] = i_timing.nco_phase[31:16];
        sample_nxt[5] = SAMPLE_W'($signed(i_timing.nco_phase[PHASE_W-1:32]));
        sample_nxt[6] = {15'b0, i_timing.acquiring};
      end
      default: begin
        block_tap = TAP_ALIGN;
        for (int i = 0; i < LANES; i++) sample_nxt[i] = SAMPLE_W'($signed(i_align.offs[i]));
      end
    endcase
  end

  // zero lanes at or past count on the repacked and offset probes
  always_comb begin
    hdr = block_hdr[block_tap];
    for (int i = 0; i < LANES; i++) begin
      count_mask[i] = COUNT_W'(i) < hdr.count;
    end
  end

  always_comb begin
    if (block_probe) begin
      valid_nxt     = hdr.valid;
      present_nxt   = hdr.valid ? count_mask : '0;
      in_gate_nxt   = hdr.valid && hdr.count != '0;
      rise_nxt      = hdr.valid && hdr.first;
      fall_here_nxt = hdr.valid && hdr.last && hdr.count != '0;
      fall_lane_nxt = LANE_IDX_W'(hdr.count - 1'b1);
      fall_prev_nxt = block_fall_prev[block_tap];
    end else begin
      valid_nxt     = cycle_valid[cycle_tap];
      present_nxt   = cycle_valid[cycle_tap] ? '1 : '0;
      in_gate_nxt   = cycle_valid[cycle_tap] && cycle_gate[cycle_tap];
      rise_nxt      = cycle_rise[cycle_tap];
      fall_here_nxt = 1'b0;
      fall_lane_nxt = LANE_IDX_W'(LANES - 1);
      fall_prev_nxt = cycle_fall[cycle_tap];
    end
  end

  // -------------------------------------------------------------------------
  // Output register
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid     <= 1'b0;
      o_present   <= '0;
      o_in_gate   <= 1'b0;
      o_rise      <= 1'b0;
      o_fall_here <= 1'b0;
      o_fall_lane <= '0;
      o_fall_prev <= 1'b0;
    end else begin
      o_valid     <= valid_nxt;
      o_present   <= present_nxt;
      o_in_gate   <= in_gate_nxt;
      o_rise      <= rise_nxt;
      o_fall_here <= fall_here_nxt;
      o_fall_lane <= fall_lane_nxt;
      o_fall_prev <= fall_prev_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      o_sample[i] <= (i_probe == PROBE_INTERP || i_probe == PROBE_OFFSET) && !count_mask[i] ?
          '0 : sample_nxt[i];
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rise |-> o_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fall_here |-> o_valid && o_in_gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fall_here && o_fall_prev));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_gate |-> o_present[0]);

endmodule
