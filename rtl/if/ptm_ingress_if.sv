// FDI transmit to retry: whole new flits, head beat first
interface ptm_ingress_if #(
    parameter int BEAT_W = ptm_pkg::BEAT_W
);
  // flit_ready: beat 0 is at the head and beat 1 is held or accepted this cycle.
  // pop takes the head beat; beat 1 is popped the cycle after beat 0 and is then at the head.
  logic              head_valid;
  logic              head_beat;
  logic [BEAT_W-1:0] data;
  logic              flit_ready;
  logic              dlp_fixed;
  logic              pop;

  modport src(output head_valid, head_beat, data, flit_ready, dlp_fixed, input pop);
  modport dst(input head_valid, head_beat, data, flit_ready, dlp_fixed, output pop);
  modport mon(input head_valid, head_beat, data, flit_ready, dlp_fixed, pop);
endinterface
