// Assertions on RDI receive delivery, sequence window and Nak state, bound into ptm_rdi_rx
module ptm_rdi_rx_checker
  import ptm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input ptm_link_e               state,
    input logic                    out_valid,
    input logic                    out_beat,
    input logic      [ BEAT_W-1:0] out_data,
    input logic                    out_deliver,
    input logic                    rx_valid,
    input logic      [  SEQ_W-1:0] ack_seq,
    input logic                    ack_owed,
    input logic                    ack_sent,
    input logic                    nak_req,
    input logic                    nak_pending,
    input logic      [  SEQ_W-1:0] expected,
    input logic                    check_valid,
    input logic                    accept,
    input logic                    accept_event,
    input logic                    duplicate,
    input logic                    schedule,
    input logic                    episode_end,
    input logic                    resend,
    input logic                    retrain,
    input logic                    nak_sent,
    input logic      [TIMER_W-1:0] nak_retry,
    input logic      [        7:0] nak_run,
    input logic                    partial_drop
);

  logic              flush;
  logic              active;
  logic [ SEQ_W-1:0] shadow_q;
  logic [BEAT_W-1:0] out_beat0_q;

  assign flush  = state == LINK_RESET;
  assign active = state == LINK_ACTIVE;

  // in-order reference, one delivered flit at a time
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_q <= '0;
    end else if (out_valid && !out_beat && out_deliver) begin
      shadow_q <= shadow_q + SEQ_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && !out_beat) out_beat0_q <= out_data;
  end

  // delivery to DLP receive
  beats_back_to_back :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid && !out_beat |=> out_valid && out_beat && $stable(
      out_deliver
  ))
  else $error("rdi_rx: beat 1 did not follow beat 0");

  beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_beat |-> $past(
      out_valid && !out_beat
  ))
  else $error("rdi_rx: beat 1 without beat 0");

  delivered_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_valid && !out_beat &&
      out_deliver |-> out_data[B0_SEQ_LSB+:SEQ_W] == shadow_q &&
      out_data[HDR_KIND_LSB+:2] == KIND_PAYLOAD)
  else $error("rdi_rx: flit delivered out of order");

  passed_crc_good :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_beat |->
      out_data[B1_CRC_LSB+:32] == ptm_crc_pkg::ptm_crc_flit(
      out_beat0_q, out_data[B1_CRC_COVER_W-1:0]
  ))
  else $error("rdi_rx: flit with a bad CRC passed on");

  passed_kind :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_beat |->
      !out_data[HDR_KIND_LSB+1])
  else $error("rdi_rx: flit of a reserved kind passed on");

  ack_fields_with_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> out_valid && !out_beat)
  else $error("rdi_rx: ack fields without a passed flit");

  // sequence window
  decisions_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |=> !check_valid)
  else $error("rdi_rx: two flit decisions in consecutive cycles");

  ack_seq_trails_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ack_seq == expected - SEQ_W'(1))
  else $error("rdi_rx: ack_seq is not expected - 1");

  expected_steps_on_accept :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !flush |=> expected == $past(
      expected
  ) + SEQ_W'($past(
      accept
  )) || $past(
      flush
  ))
  else $error("rdi_rx: expected sequence moved without an accept");

  flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> expected == '0 && !nak_pending &&
      !nak_req && !ack_owed)
  else $error("rdi_rx: sequence state not cleared by flush");

  // The decision is the only Reset cut, so an accept is counted even when Reset follows it.
  accept_counted :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> accept_event)
  else $error("rdi_rx: accepted flit not counted");

  ack_owed_set :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (accept || duplicate) && !flush |=> ack_owed)
  else $error("rdi_rx: ack not owed after an accepted or duplicate flit");

  ack_owed_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) ack_owed && !ack_sent && !flush |=> ack_owed)
  else $error("rdi_rx: ack_owed dropped without ack_sent");

  // Nak episodes
  nak_req_in_episode :
  assert property (@(posedge clk) disable iff (!rst_n) nak_req |-> nak_pending)
  else $error("rdi_rx: Nak requested outside an episode");

  one_nak_per_episode :
  assert property (@(posedge clk) disable iff (!rst_n) schedule |-> !nak_pending)
  else $error("rdi_rx: second Nak scheduled in one episode");

  nak_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) !active |=> !nak_pending && !nak_req)
  else $error("rdi_rx: Nak state kept outside Active");

  episode_closes :
  assert property (@(posedge clk) disable iff (!rst_n) episode_end |=> !nak_pending)
  else $error("rdi_rx: Nak episode still open after the expected flit");

  resend_inside_episode :
  assert property (@(posedge clk) disable iff (!rst_n) resend |-> nak_pending && !nak_req)
  else $error("rdi_rx: Nak retry outside an open episode");

  // Nak retry timer, counted here from the start of the flit that carried the Nak
  logic [TIMER_W:0] since_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !active) since_sent_q <= '0;
    else if (nak_sent && nak_req) since_sent_q <= (TIMER_W + 1)'(1);
    else if (since_sent_q != '0 && !since_sent_q[TIMER_W]) since_sent_q <= since_sent_q + 1'b1;
  end

  resend_after_period :
  assert property (@(posedge clk) disable iff (!rst_n) resend |->
      since_sent_q != '0 && since_sent_q >= (TIMER_W + 1)'(nak_retry))
  else
    $error("rdi_rx: Nak requested again after %0d cycles, NAK_RETRY %0d", since_sent_q, nak_retry);

  no_resend_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) nak_retry == '0 |-> !resend)
  else $error("rdi_rx: Nak retry with NAK_RETRY 0");

  no_retrain_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) nak_run == '0 |-> !retrain)
  else $error("rdi_rx: retrain request with NAK_RUN 0");

  retrain_with_resend :
  assert property (@(posedge clk) disable iff (!rst_n) retrain |-> resend)
  else $error("rdi_rx: retrain request without a Nak retry");

  // cases worth reaching
  cover_partial_drop :
  cover property (@(posedge clk) disable iff (!rst_n) partial_drop);

  cover_nak_resend :
  cover property (@(posedge clk) disable iff (!rst_n) resend);

  cover_decision_in_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid && state == LINK_RETRAIN);

  cover_retrain_rx :
  cover property (@(posedge clk) disable iff (!rst_n) retrain);

  cover_episode_closed_by_nop :
  cover property (@(posedge clk) disable iff (!rst_n) episode_end && !accept);

endmodule

bind ptm_rdi_rx ptm_rdi_rx_checker u_rdi_rx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (ctrl.state),
    .out_valid   (out.valid),
    .out_beat    (out.beat),
    .out_data    (out.data),
    .out_deliver (out.deliver),
    .rx_valid    (ack.rx_valid),
    .ack_seq     (ack.ack_seq),
    .ack_owed    (ack.ack_owed),
    .ack_sent    (ack.ack_sent),
    .nak_req     (ack.nak_req),
    .nak_pending (nak_pending_q),
    .expected    (expected_q),
    .check_valid (check_valid_q),
    .accept      (accept),
    .accept_event(ev.rdi_rx.flit_accept),
    .duplicate   (duplicate),
    .schedule    (schedule),
    .episode_end (episode_end),
    .resend      (resend),
    .retrain     (retrain),
    .nak_sent    (ack.nak_sent),
    .nak_retry   (ctrl.cfg.nak_retry),
    .nak_run     (ctrl.cfg.nak_run),
    .partial_drop(partial_drop)
);
