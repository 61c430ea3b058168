// Assertions bound into every ptm_fifo
module ptm_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   push,
    input logic                   pop,
    input logic [      WIDTH-1:0] pop_data,
    input logic                   empty,
    input logic                   full,
    input logic [$clog2(DEPTH):0] level
);

  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  // users
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("fifo pushed while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("fifo popped while empty");

  // level and flags
  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("fifo level above depth");

  empty_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level == '0))
  else $error("fifo empty flag disagrees with level");

  full_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == LEVEL_W'(DEPTH)))
  else $error("fifo full flag disagrees with level");

  level_follows_push_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> level == $past(
      level
  ) + LEVEL_W'($past(
      push && !full
  )) - LEVEL_W'($past(
      pop && !empty
  )))
  else $error("fifo level does not follow push and pop");

  flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> empty)
  else $error("fifo not empty after flush");

  // head word
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop && !flush |=> $stable(
      pop_data
  ))
  else $error("fifo head changed without a pop");

endmodule

bind ptm_fifo ptm_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .push    (push),
    .pop     (pop),
    .pop_data(pop_data),
    .empty   (empty),
    .full    (full),
    .level   (level)
);
