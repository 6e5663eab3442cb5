// ---------------------------------------------------------------------------
// wgx_stats_pkg.sv  Statistics widths and pipeline stage records
// ---------------------------------------------------------------------------

package wgx_stats_pkg;

  import wgx_pkg::*;

  // -------------------------------------------------------------------------
  // Widths
  // -------------------------------------------------------------------------
  localparam int GAP_W = 5;
  localparam int LEN_W = 5;
  localparam int LEN_MAX = EVENT_CLASSES;
  localparam int SQ_W = 2 * YHAT_W - 1;
  localparam int SUM_W = SQ_W + 3;
  localparam int SLIP_W = 5;
  localparam int PSQ_W = 2 * EPS_W - 1;
  localparam int PSUM_W = PSQ_W + 3;

  // -------------------------------------------------------------------------
  // Gate context and lane masks
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic             measure;
    logic             average;
    logic             cmd_first;
    logic [CNT_W-1:0] bits_limit;
    logic [GAP_W-1:0] event_gap;
  } stats_ctx_t;

  typedef struct packed {
    stats_ctx_t                    ctx;
    logic [LANES-1:0]              fail_keep;
    logic [COUNT_W-1:0]            checked_count;
    logic [LANES-1:0][COUNT_W-1:0] checked_before;
    logic [LANES-1:0]              last_checked;
  } pre_t;

  // -------------------------------------------------------------------------
  // Pipeline stages
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic                     clear;
    logic                     counting;
    logic                     stop;
    logic [LANES-1:0]         data;
    logic [LANES-1:0]         checked;
    logic [LANES-1:0]         error;
    logic                     gate;
    logic                     sync_miss;
    logic                     lock_loss;
    logic                     slip;
    logic signed [SLIP_W-1:0] slip_net;
    logic                     unresolved;
    logic                     close;
    logic [GAP_W-1:0]         event_gap;
    yhat_t [LANES-1:0]        yhat;
    err_t [LANES-1:0]         err;
    gate_summary_t            summary;
  } p1_t;

  typedef struct packed {
    logic                          valid;
    logic                          first;
    logic                          clear;
    logic                          counting;
    logic                          stop;
    logic [COUNT_W-1:0]            bits;
    logic [COUNT_W-1:0]            checked;
    logic [COUNT_W-1:0]            errors;
    logic                          gate;
    logic                          sync_miss;
    logic                          lock_loss;
    logic                          slip;
    logic signed [SLIP_W-1:0]      slip_net;
    logic                          unresolved;
    logic                          close;
    logic [GAP_W-1:0]              event_gap;
    logic [LANES-1:0][SQ_W-1:0]    energy;
    logic [LANES-1:0][SQ_W-1:0]    mse;
    logic                          any_err;
    logic                          single;
    logic [COUNT_W-1:0]            lead;
    logic [COUNT_W-1:0]            first_end;
    logic [COUNT_W-1:0]            trail;
    logic [COUNT_W-1:0]            first_len;
    logic [COUNT_W-1:0]            last_len;
    logic [LANES-1:0][COUNT_W-1:0] middle;
    gate_summary_t                 summary;
  } p2_t;

  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] length;
  } emit_t;

  typedef struct packed {
    logic                          valid;
    logic                          clear;
    logic                          stop;
    logic [COUNT_W-1:0]            bits;
    logic [COUNT_W-1:0]            checked;
    logic [COUNT_W-1:0]            errors;
    logic                          gate;
    logic                          sync_miss;
    logic                          lock_loss;
    logic                          slip;
    logic signed [SLIP_W-1:0]      slip_net;
    logic                          unresolved;
    logic [LANES/2-1:0][SUM_W-1:0] energy;
    logic [LANES/2-1:0][SUM_W-1:0] mse;
    emit_t [2:0]                   emit;
    logic [LANES-1:0][COUNT_W-1:0] middle;
    gate_summary_t                 summary;
  } p3_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  clear;
    logic                                  stop;
    logic [COUNT_W-1:0]                    bits;
    logic [COUNT_W-1:0]                    checked;
    logic [COUNT_W-1:0]                    errors;
    logic                                  gate;
    logic                                  sync_miss;
    logic                                  lock_loss;
    logic                                  slip;
    logic signed [SLIP_W-1:0]              slip_net;
    logic                                  unresolved;
    logic [1:0][SUM_W-1:0]                 energy;
    logic [1:0][SUM_W-1:0]                 mse;
    logic [EVENT_CLASSES-1:0][COUNT_W-1:0] events;
    gate_summary_t                         summary;
  } p4_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  clear;
    logic                                  stop;
    logic [COUNT_W-1:0]                    bits;
    logic [COUNT_W-1:0]                    checked;
    logic [COUNT_W-1:0]                    errors;
    logic                                  gate;
    logic                                  sync_miss;
    logic                                  lock_loss;
    logic                                  slip;
    logic signed [SLIP_W-1:0]              slip_net;
    logic                                  unresolved;
    logic [SUM_W-1:0]                      energy;
    logic [SUM_W-1:0]                      mse;
    logic [EVENT_CLASSES-1:0][COUNT_W-1:0] events;
    gate_summary_t                         summary;
  } p5_t;

endpackage
