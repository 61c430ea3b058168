// Receive parsing. We decode and check each TLP from tl_rx at its first beat, charge the receive
// credits it needs and pick its route, then stream its beats through one register stage to
// inbound writes or completion receive. A TLP's outcome (commit, push, drop, its counters and
// credit returns) is settled at its last beat, once the beat count is known to be right.
module ptm_axb_rx_parse
  import ptm_axb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              tl_rx_valid,
    input  logic              tl_rx_sop,
    input  logic              tl_rx_eop,
    input  logic [ HDR_W-1:0] tl_rx_hdr,
    input  logic [DATA_W-1:0] tl_rx_data,
    output logic [       1:0] tl_rx_ret_ph,
    output logic [       8:0] tl_rx_ret_pd,
    output logic [       1:0] tl_rx_ret_nph,
    output logic [       1:0] tl_rx_ret_npd,
    output logic              tl_rx_buffers_empty,

    ptm_axb_cfg_if.unit        cfg,
    ptm_axb_event_if.unit      ev,
    ptm_axb_status_if.rx_parse status,
    ptm_axb_rxw_if.rx_parse    rxw,
    ptm_axb_np_if.rx_parse     np,
    ptm_axb_rxc_if.rx_parse    rxc
);

  localparam int DW_COUNT_W = LEN_W + 1;
  localparam int BEAT_W = DW_COUNT_W - 3;
  localparam int BEAT_DWS_W = 4;
  localparam int PH_W = $clog2(RX_PH_CREDITS + 1);
  localparam int PD_W = $clog2(RX_PD_CREDITS + 1);
  localparam int NPH_W = $clog2(RX_NPH_CREDITS + 1);
  localparam int NPD_W = $clog2(RX_NPD_CREDITS + 1);
  localparam int SETTLE = 3;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  typedef enum logic [1:0] {
    CLASS_P,
    CLASS_NP,
    CLASS_CPL
  } class_e;

  typedef enum logic [2:0] {
    ACT_WRITE,
    ACT_POISONED,
    ACT_UNSUPPORTED,
    ACT_EMPTY_WRITE,
    ACT_NP,
    ACT_CPL
  } action_e;

  // what the first beat decides
  typedef struct packed {
    class_e                class_id;
    logic                  overflow;
    logic                  malformed;
    action_e               action;
    ptm_np_kind_e          kind;
    logic [BEAT_DWS_W-1:0] last_dws;
    logic                  ph;
    logic [DCREDIT_W-1:0]  pd;
    logic                  nph;
    logic [NPD_W-1:0]      npd;
    logic [AXI_ADDR_W-1:0] axi_addr;
    logic [WIN_W-1:0]      window;
  } decision_t;

  decision_t                            dec;
  logic         [           BEAT_W-1:0] dec_last_beat;
  decision_t                            ctx;
  class_e                               cur_class;
  logic                                 cur_overflow;
  logic                                 cur_malformed;
  action_e                              cur_action;
  ptm_np_kind_e                         cur_kind;
  logic         [       BEAT_DWS_W-1:0] cur_last_dws;
  logic                                 cur_ph;
  logic         [        DCREDIT_W-1:0] cur_pd;
  logic                                 cur_nph;
  logic         [            NPD_W-1:0] cur_npd;

  // header decode
  logic         [            LEN_W-1:0] length;
  logic         [                  3:0] first_be;
  logic         [                  3:0] last_be;
  logic         [      PCIE_ADDR_W-1:0] address;
  logic         [                  2:0] fmt;
  logic         [                  4:0] tlp_type;
  logic                                 has_data;
  logic         [       DW_COUNT_W-1:0] dws;
  logic         [        DCREDIT_W-1:0] data_cost;
  logic                                 is_mem;
  logic                                 is_mwr;
  logic                                 is_mrd;
  logic                                 is_lock;
  logic                                 is_io;
  logic                                 is_cfg;
  logic                                 is_atomic;
  logic                                 is_msg;
  logic                                 is_cpl;
  logic                                 listed;
  logic                                 is_np;
  logic                                 has_be;
  logic                                 crosses_page;
  logic         [       DW_COUNT_W-1:0] mps_dws;
  logic                                 too_long;
  logic                                 be_bad;
  logic                                 zero_length;

  // windows
  logic         [          WINDOWS-1:0] win_hit;
  logic                                 hit;
  logic         [            WIN_W-1:0] hit_index;
  logic         [AXI_ADDR_W-1:PAGE_LSB] hit_base;
  logic         [AXI_ADDR_W-1:PAGE_LSB] hit_mask;

  // credits
  logic         [             PH_W-1:0] ph_used;
  logic         [             PD_W-1:0] pd_used;
  logic         [            NPH_W-1:0] nph_used;
  logic         [            NPD_W-1:0] npd_used;
  logic         [               PD_W:0] pd_need;
  logic         [          DCREDIT_W:0] npd_need;
  logic                                 drain;
  logic         [         SETTLE_W-1:0] settle;
  logic                                 settled;
  logic                                 pass_free;
  logic                                 free_ph;
  logic         [        DCREDIT_W-1:0] free_pd;
  logic                                 free_nph;
  logic                                 take;
  logic                                 drop_all;
  logic                                 ret_ph;
  logic         [        DCREDIT_W-1:0] ret_pd;
  logic                                 ret_nph;
  logic         [            NPD_W-1:0] ret_npd;

  // beats
  logic                                 beat_in;
  logic                                 beat_take;
  logic                                 sop;
  logic                                 eop;
  logic                                 active;
  logic         [           BEAT_W-1:0] beats_left;
  logic         [           BEAT_W-1:0] cur_beats_left;
  logic                                 overrun;
  logic                                 cur_overrun;
  logic                                 last_expected;
  logic                                 count_ok;
  logic                                 cut;
  logic         [            HDR_W-1:0] hdr_q;
  logic         [           DATA_W-1:0] data_q;
  logic         [            SEQ_W-1:0] posted_count;
  logic         [            SEQ_W-1:0] posted_seq_q;

  // outcome
  logic                                 tlp_end;
  logic                                 end_overflow;
  logic                                 end_malformed;
  logic                                 end_ok;
  logic                                 in_write;
  logic                                 write_beat;
  logic                                 commit;
  logic                                 abort;
  logic                                 push;
  logic                                 poisoned;
  logic                                 unsupported;
  logic                                 np_ur;
  logic                                 cpl_beat;
  logic                                 empty_write;

  // registered outputs
  logic                                 beat_valid_q;
  logic         [       BEAT_DWS_W-1:0] beat_dws_q;
  logic                                 commit_q;
  logic                                 abort_q;
  logic                                 push_q;
  logic                                 rxc_valid_q;
  logic                                 rxc_sop_q;
  logic                                 rxc_eop_q;
  logic                                 length_ok_q;
  logic         [          CNT_NUM-1:0] count_q;
  logic         [          ERR_NUM-1:0] error_q;
  logic                                 log_valid_q;
  logic         [            ERR_W-1:0] log_class_q;
  logic         [                  1:0] ret_ph_q;
  logic         [                  8:0] ret_pd_q;
  logic         [                  1:0] ret_nph_q;
  logic         [                  1:0] ret_npd_q;
  logic                                 empty_q;

  // ------------------------------------------------------------------------------------------
  // header decode

  assign length = hdr_length(tl_rx_hdr);
  assign first_be = tl_rx_hdr[H_FBE_LSB+:4];
  assign last_be = tl_rx_hdr[H_LBE_LSB+:4];
  assign address = hdr_is_4dw(
      tl_rx_hdr
  ) ? {tl_rx_hdr[H_ADDR4_HI_LSB+:32], tl_rx_hdr[H_ADDR4_LO_LSB+2+:30], 2'b00} :
      {32'h0, tl_rx_hdr[H_ADDR3_LSB+2+:30], 2'b00};
  assign fmt = hdr_fmt(tl_rx_hdr);
  assign tlp_type = hdr_type(tl_rx_hdr);
  assign has_data = hdr_has_data(tl_rx_hdr);
  assign dws = (length == '0) ? DW_COUNT_W'(1024) : DW_COUNT_W'(length);
  assign data_cost = has_data ? data_credits(length) : '0;

  // formats each type may take
  assign is_mem = (tlp_type == TYPE_MEM) && !fmt[2];
  assign is_mwr = is_mem && fmt[1];
  assign is_mrd = is_mem && !fmt[1];
  assign is_lock = (tlp_type == TYPE_MEM_LOCK) && (fmt[2:1] == 2'b00);
  assign is_io = (tlp_type == TYPE_IO) && ((fmt == FMT_3DW) || (fmt == FMT_3DW_DATA));
  assign is_cfg = ((tlp_type == TYPE_CFG0) || (tlp_type == TYPE_CFG1))
      && ((fmt == FMT_3DW) || (fmt == FMT_3DW_DATA));
  assign is_atomic = ((tlp_type == TYPE_FETCH_ADD) || (tlp_type == TYPE_SWAP)
      || (tlp_type == TYPE_CAS)) && (fmt[2:1] == 2'b01);
  assign is_msg = (tlp_type[4:3] == TYPE_MSG_HI) && ((fmt == FMT_4DW) || (fmt == FMT_4DW_DATA));
  assign is_cpl = ((tlp_type == TYPE_CPL) || (tlp_type == TYPE_CPL_LOCK))
      && ((fmt == FMT_3DW) || (fmt == FMT_3DW_DATA));
  assign listed = is_mem || is_lock || is_io || is_cfg || is_atomic || is_msg || is_cpl;
  assign is_np = is_mrd || is_lock || is_io || is_cfg || is_atomic;
  assign has_be = is_mem || is_lock || is_io || is_cfg;

  // request checks
  assign crosses_page = (is_mem || is_lock)
      && ((DW_COUNT_W'(address[PAGE_LSB-1:2]) + dws) > DW_COUNT_W'(PAGE_BYTES / 4));
  assign mps_dws = DW_COUNT_W'(32) << cfg.mps;
  assign too_long = is_mwr && (dws > mps_dws);
  assign be_bad = has_be && ((dws == DW_COUNT_W'(1)) ? (last_be != '0)
      : ((first_be == '0) || (last_be == '0)));
  assign zero_length = (dws == DW_COUNT_W'(1)) && (first_be == '0);

  // inbound windows
  // A mask bit at 47 or above can only come from a size field past the largest window.
  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    assign win_hit[w] = cfg.ib_window[w].enable
        && (cfg.ib_window[w].offset_mask[PCIE_ADDR_W-1:AXI_ADDR_W-1] == '0)
        && (((address[PCIE_ADDR_W-1:PAGE_LSB] ^ cfg.ib_window[w].pcie_base)
             & ~cfg.ib_window[w].offset_mask) == '0);
  end

  always_comb begin
    hit_index = '0;
    for (int w = WINDOWS - 1; w >= 0; w--) begin
      if (win_hit[w]) hit_index = WIN_W'(w);
    end
  end

  assign hit = (win_hit != '0);
  assign hit_base = cfg.ib_window[hit_index].axi_base;
  assign hit_mask = cfg.ib_window[hit_index].offset_mask[AXI_ADDR_W-1:PAGE_LSB];

  // credits needed against credits left
  assign pd_need = (PD_W + 1)'(pd_used) + (PD_W + 1)'(data_cost);
  assign npd_need = (DCREDIT_W + 1)'(npd_used) + (DCREDIT_W + 1)'(data_cost);

  always_comb begin
    dec = '0;
    dec.class_id = is_cpl ? CLASS_CPL : (is_np ? CLASS_NP : CLASS_P);
    dec.malformed = !listed || crosses_page || too_long || be_bad;
    dec_last_beat = has_data ? BEAT_W'((dws - 1'b1) >> 3) : '0;
    dec.last_dws = has_data ? BEAT_DWS_W'({(dws[2:0] == '0), dws[2:0]}) : '0;
    dec.window = hit_index;
    // A request that misses keeps its own address, whose low bits give a completion's Lower
    // Address.
    dec.axi_addr = address[AXI_ADDR_W-1:0];
    if (cfg.enable && hit) begin
      dec.axi_addr[AXI_ADDR_W-1:PAGE_LSB] =
          (hit_base & ~hit_mask)
          | (address[AXI_ADDR_W-1:PAGE_LSB] & hit_mask);
    end

    case (dec.class_id)
      CLASS_P: begin
        dec.ph = 1'b1;
        dec.pd = data_cost;
        dec.overflow = (ph_used >= PH_W'(RX_PH_CREDITS)) || (pd_need > (PD_W + 1)'(RX_PD_CREDITS));
      end
      CLASS_NP: begin
        dec.nph = 1'b1;
        dec.npd = NPD_W'(data_cost);
        dec.overflow = (nph_used >= NPH_W'(RX_NPH_CREDITS))
            || (npd_need > (DCREDIT_W + 1)'(RX_NPD_CREDITS));
      end
      default: ;
    endcase

    // route
    dec.kind = NP_UR_OTHER;
    if (is_cpl) begin
      dec.action = ACT_CPL;
    end else if (is_mwr) begin
      if (tl_rx_hdr[H_EP_BIT]) dec.action = ACT_POISONED;
      else if (!cfg.enable || !hit) dec.action = ACT_UNSUPPORTED;
      else if (zero_length) dec.action = ACT_EMPTY_WRITE;
      else dec.action = ACT_WRITE;
    end else if (is_np) begin
      dec.action = ACT_NP;
      if (is_mrd) begin
        if (!cfg.enable || !hit) dec.kind = NP_UR_MEM;
        else if (zero_length) dec.kind = NP_FLUSH;
        else dec.kind = NP_READ;
      end
    end else begin
      dec.action = ACT_UNSUPPORTED;
    end
  end

  // ------------------------------------------------------------------------------------------
  // beats

  assign beat_in = tl_rx_valid && cfg.link_up;
  assign sop = tl_rx_sop;
  assign eop = tl_rx_eop;
  assign beat_take = beat_in && (sop || active);
  assign cut = active && !cfg.link_up;

  assign cur_class = sop ? dec.class_id : ctx.class_id;
  assign cur_overflow = sop ? dec.overflow : ctx.overflow;
  assign cur_malformed = sop ? dec.malformed : ctx.malformed;
  assign cur_action = sop ? dec.action : ctx.action;
  assign cur_kind = sop ? dec.kind : ctx.kind;
  assign cur_last_dws = sop ? dec.last_dws : ctx.last_dws;
  assign cur_ph = sop ? dec.ph : ctx.ph;
  assign cur_pd = sop ? dec.pd : ctx.pd;
  assign cur_nph = sop ? dec.nph : ctx.nph;
  assign cur_npd = sop ? dec.npd : ctx.npd;
  assign cur_beats_left = sop ? dec_last_beat : beats_left;
  assign cur_overrun = sop ? 1'b0 : overrun;
  assign last_expected = (cur_beats_left == '0);
  assign count_ok = last_expected && !cur_overrun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      beats_left <= '0;
      overrun    <= 1'b0;
      ctx        <= '0;
    end else if (cut) begin
      active <= 1'b0;
    end else if (beat_take) begin
      active <= !eop;
      if (sop) ctx <= dec;
      beats_left <= last_expected ? '0 : cur_beats_left - 1'b1;
      overrun <= cur_overrun || (last_expected && !eop);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && sop) begin
      hdr_q        <= tl_rx_hdr;
      posted_seq_q <= posted_count;
    end
    if (beat_take) data_q <= tl_rx_data;
  end

  // ------------------------------------------------------------------------------------------
  // outcome at the last beat

  assign tlp_end = beat_take && eop;
  assign end_overflow = tlp_end && cur_overflow;
  assign end_malformed = tlp_end && !cur_overflow
      && (cur_malformed || (!count_ok && (cur_class != CLASS_CPL)));
  assign end_ok = tlp_end && !cur_overflow && !end_malformed;
  assign push = end_ok && (cur_action == ACT_NP);
  assign poisoned = end_ok && (cur_action == ACT_POISONED);
  assign unsupported = end_ok && (cur_action == ACT_UNSUPPORTED);
  assign empty_write = end_ok && (cur_action == ACT_EMPTY_WRITE);
  assign np_ur = push && ((cur_kind == NP_UR_MEM) || (cur_kind == NP_UR_OTHER));

  // write stream
  // Beats past the expected count and an early last beat are held back, so inbound writes never
  // holds more than the credits charged at the first beat. A TLP cut by the link going down is
  // dropped without a count.
  assign in_write = (cur_action == ACT_WRITE) && !cur_overflow && !cur_malformed;
  assign write_beat = beat_take && in_write && !cur_overrun && (last_expected == eop);
  assign commit = tlp_end && in_write && count_ok;
  assign abort = (tlp_end && in_write && !count_ok)
      || (cut && (ctx.action == ACT_WRITE) && !ctx.overflow && !ctx.malformed);

  // completion stream
  // The first and last beats always pass, so a completion of the wrong length still reaches the
  // completion checks whole.
  assign cpl_beat = beat_take && (cur_class == CLASS_CPL)
      && (sop || eop || (!cur_overrun && !last_expected));

  // ------------------------------------------------------------------------------------------
  // credits

  assign take = beat_take && sop && !dec.overflow;
  assign drop_all = end_malformed || poisoned || unsupported || empty_write;
  assign ret_ph = drop_all && cur_ph;
  assign ret_pd = drop_all ? cur_pd : '0;
  assign ret_nph = drop_all && cur_nph;
  assign ret_npd = (drop_all || push) ? cur_npd : '0;

  // Returns of the old session are dropped after a link drop until both inbound units are idle.
  // The settle count lets their idle flags catch up with the last commit or push we made.
  assign pass_free = cfg.link_up && !cfg.link_drop && !drain;
  assign free_ph = pass_free && rxw.free_ph;
  assign free_pd = pass_free ? rxw.free_pd : '0;
  assign free_nph = pass_free && np.free_nph;
  assign settled = (settle == SETTLE_W'(SETTLE)) && status.ib_write_idle && status.ib_read_idle
      && !active;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.link_drop) begin
      ph_used  <= '0;
      pd_used  <= '0;
      nph_used <= '0;
      npd_used <= '0;
    end else begin
      ph_used  <= ph_used + PH_W'(take && dec.ph) - PH_W'(ret_ph) - PH_W'(free_ph);
      pd_used  <= pd_used + (take ? PD_W'(dec.pd) : '0) - PD_W'(ret_pd) - PD_W'(free_pd);
      nph_used <= nph_used + NPH_W'(take && dec.nph) - NPH_W'(ret_nph) - NPH_W'(free_nph);
      npd_used <= npd_used + (take ? dec.npd : '0) - ret_npd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain  <= 1'b0;
      settle <= '0;
    end else begin
      if (cfg.link_drop) drain <= 1'b1;
      else if (settled) drain <= 1'b0;

      if (cfg.link_drop || beat_take || beat_valid_q || abort_q || push_q || rxc_valid_q) begin
        settle <= '0;
      end else if (settle != SETTLE_W'(SETTLE)) begin
        settle <= settle + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // registered outputs

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_dws_q   <= '0;
      commit_q     <= 1'b0;
      abort_q      <= 1'b0;
      push_q       <= 1'b0;
      rxc_valid_q  <= 1'b0;
      rxc_sop_q    <= 1'b0;
      rxc_eop_q    <= 1'b0;
      length_ok_q  <= 1'b0;
      posted_count <= '0;
      ret_ph_q     <= '0;
      ret_pd_q     <= '0;
      ret_nph_q    <= '0;
      ret_npd_q    <= '0;
      empty_q      <= 1'b0;
    end else begin
      beat_valid_q <= write_beat;
      beat_dws_q   <= last_expected ? cur_last_dws : BEAT_DWS_W'(DW_PER_BEAT);
      commit_q     <= commit;
      abort_q      <= abort;
      push_q       <= push;
      rxc_valid_q  <= cpl_beat;
      rxc_sop_q    <= cpl_beat && sop;
      rxc_eop_q    <= cpl_beat && eop;
      length_ok_q  <= cpl_beat && count_ok;
      if (commit) posted_count <= posted_count + 1'b1;
      ret_ph_q  <= 2'(ret_ph) + 2'(free_ph);
      ret_pd_q  <= 9'(ret_pd) + 9'(free_pd);
      ret_nph_q <= 2'(ret_nph) + 2'(free_nph);
      ret_npd_q <= 2'(ret_npd);
      empty_q   <= settled && !drain && !cfg.link_drop && !beat_take;
    end
  end

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      error_q     <= '0;
      log_valid_q <= 1'b0;
      log_class_q <= '0;
    end else begin
      count_q                  <= '0;
      error_q                  <= '0;
      count_q[CNT_RX_P]        <= tlp_end && !cur_overflow && (cur_class == CLASS_P);
      count_q[CNT_RX_NP]       <= tlp_end && !cur_overflow && (cur_class == CLASS_NP);
      count_q[CNT_RX_CPL]      <= tlp_end && (cur_class == CLASS_CPL);
      count_q[CNT_RX_OVERFLOW] <= end_overflow;
      count_q[CNT_MALFORMED]   <= end_malformed;
      count_q[CNT_POISONED]    <= poisoned;
      count_q[CNT_DROPPED_WR]  <= unsupported;
      error_q[ERR_RX_OVERFLOW] <= end_overflow;
      error_q[ERR_MALFORMED]   <= end_malformed;
      error_q[ERR_POISONED]    <= poisoned;
      error_q[ERR_UNSUPPORTED] <= unsupported || np_ur;
      log_valid_q              <= end_overflow || end_malformed || poisoned || unsupported || np_ur;
      if (end_overflow) log_class_q <= ERR_W'(ERR_RX_OVERFLOW);
      else if (end_malformed) log_class_q <= ERR_W'(ERR_MALFORMED);
      else if (poisoned) log_class_q <= ERR_W'(ERR_POISONED);
      else if (unsupported || np_ur) log_class_q <= ERR_W'(ERR_UNSUPPORTED);
    end
  end

  // ------------------------------------------------------------------------------------------
  // ports

  // The NP entry and the write record come straight from the header and decision registers,
  // which hold until the next first beat is taken, one cycle after these outputs at the earliest.
  assign rxw.beat_valid = beat_valid_q;
  assign rxw.beat_data = data_q;
  assign rxw.beat_dws = beat_dws_q;
  assign rxw.commit = commit_q;
  assign rxw.abort = abort_q;
  assign rxw.write.axi_addr = ctx.axi_addr;
  assign rxw.write.length = hdr_length(hdr_q);
  assign rxw.write.first_be = hdr_q[H_FBE_LSB+:4];
  assign rxw.write.last_be = hdr_q[H_LBE_LSB+:4];
  assign rxw.write.window = ctx.window;

  assign np.push = push_q;
  assign np.entry.kind = ctx.kind;
  assign np.entry.axi_addr = ctx.axi_addr;
  assign np.entry.length = hdr_length(hdr_q);
  assign np.entry.first_be = hdr_q[H_FBE_LSB+:4];
  assign np.entry.last_be = hdr_q[H_LBE_LSB+:4];
  assign np.entry.requester_id = hdr_q[H_REQ_ID_LSB+:16];
  assign np.entry.tag = hdr_q[H_TAG_LSB+:8];
  assign np.entry.tc = hdr_q[H_TC_LSB+:3];
  assign np.entry.ro = hdr_q[H_RO_BIT];
  assign np.entry.ns = hdr_q[H_NS_BIT];
  assign np.entry.posted_seq = posted_seq_q;

  assign rxc.valid = rxc_valid_q;
  assign rxc.sop = rxc_sop_q;
  assign rxc.eop = rxc_eop_q;
  assign rxc.hdr = hdr_q;
  assign rxc.data = data_q;
  assign rxc.posted_seq = posted_seq_q;
  assign rxc.length_ok = length_ok_q;

  assign ev.count = count_q;
  assign ev.error = error_q;
  assign ev.log_valid = log_valid_q;
  assign ev.log_class = log_class_q;
  assign ev.log_hdr = hdr_q;

  assign tl_rx_ret_ph = ret_ph_q;
  assign tl_rx_ret_pd = ret_pd_q;
  assign tl_rx_ret_nph = ret_nph_q;
  assign tl_rx_ret_npd = ret_npd_q;
  assign tl_rx_buffers_empty = empty_q;
  assign status.rx_buffers_empty = empty_q;

endmodule
