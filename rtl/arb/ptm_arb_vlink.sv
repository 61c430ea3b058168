// Virtual link state of one stack at this end.
// The stack is Active while our ACTIVE(N) of this session has been sent and the far end's has
// been received. A disable withdraws our ACTIVE with a RESET(N), but only once the far ACTIVE is
// here: a waiting end keeps its ACTIVE standing, and if the far one arrives while the enable is
// clear we owe the RESET at once. Within a cycle we apply the grant, then the received message,
// then the enable, and the adapter's Reset or LinkError overrides them all.
module ptm_arb_vlink
  import ptm_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      enable,
    input  ptm_link_e link_state,
    input  logic      rx_active,
    input  logic      rx_reset,
    input  logic      msg_grant,
    output logic      msg_req,
    output logic      msg_reset,
    output logic      active,
    output logic      flush,
    output logic      rx_unexpected,
    output logic      sent,
    output logic      got
);

  logic link_down;
  logic link_down_q;

  logic sent_next;
  logic got_next;
  logic reset_owed_next;
  logic unexpected_next;
  logic active_next;

  assign link_down = (link_state == LINK_RESET) || (link_state == LINK_ERROR);

  always_comb begin
    sent_next       = sent;
    got_next        = got;
    reset_owed_next = msg_reset;
    unexpected_next = 1'b0;

    // grant
    if (msg_grant) begin
      if (msg_reset) reset_owed_next = 1'b0;
      else sent_next = 1'b1;
    end

    // received message
    // A RESET that finds no far ACTIVE crossed our own RESET and is dropped without a count.
    if (rx_active) begin
      if (got_next) unexpected_next = 1'b1;
      else got_next = 1'b1;
    end
    if (rx_reset && got_next) begin
      if (sent_next) begin
        sent_next = 1'b0;
        got_next  = 1'b0;
      end else begin
        unexpected_next = 1'b1;
      end
    end

    // enable
    if (!enable && sent_next && got_next) begin
      sent_next       = 1'b0;
      got_next        = 1'b0;
      reset_owed_next = 1'b1;
    end

    // adapter state
    if (link_down) begin
      sent_next       = 1'b0;
      got_next        = 1'b0;
      reset_owed_next = 1'b0;
      unexpected_next = 1'b0;
    end
  end

  assign active_next = sent_next && got_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent          <= 1'b0;
      got           <= 1'b0;
      msg_reset     <= 1'b0;
      msg_req       <= 1'b0;
      active        <= 1'b0;
      flush         <= 1'b0;
      rx_unexpected <= 1'b0;
      link_down_q   <= 1'b1;
    end else begin
      sent          <= sent_next;
      got           <= got_next;
      msg_reset     <= reset_owed_next;
      msg_req       <= reset_owed_next || (enable && !sent_next);
      active        <= active_next;
      flush         <= (active && !active_next) || (link_down && !link_down_q);
      rx_unexpected <= unexpected_next;
      link_down_q   <= link_down;
    end
  end

endmodule
