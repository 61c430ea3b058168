// RDI receive to retry: received acks and Naks, and the ack and Nak to send
interface ptm_ack_if #(
    parameter int SEQ_W = ptm_pkg::SEQ_W
);
  // rx_valid pulses once per CRC-good flit with its ack type and ACK_SEQ.
  // ack_sent pulses when a flit passes header insertion with ack_seq; nak_sent when that flit
  // carried the Nak.
  logic             rx_valid;
  logic             rx_nak;
  logic [SEQ_W-1:0] rx_seq;
  logic [SEQ_W-1:0] ack_seq;
  logic             ack_owed;
  logic             nak_req;
  logic             ack_sent;
  logic             nak_sent;

  modport rx(output rx_valid, rx_nak, rx_seq, ack_seq, ack_owed, nak_req, input ack_sent, nak_sent);
  modport tx(input rx_valid, rx_nak, rx_seq, ack_seq, ack_owed, nak_req, output ack_sent, nak_sent);
  modport mon(input rx_valid, rx_nak, rx_seq, ack_seq, ack_owed, nak_req, ack_sent, nak_sent);
endinterface
