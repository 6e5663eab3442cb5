// ---------------------------------------------------------------------------
// wgx_chk_pkg.sv  Checker lock run record and lane functions
// ---------------------------------------------------------------------------

package wgx_chk_pkg;

  import wgx_pkg::*;

  // A run counter as the bits it still needs, with the lane that reaches
  // them in the next block decoded ahead. lane is zero when need is above
  // one block.
  typedef struct packed {
    logic [15:0]      need;
    logic [LANES-1:0] lane;
  } run_t;

  // alignment tried at priority rank k: 0, -1, +1, -2, +2 and so on
  function automatic int rank_slip(int k);
    return (k % 2 == 1) ? -((k + 1) / 2) : (k / 2);
  endfunction

  function automatic run_t make_run(logic [15:0] need);
    run_t run;
    run.need = need;
    for (int j = 0; j < LANES; j++) begin
      run.lane[j] = need == 16'(j + 1);
    end
    return run;
  endfunction

  function automatic logic [LANES-1:0] first_lane(logic [LANES-1:0] lanes);
    logic [LANES-1:0] first;
    for (int j = 0; j < LANES; j++) begin
      first[j] = lanes[j] && ((lanes & LANES'((1 << j) - 1)) == '0);
    end
    return first;
  endfunction

  // lanes strictly after the marked one
  function automatic logic [LANES-1:0] after_lane(logic [LANES-1:0] marked);
    logic [LANES-1:0] after;
    for (int j = 0; j < LANES; j++) begin
      after[j] = (marked & LANES'((1 << j) - 1)) != '0;
    end
    return after;
  endfunction

  function automatic logic [COUNT_W-1:0] lane_index(logic [LANES-1:0] marked);
    logic [COUNT_W-1:0] index;
    index = '0;
    for (int j = 0; j < LANES; j++) begin
      index = index | (marked[j] ? COUNT_W'(j) : '0);
    end
    return index;
  endfunction

  function automatic logic [LANES-1:0] lane_mark(logic [COUNT_W-1:0] index);
    logic [LANES-1:0] marked;
    for (int j = 0; j < LANES; j++) begin
      marked[j] = index == COUNT_W'(j);
    end
    return marked;
  endfunction

  function automatic run_t pick_run(run_t [LANES:0] table_in, logic [COUNT_W-1:0] index);
    run_t picked;
    picked = '0;
    for (int k = 0; k <= LANES; k++) begin
      picked = picked | ((index == COUNT_W'(k)) ? table_in[k] : '0);
    end
    return picked;
  endfunction

  function automatic logic [15:0] pick_value(logic [LANES:0][15:0] table_in,
                                             logic [COUNT_W-1:0] index);
    logic [15:0] picked;
    picked = '0;
    for (int k = 0; k <= LANES; k++) begin
      picked = picked | ((index == COUNT_W'(k)) ? table_in[k] : '0);
    end
    return picked;
  endfunction

  // ones of a block as a tree of adders, so counts up to each lane run side
  // by side instead of in a chain
  function automatic logic [COUNT_W-1:0] count_ones(logic [LANES-1:0] lanes);
    logic [LANES/2-1:0][1:0] pair;
    logic [LANES/4-1:0][2:0] quad;
    for (int i = 0; i < LANES / 2; i++) begin
      pair[i] = {1'b0, lanes[2*i]} + {1'b0, lanes[2*i+1]};
    end
    for (int i = 0; i < LANES / 4; i++) begin
      quad[i] = {1'b0, pair[2*i]} + {1'b0, pair[2*i+1]};
    end
    return {1'b0, quad[0]} + {1'b0, quad[1]};
  endfunction

  function automatic logic [LANES-1:0] upto_lane(int j);
    return LANES'((2 << j) - 1);
  endfunction

  // error counts are at most one block, so a limit is cut to four bits
  function automatic logic [COUNT_W-1:0] limit4(logic [15:0] value);
    return (value[15:COUNT_W] != '0) ? '1 : value[COUNT_W-1:0];
  endfunction

endpackage
