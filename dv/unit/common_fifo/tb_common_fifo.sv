// ---------------------------------------------------------------------------
// tb_common_fifo.sv  Random traffic test of wgx_fifo
// ---------------------------------------------------------------------------

module tb;
  import tb_unit_pkg::*;

  localparam int CONFIGS = 4;
  localparam int WIDTHS[CONFIGS] = '{8, 13, 32, 5};
  localparam int DEPTHS[CONFIGS] = '{4, 5, 1, 16};
  localparam int CYCLES = 20000;
  localparam int PHASE_CYCLES = 400;
  localparam int WATCHDOG = CYCLES + 100;

  logic clk;
  logic rst_n;
  int   valid_percent = 50;
  int   ready_percent = 50;

  // -------------------------------------------------------------------------
  // Clock, reset and watchdog
  // -------------------------------------------------------------------------
  // These processes stay here rather than in tb_unit_clock, because taking a
  // process out of this module changes the $urandom seeds of the traffic.
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Traffic alternates between fill, drain and balanced phases
  always @(posedge clk) begin
    if ((cycle % PHASE_CYCLES) == 0) begin
      case ((cycle / PHASE_CYCLES) % 4)
        0: begin
          valid_percent <= 90;
          ready_percent <= 20;
        end
        1: begin
          valid_percent <= 20;
          ready_percent <= 90;
        end
        2: begin
          valid_percent <= 50;
          ready_percent <= 50;
        end
        default: begin
          valid_percent <= 100;
          ready_percent <= 100;
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Instances and reference queues
  // -------------------------------------------------------------------------
  int pops[CONFIGS] = '{default: 0};
  int full_seen[CONFIGS] = '{default: 0};
  int empty_seen[CONFIGS] = '{default: 0};

  for (genvar k = 0; k < CONFIGS; k++) begin : g_dut
    localparam int WIDTH = WIDTHS[k];
    localparam int DEPTH = DEPTHS[k];
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

    logic                   in_valid;
    logic                   in_ready;
    logic [      WIDTH-1:0] in_data;
    logic                   out_valid;
    logic                   out_ready;
    logic [      WIDTH-1:0] out_data;
    logic [COUNT_WIDTH-1:0] count;
    logic [      WIDTH-1:0] model     [$];

    wgx_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        in_valid  <= 1'b0;
        in_data   <= '0;
        out_ready <= 1'b0;
        model.delete();
      end else begin
        if (out_valid !== (model.size() != 0)) begin
          fail($sformatf("fifo %0d o_valid %b with %0d entries", k, out_valid, model.size()));
        end
        if (in_ready !== (model.size() < DEPTH)) begin
          fail($sformatf("fifo %0d o_ready %b with %0d entries", k, in_ready, model.size()));
        end
        if (count !== COUNT_WIDTH'(model.size())) begin
          fail($sformatf("fifo %0d o_count %0d, expected %0d", k, count, model.size()));
        end
        if (model.size() != 0 && out_data !== model[0]) begin
          fail($sformatf("fifo %0d o_data %h, expected %h", k, out_data, model[0]));
        end

        if (model.size() == DEPTH) begin
          full_seen[k]++;
        end
        if (model.size() == 0) begin
          empty_seen[k]++;
        end

        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops[k]++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end

        // A waiting input keeps its valid and data until taken
        if (!in_valid || in_ready) begin
          in_valid <= chance(valid_percent);
          in_data  <= WIDTH'($urandom);
        end
        out_ready <= chance(ready_percent);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Verdict
  // -------------------------------------------------------------------------
  initial begin
    wait (cycle == CYCLES);
    for (int k = 0; k < CONFIGS; k++) begin
      $display("fifo %0d: %0d pops, full %0d cycles, empty %0d cycles", k, pops[k], full_seen[k],
               empty_seen[k]);
      if (pops[k] < CYCLES / 10 || full_seen[k] == 0 || empty_seen[k] == 0) begin
        fail($sformatf("fifo %0d traffic too thin", k));
      end
    end
    finish_test();
  end

endmodule
