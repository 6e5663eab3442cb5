// ---------------------------------------------------------------------------
// wgx_avg_xbar_formal.sv  Every entry lane reaches its own bank and row once
// ---------------------------------------------------------------------------

module wgx_avg_xbar_formal
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
(
    input avg_entry_t                i_entry,
    input logic       [PERIOD_W-1:0] i_period
);

  // Both cycles of an entry are built side by side from one free entry. Lane
  // l carries the value l, so a bank operation names the lane it took. The
  // entry obeys what the pass control issues: at most eight lanes from lane
  // first on, a period of 127 to 2,047, and lanes after the period end only
  // when the lanes before it reach the end exactly.
  localparam int CYCLES = 2;

  avg_entry_t                       entry;
  logic                             split;
  logic       [CYCLES-1:0]          split_seen;
  bank_op_t   [CYCLES-1:0][BANKS-1:0] ops;
  logic       [COUNT_W-1:0]         total;

  always_comb begin
    entry = i_entry;
    for (int l = 0; l < LANES; l++) begin
      entry.offs[l] = tsamp_t'(l);
    end
  end

  for (genvar c = 0; c < CYCLES; c++) begin : g_cycle
    wgx_avg_xbar u_xbar (
        .i_valid     (1'b1),
        .i_second    (c == 1),
        .i_period_low(i_period[BANK_W-1:0]),
        .i_entry     (entry),
        .o_split     (split_seen[c]),
        .o_ops       (ops[c])
    );
  end

  assign split = split_seen[0];
  assign total = entry.n_before + entry.n_after;

  // -------------------------------------------------------------------------
  // Legal entries
  // -------------------------------------------------------------------------
  always_comb begin
    assume (i_period >= PERIOD_W'(127) && i_period <= PERIOD_W'(2047));
    assume (entry.n_before <= COUNT_W'(LANES) && entry.n_after <= COUNT_W'(LANES));
    assume ({1'b0, entry.n_before} + {1'b0, entry.n_after} <= (COUNT_W + 1)'(LANES));
    assume ({1'b0, entry.first} + {1'b0, total} <= (COUNT_W + 1)'(LANES));
    assume (PERIOD_W'(entry.start) + PERIOD_W'(entry.n_before) <= i_period);
    assume (entry.n_after == '0 ||
            PERIOD_W'(entry.start) + PERIOD_W'(entry.n_before) == i_period);
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  always_comb begin
    int issued;
    int found;
    issued = 0;
    assert (split_seen[1] == split);
    for (int c = 0; c < CYCLES; c++) begin
      // the second cycle exists only for a split entry
      if (c == 0 || split) begin
        for (int b = 0; b < BANKS; b++) begin
          if (ops[c][b].valid) begin
            int lane;
            int index;
            int position;
            issued++;
            lane  = int'(ops[c][b].sample);
            index = lane - int'(entry.first);
            assert (index >= 0 && index < int'(total));
            if (index < int'(entry.n_before)) begin
              position = int'(entry.start) + index;
              assert (!split || c == 0);
            end else begin
              position = index - int'(entry.n_before);
              assert (!split || c == 1);
            end
            assert (b == position % BANKS);
            assert (ops[c][b].row == {entry.phase, (POS_W - BANK_W)'(position / BANKS)});
          end
        end
      end
    end
    assert (issued == int'(total));

    // no lane twice
    for (int l = 0; l < LANES; l++) begin
      found = 0;
      for (int c = 0; c < CYCLES; c++) begin
        for (int b = 0; b < BANKS; b++) begin
          if ((c == 0 || split) && ops[c][b].valid && int'(ops[c][b].sample) == l) begin
            found++;
          end
        end
      end
      assert (found <= 1);
    end

    // a split only where the two parts meet on a bank
    if (split) begin
      assert (i_period[BANK_W-1:0] != '0 && i_period[BANK_W-1:0] < BANK_W'(8));
    end
  end

endmodule
