// ---------------------------------------------------------------------------
// wgx_axil_host.sv  AXI4-Lite host signals and tasks for testbenches
// ---------------------------------------------------------------------------

// Every signal is driven with a nonblocking assignment, and every ready or
// valid is sampled in the active region of a rising edge, where it still
// holds its value from before that edge. The tasks therefore work from any
// caller that waits on the clock, on either edge.
interface wgx_axil_host
  import wgx_pkg::*;
(
    input logic clk
);

  logic                   awvalid = 1'b0;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                   wvalid = 1'b0;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata = '0;
  logic                   bvalid;
  logic                   bready = 1'b0;
  logic [            1:0] bresp;
  logic                   arvalid = 1'b0;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic                   rvalid;
  logic                   rready = 1'b0;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;

  // Random gaps are drawn from 0 to max_gap - 1 cycles
  int unsigned            max_gap = 3;
  longint unsigned        cycle = 0;
  longint unsigned        last_write_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // -------------------------------------------------------------------------
  // Idle
  // -------------------------------------------------------------------------
  task automatic idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endtask

  function automatic int unsigned gap();
    return (max_gap == 0) ? 0 : ($urandom % max_gap);
  endfunction

  // -------------------------------------------------------------------------
  // Write
  // -------------------------------------------------------------------------
  // AW and W go out in a random order with a random gap, and BREADY follows
  // after a random wait. A timed write offers AW, W and BREADY at once.
  task automatic write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                       output logic [1:0] response, input bit timed = 1'b0);
    bit          address_done = 1'b0;
    bit          data_done = 1'b0;
    int unsigned order = timed ? 0 : ($urandom % 3);
    int unsigned delay = timed ? 0 : gap();
    int unsigned wait_b = timed ? 0 : gap();
    int unsigned waited = 0;
    bit          address_sent = (order != 2);
    bit          data_sent = (order != 1);
    awaddr <= address;
    wdata  <= data;
    if (address_sent) awvalid <= 1'b1;
    if (data_sent) wvalid <= 1'b1;
    if (timed) bready <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      take_address_data(address_done, data_done);
      waited++;
      if (waited >= delay && !address_sent) begin
        address_sent = 1'b1;
        awvalid <= 1'b1;
      end
      if (waited >= delay && !data_sent) begin
        data_sent = 1'b1;
        wvalid <= 1'b1;
      end
    end
    repeat (wait_b) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    response = bresp;
    bready <= 1'b0;
  endtask

  // Run after an edge: drops AW and W where they were taken at that edge
  task automatic take_address_data(inout bit address_done, inout bit data_done);
    if (awvalid && awready) begin
      address_done = 1'b1;
      awvalid <= 1'b0;
      last_write_cycle = cycle;
    end
    if (wvalid && wready) begin
      data_done = 1'b1;
      wvalid <= 1'b0;
      last_write_cycle = cycle;
    end
  endtask

  // Offers AW and W together for the next rising edge only, and tells
  // whether both were taken there. The response is left for finish_write.
  task automatic write_offer(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                             output bit taken);
    awaddr  <= address;
    wdata   <= data;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    @(posedge clk);
    taken = awready && wready;
    if (taken) last_write_cycle = cycle;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
  endtask

  task automatic finish_write(output logic [1:0] response);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    response = bresp;
    bready <= 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Read
  // -------------------------------------------------------------------------
  task automatic read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data,
                      output logic [1:0] response, input bit timed = 1'b0);
    int unsigned wait_r = timed ? 0 : gap();
    araddr  <= address;
    arvalid <= 1'b1;
    if (timed) rready <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat (wait_r) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data     = rdata;
    response = rresp;
    rready <= 1'b0;
  endtask

endinterface
