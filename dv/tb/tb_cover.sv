// ---------------------------------------------------------------------------
// tb_cover.sv  Functional coverage of the top-level tests
// ---------------------------------------------------------------------------

`timescale 1ns / 1ps

// Ending code of a record: opcode, status and the engine state at an abort
`define TB_END(opcode, status, state) ((opcode) * 64 + (status) * 4 + (state))

module tb_cover
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_read_gate,
    input logic i_index,

    // AXI4 write port
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [AXI_DATA_W-1:0] i_wdata,
    input logic                  i_wlast,

    // AXI4-Lite writes
    input logic                   i_axil_awvalid,
    input logic                   i_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_bvalid,
    input logic                   i_axil_bready,
    input logic [            1:0] i_axil_bresp,

    // Dispatch and DMA interconnect of wgx_dsa
    input logic                          i_abort,
    input gate_ctx_t                     i_ctx,
    input dma_window_t [DMA_CLIENTS-1:0] i_windows,
    input eng_cmd_t    [CMD_ENGINES-1:0] i_eng_cmd,
    input eng_rsp_t    [CMD_ENGINES-1:0] i_eng_rsp,
    input dma_req_t    [DMA_CLIENTS-1:0] i_dma_req,
    input logic                          i_queue_full,
    input logic                          i_ring_full,
    input logic        [           31:0] i_status,
    input rblk_t                         i_rblk,
    input yblk_t                         i_yblk
);

  // -------------------------------------------------------------------------
  // Engine state at an abort
  // -------------------------------------------------------------------------
  localparam logic [1:0] STATE_ARMED = 2'd0;
  localparam logic [1:0] STATE_GATE = 2'd1;
  localparam logic [1:0] STATE_BETWEEN = 2'd2;
  localparam logic [1:0] STATE_OUTPUT = 2'd3;

  localparam int CLIENT_OF[CMD_ENGINES] = '{DMA_AVERAGE, DMA_CAPTURE, DMA_STREAM, DMA_HISTO};

  logic [CMD_ENGINES-1:0] busy_before;
  logic [CMD_ENGINES-1:0] started;
  logic [CMD_ENGINES-1:0] index_seen;
  logic [CMD_ENGINES-1:0] writing;
  logic [            1:0] abort_state [CMD_ENGINES];
  logic                   gate_before;

  // A stream writes while its gates run, so it has no output state.
  function automatic logic [1:0] engine_state(int engine);
    if (writing[engine] && engine != ENG_STREAM) return STATE_OUTPUT;
    if (!started[engine]) return STATE_ARMED;
    return i_read_gate ? STATE_GATE : STATE_BETWEEN;
  endfunction

  // A measure, average, stream or histo starts at a gate rise after its arm,
  // and a scope at its arm, both after an index pulse when wait_index is set.
  // The rise of a STATUS busy bit also marks an arm, so that a measure is
  // followed as well as the commands of the engine units.
  always @(posedge i_clk) begin
    gate_before <= i_read_gate;
    busy_before <= i_status[CMD_ENGINES-1:0];
    for (int engine = 0; engine < CMD_ENGINES; engine++) begin
      logic wait_index;
      logic index_now;
      wait_index = i_eng_cmd[engine].desc[0][12];
      index_now  = index_seen[engine] || i_index;
      if (!i_rst_n) begin
        started[engine]    <= 1'b0;
        index_seen[engine] <= 1'b0;
        writing[engine]    <= 1'b0;
      end else if (i_eng_cmd[engine].arm || (i_status[engine] && !busy_before[engine])) begin
        started[engine]    <= engine == ENG_CAPTURE && !wait_index;
        index_seen[engine] <= 1'b0;
        writing[engine]    <= 1'b0;
      end else begin
        index_seen[engine] <= index_now;
        if (engine == ENG_CAPTURE ? (!wait_index || i_index) :
            (i_read_gate && !gate_before && (!wait_index || index_now))) begin
          started[engine] <= 1'b1;
        end
        if (i_dma_req[CLIENT_OF[engine]].valid) writing[engine] <= 1'b1;
      end
      if (i_abort && i_status[engine]) abort_state[engine] <= engine_state(engine);
    end
  end

  // -------------------------------------------------------------------------
  // Records from the AXI4 port
  // -------------------------------------------------------------------------
  logic [ AXI_ADDR_W-1:0] burst_address[$];
  logic [AXIL_ADDR_W-1:0] host_address;
  logic                   first_beat;
  logic [           31:0] record_head;
  logic [           31:0] record_flags;
  int                     end_code;
  int                     desc_cause;

  function automatic int engine_of(logic [7:0] opcode);
    case (opcode)
      OP_MEASURE, OP_AVERAGE: return ENG_PRIMARY;
      OP_SCOPE: return ENG_CAPTURE;
      OP_STREAM: return ENG_STREAM;
      default: return ENG_HISTO;
    endcase
  endfunction

  function automatic bit in_ring(logic [AXI_ADDR_W-1:0] address);
    return i_windows[DMA_RECORD].size != 0 && address >= i_windows[DMA_RECORD].base &&
        address < i_windows[DMA_RECORD].base + AXI_ADDR_W'(i_windows[DMA_RECORD].size);
  endfunction

  // -------------------------------------------------------------------------
  // Covergroups
  // -------------------------------------------------------------------------
  covergroup command_end_cg;
    command_end: coverpoint end_code {
      bins measure_done = {`TB_END(1, 0, 0)};
      bins measure_aborted_armed = {`TB_END(1, 1, 0)};
      bins measure_aborted_gate = {`TB_END(1, 1, 1)};
      bins measure_aborted_between = {`TB_END(1, 1, 2)};
      bins measure_flushed = {`TB_END(1, 2, 0)};
      bins measure_desc_error = {`TB_END(1, 3, 0)};
      bins measure_sync_fail = {`TB_END(1, 4, 0)};
      bins measure_lock_fail = {`TB_END(1, 5, 0)};
      bins average_done = {`TB_END(2, 0, 0)};
      bins average_aborted_armed = {`TB_END(2, 1, 0)};
      bins average_aborted_gate = {`TB_END(2, 1, 1)};
      bins average_aborted_between = {`TB_END(2, 1, 2)};
      bins average_aborted_output = {`TB_END(2, 1, 3)};
      bins average_flushed = {`TB_END(2, 2, 0)};
      bins average_desc_error = {`TB_END(2, 3, 0)};
      bins average_sync_fail = {`TB_END(2, 4, 0)};
      bins average_no_progress = {`TB_END(2, 6, 0)};
      bins average_bus_error = {`TB_END(2, 8, 0)};
      bins scope_done = {`TB_END(3, 0, 0)};
      bins scope_aborted_armed = {`TB_END(3, 1, 0)};
      bins scope_aborted_fill = {`TB_END(3, 1, 1), `TB_END(3, 1, 2)};
      bins scope_aborted_drain = {`TB_END(3, 1, 3)};
      bins scope_flushed = {`TB_END(3, 2, 0)};
      bins scope_desc_error = {`TB_END(3, 3, 0)};
      bins scope_bus_error = {`TB_END(3, 8, 0)};
      bins stream_done = {`TB_END(4, 0, 0)};
      bins stream_aborted_armed = {`TB_END(4, 1, 0)};
      bins stream_aborted_gate = {`TB_END(4, 1, 1)};
      bins stream_aborted_between = {`TB_END(4, 1, 2)};
      bins stream_flushed = {`TB_END(4, 2, 0)};
      bins stream_desc_error = {`TB_END(4, 3, 0)};
      bins stream_truncated = {`TB_END(4, 7, 0)};
      bins stream_bus_error = {`TB_END(4, 8, 0)};
      bins stream_overrun = {`TB_END(4, 9, 0)};
      bins histo_done = {`TB_END(5, 0, 0)};
      bins histo_aborted_armed = {`TB_END(5, 1, 0)};
      bins histo_aborted_gate = {`TB_END(5, 1, 1)};
      bins histo_aborted_between = {`TB_END(5, 1, 2)};
      bins histo_aborted_output = {`TB_END(5, 1, 3)};
      bins histo_flushed = {`TB_END(5, 2, 0)};
      bins histo_desc_error = {`TB_END(5, 3, 0)};
      bins histo_bus_error = {`TB_END(5, 8, 0)};
      bins abort_done = {`TB_END(6, 0, 0)};
      bins opcode_desc_error = {`TB_END(0, 3, 0)};
    }
  endgroup

  covergroup desc_error_cg;
    cause: coverpoint desc_cause {
      bins opcode = {1};
      bins channel = {2};
      bins pattern = {3};
      bins target = {4};
      bins period = {5};
      bins field = {6};
      bins region = {7};
      bins commit_setup = {8};
    }
  endgroup

  logic [2:0] pattern;
  logic [1:0] target;
  logic [2:0] phases;
  logic [2:0] probe;
  logic [2:0] trigger;
  logic [2:0] histo_source;
  logic       stream_source;

  covergroup primary_cg;
    pattern: coverpoint pattern {
      bins prbs7 = {0};
      bins prbs9 = {1};
      bins prbs11 = {2};
      bins prbs15 = {3};
      bins prbs23 = {4};
      bins prbs31 = {5};
      bins user = {6};
    }
    target: coverpoint target {
      bins pr4 = {0};
      bins epr4 = {1};
      bins custom = {2};
    }
    pattern_target: cross pattern, target;
  endgroup

  covergroup average_cg;
    phases: coverpoint phases {
      bins one = {1};
      bins two = {2};
      bins four = {4};
    }
  endgroup

  covergroup scope_cg;
    probe: coverpoint probe {
      bins adc = {0};
      bins frontend = {1};
      bins interpolated = {2};
      bins equalized = {3};
      bins error = {4};
      bins bits = {5};
      bins timing = {6};
      bins offset = {7};
    }
    trigger: coverpoint trigger {
      bins gate_rise = {0};
      bins gate_fall = {1};
      bins sync = {2};
      bins error_event = {3};
      bins position = {4};
      bins level = {5};
    }
    probe_trigger: cross probe, trigger;
  endgroup

  covergroup histo_cg;
    source: coverpoint histo_source {
      bins adc = {0};
      bins frontend = {1};
      bins interpolated = {2};
      bins equalized = {3};
      bins error = {4};
    }
  endgroup

  covergroup stream_cg;
    source: coverpoint stream_source {
      bins bits = {0};
      bins bits_errors = {1};
    }
  endgroup

  // Gate ends against the repacker fill and the detector window. The
  // repacker holds count samples of the last block when the gate ends, and
  // the detector decides 64 bits (eight blocks) a window, the windows going
  // round its 16 engines.
  logic [3:0] repack_fill;
  logic [2:0] window_blocks;
  logic [3:0] window_engine;
  int         gate_blocks;

  covergroup gate_end_cg;
    repack_fill: coverpoint repack_fill {bins fill[] = {[0 : 7]};}
  endgroup

  covergroup detector_end_cg;
    window_blocks: coverpoint window_blocks {bins blocks[] = {[0 : 7]};}
    window_engine: coverpoint window_engine {bins engine[] = {[0 : 15]};}
  endgroup

  // Queue and ring
  logic [2:0] full_event;

  covergroup full_cg;
    full: coverpoint full_event {
      bins queue_full = {1};
      bins queue_overflow = {2};
      bins ring_full = {3};
      bins ring_full_record_wait = {4};
    }
  endgroup

  command_end_cg  command_end_cover = new;
  desc_error_cg   desc_error_cover = new;
  primary_cg      primary_cover = new;
  average_cg      average_cover = new;
  scope_cg        scope_cover = new;
  histo_cg        histo_cover = new;
  stream_cg       stream_cover = new;
  gate_end_cg     gate_end_cover = new;
  detector_end_cg detector_end_cover = new;
  full_cg         full_cover = new;

  // -------------------------------------------------------------------------
  // Sampling
  // -------------------------------------------------------------------------
  initial first_beat = 1'b1;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_address.delete();
      first_beat  = 1'b1;
      gate_blocks = 0;
    end else begin
      // Record heads
      if (i_awvalid && i_awready) burst_address.push_back(i_awaddr);
      if (i_wvalid && i_wready && burst_address.size() != 0) begin
        if (first_beat && in_ring(burst_address[0])) begin
          logic [7:0] opcode;
          logic [7:0] status;
          logic [1:0] state;
          record_head  = i_wdata[31:0];
          record_flags = i_wdata[63:32];
          opcode       = record_head[7:0];
          status       = record_head[15:8];
          state        = status == ST_ABORTED ? abort_state[engine_of(opcode)] : 2'd0;
          if (opcode > OP_ABORT) opcode = 8'd0;
          end_code = `TB_END(int'(opcode), int'(status), int'(state));
          command_end_cover.sample();
          if (status == ST_DESC_ERROR) begin
            desc_cause = int'(record_flags[11:8]);
            desc_error_cover.sample();
          end
        end
        first_beat = i_wlast;
        if (i_wlast) void'(burst_address.pop_front());
      end

      // Setups of gates that a measure or average owns
      if (i_rblk.hdr.valid && i_rblk.hdr.first && (i_ctx.measure || i_ctx.average)) begin
        pattern = i_ctx.pattern;
        target  = i_ctx.target_sel;
        primary_cover.sample();
      end

      // Setups of commands that ran, taken as each ends
      if (i_eng_rsp[ENG_PRIMARY].done && i_eng_cmd[ENG_PRIMARY].desc[0][7:0] == OP_AVERAGE &&
          i_eng_rsp[ENG_PRIMARY].status inside {ST_DONE, ST_BUS_ERROR}) begin
        phases = i_eng_cmd[ENG_PRIMARY].desc[2][18:16];
        average_cover.sample();
      end
      if (i_eng_rsp[ENG_CAPTURE].done &&
          i_eng_rsp[ENG_CAPTURE].status inside {ST_DONE, ST_BUS_ERROR}) begin
        probe   = i_eng_cmd[ENG_CAPTURE].desc[1][2:0];
        trigger = i_eng_cmd[ENG_CAPTURE].desc[1][6:4];
        scope_cover.sample();
      end
      if (i_eng_rsp[ENG_HISTO].done &&
          i_eng_rsp[ENG_HISTO].status inside {ST_DONE, ST_BUS_ERROR}) begin
        histo_source = i_eng_cmd[ENG_HISTO].desc[1][2:0];
        histo_cover.sample();
      end
      if (i_eng_rsp[ENG_STREAM].done && started[ENG_STREAM]) begin
        stream_source = i_eng_cmd[ENG_STREAM].desc[1][0];
        stream_cover.sample();
      end

      // Gate ends
      if (i_rblk.hdr.valid && i_rblk.hdr.last) begin
        repack_fill = i_rblk.hdr.count;
        gate_end_cover.sample();
      end
      if (i_yblk.hdr.valid) begin
        int blocks;
        blocks = i_yblk.hdr.first ? 0 : gate_blocks;
        if (i_yblk.hdr.last) begin
          window_blocks = 3'(blocks % 8);
          window_engine = 4'((blocks / 8) % 16);
          detector_end_cover.sample();
        end
        gate_blocks = blocks + 1;
      end

      // Queue and ring
      if (i_axil_awvalid && i_axil_awready) host_address = i_axil_awaddr;
      if (i_queue_full) begin
        full_event = 3'd1;
        full_cover.sample();
      end
      if (i_axil_bvalid && i_axil_bready && i_axil_bresp == AXI_RESP_SLVERR &&
          host_address == REG_QUEUE_WORD7) begin
        full_event = 3'd2;
        full_cover.sample();
      end
      if (i_ring_full) begin
        full_event = i_status[6] ? 3'd4 : 3'd3;
        full_cover.sample();
      end
    end
  end

endmodule

`undef TB_END

// Bound into the instance so that the interconnect is reached by name
bind wgx_dsa tb_cover u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_read_gate(i_read_gate),
    .i_index    (i_index),
    .i_awvalid  (o_axi_awvalid),
    .i_awready  (i_axi_awready),
    .i_awaddr   (o_axi_awaddr),
    .i_wvalid   (o_axi_wvalid),
    .i_wready   (i_axi_wready),
    .i_wdata    (o_axi_wdata),
    .i_wlast    (o_axi_wlast),
    .i_axil_awvalid(i_axil_awvalid),
    .i_axil_awready(o_axil_awready),
    .i_axil_awaddr(i_axil_awaddr),
    .i_axil_bvalid(o_axil_bvalid),
    .i_axil_bready(i_axil_bready),
    .i_axil_bresp(o_axil_bresp),
    .i_abort    (abort),
    .i_ctx      (ctx),
    .i_windows  (windows),
    .i_eng_cmd  (eng_cmd),
    .i_eng_rsp  (eng_rsp),
    .i_dma_req  (dma_req),
    .i_queue_full(queue_full),
    .i_ring_full(ring_full),
    .i_status   (status_word),
    .i_rblk     (rblk),
    .i_yblk     (yblk)
);
