// ---------------------------------------------------------------------------
// wgx_dma_formal_pkg.sv  Free inputs of the DMA proof
// ---------------------------------------------------------------------------

package wgx_dma_formal_pkg;

  import wgx_pkg::*;

  // Scope commands and the ADC tap of the capture client
  typedef struct packed {
    logic               arm;
    logic               abort;
    logic [1:0]         trigger;
    logic               falling;
    logic [2:0]         pre;
    logic [2:0]         post;
    logic [7:0]         level;
    logic               sample_valid;
    logic [7:0] sample;
    logic               read_gate;
  } cap_free_t;

  // Numbered beat. Each client numbers its beats from 0 in every region, and
  // gen counts the client's regions, so a beat shows where it came from.
  localparam int TAG_GEN_W = 2;
  localparam int TAG_INDEX_W = 6;

  typedef struct packed {
    logic [2:0]             client;
    logic [TAG_GEN_W-1:0]   gen;
    logic [TAG_INDEX_W-1:0] index;
  } beat_tag_t;

  typedef struct packed {
    logic                          rst_n;
    dma_req_t [DMA_CLIENTS-1:0]    req;
    logic [15:0]                   ring_rd;
    logic                          awready;
    logic                          wready;
    logic                          bvalid;
    logic [1:0]                    bresp;
    dma_window_t [DMA_CLIENTS-1:0] windows;
    cap_free_t                     cap;
  } free_t;

endpackage
