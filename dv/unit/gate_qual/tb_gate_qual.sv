// ---------------------------------------------------------------------------
// tb_gate_qual.sv  Read gate qualifier against the Python rule
// ---------------------------------------------------------------------------

module tb;
  import tb_unit_pkg::*;

  localparam int MAX_CYCLES = 65536;

  logic        clk;
  logic        rst_n;
  logic        read_gate;
  logic        qualified;

  logic [ 3:0] stim_mem  [MAX_CYCLES];
  logic [31:0] cycles_mem[         1];

  // -------------------------------------------------------------------------
  // Device
  // -------------------------------------------------------------------------
  wgx_gate_qual u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_read_gate(read_gate),
      .o_read_gate(qualified)
  );

  initial begin
    watchdog_limit = MAX_CYCLES + 100;
  end

  tb_unit_clock u_clock (.clk(clk));

  // -------------------------------------------------------------------------
  // Playback
  // -------------------------------------------------------------------------
  // Reset and gate change after the falling edge. The qualified gate follows
  // the pin without a register, so it is compared at the next rising edge.
  int   line = -1;
  int   gates = 0;
  logic qualified_r = 1'b0;

  always @(posedge clk) begin
    if (line >= 0) begin
      if (qualified !== stim_mem[line][0]) begin
        fail($sformatf("stimulus line %0d: gate %b, expected %b", line, qualified, stim_mem[line][0]
             ));
      end
      if (qualified && !qualified_r) begin
        gates++;
      end
      qualified_r <= qualified;
    end
  end

  initial begin
    string build;
    int    cycles;

    build = build_folder();
    cycles_mem[0] = '0;
    $readmemh({build, "/stim.hex"}, stim_mem);
    $readmemh({build, "/cycles.hex"}, cycles_mem);
    cycles = int'(cycles_mem[0]);
    if (cycles == 0 || cycles > MAX_CYCLES) begin
      $display("TEST FAILED: bad cycle count %0d", cycles);
      $fatal(1, "bad stimulus");
    end

    rst_n     = 1'b0;
    read_gate = 1'b0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      rst_n     = !stim_mem[c][2];
      read_gate = stim_mem[c][1];
      line      = c;
    end
    @(negedge clk);
    line = -1;
    $display("gate_qual: %0d cycles, %0d gates", cycles, gates);
    if (gates == 0) begin
      fail("no gate opened");
    end
    finish_test();
  end

endmodule
