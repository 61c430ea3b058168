// Ordering counts shared by the units: outbound P TLPs queued and started, inbound writes done
interface ptm_axb_order_if;
  import ptm_axb_pkg::*;

  // p_queued counts P TLPs pushed into the P class and not discarded at a link drop, modulo
  // 2^SEQ_W, so that it equals p_sent once the P class is empty. p_sent counts the P sops that
  // tx_arb has taken, modulo 2^SEQ_W. posted_done counts, in arrival order, the inbound posted
  // writes that entered the posted buffer and whose B has arrived (or that were discarded at link
  // down), modulo 2^SEQ_W. Each count moves by at most one a cycle.
  logic [SEQ_W-1:0] p_queued;
  logic [SEQ_W-1:0] p_sent;
  logic [SEQ_W-1:0] posted_done;

  modport ob_write(output p_queued);
  modport tx_arb(output p_sent);
  modport ib_write(output posted_done);
  modport reader(input p_queued, p_sent, posted_done);
endinterface
