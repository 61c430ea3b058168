// Ingress to flit transmit: one stack's flits, head beat first
interface ptm_arb_flit_if #(
    parameter int BEAT_W = ptm_pkg::BEAT_W
);
  // flit_ready: beat 0 is at the head and beat 1 is held or accepted this cycle.
  // pop takes the head beat; once beat 0 is popped, beat 1 is at the head by the next cycle.
  logic              head_valid;
  logic              head_beat;
  logic [BEAT_W-1:0] data;
  logic              flit_ready;
  logic              pop;

  modport src(output head_valid, head_beat, data, flit_ready, input pop);
  modport dst(input head_valid, head_beat, data, flit_ready, output pop);
  modport mon(input head_valid, head_beat, data, flit_ready, pop);
endinterface
