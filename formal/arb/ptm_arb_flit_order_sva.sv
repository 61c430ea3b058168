// Flit order, port ownership and the start choice of the stack arbiter, seen from its ports
module ptm_arb_flit_order_sva
  import ptm_arb_pkg::*;
#(
    parameter int BEAT_W = ptm_pkg::BEAT_W,
    parameter int SHADOW = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] ad_pl_state_sts,
    input logic [  STACKS-1:0] active,
    input logic [  STACKS-1:0] flush,
    input logic [WEIGHT_W-1:0] weight         [STACKS],
    input logic [  STACKS-1:0] msg_req,
    input logic [  STACKS-1:0] msg_reset,
    input logic [  STACKS-1:0] msg_grant,
    input logic [  STACKS-1:0] lp_valid,
    input logic [  STACKS-1:0] pl_trdy,
    input logic [  BEAT_W-1:0] lp_data_0,
    input logic [  BEAT_W-1:0] lp_data_1,
    input logic                ad_lp_valid,
    input logic [  BEAT_W-1:0] ad_lp_data,
    input logic                ad_pl_trdy
);

  import ptm_pkg::*;

  localparam int PTR_W = $clog2(SHADOW);
  localparam int COUNT_W = PTR_W + 1;
  localparam int WAIT_W = WEIGHT_W + 1;

  ptm_link_e ad_state;
  logic link_up;
  logic link_down;
  assign ad_state  = ptm_link_e'(ad_pl_state_sts);
  assign link_up   = ad_state == LINK_ACTIVE;
  assign link_down = ad_state == LINK_RESET || ad_state == LINK_ERROR;

  // Shadow queues of the complete flits each stack has handed over and not yet started,
  // framed as the stack frames them from its entry into Active and emptied by a flush.
  logic [BEAT_W-1:0] lp_data[STACKS];
  logic [STACKS-1:0] accept;
  logic [STACKS-1:0] stack_beat;
  logic [BEAT_W-1:0] partial[STACKS];
  logic [BEAT_W-1:0] shadow0[STACKS][SHADOW];
  logic [BEAT_W-1:0] shadow1[STACKS][SHADOW];
  logic [PTR_W-1:0] shadow_read[STACKS];
  logic [PTR_W-1:0] shadow_write[STACKS];
  logic [COUNT_W-1:0] shadow_count[STACKS];

  assign lp_data[0] = lp_data_0;
  assign lp_data[1] = lp_data_1;
  assign accept = lp_valid & pl_trdy;

  // The adapter port. port_beat counts beats from each Active as the adapter does, so the
  // output register holds a beat 1 exactly when it is high.
  logic transfer;
  logic held;
  logic new_beat;
  logic new_beat0;
  logic new_msg0;
  logic new_data0;
  logic port_beat;
  logic beat1_due;
  logic [BEAT_W-1:0] beat1_expected;
  logic [STACKS-1:0] appear;
  logic [BEAT_W-1:0] data0_expected;
  logic [BEAT_W-1:0] msg0_expected;
  logic start_edge;

  assign transfer   = ad_lp_valid && ad_pl_trdy;
  assign new_beat   = ad_lp_valid && !held;
  assign new_beat0  = new_beat && !port_beat;
  assign new_msg0   = new_beat0 && ad_lp_data[MSG_BIT];
  assign new_data0  = new_beat0 && !ad_lp_data[MSG_BIT];
  assign start_edge = link_up && (!ad_lp_valid || (port_beat && ad_pl_trdy));

  for (genvar s = 0; s < STACKS; s++) begin : g_appear
    assign appear[s] = new_data0 && ad_lp_data[STACK_BIT] == 1'(s);
  end

  always_comb begin
    data0_expected = shadow0[ad_lp_data[STACK_BIT]][shadow_read[ad_lp_data[STACK_BIT]]];
    data0_expected[STACK_BIT] = ad_lp_data[STACK_BIT];
    data0_expected[MSG_BIT] = 1'b0;
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (!rst_n || !active[s]) stack_beat[s] <= 1'b0;
      else if (accept[s]) stack_beat[s] <= !stack_beat[s];

      if (accept[s] && !stack_beat[s]) partial[s] <= lp_data[s];

      if (!rst_n || flush[s]) begin
        shadow_read[s]  <= '0;
        shadow_write[s] <= '0;
        shadow_count[s] <= '0;
      end else begin
        if (accept[s] && stack_beat[s]) begin
          shadow0[s][shadow_write[s]] <= partial[s];
          shadow1[s][shadow_write[s]] <= lp_data[s];
          shadow_write[s] <= shadow_write[s] + 1'b1;
        end
        if (appear[s]) shadow_read[s] <= shadow_read[s] + 1'b1;
        shadow_count[s] <= shadow_count[s] + COUNT_W'(accept[s] && stack_beat[s])
            - COUNT_W'(appear[s] && shadow_count[s] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= 1'b0;
      port_beat <= 1'b0;
      beat1_due <= 1'b0;
    end else begin
      held <= ad_lp_valid && !ad_pl_trdy;
      if (link_down) port_beat <= 1'b0;
      else if (transfer) port_beat <= !port_beat;
      beat1_due <= transfer && !port_beat;
    end
    if (new_msg0) beat1_expected <= '0;
    else if (new_data0)
      beat1_expected <= shadow1[ad_lp_data[STACK_BIT]][shadow_read[ad_lp_data[STACK_BIT]]];
  end

  // Reference choice from the specification's table, with complete flits counted from the
  // shadow queues.
  logic [STACKS-1:0] complete;
  logic ref_turn;
  logic ref_ended;
  logic [WEIGHT_W-1:0] ref_limit;
  logic [WEIGHT_W-1:0] ref_count;
  logic ref_stay;
  logic ref_pick_valid;
  logic ref_pick;

  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      complete[s] = active[s]
          && (shadow_count[s] + COUNT_W'(accept[s] && stack_beat[s])) > COUNT_W'(appear[s]);
    end
    ref_stay = !ref_ended && complete[ref_turn] && ref_count < ref_limit;
    ref_pick_valid = complete != '0;
    if (ref_stay) ref_pick = ref_turn;
    else if (complete[!ref_turn]) ref_pick = !ref_turn;
    else ref_pick = ref_turn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_turn  <= 1'b1;
      ref_ended <= 1'b1;
      ref_limit <= WEIGHT_RESET;
      ref_count <= '0;
    end else if (start_edge && msg_req == '0) begin
      if (!ref_pick_valid) begin
        ref_ended <= 1'b1;
      end else if (ref_stay) begin
        ref_count <= ref_count + 1'b1;
      end else begin
        ref_turn  <= ref_pick;
        ref_ended <= 1'b0;
        ref_limit <= weight[ref_pick];
        ref_count <= WEIGHT_W'(1);
      end
    end
  end

  // what the previous edge had to load
  logic start_q;
  logic [STACKS-1:0] req_q;
  logic [STACKS-1:0] reset_q;
  logic pick_valid_q;
  logic pick_q;
  logic [STACKS-1:0] complete_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q    <= 1'b0;
      complete_q <= '0;
    end else begin
      start_q    <= start_edge;
      complete_q <= complete;
    end
    req_q <= msg_req;
    reset_q <= msg_reset;
    pick_valid_q <= ref_pick_valid;
    pick_q <= ref_pick;
  end

  always_comb begin
    msg0_expected = '0;
    msg0_expected[STACK_BIT] = !req_q[0];
    msg0_expected[MSG_BIT] = 1'b1;
    msg0_expected[MSG_CODE_LSB+:8] = reset_q[!req_q[0]] ? MSG_RESET : MSG_ACTIVE;
  end

  // Other-stack data flits started while a complete flit waits, against the largest weight the
  // other stack has had, which is the weight whenever it does not change.
  logic [  WAIT_W-1:0] wait_count[STACKS];
  logic [WEIGHT_W-1:0] weight_max[STACKS];

  for (genvar s = 0; s < STACKS; s++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !complete_q[s] || appear[s]) wait_count[s] <= '0;
      else if (appear[1-s] && wait_count[s] != '1) wait_count[s] <= wait_count[s] + 1'b1;
      if (!rst_n) weight_max[s] <= WEIGHT_RESET;
      else if (weight[s] > weight_max[s]) weight_max[s] <= weight[s];
    end
  end

  // verilog_format: off
  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  // Beat 1 follows its beat 0 in the next cycle and carries that flit's beat 1.
  beat1_owned :
  assert property (beat1_due |-> ad_lp_valid && ad_lp_data == beat1_expected)
  else $error("beat 1 on ad_lp_data is not the one of the flit whose beat 0 went last");

  beat1_only_after_beat0 :
  assert property (new_beat && port_beat |-> beat1_due)
  else $error("a beat 1 appeared on ad_lp_data without its beat 0 before it");

  // Each stack's flits start in the order they were handed over, none lost or repeated.
  data_in_order :
  assert property (new_data0 |-> shadow_count[ad_lp_data[STACK_BIT]] != '0
                   && ad_lp_data == data0_expected)
  else $error("stack %0d flit on ad_lp_data is not its oldest unsent one",
              $sampled(ad_lp_data[STACK_BIT]));

  shadow_room :
  assert property (shadow_count[0] < COUNT_W'(SHADOW) && shadow_count[1] < COUNT_W'(SHADOW))
  else $error("more complete flits held than the ingress buffers can hold");

  // Starts only at start edges, messages first, then the weighted round robin.
  start_at_start_edge :
  assert property (new_beat0 |-> start_q)
  else $error("a flit started at an edge that is not a start edge");

  message_first :
  assert property (start_q && req_q != '0 |-> new_msg0 && ad_lp_data == msg0_expected)
  else $error("an owed message did not start, or its beat 0 is malformed");

  data_choice :
  assert property (start_q && req_q == '0 && pick_valid_q |->
                   new_data0 && ad_lp_data[STACK_BIT] == pick_q)
  else $error("start edge did not start stack %0d's flit", $sampled(pick_q));

  idle_choice :
  assert property (start_q && req_q == '0 && !pick_valid_q |-> !ad_lp_valid)
  else $error("a flit started with no complete flit and no message owed");

  grant_at_start :
  assert property (msg_grant == {start_edge && msg_req[1] && !msg_req[0],
                                 start_edge && msg_req[0]})
  else $error("message grant does not follow the start edge and the requests");

  // A complete flit waits while at most the other stack's weight of its flits start.
  wait_bound :
  assert property (wait_count[0] <= WAIT_W'(weight_max[1])
                   && wait_count[1] <= WAIT_W'(weight_max[0]))
  else $error("a complete flit waited past the other stack's weight");
  // verilog_format: on

endmodule

bind ptm_stack_arb ptm_arb_flit_order_sva u_flit_order_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ad_pl_state_sts(ad_pl_state_sts),
    .active         (cfg.active),
    .flush          (cfg.flush),
    .weight         (cfg.weight),
    .msg_req        (msg.req),
    .msg_reset      (msg.reset),
    .msg_grant      (msg.grant),
    .lp_valid       ({s1_lp_valid, s0_lp_valid}),
    .pl_trdy        ({s1_pl_trdy, s0_pl_trdy}),
    .lp_data_0      (s0_lp_data),
    .lp_data_1      (s1_lp_data),
    .ad_lp_valid    (ad_lp_valid),
    .ad_lp_data     (ad_lp_data),
    .ad_pl_trdy     (ad_pl_trdy)
);
