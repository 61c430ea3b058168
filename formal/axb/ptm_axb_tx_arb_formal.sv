// Proof harness for the transmit arbiter behind three class queues of two numbered TLPs each
module ptm_axb_tx_arb_formal
  import ptm_axb_pkg::*;
(
    input logic clk,

    // free inputs, constrained below
    input logic                 link_choice,
    input logic                 tl_tx_ready,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    input logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    input logic [   FC_NUM-1:0] tl_tx_fc_inf,
    input logic [          2:0] push_choice,
    input logic [          2:0] long_choice,
    input logic [          2:0] payload_choice,
    input logic [          2:0] ro_choice,
    input logic [          2:0] beat_choice
);

  localparam int CLASSES = 3;
  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;
  localparam int NUM_W = 3;
  localparam int P_W = 5;
  localparam int DEPTH = 2;

  // Ghost fields ride in header DW3, which the arbiter never reads, and each data beat carries
  // its beat index, TLP number and class. P TLPs are numbered wider than the others, because an
  // NP or Cpl entry may wait while many of them pass.
  localparam int TAG_LSB = 96;

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [P_W-1:0] p_num_t;

  typedef struct packed {
    num_t   number;
    logic   session;
    logic   payload;
    logic   long;
    logic   ro;
    p_num_t p_before;
  } entry_t;

  typedef struct packed {
    logic [1:0] tlp_class;
    p_num_t     p_before;
    logic       ro;
    logic       session;
    num_t       number;
  } tag_t;

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // link, registered as tl_link_up
  logic link_up;
  logic link_drop;
  logic link_rise;
  logic session;

  always_ff @(posedge clk) begin
    if (init) begin
      link_up   <= 1'b0;
      link_drop <= 1'b0;
      link_rise <= 1'b0;
      session   <= 1'b0;
    end else begin
      link_up   <= link_choice;
      link_drop <= link_up && !link_choice;
      link_rise <= !link_up && link_choice;
      if (link_drop) session <= !session;
    end
  end

  ptm_axb_cfg_if cfg ();
  ptm_axb_event_if events ();
  ptm_axb_order_if order ();
  ptm_axb_rdreq_if rdreq ();
  ptm_axb_tlp_if tlp_p ();
  ptm_axb_tlp_if tlp_np ();
  ptm_axb_tlp_if tlp_cpl ();

  always_comb begin
    cfg.enable = 1'b1;
    cfg.link_up = link_up;
    cfg.link_drop = link_drop;
    cfg.link_rise = link_rise;
    cfg.requester_id = '0;
    cfg.mps = '0;
    cfg.mrrs = '0;
    cfg.rcb = 1'b0;
    cfg.cpl_timeout = '0;
    cfg.cpl_timeout_write = 1'b0;
    cfg.ob_window = '{default: '0};
    cfg.ib_window = '{default: '0};
  end

  // class queues

  // Each source follows the bridge's own: a TLP is queued with the P count, its head is shown
  // with the queue's p_clear, and after a link drop the queue is emptied one entry a cycle with
  // new TLPs held back until it is empty. p_queued follows the P sops taken at a link drop.
  logic [CLASSES-1:0] src_valid;
  logic [CLASSES-1:0] src_ready;
  logic [CLASSES-1:0] src_sop;
  logic [CLASSES-1:0] src_eop;
  logic [CLASSES-1:0] src_clear;
  logic [CLASSES-1:0] src_ro;
  logic [HDR_W-1:0] src_hdr[CLASSES];
  logic [DATA_W-1:0] src_data[CLASSES];
  logic [DCREDIT_W-1:0] src_dcredits[CLASSES];
  logic [1:0] withdrawn[CLASSES];

  logic [CLASSES-1:0] push;
  logic [CLASSES-1:0] discard;
  logic [CLASSES-1:0] take;
  logic [CLASSES-1:0] take_sop;
  logic [CLASSES-1:0] busy;
  logic [CLASSES-1:0] draining;
  logic [CLASSES-1:0] flush_mode;
  logic [CLASSES-1:0] empty;
  logic [CLASSES-1:0] full;
  entry_t head[CLASSES];
  entry_t current[CLASSES];
  entry_t push_entry[CLASSES];
  p_num_t pushed[CLASSES];
  logic [SEQ_W-1:0] p_queued;
  logic [SEQ_W-1:0] p_taken;
  logic [SEQ_W-1:0] p_taken_next;
  logic [1:0] level[CLASSES];

  assign take = src_valid & src_ready;
  assign take_sop = take & src_sop;
  assign p_taken_next = p_taken + SEQ_W'(take_sop[CLASS_P]);

  for (genvar c = 0; c < CLASSES; c++) begin : g_source
    logic [SEQ_W-1:0] unused_seq;
    entry_t shown;
    tag_t tag;

    assign flush_mode[c] = !link_up || draining[c];
    assign push[c] = push_choice[c] && !full[c] && !flush_mode[c];
    assign discard[c] = !empty[c] && flush_mode[c];

    // P and NP have their fixed shapes. A Cpl may carry data, and only a Cpl may set RO.
    always_comb begin
      push_entry[c] = '0;
      push_entry[c].number = pushed[c][NUM_W-1:0];
      push_entry[c].session = session;
      push_entry[c].p_before = pushed[CLASS_P];
      push_entry[c].payload = (c == CLASS_P) || ((c == CLASS_CPL) && payload_choice[c]);
      push_entry[c].long = push_entry[c].payload && long_choice[c];
      push_entry[c].ro = (c == CLASS_CPL) && ro_choice[c];
    end

    ptm_axb_wait_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .count      (order.p_sent),
        .push       (push[c]),
        .push_data  (push_entry[c]),
        .push_seq   (p_queued),
        .pop        (take_sop[c] || discard[c]),
        .pop_data   (head[c]),
        .pop_seq    (unused_seq),
        .pop_reached(src_clear[c]),
        .empty      (empty[c]),
        .full       (full[c]),
        .level      (level[c])
    );

    always_ff @(posedge clk) begin
      if (init) begin
        pushed[c]   <= '0;
        busy[c]     <= 1'b0;
        draining[c] <= 1'b0;
      end else begin
        if (push[c]) pushed[c] <= pushed[c] + 1'b1;
        draining[c] <= flush_mode[c] && (level[c] > 2'd1);
        if (take_sop[c]) begin
          busy[c] <= head[c].long;
          current[c] <= head[c];
        end else if (take[c]) begin
          busy[c] <= 1'b0;
        end
      end
    end

    // the head's sop at once, a later beat when the source has it
    assign shown = busy[c] ? current[c] : head[c];
    assign tag = '{2'(c), shown.p_before, shown.ro, shown.session, shown.number};

    assign src_valid[c] = busy[c] ? beat_choice[c] : (!empty[c] && !flush_mode[c]);
    assign src_sop[c] = !busy[c];
    assign src_eop[c] = busy[c] || !shown.long;
    assign src_ro[c] = shown.ro;

    always_comb begin
      src_hdr[c] = '0;
      src_hdr[c][TAG_LSB+:$bits(tag_t)] = tag;
      src_hdr[c][H_RO_BIT] = shown.ro;
      src_data[c] = '0;
      src_data[c][0] = busy[c];
      src_data[c][1+:NUM_W] = shown.number;
      src_data[c][1+NUM_W+:2] = 2'(c);
      src_dcredits[c] = shown.payload ? DCREDIT_W'(shown.long ? 4 : 2) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      p_taken  <= '0;
      p_queued <= '0;
    end else begin
      p_taken <= p_taken_next;
      if (link_drop) p_queued <= p_taken_next;
      else if (push[CLASS_P]) p_queued <= p_queued + 1'b1;
    end
  end

  always_comb begin
    tlp_p.valid = src_valid[CLASS_P];
    tlp_p.sop = src_sop[CLASS_P];
    tlp_p.eop = src_eop[CLASS_P];
    tlp_p.hdr = src_hdr[CLASS_P];
    tlp_p.data = src_data[CLASS_P];
    tlp_p.dcredits = src_dcredits[CLASS_P];
    tlp_p.p_clear = 1'b1;
    tlp_p.ro = 1'b0;
    tlp_np.valid = src_valid[CLASS_NP];
    tlp_np.sop = src_sop[CLASS_NP];
    tlp_np.eop = src_eop[CLASS_NP];
    tlp_np.hdr = src_hdr[CLASS_NP];
    tlp_np.data = src_data[CLASS_NP];
    tlp_np.dcredits = '0;
    tlp_np.p_clear = src_clear[CLASS_NP];
    tlp_np.ro = 1'b0;
    tlp_cpl.valid = src_valid[CLASS_CPL];
    tlp_cpl.sop = src_sop[CLASS_CPL];
    tlp_cpl.eop = src_eop[CLASS_CPL];
    tlp_cpl.hdr = src_hdr[CLASS_CPL];
    tlp_cpl.data = src_data[CLASS_CPL];
    tlp_cpl.dcredits = src_dcredits[CLASS_CPL];
    tlp_cpl.p_clear = src_clear[CLASS_CPL];
    tlp_cpl.ro = src_ro[CLASS_CPL];
    src_ready = {tlp_cpl.ready, tlp_np.ready, tlp_p.ready};
    withdrawn[CLASS_P] = tlp_p.withdrawn;
    withdrawn[CLASS_NP] = tlp_np.withdrawn;
    withdrawn[CLASS_CPL] = tlp_cpl.withdrawn;
  end

  // unit
  logic              tl_tx_valid;
  logic              tl_tx_sop;
  logic              tl_tx_eop;
  logic [ HDR_W-1:0] tl_tx_hdr;
  logic [DATA_W-1:0] tl_tx_data;

  ptm_axb_tx_arb u_tx_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_tx_valid  (tl_tx_valid),
      .tl_tx_ready  (tl_tx_ready),
      .tl_tx_sop    (tl_tx_sop),
      .tl_tx_eop    (tl_tx_eop),
      .tl_tx_hdr    (tl_tx_hdr),
      .tl_tx_data   (tl_tx_data),
      .tl_tx_fc_ph  (tl_tx_fc_ph),
      .tl_tx_fc_pd  (tl_tx_fc_pd),
      .tl_tx_fc_nph (tl_tx_fc_nph),
      .tl_tx_fc_npd (tl_tx_fc_npd),
      .tl_tx_fc_cplh(tl_tx_fc_cplh),
      .tl_tx_fc_cpld(tl_tx_fc_cpld),
      .tl_tx_fc_inf (tl_tx_fc_inf),
      .cfg          (cfg.unit),
      .ev           (events.unit),
      .order        (order.tx_arb),
      .p            (tlp_p.dst),
      .np           (tlp_np.dst),
      .cpl          (tlp_cpl.dst),
      .rdreq        (rdreq.tx_arb)
  );

  // TLPs against the queues

  // taken counts, per class, the TLPs whose sop the arbiter took or that their source discarded,
  // so it is the number the next sop taken must carry. decided also counts the sops cut in the
  // arbiter and moves at tl_tx instead of the take, so it is the number the next sop to leave
  // must carry.
  tag_t out_tag;
  logic sop_sent;
  logic [CLASSES-1:0] class_sent;
  p_num_t taken[CLASSES];
  p_num_t decided[CLASSES];
  p_num_t p_ahead_sent;

  assign out_tag = tl_tx_hdr[TAG_LSB+:$bits(tag_t)];
  assign sop_sent = tl_tx_valid && tl_tx_ready && tl_tx_sop;
  assign p_ahead_sent = decided[CLASS_P] - out_tag.p_before;

  for (genvar c = 0; c < CLASSES; c++) begin : g_decided
    assign class_sent[c] = sop_sent && (out_tag.tlp_class == 2'(c));

    always_ff @(posedge clk) begin
      if (init) begin
        taken[c]   <= '0;
        decided[c] <= '0;
      end else begin
        taken[c]   <= taken[c] + P_W'(take_sop[c]) + P_W'(discard[c]);
        decided[c] <= decided[c] + P_W'(class_sent[c]) + P_W'(withdrawn[c]) + P_W'(discard[c]);
      end
    end
  end

  // P TLPs still queued ahead of each NP and Cpl entry, in a copy of the two queue slots that
  // counts down as P sops are taken or discarded. A count kept this way does not wrap however
  // long an entry waits.
  localparam int AHEAD_W = 2;

  logic               p_gone;
  logic [AHEAD_W-1:0] p_waiting;
  logic [AHEAD_W-1:0] ahead     [CLASSES][DEPTH];

  assign p_gone = take_sop[CLASS_P] || discard[CLASS_P];
  assign p_waiting = AHEAD_W'(level[CLASS_P]) - AHEAD_W'(p_gone);

  for (genvar c = 0; c < CLASSES; c++) begin : g_ahead
    logic [AHEAD_W-1:0] kept[DEPTH];

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        kept[i] = ahead[c][i] - AHEAD_W'(p_gone && (ahead[c][i] != '0));
      end
    end

    always_ff @(posedge clk) begin
      if (take_sop[c] || discard[c]) begin
        ahead[c][0] <= kept[1];
        if (push[c]) ahead[c][level[c]-1] <= p_waiting;
      end else begin
        ahead[c] <= kept;
        if (push[c]) ahead[c][level[c]] <= p_waiting;
      end
    end
  end

  // Queue order up to the arbiter's take. The arbiter's own order from take to tl_tx is in the
  // port properties, and the two together give the order on tl_tx, which is also checked
  // directly to a bounded depth.
  logic [CLASSES-1:0] take_order_ok;
  logic               tx_order_ok;

  for (genvar c = 0; c < CLASSES; c++) begin : g_take_order
    assign take_order_ok[c] = !take_sop[c] || ((head[c].number == taken[c][NUM_W-1:0])
        && (head[c].session == session)
        && ((c == CLASS_P) || ((c == CLASS_CPL) && head[c].ro) || (ahead[c][0] == '0)));
  end

  assign tx_order_ok = !sop_sent || ((out_tag.tlp_class != 2'd3)
      && (out_tag.number == decided[out_tag.tlp_class][NUM_W-1:0])
      && ((out_tag.session == session) || link_drop)
      && (!(class_sent[CLASS_NP] || (class_sent[CLASS_CPL] && !out_tag.ro))
          || !p_ahead_sent[P_W-1]));

  // each class in its own order, every TLP once, and NP or Cpl without RO after every earlier P
  queue_take_order :
  assert property (@(posedge clk) !rst_n || (take_order_ok == '1));

  queue_tx_order :
  assert property (@(posedge clk) !rst_n || tx_order_ok);

  // Invariants that make the queue order inductive, over the queue slots and the arbiter's
  // P count and TLP owner. Entries left from before a link drop are all that a queue holds
  // until it has flushed them.
  logic [CLASSES-1:0] class_ok;
  logic [CLASSES-1:0] stale;

  for (genvar c = 0; c < CLASSES; c++) begin : g_lemma
    entry_t             slot         [DEPTH];
    logic   [SEQ_W-1:0] slot_seq     [DEPTH];
    logic   [DEPTH-1:0] live;
    logic   [DEPTH-1:0] slot_ok;
    logic   [DEPTH-1:0] slot_reached;

    for (genvar k = 0; k < DEPTH; k++) begin : g_slot
      logic index;

      assign index = g_source[c].u_queue.read_ptr + 1'(k);
      assign slot[k] = entry_t'(g_source[c].u_queue.entry[index]);
      assign slot_seq[k] = g_source[c].u_queue.entry_seq[index];
      assign slot_reached[k] = g_source[c].u_queue.reached_q[index];
      assign live[k] = 2'(k) < level[c];
      assign slot_ok[k] = !live[k] || ((slot[k].number == taken[c][NUM_W-1:0] + NUM_W'(k))
          && ((slot[k].session == session) == !stale[c])
          && ((c == CLASS_P) || stale[c] || ((ahead[c][k] == '0)
              ? (slot_reached[k] || (slot_seq[k] == p_taken))
              : (!slot_reached[k] && (SEQ_W'(ahead[c][k]) == slot_seq[k] - p_taken)
                 && (2'(ahead[c][k]) <= level[CLASS_P])))));
    end

    assign stale[c] = (level[c] != '0) && (slot[0].session != session);
    assign class_ok[c] = (slot_ok == '1) && (level[c] <= 2'(DEPTH))
        && (g_source[c].u_queue.write_ptr == g_source[c].u_queue.read_ptr + level[c][0])
        && (pushed[c] == taken[c] + P_W'(level[c]))
        && (!stale[c] || !link_up || draining[c])
        && (busy[c] == (u_tx_arb.busy && u_tx_arb.owner[c]));
  end

  lemma_queues :
  assert property (@(posedge clk) !rst_n || (class_ok == '1));

  lemma_p_counts :
  assert property (@(posedge clk) !rst_n || ((u_tx_arb.p_sent == p_taken)
                   && (p_queued == p_taken + (stale[CLASS_P] ? '0 : SEQ_W'(level[CLASS_P])))
                   && ((u_tx_arb.owner & (u_tx_arb.owner - 1'b1)) == '0)));

  // reachability of the interesting cases
  logic [1:0] p_passed;
  logic       np_waited;

  always_ff @(posedge clk) begin
    if (init || !src_valid[CLASS_P] || take_sop[CLASS_P]) p_passed <= '0;
    else if ((take_sop != '0) && (p_passed != '1)) p_passed <= p_passed + 1'b1;
    if (init || take_sop[CLASS_NP]) np_waited <= 1'b0;
    else if (src_valid[CLASS_NP] && !src_clear[CLASS_NP]) np_waited <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // an NP held behind a P, then sent
      cover (class_sent[CLASS_NP] && np_waited);
      // an RO completion ahead of an earlier P
      cover (class_sent[CLASS_CPL] && out_tag.ro && p_ahead_sent[P_W-1]);
      // a P head passed by one TLP of each other class
      cover (p_passed == 2'd2 && take_sop[CLASS_P]);
      // two sops cut at one link drop
      cover (2'(withdrawn[CLASS_P]) + 2'(withdrawn[CLASS_NP]) + 2'(withdrawn[CLASS_CPL]) == 2'd2);
      // traffic again after a link drop
      cover (sop_sent && session && class_sent[CLASS_NP]);
    end
  end

endmodule
