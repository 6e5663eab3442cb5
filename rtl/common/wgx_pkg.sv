// ---------------------------------------------------------------------------
// wgx_pkg.sv  Shared widths, stream records and formats
// ---------------------------------------------------------------------------

package wgx_pkg;

  // -------------------------------------------------------------------------
  // Identification
  // -------------------------------------------------------------------------
  localparam logic [31:0] BLOCK_ID = 32'h5747_5844;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0001;

  // -------------------------------------------------------------------------
  // Sample path widths
  // -------------------------------------------------------------------------
  localparam int LANES = 8;
  localparam int LANE_IDX_W = 3;
  localparam int COUNT_W = 4;
  localparam int ADC_W = 8;
  localparam int FE_W = 10;
  localparam int TS_W = 10;
  localparam int TAP_W = 10;
  localparam int EQ_TAPS = 10;
  localparam int EQ_TAP_IDX_W = 4;
  localparam int Y_W = 10;
  localparam int TGT_TAPS = 4;
  localparam int TGT_W = 11;
  localparam int TGT_REG_W = 10;
  localparam int YHAT_W = 12;
  localparam int ERR_W = 12;
  localparam int STEP_W = 32;
  localparam int STEP_FRAC_W = 28;
  localparam int PHASE_W = 34;
  localparam int MU_W = 10;

  // Noise predictor taps, 128 is 1.0
  localparam int NP_TAP_W = 9;
  localparam int NP_TAP_FRAC_W = 7;
  localparam int EPS_W = 15;

  // -------------------------------------------------------------------------
  // Fixed latencies
  // -------------------------------------------------------------------------
  // Detector input block to detector output block, in cycles.
  localparam int DET_LATENCY = 256;
  // Detector output block to checker output block, in cycles.
  localparam int CHK_LATENCY = 8;
  // Checker output block to equalizer error block, in cycles.
  localparam int ERR_LATENCY = 3;
  // Equalizer error block to prediction error block, in cycles.
  localparam int PRED_LATENCY = 2;

  // -------------------------------------------------------------------------
  // Read gate spacing
  // -------------------------------------------------------------------------
  // A gate starts no sooner than GATE_GAP_MIN cycles after the previous gate
  // ended and GATE_RISE_MIN cycles after it started.
  localparam int GATE_GAP_MIN = 8;
  localparam int GATE_RISE_MIN = 40;

  // -------------------------------------------------------------------------
  // Detector geometry
  // -------------------------------------------------------------------------
  localparam int DET_ENGINES = 16;
  localparam int DET_BLOCK = 64;
  localparam int DET_WARMUP = 32;
  localparam int DET_TAIL = 32;

  // -------------------------------------------------------------------------
  // Counters and sizes
  // -------------------------------------------------------------------------
  localparam int CNT_W = 48;
  localparam int SYNC_W = 32;
  localparam int USER_BITS = 4096;
  localparam int USER_LEN_W = 13;
  localparam int QUEUE_DEPTH = 16;
  localparam int DESC_WORDS = 8;
  localparam int RECORD_WORDS = 64;
  localparam int RECORD_BEATS = 16;
  localparam int EVENT_CLASSES = 16;

  // -------------------------------------------------------------------------
  // AXI widths
  // -------------------------------------------------------------------------
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_MAX_BEATS = 16;
  localparam int AXI_MAX_OUTSTANDING = 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // -------------------------------------------------------------------------
  // Sample types
  // -------------------------------------------------------------------------
  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [FE_W-1:0] fe_t;
  typedef logic signed [TS_W-1:0] tsamp_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [TGT_W-1:0] tgt_t;
  typedef logic signed [YHAT_W-1:0] yhat_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic signed [NP_TAP_W-1:0] np_tap_t;
  typedef logic signed [EPS_W-1:0] eps_t;

  // Front end output, one cycle of eight input samples
  typedef struct packed {
    logic            valid;
    logic            gate;
    logic            start;
    logic            index;
    fe_t [LANES-1:0] lane;
  } fvec_t;

  // Timing output, zero to eight T-samples a cycle
  typedef struct packed {
    logic               start;
    logic               stop;
    logic [COUNT_W-1:0] count;
    logic [1:0]         pass;
    tsamp_t [LANES-1:0] main;
    tsamp_t [LANES-1:0] offs;
  } tvec_t;

  // -------------------------------------------------------------------------
  // Block stream
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               tag;
    logic [COUNT_W-1:0] count;
  } blk_hdr_t;

  // Repacker output: main and offset samples side by side
  typedef struct packed {
    blk_hdr_t           hdr;
    logic [1:0]         pass;
    tsamp_t [LANES-1:0] main;
    tsamp_t [LANES-1:0] offs;
  } rblk_t;

  // Equalized samples
  typedef struct packed {
    blk_hdr_t       hdr;
    y_t [LANES-1:0] lane;
  } yblk_t;

  // Detected bits
  typedef struct packed {
    blk_hdr_t         hdr;
    logic [LANES-1:0] bits;
  } bblk_t;

  // Sync output: bits with the data mask and the gate's sync outcome
  typedef struct packed {
    blk_hdr_t         hdr;
    logic [LANES-1:0] bits;
    logic [LANES-1:0] data;
    logic             sync_found;
    logic             sync_miss;
  } sblk_t;

  // Checker output
  typedef struct packed {
    blk_hdr_t              hdr;
    logic [LANES-1:0]      bits;
    logic [LANES-1:0]      ref_bits;
    logic [LANES-1:0]      data;
    logic [LANES-1:0]      checked;
    logic [LANES-1:0]      error;
    logic                  locked;
    logic [31:0]           position;
    logic                  sync_found;
    logic                  sync_miss;
    logic                  lock_loss;
    logic                  lock_fail;
    logic [LANE_IDX_W-1:0] lock_fail_lane;
    logic                  slip;
    logic signed [4:0]     slip_size;
    logic                  slip_unresolved;
  } cblk_t;

  // Equalizer error block for statistics
  typedef struct packed {
    blk_hdr_t          hdr;
    logic [LANES-1:0]  checked;
    logic              locked;
    yhat_t [LANES-1:0] yhat;
    err_t [LANES-1:0]  error;
  } eblk_t;

  // Prediction error block for statistics, PRED_LATENCY cycles after the
  // equalizer error block of the same lanes
  typedef struct packed {
    blk_hdr_t         hdr;
    logic [LANES-1:0] checked;
    eps_t [LANES-1:0] eps;
  } pblk_t;

  // Aligned equalizer streams for the averager and capture
  // pass is the offset quarter of lane 0, so every lane of a block whose
  // pass is new was taken at the new offset.
  typedef struct packed {
    blk_hdr_t           hdr;
    logic [1:0]         pass;
    tsamp_t [LANES-1:0] x;
    y_t [LANES-1:0]     y;
    tsamp_t [LANES-1:0] offs;
  } ablk_t;

  // Timing loop state for the probes
  typedef struct packed {
    logic                      valid;
    logic                      acquiring;
    logic signed [15:0]        phase_error;
    logic signed [31:0]        integrator;
    logic signed [PHASE_W-1:0] nco_phase;
  } timing_probe_t;

  // -------------------------------------------------------------------------
  // Enumerations
  // -------------------------------------------------------------------------
  typedef enum logic [7:0] {
    OP_NONE    = 8'd0,
    OP_MEASURE = 8'd1,
    OP_AVERAGE = 8'd2,
    OP_SCOPE   = 8'd3,
    OP_STREAM  = 8'd4,
    OP_HISTO   = 8'd5,
    OP_ABORT   = 8'd6
  } opcode_e;

  typedef enum logic [2:0] {
    PAT_PRBS7  = 3'd0,
    PAT_PRBS9  = 3'd1,
    PAT_PRBS11 = 3'd2,
    PAT_PRBS15 = 3'd3,
    PAT_PRBS23 = 3'd4,
    PAT_PRBS31 = 3'd5,
    PAT_USER   = 3'd6
  } pattern_e;

  typedef enum logic [1:0] {
    TGT_PR4    = 2'd0,
    TGT_EPR4   = 2'd1,
    TGT_CUSTOM = 2'd2
  } target_e;

  typedef enum logic {
    DET_ML = 1'b0,
    DET_NP = 1'b1
  } det_mode_e;

  typedef enum logic [7:0] {
    ST_DONE        = 8'd0,
    ST_ABORTED     = 8'd1,
    ST_FLUSHED     = 8'd2,
    ST_DESC_ERROR  = 8'd3,
    ST_SYNC_FAIL   = 8'd4,
    ST_LOCK_FAIL   = 8'd5,
    ST_NO_PROGRESS = 8'd6,
    ST_TRUNCATED   = 8'd7,
    ST_BUS_ERROR   = 8'd8,
    ST_OVERRUN     = 8'd9
  } status_e;

  // Descriptor error causes, reported in record word 1
  typedef enum logic [3:0] {
    DERR_NONE    = 4'd0,
    DERR_OPCODE  = 4'd1,
    DERR_CHANNEL = 4'd2,
    DERR_PATTERN = 4'd3,
    DERR_TARGET  = 4'd4,
    DERR_PERIOD  = 4'd5,
    DERR_RANGE   = 4'd6,
    DERR_WINDOW  = 4'd7,
    DERR_COMMIT  = 4'd8
  } desc_error_e;

  // -------------------------------------------------------------------------
  // Descriptor
  // -------------------------------------------------------------------------
  typedef logic [DESC_WORDS-1:0][31:0] desc_t;

  // Word 0, common to every command
  typedef struct packed {
    logic [15:0] cookie;
    logic [1:0]  reserved_hi;
    logic        commit_setup;
    logic        wait_index;
    logic [1:0]  reserved_lo;
    logic [1:0]  channel;
    opcode_e     opcode;
  } desc_head_t;

  // Word 1 of measure and average
  typedef struct packed {
    logic [21:0] reserved_hi;
    det_mode_e   det_mode;
    logic        eq_adapt;
    logic [1:0]  reserved_mid;
    target_e     target;
    logic        reserved_lo;
    pattern_e    pattern;
  } desc_channel_t;

  // -------------------------------------------------------------------------
  // Committed setup
  // -------------------------------------------------------------------------
  typedef struct packed {
    // front end
    logic                    dc_enable;
    logic [4:0]              dc_shift;
    logic [11:0]             fe_gain;
    logic                    agc_enable;
    logic [4:0]              agc_shift;
    logic [9:0]              agc_target;
    logic [15:0]             agc_cycles;
    logic signed [9:0]       asym;
    // timing recovery
    logic [STEP_W-1:0]       nco_step;
    logic [4:0]              kp_acq;
    logic [4:0]              ki_acq;
    logic [4:0]              kp_trk;
    logic [4:0]              ki_trk;
    logic [15:0]             acq_len;
    logic [11:0]             fit_start;
    logic [9:0]              fit_len;
    logic                    zps_enable;
    logic signed [15:0]      phase_offset;
    logic [1:0]              offset_quarter;
    logic [15:0]             gear_end;
    // equalizer
    tap_t [EQ_TAPS-1:0]      eq_taps;
    logic [EQ_TAP_IDX_W-1:0] main_tap;
    logic [4:0]              mu_shift;
    logic                    eq_freeze;
    logic [9:0]              target_gain;
    tgt_t [TGT_TAPS-1:0]     custom_target;
    // noise predictor
    np_tap_t [1:0]           np_taps;
    logic                    np_adapt;
    logic                    np_freeze;
    logic [4:0]              np_mu_shift;
    // sync
    logic [SYNC_W-1:0]       sync_mark;
    logic [4:0]              sync_tolerance;
    logic [15:0]             sync_start;
    logic [15:0]             sync_length;
    // checker
    logic [15:0]             verify_len;
    logic [15:0]             slip_window;
    logic [15:0]             slip_threshold;
    logic [7:0]              sync_fail_gates;
    logic [7:0]              lock_fail_gates;
    logic [7:0]              no_progress_gates;
    logic [31:0]             lock_fail_bits;
    logic [USER_LEN_W-1:0]   user_len;
    pattern_e                default_pattern;
    target_e                 default_target;
    logic                    default_eq_adapt;
    det_mode_e               default_det_mode;
    // statistics
    logic [4:0]              event_gap;
  } setup_t;

  // -------------------------------------------------------------------------
  // Gate context
  // -------------------------------------------------------------------------
  // Ownership of a gate by the capture, stream and histogram engines. tag
  // toggles with every command armed on the engine, so a unit never takes a
  // gate of the command before it.
  typedef struct packed {
    logic own;
    logic tag;
  } eng_gate_t;

  localparam int CMD_ENGINES = 4;
  localparam int ENG_PRIMARY = 0;
  localparam int ENG_CAPTURE = 1;
  localparam int ENG_STREAM = 2;
  localparam int ENG_HISTO = 3;

  typedef struct packed {
    logic                        measure;
    logic                        average;
    eng_gate_t [CMD_ENGINES-1:0] engine;
    logic                        cmd_first;
    pattern_e                    pattern;
    target_e                     target_sel;
    logic                        eq_adapt;
    det_mode_e                   det_mode;
    tgt_t [TGT_TAPS-1:0]         target;
    logic [CNT_W-1:0]            bits_limit;
    setup_t                      setup;
  } gate_ctx_t;

  // Gate record held from the front end to the detector output
  typedef struct packed {
    logic                        measure;
    logic                        average;
    eng_gate_t [CMD_ENGINES-1:0] engine;
    logic                        cmd_first;
    pattern_e                    pattern;
    target_e                     target_sel;
    logic                        eq_adapt;
    det_mode_e                   det_mode;
    tgt_t [TGT_TAPS-1:0]         target;
    logic [CNT_W-1:0]            bits_limit;
  } gate_cmd_t;

  // Setup fields read behind the detector
  typedef struct packed {
    logic [STEP_W-1:0]     nco_step;
    logic [SYNC_W-1:0]     sync_mark;
    logic [4:0]            sync_tolerance;
    logic [15:0]           sync_start;
    logic [15:0]           sync_length;
    logic [15:0]           verify_len;
    logic [15:0]           slip_window;
    logic [15:0]           slip_threshold;
    logic [7:0]            sync_fail_gates;
    logic [7:0]            no_progress_gates;
    logic [31:0]           lock_fail_bits;
    logic [USER_LEN_W-1:0] user_len;
    logic [4:0]            event_gap;
  } det_setup_t;

  typedef struct packed {
    gate_cmd_t  cmd;
    det_setup_t setup;
  } gate_record_t;

  // -------------------------------------------------------------------------
  // Statistics counters
  // -------------------------------------------------------------------------
  localparam int CNT_BITS = 0;
  localparam int CNT_CHECKED = 1;
  localparam int CNT_ERRORS = 2;
  localparam int CNT_SLIPS = 3;
  localparam int CNT_SLIP_NET = 4;
  localparam int CNT_SYNC_MISS = 5;
  localparam int CNT_LOCK_LOSS = 6;
  localparam int CNT_GATES = 7;
  localparam int CNT_ENERGY = 8;
  localparam int CNT_MSE = 9;
  localparam int CNT_EVENT_1 = 10;
  localparam int NUM_COUNTERS = CNT_EVENT_1 + EVENT_CLASSES;

  typedef cnt_t [NUM_COUNTERS-1:0] counters_t;

  // Prediction-error sum, read live as counter 26 and carried in the
  // measure's result words, outside the record's counter block
  localparam int CNT_PRED_ERR = NUM_COUNTERS;
  localparam int NUM_LIVE_COUNTERS = NUM_COUNTERS + 1;

  // Per-gate summary from statistics to the dispatcher
  typedef struct packed {
    logic valid;
    logic measured;
    logic sync_found;
    logic locked;
    logic lock_fail;
  } gate_summary_t;

  // -------------------------------------------------------------------------
  // Engine commands and results
  // -------------------------------------------------------------------------
  localparam int RESULT_WORDS = 5;
  typedef logic [RESULT_WORDS-1:0][31:0] result_t;

  // Dispatcher to an engine unit. arm and abort are one-cycle pulses, and
  // desc and tag hold from arm until the unit reports done.
  typedef struct packed {
    logic  arm;
    logic  abort;
    logic  tag;
    desc_t desc;
  } eng_cmd_t;

  // Engine unit to dispatcher. done is a one-cycle pulse once the unit has
  // closed its DMA region and every burst has its write response. flags is
  // ORed into record FLAGS bits 3:0 (the averager's no-peak flag is bit 3).
  typedef struct packed {
    logic       busy;
    logic       done;
    status_e    status;
    logic [3:0] flags;
    result_t    result;
  } eng_rsp_t;

  // -------------------------------------------------------------------------
  // DMA clients
  // -------------------------------------------------------------------------
  localparam int DMA_CLIENTS = 5;
  localparam int DMA_STREAM = 0;
  localparam int DMA_CAPTURE = 1;
  localparam int DMA_HISTO = 2;
  localparam int DMA_AVERAGE = 3;
  localparam int DMA_RECORD = 4;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [31:0]           size;
  } dma_window_t;

  // discard closes the region and drops the beats that no issued burst
  // holds, so an aborted client starts no new burst.
  typedef struct packed {
    logic                  open;
    logic [31:0]           offset;
    logic [31:0]           length;
    logic                  valid;
    logic [AXI_DATA_W-1:0] data;
    logic                  close;
    logic                  discard;
  } dma_req_t;

  typedef struct packed {
    logic        ready;
    logic        done;
    logic        full;
    logic        error;
    logic [31:0] bytes;
  } dma_rsp_t;

  // -------------------------------------------------------------------------
  // Register map, byte offsets
  // -------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHANNEL_ID = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DET_LATENCY = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_WORD0 = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_WORD7 = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_STATUS = 12'h040;

  localparam logic [AXIL_ADDR_W-1:0] REG_FE_DC = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_GAIN = 12'h104;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_AGC = 12'h108;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_AGC_LEN = 12'h10C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_ASYM = 12'h110;
  localparam logic [AXIL_ADDR_W-1:0] REG_TR_STEP = 12'h114;
  localparam logic [AXIL_ADDR_W-1:0] REG_TR_GAIN = 12'h118;
  localparam logic [AXIL_ADDR_W-1:0] REG_TR_ACQ = 12'h11C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TR_FIT = 12'h120;
  localparam logic [AXIL_ADDR_W-1:0] REG_TR_OFFSET = 12'h124;
  localparam logic [AXIL_ADDR_W-1:0] REG_TR_GEAR = 12'h128;
  localparam logic [AXIL_ADDR_W-1:0] REG_EQ_TAP0 = 12'h130;
  localparam logic [AXIL_ADDR_W-1:0] REG_EQ_CTRL = 12'h158;
  localparam logic [AXIL_ADDR_W-1:0] REG_TARGET_GAIN = 12'h15C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TARGET_TAP0 = 12'h160;
  localparam logic [AXIL_ADDR_W-1:0] REG_SYNC_MARK = 12'h170;
  localparam logic [AXIL_ADDR_W-1:0] REG_SYNC_CTRL = 12'h174;
  localparam logic [AXIL_ADDR_W-1:0] REG_SYNC_WINDOW = 12'h178;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHK_VERIFY = 12'h180;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHK_SLIP = 12'h184;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHK_LIMITS = 12'h188;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHK_LOCK_BITS = 12'h18C;
  localparam logic [AXIL_ADDR_W-1:0] REG_EVENT_GAP = 12'h190;
  localparam logic [AXIL_ADDR_W-1:0] REG_USER_LEN = 12'h194;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEFAULTS = 12'h198;
  localparam logic [AXIL_ADDR_W-1:0] REG_NP_TAPS = 12'h19C;
  localparam logic [AXIL_ADDR_W-1:0] REG_NP_CTRL = 12'h1A0;

  localparam logic [AXIL_ADDR_W-1:0] REG_DMA_WINDOW0 = 12'h200;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_WR = 12'h250;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_RD = 12'h254;

  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER0 = 12'h300;
  localparam logic [AXIL_ADDR_W-1:0] REG_USER_PATTERN = 12'h800;

  // IRQ causes
  localparam int IRQ_RECORD = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_DESC_ERR = 2;
  localparam int IRQ_BUS_ERROR = 3;
  localparam int IRQ_TRUNCATED = 4;
  localparam int IRQ_OVERRUN = 5;
  localparam int IRQ_CAUSES = 6;

  // -------------------------------------------------------------------------
  // PRBS polynomials x^n + x^m + 1 by pattern number
  // -------------------------------------------------------------------------
  function automatic int prbs_degree(int pattern);
    case (pattern)
      0:       return 7;
      1:       return 9;
      2:       return 11;
      3:       return 15;
      4:       return 23;
      default: return 31;
    endcase
  endfunction

  function automatic int prbs_tap(int pattern);
    case (pattern)
      0:       return 6;
      1:       return 5;
      2:       return 9;
      3:       return 14;
      4:       return 18;
      default: return 28;
    endcase
  endfunction

endpackage
