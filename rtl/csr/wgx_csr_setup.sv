// ---------------------------------------------------------------------------
// wgx_csr_setup.sv  Setup shadow, committed setup and their layout
// ---------------------------------------------------------------------------

module wgx_csr_setup
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Host write
    input  logic        i_write,
    input  logic [ 7:0] i_write_offset,
    input  logic [31:0] i_write_data,
    output logic        o_write_hit,

    // Host read
    input  logic [ 7:0] i_read_offset,
    output logic        o_read_hit,
    output logic [31:0] o_read_data,

    // Commit
    input  logic                    i_commit,
    output setup_t                  o_setup,
    output logic   [USER_LEN_W-1:0] o_shadow_user_len
);

  typedef logic [7:0] offset_t;

  // -------------------------------------------------------------------------
  // Setup register layout
  // -------------------------------------------------------------------------
  function automatic setup_t setup_reset();
    setup_t s;
    s                   = '0;
    s.dc_enable         = 1'b1;
    s.dc_shift          = 5'd12;
    s.fe_gain           = 12'd256;
    s.agc_enable        = 1'b1;
    s.agc_shift         = 5'd8;
    s.agc_target        = 10'd200;
    s.agc_cycles        = 16'd256;
    s.nco_step          = 32'h2000_0000;
    s.kp_acq            = 5'd6;
    s.ki_acq            = 5'd14;
    s.kp_trk            = 5'd6;
    s.ki_trk            = 5'd16;
    s.acq_len           = 16'd256;
    s.zps_enable        = 1'b1;
    s.fit_start         = 12'd8;
    s.fit_len           = 10'd240;
    s.gear_end          = 16'd1024;
    s.eq_taps[4]        = tap_t'(256);
    s.main_tap          = 4'd4;
    s.mu_shift          = 5'd13;
    s.target_gain       = 10'd64;
    s.custom_target[0]  = tgt_t'(64);
    s.custom_target[1]  = tgt_t'(64);
    s.custom_target[2]  = tgt_t'(-64);
    s.custom_target[3]  = tgt_t'(-64);
    s.sync_mark         = 32'h1ACF_FC1D;
    s.sync_tolerance    = 5'd3;
    s.sync_length       = 16'h0800;
    s.verify_len        = 16'd64;
    s.slip_window       = 16'h0400;
    s.slip_threshold    = 16'h0040;
    s.sync_fail_gates   = 8'd4;
    s.lock_fail_gates   = 8'd4;
    s.no_progress_gates = 8'd4;
    s.lock_fail_bits    = 32'd100000;
    s.event_gap         = 5'd4;
    s.user_len          = USER_LEN_W'(4096);
    s.default_pattern   = PAT_PRBS15;
    s.default_target    = TGT_EPR4;
    s.np_mu_shift       = 5'd8;
    return s;
  endfunction

  localparam setup_t SETUP_RESET = setup_reset();

  function automatic logic [31:0] setup_read(setup_t s, offset_t offset);
    logic [31:0] d;
    d = '0;
    case (offset)
      8'h00: begin
        d[0]    = s.dc_enable;
        d[12:8] = s.dc_shift;
      end
      8'h04: d[11:0] = s.fe_gain;
      8'h08: begin
        d[0]     = s.agc_enable;
        d[12:8]  = s.agc_shift;
        d[25:16] = s.agc_target;
      end
      8'h0C: d[15:0] = s.agc_cycles;
      8'h10: d[9:0] = s.asym;
      8'h14: d = s.nco_step;
      8'h18: begin
        d[4:0]   = s.kp_acq;
        d[12:8]  = s.ki_acq;
        d[20:16] = s.kp_trk;
        d[28:24] = s.ki_trk;
      end
      8'h1C: begin
        d[15:0] = s.acq_len;
        d[16]   = s.zps_enable;
      end
      8'h20: begin
        d[11:0]  = s.fit_start;
        d[25:16] = s.fit_len;
      end
      8'h24: begin
        d[15:0]  = s.phase_offset;
        d[17:16] = s.offset_quarter;
      end
      8'h28: d[15:0] = s.gear_end;
      8'h58: begin
        d[3:0]  = s.main_tap;
        d[12:8] = s.mu_shift;
        d[16]   = s.eq_freeze;
      end
      8'h5C: d[9:0] = s.target_gain;
      8'h70: d = s.sync_mark;
      8'h74: d[4:0] = s.sync_tolerance;
      8'h78: begin
        d[15:0]  = s.sync_start;
        d[31:16] = s.sync_length;
      end
      8'h80: d[15:0] = s.verify_len;
      8'h84: begin
        d[15:0]  = s.slip_window;
        d[31:16] = s.slip_threshold;
      end
      8'h88: begin
        d[7:0]   = s.sync_fail_gates;
        d[15:8]  = s.lock_fail_gates;
        d[23:16] = s.no_progress_gates;
      end
      8'h8C: d = s.lock_fail_bits;
      8'h90: d[4:0] = s.event_gap;
      8'h94: d[USER_LEN_W-1:0] = s.user_len;
      8'h98: begin
        d[2:0] = s.default_pattern;
        d[5:4] = s.default_target;
        d[8]   = s.default_eq_adapt;
        d[9]   = s.default_det_mode;
      end
      8'h9C: begin
        d[NP_TAP_W-1:0] = s.np_taps[0];
        d[16+:NP_TAP_W] = s.np_taps[1];
      end
      8'hA0: begin
        d[0]    = s.np_adapt;
        d[1]    = s.np_freeze;
        d[12:8] = s.np_mu_shift;
      end
      default: begin
        for (int i = 0; i < EQ_TAPS; i++) begin
          if (offset == offset_t'(32'h30 + 4 * i)) d[TAP_W-1:0] = s.eq_taps[i];
        end
        for (int i = 0; i < TGT_TAPS; i++) begin
          if (offset == offset_t'(32'h60 + 4 * i))
            d[TGT_REG_W-1:0] = s.custom_target[i][TGT_REG_W-1:0];
        end
      end
    endcase
    return d;
  endfunction

  function automatic logic setup_hit(offset_t offset);
    logic hit;
    hit = 1'b0;
    case (offset)
      8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h20, 8'h24,
      8'h28, 8'h58, 8'h5C, 8'h70, 8'h74, 8'h78, 8'h80, 8'h84, 8'h88, 8'h8C, 8'h90,
      8'h94, 8'h98, 8'h9C, 8'hA0:
      hit = 1'b1;
      default: begin
        for (int i = 0; i < EQ_TAPS; i++) begin
          if (offset == offset_t'(32'h30 + 4 * i)) hit = 1'b1;
        end
        for (int i = 0; i < TGT_TAPS; i++) begin
          if (offset == offset_t'(32'h60 + 4 * i)) hit = 1'b1;
        end
      end
    endcase
    return hit;
  endfunction

  function automatic setup_t setup_write(setup_t s, offset_t offset, logic [31:0] d);
    setup_t n;
    n = s;
    case (offset)
      8'h00: begin
        n.dc_enable = d[0];
        n.dc_shift  = d[12:8];
      end
      8'h04: n.fe_gain = d[11:0];
      8'h08: begin
        n.agc_enable = d[0];
        n.agc_shift  = d[12:8];
        n.agc_target = d[25:16];
      end
      8'h0C: n.agc_cycles = d[15:0];
      8'h10: n.asym = d[9:0];
      8'h14: n.nco_step = d;
      8'h18: begin
        n.kp_acq = d[4:0];
        n.ki_acq = d[12:8];
        n.kp_trk = d[20:16];
        n.ki_trk = d[28:24];
      end
      8'h1C: begin
        n.acq_len    = d[15:0];
        n.zps_enable = d[16];
      end
      8'h20: begin
        n.fit_start = d[11:0];
        n.fit_len   = d[25:16];
      end
      8'h24: begin
        n.phase_offset   = d[15:0];
        n.offset_quarter = d[17:16];
      end
      8'h28: n.gear_end = d[15:0];
      8'h58: begin
        n.main_tap  = d[3:0];
        n.mu_shift  = d[12:8];
        n.eq_freeze = d[16];
      end
      8'h5C: n.target_gain = d[9:0];
      8'h70: n.sync_mark = d;
      8'h74: n.sync_tolerance = d[4:0];
      8'h78: begin
        n.sync_start  = d[15:0];
        n.sync_length = d[31:16];
      end
      8'h80: n.verify_len = d[15:0];
      8'h84: begin
        n.slip_window    = d[15:0];
        n.slip_threshold = d[31:16];
      end
      8'h88: begin
        n.sync_fail_gates   = d[7:0];
        n.lock_fail_gates   = d[15:8];
        n.no_progress_gates = d[23:16];
      end
      8'h8C: n.lock_fail_bits = d;
      8'h90: n.event_gap = d[4:0];
      8'h94: n.user_len = d[USER_LEN_W-1:0];
      8'h98: begin
        n.default_pattern  = pattern_e'(d[2:0]);
        n.default_target   = target_e'(d[5:4]);
        n.default_eq_adapt = d[8];
        n.default_det_mode = det_mode_e'(d[9]);
      end
      8'h9C: begin
        n.np_taps[0] = d[NP_TAP_W-1:0];
        n.np_taps[1] = d[16+:NP_TAP_W];
      end
      8'hA0: begin
        n.np_adapt    = d[0];
        n.np_freeze   = d[1];
        n.np_mu_shift = d[12:8];
      end
      default: begin
        for (int i = 0; i < EQ_TAPS; i++) begin
          if (offset == offset_t'(32'h30 + 4 * i)) n.eq_taps[i] = d[TAP_W-1:0];
        end
        for (int i = 0; i < TGT_TAPS; i++) begin
          if (offset == offset_t'(32'h60 + 4 * i))
            n.custom_target[i] = tgt_t'($signed(d[TGT_REG_W-1:0]));
        end
      end
    endcase
    return n;
  endfunction

  // -------------------------------------------------------------------------
  // Shadow and committed setup
  // -------------------------------------------------------------------------
  setup_t shadow_r;
  setup_t setup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= SETUP_RESET;
      setup_r  <= SETUP_RESET;
    end else begin
      if (i_write) begin
        shadow_r <= setup_write(shadow_r, i_write_offset, i_write_data);
      end
      if (i_commit) begin
        setup_r <= shadow_r;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign o_write_hit       = setup_hit(i_write_offset);
  assign o_read_hit        = setup_hit(i_read_offset);
  assign o_read_data       = setup_read(shadow_r, i_read_offset);
  assign o_setup           = setup_r;
  assign o_shadow_user_len = shadow_r.user_len;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> o_write_hit);

endmodule
