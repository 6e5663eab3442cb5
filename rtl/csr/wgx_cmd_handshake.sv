// ---------------------------------------------------------------------------
// wgx_cmd_handshake.sv  Engine unit abort handshake and done capture
// ---------------------------------------------------------------------------

module wgx_cmd_handshake
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command slot
    input logic i_arm,
    input logic i_run,
    input logic i_cmd_arm,
    input logic i_abort,

    // Engine unit and its DMA client
    input status_e        i_unit_status,
    input logic           i_unit_done,
    input logic    [ 3:0] i_unit_flags,
    input result_t        i_unit_result,
    input logic           i_data_open,
    input logic           i_data_error,
    input logic    [31:0] i_data_bytes,

    // Handshake state
    output logic o_abort_seen,
    output logic o_abort_pulse,
    output logic o_aborting,
    output logic o_unit_done,
    output logic o_end,

    // Captured at done
    output status_e        o_status,
    output logic    [ 3:0] o_flags,
    output logic    [31:0] o_length,
    output result_t        o_result
);

  localparam int FLAG_BUS_ERROR = 1;

  logic           abort_wait_r;
  logic           abort_sent_r;
  logic           aborting_r;
  logic           opened_r;
  status_e        status_r;
  logic    [ 3:0] flags_r;
  logic    [31:0] length_r;
  result_t        result_r;

  logic           abort_seen;
  logic           abort_pulse;
  logic           unit_done;
  logic           bus_error;

  // The abort pulse waits for the cycle after arm and is dropped once the
  // unit reports done, so the unit never sees arm and abort together.
  assign abort_seen  = i_run && (i_abort || abort_wait_r);
  assign abort_pulse = abort_seen && !i_cmd_arm && !abort_sent_r && !i_unit_done;
  assign unit_done   = i_run && i_unit_done;
  assign bus_error   = opened_r && i_data_error;

  // -------------------------------------------------------------------------
  // Abort handshake
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_wait_r <= 1'b0;
      abort_sent_r <= 1'b0;
      aborting_r   <= 1'b0;
      opened_r     <= 1'b0;
    end else if (i_arm) begin
      abort_wait_r <= 1'b0;
      abort_sent_r <= 1'b0;
      aborting_r   <= 1'b0;
      opened_r     <= 1'b0;
    end else if (i_run) begin
      abort_wait_r <= abort_seen && !abort_pulse && !i_unit_done;
      abort_sent_r <= abort_sent_r || abort_pulse;
      aborting_r   <= aborting_r || abort_seen;
      opened_r     <= opened_r || i_data_open;
    end
  end

  // -------------------------------------------------------------------------
  // Done capture
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= ST_DONE;
      flags_r  <= '0;
      length_r <= '0;
      result_r <= '0;
    end else if (i_arm) begin
      flags_r  <= '0;
      length_r <= '0;
      result_r <= '0;
    end else if (unit_done) begin
      status_r <= (i_unit_status == ST_DONE && bus_error) ? ST_BUS_ERROR : i_unit_status;
      flags_r <= i_unit_flags;
      flags_r[FLAG_BUS_ERROR] <= i_unit_flags[FLAG_BUS_ERROR] || bus_error;
      length_r <= opened_r ? i_data_bytes : '0;
      result_r <= i_unit_result;
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign o_abort_seen  = abort_seen;
  assign o_abort_pulse = abort_pulse;
  assign o_aborting    = aborting_r;
  assign o_unit_done   = unit_done;

  // An abort is the end of the command for the record order, even though
  // its record waits for the unit.
  assign o_end         = (abort_seen && !aborting_r) || (unit_done && !aborting_r && !abort_seen);
  assign o_status      = status_r;
  assign o_flags       = flags_r;
  assign o_length      = length_r;
  assign o_result      = result_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> !i_run);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_pulse |-> !i_cmd_arm);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_pulse |=> !abort_pulse);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_sent_r |-> !abort_pulse);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_wait_r |-> aborting_r);

endmodule
