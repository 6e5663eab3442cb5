// ---------------------------------------------------------------------------
// wgx_cmd_record.sv  Record assembly for the record ring
// ---------------------------------------------------------------------------

module wgx_cmd_record
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Record job
    input  logic                         i_job_valid,
    output logic                         o_job_ready,
    input  logic        [           7:0] i_job_opcode,
    input  status_e                      i_job_status,
    input  logic        [          15:0] i_job_cookie,
    input  desc_error_e                  i_job_cause,
    input  logic                         i_job_counters,
    input  logic        [           3:0] i_job_flags,
    input  logic        [AXI_ADDR_W-1:0] i_job_address,
    input  logic        [          31:0] i_job_length,
    input  result_t                      i_job_result,

    // Counters
    input counters_t                    i_counters,
    input logic      [NUM_COUNTERS-1:0] i_saturated,
    input cnt_t                         i_pred_err,
    input logic                         i_pred_err_saturated,
    input logic                         i_slip_unresolved,

    // Record client
    output dma_req_t o_rec_req,
    input  logic     i_rec_ready,
    input  logic     i_ring_full,
    output logic     o_busy,
    output logic     o_wait
);

  localparam int WORD_HEAD = 0;
  localparam int WORD_FLAGS = 1;
  localparam int WORD_SEQUENCE = 2;
  localparam int WORD_SATURATED = 3;
  localparam int WORD_COUNTERS = 4;
  localparam int WORD_ADDRESS = 56;
  localparam int WORD_LENGTH = 58;
  localparam int WORD_RESULT = 59;
  localparam int WORD_PRED_ERR = 61;
  localparam int FLAG_SATURATED = 0;
  localparam int FLAG_SLIP = 2;
  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int BEAT_W = $clog2(RECORD_BEATS);

  typedef logic [RECORD_WORDS-1:0][31:0] record_t;
  typedef enum logic [1:0] {
    REC_IDLE,
    REC_LOAD,
    REC_SEND
  } rec_state_e;

  rec_state_e                   state_r;
  logic        [    BEAT_W-1:0] beat_r;
  logic        [AXI_DATA_W-1:0] data_r;
  logic        [           7:0] opcode_r;
  status_e                      status_r;
  logic        [          15:0] cookie_r;
  desc_error_e                  cause_r;
  logic                         counters_r;
  logic        [           3:0] flags_r;
  logic        [AXI_ADDR_W-1:0] address_r;
  logic        [          31:0] length_r;
  result_t                      result_r;
  logic        [          31:0] sequence_r;
  logic        [          31:0] record_seq_r;

  logic                         job_take;
  logic                         beat_done;
  record_t                      record;
  logic        [    BEAT_W-1:0] beat_sel;
  logic        [AXI_DATA_W-1:0] beat_data;

  assign o_job_ready = (state_r == REC_IDLE);
  assign job_take    = i_job_valid && o_job_ready;
  assign beat_done   = (state_r == REC_SEND) && i_rec_ready;

  // -------------------------------------------------------------------------
  // Record words
  // -------------------------------------------------------------------------
  // Counters and the slip flag are read live while the beats go out. They
  // stay still because statistics has stopped and no new measure is armed
  // before the last beat.
  always_comb begin
    record                                  = '0;
    record[WORD_HEAD]                       = {cookie_r, status_r, opcode_r};
    record[WORD_FLAGS][3:0]                 = flags_r;
    record[WORD_FLAGS][11:8]                = cause_r;
    record[WORD_SEQUENCE]                   = record_seq_r;
    record[WORD_ADDRESS]                    = address_r[31:0];
    record[WORD_ADDRESS+1][AXI_ADDR_W-33:0] = address_r[AXI_ADDR_W-1:32];
    record[WORD_LENGTH]                     = length_r;
    for (int i = 0; i < RESULT_WORDS; i++) begin
      record[WORD_RESULT+i] = result_r[i];
    end
    if (counters_r) begin
      record[WORD_FLAGS][FLAG_SATURATED]       = (|i_saturated) | i_pred_err_saturated;
      record[WORD_FLAGS][FLAG_SLIP]            = flags_r[FLAG_SLIP] | i_slip_unresolved;
      record[WORD_SATURATED][NUM_COUNTERS-1:0] = i_saturated;
      record[WORD_SATURATED][CNT_PRED_ERR]     = i_pred_err_saturated;
      record[WORD_PRED_ERR]                    = i_pred_err[31:0];
      record[WORD_PRED_ERR+1]                  = '0;
      record[WORD_PRED_ERR+1][CNT_W-33:0]      = i_pred_err[CNT_W-1:32];
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        record[WORD_COUNTERS+2*i]               = i_counters[i][31:0];
        record[WORD_COUNTERS+2*i+1][CNT_W-33:0] = i_counters[i][CNT_W-1:32];
      end
    end
  end

  always_comb begin
    beat_sel  = (state_r == REC_LOAD) ? '0 : beat_r + 1'b1;
    beat_data = '0;
    for (int b = 0; b < RECORD_BEATS; b++) begin
      if (beat_sel == BEAT_W'(b)) begin
        for (int k = 0; k < WORDS_PER_BEAT; k++) begin
          beat_data[32*k+:32] = record[WORDS_PER_BEAT*b+k];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Job and beat sequencing
  // -------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= REC_IDLE;
      beat_r       <= '0;
      data_r       <= '0;
      opcode_r     <= '0;
      status_r     <= ST_DONE;
      cookie_r     <= '0;
      cause_r      <= DERR_NONE;
      counters_r   <= 1'b0;
      flags_r      <= '0;
      address_r    <= '0;
      length_r     <= '0;
      result_r     <= '0;
      sequence_r   <= '0;
      record_seq_r <= '0;
    end else begin
      case (state_r)
        REC_IDLE: begin
          if (job_take) begin
            state_r      <= REC_LOAD;
            beat_r       <= '0;
            opcode_r     <= i_job_opcode;
            status_r     <= i_job_status;
            cookie_r     <= i_job_cookie;
            cause_r      <= i_job_cause;
            counters_r   <= i_job_counters;
            flags_r      <= i_job_flags;
            address_r    <= i_job_address;
            length_r     <= i_job_length;
            result_r     <= i_job_result;
            record_seq_r <= sequence_r;
            sequence_r   <= sequence_r + 1'b1;
          end
        end
        REC_LOAD: begin
          state_r <= REC_SEND;
          data_r  <= beat_data;
        end
        REC_SEND: begin
          if (beat_done) begin
            if (beat_r == BEAT_W'(RECORD_BEATS - 1)) begin
              state_r <= REC_IDLE;
            end else begin
              beat_r <= beat_sel;
              data_r <= beat_data;
            end
          end
        end
        default: state_r <= REC_IDLE;
      endcase
    end
  end

  always_comb begin
    o_rec_req       = '0;
    o_rec_req.valid = (state_r == REC_SEND);
    o_rec_req.data  = data_r;
  end

  assign o_busy = (state_r != REC_IDLE);
  assign o_wait = (state_r != REC_IDLE) && (beat_r == '0) && i_ring_full;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_req.valid && !i_rec_ready |=> o_rec_req.valid && $stable(
      o_rec_req.data
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |=> state_r == REC_LOAD);

endmodule
