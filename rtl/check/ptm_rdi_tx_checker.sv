// Assertions on the RDI transmit FIFO, credits, pick and RDI handshake, bound into ptm_rdi_tx
module ptm_rdi_tx_checker
  import ptm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input ptm_link_e              state,
    input logic                   issue,
    input logic                   credit,
    input logic                   in_valid,
    input logic                   in_beat,
    input logic                   pick,
    input logic                   rdi_lp_valid,
    input logic      [BEAT_W-1:0] rdi_lp_data,
    input logic                   rdi_pl_trdy,
    input logic      [       3:0] write_ptr,
    input logic      [       3:0] read_ptr,
    input logic      [       3:0] free_ptr,
    input logic      [       2:0] reserved,
    input logic                   fifo_write,
    input logic                   load,
    input logic                   head_beat,
    input logic                   out_beat,
    input logic                   head_picked
);

  localparam int FIFO_BEATS = 8;
  localparam int FIFO_FLITS = 4;

  logic              flush;
  logic              active;
  logic              beat_sent;
  logic [       3:0] stored;
  logic              in_expect_q;
  logic              wire_expect_q;
  logic [BEAT_W-1:0] wire_beat0_q;
  logic              head_driven_q;

  assign flush     = state == LINK_RESET;
  assign active    = state == LINK_ACTIVE;
  assign beat_sent = rdi_lp_valid && rdi_pl_trdy;
  assign stored    = write_ptr - free_ptr;

  // beat order references
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_expect_q <= 1'b0;
    end else if (in_valid) begin
      in_expect_q <= !in_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !active) begin
      wire_expect_q <= 1'b0;
    end else if (beat_sent) begin
      wire_expect_q <= !wire_expect_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_sent && !out_beat) wire_beat0_q <= rdi_lp_data;
  end

  // head flit's beat 0 shown on RDI, taken or not, until its beat 1 leaves
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_driven_q <= 1'b0;
    end else if (beat_sent && out_beat) begin
      head_driven_q <= 1'b0;
    end else if (rdi_lp_valid && !out_beat) begin
      head_driven_q <= 1'b1;
    end
  end

  // credits
  issue_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit)
  else $error("rdi_tx: flit issued without a credit");

  reserved_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= 3'(FIFO_FLITS))
  else $error("rdi_tx: more flits reserved than the FIFO holds");

  stored_within_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= {reserved, 1'b0})
  else $error("rdi_tx: FIFO holds beats of flits nobody reserved");

  // incoming beats
  in_beats_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid |-> in_beat == in_expect_q)
  else $error("rdi_tx: incoming beats do not alternate");

  in_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_beat && !flush |=>
      in_valid && in_beat || state == LINK_RESET)
  else $error("rdi_tx: beat 1 did not follow beat 0 on txbeat");

  // output FIFO
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write |-> stored < 4'(FIFO_BEATS))
  else $error("rdi_tx: output FIFO overflow");

  stored_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= 4'(FIFO_BEATS))
  else $error("rdi_tx: output FIFO pointers out of range");

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> read_ptr != write_ptr)
  else $error("rdi_tx: output register loaded from an empty FIFO");

  free_on_flit_start :
  assert property (@(posedge clk) disable iff (!rst_n) !free_ptr[0])
  else $error("rdi_tx: free pointer not at a flit start");

  flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> write_ptr == free_ptr &&
      read_ptr == free_ptr && !rdi_lp_valid)
  else $error("rdi_tx: FIFO not empty after flush");

  rewind_outside_active :
  assert property (@(posedge clk) disable iff (!rst_n) !active |=> read_ptr == free_ptr)
  else $error("rdi_tx: read pointer not rewound outside Active");

  // pick
  pick_only_on_beat0_load :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> load && !head_beat)
  else $error("rdi_tx: pick outside a beat 0 load");

  picked_flit_driven :
  assert property (@(posedge clk) disable iff (!rst_n) head_picked |->
      head_driven_q || rdi_lp_valid && !out_beat)
  else $error("rdi_tx: flit keeps a DLP pick but its beat 0 was never driven");

  // RDI handshake
  valid_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) rdi_lp_valid |-> active)
  else $error("rdi_tx: rdi_lp_valid outside Active");

  valid_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rdi_lp_valid && !rdi_pl_trdy |=>
      rdi_lp_valid && $stable(
      rdi_lp_data
  ) || !active)
  else $error("rdi_tx: beat withdrawn or changed before it was taken");

  wire_beats_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) beat_sent |-> out_beat == wire_expect_q)
  else $error("rdi_tx: RDI beats do not alternate from link-up");

  wire_beat1_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_sent && !out_beat |=> rdi_lp_valid ||
      !active)
  else $error("rdi_tx: beat 1 not ready right after beat 0 left");

  wire_crc_good :
  assert property (@(posedge clk) disable iff (!rst_n) beat_sent && out_beat |->
      rdi_lp_data[B1_CRC_LSB+:32] == ptm_crc_pkg::ptm_crc_flit(
      wire_beat0_q, rdi_lp_data[B1_CRC_COVER_W-1:0]
  ))
  else $error("rdi_tx: flit left with a wrong CRC");

  // cases worth reaching
  cover_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) stored == 4'(FIFO_BEATS));

  cover_beat_held :
  cover property (@(posedge clk) disable iff (!rst_n) rdi_lp_valid && !rdi_pl_trdy);

  cover_half_sent_rewound :
  cover property (@(posedge clk) disable iff (!rst_n) beat_sent && !out_beat ##1 !active);

endmodule

bind ptm_rdi_tx ptm_rdi_tx_checker u_rdi_tx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (ctrl.state),
    .issue       (in.issue),
    .credit      (in.credit),
    .in_valid    (in.valid),
    .in_beat     (in.beat),
    .pick        (pick.pick),
    .rdi_lp_valid(rdi_lp_valid),
    .rdi_lp_data (rdi_lp_data),
    .rdi_pl_trdy (rdi_pl_trdy),
    .write_ptr   (write_ptr_q),
    .read_ptr    (read_ptr_q),
    .free_ptr    (free_ptr_q),
    .reserved    (reserved_q),
    .fifo_write  (fifo_write),
    .load        (load),
    .head_beat   (head_beat),
    .out_beat    (out_beat_q),
    .head_picked (head_picked_q)
);
