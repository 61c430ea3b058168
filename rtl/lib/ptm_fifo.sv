// Flop FIFO with the head word read straight from the storage flops
module ptm_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    input  logic                   pop,
    output logic [      WIDTH-1:0] pop_data,
    output logic                   empty,
    output logic                   full,
    output logic [$clog2(DEPTH):0] level
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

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
    if (!rst_n || flush) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (do_push) write_ptr <= (DEPTH > 1) ? write_ptr + 1'b1 : '0;
      if (do_pop) read_ptr <= (DEPTH > 1) ? read_ptr + 1'b1 : '0;
      if (do_push && !do_pop) level <= level + 1'b1;
      else if (do_pop && !do_push) level <= level - 1'b1;
    end
  end

  // One register per entry with its own write enable, so that no tool takes the storage
  // for a memory and refuses it over the memory size limit.
  logic [WIDTH-1:0] entry[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (do_push && (int'(write_ptr) == i)) entry[i] <= push_data;
    end
  end

  always_comb begin
    pop_data = entry[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (int'(read_ptr) == i) pop_data = entry[i];
    end
  end

endmodule
