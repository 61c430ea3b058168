// Assertions bound into every ptm_axb_wait_fifo
module ptm_axb_wait_fifo_checker
  import ptm_axb_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [SEQ_W-1:0] count,

    input logic                     push,
    input logic                     pop,
    input logic [        WIDTH-1:0] pop_data,
    input logic [        SEQ_W-1:0] pop_seq,
    input logic                     pop_reached,
    input logic                     empty,
    input logic                     full,
    input logic [  $clog2(DEPTH):0] level,
    input logic [$clog2(DEPTH)-1:0] read_ptr,
    input logic [        SEQ_W-1:0] entry_seq  [DEPTH],
    input logic [        DEPTH-1:0] reached_q
);

  localparam int LEVEL_W = $clog2(DEPTH) + 1;
  localparam int PTR_W = $clog2(DEPTH);

  logic pushed;
  logic popped;

  assign pushed = push && !full;
  assign popped = pop && !empty;

  // An entry still waiting has its count ahead of the running count by at most half the
  // sequence space, which is what makes a compare in every cycle exact.
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0] wait_in_range;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [PTR_W-1:0] offset;
    logic [SEQ_W-1:0] behind;

    assign offset = PTR_W'(i) - read_ptr;
    assign live[i] = (LEVEL_W'(offset) < level);
    assign behind = entry_seq[i] - count;
    assign wait_in_range[i] = reached_q[i] || !behind[SEQ_W-1];
  end

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // users
  a_no_push_full :
  assert property (push |-> !full)
  else $error("wait FIFO pushed while full");

  a_no_pop_empty :
  assert property (pop |-> !empty)
  else $error("wait FIFO popped while empty");

  // level and flags
  a_level :
  assert property ((level <= LEVEL_W'(DEPTH)) && (empty == (level == '0))
      && (full == (level == LEVEL_W'(DEPTH))))
  else $error("wait FIFO level %0d and flags disagree", $sampled(level));

  a_level_step :
  assert property (1'b1 |=> level == $past(level + LEVEL_W'(pushed) - LEVEL_W'(popped)))
  else $error("wait FIFO level does not follow push and pop");

  // head word and its bit
  a_head_stable :
  assert property (!empty && !pop |=> $stable(pop_data) && $stable(pop_seq))
  else $error("wait FIFO head changed without a pop");

  a_head_sticky :
  assert property (!empty && !pop && pop_reached |=> pop_reached)
  else $error("wait FIFO head fell back to waiting");

  a_wait_in_range :
  assert property ((live & ~wait_in_range) == '0)
  else $error("wait FIFO entry waits for a count more than half the sequence space away");

  c_push_reached :
  cover property (pushed && empty ##1 pop_reached);

  c_wait :
  cover property (!empty && !pop_reached ##1 pop_reached);

endmodule

bind ptm_axb_wait_fifo ptm_axb_wait_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wait_fifo_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .count      (count),
    .push       (push),
    .pop        (pop),
    .pop_data   (pop_data),
    .pop_seq    (pop_seq),
    .pop_reached(pop_reached),
    .empty      (empty),
    .full       (full),
    .level      (level),
    .read_ptr   (read_ptr),
    .entry_seq  (entry_seq),
    .reached_q  (reached_q)
);
