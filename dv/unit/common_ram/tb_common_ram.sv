// ---------------------------------------------------------------------------
// tb_common_ram.sv  Random access test of the RAM wrappers
// ---------------------------------------------------------------------------

module tb;
  import tb_unit_pkg::*;

  localparam int SP_CONFIGS = 4;
  localparam int SP_WIDTHS[SP_CONFIGS] = '{16, 32, 300, 9};
  localparam int SP_DEPTHS[SP_CONFIGS] = '{40, 256, 300, 512};
  localparam int DUAL_CONFIGS = 3;
  localparam int DUAL_WIDTHS[DUAL_CONFIGS] = '{12, 64, 70};
  localparam int DUAL_DEPTHS[DUAL_CONFIGS] = '{20, 128, 200};
  localparam int MAX_WIDTH = 512;
  localparam int CYCLES = 30000;
  localparam int WATCHDOG = CYCLES + 100;
  localparam int MIN_CHECKS = 2000;

  logic clk;
  logic rst_n;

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

  function automatic logic [MAX_WIDTH-1:0] random_word();
    logic [MAX_WIDTH-1:0] word;
    for (int i = 0; i < MAX_WIDTH / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  // -------------------------------------------------------------------------
  // Single-port instances
  // -------------------------------------------------------------------------
  int sp_checks[SP_CONFIGS] = '{default: 0};

  for (genvar k = 0; k < SP_CONFIGS; k++) begin : g_sp
    localparam int WIDTH = SP_WIDTHS[k];
    localparam int DEPTH = SP_DEPTHS[k];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  ce;
    logic                  we;
    logic [ADDR_WIDTH-1:0] addr;
    logic [     WIDTH-1:0] wdata;
    logic [     WIDTH-1:0] rdata;
    logic [     WIDTH-1:0] model          [DEPTH];
    bit                    written        [DEPTH];
    logic [     WIDTH-1:0] expected;
    bit                    expected_known;

    wgx_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        ce             <= 1'b0;
        we             <= 1'b0;
        addr           <= '0;
        wdata          <= '0;
        expected_known <= 1'b0;
        written        <= '{default: 0};
      end else begin
        if (expected_known) begin
          sp_checks[k]++;
          if (rdata !== expected) begin
            fail($sformatf("sp %0d o_rdata %h, expected %h", k, rdata, expected));
          end
        end

        // Read data follows a read, holds when idle and is undefined after a write
        if (ce && !we) begin
          expected       <= model[addr];
          expected_known <= written[addr];
        end else if (ce && we) begin
          model[addr]    <= wdata;
          written[addr]  <= 1'b1;
          expected_known <= 1'b0;
        end

        ce    <= chance(70);
        we    <= chance(cycle < CYCLES / 4 ? 70 : 30);
        addr  <= ADDR_WIDTH'($urandom % DEPTH);
        wdata <= WIDTH'(random_word());
      end
    end
  end

  // -------------------------------------------------------------------------
  // One-read one-write instances
  // -------------------------------------------------------------------------
  int dual_checks[DUAL_CONFIGS] = '{default: 0};
  int dual_collisions[DUAL_CONFIGS] = '{default: 0};

  for (genvar k = 0; k < DUAL_CONFIGS; k++) begin : g_dual
    localparam int WIDTH = DUAL_WIDTHS[k];
    localparam int DEPTH = DUAL_DEPTHS[k];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  wen;
    logic [ADDR_WIDTH-1:0] waddr;
    logic [     WIDTH-1:0] wdata;
    logic [     WIDTH-1:0] wmask;
    logic                  ren;
    logic [ADDR_WIDTH-1:0] raddr;
    logic [     WIDTH-1:0] rdata;
    logic [     WIDTH-1:0] model          [DEPTH];
    logic [     WIDTH-1:0] known          [DEPTH];
    logic [     WIDTH-1:0] expected;
    logic [     WIDTH-1:0] expected_known;
    logic [ADDR_WIDTH-1:0] next_waddr;

    wgx_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_wen  (wen),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_wmask(wmask),
        .i_ren  (ren),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        wen            <= 1'b0;
        ren            <= 1'b0;
        waddr          <= '0;
        raddr          <= '0;
        wdata          <= '0;
        wmask          <= '0;
        expected_known <= '0;
        known          <= '{default: '0};
      end else begin
        if (expected_known != '0) begin
          dual_checks[k]++;
          if ((rdata & expected_known) !== (expected & expected_known)) begin
            fail($sformatf(
                 "1r1w %0d o_rdata %h, expected %h under %h", k, rdata, expected, expected_known));
          end
        end

        // A read of the address being written returns the old word
        if (ren) begin
          expected       <= model[raddr];
          expected_known <= known[raddr];
          if (wen && waddr == raddr) begin
            dual_collisions[k]++;
          end
        end
        if (wen) begin
          model[waddr] <= (model[waddr] & ~wmask) | (wdata & wmask);
          known[waddr] <= known[waddr] | wmask;
        end

        next_waddr = ADDR_WIDTH'($urandom % DEPTH);
        wen   <= chance(60);
        ren   <= chance(60);
        waddr <= next_waddr;
        wdata <= WIDTH'(random_word());
        wmask <= chance(30) ? '1 : WIDTH'(random_word());
        raddr <= chance(20) ? next_waddr : ADDR_WIDTH'($urandom % DEPTH);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Verdict
  // -------------------------------------------------------------------------
  initial begin
    wait (cycle == CYCLES);
    for (int k = 0; k < SP_CONFIGS; k++) begin
      $display("sp %0d: %0d checked reads", k, sp_checks[k]);
      if (sp_checks[k] < MIN_CHECKS) begin
        fail($sformatf("sp %0d traffic too thin", k));
      end
    end
    for (int k = 0; k < DUAL_CONFIGS; k++) begin
      $display("1r1w %0d: %0d checked reads, %0d same-address collisions", k, dual_checks[k],
               dual_collisions[k]);
      if (dual_checks[k] < MIN_CHECKS || dual_collisions[k] < MIN_CHECKS / 10) begin
        fail($sformatf("1r1w %0d traffic too thin", k));
      end
    end
    finish_test();
  end

endmodule
