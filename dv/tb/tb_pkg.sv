// ---------------------------------------------------------------------------
// tb_pkg.sv  Shared testbench state, memory and checks
// ---------------------------------------------------------------------------

`timescale 1ns / 1ps

package tb_pkg;

  import wgx_pkg::*;

  // -------------------------------------------------------------------------
  // Failure accounting
  // -------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  localparam int PRINT_LIMIT = 40;

  function automatic void fail(string message);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR: %s", message);
    if (errors == PRINT_LIMIT) $display("ERROR: further errors are counted, not printed");
  endfunction

  function automatic void pass_check();
    checks++;
  endfunction

  // -------------------------------------------------------------------------
  // Memory behind the AXI4 port, one 16-byte beat per entry
  // -------------------------------------------------------------------------
  typedef logic [AXI_ADDR_W-5:0] beat_addr_t;

  logic [AXI_DATA_W-1:0] memory[beat_addr_t];
  bit beat_acked[beat_addr_t];

  function automatic logic [31:0] mem_word(logic [AXI_ADDR_W-1:0] address);
    beat_addr_t beat = address[AXI_ADDR_W-1:4];
    if (!memory.exists(beat)) return 32'hDEAD_BEEF;
    return memory[beat][32*address[3:2]+:32];
  endfunction

  function automatic bit mem_acked(logic [AXI_ADDR_W-1:0] address);
    beat_addr_t beat = address[AXI_ADDR_W-1:4];
    return beat_acked.exists(beat) && beat_acked[beat];
  endfunction

  function automatic void mem_clear();
    memory.delete();
    beat_acked.delete();
  endfunction

  // -------------------------------------------------------------------------
  // DMA windows as the host programmed them
  // -------------------------------------------------------------------------
  logic [AXI_ADDR_W-1:0] window_base[DMA_CLIENTS];
  logic [31:0] window_size[DMA_CLIENTS];
  int ring_read;

  function automatic void windows_reset();
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      window_base[c] = '0;
      window_size[c] = '0;
    end
    ring_read = 0;
  endfunction

  // Mirror of a successful host write into the window registers
  function automatic void windows_snoop(logic [AXIL_ADDR_W-1:0] address, logic [31:0] data);
    int client;
    int word;
    if (address == REG_RING_RD) ring_read = int'(data[15:0]);
    if (int'(address) < int'(REG_DMA_WINDOW0) ||
        int'(address) >= int'(REG_DMA_WINDOW0) + 16 * DMA_CLIENTS) begin
      return;
    end
    client = (int'(address) - int'(REG_DMA_WINDOW0)) / 16;
    word   = int'(address[3:2]);
    case (word)
      0: window_base[client][31:0] = {data[31:8], 8'h00};
      1: window_base[client][AXI_ADDR_W-1:32] = data[AXI_ADDR_W-33:0];
      2: window_size[client] = {data[31:8], 8'h00};
      default: ;
    endcase
  endfunction

  function automatic bit inside_window(logic [AXI_ADDR_W-1:0] address, int bytes);
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      if (window_size[c] != 0 && address >= window_base[c] &&
          address + AXI_ADDR_W'(bytes) <= window_base[c] + AXI_ADDR_W'(window_size[c])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // -------------------------------------------------------------------------
  // Record ring
  // -------------------------------------------------------------------------
  function automatic int ring_slots();
    return int'(window_size[DMA_RECORD] / (RECORD_WORDS * 4));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] record_address(int number);
    if (ring_slots() == 0) return window_base[DMA_RECORD];
    return window_base[DMA_RECORD] + AXI_ADDR_W'((number % ring_slots()) * RECORD_WORDS * 4);
  endfunction

  function automatic logic [31:0] record_word(int number, int word);
    return mem_word(record_address(number) + AXI_ADDR_W'(4 * word));
  endfunction

  // Counter 26 of a record is PRED_ERR in the measure's result words
  function automatic logic [CNT_W-1:0] record_counter(int number, int index);
    int word;
    word = (index == CNT_PRED_ERR) ? 61 : 4 + 2 * index;
    return {record_word(number, word + 1) [15:0], record_word(number, word)};
  endfunction

endpackage
