// ---------------------------------------------------------------------------
// tb_detector_stream.sv  Detector stream against the bit-exact model
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam string TEST_NAME = "detector_stream";
  localparam bit NP_FIELDS = 1'b0;

  `include "dv/unit/tb_detector_body.svh"

endmodule
