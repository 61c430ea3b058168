// Retry to RDI transmit: header-complete beats and flit credits
interface ptm_txbeat_if #(
    parameter int BEAT_W = ptm_pkg::BEAT_W
);
  // issue: the arbiter starts a flit this cycle and takes one credit.
  // credit: the output FIFO has room for one more whole flit beyond all issued ones.
  logic              issue;
  logic              credit;
  logic              valid;
  logic              beat;
  logic [BEAT_W-1:0] data;
  logic              dlp_fixed;
  logic              replay;

  modport src(output issue, valid, beat, data, dlp_fixed, replay, input credit);
  modport dst(input issue, valid, beat, data, dlp_fixed, replay, output credit);
  modport mon(input issue, credit, valid, beat, data, dlp_fixed, replay);
endinterface
