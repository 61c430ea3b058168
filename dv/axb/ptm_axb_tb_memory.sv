// AXI memory model on the bridge's master port
module ptm_axb_tb_memory
  import ptm_axb_pkg::*;
  import ptm_axb_tb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] m_axi_awid,
    input  logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input  logic [           7:0] m_axi_awlen,
    input  logic [           2:0] m_axi_awsize,
    input  logic [           1:0] m_axi_awburst,
    input  logic                  m_axi_awlock,
    input  logic [           3:0] m_axi_awcache,
    input  logic [           2:0] m_axi_awprot,
    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  logic [    DATA_W-1:0] m_axi_wdata,
    input  logic [    STRB_W-1:0] m_axi_wstrb,
    input  logic                  m_axi_wlast,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    output logic [  AXI_ID_W-1:0] m_axi_bid,
    output logic [           1:0] m_axi_bresp,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,

    input  logic [  AXI_ID_W-1:0] m_axi_arid,
    input  logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input  logic [           7:0] m_axi_arlen,
    input  logic [           2:0] m_axi_arsize,
    input  logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_arlock,
    input  logic [           3:0] m_axi_arcache,
    input  logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_rid,
    output logic [    DATA_W-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready
);

  // knobs
  int aw_stall_pct = 0;
  int w_stall_pct = 0;
  int ar_stall_pct = 0;
  int r_gap_pct = 0;
  int b_latency_min = 2;
  int b_latency_max = 10;
  int r_latency_min = 2;
  int r_latency_max = 10;
  int b_error_pct = 0;
  int r_error_pct = 0;
  bit aw_hold = 1'b0;
  bit w_hold = 1'b0;
  bit ar_hold = 1'b0;
  bit b_hold = 1'b0;
  bit reorder = 1'b1;
  // responses forced on the next bursts, ahead of the random ones
  bit [1:0] b_resp_next[$];
  bit [1:0] r_resp_next[$];

  axb_rng rng = new(2);

  class write_c;
    ib_exp_c exp;
    bit [AXI_ADDR_W-1:0] addr;
    int len;
    int window;
    line_t data[$];
    strb_t strb[$];
    longint data_edge;
    longint commit_edge;
    longint b_edge;
    bit committed;
    bit [1:0] resp;
  endclass

  class read_c;
    ib_exp_c exp;
    bit [AXI_ADDR_W-1:0] addr;
    int len;
    longint ready_edge;
    bit [1:0] resp;
    int error_beat;
    int beat;
  endclass

  write_c aw_list[$];
  write_c open_writes[$];
  int w_index;
  line_t w_orphan_data[$];
  strb_t w_orphan_strb[$];
  bit w_orphan_last[$];
  read_c reads[$];
  longint b_seen;
  int last_window = -1;
  longint commit_clock;
  longint aw_first_valid = -1;
  longint ar_first_valid = -1;

  // figures and commit order for the tests
  longint aw_count;
  longint ar_count;
  longint w_beats;
  longint r_beats;
  longint b_count;
  int commit_order[$];

  function automatic void seed(longint value);
    rng = new(value * 37 + 11);
  endfunction

  function automatic int outstanding();
    return aw_list.size() + open_writes.size() + reads.size();
  endfunction

  //----------------------------------------------------------------------------
  // matching against what the link partner sent
  //----------------------------------------------------------------------------

  // Entries of an earlier link session may be skipped, since the bridge discards the inbound
  // requests that had not started on AXI when the link went down.
  function automatic ib_exp_c match(ref ib_exp_c list[$], input bit write,
                                    input bit [AXI_ADDR_W-1:0] addr, input int len);
    foreach (list[i]) begin
      ib_exp_c e = list[i];
      if (e.issued || e.discarded) continue;
      if (e.addr == addr && e.len == len) return e;
      if (e.session != session || e.optional) begin
        e.discarded = 1'b1;
        continue;
      end
      tb_error($sformatf("%s at %012x len %0d, expected %012x len %0d (inbound request #%0d)",
                         write ? "AW" : "AR", addr, len, e.addr, e.len, e.serial));
      e.issued = 1'b1;
      return e;
    end
    tb_error($sformatf("%s at %012x len %0d that no inbound request asked for",
                       write ? "AW" : "AR", addr, len));
    return null;
  endfunction

  function automatic void check_attributes(string channel, int id, int size, int burst, int lock,
                                           int cache, int prot);
    if (id != 0 || size != AXI_SIZE_LINE || burst != AXI_BURST_INCR || lock != 0 ||
        cache != M_AXI_CACHE || prot != M_AXI_PROT)
      tb_error($sformatf("%s id %0d size %0d burst %0d lock %0d cache %0d prot %0d", channel, id,
                         size, burst, lock, cache, prot));
  endfunction

  //----------------------------------------------------------------------------
  // write address and data
  //----------------------------------------------------------------------------

  function automatic bit [1:0] next_resp(ref bit [1:0] forced[$], input int error_pct);
    if (forced.size() > 0) return forced.pop_front();
    if (rng.percent(error_pct)) return rng.percent(50) ? AXI_SLVERR : AXI_DECERR;
    return AXI_OKAY;
  endfunction

  function automatic void take_w_beat(line_t data, strb_t strb, bit last);
    write_c w;
    if (w_index >= aw_list.size()) begin
      w_orphan_data.push_back(data);
      w_orphan_strb.push_back(strb);
      w_orphan_last.push_back(last);
      return;
    end
    w = aw_list[w_index];
    w.data.push_back(data);
    w.strb.push_back(strb);
    w_beats++;
    if (w.exp != null) begin
      int k = w.data.size() - 1;
      if (k < w.exp.strb.size()) begin
        if (strb != w.exp.strb[k])
          tb_error($sformatf("W beat %0d of inbound write #%0d strobes %08x, expected %08x", k,
                             w.exp.serial, strb, w.exp.strb[k]));
        for (int lane = 0; lane < STRB_W; lane++)
          if (w.exp.strb[k][lane] && data[8*lane+:8] != w.exp.data[k][8*lane+:8]) begin
            tb_error($sformatf("W beat %0d of inbound write #%0d lane %0d: %02x, expected %02x",
                               k, w.exp.serial, lane, data[8*lane+:8], w.exp.data[k][8*lane+:8]));
            break;
          end
      end
    end
    if (last != (w.data.size() == w.len + 1))
      tb_error($sformatf("W beat %0d of a %0d-beat burst with wlast %0d", w.data.size() - 1,
                         w.len + 1, last));
    if (last || w.data.size() == w.len + 1) begin
      longint previous_b = (open_writes.size() > 0) ? open_writes[$].b_edge : 0;
      longint window_commit = 0;
      w.data_edge = edges;
      w.b_edge = edges + rng.range(b_latency_min, b_latency_max);
      if (w.b_edge < previous_b) w.b_edge = previous_b;
      foreach (open_writes[i])
        if (open_writes[i].window == w.window && open_writes[i].commit_edge > window_commit)
          window_commit = open_writes[i].commit_edge;
      w.commit_edge = reorder ? edges + rng.range(0, int'(w.b_edge - edges)) : edges;
      if (w.commit_edge < window_commit) w.commit_edge = window_commit;
      if (w.commit_edge > w.b_edge) w.commit_edge = w.b_edge;
      w.resp = next_resp(b_resp_next, b_error_pct);
      open_writes.push_back(w);
      w_index++;
    end
  endfunction

  function automatic void commit(write_c w);
    bit [AXI_ADDR_W-1:0] base = w.addr & ~AXI_ADDR_W'(LINE_BYTES - 1);
    foreach (w.data[k])
      for (int lane = 0; lane < STRB_W; lane++)
        if (w.strb[k][lane]) axi_mem[64'(base)+64'(32*k+lane)] = w.data[k][8*lane+:8];
    w.committed = 1'b1;
    commit_order.push_back(w.exp == null ? -1 : w.exp.serial);
  endfunction

  // A write commits once its time comes and every earlier write to its window has committed.
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (open_writes[i]) begin
        automatic write_c w = open_writes[i];
        automatic bit blocked = 1'b0;
        if (w.committed || w.commit_edge > edges) continue;
        for (int j = 0; j < i; j++)
          if (open_writes[j].window == w.window && !open_writes[j].committed) blocked = 1'b1;
        if (!blocked) commit(w);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      aw_first_valid = -1;
    end else begin
      // a B at this edge was not yet seen by the bridge when it raised AWVALID
      if (m_axi_awvalid && aw_first_valid < 0) begin
        automatic int window = axi_peripheral(m_axi_awaddr);
        automatic int missing = int'(aw_count - b_seen);
        aw_first_valid = edges;
        if (window != last_window && missing > 0)
          tb_error($sformatf("AW to window %0d at %012x while %0d B of window %0d are missing",
                             window, m_axi_awaddr, missing, last_window));
      end
      if (m_axi_bvalid && m_axi_bready) b_seen++;
      if (m_axi_awvalid && m_axi_awready) begin
        automatic write_c w = new();
        w.addr = m_axi_awaddr;
        w.len = int'(m_axi_awlen);
        w.window = axi_peripheral(m_axi_awaddr);
        check_attributes("AW", int'(m_axi_awid), int'(m_axi_awsize), int'(m_axi_awburst),
                         int'(m_axi_awlock), int'(m_axi_awcache), int'(m_axi_awprot));
        w.exp = match(ib_writes, 1'b1, w.addr, w.len);
        if (w.exp != null) begin
          w.exp.issued = 1'b1;
          w.exp.issue_edge = edges;
        end
        aw_list.push_back(w);
        note($sformatf("memory AW %012x len %0d", w.addr, w.len));
        aw_count++;
        last_window = w.window;
        aw_first_valid = -1;
        while (w_orphan_data.size() > 0 && w_index < aw_list.size())
          take_w_beat(w_orphan_data.pop_front(), w_orphan_strb.pop_front(),
                      w_orphan_last.pop_front());
      end
      if (m_axi_wvalid && m_axi_wready) take_w_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
      m_axi_awready <= !aw_hold && !rng.percent(aw_stall_pct);
      m_axi_wready <= !w_hold && !rng.percent(w_stall_pct);
    end
  end

  //----------------------------------------------------------------------------
  // write response, in order
  //----------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= AXI_OKAY;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        automatic write_c w = open_writes.pop_front();
        void'(aw_list.pop_front());
        w_index--;
        b_count++;
        note($sformatf("memory B %012x resp %0d", w.addr, m_axi_bresp));
        if (w.exp != null) begin
          w.exp.done = 1'b1;
          w.exp.done_edge = edges;
        end
        m_axi_bvalid <= 1'b0;
      end
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (open_writes.size() > 0 && open_writes[0].b_edge <= edges && !b_hold) begin
          automatic write_c w = open_writes[0];
          if (!w.committed) commit(w);
          m_axi_bvalid <= 1'b1;
          m_axi_bresp <= w.resp;
          m_axi_bid <= '0;
        end
      end
    end
  end

  //----------------------------------------------------------------------------
  // reads
  //----------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      ar_first_valid = -1;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        automatic read_c r = new();
        r.addr = m_axi_araddr;
        r.len = int'(m_axi_arlen);
        r.ready_edge = edges + rng.range(r_latency_min, r_latency_max);
        r.resp = next_resp(r_resp_next, r_error_pct);
        r.error_beat = (r.resp == AXI_OKAY) ? 0 : rng.range(0, r.len);
        check_attributes("AR", int'(m_axi_arid), int'(m_axi_arsize), int'(m_axi_arburst),
                         int'(m_axi_arlock), int'(m_axi_arcache), int'(m_axi_arprot));
        r.exp = match(ib_reads, 1'b0, r.addr, r.len);
        if (r.exp != null) begin
          automatic longint first = (ar_first_valid < 0) ? edges : ar_first_valid;
          r.exp.issued = 1'b1;
          r.exp.issue_edge = edges;
          // B responses come in order, so the latest write before the read decides
          for (int i = r.exp.writes_before - 1; i >= 0; i--) begin
            automatic ib_exp_c w = ib_writes[i];
            if (w.discarded || (w.optional && !w.issued)) continue;
            if (!w.done || w.done_edge >= first)
              tb_error($sformatf("AR of inbound read #%0d valid at edge %0d before the B of write #%0d",
                                 r.exp.serial, first, w.serial));
            break;
          end
        end
        reads.push_back(r);
        note($sformatf("memory AR %012x len %0d", r.addr, r.len));
        ar_count++;
        ar_first_valid = -1;
      end else if (m_axi_arvalid && ar_first_valid < 0) begin
        ar_first_valid = edges;
      end
      m_axi_arready <= !ar_hold && !rng.percent(ar_stall_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rlast <= 1'b0;
      m_axi_rresp <= AXI_OKAY;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        automatic read_c r = reads[0];
        if (r.exp != null) begin
          r.exp.rdata.push_back(m_axi_rdata);
          r.exp.rresp.push_back(m_axi_rresp);
        end
        r_beats++;
        r.beat++;
        if (r.beat > r.len) void'(reads.pop_front());
      end
      if (!(m_axi_rvalid && !m_axi_rready)) begin
        if (reads.size() > 0 && reads[0].ready_edge <= edges && !rng.percent(r_gap_pct)) begin
          automatic read_c r = reads[0];
          automatic bit [AXI_ADDR_W-1:0] base = (r.addr & ~AXI_ADDR_W'(LINE_BYTES - 1)) +
              AXI_ADDR_W'(LINE_BYTES * r.beat);
          line_t data;
          for (int lane = 0; lane < STRB_W; lane++)
            data[8*lane+:8] = axi_peek(64'(base) + 64'(lane));
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= data;
          m_axi_rresp <= (r.beat >= r.error_beat) ? r.resp : AXI_OKAY;
          m_axi_rlast <= r.beat == r.len;
          m_axi_rid <= '0;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // a reset of the bridge goes with a reset of the fabric
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (open_writes[i]) if (!open_writes[i].committed) commit(open_writes[i]);
      aw_list.delete();
      open_writes.delete();
      reads.delete();
      w_orphan_data.delete();
      w_orphan_strb.delete();
      w_orphan_last.delete();
      w_index = 0;
      aw_count = 0;
      b_count = 0;
      b_seen = 0;
      last_window = -1;
    end
  end

endmodule
