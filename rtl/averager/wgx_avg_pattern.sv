// ---------------------------------------------------------------------------
// wgx_avg_pattern.sv  Pattern bits from position P - 32 on
// ---------------------------------------------------------------------------

module wgx_avg_pattern
  import wgx_pkg::*;
  import wgx_avg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_start,
    input pattern_e                i_pattern,
    input logic     [PERIOD_W-1:0] i_period,

    // Bit stream, one bit taken in each cycle with valid and ready
    input  logic i_ready,
    output logic o_valid,
    output logic o_bit,

    // User pattern read port, data one cycle after the address
    output logic [ 6:0] o_user_raddr,
    input  logic [31:0] i_user_rdata
);

  localparam int PRBS_W = 11;
  localparam int REWIND = LAG_REACH;
  localparam int REWIND_W = $clog2(REWIND + 1);
  localparam int WORD_BITS = 32;
  localparam int BIT_W = 5;

  logic                user;
  logic                take;

  // -------------------------------------------------------------------------
  // PRBS generator
  // -------------------------------------------------------------------------
  // The window holds a(k) to a(k + n - 1), a(k) in bit 0. It starts all ones
  // at position 0 and is stepped back 32 times to reach position P - 32.
  logic [  PRBS_W-1:0] window_r;
  logic [  PRBS_W-1:0] forward;
  logic [  PRBS_W-1:0] backward;
  logic [REWIND_W-1:0] rewind_r;
  logic                prbs_on_r;

  always_comb begin
    case (i_pattern)
      PAT_PRBS7: begin
        forward  = {4'b0, window_r[0] ^ window_r[1], window_r[6:1]};
        backward = {4'b0, window_r[5:0], window_r[6] ^ window_r[0]};
      end
      PAT_PRBS9: begin
        forward  = {2'b0, window_r[0] ^ window_r[4], window_r[8:1]};
        backward = {2'b0, window_r[7:0], window_r[8] ^ window_r[3]};
      end
      default: begin
        forward  = {window_r[0] ^ window_r[2], window_r[10:1]};
        backward = {window_r[9:0], window_r[10] ^ window_r[1]};
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r  <= '0;
      rewind_r  <= '0;
      prbs_on_r <= 1'b0;
    end else if (i_start) begin
      window_r  <= '1;
      rewind_r  <= REWIND_W'(REWIND);
      prbs_on_r <= !user;
    end else if (rewind_r != '0) begin
      window_r <= backward;
      rewind_r <= rewind_r - 1'b1;
    end else if (take && !user) begin
      window_r <= forward;
    end
  end

  // -------------------------------------------------------------------------
  // User pattern words
  // -------------------------------------------------------------------------
  // A word is asked for when the position enters it. The address register
  // leaves in the next cycle, and the word comes back one cycle later.
  logic [    POS_W-1:0] position_r;
  logic [    POS_W-1:0] position_next;
  logic [    POS_W-1:0] start_position;
  logic [WORD_BITS-1:0] word_r;
  logic                 word_valid_r;
  logic                 asked_r;
  logic                 pending_r;
  logic [          6:0] raddr_r;
  logic                 user_on_r;

  assign user           = (i_pattern == PAT_USER);
  assign start_position = POS_W'(i_period - PERIOD_W'(LAG_REACH));
  assign position_next  = (PERIOD_W'(position_r) == i_period - 1'b1) ? '0 : position_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r   <= '0;
      word_r       <= '0;
      word_valid_r <= 1'b0;
      asked_r      <= 1'b0;
      pending_r    <= 1'b0;
      raddr_r      <= '0;
      user_on_r    <= 1'b0;
    end else begin
      asked_r   <= 1'b0;
      pending_r <= asked_r;
      if (pending_r) begin
        word_r       <= i_user_rdata;
        word_valid_r <= 1'b1;
      end

      if (i_start) begin
        position_r   <= start_position;
        raddr_r      <= 7'(start_position[POS_W-1:BIT_W]);
        asked_r      <= user;
        pending_r    <= 1'b0;
        word_valid_r <= 1'b0;
        user_on_r    <= user;
      end else if (take && user) begin
        position_r <= position_next;
        if (position_next[BIT_W-1:0] == '0) begin
          raddr_r      <= 7'(position_next[POS_W-1:BIT_W]);
          asked_r      <= 1'b1;
          word_valid_r <= 1'b0;
        end
      end
    end
  end

  assign o_user_raddr = raddr_r;

  // -------------------------------------------------------------------------
  // Output
  // -------------------------------------------------------------------------
  always_comb begin
    if (user_on_r) begin
      o_valid = word_valid_r;
      o_bit   = word_r[position_r[BIT_W-1:0]];
    end else begin
      o_valid = prbs_on_r && (rewind_r == '0);
      o_bit   = window_r[0];
    end
  end

  assign take = o_valid && i_ready;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> i_period > PERIOD_W'(LAG_REACH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   user_on_r |-> PERIOD_W'(position_r) < i_period);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !word_valid_r);

endmodule
