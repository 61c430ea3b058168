// One transmit class to the transmit arbiter: the head TLP, one beat at a time
interface ptm_axb_tlp_if;
  import ptm_axb_pkg::*;

  // The source shows the head TLP's first beat (sop, with hdr, dcredits, p_clear and ro) and
  // holds it until ready. Once the sop beat is taken, the source shows the TLP's further beats
  // in order, back to back as far as it can, and cannot withdraw them. p_clear is high once every
  // P TLP queued before this entry has started, and the P source drives it high. It may rise
  // while the beat is held. ro is the header's RO bit and matters only for Cpl. withdrawn counts
  // the sops of this class that the arbiter cuts from its output stage in the cycle of a link
  // drop, which the source learns only this way because it handed them over as taken.
  logic                 valid;
  logic                 ready;
  logic                 sop;
  logic                 eop;
  logic [    HDR_W-1:0] hdr;
  logic [   DATA_W-1:0] data;
  logic [DCREDIT_W-1:0] dcredits;
  logic                 p_clear;
  logic                 ro;
  logic [          1:0] withdrawn;

  modport src(output valid, sop, eop, hdr, data, dcredits, p_clear, ro, input ready, withdrawn);
  modport dst(input valid, sop, eop, hdr, data, dcredits, p_clear, ro, output ready, withdrawn);
  modport mon(input valid, ready, sop, eop, hdr, data, dcredits, p_clear, ro, withdrawn);
endinterface
