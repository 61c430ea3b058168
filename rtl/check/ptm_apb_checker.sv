// APB transfer rules, bound into every control unit
module ptm_apb_checker #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic                pready,
    input logic                pslverr
);

  logic transfer_done;

  assign transfer_done = psel && penable && pready;

  // Checks follow the sampled reset, because a testbench may drive rst_n at the clock edge and
  // the current value would turn them on one edge early.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // master
  enable_needs_select :
  assert property (penable |-> psel)
  else $error("penable without psel");

  setup_then_access :
  assert property (psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  request_stable :
  assert property (psel && !transfer_done |=> $stable({pwrite, paddr, pwdata, pstrb}))
  else $error("APB request changed before the transfer completed");

  // slave
  ready_is_reset :
  assert property (disable iff (1'b0) pready == rst_n)
  else $error("pready differs from rst_n");

  error_only_in_access :
  assert property (pslverr |-> psel && penable)
  else $error("pslverr outside an access phase");

endmodule
