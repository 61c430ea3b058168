// Message flits between control, flit transmit and receive
interface ptm_arb_msg_if;
  import ptm_arb_pkg::*;

  // transmit: grant pulses in the cycle whose edge loads the message's beat 0 into the output
  // register, and reset selects RESET(N) over ACTIVE(N). An owed RESET(N) holds until its
  // grant, but an owed ACTIVE(N) is withdrawn by a disable or the link leaving Active.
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
