// Class order, P first, credits and the round robin bound of the transmit arbiter, seen from its ports
module ptm_axb_tx_order_sva
  import ptm_axb_pkg::*;
#(
    parameter int CLASSES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic link_up,
    input logic link_drop,
    input logic link_rise,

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
    input logic [   FC_NUM-1:0] tl_tx_fc_inf
);

  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;
  localparam int CLASS_W = 2;
  localparam int HELD = 2;
  localparam int HELD_W = 2;
  localparam int WAIT_W = 2;
  localparam int WAIT_BOUND = CLASSES - 1;

  typedef struct packed {
    logic               sop;
    logic               eop;
    logic [CLASS_W-1:0] tlp_class;
    logic [HDR_W-1:0]   hdr;
    logic [DATA_W-1:0]  data;
  } beat_t;

  // beats and sops taken from the sources
  logic  [CLASSES-1:0] take;
  logic  [CLASSES-1:0] start;
  logic                take_any;
  beat_t               taken;

  assign take = src_valid & src_ready;
  assign start = take & src_sop;
  assign take_any = take != '0;

  always_comb begin
    taken = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (take[c]) begin
        taken.sop = src_sop[c];
        taken.eop = src_eop[c];
        taken.tlp_class = CLASS_W'(c);
        taken.hdr = src_sop[c] ? src_hdr[c] : '0;
        taken.data = src_data[c];
      end
    end
  end

  // credits, with the data each head's dcredits asks for, as the arbiter takes it
  logic [FC_DATA_W-1:0] data_needed[CLASSES];
  logic [  CLASSES-1:0] credit_ok;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      data_needed[c] = (c == CLASS_NP) ? '0 : FC_DATA_W'(src_dcredits[c]);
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

  // one TLP at a time, from the source side
  logic               in_tlp;
  logic [CLASSES-1:0] owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp <= 1'b0;
      owner  <= '0;
    end else if (take_any) begin
      in_tlp <= !taken.eop;
      if (taken.sop) owner <= take;
    end
  end

  // Shadow of the beats taken and not yet sent. At the edge after a link drop the beats from the
  // first sop not yet sent are cut, and the rest of a TLP cut that way is taken and dropped.
  beat_t              held       [   HELD];
  logic  [HELD_W-1:0] held_count;
  logic               drop_rest;
  beat_t              held_next  [   HELD];
  logic  [HELD_W-1:0] count_next;
  logic               drop_next;
  logic               cut_open;
  logic  [       1:0] cut_class  [CLASSES];
  logic               sent;
  logic               overflow;

  assign sent = tl_tx_valid && tl_tx_ready;

  always_comb begin
    held_next  = held;
    count_next = held_count;
    drop_next  = drop_rest;
    cut_open   = 1'b0;
    cut_class  = '{default: '0};
    overflow   = 1'b0;

    if (sent && (held_count != '0)) begin
      held_next[0] = held[1];
      count_next   = count_next - 1'b1;
    end

    if (link_drop) begin
      for (int i = HELD - 1; i >= 0; i--) begin
        if ((i < int'(count_next)) && held_next[i].sop) begin
          cut_open = !held_next[int'(count_next)-1].eop;
        end
      end
      for (int i = 0; i < HELD; i++) begin
        if ((i < int'(count_next)) && held_next[i].sop) begin
          cut_class[held_next[i].tlp_class] = cut_class[held_next[i].tlp_class] + 1'b1;
        end
      end
      for (int i = HELD - 1; i >= 0; i--) begin
        if ((i < int'(count_next)) && held_next[i].sop) count_next = HELD_W'(i);
      end
      drop_next = drop_next || cut_open;
    end

    if (take_any) begin
      if (!drop_next) begin
        if (int'(count_next) < HELD) held_next[int'(count_next)] = taken;
        else overflow = 1'b1;
        count_next = count_next + 1'b1;
      end
      if (taken.eop) drop_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      drop_rest  <= 1'b0;
    end else begin
      held_count <= count_next;
      drop_rest  <= drop_next;
    end
    held <= held_next;
  end

  // Each class's waits: starts of the other classes while it offers a sop that is eligible and
  // has credits. The bus is free when no TLP is being taken, the output is empty and the link
  // has been up for a cycle.
  logic [CLASSES-1:0] eligible;
  logic [CLASSES-1:0] candidate;
  logic               bus_free;
  logic [ WAIT_W-1:0] waits     [CLASSES];

  assign eligible[CLASS_P] = 1'b1;
  assign eligible[CLASS_NP] = src_p_clear[CLASS_NP];
  assign eligible[CLASS_CPL] = src_ro[CLASS_CPL] || src_p_clear[CLASS_CPL];
  assign candidate = src_valid & src_sop & eligible & credit_ok;
  assign bus_free = link_up && !link_rise && !in_tlp && !tl_tx_valid;

  for (genvar c = 0; c < CLASSES; c++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !candidate[c] || start[c]) waits[c] <= '0;
      else if ((start != '0) && (waits[c] != '1)) waits[c] <= waits[c] + 1'b1;
    end
  end

  // properties, each as one expression
  logic order_ok;
  logic cut_ok;
  logic eligible_ok;
  logic credit_ok_at_start;
  logic one_tlp_ok;
  logic wait_ok;
  logic busy_ok;

  assign order_ok = !overflow && (tl_tx_valid == (held_count != '0))
      && (!tl_tx_valid || ((tl_tx_sop == held[0].sop) && (tl_tx_eop == held[0].eop)
      && (tl_tx_data == held[0].data) && (!tl_tx_sop || (tl_tx_hdr == held[0].hdr))));

  assign cut_ok = (src_withdrawn[CLASS_P] == cut_class[CLASS_P])
      && (src_withdrawn[CLASS_NP] == cut_class[CLASS_NP])
      && (src_withdrawn[CLASS_CPL] == cut_class[CLASS_CPL]);

  assign eligible_ok = (start & ~eligible) == '0;

  assign credit_ok_at_start = (start & ~credit_ok) == '0;

  assign one_tlp_ok = ((take & (take - 1'b1)) == '0) && ((start == '0) || (link_up && !in_tlp))
      && (!in_tlp || !take_any || (take == owner));

  assign wait_ok = (int'(waits[CLASS_P]) <= WAIT_BOUND) && (int'(waits[CLASS_NP]) <= WAIT_BOUND)
      && (int'(waits[CLASS_CPL]) <= WAIT_BOUND);

  assign busy_ok = !bus_free || (candidate == '0) || (start != '0);

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Beats leave in the order taken, each once, unless cut at a link drop.
  tx_take_order :
  assert property (order_ok)
  else $error("tl_tx beat is not the oldest beat taken (%0d held)", $sampled(held_count));

  tx_cut_withdrawn :
  assert property (cut_ok)
  else $error("withdrawn counts differ from the sops cut at the link drop");

  // NP, and Cpl without RO, only once every P queued before them has started
  tx_eligible :
  assert property (eligible_ok)
  else $error("class %0b started before it was clear of earlier P", $sampled(start));

  tx_credits :
  assert property (credit_ok_at_start)
  else $error("class %0b started without credits", $sampled(start));

  tx_one_tlp :
  assert property (one_tlp_ok)
  else $error("two TLPs interleaved, or a start while the link is down");

  // round robin: an eligible head with credits waits for at most one TLP of each other class
  tx_wait_bound :
  assert property (wait_ok)
  else $error("a class waited past %0d other starts", WAIT_BOUND);

  tx_no_idle :
  assert property (busy_ok)
  else $error("free bus idled with candidates %0b", $sampled(candidate));
`endif

  // proof forms
  f_tx_take_order :
  assert property (@(posedge clk) !rst_n || (order_ok && cut_ok));

  f_tx_eligible :
  assert property (@(posedge clk) !rst_n || (eligible_ok && credit_ok_at_start && one_tlp_ok));

  f_tx_wait :
  assert property (@(posedge clk) !rst_n || (wait_ok && busy_ok));

endmodule

bind ptm_axb_tx_arb ptm_axb_tx_order_sva #(
    .CLASSES(CLASSES)
) u_tx_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (cfg.link_up),
    .link_drop    (cfg.link_drop),
    .link_rise    (cfg.link_rise),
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
    .tl_tx_fc_inf (tl_tx_fc_inf)
);
