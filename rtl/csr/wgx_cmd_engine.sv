// ---------------------------------------------------------------------------
// wgx_cmd_engine.sv  Dispatcher slot of one engine unit
// ---------------------------------------------------------------------------

module wgx_cmd_engine
  import wgx_pkg::*;
#(
    // The capture unit handles wait_index itself and owns every gate while
    // it runs. The others own a number of gates from their start gate.
    parameter bit COUNT_GATES = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatcher
    input logic  i_arm,
    input desc_t i_desc,
    input logic  i_rise,
    input logic  i_index,
    input logic  i_abort,

    // Engine unit and its DMA client
    output eng_cmd_t                  o_cmd,
    input  eng_rsp_t                  i_rsp,
    input  logic     [AXI_ADDR_W-1:0] i_window_base,
    input  logic                      i_data_open,
    input  logic                      i_data_error,
    input  logic     [          31:0] i_data_bytes,

    // Gate context
    output eng_gate_t o_gate,

    // Record
    output logic                     o_busy,
    output logic                     o_free,
    output logic                     o_end,
    output logic                     o_unit_done,
    output logic                     o_rec_ready,
    input  logic                     i_rec_grant,
    output status_e                  o_rec_status,
    output logic    [           3:0] o_rec_flags,
    output logic    [AXI_ADDR_W-1:0] o_rec_address,
    output logic    [          31:0] o_rec_length,
    output result_t                  o_rec_result
);

  localparam int GATES_W = 16;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_RUN,
    ENG_RECORD
  } eng_state_e;

  eng_state_e                  state_r;
  desc_t                       desc_r;
  logic                        tag_r;
  logic                        arm_r;
  logic                        index_seen_r;
  logic       [   GATES_W-1:0] gates_left_r;
  logic                        gates_all_r;
  logic                        gate_own_r;
  logic                        gate_tag_r;
  logic       [AXI_ADDR_W-1:0] address_r;

  desc_head_t                  head;
  logic                        running;
  logic                        abort_seen;
  logic                        abort_pulse;
  logic                        aborting;
  logic                        unit_done;
  logic                        unit_end;
  logic                        start_ok;
  logic                        own_now;

  assign head    = desc_head_t'(desc_r[0]);
  assign running = (state_r == ENG_RUN);

  // -------------------------------------------------------------------------
  // Unit handshake
  // -------------------------------------------------------------------------
  wgx_cmd_handshake u_handshake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_arm        (i_arm),
      .i_run        (running),
      .i_cmd_arm    (arm_r),
      .i_abort      (i_abort),
      .i_unit_status(i_rsp.status),
      .i_unit_done  (i_rsp.done),
      .i_unit_flags (i_rsp.flags),
      .i_unit_result(i_rsp.result),
      .i_data_open  (i_data_open),
      .i_data_error (i_data_error),
      .i_data_bytes (i_data_bytes),
      .o_abort_seen (abort_seen),
      .o_abort_pulse(abort_pulse),
      .o_aborting   (aborting),
      .o_unit_done  (unit_done),
      .o_end        (unit_end),
      .o_status     (o_rec_status),
      .o_flags      (o_rec_flags),
      .o_length     (o_rec_length),
      .o_result     (o_rec_result)
  );

  // -------------------------------------------------------------------------
  // Gate ownership
  // -------------------------------------------------------------------------
  assign start_ok = !COUNT_GATES || !head.wait_index || index_seen_r;
  assign own_now  = running && !aborting && !abort_seen && !i_rsp.done && start_ok &&
                    (!COUNT_GATES || gates_all_r || gates_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_own_r <= 1'b0;
      gate_tag_r <= 1'b0;
    end else if (i_rise) begin
      gate_own_r <= own_now;
      gate_tag_r <= tag_r;
    end
  end

  // -------------------------------------------------------------------------
  // Command state
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ENG_IDLE;
      desc_r       <= '0;
      tag_r        <= 1'b0;
      arm_r        <= 1'b0;
      index_seen_r <= 1'b0;
      gates_left_r <= '0;
      gates_all_r  <= 1'b0;
      address_r    <= '0;
    end else begin
      arm_r <= 1'b0;

      case (state_r)
        ENG_IDLE: begin
          if (i_arm) begin
            desc_r       <= i_desc;
            tag_r        <= !tag_r;
            index_seen_r <= 1'b0;
            gates_left_r <= i_desc[2][GATES_W-1:0];
            gates_all_r  <= (i_desc[2][GATES_W-1:0] == '0);
            address_r    <= i_window_base + AXI_ADDR_W'({i_desc[4][31:8], 8'h00});
            state_r      <= ENG_RUN;
            arm_r        <= 1'b1;
          end
        end

        ENG_RUN: begin
          index_seen_r <= index_seen_r || i_index;
          if (i_rise && own_now && gates_left_r != '0) begin
            gates_left_r <= gates_left_r - 1'b1;
          end
          if (i_rsp.done) begin
            state_r <= ENG_RECORD;
          end
        end

        ENG_RECORD: begin
          if (i_rec_grant) begin
            state_r <= ENG_IDLE;
          end
        end

        default: state_r <= ENG_IDLE;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  always_comb begin
    o_cmd       = '0;
    o_cmd.arm   = arm_r;
    o_cmd.abort = abort_pulse;
    o_cmd.tag   = tag_r;
    o_cmd.desc  = desc_r;
  end

  assign o_gate.own    = gate_own_r;
  assign o_gate.tag    = gate_tag_r;

  assign o_end         = unit_end;
  assign o_unit_done   = unit_done;
  assign o_busy        = (state_r != ENG_IDLE);
  assign o_free        = (state_r == ENG_IDLE);
  assign o_rec_ready   = (state_r == ENG_RECORD);
  assign o_rec_address = address_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> state_r == ENG_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_grant |-> state_r == ENG_RECORD);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd.abort |-> !o_cmd.arm);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd.abort |=> !o_cmd.abort);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp.done |-> running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd.arm |-> running);

endmodule
