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

  logic pushed;
  logic popped;

  assign pushed = push && !full;
  assign popped = pop && !empty;

  // Checks are disabled on the sampled reset. A testbench may drive rst_n at the clock edge,
  // and the current value would then turn the checks on one edge before the design leaves reset.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // users
  no_push_when_full :
  assert property (push |-> !full)
  else $error("fifo pushed while full");

  no_pop_when_empty :
  assert property (pop |-> !empty)
  else $error("fifo popped while empty");

  // level and flags
  level_in_range :
  assert property (level <= LEVEL_W'(DEPTH))
  else $error("fifo level above depth");

  empty_matches_level :
  assert property (empty == (level == '0))
  else $error("fifo empty flag disagrees with level");

  full_matches_level :
  assert property (full == (level == LEVEL_W'(DEPTH)))
  else $error("fifo full flag disagrees with level");

  level_follows_push_pop :
  assert property (!flush |=> level == $past(level + LEVEL_W'(pushed) - LEVEL_W'(popped)))
  else $error("fifo level does not follow push and pop");

  flush_empties :
  assert property (flush |=> empty)
  else $error("fifo not empty after flush");

  // head word
  head_stable :
  assert property (!empty && !pop && !flush |=> $stable(pop_data))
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
