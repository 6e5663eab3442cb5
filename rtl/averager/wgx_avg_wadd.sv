// ---------------------------------------------------------------------------
// wgx_avg_wadd.sv  Wide adder in chunks, one chunk a cycle
// ---------------------------------------------------------------------------

module wgx_avg_wadd #(
    parameter int WIDTH = 64,
    parameter int CHUNK = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_start,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic             o_done,
    output logic [WIDTH-1:0] o_sum
);

  localparam int STEPS = WIDTH / CHUNK;
  localparam int STEP_W = $clog2(STEPS + 1);

  logic [ WIDTH-1:0] a_r;
  logic [ WIDTH-1:0] b_r;
  logic [ WIDTH-1:0] sum_r;
  logic              carry_r;
  logic [STEP_W-1:0] left_r;
  logic [   CHUNK:0] part;

  assign part = {1'b0, a_r[CHUNK-1:0]} + {1'b0, b_r[CHUNK-1:0]} + (CHUNK + 1)'(carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r     <= '0;
      b_r     <= '0;
      sum_r   <= '0;
      carry_r <= 1'b0;
      left_r  <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start) begin
        a_r     <= i_a;
        b_r     <= i_b;
        carry_r <= i_carry;
        left_r  <= STEP_W'(STEPS);
      end else if (left_r != '0) begin
        a_r     <= a_r >> CHUNK;
        b_r     <= b_r >> CHUNK;
        sum_r   <= {part[CHUNK-1:0], sum_r[WIDTH-1:CHUNK]};
        carry_r <= part[CHUNK];
        left_r  <= left_r - 1'b1;
        o_done  <= (left_r == STEP_W'(1));
      end
    end
  end

  assign o_sum = sum_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  if (WIDTH % CHUNK != 0) begin : g_bad_chunk
    $error("wgx_avg_wadd: WIDTH %0d is not a multiple of CHUNK %0d", WIDTH, CHUNK);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> left_r == '0);

endmodule
