// Memory of one side on the bridge's master port: random latency and backpressure, and writes
// to different inbound windows committed in any order until their B
module ptm_axbloop_tb_memory
  import ptm_axb_pkg::*;
  import ptm_axbloop_tb_pkg::*;
#(
    parameter int SIDE = 0,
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

  class mem_write;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    int window;
    bit have_data;
    bit committed;
    longint commit_at;
    longint b_at;
    line_t data[$];
    strb_t strb[$];
  endclass

  class w_burst;
    line_t data[$];
    strb_t strb[$];
  endclass

  class mem_read;
    logic [AXI_ID_W-1:0] id;
    int len;
    longint due;
    line_t data[$];
  endclass

  loop_rng rng;
  mem_write open[$];
  w_burst w_done[$];
  w_burst w_now;
  mem_read reads[$];
  int r_beat;
  longint last_run;

  initial begin
    rng = new(2000 + SIDE);
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_rvalid = 1'b0;
  end

  // the fixed attributes of the bridge's requests, and a burst inside one window's region
  function automatic int check_request(
      string what, logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
      logic [2:0] size, logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot);
    int window = window_of_memory_addr(addr);
    int offset = int'(addr[WIN_LOG2-1:0]);
    string name = $sformatf("memory %0d: %s at %h", SIDE, what, addr);
    if (id != '0) fail($sformatf("%s has id %0d, expected 0", name, id));
    if (size != AXI_SIZE_LINE) fail($sformatf("%s has size %0d, expected 5", name, size));
    if (burst != AXI_BURST_INCR) fail($sformatf("%s has burst %0d, expected INCR", name, burst));
    if (lock || cache != M_AXI_CACHE || prot != M_AXI_PROT)
      fail($sformatf("%s has lock %0d cache %h prot %h", name, lock, cache, prot));
    if (addr[1:0] != 2'b00) fail($sformatf("%s is not DW-aligned", name));
    if (window < 0 || offset + (int'(len) + 1) * 32 - offset % 32 > REGION_BYTES)
      fail($sformatf("%s, %0d beats, is outside every window's test region", name, len + 1));
    else if (offset % PAGE_BYTES + (int'(len) + 1) * 32 - offset % 32 > PAGE_BYTES)
      fail($sformatf("%s, %0d beats, crosses 4 KB", name, len + 1));
    return window;
  endfunction

  function automatic void commit(mem_write w);
    int seq = begin_commit(SIDE);
    longint base = longint'(w.addr) & ~longint'(31);
    for (int k = 0; k <= w.len; k++) begin
      for (int lane = 0; lane < DATA_W / 32; lane++) begin
        logic [3:0] enables = w.strb[k][4*lane+:4];
        logic [AXI_ADDR_W-1:0] a = AXI_ADDR_W'(base + k * 32 + lane * 4);
        if (enables == 4'h0) continue;
        if (enables != 4'hF || a < w.addr) begin
          fail($sformatf(
               "memory %0d: write at %h, beat %0d lane %0d has strobes %b",
               SIDE,
               w.addr,
               k,
               lane,
               enables
               ));
          continue;
        end
        commit_dw(SIDE, memory_loc(a), w.data[k][32*lane+:32], seq, $sformatf(
                  "memory %0d write at %h", SIDE, w.addr));
      end
    end
    w.committed = 1'b1;
    w.b_at = cycle + rng.range(0, mem_b_delay_max[SIDE]);
  endfunction

  function automatic string describe();
    string text = $sformatf(
        "memory %0d at %0d of %0d: %0d writes open, %0d W bursts unpaired, %0d reads",
        SIDE,
        last_run,
        cycle,
        open.size(),
        w_done.size(),
        reads.size()
    );
    if (open.size() > 0)
      text = {
        text,
        $sformatf(
            ", oldest write at %h data %0d committed %0d B due %0d, BVALID %b BREADY %b",
            open[0].addr,
            open[0].have_data,
            open[0].committed,
            open[0].b_at,
            m_axi_bvalid,
            m_axi_bready
        )
      };
    return text;
  endfunction

  function automatic void drop_all();
    open.delete();
    w_done.delete();
    reads.delete();
    w_now  = null;
    r_beat = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_all();
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      // write address
      if (m_axi_awvalid && m_axi_awready) begin
        automatic mem_write w = new();
        w.id = m_axi_awid;
        w.addr = m_axi_awaddr;
        w.len = int'(m_axi_awlen);
        w.window = check_request(
          "write",
          m_axi_awid,
          m_axi_awaddr,
          m_axi_awlen,
          m_axi_awsize,
          m_axi_awburst,
          m_axi_awlock,
          m_axi_awcache,
          m_axi_awprot
        );
        open.push_back(w);
        if (trace) $display("cycle %0d: memory %0d AW %h len %0d", cycle, SIDE, w.addr, w.len);
      end
      m_axi_awready <= !mem_aw_hold[SIDE] && !rng.chance(mem_aw_stall_pct[SIDE]);

      // write data, bursts in AW order
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_now == null) w_now = new();
        w_now.data.push_back(m_axi_wdata);
        w_now.strb.push_back(m_axi_wstrb);
        if (m_axi_wlast) begin
          w_done.push_back(w_now);
          w_now = null;
        end
      end
      m_axi_wready <= !rng.chance(mem_w_stall_pct[SIDE]);
      foreach (open[i]) begin
        if (!open[i].have_data && w_done.size() > 0) begin
          automatic w_burst b = w_done.pop_front();
          if (b.data.size() != open[i].len + 1)
            fail($sformatf(
                 "memory %0d: write at %h has %0d W beats for AWLEN %0d",
                 SIDE,
                 open[i].addr,
                 b.data.size(),
                 open[i].len
                 ));
          while (b.data.size() <= open[i].len) begin
            b.data.push_back('0);
            b.strb.push_back('0);
          end
          open[i].data = b.data;
          open[i].strb = b.strb;
          open[i].have_data = 1'b1;
          open[i].commit_at = cycle + rng.range(0, mem_commit_delay_max[SIDE]);
        end
      end

      // Commit one write whose window has no older write still open: same-ID writes to one
      // window land in order, those to different windows in any order.
      begin
        automatic int ready[$];
        automatic bit busy[WINDOWS];
        foreach (busy[n]) busy[n] = 1'b0;
        foreach (open[i]) begin
          automatic int n = open[i].window < 0 ? 0 : open[i].window;
          if (open[i].committed) continue;
          if (!busy[n] && open[i].have_data && cycle >= open[i].commit_at) ready.push_back(i);
          busy[n] = 1'b1;
        end
        if (ready.size() > 0) begin
          if (rng.chance(mem_young_first_pct[SIDE])) commit(open[ready[ready.size()-1]]);
          else commit(open[ready[rng.below(ready.size())]]);
        end
      end

      // write response, in order, once committed
      if (m_axi_bvalid && m_axi_bready) begin
        if (trace) $display("cycle %0d: memory %0d B for %h", cycle, SIDE, open[0].addr);
        void'(open.pop_front());
        m_axi_bvalid <= 1'b0;
      end
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (open.size() > 0 && open[0].committed && cycle >= open[0].b_at) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= open[0].id;
          m_axi_bresp <= AXI_OKAY;
        end
      end

      // read address: the data is taken from the image as the AR is accepted
      if (m_axi_arvalid && m_axi_arready) begin
        automatic mem_read r = new();
        automatic longint  base = longint'(m_axi_araddr) & ~longint'(31);
        void'(check_request(
            "read",
            m_axi_arid,
            m_axi_araddr,
            m_axi_arlen,
            m_axi_arsize,
            m_axi_arburst,
            m_axi_arlock,
            m_axi_arcache,
            m_axi_arprot
        ));
        r.id  = m_axi_arid;
        r.len = int'(m_axi_arlen);
        r.due = cycle + rng.range(1, mem_r_delay_max[SIDE]);
        for (int k = 0; k <= r.len; k++) begin
          automatic line_t line = '0;
          for (int lane = 0; lane < DATA_W / 32; lane++) begin
            automatic int loc = memory_loc(AXI_ADDR_W'(base + k * 32 + lane * 4));
            line[32*lane+:32] = loc < 0 ? 32'h0 : mem_value[SIDE][loc];
          end
          r.data.push_back(line);
        end
        reads.push_back(r);
      end
      m_axi_arready <= !rng.chance(mem_ar_stall_pct[SIDE]);

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (r_beat == reads[0].len) begin
          void'(reads.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!(m_axi_rvalid && !m_axi_rready) && reads.size() > 0 && cycle >= reads[0].due &&
          !rng.chance(
              mem_r_gap_pct[SIDE]
          )) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= reads[0].id;
        m_axi_rdata <= reads[0].data[r_beat];
        m_axi_rresp <= AXI_OKAY;
        m_axi_rlast <= (r_beat == reads[0].len);
      end
    end
    mem_pending[SIDE] = open.size() + reads.size() + w_done.size() + (w_now != null);
    last_run = cycle;
  end

  // every valid holds with its payload until taken
  property held(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_held :
  assert property (held(
      m_axi_awvalid,
      m_axi_awready,
      512'({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      })
  ))
  else fail($sformatf("memory %0d: AW changed before it was taken", SIDE));
  a_w_held :
  assert property (held(m_axi_wvalid, m_axi_wready, 512'({m_axi_wlast, m_axi_wstrb, m_axi_wdata})))
  else fail($sformatf("memory %0d: W changed before it was taken", SIDE));
  a_ar_held :
  assert property (held(
      m_axi_arvalid,
      m_axi_arready,
      512'({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      })
  ))
  else fail($sformatf("memory %0d: AR changed before it was taken", SIDE));

  // the completion data buffer is reserved before every AR
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready)
  else fail($sformatf("memory %0d: RREADY low", SIDE));

endmodule
