// ---------------------------------------------------------------------------
// tb_detector_np.sv  Noise-predictive detector against the bit-exact model
// ---------------------------------------------------------------------------

module tb;
  import wgx_pkg::*;

  localparam string TEST_NAME = "detector_np";
  localparam bit NP_FIELDS = 1'b1;

  `include "dv/unit/tb_detector_body.svh"

endmodule
