// Assertions on one stack's virtual link handshake, bound into every ptm_arb_vlink
module ptm_arb_vlink_checker
  import ptm_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      enable,
    input ptm_link_e link_state,
    input logic      rx_active,
    input logic      rx_reset,
    input logic      msg_grant,
    input logic      msg_req,
    input logic      msg_reset,
    input logic      active,
    input logic      flush,
    input logic      rx_unexpected,
    input logic      sent,
    input logic      got
);

  logic link_down;
  logic enable_q;
  logic active_q;
  logic sent_q;
  logic got_q;
  logic link_down_q;
  logic entered_down;
  logic rx_message_q;

  // last cycle's conditions of the step rules
  logic reset_waits_q;
  logic reset_granted_q;
  logic active_granted_q;
  logic active_completes_q;
  logic disabled_active_q;
  logic disabled_waiting_q;
  logic far_active_at_disabled_q;
  logic reset_at_active_q;
  logic duplicate_active_q;
  logic reset_at_held_q;
  logic crossing_reset_q;
  logic rx_active_q;
  logic active_grant_q;

  assign link_down = (link_state == LINK_RESET) || (link_state == LINK_ERROR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      active_q     <= 1'b0;
      sent_q       <= 1'b0;
      got_q        <= 1'b0;
      link_down_q  <= 1'b1;
      entered_down <= 1'b0;
      rx_message_q <= 1'b0;
    end else begin
      enable_q     <= enable;
      active_q     <= active;
      sent_q       <= sent;
      got_q        <= got;
      link_down_q  <= link_down;
      entered_down <= link_down && !link_down_q;
      rx_message_q <= (rx_active || rx_reset) && !link_down;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_waits_q            <= 1'b0;
      reset_granted_q          <= 1'b0;
      active_granted_q         <= 1'b0;
      active_completes_q       <= 1'b0;
      disabled_active_q        <= 1'b0;
      disabled_waiting_q       <= 1'b0;
      far_active_at_disabled_q <= 1'b0;
      reset_at_active_q        <= 1'b0;
      duplicate_active_q       <= 1'b0;
      reset_at_held_q          <= 1'b0;
      crossing_reset_q         <= 1'b0;
      rx_active_q              <= 1'b0;
      active_grant_q           <= 1'b0;
    end else begin
      reset_waits_q <= msg_reset && !msg_grant && !link_down;
      reset_granted_q <= msg_grant && msg_reset && !link_down;
      active_granted_q <= msg_grant && !msg_reset && !got && !rx_active && !link_down;
      active_completes_q <= msg_grant && !msg_reset && got && enable && !rx_reset && !link_down;
      disabled_active_q <= active && !enable && !rx_reset && !link_down;
      disabled_waiting_q <= sent && !got && !enable && !rx_active && !link_down;
      far_active_at_disabled_q <= sent && !got && !enable && rx_active && !link_down;
      reset_at_active_q <= active && rx_reset && !link_down;
      duplicate_active_q <= rx_active && got && !link_down;
      reset_at_held_q <= rx_reset && got && !sent && !msg_grant && !link_down;
      crossing_reset_q <= rx_reset && !got;
      rx_active_q <= rx_active;
      active_grant_q <= msg_grant && !msg_reset;
    end
  end

  // Concurrent properties run in simulation only. The proof tools read the one-expression
  // forms further down.
`ifndef FORMAL
  // Checks are disabled on the sampled reset. A testbench may drive rst_n at the clock edge,
  // and the current value would then turn the checks on one edge before the design leaves reset.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // inputs
  grant_needs_request :
  assert property (msg_grant |-> msg_req && (link_state == LINK_ACTIVE))
  else $error("message grant without a request or outside Active");

  one_message_per_cycle :
  assert property (!(rx_active && rx_reset))
  else $error("ACTIVE and RESET received in one cycle");

  // messages owed
  reset_held_until_grant :
  assert property (msg_reset && !msg_grant && !link_down |=> msg_reset)
  else $error("owed RESET withdrawn without a grant");

  reset_granted :
  assert property (msg_grant && msg_reset && !link_down |=> !msg_reset)
  else $error("RESET still owed after its grant");

  active_granted :
  assert property (msg_grant && !msg_reset && !got && !rx_active && !link_down |=> sent && !active)
  else $error("ACTIVE granted but not recorded as sent");

  active_grant_completes :
  assert property (msg_grant && !msg_reset && got && enable && !rx_reset && !link_down |=> active)
  else $error("ACTIVE granted with the far ACTIVE held but the stack is not Active");

  sent_only_by_grant :
  assert property ($rose(sent) |-> $past(msg_grant && !msg_reset))
  else $error("sent set without an ACTIVE grant");

  got_only_by_message :
  assert property ($rose(got) |-> $past(rx_active))
  else $error("got set without a received ACTIVE");

  // session start and end
  disable_withdraws_active :
  assert property (active && !enable && !rx_reset && !link_down |=> !active && msg_reset)
  else $error("disable of an Active stack owes no RESET");

  waiting_disable_keeps_active :
  assert property (sent && !got && !enable && !rx_active && !link_down |=> sent && !msg_reset)
  else $error("disable of a waiting stack withdrew its ACTIVE");

  far_active_ends_disabled_wait :
  assert property (sent && !got && !enable && rx_active && !link_down |=> !active && !sent && msg_reset)
  else $error("far ACTIVE at a disabled waiting stack did not end the session");

  reset_ends_session :
  assert property (active && rx_reset && !link_down |=> !active && !sent && !got && !msg_reset)
  else $error("RESET did not end the Active session");

  link_down_clears :
  assert property (link_down |=> !active && !sent && !got && !msg_reset)
  else $error("virtual link state kept across an adapter Reset or LinkError");

  // unexpected messages
  duplicate_active_counted :
  assert property (rx_active && got && !link_down |=> rx_unexpected)
  else $error("second far ACTIVE not counted");

  reset_on_held_active_counted :
  assert property (rx_reset && got && !sent && !msg_grant && !link_down |=> rx_unexpected && got)
  else $error("RESET on a held far ACTIVE not counted");

  crossing_reset_not_counted :
  assert property (rx_reset && !got |=> !rx_unexpected)
  else $error("crossing RESET counted as a bad message");

  // flush
  flush_on_leaving_active :
  assert property ($past(rst_n) && $fell(active) |-> flush)
  else $error("stack left Active without a flush");

  // coverage
  cover property ($rose(active));
  cover property (rx_reset && !got && sent);
  cover property (rx_active && sent && !enable);
  cover property (msg_reset && enable);
  cover property (msg_req && !msg_reset && !enable && !msg_grant);
  cover property (rx_unexpected);
`endif

  // formal forms
  // The same rules as one-expression properties over the flops above.
  reset_held_until_grant_f :
  assert property (@(posedge clk) !rst_n || !reset_waits_q || msg_reset)
  else $error("owed RESET withdrawn without a grant");

  reset_granted_f :
  assert property (@(posedge clk) !rst_n || !reset_granted_q || !msg_reset)
  else $error("RESET still owed after its grant");

  active_granted_f :
  assert property (@(posedge clk) !rst_n || !active_granted_q || (sent && !active))
  else $error("ACTIVE granted but not recorded as sent");

  active_grant_completes_f :
  assert property (@(posedge clk) !rst_n || !active_completes_q || active)
  else $error("ACTIVE granted with the far ACTIVE held but the stack is not Active");

  sent_only_by_grant_f :
  assert property (@(posedge clk) !rst_n || !sent || sent_q || active_grant_q)
  else $error("sent set without an ACTIVE grant");

  got_only_by_message_f :
  assert property (@(posedge clk) !rst_n || !got || got_q || rx_active_q)
  else $error("got set without a received ACTIVE");

  disable_withdraws_active_f :
  assert property (@(posedge clk) !rst_n || !disabled_active_q || (!active && msg_reset))
  else $error("disable of an Active stack owes no RESET");

  waiting_disable_keeps_active_f :
  assert property (@(posedge clk) !rst_n || !disabled_waiting_q || (sent && !msg_reset))
  else $error("disable of a waiting stack withdrew its ACTIVE");

  far_active_ends_disabled_wait_f :
  assert property (@(posedge clk) !rst_n || !far_active_at_disabled_q || (!sent && msg_reset))
  else $error("far ACTIVE at a disabled waiting stack did not end the session");

  reset_ends_session_f :
  assert property (@(posedge clk) !rst_n || !reset_at_active_q || (!sent && !got && !msg_reset))
  else $error("RESET did not end the Active session");

  link_down_clears_f :
  assert property (@(posedge clk) !rst_n || !link_down_q || (!sent && !got && !msg_reset))
  else $error("virtual link state kept across an adapter Reset or LinkError");

  duplicate_active_counted_f :
  assert property (@(posedge clk) !rst_n || !duplicate_active_q || rx_unexpected)
  else $error("second far ACTIVE not counted");

  reset_on_held_active_counted_f :
  assert property (@(posedge clk) !rst_n || !reset_at_held_q || (rx_unexpected && got))
  else $error("RESET on a held far ACTIVE not counted");

  crossing_reset_not_counted_f :
  assert property (@(posedge clk) !rst_n || !crossing_reset_q || !rx_unexpected)
  else $error("crossing RESET counted as a bad message");

  flush_on_leaving_active_f :
  assert property (@(posedge clk) !rst_n || !active_q || active || flush)
  else $error("stack left Active without a flush");

  active_is_sent_and_got_f :
  assert property (@(posedge clk) !rst_n || (active == (sent && got)))
  else $error("active differs from sent and got");

  active_owes_nothing_f :
  assert property (@(posedge clk) !rst_n || !active || (!msg_req && enable_q))
  else $error("Active stack owes a message or was disabled");

  reset_owed_without_sent_f :
  assert property (@(posedge clk) !rst_n || !msg_reset || (msg_req && !sent))
  else $error("RESET owed while our ACTIVE stands");

  request_rule_f :
  assert property (@(posedge clk) !rst_n || (msg_req == (msg_reset || (enable_q && !sent))))
  else $error("message request differs from the owed messages");

  flush_only_on_change_f :
  assert property (@(posedge clk) !rst_n || !flush || (active_q && !active) || entered_down)
  else $error("flush without leaving Active or entering Reset");

  flush_on_down_entry_f :
  assert property (@(posedge clk) !rst_n || !entered_down || flush)
  else $error("no flush when the adapter entered Reset or LinkError");

  unexpected_only_for_message_f :
  assert property (@(posedge clk) !rst_n || !rx_unexpected || rx_message_q)
  else $error("bad message reported without a received message");

endmodule

bind ptm_arb_vlink ptm_arb_vlink_checker u_vlink_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .link_state   (link_state),
    .rx_active    (rx_active),
    .rx_reset     (rx_reset),
    .msg_grant    (msg_grant),
    .msg_req      (msg_req),
    .msg_reset    (msg_reset),
    .active       (active),
    .flush        (flush),
    .rx_unexpected(rx_unexpected),
    .sent         (sent),
    .got          (got)
);
