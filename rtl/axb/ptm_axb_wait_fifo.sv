// Flop FIFO whose entries each wait for an ordering count to reach the sequence number they were
// queued with. Every entry compares every cycle and keeps a sticky bit once the count has reached
// it, because an entry can wait while the count runs on past half of its range, and a compare
// made only at the head would then read "not reached" again.
module ptm_axb_wait_fifo
  import ptm_axb_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [SEQ_W-1:0] count,

    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    input  logic [      SEQ_W-1:0] push_seq,
    input  logic                   pop,
    output logic [      WIDTH-1:0] pop_data,
    output logic [      SEQ_W-1:0] pop_seq,
    output logic                   pop_reached,
    output logic                   empty,
    output logic                   full,
    output logic [$clog2(DEPTH):0] level
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             do_push;
  logic             do_pop;

  // pointers wrap naturally because DEPTH is a power of two
  assign do_push = push && !full;
  assign do_pop  = pop && !empty;
  assign empty   = (level == '0);
  assign full    = (level == ($clog2(DEPTH) + 1)'(DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (do_push) write_ptr <= write_ptr + 1'b1;
      if (do_pop) read_ptr <= read_ptr + 1'b1;
      if (do_push && !do_pop) level <= level + 1'b1;
      else if (do_pop && !do_push) level <= level - 1'b1;
    end
  end

  // entries and their sticky bits
  logic [WIDTH-1:0] entry       [DEPTH];
  logic [SEQ_W-1:0] entry_seq   [DEPTH];
  logic [DEPTH-1:0] reached_q;
  logic [DEPTH-1:0] reached_now;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic pushed_here;

    assign pushed_here = do_push && (write_ptr == PTR_W'(i));
    assign reached_now[i] = reached_q[i] || seq_reached(count, entry_seq[i]);

    always_ff @(posedge clk) begin
      if (pushed_here) entry[i] <= push_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_seq[i] <= '0;
        reached_q[i] <= 1'b0;
      end else if (pushed_here) begin
        entry_seq[i] <= push_seq;
        reached_q[i] <= seq_reached(count, push_seq);
      end else begin
        reached_q[i] <= reached_now[i];
      end
    end
  end

  // head
  always_comb begin
    pop_data    = entry[0];
    pop_seq     = entry_seq[0];
    pop_reached = reached_now[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (read_ptr == PTR_W'(i)) begin
        pop_data    = entry[i];
        pop_seq     = entry_seq[i];
        pop_reached = reached_now[i];
      end
    end
  end

endmodule
