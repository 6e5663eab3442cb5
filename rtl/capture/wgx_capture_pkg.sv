// ---------------------------------------------------------------------------
// wgx_capture_pkg.sv  Capture ring sizes, probes and trigger latencies
// ---------------------------------------------------------------------------

package wgx_capture_pkg;

  import wgx_pkg::*;

  // -------------------------------------------------------------------------
  // Samples and ring
  // -------------------------------------------------------------------------
  localparam int SAMPLE_W = 16;
  localparam int BEAT_W = LANES * SAMPLE_W;
  localparam int WORD_W = 2 * BEAT_W;
  localparam int RING_CYCLES = 4608;
  localparam int PTR_W = 13;
  localparam int WORD_ADDR_W = PTR_W - 1;
  localparam int TOTAL_MAX = 8191;
  localparam int IGNORED_W = 24;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // -------------------------------------------------------------------------
  // Probes and triggers, descriptor word 1
  // -------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PROBE_ADC      = 3'd0,
    PROBE_FRONTEND = 3'd1,
    PROBE_INTERP   = 3'd2,
    PROBE_EQUAL    = 3'd3,
    PROBE_ERROR    = 3'd4,
    PROBE_BITS     = 3'd5,
    PROBE_TIMING   = 3'd6,
    PROBE_OFFSET   = 3'd7
  } probe_e;

  typedef enum logic [2:0] {
    TRIG_RISE     = 3'd0,
    TRIG_FALL     = 3'd1,
    TRIG_SYNC     = 3'd2,
    TRIG_EVENT    = 3'd3,
    TRIG_POSITION = 3'd4,
    TRIG_LEVEL    = 3'd5
  } trigger_e;

  // -------------------------------------------------------------------------
  // Tap to checker output latencies, in cycles
  // -------------------------------------------------------------------------
  // Repacker input block to checker output: equalizer filter (2 cycles, see
  // the Repacker and Equalizer note) and its alignment line, which matches
  // the checker output.
  localparam int LAT_INTERP = 2 + DET_LATENCY + CHK_LATENCY;

  // The repacker holds a T-sample 1 to 3 cycles (Repacker and Equalizer
  // note). The middle value keeps T0 within one cycle of the sample.
  localparam int LAT_REPACK = 2;

  // A front-end sample peaks in the T-sample at its instant 11 cycles later,
  // and the timing probe leads the T-samples of its NCO cycle by 2. Both are
  // measured on wgx_timing by the unit test capture_latency. The front end
  // itself takes 6 cycles (Sample Path Arithmetic).
  localparam int LAT_TIMING_TV = 11;
  localparam int LAT_PROBE_TV = 2;
  localparam int LAT_FRONTEND = 6;

  localparam int LAT_TIMING = LAT_PROBE_TV + LAT_REPACK + LAT_INTERP;
  localparam int LAT_FE = LAT_TIMING_TV + LAT_REPACK + LAT_INTERP;
  localparam int LAT_ADC = LAT_FRONTEND + LAT_FE;
  localparam int LAT_MAX = LAT_ADC;
  localparam int AGE_W = 9;

endpackage
