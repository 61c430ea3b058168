// Receive parsing to inbound reads: non-posted requests in arrival order, header credits back
interface ptm_axb_np_if;
  import ptm_axb_pkg::*;

  // push queues one entry; credits guarantee room. free_nph returns one NPH credit when an
  // entry leaves the queue (its AR issued, or its completion formed without one).
  logic          push;
  ptm_np_entry_t entry;
  logic          free_nph;

  modport rx_parse(output push, entry, input free_nph);
  modport ib_read(input push, entry, output free_nph);
endinterface
