// AXI master model on the bridge's slave port
module ptm_axb_tb_master
  import ptm_axb_pkg::*;
  import ptm_axb_tb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    output logic [  AXI_ID_W-1:0] s_axi_awid,
    output logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    output logic [           7:0] s_axi_awlen,
    output logic [           2:0] s_axi_awsize,
    output logic [           1:0] s_axi_awburst,
    output logic                  s_axi_awlock,
    output logic                  s_axi_awvalid,
    input  logic                  s_axi_awready,
    output logic [    DATA_W-1:0] s_axi_wdata,
    output logic [    STRB_W-1:0] s_axi_wstrb,
    output logic                  s_axi_wlast,
    output logic                  s_axi_wvalid,
    input  logic                  s_axi_wready,
    input  logic [  AXI_ID_W-1:0] s_axi_bid,
    input  logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_bvalid,
    output logic                  s_axi_bready,

    output logic [  AXI_ID_W-1:0] s_axi_arid,
    output logic [AXI_ADDR_W-1:0] s_axi_araddr,
    output logic [           7:0] s_axi_arlen,
    output logic [           2:0] s_axi_arsize,
    output logic [           1:0] s_axi_arburst,
    output logic                  s_axi_arlock,
    output logic                  s_axi_arvalid,
    input  logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_rid,
    input  logic [    DATA_W-1:0] s_axi_rdata,
    input  logic [           1:0] s_axi_rresp,
    input  logic                  s_axi_rlast,
    input  logic                  s_axi_rvalid,
    output logic                  s_axi_rready
);

  // knobs, set by the tests
  int aw_gap_pct = 0;
  int w_gap_pct = 0;
  int ar_gap_pct = 0;
  int b_stall_pct = 0;
  int r_stall_pct = 0;
  bit w_early = 1'b0;
  bit aw_hold = 1'b0;
  bit w_hold = 1'b0;
  bit b_hold = 1'b0;
  bit r_hold = 1'b0;
  bit offer_at_rise = 1'b0;
  // R responses other than the prediction are accepted (faults injected at the far end)
  bit r_errors_ok = 1'b0;
  // R data of OKAY beats are compared with the far memory
  bit check_read_data = 1'b1;

  axb_rng rng = new(1);

  axi_burst_c aw_queue[$];
  axi_burst_c w_queue[$];
  axi_burst_c b_wait[$];
  axi_burst_c ar_queue[$];
  axi_burst_c r_wait[$];
  axi_burst_c accepted[$];
  int serial;
  int w_beat;
  int r_beat;
  read_result_c r_now;

  // lines of the far memory: writes accepted and without B, and a version bumped per write
  int line_open[bit [63:0]];
  int line_version[bit [63:0]];
  longint link_down_edge = -1;

  // figures
  longint writes_done;
  longint reads_done;
  longint w_beats;
  longint r_beats;
  longint r_beats_checked;
  longint bytes_checked;

  function automatic void seed(longint value);
    rng = new(value * 31 + 7);
  endfunction

  function automatic int outstanding();
    return aw_queue.size() + w_queue.size() + b_wait.size() + ar_queue.size() + r_wait.size();
  endfunction

  //----------------------------------------------------------------------------
  // bursts
  //----------------------------------------------------------------------------

  function automatic strb_t lane_mask(axi_burst_c b, int k);
    strb_t mask = '0;
    int first = int'(b.beat_addr(k) % LINE_BYTES);
    for (int n = 0; n < b.beat_bytes(k); n++) mask[first+n] = 1'b1;
    return mask;
  endfunction

  function automatic axi_burst_c make(bit write, int id, bit [AXI_ADDR_W-1:0] addr, int len,
                                      int size, strobe_e strobe = STRB_FULL);
    axi_burst_c b = new();
    b.serial = ++serial;
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    if (write) begin
      for (int k = 0; k <= len; k++) begin
        strb_t mask = lane_mask(b, k);
        b.data.push_back(rng.line());
        case (strobe)
          STRB_FULL: b.strb.push_back(mask);
          STRB_SPARSE: b.strb.push_back(strb_t'(rng.next()) & strb_t'(rng.next()) & mask);
          STRB_RANDOM: b.strb.push_back(strb_t'(rng.next()));
          default: b.strb.push_back('0);
        endcase
      end
    end
    return b;
  endfunction

  function automatic void push(axi_burst_c b);
    b.queue_edge = edges;
    if (b.write) begin
      aw_queue.push_back(b);
      if (w_early) w_queue.push_back(b);
    end else begin
      ar_queue.push_back(b);
    end
  endfunction

  task automatic write(int id, bit [AXI_ADDR_W-1:0] addr, int len, int size = 5,
                       strobe_e strobe = STRB_FULL);
    push(make(1'b1, id, addr, len, size, strobe));
  endtask

  task automatic read(int id, bit [AXI_ADDR_W-1:0] addr, int len, int size = 5);
    push(make(1'b0, id, addr, len, size));
  endtask

  // outcome the spec gives a request accepted at this edge
  function automatic void predict(axi_burst_c b);
    b.window = ob_window(b.addr, b.last_byte());
    b.resp_free = !settled(b.accept_edge);
    if (!cfg_enable || !link_state) b.expect_resp = AXI_SLVERR;
    else if (b.burst != AXI_BURST_INCR || b.size > AXI_SIZE_LINE) b.expect_resp = AXI_SLVERR;
    else if (b.window < 0) b.expect_resp = AXI_DECERR;
    else b.expect_resp = AXI_OKAY;
    b.tracked = b.window >= 0 && b.burst == AXI_BURST_INCR && b.size <= AXI_SIZE_LINE &&
        (b.expect_resp == AXI_OKAY || b.resp_free);
  endfunction

  //----------------------------------------------------------------------------
  // expected outbound bytes
  //----------------------------------------------------------------------------

  function automatic void expect_bytes(axi_burst_c b);
    for (int k = 0; k <= b.len; k++) begin
      strb_t mask = lane_mask(b, k);
      bit [AXI_ADDR_W-1:0] a = b.beat_addr(k);
      for (int n = 0; n < b.beat_bytes(k); n++) begin
        int lane = int'((a + AXI_ADDR_W'(n)) % LINE_BYTES);
        bit [63:0] far = ob_translate(b.window, a + AXI_ADDR_W'(n));
        ob_byte_t entry;
        if (!b.strb[k][lane] || !mask[lane]) continue;
        entry.value = b.data[k][8*lane+:8];
        entry.burst = b.serial;
        entry.optional = b.resp_free;
        ob_expect[far].push_back(entry);
        line_open[far & ~64'h1F]++;
        line_version[far & ~64'h1F]++;
      end
    end
  endfunction

  function automatic void close_bytes(axi_burst_c b, bit refused);
    for (int k = 0; k <= b.len; k++) begin
      bit [AXI_ADDR_W-1:0] a = b.beat_addr(k);
      for (int n = 0; n < b.beat_bytes(k); n++) begin
        int lane = int'((a + AXI_ADDR_W'(n)) % LINE_BYTES);
        bit [63:0] far = ob_translate(b.window, a + AXI_ADDR_W'(n));
        if (!b.strb[k][lane]) continue;
        if (line_open.exists(far & ~64'h1F) && line_open[far&~64'h1F] > 0)
          line_open[far&~64'h1F]--;
        if (refused && ob_expect.exists(far)) begin
          for (int e = 0; e < ob_expect[far].size(); e++)
            if (ob_expect[far][e].burst == b.serial) begin
              ob_expect[far].delete(e);
              break;
            end
        end
      end
    end
  endfunction

  function automatic void snapshot_lines(axi_burst_c b);
    bit [63:0] first = ob_translate(b.window, b.addr) & ~64'h1F;
    bit [63:0] last = ob_translate(b.window, b.last_byte()) & ~64'h1F;
    for (bit [63:0] line = first; line <= last; line += 32) begin
      int open = line_open.exists(line) ? line_open[line] : 0;
      b.line_version[line] = (open != 0) ? -1 : (line_version.exists(line) ? line_version[line] : 0);
    end
  endfunction

  //----------------------------------------------------------------------------
  // channels
  //----------------------------------------------------------------------------

  bit gap;

  function automatic void drive_aw(axi_burst_c b);
    s_axi_awid <= AXI_ID_W'(b.id);
    s_axi_awaddr <= b.addr;
    s_axi_awlen <= 8'(b.len);
    s_axi_awsize <= 3'(b.size);
    s_axi_awburst <= b.burst;
    s_axi_awlock <= b.lock;
  endfunction

  function automatic void drive_ar(axi_burst_c b);
    s_axi_arid <= AXI_ID_W'(b.id);
    s_axi_araddr <= b.addr;
    s_axi_arlen <= 8'(b.len);
    s_axi_arsize <= 3'(b.size);
    s_axi_arburst <= b.burst;
    s_axi_arlock <= b.lock;
  endfunction

  // write address
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_awvalid <= offer_at_rise && aw_queue.size() > 0;
      if (aw_queue.size() > 0) drive_aw(aw_queue[0]);
    end else begin
      automatic bit busy = s_axi_awvalid && !s_axi_awready;
      if (s_axi_awvalid && s_axi_awready) begin
        automatic axi_burst_c b = aw_queue.pop_front();
        b.accept_edge = edges;
        accepted.push_back(b);
        b_wait.push_back(b);
        if (!w_early) w_queue.push_back(b);
        note($sformatf("master %s accepted", b.show()));
      end
      if (!busy) begin
        if (aw_queue.size() > 0 && !aw_hold && !rng.percent(aw_gap_pct)) begin
          drive_aw(aw_queue[0]);
          s_axi_awvalid <= 1'b1;
        end else begin
          s_axi_awvalid <= 1'b0;
        end
      end
    end
  end

  // write data
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_wvalid <= offer_at_rise && w_queue.size() > 0;
      w_beat = 0;
      if (w_queue.size() > 0) begin
        s_axi_wdata <= w_queue[0].data[0];
        s_axi_wstrb <= w_queue[0].strb[0];
        s_axi_wlast <= w_queue[0].len == 0;
      end
    end else begin
      automatic bit busy = s_axi_wvalid && !s_axi_wready;
      if (s_axi_wvalid && s_axi_wready) begin
        note($sformatf("master W #%0d beat %0d strobe %08x%s", w_queue[0].serial, w_beat,
                       s_axi_wstrb, s_axi_wlast ? " last" : ""));
        w_beats++;
        w_beat++;
        if (w_beat > w_queue[0].len) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (!busy) begin
        if (w_queue.size() > 0 && !w_hold && !rng.percent(w_gap_pct)) begin
          s_axi_wdata <= w_queue[0].data[w_beat];
          s_axi_wstrb <= w_queue[0].strb[w_beat];
          s_axi_wlast <= w_beat == w_queue[0].len;
          s_axi_wvalid <= 1'b1;
        end else begin
          s_axi_wvalid <= 1'b0;
        end
      end
    end
  end

  // write response
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bready <= 1'b0;
    end else begin
      if (s_axi_bvalid && s_axi_bready) begin
        b_result_t result;
        result.id = int'(s_axi_bid);
        result.resp = s_axi_bresp;
        result.edge_seen = edges;
        b_results.push_back(result);
        if (b_wait.size() == 0) begin
          tb_error($sformatf("B id %0d resp %0d with no write outstanding", s_axi_bid,
                             s_axi_bresp));
        end else begin
          automatic axi_burst_c b = b_wait.pop_front();
          if (w_queue.size() > 0 && w_queue[0] == b)
            tb_error($sformatf("B for %s before its last W beat", b.show()));
          if (int'(s_axi_bid) != b.id)
            tb_error($sformatf("B id %0d, expected %0d for %s (AW order)", s_axi_bid, b.id,
                               b.show()));
          if (!b.resp_free && s_axi_bresp != b.expect_resp)
            tb_error($sformatf("B resp %0d, expected %0d for %s", s_axi_bresp, b.expect_resp,
                               b.show()));
          if (b.tracked) close_bytes(b, s_axi_bresp != AXI_OKAY);
          writes_done++;
        end
      end
      s_axi_bready <= !b_hold && !rng.percent(b_stall_pct);
    end
  end

  // read address
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_arvalid <= offer_at_rise && ar_queue.size() > 0;
      if (ar_queue.size() > 0) drive_ar(ar_queue[0]);
    end else begin
      automatic bit busy = s_axi_arvalid && !s_axi_arready;
      if (s_axi_arvalid && s_axi_arready) begin
        automatic axi_burst_c b = ar_queue.pop_front();
        b.accept_edge = edges;
        accepted.push_back(b);
        r_wait.push_back(b);
        note($sformatf("master %s accepted", b.show()));
      end
      if (!busy) begin
        if (ar_queue.size() > 0 && !rng.percent(ar_gap_pct)) begin
          drive_ar(ar_queue[0]);
          s_axi_arvalid <= 1'b1;
        end else begin
          s_axi_arvalid <= 1'b0;
        end
      end
    end
  end

  // read data
  function automatic void check_beat(axi_burst_c b, int k, line_t data, bit [1:0] resp);
    bit [AXI_ADDR_W-1:0] a = b.beat_addr(k);
    bit errors_ok = r_errors_ok || b.resp_free || link_down_edge >= b.accept_edge;
    if (b.expect_resp != AXI_OKAY && !b.resp_free) begin
      if (resp != b.expect_resp)
        tb_error($sformatf("R beat %0d resp %0d, expected %0d for %s", k, resp, b.expect_resp,
                           b.show()));
      else if (data != '0)
        tb_error($sformatf("R beat %0d of refused %s carries data", k, b.show()));
      return;
    end
    if (resp != AXI_OKAY) begin
      if (!errors_ok)
        tb_error($sformatf("R beat %0d resp %0d, expected OKAY for %s", k, resp, b.show()));
      return;
    end
    if (!check_read_data || !b.tracked) return;
    r_beats_checked++;
    for (int n = 0; n < b.beat_bytes(k); n++) begin
      bit [AXI_ADDR_W-1:0] byte_addr = a + AXI_ADDR_W'(n);
      bit [63:0] far = ob_translate(b.window, byte_addr);
      bit [63:0] line = far & ~64'h1F;
      int lane = int'(byte_addr % LINE_BYTES);
      int now_version = line_version.exists(line) ? line_version[line] : 0;
      if (!b.line_version.exists(line) || b.line_version[line] != now_version) continue;
      bytes_checked++;
      if (data[8*lane+:8] != pcie_peek(far)) begin
        tb_error($sformatf("R beat %0d byte at %012x (PCIe %016x) reads %02x, expected %02x for %s",
                           k, byte_addr, far, data[8*lane+:8], pcie_peek(far), b.show()));
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rready <= 1'b0;
    end else begin
      if (s_axi_rvalid && s_axi_rready) begin
        r_beats++;
        if (r_wait.size() == 0) begin
          tb_error($sformatf("R beat id %0d with no read outstanding", s_axi_rid));
        end else begin
          automatic axi_burst_c b = r_wait[0];
          if (r_beat == 0) begin
            r_now = new();
            r_now.serial = b.serial;
            r_now.id = b.id;
            r_now.addr = b.addr;
            r_now.len = b.len;
            r_now.size = b.size;
            r_now.first_edge = edges;
          end
          r_now.resp.push_back(s_axi_rresp);
          r_now.data.push_back(s_axi_rdata);
          if (int'(s_axi_rid) != b.id)
            tb_error($sformatf("R id %0d, expected %0d for %s (AR order)", s_axi_rid, b.id,
                               b.show()));
          if (s_axi_rlast != (r_beat == b.len))
            tb_error($sformatf("R beat %0d rlast %0d for %s", r_beat, s_axi_rlast, b.show()));
          check_beat(b, r_beat, s_axi_rdata, s_axi_rresp);
          r_beat++;
          if (r_beat > b.len) begin
            r_now.last_edge = edges;
            r_results.push_back(r_now);
            void'(r_wait.pop_front());
            r_beat = 0;
            reads_done++;
          end
        end
      end
      s_axi_rready <= !r_hold && !rng.percent(r_stall_pct);
    end
  end

  // A burst is judged after the edge that accepted it, so that a register write at that edge
  // counts as one that met it.
  always @(negedge clk) begin
    while (accepted.size() > 0) begin
      automatic axi_burst_c b = accepted.pop_front();
      predict(b);
      if (b.tracked && b.write) expect_bytes(b);
      if (b.tracked && !b.write) snapshot_lines(b);
    end
  end

  // A reset ends every transaction without a response.
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (b_wait[i]) if (b_wait[i].tracked) close_bytes(b_wait[i], 1'b1);
      b_wait.delete();
      r_wait.delete();
      if (!offer_at_rise) begin
        aw_queue.delete();
        w_queue.delete();
        ar_queue.delete();
      end
      w_beat = 0;
      r_beat = 0;
    end
  end

endmodule
