// Assertions bound into ptm_axb_tx_arb
module ptm_axb_tx_arb_checker
  import ptm_axb_pkg::*;
#(
    parameter int CLASSES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [  CLASSES-1:0] src_valid,
    input logic [  CLASSES-1:0] src_ready,
    input logic [  CLASSES-1:0] src_sop,
    input logic [  CLASSES-1:0] src_eop,
    input logic [    HDR_W-1:0] src_hdr      [CLASSES],
    input logic [   DATA_W-1:0] src_data     [CLASSES],
    input logic [  CLASSES-1:0] src_ro,
    input logic [  CLASSES-1:0] src_p_clear,
    input logic [DCREDIT_W-1:0] src_dcredits [CLASSES],
    input logic [          1:0] src_withdrawn[CLASSES],
    input logic [    SEQ_W-1:0] p_sent,

    input logic                 tl_tx_valid,
    input logic                 tl_tx_ready,
    input logic                 tl_tx_sop,
    input logic                 tl_tx_eop,
    input logic [    HDR_W-1:0] tl_tx_hdr,
    input logic [   DATA_W-1:0] tl_tx_data,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    input logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    input logic [   FC_NUM-1:0] tl_tx_fc_inf,

    input logic link_up,
    input logic link_drop,
    input logic link_rise,
    input logic arb_free,

    input logic               np_sent,
    input logic [  TAG_W-1:0] np_sent_tag,
    input logic [CNT_NUM-1:0] count
);

  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;
  localparam int CLASS_W = 2;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PIPE_BEATS = 2;
  localparam int WAIT_BOUND = CLASSES - 1;
  localparam int GHOST_W = 32;

  typedef struct packed {
    logic               sop;
    logic               eop;
    logic [CLASS_W-1:0] tlp_class;
    logic               ro;
    logic [GHOST_W-1:0] p_before;
    logic [HDR_W-1:0]   hdr;
    logic [DATA_W-1:0]  data;
  } entry_t;

  function automatic logic [FC_DATA_W-1:0] payload_credits(input logic [HDR_W-1:0] hdr);
    if (!hdr_has_data(hdr)) return '0;
    return FC_DATA_W'(data_credits(hdr_length(hdr)));
  endfunction

  // P sops taken, as a count that never wraps in a test
  logic   [GHOST_W-1:0] p_started;

  // beats and starts taken from the sources
  logic   [CLASSES-1:0] take;
  logic   [CLASSES-1:0] start;
  logic                 take_any;
  entry_t               taken;

  assign take = src_valid & src_ready;
  assign start = take & src_sop;
  assign take_any = |take;

  always_comb begin
    taken = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (take[c]) begin
        taken.sop = src_sop[c];
        taken.eop = src_eop[c];
        taken.tlp_class = CLASS_W'(c);
        taken.ro = src_ro[c];
        taken.p_before = p_started;
        taken.hdr = src_hdr[c];
        taken.data = src_data[c];
      end
    end
  end

  // credits, with the data each head's Length asks for
  logic [FC_DATA_W-1:0] data_needed[CLASSES];
  logic [  CLASSES-1:0] credit_ok;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      data_needed[c] = (c == CLASS_NP) ? '0 : payload_credits(src_hdr[c]);
    end
  end

  ptm_axb_tx_credit_model #(
      .CLASSES(CLASSES)
  ) u_credits (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_rise    (link_rise),
      .start        (start),
      .data_needed  (data_needed),
      .tl_tx_fc_ph  (tl_tx_fc_ph),
      .tl_tx_fc_pd  (tl_tx_fc_pd),
      .tl_tx_fc_nph (tl_tx_fc_nph),
      .tl_tx_fc_npd (tl_tx_fc_npd),
      .tl_tx_fc_cplh(tl_tx_fc_cplh),
      .tl_tx_fc_cpld(tl_tx_fc_cpld),
      .tl_tx_fc_inf (tl_tx_fc_inf),
      .credit_ok    (credit_ok)
  );

  // eligibility as the sources state it
  // Whether p_clear itself is right is checked at the sources, which see each entry queued.
  logic [CLASSES-1:0] eligible;

  assign eligible[CLASS_P]   = 1'b1;
  assign eligible[CLASS_NP]  = src_p_clear[CLASS_NP];
  assign eligible[CLASS_CPL] = src_ro[CLASS_CPL] || src_p_clear[CLASS_CPL];

  always_ff @(posedge clk) begin
    if (!rst_n) p_started <= '0;
    else if (start[CLASS_P]) p_started <= p_started + 1'b1;
  end

  // one TLP at a time
  logic in_tlp;
  logic [CLASSES-1:0] tlp_owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp <= 1'b0;
      tlp_owner <= '0;
    end else if (take_any) begin
      in_tlp <= !taken.eop;
      if (taken.sop) tlp_owner <= take;
    end
  end

  // Shadow queue of the beats taken and not yet out on tl_tx. At the edge after a link drop,
  // every beat from the first sop not yet sent is dropped, and so are the later beats of that TLP.
  entry_t queue[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_count;
  logic drop_rest;
  logic [GHOST_W-1:0] p_left;
  logic [1:0] discards_due;

  entry_t queue_next[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] count_next;
  logic drop_next;
  logic [GHOST_W-1:0] p_left_next;
  logic [2:0] cut_sops;
  logic [1:0] cut_class[CLASSES];
  logic sent;
  logic cut_open;

  assign sent = tl_tx_valid && tl_tx_ready;

  always_comb begin
    queue_next = queue;
    count_next = queue_count;
    drop_next = drop_rest;
    p_left_next = p_left;
    cut_sops = '0;
    cut_class = '{default: '0};
    cut_open = 1'b0;

    if (sent && (queue_count != '0)) begin
      if (queue[0].sop && (queue[0].tlp_class == CLASS_W'(CLASS_P)))
        p_left_next = p_left_next + 1'b1;
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) queue_next[i] = queue[i+1];
      count_next = count_next - 1'b1;
    end

    if (link_drop) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if ((i < int'(count_next)) && queue_next[i].sop) cut_open = 1'b1;
      end
      if (cut_open) begin
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if ((i == int'(count_next) - 1) && queue_next[i].eop) cut_open = 1'b0;
        end
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if ((i < int'(count_next)) && queue_next[i].sop) begin
          cut_sops = cut_sops + 1'b1;
          cut_class[queue_next[i].tlp_class] = cut_class[queue_next[i].tlp_class] + 1'b1;
          if (queue_next[i].tlp_class == CLASS_W'(CLASS_P)) p_left_next = p_left_next + 1'b1;
        end
      end
      for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
        if ((i < int'(count_next)) && queue_next[i].sop) count_next = QUEUE_W'(i);
      end
      drop_next = drop_next || cut_open;
    end

    if (take_any) begin
      if (!drop_next && (int'(count_next) < QUEUE_DEPTH)) begin
        queue_next[int'(count_next)] = taken;
        count_next = count_next + 1'b1;
      end
      if (taken.eop) drop_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      drop_rest <= 1'b0;
      p_left <= '0;
      discards_due <= '0;
    end else begin
      queue <= queue_next;
      queue_count <= count_next;
      drop_rest <= drop_next;
      p_left <= p_left_next;
      discards_due <= discards_due + 2'(cut_sops) - 2'(count[CNT_TX_DISCARD]);
    end
  end

  // P progress: once P could start on a free bus, at most one NP and one Cpl go before it
  logic p_ready;
  logic [1:0] p_wait;

  assign p_ready = src_valid[CLASS_P] && src_sop[CLASS_P] && credit_ok[CLASS_P] && arb_free;

  always_ff @(posedge clk) begin
    if (!rst_n || start[CLASS_P] || !p_ready) p_wait <= '0;
    else if (start[CLASS_NP] || start[CLASS_CPL]) p_wait <= p_wait + 1'b1;
  end

  // tl_tx held while stalled
  logic stall_before;
  logic drop_before;
  logic [1 + 1 + HDR_W + DATA_W - 1:0] out_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_before <= 1'b0;
      drop_before  <= 1'b0;
    end else begin
      stall_before <= tl_tx_valid && !tl_tx_ready;
      drop_before  <= link_drop;
    end
    out_before <= {tl_tx_sop, tl_tx_eop, tl_tx_hdr, tl_tx_data};
  end

  // the properties, each as one expression
  logic tx_held_ok;
  logic queue_ok;
  logic order_ok;
  logic credit_rule_ok;
  logic start_rule_ok;
  logic progress_ok;
  logic events_ok;
  logic credits_stated_ok;
  logic withdrawn_ok;

  assign tx_held_ok = !stall_before || (tl_tx_valid
      && ({tl_tx_sop, tl_tx_eop, tl_tx_hdr, tl_tx_data} == out_before))
      || (drop_before && out_before[1 + HDR_W + DATA_W]);

  assign queue_ok = (int'(queue_count) <= PIPE_BEATS) && (tl_tx_valid == (queue_count != '0))
      && (!tl_tx_valid || ((tl_tx_sop == queue[0].sop) && (tl_tx_eop == queue[0].eop)
      && (tl_tx_data == queue[0].data) && (!tl_tx_sop || (tl_tx_hdr == queue[0].hdr))));

  assign order_ok = !(sent && tl_tx_sop) || (queue[0].tlp_class == CLASS_W'(CLASS_P))
      || ((queue[0].tlp_class == CLASS_W'(CLASS_CPL)) && queue[0].ro)
      || (p_left >= queue[0].p_before);

  assign credit_rule_ok = ((start & ~credit_ok) == '0) && ((start & ~eligible) == '0);

  assign start_rule_ok = ((start == '0) || link_up) && ((take & (take - 1'b1)) == '0)
      && ((start == '0) || !in_tlp) && (!in_tlp || !take_any || (take == tlp_owner));

  assign progress_ok = (int'(p_wait) <= WAIT_BOUND)
      && (!arb_free || ((src_valid & src_sop & eligible & credit_ok) == '0) || (start != '0));

  assign events_ok = (np_sent == (sent && tl_tx_sop && (queue[0].tlp_class == CLASS_W'(CLASS_NP))))
      && (!np_sent || (np_sent_tag == tl_tx_hdr[H_TAG_LSB+:TAG_W]))
      && (count[CNT_TX_MWR] == (sent && tl_tx_sop && (queue[0].tlp_class == CLASS_W'(CLASS_P))))
      && (count[CNT_TX_CPL] == (sent && tl_tx_sop && (queue[0].tlp_class == CLASS_W'(CLASS_CPL))))
      && (!count[CNT_TX_DISCARD] || (discards_due != '0));

  assign withdrawn_ok = (p_sent == SEQ_W'(p_started))
      && (src_withdrawn[CLASS_P] == cut_class[CLASS_P])
      && (src_withdrawn[CLASS_NP] == cut_class[CLASS_NP])
      && (src_withdrawn[CLASS_CPL] == cut_class[CLASS_CPL]);

  assign credits_stated_ok = ((start[CLASS_P] == 1'b0)
      || (FC_DATA_W'(src_dcredits[CLASS_P]) == payload_credits(
      src_hdr[CLASS_P]
  ))) && ((start[CLASS_CPL] == 1'b0) || (FC_DATA_W'(src_dcredits[CLASS_CPL]) == payload_credits(
      src_hdr[CLASS_CPL]
  )));

  // Concurrent properties run in simulation only. The proof tools read the single-expression
  // forms further down.
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // tl_tx handshake
  a_tx_held :
  assert property (tl_tx_valid && !tl_tx_ready && !link_drop |=> tl_tx_valid && $stable(
      {tl_tx_sop, tl_tx_eop, tl_tx_hdr, tl_tx_data}
  ))
  else $error("tl_tx beat changed or withdrawn before ready");

  a_tx_cut_only_sop :
  assert property (tl_tx_valid && !tl_tx_ready && link_drop |=> (tl_tx_valid && $stable(
      {tl_tx_sop, tl_tx_eop, tl_tx_hdr, tl_tx_data}
  )) || $past(
      tl_tx_sop
  ))
  else $error("a beat of a TLP whose sop went out was cut at link down");

  // sources hold what they show, but for a discard while the link is down
  for (genvar c = 0; c < CLASSES; c++) begin : g_source
    logic [1 + 1 + HDR_W + DATA_W - 1:0] shown;
    logic [1 + 1 + HDR_W + DATA_W - 1:0] shown_before;
    logic held_before;

    assign shown = {src_sop[c], src_eop[c], src_sop[c] ? src_hdr[c] : '0, src_data[c]};

    always_ff @(posedge clk) begin
      held_before  <= src_valid[c] && !src_ready[c] && link_up;
      shown_before <= shown;
    end

    a_source_held :
    assert property (held_before && link_up |-> src_valid[c] && (shown == shown_before))
    else $error("class %0d source changed or withdrew its beat before ready", c);
  end

  // nothing lost, duplicated or reordered
  a_queue :
  assert property (queue_ok)
  else
    $error("tl_tx beat differs from the beat taken (%0d beats in flight)", $sampled(queue_count));

  // ordering: NP, and Cpl without RO, never before a P that started earlier
  a_order :
  assert property (order_ok)
  else $error("class %0d sop left before an earlier P", $sampled(queue[0].tlp_class));

  // the counts and cuts the sources rely on
  a_p_sent_withdrawn :
  assert property (withdrawn_ok)
  else $error("p_sent is not the P sops taken, or withdrawn does not match the sops cut");

  a_start_rules :
  assert property (credit_rule_ok)
  else $error("TLP started without credits or before it was eligible");

  a_one_tlp :
  assert property (start_rule_ok)
  else $error("start while the link is down, or beats of two TLPs interleaved");

  // P is granted on a free bus unless another class is, and at most two TLPs go before it
  a_progress :
  assert property (progress_ok)
  else $error("P waited past its bound, or the free bus idled with a candidate");

  a_events :
  assert property (events_ok)
  else $error("np_sent or a sent count does not match tl_tx");

  a_dcredits :
  assert property (credits_stated_ok)
  else $error("a source's dcredits differ from its header's Length");

  c_cut :
  cover property (link_drop && tl_tx_valid && !tl_tx_ready && tl_tx_sop);

  c_p_waits :
  cover property (p_wait == 2'd2);

  c_stall_full :
  cover property (queue_count == QUEUE_W'(PIPE_BEATS));
`endif

  // proof forms
  f_tx_held :
  assert property (@(posedge clk) !rst_n || tx_held_ok);

  f_queue :
  assert property (@(posedge clk) !rst_n || queue_ok);

  f_order :
  assert property (@(posedge clk) !rst_n || (order_ok && withdrawn_ok));

  f_start_rules :
  assert property (@(posedge clk) !rst_n || (credit_rule_ok && start_rule_ok));

  f_progress :
  assert property (@(posedge clk) !rst_n || progress_ok);

endmodule

bind ptm_axb_tx_arb ptm_axb_tx_arb_checker #(
    .CLASSES(CLASSES)
) u_tx_arb_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .src_valid    (src_valid),
    .src_ready    (src_ready),
    .src_sop      (src_sop),
    .src_eop      (src_eop),
    .src_hdr      (src_hdr),
    .src_data     (src_data),
    .src_ro       ({cpl.ro, np.ro, p.ro}),
    .src_p_clear  ({cpl.p_clear, np.p_clear, p.p_clear}),
    .src_dcredits ('{p.dcredits, np.dcredits, cpl.dcredits}),
    .src_withdrawn('{p.withdrawn, np.withdrawn, cpl.withdrawn}),
    .p_sent       (order.p_sent),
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
    .link_up      (cfg.link_up),
    .link_drop    (cfg.link_drop),
    .link_rise    (cfg.link_rise),
    .arb_free     (arb_free),
    .np_sent      (rdreq.np_sent),
    .np_sent_tag  (rdreq.np_sent_tag),
    .count        (ev.count)
);
