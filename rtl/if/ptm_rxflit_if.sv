// RDI receive to DLP receive: CRC-good flits, both beats in consecutive cycles
interface ptm_rxflit_if;
  // Every CRC-good flit is passed for its DLP; deliver marks one accepted in sequence.
  logic                       valid;
  logic                       beat;
  logic [ptm_pkg::BEAT_W-1:0] data;
  logic                       deliver;

  modport src(output valid, beat, data, deliver);
  modport dst(input valid, beat, data, deliver);
endinterface
