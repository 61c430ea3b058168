// Link partner on tl_tx: credit limits, far memory and completer
module ptm_axb_tb_link_tx
  import ptm_axb_pkg::*;
  import ptm_axb_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 tl_tx_valid,
    output logic                 tl_tx_ready,
    input  logic                 tl_tx_sop,
    input  logic                 tl_tx_eop,
    input  logic [    HDR_W-1:0] tl_tx_hdr,
    input  logic [   DATA_W-1:0] tl_tx_data,
    output logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    output logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    output logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    output logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    output logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    output logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    output logic [   FC_NUM-1:0] tl_tx_fc_inf,
    input  logic                 tl_link_up
);

  // knobs
  int ready_stall_pct = 0;
  bit ready_hold = 1'b0;
  int initial_credit[FC_NUM] = '{32, 512, 16, 32, 32, 512};
  bit [FC_NUM-1:0] infinite = '0;
  bit [FC_NUM-1:0] credit_hold = '0;
  int release_latency = 8;
  int fc_delay = 2;
  int cpl_latency_min = 10;
  int cpl_latency_max = 40;
  // 0: whole request where it fits, 1: at every RCB boundary, 2: at random RCB boundaries
  int cpl_split = 2;
  int cpl_rcb = 64;
  int cpl_max_payload = 512;
  bit cpl_in_order = 1'b0;
  // 0: copy the request's RO, 1: clear, 2: set
  int cpl_ro_mode = 0;
  int fault_pct = 0;
  fault_e fault_next[$];
  // completion of a request that a fault hits, and the kind of malformed copy (-1 random)
  int fault_at = 0;
  int corrupt_kind = -1;
  int delay_extra = 0;
  longint cpl_at_edge = -1;
  // header checks that assume a configuration which stays put
  bit check_attributes = 1'b1;

  axb_rng rng = new(3);

  // credit limits: what was released to the bridge, and the copy it sees after fc_delay
  int limit[FC_NUM];
  int consumed[FC_NUM];
  int release_due[$];
  longint release_edge[$];
  int limit_pipe[$][FC_NUM];

  // TLP being received
  tlp_c rx_tlp;
  int rx_beat;
  longint link_down_edge = -1;
  bit link_was_up;


  far_req_c outstanding[int];

  // figures
  longint tlps;
  longint mwr_count;
  longint mrd_count;
  longint cpl_count;
  longint payload_beats;
  longint mwr_payload;
  longint cpl_payload;
  longint mwr_beats;
  longint cpl_beats;
  longint last_sop_edge;
  longint sops_while_down;
  int faults_done[fault_e];

  function automatic void seed(longint value);
    rng = new(value * 41 + 13);
  endfunction

  function automatic int width(int n);
    return (n == FC_PD || n == FC_NPD || n == FC_CPLD) ? FC_DATA_W : FC_HDR_W;
  endfunction

  function automatic void session_start();
    for (int n = 0; n < FC_NUM; n++) begin
      limit[n] = initial_credit[n] % (1 << width(n));
      consumed[n] = 0;
    end
    release_due.delete();
    release_edge.delete();
    // the old session's limits never reach the bridge after a link up
    foreach (limit_pipe[i]) limit_pipe[i] = limit;
  endfunction

  // the limits the bridge saw at this edge, for the check
  int seen_limit[FC_NUM];
  always_comb begin
    seen_limit[FC_PH] = int'(tl_tx_fc_ph);
    seen_limit[FC_PD] = int'(tl_tx_fc_pd);
    seen_limit[FC_NPH] = int'(tl_tx_fc_nph);
    seen_limit[FC_NPD] = int'(tl_tx_fc_npd);
    seen_limit[FC_CPLH] = int'(tl_tx_fc_cplh);
    seen_limit[FC_CPLD] = int'(tl_tx_fc_cpld);
  end

  //----------------------------------------------------------------------------
  // transmit credits
  //----------------------------------------------------------------------------

  // PCIe's rule: (limit - (consumed + needed)) mod 2^n at most 2^(n-1)
  function automatic bit credit_ok(int n, int needed, int shown);
    int modulus = 1 << width(n);
    int rest = ((shown - consumed[n] - needed) % modulus + modulus) % modulus;
    return infinite[n] || rest <= modulus / 2;
  endfunction

  function automatic void take_credits(tlp_c t);
    int header;
    int data;
    int dc;
    if (t.is_cpl()) begin
      header = FC_CPLH;
      data = FC_CPLD;
    end else if (t.has_data()) begin
      header = FC_PH;
      data = FC_PD;
    end else begin
      header = FC_NPH;
      data = FC_NPD;
    end
    dc = t.has_data() ? (t.length() + 3) / 4 : 0;
    if (!credit_ok(header, 1, seen_limit[header]) || (dc > 0 && !credit_ok(data, dc, seen_limit[data])))
      tb_error($sformatf("TLP sent beyond the credit limits: %s (limits %0d/%0d, consumed %0d/%0d)",
                         t.show(), seen_limit[header], seen_limit[data], consumed[header],
                         consumed[data]));
    consumed[header] = (consumed[header] + 1) % (1 << width(header));
    consumed[data] = (consumed[data] + dc) % (1 << width(data));
    release_due.push_back(header);
    release_edge.push_back(edges + release_latency);
    release_due.push_back(data | (dc << 4));
    release_edge.push_back(edges + release_latency);
  endfunction

  always @(posedge clk) begin
    int shown[FC_NUM];
    if (!rst_n) begin
      session_start();
      limit_pipe.delete();
    end else begin
      for (int i = 0; i < release_edge.size() && release_edge[i] <= edges; i++) begin
        automatic int n = release_due[i] & 'hF;
        automatic int amount = (n == FC_PD || n == FC_NPD || n == FC_CPLD) ? release_due[i] >> 4 : 1;
        if (credit_hold[n]) continue;
        limit[n] = (limit[n] + amount) % (1 << width(n));
        release_due.delete(i);
        release_edge.delete(i);
        i--;
      end
    end
    limit_pipe.push_back(limit);
    while (limit_pipe.size() > fc_delay + 1) void'(limit_pipe.pop_front());
    shown = limit_pipe[0];
    tl_tx_fc_ph <= FC_HDR_W'(shown[FC_PH]);
    tl_tx_fc_pd <= FC_DATA_W'(shown[FC_PD]);
    tl_tx_fc_nph <= FC_HDR_W'(shown[FC_NPH]);
    tl_tx_fc_npd <= FC_DATA_W'(shown[FC_NPD]);
    tl_tx_fc_cplh <= FC_HDR_W'(shown[FC_CPLH]);
    tl_tx_fc_cpld <= FC_DATA_W'(shown[FC_CPLD]);
    tl_tx_fc_inf <= infinite;
  end

  //----------------------------------------------------------------------------
  // TLP checks
  //----------------------------------------------------------------------------

  function automatic int window_of_pcie(bit [63:0] addr);
    for (int n = 0; n < WINDOWS; n++) begin
      bit [63:0] mask = size_mask(ob_win[n].size);
      if (ob_win[n].size == 0) continue;
      if ((addr & ~mask) == (ob_win[n].pcie_base & ~mask)) return n;
    end
    return -1;
  endfunction

  function automatic void check_request(tlp_c t, ptm_req_hdr_t r, int max_bytes);
    bit [63:0] first = r.address;
    bit [63:0] last = r.address + 64'(4 * t.length() - 1);
    int n = window_of_pcie(r.address);
    if (t.hdr[H_FMT_LSB] != (r.address[63:32] != 0))
      tb_error($sformatf("request header size does not suit its address: %s", t.show()));
    if (r.tc != 0 || r.ep) tb_error($sformatf("request with TC %0d EP %0d: %s", r.tc, r.ep, t.show()));
    if (!be_legal(t.length(), r.first_be, r.last_be, r.address) || r.first_be == 0)
      tb_error($sformatf("request breaks the byte-enable rules: %s", t.show()));
    if ((first >> 12) != (last >> 12)) tb_error($sformatf("request crosses 4 KB: %s", t.show()));
    if (!check_attributes) return;
    if (first / 64'(max_bytes) != last / 64'(max_bytes) && settled(edges))
      tb_error($sformatf("request crosses a %0d-byte boundary: %s", max_bytes, t.show()));
    if (settled(edges) && r.requester_id != cfg_req_id)
      tb_error($sformatf("requester ID %04x, REQ_ID is %04x: %s", r.requester_id, cfg_req_id,
                         t.show()));
    if (n < 0) tb_error($sformatf("request outside every outbound window: %s", t.show()));
    else if (settled(edges) && (r.ro != ob_win[n].ro || r.ns != ob_win[n].ns))
      tb_error($sformatf("RO %0d NS %0d, window %0d has %0d %0d: %s", r.ro, r.ns, n,
                         ob_win[n].ro, ob_win[n].ns, t.show()));
  endfunction

  function automatic void take_mwr(tlp_c t);
    ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
    check_request(t, r, cfg_mps);
    if (r.tag != 0) tb_error($sformatf("MWr with tag %0d: %s", r.tag, t.show()));
    for (int d = 0; d < t.length(); d++) begin
      bit [3:0] be = (d == 0) ? r.first_be : (d == t.length() - 1) ? r.last_be : 4'hF;
      for (int b = 0; b < 4; b++) begin
        bit [63:0] a = r.address + 64'(4 * d + b);
        bit [7:0] value = t.dw[d][8*b+:8];
        if (!be[b]) begin
          if (value != 0) tb_error($sformatf("MWr byte %016x without its enable is %02x: %s", a,
                                             value, t.show()));
          continue;
        end
        pcie_mem[a] = value;
        if (!ob_expect.exists(a) || ob_expect[a].size() == 0) begin
          tb_error($sformatf("MWr writes byte %016x that no AXI write strobed: %s", a, t.show()));
          return;
        end
        if (ob_expect[a][0].value != value) begin
          tb_error($sformatf("MWr writes %02x to %016x, the AXI write #%0d had %02x: %s", value,
                             a, ob_expect[a][0].burst, ob_expect[a][0].value, t.show()));
          return;
        end
        void'(ob_expect[a].pop_front());
        if (ob_expect[a].size() == 0) ob_expect.delete(a);
      end
    end
  endfunction

  function automatic fault_e pick_fault();
    if (fault_next.size() > 0) return fault_next.pop_front();
    if (!rng.percent(fault_pct)) return FAULT_NONE;
    return fault_e'(rng.range(int'(FAULT_POISON), int'(FAULT_OTHER_STATUS)));
  endfunction

  function automatic void take_mrd(tlp_c t);
    ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
    far_req_c q = new();
    int first;
    check_request(t, r, cfg_mrrs);
    if (r.tag >= TAGS) tb_error($sformatf("MRd with tag %0d: %s", r.tag, t.show()));
    // a tag may come back only after its timeout and one more period of quarantine
    if (outstanding.exists(int'(r.tag))) begin
      far_req_c old = outstanding[int'(r.tag)];
      if (check_attributes &&
          (cfg_cpl_timeout == 0 || edges - old.sop_edge < 2 * longint'(cfg_cpl_timeout) - 2))
        tb_error($sformatf("tag %0d reused %0d edges after its MRd, timeout period %0d: %s",
                           r.tag, edges - old.sop_edge, cfg_cpl_timeout, t.show()));
    end
    first = first_enabled(r.first_be);
    q.tag = int'(r.tag);
    q.requester_id = r.requester_id;
    q.tc = r.tc;
    q.ro = r.ro;
    q.ns = r.ns;
    q.addr = r.address + 64'(first);
    q.bytes = req_bytes(t.length(), r.first_be, r.last_be);
    for (int b = 0; b < q.bytes; b++) q.data.push_back(pcie_peek(q.addr + 64'(b)));
    q.sop_edge = t.sop_edge;
    q.fault = pick_fault();
    q.ready_edge = edges + rng.range(cpl_latency_min, cpl_latency_max);
    if (q.fault == FAULT_DELAY) q.ready_edge += delay_extra;
    q.fault_at = fault_at;
    outstanding[q.tag] = q;
  endfunction

  function automatic void take_tlp(tlp_c t);
    tlps++;
    if (tx_log_on) tx_log.push_back(t);
    note($sformatf("tl_tx %s", t.show()));
    if (t.fmt() == FMT_3DW_DATA || t.fmt() == FMT_4DW_DATA) begin
      if (t.tlp_type() == TYPE_MEM) begin
        mwr_count++;
        mwr_beats += t.beats();
        take_mwr(t);
        return;
      end
    end else if (t.fmt() == FMT_3DW || t.fmt() == FMT_4DW) begin
      if (t.tlp_type() == TYPE_MEM) begin
        mrd_count++;
        take_mrd(t);
        return;
      end
    end
    if (t.tlp_type() == TYPE_CPL && !t.fmt()[0] && t.fmt() != FMT_PREFIX) begin
      cpl_count++;
      if (t.has_data()) cpl_beats += t.beats();
      tx_cpls.push_back(t);
      return;
    end
    tb_error($sformatf("TLP of a type the bridge never sends: %s", t.show()));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tl_tx_ready <= 1'b0;
      rx_tlp = null;
      rx_beat = 0;
      outstanding.delete();
      link_was_up = tl_link_up;
    end else begin
      if (tl_link_up && !link_was_up) session_start();
      // the link partner forgets its requests when the link goes down
      if (!tl_link_up && link_was_up) begin
        link_down_edge = edges;
        outstanding.delete();
      end
      link_was_up = tl_link_up;
      if (tl_tx_valid && tl_tx_ready) begin
        if (tl_tx_sop) begin
          if (rx_tlp != null) tb_error($sformatf("sop inside a TLP: %s", rx_tlp.show()));
          if (!tl_link_up && edges > link_down_edge + 1) begin
            sops_while_down++;
            tb_error("sop on tl_tx while the link is down");
          end
          rx_tlp = new();
          rx_tlp.hdr = tl_tx_hdr;
          rx_tlp.sop_edge = edges;
          rx_beat = 0;
          last_sop_edge = edges;
          take_credits(rx_tlp);
        end
        if (rx_tlp == null) begin
          tb_error("tl_tx beat outside a TLP");
        end else begin
          if (rx_tlp.has_data()) begin
            payload_beats++;
            if (rx_tlp.is_cpl()) cpl_payload++;
            else mwr_payload++;
            for (int d = 0; d < DW_PER_BEAT; d++)
              if (rx_tlp.dw.size() < rx_tlp.length()) rx_tlp.dw.push_back(tl_tx_data[32*d+:32]);
              else if (rx_tlp.tlp_type() == TYPE_MEM && tl_tx_data[32*d+:32] != 0)
                tb_error($sformatf("MWr lane %0d past Length is not 0: %s", d, rx_tlp.show()));
          end
          rx_beat++;
          if (tl_tx_eop != (rx_beat == rx_tlp.beats())) begin
            tb_error($sformatf("eop %0d at beat %0d of a %0d-beat TLP: %s", tl_tx_eop, rx_beat,
                               rx_tlp.beats(), rx_tlp.show()));
          end
          if (tl_tx_eop) begin
            rx_tlp.eop_edge = edges;
            take_tlp(rx_tlp);
            rx_tlp = null;
          end
        end
      end
      tl_tx_ready <= !ready_hold && !rng.percent(ready_stall_pct);
    end
  end

  //----------------------------------------------------------------------------
  // completer
  //----------------------------------------------------------------------------

  function automatic tlp_c completion(far_req_c q, int status, int length, int byte_count,
                                      bit [6:0] lower, bit poison, int tag);
    ptm_cpl_hdr_t c;
    tlp_c t = new();
    c.fmt = (length > 0) ? FMT_3DW_DATA : FMT_3DW;
    c.tc = q.tc;
    c.ep = poison;
    c.ro = (cpl_ro_mode == 0) ? q.ro : (cpl_ro_mode == 2);
    c.ns = q.ns;
    c.length = 10'(length);
    c.completer_id = 16'h0100;
    c.status = 3'(status);
    c.byte_count = 12'(byte_count);
    c.requester_id = q.requester_id;
    c.tag = 8'(tag);
    c.lower_address = lower;
    t.hdr = pack_cpl_hdr(c);
    t.kind = "cpl";
    return t;
  endfunction

  // next completion of a request: its payload ends at the request's end or at an RCB boundary
  function automatic void answer(far_req_c q);
    bit [63:0] cur = q.addr + 64'(q.sent);
    bit [63:0] stop = q.addr + 64'(q.bytes);
    bit [63:0] start = cur & ~64'h3;
    bit [63:0] end_addr = stop;
    int remaining = q.bytes - q.sent;
    int length;
    tlp_c t;
    bit hit = q.count == q.fault_at;
    if (hit && (q.fault == FAULT_UR || q.fault == FAULT_CA || q.fault == FAULT_OTHER_STATUS)) begin
      int status = (q.fault == FAULT_UR) ? CPL_UR : (q.fault == FAULT_CA) ? CPL_CA : CPL_CRS;
      rx_cpl_queue.push_back(completion(q, status, 0, remaining, cur[6:0], 1'b0, q.tag));
      faults_done[q.fault]++;
      q.done = 1'b1;
      return;
    end
    if (end_addr - start > 64'(cpl_max_payload) || cpl_split != 0) begin
      bit [63:0] limit_addr = start + 64'(cpl_max_payload);
      bit [63:0] first_cut = (cur / 64'(cpl_rcb) + 1) * 64'(cpl_rcb);
      bit [63:0] last_cut = (limit_addr / 64'(cpl_rcb)) * 64'(cpl_rcb);
      if (last_cut >= stop) last_cut = ((stop - 1) / 64'(cpl_rcb)) * 64'(cpl_rcb);
      if (first_cut <= last_cut && first_cut < stop) begin
        if (cpl_split == 1) end_addr = first_cut;
        else if (cpl_split == 2 && rng.percent(50))
          end_addr = first_cut + 64'(cpl_rcb) * 64'(rng.below(int'((last_cut - first_cut) /
                                                                 64'(cpl_rcb)) + 1));
        else if (end_addr - start > 64'(cpl_max_payload)) end_addr = last_cut;
      end
    end
    length = int'((end_addr - start + 3) / 4);
    if (hit && q.fault == FAULT_CORRUPT) begin
      // a malformed copy goes first, and the good one follows it
      int how = (corrupt_kind < 0) ? rng.range(0, 4) : corrupt_kind;
      t = completion(q, CPL_SC, how == 3 ? 0 : how == 4 ? length + 1 : length,
                     how == 0 ? remaining + 4 : remaining,
                     how == 1 ? cur[6:0] + 7'd4 : cur[6:0], 1'b0, q.tag);
      if (how == 2) t.extra_beats = 1;
      if (how != 3) for (int d = 0; d < length + (how == 4); d++) t.dw.push_back(32'h0);
      rx_cpl_queue.push_back(t);
      faults_done[q.fault]++;
    end
    if (hit && q.fault == FAULT_UNEXPECTED) begin
      far_req_c other = new();
      other.requester_id = rng.percent(50) ? q.requester_id ^ 16'h0800 : q.requester_id;
      t = completion(other, CPL_SC, 1, 4, 7'h0, 1'b0, other.requester_id == q.requester_id ?
                     TAGS + rng.range(0, 200) : q.tag);
      t.dw.push_back(32'hDEAD_BEEF);
      rx_cpl_queue.push_back(t);
      faults_done[q.fault]++;
    end
    t = completion(q, CPL_SC, length, remaining, cur[6:0], hit && q.fault == FAULT_POISON, q.tag);
    if (hit && q.fault == FAULT_POISON) faults_done[q.fault]++;
    for (int d = 0; d < length; d++) begin
      bit [31:0] word;
      for (int b = 0; b < 4; b++) begin
        bit [63:0] a = start + 64'(4 * d + b);
        bit [63:0] offset = a - q.addr;
        if (a >= q.addr && a < stop) word[8*b+:8] = q.data[offset[31:0]];
        else word[8*b+:8] = fill_byte(a, 8'h33);
      end
      t.dw.push_back(word);
    end
    if (q.fault == FAULT_DELAY) faults_done[q.fault]++;
    if (cpl_at_edge >= 0) begin
      t.sop_edge = cpl_at_edge;
      cpl_at_edge = -1;
    end
    rx_cpl_queue.push_back(t);
    q.count++;
    q.sent = int'(end_addr - q.addr);
    if (q.sent >= q.bytes) q.done = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tl_link_up && rx_cpl_queue.size() < 2) begin
      automatic int ready[$];
      foreach (outstanding[tag])
        if (!outstanding[tag].done && outstanding[tag].fault != FAULT_WITHHOLD &&
            outstanding[tag].ready_edge <= edges)
          ready.push_back(tag);
      if (ready.size() > 0) begin
        automatic int pick = cpl_in_order ? 0 : int'(rng.below(ready.size()));
        far_req_c q;
        if (cpl_in_order)
          foreach (ready[i])
            if (outstanding[ready[i]].sop_edge < outstanding[ready[pick]].sop_edge) pick = i;
        q = outstanding[ready[pick]];
        answer(q);
        if (q.done) outstanding.delete(q.tag);
      end
    end
  end

  // a flow-control update beyond the released credits, for directed tests
  function automatic void grant(int n, int amount);
    limit[n] = (limit[n] + amount) % (1 << width(n));
  endfunction

  // withheld requests, for directed tests
  function automatic int withheld();
    int count = 0;
    foreach (outstanding[tag]) if (outstanding[tag].fault == FAULT_WITHHOLD) count++;
    return count;
  endfunction

  function automatic void release_withheld(longint extra_latency = 0);
    foreach (outstanding[tag])
      if (outstanding[tag].fault == FAULT_WITHHOLD) begin
        outstanding[tag].fault = FAULT_NONE;
        outstanding[tag].ready_edge = edges + extra_latency;
      end
  endfunction

endmodule
