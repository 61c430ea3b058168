// Ordering counts shared by the units: outbound P TLPs queued, inbound posted writes done
interface ptm_axb_order_if;
  import ptm_axb_pkg::*;

  // p_queued counts P TLPs pushed into the P class and not discarded at a link drop, modulo
  // 2^SEQ_W, so that it equals the count of P sops taken once the P class is empty. posted_done
  // counts, in arrival order, the inbound posted writes that entered the posted buffer and whose
  // B has arrived (or that were discarded at link down), modulo 2^SEQ_W.
  logic [SEQ_W-1:0] p_queued;
  logic [SEQ_W-1:0] posted_done;

  modport ob_write(output p_queued);
  modport ib_write(output posted_done);
  modport reader(input p_queued, posted_done);
endinterface
