// Assertions on FDI transmit ingress, bound into every ptm_fdi_tx
module ptm_fdi_tx_checker
  import ptm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input ptm_link_e              state,
    input logic                   mode_lo,
    input logic                   fdi_lp_valid,
    input logic                   fdi_pl_trdy,
    input logic                   fifo_full,
    input logic                   head_valid,
    input logic                   head_beat,
    input logic      [BEAT_W-1:0] head_data,
    input logic                   flit_ready,
    input logic                   dlp_fixed,
    input logic                   pop
);

  localparam int DLP_W = 8 * (CRC_BYTE - DLP_BYTE);
  localparam int CRC_W = 8 * (FLIT_BYTES - CRC_BYTE);

  logic accept;
  assign accept = fdi_lp_valid && fdi_pl_trdy;

  // handshake
  trdy_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) fdi_pl_trdy |-> state == LINK_ACTIVE);

  accept_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !fifo_full);

  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  pop_beat0_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !head_beat |-> flit_ready);

  ready_at_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> head_valid && !head_beat);

  // stripped fields
  beat0_fields_clear :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_beat |->
      head_data[HDR_NAK_BIT:HDR_KIND_LSB] == '0 && head_data[B0_SEQ_LSB+:8] == '0
      && head_data[B0_ACK_LSB+:8] == '0);

  beat0_flag_is_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |->
      head_data[HDR_DLP_FLAG_BIT] == dlp_fixed);

  beat1_crc_clear :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_beat |->
      head_data[B1_CRC_LSB+:CRC_W] == '0);

  beat1_dlp_clear :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_beat && !dlp_fixed |->
      head_data[B1_DLP_LSB+:DLP_W] == '0);

  // marker
  fixed_only_standard :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready && mode_lo |-> !dlp_fixed);

endmodule

bind ptm_fdi_tx ptm_fdi_tx_checker u_fdi_tx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (ctrl.state),
    .mode_lo     (ctrl.mode_lo),
    .fdi_lp_valid(fdi_lp_valid),
    .fdi_pl_trdy (fdi_pl_trdy),
    .fifo_full   (full),
    .head_valid  (out.head_valid),
    .head_beat   (out.head_beat),
    .head_data   (out.data),
    .flit_ready  (out.flit_ready),
    .dlp_fixed   (out.dlp_fixed),
    .pop         (out.pop)
);
