// Flit transmit towards the adapter.
// At each start edge we load beat 0 of an owed message flit or of a complete data flit, chosen
// by the weighted round robin, into the output register, and we load beat 1 at the edge at
// which beat 0 transfers, so the adapter always sees both beats of one flit in turn. The stack
// and message bits of byte 0 are written here. When the adapter shows Reset or LinkError we
// drop what the register holds and discard beat 1 of a cut data flit from its ingress.
module ptm_arb_flit_tx
  import ptm_arb_pkg::*;
#(
    parameter int BEAT_W = ptm_pkg::BEAT_W
) (
    input logic clk,
    input logic rst_n,

    ptm_arb_cfg_if.unit          cfg,
    ptm_arb_event_if.flit_tx_src ev,
    ptm_arb_msg_if.tx            msg,
    ptm_arb_flit_if.dst          in_0,
    ptm_arb_flit_if.dst          in_1,

    input  logic [       1:0] ad_pl_state_sts,
    output logic              ad_lp_valid,
    output logic [BEAT_W-1:0] ad_lp_data,
    input  logic              ad_pl_trdy
);

  import ptm_pkg::*;

  ptm_link_e                          ad_state;
  logic                               link_up;
  logic                               link_down;

  logic                [  STACKS-1:0] ready;
  logic                [  BEAT_W-1:0] head         [STACKS];
  logic                [  STACKS-1:0] pop;

  // output register
  logic                               out_valid;
  logic                               out_beat;
  logic                               out_stack;
  logic                               out_msg;
  logic                [  BEAT_W-1:0] out_data;

  logic                               holds_beat0;
  logic                               free;
  logic                               start;
  logic                               beat1_load;
  logic                               beat1_drop;

  // weighted round robin
  logic                               turn;
  logic                               turn_ended;
  logic                [WEIGHT_W-1:0] limit;
  logic                [WEIGHT_W-1:0] count;
  logic                               stay;
  logic                               prefer;
  logic                               pick_valid;
  logic                               pick;

  logic                               msg_pending;
  logic                               msg_stack;
  logic                               msg_start;
  logic                               data_start;

  logic                               load;
  logic                               load_stack;
  logic                               load_msg;
  logic                [  BEAT_W-1:0] load_data;
  ptm_arb_flit_tx_ev_t                ev_q;
  logic                               unused_heads;

  assign ad_state = ptm_link_e'(ad_pl_state_sts);
  assign link_up = (ad_state == LINK_ACTIVE);
  assign link_down = (ad_state == LINK_RESET) || (ad_state == LINK_ERROR);

  assign ready = {in_1.flit_ready, in_0.flit_ready};
  assign head[0] = in_0.data;
  assign head[1] = in_1.data;
  assign in_0.pop = pop[0];
  assign in_1.pop = pop[1];

  // The output register's own state tells which beat is due, so the head flags only feed the
  // checkers.
  assign unused_heads = ^{in_0.head_valid, in_0.head_beat, in_1.head_valid, in_1.head_beat};

  // start edges
  assign holds_beat0 = out_valid && !out_beat;
  assign free = !out_valid || (out_beat && ad_pl_trdy);
  assign start = link_up && free;
  assign beat1_load = holds_beat0 && ad_pl_trdy;
  assign beat1_drop = holds_beat0 && link_down;

  // messages first, stack 0 before stack 1
  assign msg_pending = |msg.req;
  assign msg_stack = !msg.req[0];
  assign msg_start = start && msg_pending;
  assign msg.grant[0] = start && msg.req[0];
  assign msg.grant[1] = start && msg.req[1] && !msg.req[0];

  // data flit choice
  // The preferred stack for a tie comes from flops alone, so the late flit_ready inputs only
  // pass two gates before they steer the output mux.
  assign stay = !turn_ended && (count < limit);
  assign prefer = stay ? turn : !turn;
  assign pick_valid = |ready;
  assign pick = (&ready) ? prefer : ready[1];
  assign data_start = start && !msg_pending && pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn       <= 1'b1;
      turn_ended <= 1'b1;
      limit      <= WEIGHT_RESET;
      count      <= '0;
    end else if (start && !msg_pending) begin
      if (!pick_valid) begin
        turn_ended <= 1'b1;
      end else if (stay && (pick == turn)) begin
        count <= count + 1'b1;
      end else begin
        turn       <= pick;
        turn_ended <= 1'b0;
        limit      <= cfg.weight[pick];
        count      <= WEIGHT_W'(1);
      end
    end
  end

  // ingress pops
  // Beat 1 of a data flit leaves its ingress when it is loaded, or when the adapter's Reset cuts
  // the flit, so that the ingress never keeps a beat 1 without its beat 0.
  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      pop[s] = (data_start && (pick == 1'(s)))
          || ((beat1_load || beat1_drop) && !out_msg && (out_stack == 1'(s)));
    end
  end

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat  <= 1'b0;
      out_stack <= 1'b0;
      out_msg   <= 1'b0;
    end else if (link_down) begin
      out_valid <= 1'b0;
    end else if (holds_beat0) begin
      if (ad_pl_trdy) out_beat <= 1'b1;
    end else if (start) begin
      out_valid <= msg_start || data_start;
      out_beat  <= 1'b0;
      out_stack <= msg_pending ? msg_stack : pick;
      out_msg   <= msg_pending;
    end else if (out_valid && ad_pl_trdy) begin
      out_valid <= 1'b0;
    end
  end

  // The output mux selects by flops while beat 0 waits for the adapter, and by the start
  // decision otherwise.
  assign load = beat1_load || msg_start || data_start;
  assign load_stack = holds_beat0 ? out_stack : (msg_pending ? msg_stack : pick);
  assign load_msg = holds_beat0 ? out_msg : msg_pending;

  always_comb begin
    if (load_msg) begin
      load_data = '0;
      if (!holds_beat0) begin
        load_data[STACK_BIT] = load_stack;
        load_data[MSG_BIT] = 1'b1;
        load_data[MSG_CODE_LSB+:8] = msg.reset[load_stack] ? MSG_RESET : MSG_ACTIVE;
      end
    end else begin
      load_data = head[load_stack];
      if (!holds_beat0) begin
        load_data[STACK_BIT] = load_stack;
        load_data[MSG_BIT]   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) out_data <= load_data;
  end

  assign ad_lp_valid = out_valid;
  assign ad_lp_data  = out_data;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else begin
      for (int s = 0; s < STACKS; s++) begin
        ev_q.flit_sent[s] <= out_valid && out_beat && ad_pl_trdy && !out_msg
            && (out_stack == 1'(s));
        ev_q.msg_sent[s] <= msg.grant[s];
        ev_q.flit_cut[s] <= link_down && out_valid && !out_msg && (out_stack == 1'(s))
            && !(out_beat && ad_pl_trdy);
      end
    end
  end

  assign ev.flit_tx = ev_q;

endmodule
