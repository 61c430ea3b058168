// Every unit to control: counted events, error log fields and status levels
interface ptm_event_if;
  import ptm_pkg::*;

  ptm_fdi_tx_ev_t  fdi_tx;
  ptm_dllp_tx_ev_t dllp_tx;
  ptm_retry_ev_t   retry;
  ptm_rdi_tx_ev_t  rdi_tx;
  ptm_rdi_rx_ev_t  rdi_rx;
  ptm_dlp_rx_ev_t  dlp_rx;

  modport fdi_tx_src(output fdi_tx);
  modport dllp_tx_src(output dllp_tx);
  modport retry_src(output retry);
  modport rdi_tx_src(output rdi_tx);
  modport rdi_rx_src(output rdi_rx);
  modport dlp_rx_src(output dlp_rx);
  modport ctrl(input fdi_tx, dllp_tx, retry, rdi_tx, rdi_rx, dlp_rx);
endinterface
