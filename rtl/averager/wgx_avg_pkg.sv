// ---------------------------------------------------------------------------
// wgx_avg_pkg.sv  Averager widths and internal records
// ---------------------------------------------------------------------------

package wgx_avg_pkg;

  import wgx_pkg::*;
  import wgx_avg_gain_pkg::GAIN_W;

  // -------------------------------------------------------------------------
  // Accumulators
  // -------------------------------------------------------------------------
  localparam int BANKS = 16;
  localparam int BANK_W = 4;
  localparam int POS_W = 11;
  localparam int PERIOD_W = 12;
  localparam int PHASES_MAX = 4;
  localparam int PASS_W = 2;
  localparam int ROW_W = PASS_W + POS_W - BANK_W;
  localparam int WORD_ADDR_W = ROW_W - 1;
  localparam int BANK_WORDS = 2 ** WORD_ADDR_W;
  localparam int ACC_W = 32;
  localparam int PERIODS_W = 16;

  // -------------------------------------------------------------------------
  // Gates
  // -------------------------------------------------------------------------
  localparam int LIMIT_W = 8;
  localparam int GATES_W = 32;

  // -------------------------------------------------------------------------
  // Correlation and transition response
  // -------------------------------------------------------------------------
  localparam int LAGS = 65;
  localparam int LAG_REACH = 32;
  localparam int SUM_W = 48;
  localparam int H_COUNT_MAX = LAGS * PHASES_MAX;
  localparam int H_ADDR_W = 9;

  // -------------------------------------------------------------------------
  // Calculation
  // -------------------------------------------------------------------------
  localparam int FRAC_W = 16;
  localparam int DELTA_W = 24;
  localparam int WIDE_W = 64;
  localparam int MCAND_W = 60;
  localparam int MPLIER_W = 24;

  // Calculation steps, shared by the peak and PW50 sequencers
  typedef enum logic [5:0] {
    K_IDLE,
    K_CHECK,
    K_READ_BELOW,
    K_READ_ABOVE,
    K_NUM,
    K_PAIR,
    K_DEN,
    K_DIVIDE,
    K_PEAK_MUL,
    K_PEAK_ADD,
    K_PEAK_ROUND,
    K_THRESHOLD,
    K_TRIPLE,
    K_POSITION,
    K_ROUND,
    K_TIME,
    // wgx_avg_pw50 owns the steps from K_SCAN_LEFT to K_WIDTH by their range
    K_SCAN_LEFT,
    K_TEST_LEFT,
    K_SCAN_RIGHT,
    K_TEST_RIGHT,
    K_CROSS_SELECT,
    K_POINTS,
    K_D0,
    K_D1,
    K_D2,
    K_Y0_FOUR,
    K_Y0_SIX,
    K_E,
    K_F,
    K_D1_FOUR,
    K_D1_SIX,
    K_B2,
    K_B3,
    K_B1_HALF,
    K_B1,
    K_MUL3,
    K_ADD2,
    K_MUL2,
    K_ADD1,
    K_MUL1,
    K_ADD0,
    K_COMPARE,
    K_WIDTH,
    K_DONE
  } calc_state_e;

  // Samples of one block for one pass, placed from position start on. The
  // first n_before lanes from lane first run up to the period end, and the
  // n_after lanes behind them start again at position 0.
  typedef struct packed {
    logic [PASS_W-1:0]     phase;
    logic [POS_W-1:0]      start;
    logic [LANE_IDX_W-1:0] first;
    logic [COUNT_W-1:0]    n_before;
    logic [COUNT_W-1:0]    n_after;
    tsamp_t [LANES-1:0]    offs;
  } avg_entry_t;

  // Input block with its lane summary and gate context
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [1:0]            pass;
    logic [COUNT_W-1:0]    data_count;
    logic [LANE_IDX_W-1:0] data_first;
    logic                  found;
    logic                  average;
    logic                  cmd_first;
    logic [USER_LEN_W-1:0] user_len;
    logic [LIMIT_W-1:0]    sync_fail;
    logic [LIMIT_W-1:0]    no_progress;
    logic [GAIN_W-1:0]     gain;
    tsamp_t [LANES-1:0]    offs;
  } avg_block_t;

  // One accumulator update on a bank
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    tsamp_t sample;
  } bank_op_t;

endpackage
