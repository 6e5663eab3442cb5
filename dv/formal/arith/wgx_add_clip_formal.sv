// ---------------------------------------------------------------------------
// wgx_add_clip_formal.sv  Saturating pair adder against the plain sum
// ---------------------------------------------------------------------------

module wgx_add_clip_formal (
    input logic [15:0] i_sum,
    input logic [15:0] i_carry
);

  localparam int WIDTH = 16;
  localparam int SHIFT = 4;
  localparam int OUT_W = 6;

  logic signed [OUT_W-1:0] value;
  logic signed [WIDTH-1:0] total;
  logic signed [WIDTH-1:0] shifted;

  wgx_add_clip #(
      .WIDTH(WIDTH),
      .SHIFT(SHIFT),
      .OUT_W(OUT_W)
  ) u_clip (
      .i_sum  (i_sum),
      .i_carry(i_carry),
      .o_value(value)
  );

  assign total   = i_sum + i_carry;
  assign shifted = total >>> SHIFT;

  always_comb begin
    if (shifted > WIDTH'(31)) assert (value == OUT_W'(31));
    else if (shifted < -WIDTH'(32)) assert (value == -OUT_W'(32));
    else assert (value == OUT_W'(shifted));
  end

endmodule
