// Transmit arbiter: the P, NP and Cpl classes onto tl_tx under PCIe ordering and flow-control
// credits. A class head may start when it is eligible (NP, and Cpl without RO, only once every P
// TLP queued before it has started) and each credit type it needs has room, and among those we
// go round robin from the class after the last one started. A started TLP's beats pass through
// an output register with a one-beat skid, so no source ready depends on tl_tx_ready.
module ptm_axb_tx_arb
  import ptm_axb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                 tl_tx_valid,
    input  logic                 tl_tx_ready,
    output logic                 tl_tx_sop,
    output logic                 tl_tx_eop,
    output logic [    HDR_W-1:0] tl_tx_hdr,
    output logic [   DATA_W-1:0] tl_tx_data,
    input  logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    input  logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    input  logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    input  logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    input  logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    input  logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    input  logic [   FC_NUM-1:0] tl_tx_fc_inf,

    ptm_axb_cfg_if.unit     cfg,
    ptm_axb_event_if.unit   ev,
    ptm_axb_order_if.tx_arb order,
    ptm_axb_tlp_if.dst      p,
    ptm_axb_tlp_if.dst      np,
    ptm_axb_tlp_if.dst      cpl,
    ptm_axb_rdreq_if.tx_arb rdreq
);

  localparam int CLASSES = 3;
  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;
  localparam int CLASS_W = 2;
  localparam int DISCARD_W = 2;

  typedef struct packed {
    logic               sop;
    logic               eop;
    logic [CLASS_W-1:0] tlp_class;
    logic [HDR_W-1:0]   hdr;
    logic [DATA_W-1:0]  data;
  } beat_t;

  // PCIe's credit rule: (limit - (consumed + needed)) mod 2^n at most 2^(n-1)
  function automatic logic header_room(input logic [FC_HDR_W-1:0] limit,
                                       input logic [FC_HDR_W-1:0] consumed);
    logic [FC_HDR_W-1:0] left;
    left = limit - consumed - FC_HDR_W'(1);
    return !left[FC_HDR_W-1] || (left[FC_HDR_W-2:0] == '0);
  endfunction

  function automatic logic data_room(input logic [FC_DATA_W-1:0] limit,
                                     input logic [FC_DATA_W-1:0] consumed,
                                     input logic [DCREDIT_W-1:0] needed);
    logic [FC_DATA_W-1:0] left;
    left = limit - consumed - FC_DATA_W'(needed);
    return !left[FC_DATA_W-1] || (left[FC_DATA_W-2:0] == '0);
  endfunction

  // sources
  logic [CLASSES-1:0] src_valid;
  logic [CLASSES-1:0] src_sop;
  logic [CLASSES-1:0] src_eop;
  logic [CLASSES-1:0] src_ready;
  logic [HDR_W-1:0] src_hdr[CLASSES];
  logic [DATA_W-1:0] src_data[CLASSES];

  assign src_valid = {cpl.valid, np.valid, p.valid};
  assign src_sop = {cpl.sop, np.sop, p.sop};
  assign src_eop = {cpl.eop, np.eop, p.eop};
  assign src_hdr[CLASS_P] = p.hdr;
  assign src_hdr[CLASS_NP] = np.hdr;
  assign src_hdr[CLASS_CPL] = cpl.hdr;
  assign src_data[CLASS_P] = p.data;
  assign src_data[CLASS_NP] = np.data;
  assign src_data[CLASS_CPL] = cpl.data;
  assign p.ready = src_ready[CLASS_P];
  assign np.ready = src_ready[CLASS_NP];
  assign cpl.ready = src_ready[CLASS_CPL];

  // credit limits, registered like tl_link_up
  logic [ FC_HDR_W-1:0] header_limit    [CLASSES];
  logic [FC_DATA_W-1:0] data_limit      [CLASSES];
  logic [  CLASSES-1:0] header_infinite;
  logic [  CLASSES-1:0] data_infinite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_limit <= '{default: '0};
      data_limit <= '{default: '0};
      header_infinite <= '0;
      data_infinite <= '0;
    end else begin
      header_limit[CLASS_P] <= tl_tx_fc_ph;
      header_limit[CLASS_NP] <= tl_tx_fc_nph;
      header_limit[CLASS_CPL] <= tl_tx_fc_cplh;
      data_limit[CLASS_P] <= tl_tx_fc_pd;
      data_limit[CLASS_NP] <= tl_tx_fc_npd;
      data_limit[CLASS_CPL] <= tl_tx_fc_cpld;
      header_infinite <= {tl_tx_fc_inf[FC_CPLH], tl_tx_fc_inf[FC_NPH], tl_tx_fc_inf[FC_PH]};
      data_infinite <= {tl_tx_fc_inf[FC_CPLD], tl_tx_fc_inf[FC_NPD], tl_tx_fc_inf[FC_PD]};
    end
  end

  // A TLP without payload needs no data credit, and an MRd none whatever dcredits holds.
  logic [DCREDIT_W-1:0] data_needed[CLASSES];

  assign data_needed[CLASS_P]   = p.dcredits;
  assign data_needed[CLASS_NP]  = '0;
  assign data_needed[CLASS_CPL] = cpl.dcredits;

  // consumed counters and room
  logic [ FC_HDR_W-1:0] header_consumed[CLASSES];
  logic [FC_DATA_W-1:0] data_consumed  [CLASSES];
  logic [  CLASSES-1:0] has_credit;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      has_credit[c] = (header_infinite[c] || header_room(header_limit[c], header_consumed[c])) &&
          (data_infinite[c] || (data_needed[c] == '0) ||
           data_room(data_limit[c], data_consumed[c], data_needed[c]));
    end
  end

  // ordering
  // The sources work out p_clear from p_sent, entry by entry, since only they can watch an entry
  // for as long as it waits.
  logic [  SEQ_W-1:0] p_sent;
  logic [CLASSES-1:0] eligible;

  assign eligible[CLASS_P]   = 1'b1;
  assign eligible[CLASS_NP]  = np.p_clear;
  assign eligible[CLASS_CPL] = cpl.ro || cpl.p_clear;
  assign order.p_sent        = p_sent;

  // arbitration
  logic                busy;
  logic                drain;
  logic  [CLASSES-1:0] owner;
  logic  [CLASS_W-1:0] last_class;
  logic                skid_valid;
  logic                arb_free;
  logic  [CLASSES-1:0] candidate;
  logic  [CLASSES-1:0] grant;
  logic                start;
  logic  [CLASSES-1:0] beat_select;
  logic                beat_in;
  beat_t               in_beat;

  // No TLP starts in the cycle of link_rise, because the consumed counters restart at its edge.
  assign arb_free  = !busy && !skid_valid && cfg.link_up && !cfg.link_rise;
  assign candidate = src_valid & src_sop & eligible & has_credit;

  // round robin from the class after the last one started
  always_comb begin
    grant = '0;
    case (last_class)
      CLASS_W'(CLASS_P): begin
        if (candidate[CLASS_NP]) grant[CLASS_NP] = 1'b1;
        else if (candidate[CLASS_CPL]) grant[CLASS_CPL] = 1'b1;
        else if (candidate[CLASS_P]) grant[CLASS_P] = 1'b1;
      end
      CLASS_W'(CLASS_NP): begin
        if (candidate[CLASS_CPL]) grant[CLASS_CPL] = 1'b1;
        else if (candidate[CLASS_P]) grant[CLASS_P] = 1'b1;
        else if (candidate[CLASS_NP]) grant[CLASS_NP] = 1'b1;
      end
      default: begin
        if (candidate[CLASS_P]) grant[CLASS_P] = 1'b1;
        else if (candidate[CLASS_NP]) grant[CLASS_NP] = 1'b1;
        else if (candidate[CLASS_CPL]) grant[CLASS_CPL] = 1'b1;
      end
    endcase
    if (!arb_free) grant = '0;
  end

  assign start = |grant;

  // A draining TLP was cut at link down, and its remaining beats are taken and dropped.
  assign beat_select = busy ? owner : grant;
  assign src_ready = busy ? (owner & {CLASSES{!skid_valid || drain}}) : grant;
  assign beat_in = |(src_ready & src_valid);

  always_comb begin
    in_beat = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (beat_select[c]) begin
        in_beat.sop = src_sop[c];
        in_beat.eop = src_eop[c];
        in_beat.tlp_class = CLASS_W'(c);
        in_beat.hdr = src_hdr[c];
        in_beat.data = src_data[c];
      end
    end
  end

  // credits and P count taken at the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_sent <= '0;
      last_class <= CLASS_W'(CLASS_CPL);
    end else if (start) begin
      if (grant[CLASS_P]) p_sent <= p_sent + 1'b1;
      for (int c = 0; c < CLASSES; c++) begin
        if (grant[c]) last_class <= CLASS_W'(c);
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_consumed
    always_ff @(posedge clk) begin
      if (!rst_n || cfg.link_rise) begin
        header_consumed[c] <= '0;
        data_consumed[c]   <= '0;
      end else if (grant[c]) begin
        header_consumed[c] <= header_consumed[c] + 1'b1;
        data_consumed[c]   <= data_consumed[c] + FC_DATA_W'(data_needed[c]);
      end
    end
  end

  // output register and skid
  beat_t out_beat;
  beat_t skid_beat;
  logic  out_valid;

  // At the edge after a link drop, a TLP whose sop has not gone out by then is discarded. The
  // beats in the output stage are cut from its sop on, and its later beats are drained.
  logic  out_kill;
  logic  skid_kill;
  logic  tail_kill;
  logic  skid_keep;
  logic  out_hold;
  logic  load_in;

  assign out_kill  = cfg.link_drop && out_valid && out_beat.sop && !tl_tx_ready;
  assign skid_kill = cfg.link_drop && skid_valid && (skid_beat.sop || out_kill);
  assign tail_kill = skid_valid ? skid_kill : out_kill;
  assign skid_keep = skid_valid && !skid_kill;
  assign out_hold  = out_valid && !tl_tx_ready && !out_kill;
  assign load_in   = beat_in && !drain && !out_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      skid_valid <= 1'b0;
      out_beat.sop <= 1'b0;
      out_beat.eop <= 1'b0;
      out_beat.tlp_class <= '0;
    end else if (out_hold) begin
      if (!skid_keep && load_in) begin
        skid_beat  <= in_beat;
        skid_valid <= 1'b1;
      end else begin
        skid_valid <= skid_keep;
      end
    end else if (skid_keep) begin
      out_beat   <= skid_beat;
      out_valid  <= 1'b1;
      skid_valid <= 1'b0;
    end else begin
      out_beat   <= in_beat;
      out_valid  <= load_in;
      skid_valid <= 1'b0;
    end
  end

  // TLP in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      drain <= 1'b0;
      owner <= '0;
    end else begin
      if (start) owner <= grant;
      if (beat_in && in_beat.eop) begin
        busy  <= 1'b0;
        drain <= 1'b0;
      end else begin
        if (start) busy <= 1'b1;
        if (cfg.link_drop && busy && tail_kill) drain <= 1'b1;
      end
    end
  end

  assign tl_tx_valid = out_valid;
  assign tl_tx_sop   = out_beat.sop;
  assign tl_tx_eop   = out_beat.eop;
  assign tl_tx_hdr   = out_beat.hdr;
  assign tl_tx_data  = out_beat.data;

  // TLPs sent and discarded
  logic                 sop_sent;
  logic [          2:0] sent_status;
  logic [DISCARD_W-1:0] discard_pending;
  logic [DISCARD_W-1:0] discards;
  logic                 discard_pulse;

  assign sop_sent = out_valid && tl_tx_ready && out_beat.sop;
  assign sent_status = out_beat.hdr[H_STATUS_LSB+:3];
  assign discards = DISCARD_W'(out_kill) + DISCARD_W'(skid_kill && skid_beat.sop);

  // sops cut per class, for the sources' own accounting
  logic [DISCARD_W-1:0] withdrawn[CLASSES];

  for (genvar c = 0; c < CLASSES; c++) begin : g_withdrawn
    assign withdrawn[c] = DISCARD_W'(out_kill && (out_beat.tlp_class == CLASS_W'(c)))
        + DISCARD_W'(skid_kill && skid_beat.sop && (skid_beat.tlp_class == CLASS_W'(c)));
  end

  assign p.withdrawn   = withdrawn[CLASS_P];
  assign np.withdrawn  = withdrawn[CLASS_NP];
  assign cpl.withdrawn = withdrawn[CLASS_CPL];

  // Two TLPs can be cut at one edge, and each takes its own pulse of the discard count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_pending <= '0;
      discard_pulse   <= 1'b0;
    end else begin
      discard_pending <= discard_pending + discards - DISCARD_W'(discard_pending != '0);
      discard_pulse   <= (discard_pending != '0);
    end
  end

  logic [CLASSES-1:0] class_sent;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_sent
    assign class_sent[c] = sop_sent && (out_beat.tlp_class == CLASS_W'(c));
  end

  always_comb begin
    ev.count = '0;
    ev.count[CNT_TX_MWR] = class_sent[CLASS_P];
    ev.count[CNT_TX_MRD] = class_sent[CLASS_NP];
    ev.count[CNT_TX_CPL] = class_sent[CLASS_CPL];
    ev.count[CNT_TX_UR] = class_sent[CLASS_CPL] && (sent_status == CPL_UR);
    ev.count[CNT_TX_CA] = class_sent[CLASS_CPL] && (sent_status == CPL_CA);
    ev.count[CNT_TX_DISCARD] = discard_pulse;
    ev.error = '0;
    ev.error[ERR_LINK_DOWN] = discard_pulse;
  end

  assign ev.log_valid = 1'b0;
  assign ev.log_class = '0;
  assign ev.log_hdr = '0;

  // MRd sent, which starts its completion timer
  assign rdreq.np_sent = class_sent[CLASS_NP];
  assign rdreq.np_sent_tag = out_beat.hdr[H_TAG_LSB+:TAG_W];

endmodule
