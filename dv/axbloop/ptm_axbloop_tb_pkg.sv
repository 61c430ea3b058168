// Looped bridge bench: address map, memory images, write records and the ordering checks
package ptm_axbloop_tb_pkg;
  import ptm_axb_pkg::*;

  localparam int SIDES = 2;
  localparam int AGENTS_PER_SIDE = 4;
  localparam int AGENTS = SIDES * AGENTS_PER_SIDE;
  localparam int ID_W = 6;
  localparam int WIN_LOG2 = 20;
  localparam int REGION_BYTES = 16384;
  localparam int REGION_DWS = REGION_BYTES / 4;
  localparam int LOCS = WINDOWS * REGION_DWS;
  localparam int HIST_DEPTH = 24;
  localparam int MAX_WRITE_DWS = 1024;
  localparam longint NEVER = -64'sd1000;

  typedef logic [DATA_W-1:0] line_t;
  typedef logic [STRB_W-1:0] strb_t;

  // run settings
  int seed = 1;
  int rtt = 100;
  bit trace = 1'b0;
  longint cycle = 0;
  longint progress_cycle = 0;
  int error_count = 0;

  function automatic void fail(string message);
    error_count++;
    $error("%s", message);
    if (error_count >= 50) $fatal(1, "stopping after %0d errors", error_count);
  endfunction

  function automatic void note_progress();
    progress_cycle = cycle;
  endfunction

  // xorshift, so that every simulator draws the same numbers for a seed
  class loop_rng;
    bit [63:0] state;

    function new(longint salt);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'h0000_0100_0000_01B3) ^ 64'(salt);
      if (state == '0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(int n);
      if (n <= 1) return 0;
      return int'(next() % 64'(n));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int pct);
      return below(100) < pct;
    endfunction
  endclass

  // ------------------------------------------------------------------------------------------
  // address map, the same on both bridges: outbound window n of one side lands in inbound
  // window n of the other

  function automatic logic [AXI_ADDR_W-1:0] ow_axi_base(int n);
    case (n)
      0: return 48'h0000_4000_0000;
      1: return 48'h0000_4100_0000;
      2: return 48'h0001_4200_0000;
      default: return 48'h0A00_4300_0000;
    endcase
  endfunction

  function automatic logic [PCIE_ADDR_W-1:0] pcie_base(int n);
    case (n)
      0: return 64'h0000_0000_8000_0000;
      1: return 64'h0000_0003_0010_0000;
      2: return 64'h0000_0000_9020_0000;
      default: return 64'h0000_0123_4560_0000;
    endcase
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] iw_axi_base(int n);
    case (n)
      0: return 48'h0000_2000_0000;
      1: return 48'h0000_2400_0000;
      2: return 48'h0002_2800_0000;
      default: return 48'h0B00_2C00_0000;
    endcase
  endfunction

  function automatic int window_of_memory_addr(logic [AXI_ADDR_W-1:0] addr);
    for (int n = 0; n < WINDOWS; n++) begin
      if (addr[AXI_ADDR_W-1:WIN_LOG2] == iw_axi_base(n) [AXI_ADDR_W-1:WIN_LOG2]) return n;
    end
    return -1;
  endfunction

  // location of a DW in a memory image, or -1 outside the windows' regions
  function automatic int memory_loc(logic [AXI_ADDR_W-1:0] addr);
    int window = window_of_memory_addr(addr);
    int offset = int'(addr[WIN_LOG2-1:0]);
    if (window < 0 || offset >= REGION_BYTES) return -1;
    return window * REGION_DWS + offset / 4;
  endfunction

  // every DW holds the ID of the write that put it there and a check of that ID and its place
  function automatic logic [31:0] dw_value(int uid, int loc);
    logic [7:0] check;
    check = 8'(loc) ^ 8'(loc >> 8) ^ 8'(uid) ^ 8'(uid >> 8) ^ 8'hA5;
    return {24'(uid), check};
  endfunction

  // ------------------------------------------------------------------------------------------
  // link state as the masters and memories need it

  bit link_is_up = 1'b0;
  int link_downs = 0;
  longint down_cycle = NEVER;
  longint up_cycle = NEVER;
  bit enabled[SIDES];
  bit window_ro[SIDES][WINDOWS];

  // ------------------------------------------------------------------------------------------
  // writes, memory images and what each agent knows

  class write_rec;
    int uid;
    int agent;
    int mem;
    int first_loc;
    bit [MAX_WRITE_DWS-1:0] mask;
    int expected;
    int committed;
    int log_index = -1;
    bit failed;
    bit lost;
    bit local_write;
    longint accept_cycle = -1;
    int known[SIDES][AGENTS];
  endclass

  typedef struct packed {
    int uid;
    int seq;
  } version_t;

  write_rec writes[$];
  logic [31:0] mem_value[SIDES][LOCS];
  version_t history[SIDES][LOCS][$];
  int commit_seq[SIDES];
  int known[AGENTS][SIDES][AGENTS];
  int log_count[AGENTS];

  // figures
  longint ordering_checks = 0;
  longint dws_checked = 0;
  longint dws_committed = 0;

  function automatic int side_of(int agent);
    return agent / AGENTS_PER_SIDE;
  endfunction

  function automatic void reset_images();
    write_rec initial_image = new();
    writes.delete();
    initial_image.uid   = 0;
    initial_image.agent = 0;
    initial_image.mem   = -1;
    writes.push_back(initial_image);
    for (int m = 0; m < SIDES; m++) begin
      commit_seq[m] = 0;
      for (int loc = 0; loc < LOCS; loc++) begin
        mem_value[m][loc] = dw_value(0, loc);
        history[m][loc].delete();
      end
    end
    for (int a = 0; a < AGENTS; a++) begin
      log_count[a] = 0;
      for (int m = 0; m < SIDES; m++) for (int j = 0; j < AGENTS; j++) known[a][m][j] = 0;
    end
  endfunction

  function automatic bit covers(write_rec w, int loc);
    int index = loc - w.first_loc;
    return index >= 0 && index < MAX_WRITE_DWS && w.mask[index];
  endfunction

  // A write is registered when its agent issues it, with what the agent knows at that moment.
  function automatic int new_write(int agent, int mem, int first_loc, bit [MAX_WRITE_DWS-1:0] mask);
    write_rec w = new();
    w.uid = writes.size();
    w.agent = agent;
    w.mem = mem;
    w.first_loc = first_loc;
    w.mask = mask;
    w.known = known[agent];
    for (int i = 0; i < MAX_WRITE_DWS; i++) begin
      if (mask[i]) begin
        version_t v;
        v.uid = w.uid;
        v.seq = -1;
        w.expected++;
        history[mem][first_loc+i].push_back(v);
        if (history[mem][first_loc+i].size() > HIST_DEPTH)
          void'(history[mem][first_loc+i].pop_front());
      end
    end
    writes.push_back(w);
    if (w.uid >= (1 << 24)) $fatal(1, "more writes than a DW can name");
    return w.uid;
  endfunction

  // B seen by the agent: the write joins its log, or never lands after an error
  function automatic void write_answered(int uid, logic [1:0] resp);
    write_rec w = writes[uid];
    if (resp != AXI_OKAY) begin
      w.failed = 1'b1;
      return;
    end
    if (!link_is_up || (up_cycle > down_cycle && w.accept_cycle >= down_cycle - 1 &&
                        w.accept_cycle < up_cycle))
      w.lost = 1'b1;
    w.log_index = log_count[w.agent];
    log_count[w.agent]++;
    for (int m = 0; m < SIDES; m++) known[w.agent][m][w.agent] = log_count[w.agent];
  endfunction

  // Link down or reset: a write accepted before it and not yet whole may never land.
  function automatic void mark_unfinished_lost();
    foreach (writes[i]) begin
      if (i > 0 && !writes[i].local_write && writes[i].accept_cycle >= 0 &&
          writes[i].committed < writes[i].expected)
        writes[i].lost = 1'b1;
    end
  endfunction

  function automatic int begin_commit(int mem);
    commit_seq[mem]++;
    return commit_seq[mem];
  endfunction

  // one DW written into a memory image
  function automatic void commit_dw(int mem, int loc, logic [31:0] value, int seq, string where);
    int uid;
    write_rec w;
    bit found = 1'b0;
    if ($isunknown(value)) begin
      fail($sformatf("%s: memory %0d DW %0d written with unknown bits %h", where, mem, loc, value));
      return;
    end
    uid = int'(value[31:8]);
    if (uid == 0 || uid >= writes.size() || dw_value(uid, loc) != value) begin
      fail($sformatf(
           "%s: memory %0d DW %0d written with %h, which no write holds for it",
           where,
           mem,
           loc,
           value
           ));
      return;
    end
    w = writes[uid];
    if (w.mem != mem || !covers(w, loc)) begin
      fail($sformatf(
           "%s: write %0d reached memory %0d DW %0d, outside its own bytes", where, uid, mem, loc));
      return;
    end
    if (w.failed)
      fail($sformatf(
           "%s: write %0d was answered with an error but reached memory %0d DW %0d",
           where,
           uid,
           mem,
           loc
           ));
    if (!w.local_write && w.accept_cycle >= 0 && link_is_up && w.accept_cycle < up_cycle)
      fail($sformatf(
           "%s: write %0d of agent %0d, accepted at cycle %0d, reached memory %0d DW %0d at cycle %0d, after the link came up again at cycle %0d",
           where,
           uid,
           w.agent,
           w.accept_cycle,
           mem,
           loc,
           cycle,
           up_cycle
           ));
    for (int i = 0; i < history[mem][loc].size(); i++) begin
      if (history[mem][loc][i].uid == uid) begin
        found = 1'b1;
        if (history[mem][loc][i].seq >= 0)
          fail($sformatf("%s: write %0d reached memory %0d DW %0d twice", where, uid, mem, loc));
        history[mem][loc][i].seq = seq;
      end
    end
    w.committed++;
    if (w.committed > w.expected)
      fail($sformatf(
           "%s: write %0d committed %0d DWs, it has %0d", where, uid, w.committed, w.expected));
    if (!found && trace)
      $display("%s: write %0d at DW %0d is past the kept history", where, uid, loc);
    mem_value[mem][loc] = value;
    dws_committed++;
  endfunction

  // A read of one DW must return a version no older than every write to that DW that the agent
  // knew about when it issued the read. Returns the write it saw.
  function automatic int check_read(int agent, int mem, int loc, logic [31:0] value,
                                    int known_then[SIDES][AGENTS], string where);
    int uid;
    int seen_seq;
    bit found;
    if ($isunknown(value)) begin
      fail($sformatf("%s: agent %0d read memory %0d DW %0d as %h", where, agent, mem, loc, value));
      return -1;
    end
    uid = int'(value[31:8]);
    if (uid >= writes.size() || dw_value(uid, loc) != value) begin
      fail($sformatf(
           "%s: agent %0d read memory %0d DW %0d as %h, which no write put there",
           where,
           agent,
           mem,
           loc,
           value
           ));
      return -1;
    end
    if (uid != 0 && (writes[uid].mem != mem || !covers(writes[uid], loc))) begin
      fail($sformatf(
           "%s: agent %0d read write %0d at memory %0d DW %0d, which it never wrote",
           where,
           agent,
           uid,
           mem,
           loc
           ));
      return -1;
    end
    dws_checked++;
    found = (uid == 0);
    seen_seq = 0;
    for (int i = 0; i < history[mem][loc].size(); i++) begin
      if (history[mem][loc][i].uid == uid) begin
        found = 1'b1;
        seen_seq = history[mem][loc][i].seq;
      end
    end
    if (uid != 0 && found && seen_seq < 0) begin
      fail($sformatf(
           "%s: agent %0d read write %0d at memory %0d DW %0d before it was written",
           where,
           agent,
           uid,
           mem,
           loc
           ));
      return -1;
    end
    // a version that has left the kept history is older than every one still in it
    if (!found) seen_seq = -1;
    for (int i = 0; i < history[mem][loc].size(); i++) begin
      version_t v = history[mem][loc][i];
      write_rec w = writes[v.uid];
      if (w.log_index < 0 || w.log_index >= known_then[mem][w.agent]) continue;
      if (w.lost && v.seq < 0) continue;
      ordering_checks++;
      if (v.uid != uid && (v.seq < 0 || v.seq > seen_seq))
        fail($sformatf(
             "%s: ordering: agent %0d read memory %0d DW %0d as write %0d, older than write %0d of agent %0d (%s) whose B it knew of",
             where,
             agent,
             mem,
             loc,
             uid,
             v.uid,
             w.agent,
             v.seq < 0 ? "not yet written" : "written later"
             ));
    end
    return uid;
  endfunction

  // What the writer knew becomes known to the reader. A completion with RO may pass posted
  // writes towards the reader, so what it brings about the reader's own memory is left out.
  function automatic void learn(int agent, int uid, int mem_read, bit whole);
    write_rec w;
    if (uid <= 0) return;
    w = writes[uid];
    for (int m = 0; m < SIDES; m++) begin
      if (!whole && m != mem_read) continue;
      for (int j = 0; j < AGENTS; j++)
      if (w.known[m][j] > known[agent][m][j]) known[agent][m][j] = w.known[m][j];
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // local accesses: each agent's own side of the fabric, straight into its memory

  function automatic void local_write(int agent, int window, int offset, int dws,
                                      bit [MAX_WRITE_DWS-1:0] mask);
    int mem = side_of(agent);
    int first_loc = window * REGION_DWS + offset / 4;
    int uid = new_write(agent, mem, first_loc, mask);
    int seq = begin_commit(mem);
    writes[uid].local_write = 1'b1;
    for (int i = 0; i < dws; i++)
    if (mask[i]) commit_dw(mem, first_loc + i, dw_value(uid, first_loc + i), seq, "local write");
    write_answered(uid, AXI_OKAY);
  endfunction

  function automatic int local_read(int agent, int window, int offset, int dws);
    int mem = side_of(agent);
    int first_loc = window * REGION_DWS + offset / 4;
    int seen[$];
    int last = -1;
    for (int i = 0; i < dws; i++) begin
      int uid = check_read(
          agent, mem, first_loc + i, mem_value[mem][first_loc+i], known[agent], "local read"
      );
      seen.push_back(uid);
    end
    foreach (seen[i]) begin
      learn(agent, seen[i], mem, 1'b1);
      if (i == 0) last = seen[i];
    end
    return last;
  endfunction

  // ------------------------------------------------------------------------------------------
  // AXI transactions on the slave ports

  class axi_txn;
    bit write;
    int agent;
    int side;
    int mem;
    int window;
    bit [ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    int size;
    logic [1:0] burst = AXI_BURST_INCR;
    bit lock;
    line_t data[$];
    strb_t strb[$];
    int uid;
    int first_loc;
    int bytes;
    bit ro;
    bit expect_refused;
    bit refuse_allowed;
    int known[SIDES][AGENTS];
    // results
    bit done;
    bit aborted;
    logic [1:0] resp;
    logic [1:0] rresp[$];
    line_t rdata[$];
    longint issue_cycle;
    longint accept_cycle = -1;
    longint done_cycle;
    int downs_at_accept;
    int seen_first = -1;
  endclass

  axi_txn aw_queue[SIDES][$];
  axi_txn w_queue[SIDES][$];
  axi_txn ar_queue[SIDES][$];
  int outstanding[SIDES];
  longint answered[SIDES];
  longint issued[SIDES];
  longint read_latency_sum[SIDES];
  longint read_latency_max[SIDES];
  longint reads_done[SIDES];
  longint bytes_written[SIDES];
  longint bytes_read[SIDES];
  bit release_with_traffic[SIDES];

  function automatic void submit(axi_txn t);
    t.issue_cycle = cycle;
    issued[t.side]++;
    outstanding[t.side]++;
    if (t.write) begin
      aw_queue[t.side].push_back(t);
      w_queue[t.side].push_back(t);
    end else begin
      ar_queue[t.side].push_back(t);
    end
  endfunction

  function automatic void accepted(axi_txn t);
    t.accept_cycle = cycle;
    t.downs_at_accept = link_downs;
    if (!enabled[t.side] || (!link_is_up && cycle >= down_cycle + 2)) t.expect_refused = 1'b1;
    // the bridge may see a rising link up a cycle or two late
    if (!link_is_up || !enabled[t.side] || cycle <= up_cycle + 2) t.refuse_allowed = 1'b1;
    if (t.write) writes[t.uid].accept_cycle = cycle;
    if (trace)
      $display(
          "cycle %0d: side %0d accepts %s id %0d at %h len %0d%s",
          cycle,
          t.side,
          t.write ? "write" : "read",
          t.id,
          t.addr,
          t.len,
          t.write ? $sformatf(
              " as write %0d", t.uid
          ) : ""
      );
  endfunction

  function automatic bit response_ok(axi_txn t, logic [1:0] resp, string what);
    bit bounce = t.refuse_allowed || link_downs != t.downs_at_accept;
    if (t.expect_refused && resp != AXI_SLVERR) begin
      fail($sformatf(
           "side %0d %s id %0d at %h: answered %0d, refused requests get SLVERR",
           t.side,
           what,
           t.id,
           t.addr,
           resp
           ));
      return 1'b0;
    end
    if (resp == AXI_OKAY) return 1'b1;
    if (resp == AXI_SLVERR && bounce) return 1'b0;
    fail($sformatf(
         "side %0d %s id %0d at %h: answered %0d without a link down or refusal",
         t.side,
         what,
         t.id,
         t.addr,
         resp
         ));
    return 1'b0;
  endfunction

  function automatic void finish_txn(axi_txn t);
    t.done = 1'b1;
    t.done_cycle = cycle;
    outstanding[t.side]--;
    answered[t.side]++;
    note_progress();
  endfunction

  function automatic void write_done(axi_txn t);
    void'(response_ok(t, t.resp, "write"));
    write_answered(t.uid, t.resp);
    if (t.resp == AXI_OKAY) bytes_written[t.side] += t.bytes;
    finish_txn(t);
  endfunction

  // the bytes of a read beat that the bench checks: whole DWs of the burst inside the beat
  function automatic void read_done(axi_txn t);
    longint size_bytes = longint'(1) << t.size;
    longint aligned = longint'(t.addr) & ~(size_bytes - 1);
    longint burst_end = longint'(t.addr) + t.bytes;
    int seen[$];
    bit all_ok = 1'b1;
    for (int k = 0; k <= t.len; k++) begin
      longint beat_lo = aligned + k * size_bytes;
      longint beat_hi = beat_lo + size_bytes;
      bit ok = response_ok(t, t.rresp[k], "read");
      if (beat_lo < longint'(t.addr)) beat_lo = longint'(t.addr);
      if (beat_hi > burst_end) beat_hi = burst_end;
      if (!ok) begin
        all_ok = 1'b0;
        continue;
      end
      for (longint a = (beat_lo + 3) & ~longint'(3); a + 4 <= beat_hi; a += 4) begin
        int lane = int'(a % (DATA_W / 8)) / 4;
        int loc = t.first_loc + int'((a - longint'(t.addr)) / 4);
        int uid = check_read(
            t.agent,
            t.mem,
            loc,
            t.rdata[k][32*lane+:32],
            t.known,
            $sformatf(
                "side %0d read id %0d at %h", t.side, t.id, t.addr)
        );
        seen.push_back(uid);
      end
    end
    foreach (seen[i]) learn(t.agent, seen[i], t.mem, !t.ro);
    if (seen.size() > 0) t.seen_first = seen[0];
    if (all_ok) begin
      bytes_read[t.side] += t.bytes;
      reads_done[t.side]++;
      read_latency_sum[t.side] += cycle - t.accept_cycle;
      if (cycle - t.accept_cycle > read_latency_max[t.side])
        read_latency_max[t.side] = cycle - t.accept_cycle;
    end
    finish_txn(t);
  endfunction

  function automatic void abort_txn(axi_txn t);
    if (t == null || t.done) return;
    t.aborted = 1'b1;
    if (t.write) writes[t.uid].failed = (t.accept_cycle < 0);
    finish_txn(t);
  endfunction

  // A write of whole DWs, from offset (DW-aligned) in an outbound window of the agent's side,
  // into the far memory. Lanes outside a beat's own bytes get strobes and junk when junk is set,
  // which the bridge must ignore.
  function automatic axi_txn build_write(int agent, int window, int offset, int bytes, int size,
                                         int sparse_pct, bit junk, loop_rng rng);
    axi_txn t = new();
    bit [MAX_WRITE_DWS-1:0] mask = '0;
    longint size_bytes = longint'(1) << size;
    longint aligned;
    longint start;
    int dws = bytes / 4;
    int beats;
    t.write = 1'b1;
    t.agent = agent;
    t.side = side_of(agent);
    t.mem = 1 - t.side;
    t.window = window;
    t.id = ID_W'(agent % AGENTS_PER_SIDE * 2 + rng.below(2));
    t.addr = ow_axi_base(window) | AXI_ADDR_W'(offset);
    t.size = size;
    t.bytes = bytes;
    t.first_loc = window * REGION_DWS + offset / 4;
    t.ro = window_ro[t.side][window];
    start = longint'(t.addr);
    aligned = start & ~(size_bytes - 1);
    beats = int'((start + bytes - aligned + size_bytes - 1) / size_bytes);
    t.len = beats - 1;
    for (int i = 0; i < dws; i++) mask[i] = !rng.chance(sparse_pct);
    t.uid = new_write(agent, t.mem, t.first_loc, mask);
    for (int k = 0; k < beats; k++) begin
      line_t  line = '0;
      strb_t  strobe = '0;
      longint beat_lo = aligned + k * size_bytes;
      longint beat_hi = beat_lo + size_bytes;
      longint line_base = beat_lo - beat_lo % (DATA_W / 8);
      if (beat_lo < start) beat_lo = start;
      for (int lane = 0; lane < DATA_W / 32; lane++) begin
        longint a = line_base + lane * 4;
        if (a >= beat_lo && a < beat_hi) begin
          int i = int'((a - start) / 4);
          if (a < start + bytes && mask[i]) begin
            line[32*lane+:32] = dw_value(t.uid, t.first_loc + i);
            strobe[4*lane+:4] = 4'hF;
          end
        end else if (junk) begin
          line[32*lane+:32] = 32'hDEAD_BEEF;
          strobe[4*lane+:4] = 4'(rng.below(16));
        end
      end
      t.data.push_back(line);
      t.strb.push_back(strobe);
    end
    return t;
  endfunction

  function automatic axi_txn build_read(int agent, int window, int offset, int bytes, int size,
                                        loop_rng rng);
    axi_txn t = new();
    longint size_bytes = longint'(1) << size;
    longint aligned;
    longint start;
    t.write = 1'b0;
    t.agent = agent;
    t.side = side_of(agent);
    t.mem = 1 - t.side;
    t.window = window;
    t.id = ID_W'(agent % AGENTS_PER_SIDE * 2 + rng.below(2));
    t.addr = ow_axi_base(window) | AXI_ADDR_W'(offset);
    t.size = size;
    t.bytes = bytes;
    t.first_loc = window * REGION_DWS + offset / 4;
    t.ro = window_ro[t.side][window];
    start = longint'(t.addr);
    aligned = start & ~(size_bytes - 1);
    t.len = int'((start + bytes - aligned + size_bytes - 1) / size_bytes) - 1;
    t.known = known[agent];
    return t;
  endfunction

  // ------------------------------------------------------------------------------------------
  // knobs of the memories and the link, per side or per direction (0 is A to B)

  int mem_aw_stall_pct[SIDES];
  int mem_w_stall_pct[SIDES];
  int mem_ar_stall_pct[SIDES];
  int mem_r_gap_pct[SIDES];
  int mem_commit_delay_max[SIDES];
  int mem_b_delay_max[SIDES];
  int mem_r_delay_max[SIDES];
  int mem_young_first_pct[SIDES];
  bit mem_aw_hold[SIDES];
  int master_gap_pct[SIDES];
  int master_stall_pct[SIDES];
  int link_ready_pct[SIDES];
  bit link_p_hold[SIDES];
  bit link_np_hold[SIDES];

  // link figures per direction
  longint link_tlps[SIDES][3];
  longint link_payload_beats[SIDES];
  longint link_beats_dropped[SIDES];
  int link_outstanding[SIDES][4];
  int link_in_flight[SIDES];
  int mem_pending[SIDES];

  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;

  function automatic void default_knobs();
    for (int s = 0; s < SIDES; s++) begin
      mem_aw_stall_pct[s] = 20;
      mem_w_stall_pct[s] = 20;
      mem_ar_stall_pct[s] = 20;
      mem_r_gap_pct[s] = 20;
      mem_commit_delay_max[s] = 20;
      mem_b_delay_max[s] = 10;
      mem_r_delay_max[s] = 30;
      mem_young_first_pct[s] = 50;
      mem_aw_hold[s] = 1'b0;
      master_gap_pct[s] = 20;
      master_stall_pct[s] = 20;
      link_ready_pct[s] = 90;
      link_p_hold[s] = 1'b0;
      link_np_hold[s] = 1'b0;
      enabled[s] = 1'b0;
      release_with_traffic[s] = 1'b0;
      for (int n = 0; n < WINDOWS; n++) window_ro[s][n] = 1'b0;
    end
  endfunction

endpackage
