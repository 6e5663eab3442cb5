// ---------------------------------------------------------------------------
// tb_detector_spacing.sv  Detector gates at the minimum spacing
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam string TEST_NAME = "detector_spacing";
  localparam bit NP_FIELDS = 1'b0;

  `include "dv/unit/tb_detector_body.svh"

endmodule
