// ---------------------------------------------------------------------------
// wgx_gate_qual.sv  Read gate spacing and reset qualifier
// ---------------------------------------------------------------------------

module wgx_gate_qual
  import wgx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_read_gate,
    output logic o_read_gate
);

  localparam int GAP_W = $clog2(GATE_GAP_MIN + 1);
  localparam int RISE_W = $clog2(GATE_RISE_MIN + 1);

  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(GATE_GAP_MIN);
  localparam logic [RISE_W-1:0] RISE_FULL = RISE_W'(GATE_RISE_MIN);

  // -------------------------------------------------------------------------
  // Hold-off counters
  // -------------------------------------------------------------------------
  logic              armed_r;
  logic              gate_r;
  logic              allow_r;
  logic [ GAP_W-1:0] low_r;
  logic [RISE_W-1:0] since_r;

  logic              gate;
  logic              rise;
  logic              armed_nxt;
  logic [ GAP_W-1:0] low_nxt;
  logic [RISE_W-1:0] since_nxt;
  logic              allow_nxt;

  // The pin passes through one gate, so the qualified gate keeps the timing
  // of i_read_gate against i_sample.
  assign gate = i_read_gate && allow_r;
  assign rise = gate && !gate_r;

  always_comb begin
    armed_nxt = armed_r || !i_read_gate;
    low_nxt   = gate ? '0 : ((low_r == GAP_FULL) ? low_r : low_r + 1'b1);
    since_nxt = rise ? RISE_W'(1) : ((since_r == RISE_FULL) ? since_r : since_r + 1'b1);
    allow_nxt = armed_nxt && (gate || ((low_nxt == GAP_FULL) && (since_nxt == RISE_FULL)));
  end

  // A gate open through reset is held low until the pin has been low, and
  // the counters leave reset full, so the first gate after it is not delayed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      gate_r  <= 1'b0;
      allow_r <= 1'b0;
      low_r   <= GAP_FULL;
      since_r <= RISE_FULL;
    end else begin
      armed_r <= armed_nxt;
      gate_r  <= gate;
      allow_r <= allow_nxt;
      low_r   <= low_nxt;
      since_r <= since_nxt;
    end
  end

  assign o_read_gate = gate;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (GATE_GAP_MIN < 1 || GATE_RISE_MIN <= GATE_GAP_MIN) begin : g_bad_spacing
    $error("wgx_gate_qual: GATE_RISE_MIN must exceed GATE_GAP_MIN, which must be nonzero");
  end

  // The qualified gate never opens outside the pin and keeps the spacing.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_read_gate || i_read_gate);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rise || (low_r == GAP_FULL));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rise || (since_r == RISE_FULL));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gate_r && i_read_gate) || o_read_gate);

endmodule
