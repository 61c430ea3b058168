// Receive parsing to completion receive: completion TLPs beat by beat
interface ptm_axb_rxc_if;
  import ptm_axb_pkg::*;

  // hdr and posted_seq are valid with sop. posted_seq is the count of inbound posted writes
  // that entered the posted buffer before this completion arrived. length_ok is valid with eop
  // and is low when the payload did not match the header's Length.
  logic              valid;
  logic              sop;
  logic              eop;
  logic [ HDR_W-1:0] hdr;
  logic [DATA_W-1:0] data;
  logic [ SEQ_W-1:0] posted_seq;
  logic              length_ok;

  modport rx_parse(output valid, sop, eop, hdr, data, posted_seq, length_ok);
  modport cpl_rx(input valid, sop, eop, hdr, data, posted_seq, length_ok);
endinterface
