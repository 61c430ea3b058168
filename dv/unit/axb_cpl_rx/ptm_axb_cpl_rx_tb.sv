// Unit testbench of the bridge's completion receive and AXI R return
module ptm_axb_cpl_rx_tb;
  import ptm_axb_pkg::*;

  localparam int AXI_ID_W = 6;
  localparam int LINE_MASK = CPL_LINES - 1;
  // Returns whose edge the rules give only within a tick or so (quarantine, link down) are
  // allowed this many edges either way in the free-list order check.
  localparam int FUZZ = 2;

  typedef enum int {
    BYTE_WAIT,
    BYTE_GOOD,
    BYTE_POISON,
    BYTE_UR,
    BYTE_CA
  } byte_e;

  typedef enum int {
    OUT_GOOD,
    OUT_POISON,
    OUT_UR,
    OUT_CA,
    OUT_MALFORMED,
    OUT_UNEXPECTED
  } outcome_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  ptm_axb_cfg_if cfg ();
  ptm_axb_event_if ev ();
  ptm_axb_status_if status ();
  ptm_axb_order_if order ();
  ptm_axb_rdreq_if rdreq ();
  ptm_axb_rxc_if rxc ();

  logic [AXI_ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  ptm_axb_cpl_rx #(
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axi_rid   (rid),
      .s_axi_rdata (rdata),
      .s_axi_rresp (rresp),
      .s_axi_rlast (rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .cfg         (cfg.unit),
      .ev          (ev.unit),
      .status      (status.cpl_rx),
      .order       (order.reader),
      .rdreq       (rdreq.cpl_rx),
      .rxc         (rxc.cpl_rx)
  );

  //--------------------------------------------------------------------------
  // Test state
  //--------------------------------------------------------------------------

  string test_name;
  string case_name;
  int seed;
  int variant;
  int errors;
  bit trace;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("edge %0d: %s", cycle, message);
    if (errors >= 40) begin
      $display("TEST %s FAILED with %0d errors", test_name, errors);
      $finish;
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // settings of one test
  int mrrs_bytes;
  int rcb_bytes;
  int max_blocks;
  int latency_min;
  int latency_max;
  int send_delay_max;
  int rx_gap_permille;
  int rready_permille;
  int poison_permille;
  int status_permille;
  int malformed_permille;
  int unexpected_permille;
  int withhold_permille;
  int ro_permille;
  bit posted_traffic;
  int posted_latency;
  bit oldest_first;
  bit avoid_ticks;
  bit send_late;
  logic [15:0] requester_id;
  logic [CPL_TIMEOUT_W-1:0] timeout_period;

  // bench view of the link, changed at the falling edge before the edge that samples it
  bit link_is_up;
  longint drop_edge;
  longint rise_edge;
  longint tick_base;
  longint timeout_write_edge;

  //--------------------------------------------------------------------------
  // Reference records
  //--------------------------------------------------------------------------

  class mrd_c;
    int index;
    int ar_index;
    int tag;
    int first;
    int bytes;
    int line;
    longint reg_edge;
    longint sent_edge;
    bit sent;
    bit retired;
    bit withheld;
    int withhold_from;
    longint timeout_edge;
    bit dead;
  endclass

  class cpl_c;
    mrd_c mrd;
    logic [HDR_W-1:0] hdr;
    logic [DATA_W-1:0] beats[$];
    int start;
    int bytes;
    bit final_cpl;
    bit ro;
    bit length_ok;
    outcome_e outcome;
    longint ready_edge;
    int seq;
    int log_class;
    longint deadline;
  endclass

  class ar_c;
    int index;
    int id;
    int addr;
    int len;
    int size;
    logic [1:0] resp;
    int first;
    int last;
    int lines;
    int base_line;
    int nonce;
    byte_e state[];
    int seq[];
    bit ro[];
    int mrd_of[];
    bit lenient;
    int beat;
    longint push_edge;
  endclass

  ar_c plan[$];
  ar_c pushed[$];
  ar_c split_q[$];
  ar_c all_ars[$];
  mrd_c mrds[$];
  mrd_c send_q[$];
  cpl_c pool[$];
  cpl_c injections[$];
  int next_nonce;
  int ars_done;
  // an AR taken from the plan and not yet pushed, a completion being driven
  bit ar_in_hand;
  bit cpl_in_hand;

  // Per-byte data of a request: every request reads its own pattern, so stale data never
  // matches by chance.
  function automatic logic [7:0] mem_byte(input int nonce, input int addr);
    logic [31:0] h;
    h = (nonce * 32'h9E37_79B1) ^ (addr * 32'h85EB_CA6B) ^ 32'h5A5A_1234;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    return h[23:16];
  endfunction

  function automatic int beats_of(input int length_dw);
    int dws;
    dws = (length_dw == 0) ? 1024 : length_dw;
    return (dws + DW_PER_BEAT - 1) / DW_PER_BEAT;
  endfunction

  //--------------------------------------------------------------------------
  // Free list reference
  //--------------------------------------------------------------------------

  // A returned tag is an entry with the edge of its return and how exact that edge is. Tags
  // returned at one edge go in ascending order.
  typedef struct {
    int     tag;
    longint ret;
    int     fuzz;
  } free_t;

  free_t free_q[$];
  mrd_c by_tag[TAGS];
  bit quarantined[TAGS];

  function automatic void free_tag(input int tag, input longint ret, input int fuzz);
    free_t entry;
    entry.tag  = tag;
    entry.ret  = ret;
    entry.fuzz = fuzz;
    free_q.push_back(entry);
  endfunction

  function automatic bit surely_before(input free_t a, input free_t b);
    if (a.ret + a.fuzz < b.ret - b.fuzz) return 1'b1;
    return (a.fuzz == 0) && (b.fuzz == 0) && (a.ret == b.ret) && (a.tag < b.tag);
  endfunction

  task automatic check_tag_taken(input int tag, input longint at);
    int found;
    found = -1;
    foreach (free_q[i]) if (free_q[i].tag == tag) found = i;
    if (found < 0) begin
      fail($sformatf("tag %0d handed out while outstanding", tag));
      return;
    end
    if (free_q[found].ret - free_q[found].fuzz >= at) begin
      fail($sformatf(
           "tag %0d handed out at %0d before its return at %0d", tag, at, free_q[found].ret));
    end
    foreach (free_q[i]) begin
      if (i != found && free_q[i].ret + free_q[i].fuzz < at && surely_before(
              free_q[i], free_q[found]
          )) begin
        fail($sformatf("tag %0d handed out ahead of tag %0d, returned earlier", tag, free_q[i].tag
             ));
        break;
      end
    end
    free_q.delete(found);
  endtask

  //--------------------------------------------------------------------------
  // Driven inputs
  //--------------------------------------------------------------------------

  logic [SEQ_W-1:0] posted_done_out;
  int posted_arrived;
  int posted_done;
  longint done_edge[int];

  always_comb begin
    order.p_queued = '0;
    order.posted_done = posted_done_out;
  end

  initial begin
    cfg.enable = 1'b1;
    cfg.link_up = 1'b0;
    cfg.link_drop = 1'b0;
    cfg.link_rise = 1'b0;
    cfg.requester_id = 16'h0100;
    cfg.mps = SIZE_256;
    cfg.mrrs = SIZE_256;
    cfg.rcb = 1'b0;
    cfg.cpl_timeout = '0;
    cfg.cpl_timeout_write = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      cfg.ob_window[w] = '0;
      cfg.ib_window[w] = '0;
    end
    rdreq.ar_valid = 1'b0;
    rdreq.ar = '0;
    rdreq.mrd_valid = 1'b0;
    rdreq.mrd = '0;
    rdreq.np_sent = 1'b0;
    rdreq.np_sent_tag = '0;
    rxc.valid = 1'b0;
    rxc.sop = 1'b0;
    rxc.eop = 1'b0;
    rxc.hdr = '0;
    rxc.data = '0;
    rxc.posted_seq = '0;
    rxc.length_ok = 1'b0;
    rready = 1'b0;
    posted_done_out = '0;
  end

  // link and timeout register changes land before the edge that samples them
  task automatic set_link(input bit up);
    @(negedge clk);
    link_is_up  = up;
    cfg.link_up = up;
    if (up) cfg.link_rise = 1'b1;
    else cfg.link_drop = 1'b1;
    @(posedge clk);
    if (up) rise_edge = cycle;
    else drop_edge = cycle;
    if (!up) link_dropped(cycle);
    @(negedge clk);
    cfg.link_rise = 1'b0;
    cfg.link_drop = 1'b0;
  endtask

  task automatic write_timeout(input logic [CPL_TIMEOUT_W-1:0] period);
    @(negedge clk);
    cfg.cpl_timeout = period;
    cfg.cpl_timeout_write = 1'b1;
    @(posedge clk);
    timeout_write_edge = cycle;
    tick_base = cycle;
    timeout_period = period;
    if (period == 0) begin
      for (int t = 0; t < TAGS; t++) begin
        if (quarantined[t]) begin
          foreach (free_q[i]) if (free_q[i].tag == t) free_q[i].ret = cycle;
          quarantined[t] = 1'b0;
        end
      end
    end
    @(negedge clk);
    cfg.cpl_timeout_write = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Ticks
  //--------------------------------------------------------------------------

  // first tick strictly after an edge
  function automatic longint tick_after(input longint at);
    longint k;
    if (timeout_period == 0) return -1;
    k = (at - tick_base) / timeout_period + 1;
    return tick_base + k * timeout_period;
  endfunction

  function automatic bit near_tick(input longint at);
    longint next_tick;
    if (timeout_period == 0) return 1'b0;
    next_tick = tick_after(at - FUZZ - 2);
    return next_tick <= at + FUZZ + 2;
  endfunction

  //--------------------------------------------------------------------------
  // Inbound posted writes
  //--------------------------------------------------------------------------

  // Writes arrive at random and each is done a fixed latency later, in order. The count of
  // writes waiting never reaches the posted buffer's 32.
  longint arrive_at[$];

  initial begin
    posted_arrived = 0;
    posted_done = 0;
    done_edge[0] = 0;
    forever begin
      @(posedge clk);
      if (posted_traffic && rst_n && ($urandom_range(
              999
          ) < 150) && (posted_arrived - posted_done < 24)) begin
        posted_arrived++;
        arrive_at.push_back(cycle);
      end
      if (arrive_at.size() > 0 && arrive_at[0] + posted_latency <= cycle) begin
        void'(arrive_at.pop_front());
        posted_done++;
        posted_done_out <= SEQ_W'(posted_done);
        done_edge[posted_done] = cycle + 1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // AR descriptors
  //--------------------------------------------------------------------------

  function automatic ar_c make_ar(input int id, input int addr, input int len, input int size,
                                  input logic [1:0] resp);
    ar_c a;
    int  aligned;
    a = new;
    a.id = id;
    a.addr = addr;
    a.len = len;
    a.size = size;
    a.resp = resp;
    aligned = addr & ~((1 << size) - 1);
    a.first = addr;
    a.last = aligned + (len + 1) * (1 << size) - 1;
    a.lines = (resp == AXI_OKAY) ? (a.last / LINE_BYTES - a.first / LINE_BYTES + 1) : 0;
    a.nonce = next_nonce++;
    a.state = new[a.last - a.first + 1];
    a.seq = new[a.last - a.first + 1];
    a.ro = new[a.last - a.first + 1];
    a.mrd_of = new[a.last - a.first + 1];
    foreach (a.state[i]) begin
      a.state[i]  = BYTE_WAIT;
      a.mrd_of[i] = -1;
    end
    return a;
  endfunction

  // A random INCR burst that stays inside one 4 KB page
  function automatic ar_c random_ar(input int max_size, input int max_len);
    int size;
    int len;
    int addr;
    int span;
    size = $urandom_range(max_size);
    len  = $urandom_range(max_len);
    span = (len + 1) << size;
    if (span > PAGE_BYTES) begin
      len  = (PAGE_BYTES >> size) - 1;
      span = PAGE_BYTES;
    end
    addr = $urandom_range(PAGE_BYTES - span);
    if ($urandom_range(3) == 0) addr = addr & ~((1 << size) - 1);
    return make_ar($urandom_range((1 << AXI_ID_W) - 1), addr, len, size, AXI_OKAY);
  endfunction

  initial begin
    forever begin
      ar_c a;
      @(posedge clk);
      if (plan.size() == 0) continue;
      a = plan.pop_front();
      ar_in_hand = 1'b1;
      if (!link_is_up && a.resp == AXI_OKAY) begin
        // refused while the link is down, as outbound reads answer it
        a.resp  = AXI_SLVERR;
        a.lines = 0;
      end
      while (!(rst_n && rdreq.space_avail >= (CPL_LINE_W + 1)'(a.lines))) @(posedge clk);
      if (!link_is_up && a.resp == AXI_OKAY) begin
        a.resp  = AXI_SLVERR;
        a.lines = 0;
      end
      a.base_line = int'(rdreq.space_base);
      rdreq.ar_valid <= 1'b1;
      rdreq.ar.id_low <= 8'(a.id);
      rdreq.ar.addr <= 12'(a.addr);
      rdreq.ar.len <= 8'(a.len);
      rdreq.ar.size <= 3'(a.size);
      rdreq.ar.resp <= a.resp;
      rdreq.ar.base_line <= CPL_LINE_W'(a.base_line);
      rdreq.ar.lines <= 8'(a.lines);
      do @(posedge clk); while (!rdreq.ar_ready);
      a.push_edge = cycle;
      a.index = all_ars.size();
      all_ars.push_back(a);
      pushed.push_back(a);
      if (!link_is_up) a.lenient = 1'b1;
      if (a.resp == AXI_OKAY) split_q.push_back(a);
      rdreq.ar_valid <= 1'b0;
      ar_in_hand = 1'b0;
      if (trace)
        $display(
            "edge %0d: AR %0d id %0d addr %h len %0d size %0d lines %0d base %0d",
            cycle,
            a.index,
            a.id,
            a.addr,
            a.len,
            a.size,
            a.lines,
            a.base_line
        );
    end
  end

  //--------------------------------------------------------------------------
  // MRd split and registration
  //--------------------------------------------------------------------------

  initial begin
    forever begin
      ar_c a;
      int  byte_at;
      @(posedge clk);
      if (split_q.size() == 0) continue;
      a = split_q.pop_front();
      byte_at = a.first;
      while (byte_at <= a.last) begin
        mrd_c m;
        int   stop;
        // split at the page and at naturally aligned MRRS blocks
        stop = ((byte_at / mrrs_bytes) + 1) * mrrs_bytes - 1;
        if (stop > a.last) stop = a.last;
        m = new;
        m.ar_index = a.index;
        m.first = byte_at;
        m.bytes = stop - byte_at + 1;
        m.line = (a.base_line + byte_at / LINE_BYTES - a.first / LINE_BYTES) & LINE_MASK;
        if (!link_is_up || a.lenient) break;
        rdreq.mrd_valid <= 1'b1;
        rdreq.mrd.line  <= CPL_LINE_W'(m.line);
        rdreq.mrd.addr  <= 12'(m.first);
        rdreq.mrd.bytes <= BYTE_COUNT_W'(m.bytes);
        do begin
          @(posedge clk);
          if (!link_is_up) break;
        end while (!rdreq.tag_valid);
        if (!link_is_up) break;
        m.tag = int'(rdreq.tag);
        m.reg_edge = cycle;
        m.index = mrds.size();
        check_tag_taken(m.tag, cycle);
        if (by_tag[m.tag] != null && !by_tag[m.tag].retired && !by_tag[m.tag].dead)
          fail($sformatf("tag %0d registered while outstanding", m.tag));
        by_tag[m.tag] = m;
        mrds.push_back(m);
        for (int b = m.first; b <= stop; b++) a.mrd_of[b-a.first] = m.index;
        send_q.push_back(m);
        if (trace)
          $display(
              "edge %0d: MRd %0d tag %0d first %h bytes %0d line %0d",
              cycle,
              m.index,
              m.tag,
              m.first,
              m.bytes,
              m.line
          );
        byte_at = stop + 1;
      end
      // one assignment a cycle: the next MRd may already be on the port
      rdreq.mrd_valid <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Transmit of MRds
  //--------------------------------------------------------------------------

  // One MRd sop at most every other cycle, each pulse assigned once in its cycle.
  initial begin
    forever begin
      mrd_c m;
      int   delay;
      bit   send;
      @(posedge clk);
      send = 1'b0;
      if (send_q.size() != 0) begin
        m = send_q[0];
        delay = (send_delay_max > 0) ? $urandom_range(send_delay_max) : 0;
        if (cycle >= m.reg_edge + delay && !(avoid_ticks && near_tick(cycle + 1))) begin
          void'(send_q.pop_front());
          send = link_is_up && !m.retired;
        end
      end
      if (!send) continue;
      rdreq.np_sent <= 1'b1;
      rdreq.np_sent_tag <= TAG_W'(m.tag);
      @(posedge clk);
      rdreq.np_sent <= 1'b0;
      if (drop_edge == cycle) continue;
      m.sent = 1'b1;
      m.sent_edge = cycle;
      plan_completions(m);
    end
  end

  //--------------------------------------------------------------------------
  // Completer
  //--------------------------------------------------------------------------

  function automatic cpl_c make_cpl(input mrd_c m, input int start, input int stop, input bit ro,
                                    input bit poison);
    cpl_c c;
    ptm_cpl_hdr_t h;
    ar_c a;
    int length_dw;
    int remaining;
    int dw_base;
    a = all_ars[m.ar_index];
    c = new;
    c.mrd = m;
    c.start = start;
    c.bytes = stop - start;
    c.final_cpl = (stop == m.first + m.bytes);
    c.ro = ro;
    c.length_ok = 1'b1;
    c.outcome = poison ? OUT_POISON : OUT_GOOD;
    c.log_class = poison ? ERR_POISONED : -1;
    remaining = m.first + m.bytes - start;
    dw_base = start & ~3;
    length_dw = (stop - dw_base + 3) / 4;
    h = '0;
    h.fmt = FMT_3DW_DATA;
    h.ep = poison;
    h.ro = ro;
    h.length = 10'(length_dw);
    h.completer_id = 16'hBEEF;
    h.status = CPL_SC;
    h.byte_count = 12'(remaining);
    h.requester_id = requester_id;
    h.tag = 8'(m.tag);
    h.lower_address = 7'(start);
    c.hdr = pack_cpl_hdr(h);
    for (int beat = 0; beat < beats_of(length_dw); beat++) begin
      logic [DATA_W-1:0] data;
      for (int lane = 0; lane < STRB_W; lane++) begin
        int addr;
        addr = dw_base + beat * LINE_BYTES + lane;
        if (addr >= start && addr < stop) data[lane*8+:8] = mem_byte(a.nonce, addr);
        else data[lane*8+:8] = 8'($urandom);
      end
      c.beats.push_back(data);
    end
    return c;
  endfunction

  // header-only completion with a status other than SC, for the bytes from start on
  function automatic cpl_c make_status_cpl(input mrd_c m, input int start, input bit ur);
    cpl_c c;
    ptm_cpl_hdr_t h;
    c = new;
    c.mrd = m;
    c.start = start;
    c.bytes = 0;
    c.final_cpl = 1'b0;
    c.length_ok = 1'b1;
    c.outcome = ur ? OUT_UR : OUT_CA;
    c.log_class = ERR_CPL_STATUS;
    h = '0;
    h.fmt = FMT_3DW;
    h.completer_id = 16'hBEEF;
    h.status = ur ? CPL_UR : (($urandom_range(1) == 0) ? CPL_CA : CPL_CRS);
    h.byte_count = 12'(m.first + m.bytes - start);
    h.requester_id = requester_id;
    h.tag = 8'(m.tag);
    h.lower_address = 7'(start);
    c.hdr = pack_cpl_hdr(h);
    c.beats.push_back('0);
    return c;
  endfunction

  // A broken copy of a good completion: malformed in one of the ways the rules list, or
  // unexpected by requester ID, tag range or type.
  function automatic cpl_c make_bad(input cpl_c good, input bit unexpected);
    cpl_c c;
    int   pick;
    int   length_dw;
    int   remaining;
    int   final_dws;
    c = new;
    c.mrd = good.mrd;
    c.start = good.start;
    c.bytes = 0;
    c.hdr = good.hdr;
    c.beats = good.beats;
    c.length_ok = 1'b1;
    c.outcome = unexpected ? OUT_UNEXPECTED : OUT_MALFORMED;
    c.log_class = unexpected ? ERR_UNEXPECTED_CPL : ERR_MALFORMED;
    length_dw = int'(hdr_length(good.hdr));
    remaining = good.mrd.first + good.mrd.bytes - good.start;
    final_dws = (good.start % 4 + remaining + 3) / 4;
    if (unexpected) begin
      pick = $urandom_range(2);
      case (pick)
        0: c.hdr[H_CPL_REQ_ID_LSB+:16] = requester_id ^ 16'h0008;
        1: c.hdr[H_CPL_TAG_LSB+5+:3] = 3'($urandom_range(1, 7));
        default: c.hdr[H_TYPE_LSB+:5] = TYPE_CPL_LOCK;
      endcase
    end else begin
      pick = $urandom_range(5);
      // a Length one off that still makes a legal completion is traded for a bad address
      if (pick == 2 && length_dw + 1 == final_dws) pick = 0;
      if (pick == 3 && (length_dw == 1 || (good.start / 4 + length_dw - 1) % 16 == 0)) pick = 0;
      case (pick)
        0: c.hdr[H_LOWER_ADDR_LSB+:7] = c.hdr[H_LOWER_ADDR_LSB+:7] ^ 7'h04;
        1: c.hdr[H_BYTE_COUNT_LSB+:12] = c.hdr[H_BYTE_COUNT_LSB+:12] + 12'd4;
        2: begin
          // one DW more: a final one overruns, an earlier one ends off the 64-byte grid
          c.hdr[H_LEN_LSB+:10] = 10'(length_dw + 1);
          if (beats_of(length_dw + 1) > c.beats.size()) c.beats.push_back('1);
        end
        3: begin
          c.hdr[H_LEN_LSB+:10] = 10'(length_dw - 1);
          if (beats_of(length_dw - 1) < c.beats.size()) void'(c.beats.pop_back());
        end
        4: begin
          // SC without payload
          c.hdr[H_FMT_LSB+:3] = FMT_3DW;
          c.hdr[H_LEN_LSB+:10] = '0;
          c.beats = {};
          c.beats.push_back('0);
        end
        default: begin
          // beats that do not match Length
          c.length_ok = 1'b0;
          if (c.beats.size() > 1 && $urandom_range(1) == 0) void'(c.beats.pop_back());
          else c.beats.push_back('1);
        end
      endcase
    end
    return c;
  endfunction

  // Completions of one MRd in address order, split at RCB-aligned addresses, with the
  // faults of the test mixed in. The completer's latency runs from the MRd's sop.
  function automatic void plan_completions(input mrd_c m);
    int start;
    int stop;
    int m_end;
    longint ready;
    bit ended;
    m_end = m.first + m.bytes;
    start = m.first;
    ready = m.sent_edge + $urandom_range(latency_max, latency_min);
    ended = 1'b0;
    if (withhold_permille > 0 && $urandom_range(999) < withhold_permille) begin
      m.withheld = 1'b1;
      m.withhold_from = $urandom_range(1) ? m.first : m.first + $urandom_range(m.bytes - 1);
      m.timeout_edge = tick_after(tick_after(m.sent_edge));
    end
    while (start < m_end && !ended) begin
      cpl_c c;
      bit   ro;
      stop = ((start / rcb_bytes) + $urandom_range(max_blocks, 1)) * rcb_bytes;
      if (stop > m_end) stop = m_end;
      if (m.withheld && stop > m.withhold_from) begin
        m.withhold_from = start;
        break;
      end
      ro = ($urandom_range(999) < ro_permille);
      if ($urandom_range(999) < status_permille) begin
        c = make_status_cpl(m, start, $urandom_range(1));
        ended = 1'b1;
      end else begin
        c = make_cpl(m, start, stop, ro, $urandom_range(999) < poison_permille);
      end
      if ((c.outcome == OUT_GOOD || c.outcome == OUT_POISON) && $urandom_range(
              999
          ) < malformed_permille) begin
        cpl_c bad;
        bad = make_bad(c, 1'b0);
        bad.ready_edge = ready;
        pool.push_back(bad);
      end
      if ($urandom_range(999) < unexpected_permille) begin
        cpl_c bad;
        bad = make_bad(c, 1'b1);
        bad.ready_edge = ready;
        pool.push_back(bad);
      end
      c.ready_edge = ready;
      pool.push_back(c);
      if (!oldest_first) ready = ready + $urandom_range(6);
      start = stop;
    end
    // a late completion that must meet the quarantine, never the request
    if (send_late && m.withheld && m.withhold_from < m_end && timeout_period > 0) begin
      cpl_c late;
      late = make_cpl(m, m.withhold_from, m_end, 1'b0, 1'b0);
      late.outcome = OUT_UNEXPECTED;
      late.log_class = ERR_UNEXPECTED_CPL;
      late.ready_edge = m.timeout_edge + timeout_period / 2;
      late.deadline = m.timeout_edge + timeout_period - 2 * FUZZ - 20;
      pool.push_back(late);
    end
  endfunction

  //--------------------------------------------------------------------------
  // Completion delivery
  //--------------------------------------------------------------------------

  int expect_count[CNT_NUM];
  int seen_count[CNT_NUM];
  bit expect_error[ERR_NUM];
  bit seen_error[ERR_NUM];
  cpl_c log_q[$];
  int delivered;
  int dropped_in_flight;

  // The next completion: the oldest ready one, or a random ready one, keeping each request's
  // own completions in order.
  function automatic int pick_cpl();
    int ready [$];
    bit behind[int];
    foreach (pool[i]) begin
      int key;
      key = pool[i].mrd.index;
      if (!behind.exists(key) && pool[i].ready_edge <= cycle) ready.push_back(i);
      behind[key] = 1'b1;
      if (oldest_first && ready.size() > 0) break;
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  // bookkeeping at the edge that samples the completion's last beat
  task automatic accept_cpl(input cpl_c c);
    mrd_c m;
    ar_c  a;
    m = c.mrd;
    a = all_ars[m.ar_index];
    delivered++;
    if (c.outcome == OUT_UNEXPECTED || c.outcome == OUT_MALFORMED) begin
      if (c.outcome == OUT_UNEXPECTED) expect_count[CNT_UNEXPECTED_CPL]++;
      else expect_count[CNT_MALFORMED]++;
      expect_error[c.log_class] = 1'b1;
      log_q.push_back(c);
      return;
    end
    if (c.outcome == OUT_UR || c.outcome == OUT_CA) begin
      expect_count[(c.outcome==OUT_UR)?CNT_RX_UR : CNT_RX_CA]++;
      expect_error[ERR_CPL_STATUS] = 1'b1;
      log_q.push_back(c);
      for (int b = c.start; b < m.first + m.bytes; b++)
      a.state[b-a.first] = (c.outcome == OUT_UR) ? BYTE_UR : BYTE_CA;
      m.retired = 1'b1;
      free_tag(m.tag, cycle, 0);
      return;
    end
    if (c.outcome == OUT_POISON) begin
      expect_count[CNT_POISONED]++;
      expect_error[ERR_POISONED] = 1'b1;
      log_q.push_back(c);
    end
    for (int b = c.start; b < c.start + c.bytes; b++) begin
      a.state[b-a.first] = (c.outcome == OUT_POISON) ? BYTE_POISON : BYTE_GOOD;
      a.seq[b-a.first] = c.seq;
      a.ro[b-a.first] = c.ro;
    end
    if (c.final_cpl) begin
      m.retired = 1'b1;
      free_tag(m.tag, cycle, 0);
    end
  endtask

  // Beats go out back to back: the next completion starts at the edge that took the last
  // beat of the one before.
  initial begin
    forever begin
      int   pick;
      cpl_c c;
      bit   aborted;
      pick = (link_is_up && rst_n) ? pick_cpl() : -1;
      if (pick < 0) begin
        rxc.valid <= 1'b0;
        rxc.sop   <= 1'b0;
        rxc.eop   <= 1'b0;
        @(posedge clk);
        continue;
      end
      c = pool[pick];
      pool.delete(pick);
      if (c.mrd.dead) continue;
      if (c.deadline != 0 && cycle > c.deadline) continue;
      cpl_in_hand = 1'b1;
      aborted = 1'b0;
      c.seq = posted_arrived;
      foreach (c.beats[beat]) begin
        while (beat > 0 && $urandom_range(
            999
        ) < rx_gap_permille) begin
          rxc.valid <= 1'b0;
          @(posedge clk);
        end
        if (!link_is_up) begin
          aborted = 1'b1;
          break;
        end
        rxc.valid <= 1'b1;
        rxc.sop <= (beat == 0);
        rxc.eop <= (beat == c.beats.size() - 1);
        rxc.hdr <= (beat == 0) ? c.hdr : 'x;
        rxc.posted_seq <= (beat == 0) ? SEQ_W'(c.seq) : 'x;
        rxc.length_ok <= (beat == c.beats.size() - 1) ? c.length_ok : 1'bx;
        rxc.data <= c.beats[beat];
        @(posedge clk);
        if (drop_edge == cycle) begin
          aborted = 1'b1;
          break;
        end
      end
      cpl_in_hand = 1'b0;
      if (aborted) begin
        dropped_in_flight++;
        continue;
      end
      if (trace)
        $display(
            "edge %0d: completion tag %0d at %h bytes %0d outcome %s seq %0d",
            cycle,
            c.mrd.tag,
            c.start,
            c.bytes,
            c.outcome.name(),
            c.seq
        );
      accept_cpl(c);
      if (rx_gap_permille > 0 && $urandom_range(999) < rx_gap_permille) begin
        rxc.valid <= 1'b0;
        wait_cycles(1);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Timeouts
  //--------------------------------------------------------------------------

  // A withheld request times out at the second tick after its MRd left. Its tag is then
  // quarantined and returns at the next tick.
  initial begin
    forever begin
      @(posedge clk);
      foreach (mrds[i]) begin
        mrd_c m;
        m = mrds[i];
        if (!m.withheld || !m.sent || m.retired || m.dead || timeout_period == 0) continue;
        if (cycle < m.timeout_edge) continue;
        m.retired = 1'b1;
        quarantined[m.tag] = 1'b1;
        expect_count[CNT_CPL_TIMEOUT]++;
        expect_error[ERR_CPL_TIMEOUT] = 1'b1;
        free_tag(m.tag, m.timeout_edge + timeout_period, FUZZ);
        if (trace) $display("edge %0d: tag %0d timed out", cycle, m.tag);
      end
      for (int t = 0; t < TAGS; t++) begin
        if (quarantined[t]) begin
          foreach (free_q[i]) begin
            if (free_q[i].tag == t && free_q[i].ret + FUZZ < cycle) quarantined[t] = 1'b0;
          end
        end
      end
    end
  end

  // everything outstanding or quarantined returns at the drop
  function automatic void link_dropped(input longint at);
    int order_tags[$];
    foreach (mrds[i]) begin
      mrd_c m;
      m = mrds[i];
      if (!m.retired && !m.dead) begin
        m.dead = 1'b1;
        order_tags.push_back(m.tag);
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      if (quarantined[t]) begin
        foreach (free_q[i]) if (free_q[i].tag == t) free_q[i].ret = at;
        quarantined[t] = 1'b0;
      end
    end
    order_tags.sort();
    foreach (order_tags[i]) free_tag(order_tags[i], at, FUZZ);
    foreach (all_ars[i]) if (all_ars[i].beat <= all_ars[i].len) all_ars[i].lenient = 1'b1;
    split_q = {};
    send_q = {};
    pool = {};
  endfunction

  //--------------------------------------------------------------------------
  // R
  //--------------------------------------------------------------------------

  int r_beats;
  longint first_r_edge;
  longint last_r_edge;
  longint first_valid_edge;
  longint last_eop_edge;
  bit hold_pending;
  logic [AXI_ID_W+DATA_W+3-1:0] hold_payload;

  initial begin
    forever begin
      @(posedge clk);
      rready <= rst_n && ($urandom_range(999) < rready_permille);
    end
  end

  function automatic int worst(input int a, input int b);
    // DECERR above SLVERR above OKAY
    if (a == AXI_DECERR || b == AXI_DECERR) return AXI_DECERR;
    if (a == AXI_SLVERR || b == AXI_SLVERR) return AXI_SLVERR;
    return AXI_OKAY;
  endfunction

  task automatic check_beat(input longint at);
    ar_c a;
    int  beat_addr;
    int  beat_end;
    int  aligned;
    int  want;
    bit  any_undelivered;
    bit  all_good;
    if (pushed.size() == 0) begin
      fail("R beat with no AR descriptor");
      return;
    end
    a = pushed[0];
    if (rid != AXI_ID_W'(a.id))
      fail($sformatf("AR %0d beat %0d rid %0d, expected %0d", a.index, a.beat, rid, a.id));
    if (rlast != (a.beat == a.len))
      fail($sformatf("AR %0d beat %0d of %0d with rlast %0b", a.index, a.beat, a.len, rlast));
    if (a.resp != AXI_OKAY) begin
      if (rresp != a.resp)
        fail($sformatf(
             "error AR %0d beat %0d rresp %0d, expected %0d", a.index, a.beat, rresp, a.resp));
      if (rdata != '0) fail($sformatf("error AR %0d beat %0d data not 0", a.index, a.beat));
    end else begin
      aligned = a.addr & ~((1 << a.size) - 1);
      beat_addr = (a.beat == 0) ? a.addr : aligned + a.beat * (1 << a.size);
      beat_end = (beat_addr & ~((1 << a.size) - 1)) + (1 << a.size);
      want = AXI_OKAY;
      any_undelivered = 1'b0;
      all_good = 1'b1;
      for (int b = beat_addr; b < beat_end; b++) begin
        int i;
        i = b - a.first;
        case (a.state[i])
          BYTE_GOOD: ;
          BYTE_POISON: begin
            want = worst(want, AXI_SLVERR);
            all_good = 1'b0;
          end
          BYTE_UR: begin
            want = worst(want, AXI_DECERR);
            all_good = 1'b0;
          end
          BYTE_CA: begin
            want = worst(want, AXI_SLVERR);
            all_good = 1'b0;
          end
          default: begin
            mrd_c m;
            all_good = 1'b0;
            any_undelivered = 1'b1;
            want = worst(want, AXI_SLVERR);
            m = (a.mrd_of[i] >= 0) ? mrds[a.mrd_of[i]] : null;
            if (!a.lenient) begin
              if (m == null || !m.withheld || b < m.withhold_from)
                fail($sformatf("AR %0d beat %0d at %h returned before its data", a.index, a.beat, b
                     ));
              else if (at < m.timeout_edge - FUZZ)
                fail($sformatf(
                     "AR %0d beat %0d at %h timed out at %0d, before %0d",
                     a.index,
                     a.beat,
                     b,
                     at,
                     m.timeout_edge
                     ));
            end
          end
        endcase
      end
      if (a.lenient && all_good && rresp == AXI_SLVERR) want = AXI_SLVERR;
      if (rresp != 2'(want))
        fail($sformatf(
             "AR %0d beat %0d at %h rresp %0d, expected %0d%s",
             a.index,
             a.beat,
             beat_addr,
             rresp,
             want,
             any_undelivered ? " (no data)" : ""
             ));
      else if (rresp == AXI_OKAY) begin
        for (int b = beat_addr; b < beat_end; b++) begin
          int i;
          i = b - a.first;
          if (rdata[(b%LINE_BYTES)*8+:8] != mem_byte(a.nonce, b)) begin
            fail($sformatf(
                 "AR %0d beat %0d byte %h is %h, expected %h",
                 a.index,
                 a.beat,
                 b,
                 rdata[(b%LINE_BYTES)*8+:8],
                 mem_byte(
                     a.nonce, b
                 )
                 ));
            break;
          end
          // a completion without RO waits for every posted write delivered before it
          if (!a.ro[i] && !(done_edge.exists(a.seq[i]) && done_edge[a.seq[i]] < at)) begin
            fail($sformatf(
                 "AR %0d byte %h returned before posted_done reached %0d", a.index, b, a.seq[i]));
            break;
          end
        end
      end
    end
    a.beat++;
    if (a.beat > a.len) begin
      void'(pushed.pop_front());
      ars_done++;
    end
  endtask

  always @(posedge clk) if (rxc.valid && rxc.eop) last_eop_edge <= cycle;

  initial begin
    first_r_edge = -1;
    first_valid_edge = -1;
    hold_pending = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (hold_pending && !(rvalid && {rid, rdata, rresp, rlast} == hold_payload))
        fail("R beat changed or withdrawn before rready");
      if (rvalid && first_valid_edge < 0) first_valid_edge = cycle;
      if (rvalid && rready) begin
        r_beats++;
        if (first_r_edge < 0) first_r_edge = cycle;
        last_r_edge = cycle;
        check_beat(cycle);
      end
      hold_pending = rvalid && !rready;
      hold_payload = {rid, rdata, rresp, rlast};
    end
  end

  //--------------------------------------------------------------------------
  // Events
  //--------------------------------------------------------------------------

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      for (int n = 0; n < CNT_NUM; n++) if (ev.count[n]) seen_count[n]++;
      for (int c = 0; c < ERR_NUM; c++) if (ev.error[c]) seen_error[c] = 1'b1;
      if (ev.log_valid) begin
        if (log_q.size() == 0) begin
          fail($sformatf("log offer of class %0d with no logged completion", ev.log_class));
        end else begin
          cpl_c c;
          c = log_q.pop_front();
          if (int'(ev.log_class) != c.log_class || ev.log_hdr != c.hdr)
            fail($sformatf(
                 "log offer class %0d hdr %h, expected class %0d hdr %h",
                 ev.log_class,
                 ev.log_hdr,
                 c.log_class,
                 c.hdr
                 ));
        end
      end
    end
  end

  localparam int CHECKED_COUNTS[6] = '{
      CNT_RX_UR,
      CNT_RX_CA,
      CNT_MALFORMED,
      CNT_UNEXPECTED_CPL,
      CNT_CPL_TIMEOUT,
      CNT_POISONED
  };

  function automatic string count_name(input int n);
    ptm_axb_cnt_e e;
    e = ptm_axb_cnt_e'(n);
    return e.name();
  endfunction

  function automatic string error_name(input int n);
    ptm_axb_err_e e;
    e = ptm_axb_err_e'(n);
    return e.name();
  endfunction

  task automatic compare_events();
    foreach (CHECKED_COUNTS[k]) begin
      int n;
      n = CHECKED_COUNTS[k];
      if (seen_count[n] != expect_count[n])
        fail(
            $sformatf(
            "counter %s got %0d events, expected %0d", count_name(n), seen_count[n], expect_count[n]
            ));
    end
    for (int n = 0; n < CNT_NUM; n++) begin
      bit checked;
      checked = 1'b0;
      foreach (CHECKED_COUNTS[k]) if (CHECKED_COUNTS[k] == n) checked = 1'b1;
      if (!checked && seen_count[n] != 0)
        fail($sformatf(
             "counter %s got %0d events from completion receive", count_name(n), seen_count[n]));
    end
    for (int c = 0; c < ERR_NUM; c++) begin
      if (seen_error[c] != expect_error[c])
        fail(
            $sformatf(
            "error class %s raised %0b, expected %0b", error_name(c), seen_error[c], expect_error[c]
            ));
    end
    if (log_q.size() != 0) fail($sformatf("%0d logged completions never offered", log_q.size()));
  endtask

  //--------------------------------------------------------------------------
  // Test steps
  //--------------------------------------------------------------------------

  task automatic defaults();
    mrrs_bytes = 256;
    rcb_bytes = 64;
    max_blocks = 2;
    latency_min = 10;
    latency_max = 40;
    send_delay_max = 3;
    rx_gap_permille = 100;
    rready_permille = 1000;
    poison_permille = 0;
    status_permille = 0;
    malformed_permille = 0;
    unexpected_permille = 0;
    withhold_permille = 0;
    ro_permille = 0;
    posted_traffic = 1'b0;
    posted_latency = 40;
    oldest_first = 1'b0;
    avoid_ticks = 1'b0;
    send_late = 1'b0;
    requester_id = 16'h0100;
    timeout_period = '0;
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while ((plan.size() != 0 || pushed.size() != 0 || pool.size() != 0 || ar_in_hand
            || cpl_in_hand) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf(
           "traffic did not finish: %0d ARs to push, %0d to return, %0d completions",
           plan.size(),
           pushed.size(),
           pool.size()
           ));
    wait_cycles(10);
  endtask

  task automatic run_random(input int count, input int max_size, input int max_len);
    repeat (count) plan.push_back(random_ar(max_size, max_len));
    wait_idle(200000);
  endtask

  // status at rest
  task automatic check_rest(input int quarantine);
    int outstanding;
    outstanding = 0;
    foreach (mrds[i]) if (!mrds[i].retired && !mrds[i].dead) outstanding++;
    if (int'(status.tags_outstanding) != outstanding)
      fail($sformatf("tags_outstanding %0d, expected %0d", status.tags_outstanding, outstanding));
    if (int'(status.tags_quarantined) != quarantine)
      fail($sformatf("tags_quarantined %0d, expected %0d", status.tags_quarantined, quarantine));
    if (status.cpl_lines != '0) fail($sformatf("cpl_lines %0d at rest", status.cpl_lines));
    if (int'(rdreq.space_avail) != CPL_LINES)
      fail($sformatf("space_avail %0d at rest", rdreq.space_avail));
  endtask

  task automatic test_basic();
    for (int k = 0; k < 24; k++)
      plan.push_back(make_ar(k % 4, (k * 256) % PAGE_BYTES, 7, 5, AXI_OKAY));
    wait_idle(20000);
    check_rest(0);
  endtask

  task automatic test_narrow();
    mrrs_bytes = 128;
    run_random(150, 5, 15);
    check_rest(0);
  endtask

  task automatic test_split();
    for (int round = 0; round < 4; round++) begin
      mrrs_bytes = 128 << (round % 3);
      rcb_bytes  = (round % 2 == 0) ? 64 : 128;
      max_blocks = 1 + round;
      run_random(60, 5, 31);
    end
    check_rest(0);
  endtask

  task automatic test_gate();
    posted_traffic = 1'b1;
    posted_latency = 60;
    ro_permille = 300;
    run_random(120, 5, 15);
    posted_traffic = 1'b0;
    check_rest(0);
  endtask

  task automatic test_errors();
    poison_permille = 80;
    status_permille = 60;
    malformed_permille = 120;
    unexpected_permille = 80;
    run_random(150, 5, 15);
    check_rest(0);
  endtask

  // unexpected completions that no request waits for: a free tag, a tag above 31, another
  // requester ID, CplLk, all while the unit is idle
  task automatic test_unexpected();
    cpl_c c;
    mrd_c m;
    ptm_cpl_hdr_t h;
    m = new;
    m.index = -1;
    m.tag = 5;
    m.ar_index = 0;
    plan.push_back(make_ar(1, 64, 0, 5, AXI_OKAY));
    wait_idle(5000);
    for (int k = 0; k < 4; k++) begin
      h = '0;
      h.fmt = FMT_3DW_DATA;
      h.length = 10'd8;
      h.status = CPL_SC;
      h.byte_count = 12'd32;
      h.requester_id = (k == 2) ? requester_id ^ 16'h1 : requester_id;
      h.tag = (k == 1) ? 8'd37 : 8'(5 + k);
      c = new;
      c.mrd = m;
      c.hdr = pack_cpl_hdr(h);
      if (k == 3) c.hdr[H_TYPE_LSB+:5] = TYPE_CPL_LOCK;
      c.beats.push_back({8{32'hDEAD_BEEF}});
      c.length_ok = 1'b1;
      c.outcome = OUT_UNEXPECTED;
      c.log_class = ERR_UNEXPECTED_CPL;
      c.ready_edge = cycle;
      pool.push_back(c);
      wait_idle(1000);
    end
    plan.push_back(make_ar(2, 96, 1, 5, AXI_OKAY));
    wait_idle(5000);
    check_rest(0);
  endtask

  task automatic test_timeout();
    write_timeout(24'd300);
    avoid_ticks = 1'b1;
    send_late = 1'b1;
    withhold_permille = 300;
    latency_max = 30;
    run_random(60, 5, 15);
    withhold_permille = 0;
    // quarantine runs out one period after each timeout
    wait_cycles(800);
    run_random(40, 5, 15);
    check_rest(0);
  endtask

  // CPL_TIMEOUT written to 0 returns quarantined tags at once and stops the ticks
  task automatic test_timeout_off();
    write_timeout(24'd200);
    avoid_ticks = 1'b1;
    withhold_permille = 1000;
    latency_max = 20;
    for (int k = 0; k < 6; k++) plan.push_back(make_ar(k, k * 128, 1, 5, AXI_OKAY));
    wait_idle(5000);
    withhold_permille = 0;
    if (int'(status.tags_quarantined) == 0) fail("no tag in quarantine after the timeouts");
    write_timeout('0);
    avoid_ticks = 1'b0;
    wait_cycles(5);
    check_rest(0);
    run_random(40, 5, 7);
    check_rest(0);
  endtask

  task automatic test_link_drop();
    write_timeout(24'd400);
    avoid_ticks = 1'b1;
    for (int round = 0; round < 3; round++) begin
      withhold_permille = (round == 1) ? 300 : 0;
      posted_traffic = (round == 2);
      repeat (60) plan.push_back(random_ar(5, 15));
      wait_cycles(200 + $urandom_range(300));
      set_link(1'b0);
      wait_cycles(20 + $urandom_range(40));
      set_link(1'b1);
      wait_idle(100000);
      posted_traffic = 1'b0;
    end
    withhold_permille = 0;
    run_random(40, 5, 15);
    check_rest(0);
  endtask

  task automatic test_error_ar();
    for (int k = 0; k < 60; k++) begin
      if (k % 3 == 1)
        plan.push_back(make_ar(k % 8, k * 16, k % 5, 5 - (k % 3), (k % 2) ? AXI_SLVERR : AXI_DECERR
                       ));
      else plan.push_back(random_ar(5, 7));
    end
    wait_idle(50000);
    check_rest(0);
  endtask

  task automatic test_backpressure();
    rready_permille = 300;
    rx_gap_permille = 0;
    latency_min = 0;
    latency_max = 5;
    run_random(120, 5, 15);
    check_rest(0);
  endtask

  // 256-byte bursts, MRRS 256, 64-byte completions back to back after 100 cycles
  task automatic test_throughput();
    int  count;
    real rate;
    count = 160;
    mrrs_bytes = 256;
    rcb_bytes = 64;
    max_blocks = 1;
    latency_min = 100;
    latency_max = 100;
    send_delay_max = 0;
    rx_gap_permille = 0;
    oldest_first = 1'b1;
    for (int k = 0; k < count; k++)
      plan.push_back(make_ar(k % 16, (k * 256) % PAGE_BYTES, 7, 5, AXI_OKAY));
    wait_idle(50000);
    rate = real'(r_beats) / real'(last_r_edge - first_r_edge + 1);
    $display("throughput: %0d R beats in %0d cycles, %0.3f a cycle", r_beats,
             last_r_edge - first_r_edge + 1, rate);
    if (rate < 0.95) fail($sformatf("R rate %0.3f below 0.95", rate));
    check_rest(0);
  endtask

  // final completion beat to RVALID, one line and eight lines, with idle queues
  task automatic test_latency();
    longint eop_edge;
    rx_gap_permille = 0;
    send_delay_max = 0;
    latency_min = 5;
    latency_max = 5;
    for (int k = 0; k < 4; k++) begin
      first_valid_edge = -1;
      plan.push_back(make_ar(k, 256 * k + 32 * (k % 2), (k < 2) ? 0 : 7, 5, AXI_OKAY));
      max_blocks = 8;
      rcb_bytes  = 256;
      wait_idle(2000);
      eop_edge = last_eop_edge;
      if (first_valid_edge - eop_edge > 3)
        fail($sformatf("eop at edge %0d, RVALID first sampled at %0d", eop_edge, first_valid_edge));
      $display("latency: eop at %0d, RVALID at %0d", eop_edge, first_valid_edge);
    end
    check_rest(0);
  endtask

  task automatic test_random();
    poison_permille = 30;
    status_permille = 20;
    malformed_permille = 40;
    unexpected_permille = 30;
    ro_permille = 200;
    posted_traffic = 1'b1;
    rready_permille = 700;
    for (int round = 0; round < 3; round++) begin
      mrrs_bytes = 128 << $urandom_range(2);
      rcb_bytes  = 64 << $urandom_range(1);
      max_blocks = $urandom_range(3, 1);
      run_random(80, 5, 31);
    end
    posted_traffic = 1'b0;
    check_rest(0);
  endtask

  //--------------------------------------------------------------------------
  // Run
  //--------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("VARIANT=%d", variant)) variant = 0;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = test_name;
    trace = $test$plusargs("TRACE");
    process::self().srandom(seed + 1000 * variant);
    defaults();
    next_nonce = 1;
    drop_edge  = -1;
    rise_edge  = -1;
    link_is_up = 1'b0;
    for (int t = 0; t < TAGS; t++) free_tag(t, -10, 0);

    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    tick_base = cycle;
    @(negedge clk);
    cfg.link_up = 1'b1;
    link_is_up = 1'b1;
    cfg.requester_id = requester_id;
    wait_cycles(2);

    case (case_name)
      "basic": test_basic();
      "narrow": test_narrow();
      "split": test_split();
      "gate": test_gate();
      "errors": test_errors();
      "unexpected": test_unexpected();
      "timeout": test_timeout();
      "timeout_off": test_timeout_off();
      "link_drop": test_link_drop();
      "error_ar": test_error_ar();
      "backpressure": test_backpressure();
      "throughput": test_throughput();
      "latency": test_latency();
      "random": test_random();
      default: fail($sformatf("unknown test case %s", case_name));
    endcase

    wait_cycles(10);
    compare_events();
    $display("axb_cpl_rx %s: %0d ARs returned, %0d MRds, %0d completions, %0d R beats", test_name,
             ars_done, mrds.size(), delivered, r_beats);
    $display("events: %0d unexpected, %0d malformed, %0d UR, %0d CA, %0d poisoned, %0d timeouts",
             seen_count[CNT_UNEXPECTED_CPL], seen_count[CNT_MALFORMED], seen_count[CNT_RX_UR],
             seen_count[CNT_RX_CA], seen_count[CNT_POISONED], seen_count[CNT_CPL_TIMEOUT]);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    wait (cycle == 64'd2_000_000);
    $error("time limit");
    $finish;
  end

endmodule
