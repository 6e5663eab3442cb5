// ---------------------------------------------------------------------------
// wgx_avg_xbar.sv  Entry lanes onto the accumulator banks
// ---------------------------------------------------------------------------

module wgx_avg_xbar
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
(
    input  logic                    i_valid,
    input  logic                    i_second,
    input  logic       [BANK_W-1:0] i_period_low,
    input  avg_entry_t              i_entry,
    output logic                    o_split,
    output bank_op_t   [ BANKS-1:0] o_ops
);

  // The lanes behind the period end use banks 0 up. They can meet a bank of
  // the lanes before it only when P mod 16 is 1 to 7 and the entry holds more
  // than P mod 16 lanes. Such an entry is issued in two cycles, the part
  // before the end first (i_second low), then the part after it.
  logic [COUNT_W-1:0] total;
  logic               use_before;
  logic               use_after;

  assign total = i_entry.n_before + i_entry.n_after;
  assign o_split = (i_entry.n_after != '0) && (i_period_low != '0) &&
                   ({1'b0, i_period_low} < {{(BANK_W + 1 - COUNT_W) {1'b0}}, total});
  assign use_before = i_valid && !i_second;
  assign use_after = i_valid && (!o_split || i_second);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [      BANK_W-1:0] offset;
      logic [  LANE_IDX_W-1:0] lane;
      logic [POS_W-BANK_W-1:0] line;
      logic                    is_before;
      logic                    is_after;

      offset = BANK_W'(b) - i_entry.start[BANK_W-1:0];
      is_before = use_before &&
                  ({1'b0, offset} < {{(BANK_W + 1 - COUNT_W) {1'b0}}, i_entry.n_before});
      is_after = use_after && (COUNT_W'(b) < i_entry.n_after);
      line = i_entry.start[POS_W-1:BANK_W] +
             (POS_W - BANK_W)'(BANK_W'(b) < i_entry.start[BANK_W-1:0]);
      if (is_before) begin
        lane = i_entry.first + LANE_IDX_W'(offset);
      end else begin
        lane = i_entry.first + LANE_IDX_W'(i_entry.n_before) + LANE_IDX_W'(b);
      end

      o_ops[b].valid  = is_before || is_after;
      o_ops[b].row    = {i_entry.phase, is_before ? line : '0};
      o_ops[b].sample = i_entry.offs[lane];
    end
  end

endmodule
