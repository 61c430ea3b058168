// Proof harness for the arbiter's flit path: both ingresses and flit transmit at 40-bit beats
module ptm_arb_flit_formal
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int BEAT_W = 40,
    parameter int SEQ_W  = 3
) (
    input logic clk,

    // free inputs, constrained below
    input logic [       1:0]               ad_state_choice,
    input logic                            ad_pl_trdy,
    input logic [STACKS-1:0]               active_choice,
    input logic [STACKS-1:0]               lp_valid,
    input logic [STACKS-1:0][         1:0] own_bits,
    input logic [STACKS-1:0]               msg_req_in,
    input logic [STACKS-1:0]               msg_reset_in,
    input logic [STACKS-1:0][WEIGHT_W-1:0] weight_choice,
    input logic                            track_stack_choice,
    input logic [ SEQ_W-1:0]               track_choice
);

  typedef logic [SEQ_W-1:0] seq_t;

  // Every data beat carries its stack, its beat and its flit's sequence number below bit 6, and
  // bit 5 marks it as data. Bits 7 and 6 are the stack's own value, which beat 0 loses.
  localparam int SEQ_LSB = 0;
  localparam int BEAT_BIT = 3;
  localparam int LABEL_BIT = 4;
  localparam int DATA_BIT = 5;
  localparam int WAIT_W = WEIGHT_W + 1;

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  //--------------------------------------------------------------------------
  // Environment
  //--------------------------------------------------------------------------

  // adapter state, with trdy only in Active as the adapter drives it
  ptm_link_e ad_state;
  logic link_up;
  logic link_down;
  assign ad_state  = ptm_link_e'(ad_state_choice);
  assign link_up   = ad_state == LINK_ACTIVE;
  assign link_down = ad_state == LINK_RESET || ad_state == LINK_ERROR;

  always_comb assume (!ad_pl_trdy || link_up);

  // Control's view: the registered adapter state, each stack's virtual state, and a flush when a
  // stack leaves Active or the adapter enters Reset or LinkError. A stack may go Active at any
  // time the adapter is up, which covers every order of messages.
  ptm_link_e link_state;
  logic link_down_q;
  logic [STACKS-1:0] active;
  logic [STACKS-1:0] active_next;
  logic [STACKS-1:0] flush;
  logic [WEIGHT_W-1:0] weight[STACKS];

  assign active_next = link_down ? '0 : active_choice;

  always_ff @(posedge clk) begin
    if (init) begin
      link_state  <= LINK_RESET;
      link_down_q <= 1'b1;
      active      <= '0;
      flush       <= '0;
    end else begin
      link_state  <= ad_state;
      link_down_q <= link_down;
      active      <= active_next;
      flush       <= (active & ~active_next) | {STACKS{link_down && !link_down_q}};
    end
  end

  // weights chosen once, any legal value
  always_ff @(posedge clk) begin
    if (init) begin
      weight[0] <= weight_choice[0];
      weight[1] <= weight_choice[1];
    end
  end
  always_comb begin
    assume (weight_choice[0] != '0 && weight_choice[1] != '0);
  end

  ptm_arb_cfg_if cfg ();
  ptm_arb_event_if events ();
  ptm_arb_msg_if msg ();
  ptm_arb_flit_if #(.BEAT_W(BEAT_W)) flit_0 ();
  ptm_arb_flit_if #(.BEAT_W(BEAT_W)) flit_1 ();

  always_comb begin
    cfg.link_state = link_state;
    cfg.active = active;
    cfg.flush = flush;
    cfg.weight = weight;
    for (int i = 0; i < MAP_ROWS; i++) cfg.map_row[i] = '0;
    msg.req = msg_req_in;
    msg.reset = msg_reset_in;
    msg.rx_valid = 1'b0;
    msg.rx_stack = 1'b0;
    msg.rx_code = '0;
  end

  // stacks: beats framed from each entry into Active, flits numbered as they complete
  logic [STACKS-1:0] pl_trdy;
  logic [STACKS-1:0] accept;
  logic [STACKS-1:0] stack_beat;
  seq_t stack_seq[STACKS];
  seq_t next_out[STACKS];
  seq_t started[STACKS];
  logic [BEAT_W-1:0] lp_data[STACKS];

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    assign accept[s] = lp_valid[s] && pl_trdy[s];

    always_comb begin
      lp_data[s] = '0;
      lp_data[s][SEQ_LSB+:SEQ_W] = stack_seq[s];
      lp_data[s][BEAT_BIT] = stack_beat[s];
      lp_data[s][LABEL_BIT] = 1'(s);
      lp_data[s][DATA_BIT] = 1'b1;
      lp_data[s][STACK_BIT] = own_bits[s][1];
      lp_data[s][MSG_BIT] = own_bits[s][0];
    end

    always_ff @(posedge clk) begin
      if (init || !active[s]) stack_beat[s] <= 1'b0;
      else if (accept[s]) stack_beat[s] <= !stack_beat[s];
      if (init) stack_seq[s] <= '0;
      else if (flush[s]) stack_seq[s] <= started[s];
      else if (accept[s] && stack_beat[s]) stack_seq[s] <= stack_seq[s] + seq_t'(1);
    end
  end

  //--------------------------------------------------------------------------
  // Units
  //--------------------------------------------------------------------------

  logic ad_lp_valid;
  logic [BEAT_W-1:0] ad_lp_data;

  ptm_arb_ingress #(
      .STACK (0),
      .BEAT_W(BEAT_W)
  ) u_ingress_0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .ev      (events.ingress_src),
      .out     (flit_0.src),
      .lp_valid(lp_valid[0]),
      .lp_data (lp_data[0]),
      .pl_trdy (pl_trdy[0])
  );

  ptm_arb_ingress #(
      .STACK (1),
      .BEAT_W(BEAT_W)
  ) u_ingress_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .ev      (events.ingress_src),
      .out     (flit_1.src),
      .lp_valid(lp_valid[1]),
      .lp_data (lp_data[1]),
      .pl_trdy (pl_trdy[1])
  );

  ptm_arb_flit_tx #(
      .BEAT_W(BEAT_W)
  ) u_flit_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.unit),
      .ev             (events.flit_tx_src),
      .msg            (msg.tx),
      .in_0           (flit_0.dst),
      .in_1           (flit_1.dst),
      .ad_pl_state_sts(ad_state_choice),
      .ad_lp_valid    (ad_lp_valid),
      .ad_lp_data     (ad_lp_data),
      .ad_pl_trdy     (ad_pl_trdy)
  );

  //--------------------------------------------------------------------------
  // The adapter port, read from the beat labels
  //--------------------------------------------------------------------------

  typedef enum logic [2:0] {
    BEAT_DATA0,
    BEAT_DATA1,
    BEAT_MSG0,
    BEAT_MSG1,
    BEAT_BAD
  } beat_kind_e;

  beat_kind_e kind;
  logic out_stack;
  seq_t out_seq;
  logic transfer;
  logic held;
  logic stalled;
  logic new_beat;
  logic new_data0;
  logic new_data1;
  logic new_msg0;
  logic holds_beat1;
  logic start_edge;
  logic [BEAT_W-1:0] msg_beat0;

  always_comb begin
    if (ad_lp_data[DATA_BIT]) kind = ad_lp_data[BEAT_BIT] ? BEAT_DATA1 : BEAT_DATA0;
    else if (ad_lp_data[MSG_BIT]) kind = BEAT_MSG0;
    else if (ad_lp_data == '0) kind = BEAT_MSG1;
    else kind = BEAT_BAD;
  end

  assign out_stack = ad_lp_data[LABEL_BIT];
  assign out_seq = ad_lp_data[SEQ_LSB+:SEQ_W];
  assign transfer = ad_lp_valid && ad_pl_trdy;
  assign new_beat = ad_lp_valid && !held;
  assign new_data0 = new_beat && kind == BEAT_DATA0;
  assign new_data1 = new_beat && kind == BEAT_DATA1;
  assign new_msg0 = new_beat && kind == BEAT_MSG0;
  assign holds_beat1 = kind == BEAT_DATA1 || kind == BEAT_MSG1;
  assign start_edge = link_up && (!ad_lp_valid || (holds_beat1 && ad_pl_trdy));

  // Port history. port_beat counts beats from each Active as the adapter does, and the owner
  // is the flit whose beat 0 transferred last.
  logic port_beat;
  logic beat1_due;
  logic owner_msg;
  logic owner_stack;
  seq_t owner_seq;
  logic [BEAT_W-1:0] held_data;

  always_ff @(posedge clk) begin
    if (init) begin
      held      <= 1'b0;
      stalled   <= 1'b0;
      port_beat <= 1'b0;
      beat1_due <= 1'b0;
    end else begin
      held <= ad_lp_valid && !ad_pl_trdy;
      stalled <= ad_lp_valid && !ad_pl_trdy && !link_down;
      if (link_down) port_beat <= 1'b0;
      else if (transfer) port_beat <= !port_beat;
      beat1_due <= transfer && (kind == BEAT_DATA0 || kind == BEAT_MSG0);
      if (transfer && !holds_beat1) begin
        owner_msg   <= kind == BEAT_MSG0;
        owner_stack <= kind == BEAT_MSG0 ? ad_lp_data[STACK_BIT] : out_stack;
        owner_seq   <= out_seq;
      end
    end
    held_data <= ad_lp_data;
  end

  //--------------------------------------------------------------------------
  // Reference choice, from the stack ports and the specification's table
  //--------------------------------------------------------------------------

  // next_out counts the flits of each stack that have left, so a stack has a complete flit when
  // its accepted flits run ahead of it. A flush takes the stack's numbering back to next_out,
  // because flushed flits never leave and a stack toggled often would otherwise wrap its numbers
  // past a flit still waiting in the output register.
  seq_t completed[STACKS];
  logic [STACKS-1:0] complete;
  logic [STACKS-1:0] appear;

  for (genvar s = 0; s < STACKS; s++) begin : g_complete
    assign appear[s] = new_data0 && out_stack == 1'(s);
    assign started[s] = next_out[s] + seq_t'(appear[s]);
    assign completed[s] = stack_seq[s] + seq_t'(accept[s] && stack_beat[s]);
    assign complete[s] = active[s] && completed[s] != started[s];

    always_ff @(posedge clk) begin
      if (init) next_out[s] <= '0;
      else if (appear[s]) next_out[s] <= out_seq + seq_t'(1);
    end
  end

  logic ref_turn;
  logic ref_ended;
  logic [WEIGHT_W-1:0] ref_limit;
  logic [WEIGHT_W-1:0] ref_count;
  logic ref_pick_valid;
  logic ref_pick;
  logic ref_stay;

  always_comb begin
    ref_stay = !ref_ended && complete[ref_turn] && ref_count < ref_limit;
    ref_pick_valid = complete != '0;
    if (ref_stay) ref_pick = ref_turn;
    else if (complete[!ref_turn]) ref_pick = !ref_turn;
    else ref_pick = ref_turn;
  end

  always_ff @(posedge clk) begin
    if (init) begin
      ref_turn  <= 1'b1;
      ref_ended <= 1'b1;
      ref_limit <= WEIGHT_RESET;
      ref_count <= '0;
    end else if (start_edge && msg_req_in == '0) begin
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
    if (init) begin
      start_q <= 1'b0;
      complete_q <= '0;
    end else begin
      start_q <= start_edge;
      complete_q <= complete;
    end
    req_q <= msg_req_in;
    reset_q <= msg_reset_in;
    pick_valid_q <= ref_pick_valid;
    pick_q <= ref_pick;
  end

  always_comb begin
    msg_beat0 = '0;
    msg_beat0[STACK_BIT] = !req_q[0];
    msg_beat0[MSG_BIT] = 1'b1;
    msg_beat0[MSG_CODE_LSB+:8] = reset_q[!req_q[0]] ? MSG_RESET : MSG_ACTIVE;
  end

  // Other-stack data flits started while a complete flit waits
  logic [WAIT_W-1:0] wait_count[STACKS];

  for (genvar s = 0; s < STACKS; s++) begin : g_wait
    always_ff @(posedge clk) begin
      if (init || !complete_q[s] || appear[s]) wait_count[s] <= '0;
      else if (appear[1-s] && wait_count[s] != '1) wait_count[s] <= wait_count[s] + 1'b1;
    end
  end

  // beat 1 of one tracked flit, with the stack's own bits it carried
  logic track_stack;
  seq_t track;
  logic [1:0] track_bits;

  always_ff @(posedge clk) begin
    if (init) begin
      track_stack <= track_stack_choice;
      track <= track_choice;
    end else if (accept[track_stack] && stack_beat[track_stack]
                 && stack_seq[track_stack] == track) begin
      track_bits <= own_bits[track_stack];
    end
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // one flit at a time at the adapter port
      if (ad_lp_valid) assert (kind != BEAT_BAD);
      if (transfer) assert (holds_beat1 == port_beat);
      if (beat1_due) begin
        assert (ad_lp_valid && holds_beat1 && (kind == BEAT_MSG1) == owner_msg);
        if (!owner_msg) assert (out_stack == owner_stack && out_seq == owner_seq);
      end
      if (stalled) assert (ad_lp_valid && ad_lp_data == held_data);
      if (new_beat && holds_beat1) assert (beat1_due);

      // each stack's flits in order, none lost or repeated
      if (new_data0) begin
        assert (out_seq == next_out[out_stack]);
        assert (ad_lp_data[STACK_BIT] == out_stack && !ad_lp_data[MSG_BIT]);
      end
      if (new_data1 && out_stack == track_stack && out_seq == track)
        assert (ad_lp_data[STACK_BIT:MSG_BIT] == track_bits);

      // choice at every start edge, messages first
      if (new_beat && !holds_beat1) assert (start_q);
      if (start_q && req_q != '0) assert (new_msg0 && ad_lp_data == msg_beat0);
      if (start_q && req_q == '0 && pick_valid_q) assert (new_data0 && out_stack == pick_q);
      if (start_q && req_q == '0 && !pick_valid_q) assert (!ad_lp_valid);
      assert (msg.grant == {start_edge && msg_req_in[1] && !msg_req_in[0],
                            start_edge && msg_req_in[0]});

      // a complete flit waits while at most the other stack's weight of its flits start
      assert (wait_count[0] <= WAIT_W'(weight[1]));
      assert (wait_count[1] <= WAIT_W'(weight[0]));
    end
  end

  // reachability of the interesting cases
  logic last_data_stack;
  logic gapless;

  always_ff @(posedge clk) begin
    if (new_data0) last_data_stack <= out_stack;
    gapless <= transfer && holds_beat1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // both stacks granted back to back
      cover (new_data0 && gapless && out_stack != last_data_stack && start_q);
      // a link Reset with a flit half sent
      cover (link_down && port_beat && !owner_msg);
      // a full turn before a waiting flit starts
      cover (appear[0] && wait_count[0] == WAIT_W'(weight[1]) && weight[1] == WEIGHT_W'(3));
      // a stack flushed while its beat 1 waits behind a started flit
      cover (flush[0] && ad_lp_valid && kind == BEAT_DATA0 && out_stack == 1'b0 && !ad_pl_trdy);
      // a message started ahead of a waiting data flit
      cover (new_msg0 && gapless && complete_q != '0);
    end
  end

endmodule
