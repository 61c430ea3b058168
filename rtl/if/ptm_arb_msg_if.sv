// Message flits between control, flit transmit and receive
interface ptm_arb_msg_if;
  import ptm_arb_pkg::*;

  // transmit: req holds until grant, which pulses in the cycle the message's beat 0 is
  // loaded into the output register; reset selects RESET(N) over ACTIVE(N)
  logic [STACKS-1:0] req;
  logic [STACKS-1:0] reset;
  logic [STACKS-1:0] grant;

  // receive: one pulse per message flit whose beat 1 has arrived
  logic              rx_valid;
  logic              rx_stack;
  logic [       7:0] rx_code;

  modport ctrl(output req, reset, input grant, rx_valid, rx_stack, rx_code);
  modport tx(input req, reset, output grant);
  modport rx(output rx_valid, rx_stack, rx_code);
endinterface
