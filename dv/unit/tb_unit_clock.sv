// ---------------------------------------------------------------------------
// tb_unit_clock.sv  Clock, cycle count and watchdog of a unit testbench
// ---------------------------------------------------------------------------

module tb_unit_clock
  import tb_unit_pkg::*;
(
    output logic clk
);

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
