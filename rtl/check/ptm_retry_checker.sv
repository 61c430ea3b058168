// Assertions on the retry arbiter, sequence state and replay order, bound into every ptm_retry
module ptm_retry_checker #(
    parameter int DEPTH = ptm_pkg::RETRY_DEPTH,
    parameter int SEQ_W = ptm_pkg::SEQ_W,
    parameter int IDX_W = $clog2(DEPTH)
) (
    input logic                           clk,
    input logic                           rst_n,
    input ptm_pkg::ptm_link_e             state,
    input logic                           pop,
    input logic                           head_valid,
    input logic                           head_beat,
    input logic                           flit_ready,
    input logic                           issue,
    input logic                           credit,
    input logic                           valid,
    input logic                           beat,
    input logic               [      1:0] header_kind,
    input logic               [SEQ_W-1:0] header_seq,
    input logic                           ack_sent,
    input logic                           nak_sent,
    input logic                           nak_req,
    input logic                           rx_valid,
    input logic                           rx_nak,
    input logic                           nak_counted,
    input logic               [SEQ_W-1:0] next_seq,
    input logic               [SEQ_W-1:0] last_seq,
    input logic               [SEQ_W-1:0] acked,
    input logic               [SEQ_W-1:0] unacked,
    input logic                           replay_active,
    input logic               [SEQ_W-1:0] replay_seq,
    input logic                           replay_jump,
    input logic                           start_new,
    input logic                           start_replay,
    input logic                           beat1_replay,
    input logic                           bank0_en,
    input logic                           bank0_we,
    input logic               [IDX_W-1:0] bank0_addr,
    input logic                           bank1_en,
    input logic                           bank1_we,
    input logic               [IDX_W-1:0] bank1_addr
);

  import ptm_pkg::LINK_RESET;
  import ptm_pkg::LINK_ACTIVE;
  import ptm_pkg::KIND_PAYLOAD;
  import ptm_pkg::KIND_NOP;

  localparam logic [SEQ_W-1:0] SEQ_ONE = SEQ_W'(1);
  localparam logic [SEQ_W-1:0] DEPTH_SEQ = SEQ_W'(DEPTH);

  logic             flush;
  logic             start_payload;
  logic [SEQ_W-1:0] start_seq;
  logic [SEQ_W-1:0] issued_seq_q;
  logic             issued_payload_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic             have_last_q;
  logic             jumped_q;
  logic             bank0_read_q;
  logic [IDX_W-1:0] bank0_addr_q;
  logic             bank1_read_q;
  logic [IDX_W-1:0] bank1_addr_q;
  logic [IDX_W-1:0] replay_entry_q;

  assign flush = (state == LINK_RESET);
  assign start_payload = start_new || start_replay;
  assign start_seq = start_replay ? replay_seq : next_seq;

  // issue-side reference for the header and for sequence order
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      have_last_q      <= 1'b0;
      jumped_q         <= 1'b0;
      last_seq_q       <= '0;
      issued_seq_q     <= '0;
      issued_payload_q <= 1'b0;
    end else begin
      if (issue) begin
        issued_seq_q     <= start_payload ? start_seq : next_seq - SEQ_ONE;
        issued_payload_q <= start_payload;
      end
      if (start_payload) begin
        have_last_q <= 1'b1;
        last_seq_q  <= start_seq;
        jumped_q    <= replay_jump;
      end else begin
        jumped_q <= jumped_q || replay_jump;
      end
    end
  end

  // bank reads and the replay entry, one cycle back
  always_ff @(posedge clk) begin
    bank0_read_q   <= bank0_en && !bank0_we;
    bank0_addr_q   <= bank0_addr;
    bank1_read_q   <= bank1_en && !bank1_we;
    bank1_addr_q   <= bank1_addr;
    replay_entry_q <= replay_seq[IDX_W-1:0];
  end

  // ingress handshake
  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  pop_beat0_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !head_beat |-> flit_ready);

  pop_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !head_beat |=>
      (pop && head_beat) || state == LINK_RESET);

  // txbeat handshake
  issue_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit);

  issue_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> state == LINK_ACTIVE);

  issue_gives_beat0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) issue |=> valid && !beat);

  no_issue_mid_flit :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !beat |-> !issue);

  beat1_follows_beat0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) valid && !beat && state != LINK_RESET |=> valid && beat);

  beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) valid && beat |-> $past(valid && !beat));

  // header
  header_kind_matches :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !beat |->
      header_kind == (issued_payload_q ? KIND_PAYLOAD : KIND_NOP));

  header_seq_matches :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !beat |->
      header_seq == issued_seq_q);

  ack_with_every_flit :
  assert property (@(posedge clk) disable iff (!rst_n) ack_sent == issue);

  nak_only_requested :
  assert property (@(posedge clk) disable iff (!rst_n) nak_sent |-> ack_sent && nak_req);

  // received acks
  // A Nak from a flit decided just before Reset reaches us in the first Reset cycle.
  every_nak_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_nak |=> nak_counted);

  // sequence state
  unacked_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= DEPTH_SEQ);

  unacked_matches :
  assert property (@(posedge clk) disable iff (!rst_n) unacked == next_seq - acked - SEQ_ONE);

  last_is_next_minus_one :
  assert property (@(posedge clk) disable iff (!rst_n) last_seq == next_seq - SEQ_ONE);

  new_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) start_new |-> unacked < DEPTH_SEQ);

  no_new_during_replay :
  assert property (@(posedge clk) disable iff (!rst_n) start_new |-> !replay_active);

  replay_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active |->
      replay_seq - acked - SEQ_ONE < unacked);

  link_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=>
      next_seq == '0 && acked == '1 && !replay_active);

  // retry banks: read data is used only in the cycle after a read of its entry
  bank0_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) start_replay |->
      bank0_read_q && bank0_addr_q == replay_seq[IDX_W-1:0]);

  bank1_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) beat1_replay |->
      bank1_read_q && bank1_addr_q == replay_entry_q);

  // order between replays
  payload_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) start_payload && have_last_q && !jumped_q |->
      start_seq == last_seq_q + SEQ_ONE);

endmodule

bind ptm_retry ptm_retry_checker #(
    .DEPTH(DEPTH),
    .SEQ_W(SEQ_W)
) u_retry_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (ctrl.state),
    .pop          (in.pop),
    .head_valid   (in.head_valid),
    .head_beat    (in.head_beat),
    .flit_ready   (in.flit_ready),
    .issue        (out.issue),
    .credit       (out.credit),
    .valid        (out.valid),
    .beat         (out.beat),
    .header_kind  (out.data[HDR_KIND_LSB+:2]),
    .header_seq   (out.data[B0_SEQ_LSB+:SEQ_W]),
    .ack_sent     (ack.ack_sent),
    .nak_sent     (ack.nak_sent),
    .nak_req      (ack.nak_req),
    .rx_valid     (ack.rx_valid),
    .rx_nak       (ack.rx_nak),
    .nak_counted  (ev.retry.nak_rx),
    .next_seq     (next_q),
    .last_seq     (last_q),
    .acked        (acked_q),
    .unacked      (unacked_q),
    .replay_active(replay_q),
    .replay_seq   (replay_seq_q),
    .replay_jump  (replay_starts || replay_overtaken),
    .start_new    (start_new),
    .start_replay (start_replay),
    .beat1_replay (finish_beat1 && src_q == SRC_REPLAY),
    .bank0_en     (bank0_en),
    .bank0_we     (start_new),
    .bank0_addr   (bank0_addr),
    .bank1_en     (bank1_en),
    .bank1_we     (bank1_we),
    .bank1_addr   (bank1_addr)
);
