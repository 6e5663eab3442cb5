// ---------------------------------------------------------------------------
// tb_engine_stub.sv  Engine unit stand-in for the dispatcher testbench
// ---------------------------------------------------------------------------

// Answers arm with done after a programmable delay, or when the testbench
// calls finish. An abort ends it with ABORTED after abort_delay cycles,
// unless keep_status is set, in which case it finishes as planned.
module tb_engine_stub
  import wgx_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  eng_cmd_t i_cmd,
    output eng_rsp_t o_rsp,
    output logic     o_open
);

  // Settings
  bit          manual = 1'b0;
  int          delay = 20;
  int          abort_delay = 6;
  bit          keep_status = 1'b0;
  bit          open_region = 1'b0;
  status_e     status = ST_DONE;
  logic [3:0]  flags = '0;
  result_t     result = '0;

  // Observations
  int          arms = 0;
  int          aborts = 0;
  int          dones = 0;
  int          protocol_errors = 0;
  desc_t       desc;
  logic        tag;
  longint      arm_cycle = 0;
  longint      abort_cycle = 0;
  longint      done_cycle = 0;
  longint      cycle = 0;

  bit          busy = 1'b0;
  bit          finish_req = 1'b0;
  int          left = 0;
  status_e     end_status = ST_DONE;
  logic        done_r = 1'b0;
  logic        open_r = 1'b0;

  always_comb begin
    o_rsp        = '0;
    o_rsp.busy   = busy;
    o_rsp.done   = done_r;
    o_rsp.status = end_status;
    o_rsp.flags  = done_r ? flags : '0;
    o_rsp.result = done_r ? result : '0;
  end

  assign o_open = open_r;

  task automatic finish();
    finish_req = 1'b1;
  endtask

  task automatic configure(bit set_manual, int set_delay, status_e set_status, int set_abort_delay,
                           bit set_keep_status, bit set_open_region, logic [3:0] set_flags);
    manual      = set_manual;
    delay       = set_delay;
    status      = set_status;
    abort_delay = set_abort_delay;
    keep_status = set_keep_status;
    open_region = set_open_region;
    flags       = set_flags;
  endtask

  task automatic restart(logic [31:0] result_base);
    for (int i = 0; i < RESULT_WORDS; i++) result[i] = 32'(result_base + i);
    arms   = 0;
    aborts = 0;
  endtask

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    done_r <= 1'b0;
    open_r <= 1'b0;
    if (!rst_n) begin
      busy       = 1'b0;
      finish_req = 1'b0;
    end else begin
      if (i_cmd.arm) begin
        if (busy) protocol_errors++;
        busy       = 1'b1;
        arms++;
        desc       = i_cmd.desc;
        tag        = i_cmd.tag;
        arm_cycle  = cycle;
        left       = delay;
        end_status = status;
        finish_req = 1'b0;
        open_r <= open_region;
      end else if (busy) begin
        if (i_cmd.abort) begin
          aborts++;
          abort_cycle = cycle;
          if (!keep_status) begin
            end_status = ST_ABORTED;
            left       = abort_delay;
            finish_req = 1'b0;
          end
        end
        if (finish_req || (!manual && left <= 0) || (end_status == ST_ABORTED && left <= 0)) begin
          busy       = 1'b0;
          finish_req = 1'b0;
          dones++;
          done_cycle = cycle;
          done_r <= 1'b1;
        end
        left--;
      end else if (i_cmd.abort) begin
        protocol_errors++;
      end
    end
  end

endmodule
