// One transmit class to the transmit arbiter: the head TLP, one beat at a time
interface ptm_axb_tlp_if;
  import ptm_axb_pkg::*;

  // The source shows the head TLP's first beat (sop, with hdr, dcredits, p_count and ro) and
  // holds it until ready. Once the sop beat is taken, the source shows the TLP's further beats
  // in order, back to back as far as it can, and cannot withdraw them. p_count is p_queued as it
  // stood when the entry was queued; ro is the header's RO bit and matters only for Cpl.
  logic                 valid;
  logic                 ready;
  logic                 sop;
  logic                 eop;
  logic [    HDR_W-1:0] hdr;
  logic [   DATA_W-1:0] data;
  logic [DCREDIT_W-1:0] dcredits;
  logic [    SEQ_W-1:0] p_count;
  logic                 ro;

  modport src(output valid, sop, eop, hdr, data, dcredits, p_count, ro, input ready);
  modport dst(input valid, sop, eop, hdr, data, dcredits, p_count, ro, output ready);
  modport mon(input valid, ready, sop, eop, hdr, data, dcredits, p_count, ro);
endinterface
