// Assertions on the arbiter's flit transmit and its output register, bound into ptm_arb_flit_tx
module ptm_arb_flit_tx_checker
  import ptm_arb_pkg::*;
#(
    parameter int BEAT_W = ptm_pkg::BEAT_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] ad_pl_state_sts,
    input logic                ad_lp_valid,
    input logic [  BEAT_W-1:0] ad_lp_data,
    input logic                ad_pl_trdy,
    input logic                out_beat,
    input logic                out_stack,
    input logic                out_msg,
    input logic [  STACKS-1:0] ready,
    input logic [  STACKS-1:0] head_valid,
    input logic [  STACKS-1:0] head_beat,
    input logic [  BEAT_W-1:0] head_0,
    input logic [  BEAT_W-1:0] head_1,
    input logic [  STACKS-1:0] pop,
    input logic [  STACKS-1:0] msg_req,
    input logic [  STACKS-1:0] msg_grant,
    input logic                turn_ended,
    input logic [WEIGHT_W-1:0] count
);

  import ptm_pkg::*;

  localparam int MAX_WAIT = (1 << WEIGHT_W) - 1;
  localparam int WAIT_W = WEIGHT_W + 1;

  ptm_link_e ad_state;
  logic link_up;
  logic link_down;
  logic transfer;
  logic beat0_transfer;
  logic beat1_transfer;
  logic [STACKS-1:0] pop_beat0;
  logic [STACKS-1:0] pop_beat1;
  logic [BEAT_W-1:0] head[STACKS];
  logic [BEAT_W-1:0] beat1_expected;
  logic [BEAT_W-1:0] beat0_marks;
  logic [STACKS-1:0] ingress_beat1;
  logic [STACKS-1:0] owner_beat0;

  assign ad_state = ptm_link_e'(ad_pl_state_sts);
  assign link_up = (ad_state == LINK_ACTIVE);
  assign link_down = (ad_state == LINK_RESET) || (ad_state == LINK_ERROR);
  assign transfer = ad_lp_valid && ad_pl_trdy;
  assign beat0_transfer = transfer && !out_beat;
  assign beat1_transfer = transfer && out_beat;
  assign pop_beat0 = pop & ~head_beat;
  assign pop_beat1 = pop & head_beat;
  assign head[0] = head_0;
  assign head[1] = head_1;
  assign beat1_expected = out_msg ? '0 : head[out_stack];

  // A beat 1 waits at the head of an ingress exactly while its beat 0 is in the output register.
  assign ingress_beat1 = head_valid & head_beat;
  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      owner_beat0[s] = ad_lp_valid && !out_beat && !out_msg && (out_stack == 1'(s));
    end
  end

  // the arbiter bits of byte 0
  always_comb begin
    beat0_marks = '0;
    beat0_marks[STACK_BIT] = 1'b1;
    beat0_marks[MSG_BIT] = 1'b1;
  end

  // Port history for the formal forms. port_beat counts beats at the adapter port from each
  // Active, and port_stack and port_msg remember the owner of the beat 0 that went last.
  logic                          port_beat;
  logic                          port_stack;
  logic                          port_msg;
  logic                          held_beat0;
  logic                          held_stalled;
  logic [BEAT_W-1:0]             held_data;
  logic                          beat1_loaded;
  logic [BEAT_W-1:0]             beat1_data;
  logic                          was_up;
  logic                          was_down;
  logic [STACKS-1:0][WAIT_W-1:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_beat    <= 1'b0;
      port_stack   <= 1'b0;
      port_msg     <= 1'b0;
      held_beat0   <= 1'b0;
      held_stalled <= 1'b0;
      beat1_loaded <= 1'b0;
      was_up       <= 1'b0;
      was_down     <= 1'b0;
      for (int s = 0; s < STACKS; s++) wait_count[s] <= '0;
    end else begin
      if (link_down) port_beat <= 1'b0;
      else if (transfer) port_beat <= !port_beat;
      if (beat0_transfer) begin
        port_stack <= out_stack;
        port_msg   <= out_msg;
      end
      held_beat0   <= ad_lp_valid && !out_beat;
      held_stalled <= ad_lp_valid && !ad_pl_trdy && !link_down;
      beat1_loaded <= beat0_transfer && !link_down;
      was_up       <= link_up;
      was_down     <= link_down;

      // Other-stack data flits that start while a complete flit of s waits.
      for (int s = 0; s < STACKS; s++) begin
        if (!ready[s] || pop_beat0[s]) wait_count[s] <= '0;
        else if (pop_beat0[1-s] && wait_count[s] != '1) wait_count[s] <= wait_count[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    held_data  <= ad_lp_data;
    beat1_data <= beat1_expected;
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

  // adapter handshake
  valid_held_until_transfer :
  assert property (ad_lp_valid && !ad_pl_trdy && !link_down |=> ad_lp_valid && $stable(ad_lp_data))
  else $error("ad_lp_valid or ad_lp_data changed before the beat transferred");

  valid_low_after_reset :
  assert property (link_down |=> !ad_lp_valid)
  else $error("ad_lp_valid high after the adapter showed Reset or LinkError");

  start_after_active :
  assert property (ad_lp_valid && !out_beat && !$past(ad_lp_valid && !out_beat) |-> $past(link_up))
  else $error("a flit started although the adapter was not Active in the cycle before");

  // one flit at a time at the adapter port
  beats_alternate :
  assert property (transfer |-> out_beat == port_beat)
  else $error("beats at the adapter port do not alternate from the last Active");

  beat1_follows_beat0 :
  assert property (beat0_transfer && !link_down |=> ad_lp_valid && out_beat && out_stack == $past(
      out_stack
  ) && out_msg == $past(
      out_msg
  ))
  else $error("beat 1 at the adapter port is not from the flit of its beat 0");

  beat1_data_from_owner :
  assert property (beat0_transfer && !link_down |=> ad_lp_data == $past(beat1_expected))
  else $error("beat 1 data is not the beat held behind its beat 0");

  beat1_popped_with_load :
  assert property (beat0_transfer && !out_msg |-> pop_beat1[out_stack] && head_valid[out_stack])
  else $error("beat 1 of a data flit not taken from its stack when loaded");

  beat1_held_for_register :
  assert property (ingress_beat1 == owner_beat0)
  else $error("an ingress holds a beat 1 whose beat 0 is not in the output register");

  beat0_marks_owner :
  assert property (ad_lp_valid && !out_beat |->
      ad_lp_data[STACK_BIT] == out_stack && ad_lp_data[MSG_BIT] == out_msg)
  else $error("stack or message bit of beat 0 does not name its flit");

  message_beat0_format :
  assert property (ad_lp_valid && out_msg && !out_beat |->
      (ad_lp_data & ~(beat0_marks | (BEAT_W'(8'hff) << MSG_CODE_LSB))) == '0
      && ad_lp_data[MSG_CODE_LSB+:8] inside {MSG_ACTIVE, MSG_RESET})
  else $error("message flit beat 0 malformed");

  message_beat1_zero :
  assert property (ad_lp_valid && out_msg && out_beat |-> ad_lp_data == '0)
  else $error("message flit beat 1 not all zero");

  // choice at a start edge
  pop_beat0_complete :
  assert property (pop_beat0 != '0 |-> (pop_beat0 & ~ready) == '0 && $onehot(pop_beat0))
  else $error("a stack was granted without a complete flit");

  data_after_messages :
  assert property (pop_beat0 != '0 |-> msg_req == '0)
  else $error("a data flit started while a message was owed");

  grant_with_request :
  assert property (msg_grant != '0 |-> $onehot(msg_grant) && (msg_grant & ~msg_req) == '0)
  else $error("message grant without a request or to both stacks");

  grant_stack0_first :
  assert property (msg_grant[1] |-> !msg_req[0])
  else $error("stack 1 message granted while stack 0 had one owed");

  grant_loads_message :
  assert property (msg_grant != '0 |=> ad_lp_valid && out_msg && !out_beat && out_stack == $past(
      msg_grant[1]
  ))
  else $error("message grant without its beat 0 in the output register");

  work_conserving :
  assert property (link_up && (!ad_lp_valid || beat1_transfer) && (ready != '0 || msg_req != '0)
      |=> ad_lp_valid && !out_beat)
  else $error("start edge with a complete flit or an owed message left idle");

  wait_bound :
  assert property (wait_count[0] <= WAIT_W'(MAX_WAIT) && wait_count[1] <= WAIT_W'(MAX_WAIT))
  else $error("a complete flit waited while more than %0d other-stack flits started", MAX_WAIT);

  turn_count_valid :
  assert property (!turn_ended |-> count != '0)
  else $error("an open turn with no flit counted");

`endif

  // formal forms
  // The same ordering and ownership rules as one-expression properties over the flops above.
  beats_alternate_f :
  assert property (@(posedge clk) !rst_n || !transfer || (out_beat == port_beat))
  else $error("beats at the adapter port do not alternate");

  beat1_same_owner_f :
  assert property (@(posedge clk)
      !rst_n || !beat1_transfer || (out_stack == port_stack && out_msg == port_msg))
  else $error("beat 1 transferred for a flit other than its beat 0's");

  beat1_data_f :
  assert property (@(posedge clk) !rst_n || !beat1_loaded || (ad_lp_valid && ad_lp_data == beat1_data))
  else $error("beat 1 loaded with data other than its flit's");

  valid_held_f :
  assert property (@(posedge clk) !rst_n || !held_stalled || (ad_lp_valid && ad_lp_data == held_data))
  else $error("output register changed before its beat transferred");

  valid_low_after_reset_f :
  assert property (@(posedge clk) !rst_n || !was_down || !ad_lp_valid)
  else $error("ad_lp_valid high after Reset or LinkError");

  start_after_active_f :
  assert property (@(posedge clk) !rst_n || !(ad_lp_valid && !out_beat && !held_beat0) || was_up)
  else $error("a flit started outside Active");

  beat1_held_for_register_f :
  assert property (@(posedge clk) !rst_n || ingress_beat1 == owner_beat0)
  else $error("an ingress holds a beat 1 whose beat 0 is not in the output register");

  grant_complete_f :
  assert property (@(posedge clk) !rst_n || (pop_beat0 & ~ready) == '0)
  else $error("a stack was granted without a complete flit");

  wait_bound_f :
  assert property (@(posedge clk)
      !rst_n || wait_count[0] <= WAIT_W'(MAX_WAIT) && wait_count[1] <= WAIT_W'(MAX_WAIT))
  else $error("a complete flit waited past the bound");

endmodule

bind ptm_arb_flit_tx ptm_arb_flit_tx_checker #(
    .BEAT_W(BEAT_W)
) u_flit_tx_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ad_pl_state_sts(ad_pl_state_sts),
    .ad_lp_valid    (ad_lp_valid),
    .ad_lp_data     (ad_lp_data),
    .ad_pl_trdy     (ad_pl_trdy),
    .out_beat       (out_beat),
    .out_stack      (out_stack),
    .out_msg        (out_msg),
    .ready          (ready),
    .head_valid     ({in_1.head_valid, in_0.head_valid}),
    .head_beat      ({in_1.head_beat, in_0.head_beat}),
    .head_0         (in_0.data),
    .head_1         (in_1.data),
    .pop            (pop),
    .msg_req        (msg.req),
    .msg_grant      (msg.grant),
    .turn_ended     (turn_ended),
    .count          (count)
);
