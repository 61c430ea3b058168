// Link partner on tl_rx: the far end's requests and completions
module ptm_axb_tb_link_rx
  import ptm_axb_pkg::*;
  import ptm_axb_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic              tl_rx_valid,
    output logic              tl_rx_sop,
    output logic              tl_rx_eop,
    output logic [ HDR_W-1:0] tl_rx_hdr,
    output logic [DATA_W-1:0] tl_rx_data,
    input  logic [       1:0] tl_rx_ret_ph,
    input  logic [       8:0] tl_rx_ret_pd,
    input  logic [       1:0] tl_rx_ret_nph,
    input  logic [       1:0] tl_rx_ret_npd,
    input  logic              tl_link_up,
    input  logic              tl_rx_buffers_empty
);

  typedef enum {
    IB_GOOD,
    IB_MALFORMED,
    IB_POISONED,
    IB_DROPPED,
    IB_ZERO_WRITE,
    IB_UR_MEM,
    IB_FLUSH,
    IB_UR_OTHER,
    IB_CPL
  } outcome_e;

  typedef enum {
    CLASS_P,
    CLASS_NP,
    CLASS_CPL
  } credit_class_e;

  // knobs
  int gap_pct = 0;
  int beat_gap_pct = 0;
  bit offer_at_rise = 1'b0;
  bit send_while_down = 1'b0;
  bit [15:0] requester_id = 16'h0200;

  axb_rng rng = new(4);

  // receive credits: consumed in this link session and returned
  int consumed_ph;
  int consumed_pd;
  int consumed_nph;
  int consumed_npd;
  int returned_ph;
  int returned_pd;
  int returned_nph;
  int returned_npd;
  longint link_down_edge = -1;
  bit link_was_up;

  // non-posted requests waiting for their completions, by tag
  class np_req_c;
    int tag;
    outcome_e outcome;
    bit free;
    bit [63:0] addr;
    int length;
    bit [3:0] first_be;
    bit [3:0] last_be;
    bit [2:0] tc;
    bit ro;
    bit ns;
    int mps;
    int rcb;
    int window;
    int bytes;
    bit [63:0] next_byte;
    bit [63:0] stop;
    ib_exp_c exp;
    int session;
    int completions;
    bit abandoned;
    // REQ_ID when the request arrived, the completer ID of its completions
    bit [15:0] completer_id;
  endclass

  np_req_c waiting[int];
  int next_tag;
  int serial;

  // TLPs as they started, for directed tests
  tlp_c rx_log[$];
  bit rx_log_on;

  // TLP being sent, and those whose last beat went out at this edge with the link state there
  tlp_c now;
  tlp_c arrived[$];
  bit arrived_down[$];
  int beat;
  bit now_counts;

  // figures
  longint tlps_sent;
  longint beats_sent;
  longint mwr_beats;
  longint cpld_beats;
  longint completions_checked;
  longint cpl_payload_bytes;
  longint overflows_sent;
  longint idle_empty;
  longint idle_credits;

  function automatic void seed(longint value);
    rng = new(value * 43 + 17);
  endfunction

  function automatic int outstanding();
    return waiting.size();
  endfunction

  function automatic string show_waiting();
    string text = "";
    foreach (waiting[tag])
      text = {text, $sformatf(" tag %0d %s at %016x", tag, waiting[tag].outcome.name(),
                              waiting[tag].addr)};
    return text;
  endfunction

  function automatic bit credits_back();
    return consumed_ph == returned_ph && consumed_pd == returned_pd &&
        consumed_nph == returned_nph && consumed_npd == returned_npd;
  endfunction

  //----------------------------------------------------------------------------
  // building TLPs
  //----------------------------------------------------------------------------

  function automatic tlp_c request(bit write, bit [63:0] addr, int length, bit [3:0] first_be,
                                   bit [3:0] last_be, bit ro = 1'b0, bit poison = 1'b0,
                                   bit [4:0] tlp_type = TYPE_MEM);
    ptm_req_hdr_t r;
    tlp_c t = new();
    r = '0;
    r.fmt = write ? FMT_3DW_DATA : FMT_3DW;
    r.tlp_type = tlp_type;
    r.ep = poison;
    r.ro = ro;
    r.length = 10'(length);
    r.requester_id = requester_id;
    r.last_be = last_be;
    r.first_be = first_be;
    r.address = addr & ~64'h3;
    t.hdr = pack_req_hdr(r);
    if (write) for (int d = 0; d < length; d++) t.dw.push_back(32'(rng.next()));
    t.kind = write ? "mwr" : "mrd";
    return t;
  endfunction

  // an MWr or MRd of the bytes from addr, count bytes long, with its byte enables
  function automatic tlp_c access(bit write, bit [63:0] addr, int count, bit ro = 1'b0);
    bit [63:0] last = addr + 64'(count) - 1;
    int length = int'((last >> 2) - (addr >> 2)) + 1;
    bit [3:0] first_be = 4'hF << addr[1:0];
    bit [3:0] last_be = 4'hF >> (2'd3 - last[1:0]);
    if (length == 1) begin
      first_be = first_be & last_be;
      last_be = 4'h0;
    end
    return request(write, addr, length, first_be, last_be, ro);
  endfunction

  // any request type with its own Fmt, so 4 DW headers, TC and attributes too
  function automatic tlp_c typed_request(bit [2:0] fmt, bit [4:0] tlp_type, bit [63:0] addr,
                                         int length, bit [3:0] first_be, bit [3:0] last_be,
                                         bit [2:0] tc = 3'd0, bit ro = 1'b0, bit ns = 1'b0);
    tlp_c t = request(fmt[1], addr, length, first_be, last_be, ro, 1'b0, tlp_type);
    ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
    r.fmt = fmt;
    r.tc = tc;
    r.ns = ns;
    r.address = addr & ~64'h3;
    t.hdr = pack_req_hdr(r);
    return t;
  endfunction

  function automatic void send(tlp_c t);
    rx_req_queue.push_back(t);
  endfunction

  function automatic void set_header_field(tlp_c t, int lsb, int bits, int value);
    for (int b = 0; b < bits; b++) t.hdr[lsb+b] = value[b];
  endfunction

  //----------------------------------------------------------------------------
  // what the bridge must do with each TLP, decided as it starts on tl_rx
  //----------------------------------------------------------------------------

  function automatic credit_class_e credit_class(tlp_c t);
    bit [4:0] kind = t.tlp_type();
    if (t.fmt() == FMT_PREFIX) return CLASS_P;
    if (kind == TYPE_CPL || kind == TYPE_CPL_LOCK) return CLASS_CPL;
    if (kind[4:3] == TYPE_MSG_HI) return CLASS_P;
    if (kind == TYPE_MEM) return t.has_data() ? CLASS_P : CLASS_NP;
    if (kind inside {TYPE_MEM_LOCK, TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_FETCH_ADD, TYPE_SWAP,
                     TYPE_CAS})
      return CLASS_NP;
    return CLASS_P;
  endfunction

  function automatic int data_credit_count(tlp_c t);
    return t.has_data() ? (t.length() + 3) / 4 : 0;
  endfunction

  function automatic bit credits_allow(tlp_c t);
    int dc = data_credit_count(t);
    case (credit_class(t))
      CLASS_P:
      return consumed_ph - returned_ph + 1 <= RX_PH_CREDITS &&
          consumed_pd - returned_pd + dc <= RX_PD_CREDITS;
      CLASS_NP:
      return consumed_nph - returned_nph + 1 <= RX_NPH_CREDITS &&
          consumed_npd - returned_npd + dc <= RX_NPD_CREDITS;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void consume(tlp_c t);
    int dc = data_credit_count(t);
    case (credit_class(t))
      CLASS_P: begin
        consumed_ph++;
        consumed_pd += dc;
      end
      CLASS_NP: begin
        consumed_nph++;
        consumed_npd += dc;
      end
      default: ;
    endcase
  endfunction

  function automatic bit malformed(tlp_c t, bit ignore_mps = 1'b0);
    ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
    bit [4:0] kind = t.tlp_type();
    bit known = kind inside {TYPE_MEM, TYPE_MEM_LOCK, TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_CPL,
                             TYPE_CPL_LOCK, TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS} ||
        kind[4:3] == TYPE_MSG_HI;
    if (t.fmt() == FMT_PREFIX || t.fmt()[2] || !known) return 1'b1;
    if (t.extra_beats != 0) return 1'b1;
    if (kind == TYPE_MEM) begin
      bit [63:0] last = r.address + 64'(4 * t.length() - 1);
      if ((r.address >> 12) != (last >> 12)) return 1'b1;
      if (t.has_data() && 4 * t.length() > cfg_mps && !ignore_mps) return 1'b1;
      if (t.length() == 1 && r.last_be != 0) return 1'b1;
      if (t.length() > 1 && (r.first_be == 0 || r.last_be == 0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic ib_exp_c write_expectation(tlp_c t, int window);
    ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
    ib_exp_c e = new();
    bit [AXI_ADDR_W-1:0] first = ib_translate(window, r.address);
    bit [AXI_ADDR_W-1:0] base = first & ~AXI_ADDR_W'(LINE_BYTES - 1);
    bit [AXI_ADDR_W-1:0] last = first + AXI_ADDR_W'(4 * t.length() - 1);
    e.write = 1'b1;
    e.serial = ++serial;
    e.session = session;
    e.addr = first;
    e.window = window;
    e.len = int'((last >> 5) - (first >> 5));
    for (int k = 0; k <= e.len; k++) begin
      e.data.push_back('0);
      e.strb.push_back('0);
    end
    for (int d = 0; d < t.length(); d++) begin
      bit [3:0] be = (d == 0) ? r.first_be : (d == t.length() - 1) ? r.last_be : 4'hF;
      int offset = int'(first - base) + 4 * d;
      for (int b = 0; b < 4; b++) begin
        if (!be[b]) continue;
        e.strb[(offset+b)/32][(offset+b)%32] = 1'b1;
        e.data[(offset+b)/32][8*((offset+b)%32)+:8] = t.dw[d][8*b+:8];
      end
    end
    return e;
  endfunction

  function automatic void classify(tlp_c t, bit link_down);
    ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
    bit [4:0] kind = t.tlp_type();
    bit free = !settled(t.sop_edge);
    outcome_e outcome;
    int window = -1;
    if (t.is_cpl() && t.extra_beats == 0) return;
    // near an MPS change the bridge may take either value, so such a write may go either way
    if (malformed(t, free)) outcome = IB_MALFORMED;
    else if (kind == TYPE_MEM) begin
      bit [63:0] last = r.address + 64'(4 * t.length() - 1);
      // near a change of CTRL the request may find the bridge either way, so it is followed
      // as a good one that may not come
      bit enabled = cfg_enable || free;
      window = ib_window(r.address, last);
      if (t.has_data()) begin
        if (r.ep) outcome = IB_POISONED;
        else if (!enabled || window < 0) outcome = IB_DROPPED;
        else if (t.length() == 1 && r.first_be == 0) outcome = IB_ZERO_WRITE;
        else outcome = IB_GOOD;
      end else begin
        if (!enabled || window < 0) outcome = IB_UR_MEM;
        else if (t.length() == 1 && r.first_be == 0) outcome = IB_FLUSH;
        else outcome = IB_GOOD;
      end
    end else if (kind[4:3] == TYPE_MSG_HI) outcome = IB_DROPPED;
    else if (t.is_cpl()) outcome = IB_MALFORMED;
    else outcome = IB_UR_OTHER;
    note($sformatf("tl_rx %s: %s", t.show(), outcome.name()));
    if (outcome == IB_GOOD && t.has_data()) begin
      ib_exp_c e = write_expectation(t, window);
      e.optional = free;
      ib_writes.push_back(e);
      return;
    end
    if (credit_class(t) == CLASS_NP && outcome != IB_MALFORMED) begin
      np_req_c q = new();
      q.tag = int'(r.tag);
      q.outcome = outcome;
      q.free = free;
      q.addr = r.address;
      q.length = t.length();
      q.first_be = r.first_be;
      q.last_be = r.last_be;
      q.tc = r.tc;
      q.ro = r.ro;
      q.ns = r.ns;
      q.mps = cfg_mps;
      q.rcb = cfg_rcb;
      q.completer_id = cfg_req_id;
      q.window = window;
      q.bytes = req_bytes(t.length(), r.first_be, r.last_be);
      q.next_byte = r.address + 64'(first_enabled(r.first_be));
      q.stop = q.next_byte + 64'(q.bytes);
      q.session = session;
      // A request whose last beat meets a link down is ignored or discarded at once, so it is
      // abandoned here: the sweep at the link-down edge has already run.
      q.abandoned = link_down;
      if (waiting.exists(q.tag)) tb_error($sformatf("bench reused its own tag %0d", q.tag));
      if (outcome == IB_GOOD) begin
        ib_exp_c e = new();
        bit [AXI_ADDR_W-1:0] first = ib_translate(window, r.address);
        bit [AXI_ADDR_W-1:0] last = first + AXI_ADDR_W'(4 * t.length() - 1);
        e.write = 1'b0;
        e.serial = ++serial;
        e.session = session;
        e.addr = first;
        e.window = window;
        e.len = int'((last >> 5) - (first >> 5));
        e.writes_before = ib_writes.size();
        e.optional = free;
        q.exp = e;
        ib_reads.push_back(e);
      end
      waiting[q.tag] = q;
    end
  endfunction

  // tags of the bench's own requests, unique among those waiting
  function automatic int take_tag();
    for (int i = 0; i < 256; i++) begin
      int tag = (next_tag + i) % 256;
      if (!waiting.exists(tag)) begin
        next_tag = tag + 1;
        return tag;
      end
    end
    return next_tag;
  endfunction

  function automatic void stamp_tag(tlp_c t);
    if (credit_class(t) == CLASS_NP && t.fmt() != FMT_PREFIX)
      set_header_field(t, H_TAG_LSB, 8, take_tag());
  endfunction

  //----------------------------------------------------------------------------
  // credits returned by the bridge
  //----------------------------------------------------------------------------

  // link changes and returned credits, ahead of the driver at each edge
  function automatic void track_link();
    if (!rst_n) begin
      consumed_ph = 0;
      consumed_pd = 0;
      consumed_nph = 0;
      consumed_npd = 0;
      returned_ph = 0;
      returned_pd = 0;
      returned_nph = 0;
      returned_npd = 0;
      link_was_up = tl_link_up;
      waiting.delete();
    end else begin
      bit any;
      any = tl_rx_ret_ph != 0 || tl_rx_ret_pd != 0 || tl_rx_ret_nph != 0 ||
          tl_rx_ret_npd != 0;
      if (tl_link_up && !link_was_up) begin
        consumed_ph = 0;
        consumed_pd = 0;
        consumed_nph = 0;
        consumed_npd = 0;
        returned_ph = 0;
        returned_pd = 0;
        returned_nph = 0;
        returned_npd = 0;
        session++;
        sweep_session();
        foreach (waiting[tag]) if (waiting[tag].abandoned) waiting.delete(tag);
      end
      // the bridge discards every completion of the old session that has not started
      if (!tl_link_up && link_was_up) begin
        link_down_edge = edges;
        foreach (waiting[tag]) waiting[tag].abandoned = 1'b1;
        rx_cpl_queue.delete();
      end
      link_was_up = tl_link_up;
      if (any && !tl_link_up && edges > link_down_edge + 2)
        tb_error($sformatf("credits returned while the link is down: PH %0d PD %0d NPH %0d NPD %0d",
                           tl_rx_ret_ph, tl_rx_ret_pd, tl_rx_ret_nph, tl_rx_ret_npd));
      returned_ph += int'(tl_rx_ret_ph);
      returned_pd += int'(tl_rx_ret_pd);
      returned_nph += int'(tl_rx_ret_nph);
      returned_npd += int'(tl_rx_ret_npd);
      if (tl_link_up && (returned_ph > consumed_ph || returned_pd > consumed_pd ||
                         returned_nph > consumed_nph || returned_npd > consumed_npd))
        tb_error($sformatf("credits returned beyond those consumed: PH %0d/%0d PD %0d/%0d NPH %0d/%0d NPD %0d/%0d",
                           returned_ph, consumed_ph, returned_pd, consumed_pd, returned_nph,
                           consumed_nph, returned_npd, consumed_npd));
    end
  endfunction

  //----------------------------------------------------------------------------
  // driver
  //----------------------------------------------------------------------------

  // Requests go in order, except that a posted one passes non-posted ones that wait for
  // credits, as PCIe requires of the far end too.
  function automatic int next_request();
    if (rx_req_queue.size() == 0) return -1;
    if (credits_allow(rx_req_queue[0]) || rx_req_queue[0].ignore_credits) return 0;
    if (credit_class(rx_req_queue[0]) != CLASS_NP) return -1;
    foreach (rx_req_queue[i]) begin
      if (credit_class(rx_req_queue[i]) != CLASS_P) continue;
      if (rx_req_queue[i].ignore_credits || !credits_allow(rx_req_queue[i])) return -1;
      return i;
    end
    return -1;
  endfunction

  function automatic tlp_c pick();
    bit cpl_ok = rx_cpl_queue.size() > 0 && rx_cpl_queue[0].sop_edge <= edges;
    int req = next_request();
    if (cpl_ok && (req < 0 || rng.percent(50))) return rx_cpl_queue.pop_front();
    if (req >= 0) begin
      tlp_c t = rx_req_queue[req];
      rx_req_queue.delete(req);
      return t;
    end
    return null;
  endfunction

  function automatic void drive_beat();
    tl_rx_valid <= 1'b1;
    tl_rx_sop <= beat == 0;
    tl_rx_eop <= beat == now.beats() - 1;
    tl_rx_hdr <= (beat == 0) ? now.hdr : hdr_t'(rng.next());
    tl_rx_data <= now.beat(beat);
  endfunction

  function automatic void start(tlp_c t);
    now = t;
    beat = 0;
    stamp_tag(t);
    now_counts = !t.ignore_credits || credits_allow(t);
    if (t.ignore_credits && !now_counts) overflows_sent++;
    if (now_counts) consume(t);
    now.sop_edge = edges + 1;
    if (rx_log_on) rx_log.push_back(t);
    tlps_sent++;
  endfunction

  always @(posedge clk) begin
    track_link();
    if (!rst_n) begin
      tl_rx_valid <= 1'b0;
      tl_rx_sop <= 1'b0;
      tl_rx_eop <= 1'b0;
      now = null;
      if (offer_at_rise && rx_req_queue.size() > 0) begin
        start(rx_req_queue.pop_front());
        drive_beat();
      end
    end else begin
      if (tl_rx_valid) begin
        beats_sent++;
        if (now.has_data() && now.tlp_type() == TYPE_MEM) mwr_beats++;
        if (now.has_data() && now.is_cpl()) cpld_beats++;
        beat++;
        if (beat == now.beats()) begin
          if (now_counts) begin
            arrived.push_back(now);
            arrived_down.push_back(!tl_link_up);
          end
          now = null;
        end
      end
      // a link that goes down in the middle of a TLP loses it
      if (!tl_link_up && now != null && !send_while_down) now = null;
      if (now == null && (tl_link_up || send_while_down) && !rng.percent(gap_pct)) begin
        automatic tlp_c t = pick();
        if (t != null) start(t);
        else if (rx_req_queue.size() == 0) idle_empty++;
        else idle_credits++;
      end
      if (now != null && !rng.percent(beat_gap_pct)) drive_beat();
      else tl_rx_valid <= 1'b0;
    end
  end

  //----------------------------------------------------------------------------
  // completions of the bench's requests
  //----------------------------------------------------------------------------

  function automatic int beat_of(np_req_c q, bit [63:0] pcie_addr);
    bit [AXI_ADDR_W-1:0] a = ib_translate(q.window, pcie_addr);
    return int'((a - (q.exp.addr & ~AXI_ADDR_W'(LINE_BYTES - 1))) / LINE_BYTES);
  endfunction

  function automatic void check_completion(tlp_c t);
    ptm_cpl_hdr_t c = unpack_cpl_hdr(t.hdr);
    np_req_c q;
    string what;
    int remaining;
    if (!waiting.exists(int'(c.tag))) begin
      tb_error($sformatf("completion for tag %0d, which no request of the bench waits for: %s",
                         c.tag, t.show()));
      return;
    end
    q = waiting[int'(c.tag)];
    what = $sformatf("%s for %s request tag %0d at %016x", t.show(), q.outcome.name(), q.tag,
                     q.addr);
    completions_checked++;
    if (q.abandoned && t.sop_edge > link_down_edge + 1)
      tb_error($sformatf("completion of a request from before the link went down: %s", what));
    if (c.requester_id != requester_id || c.tc != q.tc || c.ro != q.ro || c.ns != q.ns ||
        c.ep || t.hdr[H_BCM_BIT])
      tb_error($sformatf("completion header fields: %s", what));
    if (!q.free && c.completer_id != q.completer_id)
      tb_error($sformatf("completer ID %04x, REQ_ID was %04x: %s", c.completer_id, q.completer_id,
                         what));
    remaining = int'(q.stop - q.next_byte);
    q.completions++;
    case (q.outcome)
      IB_UR_MEM, IB_UR_OTHER: begin
        int bc = (q.outcome == IB_UR_OTHER) ? 4 : q.bytes;
        bit [6:0] lower = (q.outcome == IB_UR_OTHER) ? 7'h0 : q.next_byte[6:0];
        if (!q.free && (t.has_data() || c.status != CPL_UR || c.byte_count != 12'(bc) ||
                        c.lower_address != lower || c.length != 0))
          tb_error($sformatf("expected Cpl UR, byte count %0d, lower address %02x: %s", bc,
                             lower, what));
        waiting.delete(q.tag);
      end
      IB_FLUSH: begin
        if (!q.free && (!t.has_data() || c.status != CPL_SC || c.length != 1 ||
                        c.byte_count != 1 || t.dw[0] != 0 || c.lower_address != q.addr[6:0]))
          tb_error($sformatf("expected the flush's CplD of one DW 0 with byte count 1: %s", what));
        waiting.delete(q.tag);
      end
      default: check_read_completion(t, c, q, what, remaining);
    endcase
  endfunction

  function automatic void check_read_completion(tlp_c t, ptm_cpl_hdr_t c, np_req_c q,
                                                string what, int remaining);
    bit [63:0] start = q.next_byte & ~64'h3;
    bit [63:0] end_addr = q.stop;
    int error_beat = -1;
    // a request that met a register change is followed, not checked
    if (q.free || q.exp == null) begin
      if (!t.has_data() || c.status != CPL_SC) q.next_byte = q.stop;
      else q.next_byte = start + 64'(4 * t.length());
      if (q.next_byte >= q.stop) waiting.delete(q.tag);
      return;
    end
    if (end_addr - start > 64'(q.mps)) end_addr = ((start + 64'(q.mps)) / 64'(q.rcb)) * 64'(q.rcb);
    foreach (q.exp.rresp[k]) if (q.exp.rresp[k] != AXI_OKAY) begin
      error_beat = k;
      break;
    end
    if (error_beat >= 0 && beat_of(q, end_addr - 1) >= error_beat) begin
      int status = (q.exp.rresp[error_beat] == AXI_DECERR) ? CPL_UR : CPL_CA;
      if (t.has_data() || c.status != 3'(status) || c.byte_count != 12'(remaining) ||
          c.lower_address != q.next_byte[6:0])
        tb_error($sformatf("expected Cpl status %0d, byte count %0d, lower address %02x after the AXI error: %s",
                           status, remaining, q.next_byte[6:0], what));
      waiting.delete(q.tag);
      return;
    end
    if (!t.has_data() || c.status != CPL_SC || c.length != 10'((end_addr - start + 3) / 4) ||
        c.byte_count != 12'(remaining) || c.lower_address != q.next_byte[6:0]) begin
      tb_error($sformatf("expected CplD of %0d DW, byte count %0d, lower address %02x (MPS %0d, RCB %0d): %s",
                         (end_addr - start + 3) / 4, remaining, q.next_byte[6:0], q.mps, q.rcb,
                         what));
      waiting.delete(q.tag);
      return;
    end
    for (bit [63:0] a = q.next_byte; a < end_addr; a++) begin
      int k = beat_of(q, a);
      int lane = int'(ib_translate(q.window, a) % LINE_BYTES);
      int offset = int'(a - start);
      bit [7:0] got = t.dw[offset/4][8*(offset%4)+:8];
      cpl_payload_bytes++;
      if (k >= q.exp.rdata.size()) begin
        tb_error($sformatf("CplD byte at %016x before its R beat %0d: %s", a, k, what));
        break;
      end
      if (got != q.exp.rdata[k][8*lane+:8]) begin
        tb_error($sformatf("CplD byte at %016x is %02x, R beat %0d lane %0d had %02x: %s", a, got,
                           k, lane, q.exp.rdata[k][8*lane+:8], what));
        break;
      end
    end
    q.next_byte = end_addr;
    if (q.next_byte >= q.stop) waiting.delete(q.tag);
  endfunction

  // A TLP is judged after the edge of its last beat, so that a register write at that edge
  // counts as one that met it. Completions are checked after that at the same edge.
  always @(negedge clk) begin
    while (arrived.size() > 0) classify(arrived.pop_front(), arrived_down.pop_front());
    while (tx_cpls.size() > 0) check_completion(tx_cpls.pop_front());
  end

  // a new session starts with a sweep of the inbound requests that never started on AXI
  function automatic void sweep_session();
    foreach (ib_writes[i]) if (!ib_writes[i].issued) ib_writes[i].discarded = 1'b1;
    foreach (ib_reads[i]) if (!ib_reads[i].issued) ib_reads[i].discarded = 1'b1;
  endfunction

endmodule
