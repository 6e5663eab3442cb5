// ---------------------------------------------------------------------------
// wgx_dma_formal.sv  Assertions and covers on the DMA port checks
// ---------------------------------------------------------------------------

// Port view of the checked core, which is read on its own
(* blackbox *)
module wgx_dma_formal_core
  import wgx_dma_formal_pkg::*;
(
    input  logic  i_clk,
    input  free_t i_free,
    output logic  o_aligned,
    output logic  o_boundary,
    output logic  o_fixed,
    output logic  o_window,
    output logic  o_outstanding,
    output logic  o_w_after_aw,
    output logic  o_w_length,
    output logic  o_wstrb,
    output logic  o_aw_held,
    output logic  o_w_held,
    output logic  o_priority,
    output logic  o_cap_open,
    output logic  o_cap_beats,
    output logic  o_cap_abort,
    output logic  o_cap_done,
    output logic  o_cap_region,
    output logic  o_region,
    output logic  o_beat_source,
    output logic  o_discard_beats,
    output logic  o_discard_grant,
    output logic  o_done_beats,
    output logic  o_done_bytes,
    output logic  o_ring,
    output logic  o_reach_outstanding,
    output logic  o_reach_full,
    output logic  o_reach_capture,
    output logic  o_reach_priority,
    output logic  o_reach_scope,
    output logic  o_reach_discard,
    output logic  o_reach_discard_done,
    output logic  o_reach_cap_discard
);
endmodule

module wgx_dma_formal
  import wgx_dma_formal_pkg::*;
#(
    parameter int GROUP = 0
) (
    input logic  i_clk,
    input free_t i_free
);

  logic aligned;
  logic boundary;
  logic fixed;
  logic window;
  logic outstanding;
  logic w_after_aw;
  logic w_length;
  logic wstrb;
  logic aw_held;
  logic w_held;
  logic priority_ok;
  logic cap_open;
  logic cap_beats;
  logic cap_abort;
  logic cap_done;
  logic cap_region;
  logic region;
  logic beat_source;
  logic discard_beats;
  logic discard_grant;
  logic done_beats;
  logic done_bytes;
  logic ring;
  logic reach_outstanding;
  logic reach_full;
  logic reach_capture;
  logic reach_priority;
  logic reach_scope;
  logic reach_discard;
  logic reach_discard_done;
  logic reach_cap_discard;

  wgx_dma_formal_core u_core (
      .i_clk               (i_clk),
      .i_free              (i_free),
      .o_aligned           (aligned),
      .o_boundary          (boundary),
      .o_fixed             (fixed),
      .o_window            (window),
      .o_outstanding       (outstanding),
      .o_w_after_aw        (w_after_aw),
      .o_w_length          (w_length),
      .o_wstrb             (wstrb),
      .o_aw_held           (aw_held),
      .o_w_held            (w_held),
      .o_priority          (priority_ok),
      .o_cap_open          (cap_open),
      .o_cap_beats         (cap_beats),
      .o_cap_abort         (cap_abort),
      .o_cap_done          (cap_done),
      .o_cap_region        (cap_region),
      .o_region            (region),
      .o_beat_source       (beat_source),
      .o_discard_beats     (discard_beats),
      .o_discard_grant     (discard_grant),
      .o_done_beats        (done_beats),
      .o_done_bytes        (done_bytes),
      .o_ring              (ring),
      .o_reach_outstanding (reach_outstanding),
      .o_reach_full        (reach_full),
      .o_reach_capture     (reach_capture),
      .o_reach_priority    (reach_priority),
      .o_reach_scope       (reach_scope),
      .o_reach_discard     (reach_discard),
      .o_reach_discard_done(reach_discard_done),
      .o_reach_cap_discard (reach_cap_discard)
  );

  // Check groups, all of them unless GROUP names one
  localparam bit PORT = GROUP == 0 || GROUP == 1;
  localparam bit REGION = GROUP == 0 || GROUP == 2;
  localparam bit SOURCE = GROUP == 0 || GROUP == 5;
  localparam bit DONE = GROUP == 0 || GROUP == 3;
  localparam bit DISCARD = GROUP == 0 || GROUP == 4;

  always_ff @(posedge i_clk) begin
    if (PORT) begin
      assert (aligned);
      assert (boundary);
      assert (fixed);
      assert (window);
      assert (outstanding);
      assert (w_after_aw);
      assert (w_length);
      assert (wstrb);
      assert (aw_held);
      assert (w_held);
      assert (priority_ok);
      assert (ring);
    end
    if (REGION) begin
      assert (region);
    end
    if (SOURCE) begin
      assert (beat_source);
    end
    if (DISCARD) begin
      assert (discard_beats);
      assert (discard_grant);
    end
    if (DONE) begin
      assert (cap_open);
      assert (cap_beats);
      assert (cap_abort);
      assert (cap_done);
      assert (cap_region);
      assert (done_beats);
      assert (done_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    cover (reach_outstanding);
    cover (reach_full);
    cover (reach_capture);
    cover (reach_priority);
    cover (reach_scope);
    cover (reach_discard);
    cover (reach_discard_done);
    cover (reach_cap_discard);
  end

endmodule
