// Every arbiter unit to control: counted events and error classes
interface ptm_arb_event_if;
  import ptm_arb_pkg::*;

  ptm_arb_ingress_ev_t ingress[STACKS];
  ptm_arb_flit_tx_ev_t flit_tx;
  ptm_arb_dllp_tx_ev_t dllp_tx;
  ptm_arb_rx_ev_t      rx;

  modport ingress_src(output ingress);
  modport flit_tx_src(output flit_tx);
  modport dllp_tx_src(output dllp_tx);
  modport rx_src(output rx);
  modport ctrl(input ingress, flit_tx, dllp_tx, rx);
endinterface
