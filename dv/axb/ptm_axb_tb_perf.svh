// Bridge bench performance tests, included in ptm_axb_tb

bit feeding;
localparam int MEASURE_CYCLES = 6000;
localparam int WARM_CYCLES = 600;

function automatic int queued(bit write);
  int count = 0;
  foreach (rx_req_queue[i]) if (rx_req_queue[i].has_data() == write) count++;
  return count;
endfunction

// 256-byte aligned bursts and TLPs kept queued at the ports a test names
task automatic feed(bit ob_write, bit ob_read, bit ib_write, bit ib_read);
  int k = 0;
  feeding = 1'b1;
  fork
    while (feeding) begin
      if (ob_write && u_master.aw_queue.size() < 8)
        u_master.write(k % 4, OB_AXI_BASE[0] + 48'(256 * (k % 256)), 7);
      if (ob_read && u_master.ar_queue.size() < 8)
        u_master.read(k % 4, OB_AXI_BASE[0] + 48'h10_0000 - 48'h1_0000 + 48'(256 * (k % 256)), 7);
      // the far end keeps posted and non-posted requests apart, as a link partner does
      if (ib_write && queued(1'b1) < 4)
        u_link_rx.send(u_link_rx.access(1'b1, IB_PCIE_BASE[0] + 64'(256 * (k % 256)), 256));
      if (ib_read && queued(1'b0) < 4)
        u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h8_0000 +
                                        64'(256 * (k % 256)), 256));
      k++;
      step(1);
    end
  join_none
endtask

task automatic perf_start();
  u_link_tx.infinite = '1;
  u_link_tx.release_latency = 1;
  u_memory.b_latency_min = 50;
  u_memory.b_latency_max = 50;
  u_memory.r_latency_min = 50;
  u_memory.r_latency_max = 50;
  u_link_tx.cpl_latency_min = 100;
  u_link_tx.cpl_latency_max = 100;
  u_link_tx.cpl_split = 1;
  u_link_tx.cpl_rcb = 64;
  u_link_tx.cpl_in_order = 1'b1;
  start(256, 256, 64, 1 << 20);
endtask

function automatic real rate(longint count, int cycles);
  return real'(count) / real'(cycles);
endfunction

task automatic expect_rate(string name, real value, real target);
  figure(name, value, "beats per cycle", $sformatf("target at least %0.2f", target));
  if (value < target) tb_error($sformatf("%s: %0.4f below %0.2f", name, value, target));
endtask

task automatic case_perf_ob_write();
  longint first;
  perf_start();
  feed(1'b1, 1'b0, 1'b0, 1'b0);
  step(WARM_CYCLES);
  first = u_link_tx.payload_beats;
  step(MEASURE_CYCLES);
  feeding = 1'b0;
  expect_rate("outbound writes, MWr payload on tl_tx",
              rate(u_link_tx.payload_beats - first, MEASURE_CYCLES), 0.95);
endtask

task automatic case_perf_ob_read();
  longint first;
  perf_start();
  feed(1'b0, 1'b1, 1'b0, 1'b0);
  step(WARM_CYCLES);
  first = u_master.r_beats;
  step(MEASURE_CYCLES);
  feeding = 1'b0;
  expect_rate("outbound reads, R beats", rate(u_master.r_beats - first, MEASURE_CYCLES), 0.95);
endtask

task automatic case_perf_ib_write();
  longint first;
  perf_start();
  feed(1'b0, 1'b0, 1'b1, 1'b0);
  step(WARM_CYCLES);
  first = u_memory.w_beats;
  step(MEASURE_CYCLES);
  feeding = 1'b0;
  expect_rate("inbound writes, W beats", rate(u_memory.w_beats - first, MEASURE_CYCLES), 0.95);
endtask

task automatic case_perf_ib_read();
  longint first;
  perf_start();
  feed(1'b0, 1'b0, 1'b0, 1'b1);
  step(WARM_CYCLES);
  first = u_link_tx.payload_beats;
  step(MEASURE_CYCLES);
  feeding = 1'b0;
  expect_rate("inbound reads, CplD payload on tl_tx",
              rate(u_link_tx.payload_beats - first, MEASURE_CYCLES), 0.9);
endtask

// B5: all four at once; tl_tx carries at most one payload beat a cycle
task automatic case_perf_mixed();
  longint mwr_first;
  longint cpl_first;
  longint rx_first;
  real mwr;
  real cpl;
  perf_start();
  u_link_tx.cpl_latency_min = 30;
  u_link_tx.cpl_latency_max = 30;
  feed(1'b1, 1'b1, 1'b1, 1'b1);
  step(WARM_CYCLES);
  mwr_first = u_link_tx.mwr_payload;
  cpl_first = u_link_tx.cpl_payload;
  rx_first = u_link_rx.beats_sent;
  step(MEASURE_CYCLES);
  feeding = 1'b0;
  mwr = rate(u_link_tx.mwr_payload - mwr_first, MEASURE_CYCLES);
  cpl = rate(u_link_tx.cpl_payload - cpl_first, MEASURE_CYCLES);
  expect_rate("mixed traffic, MWr payload on tl_tx", mwr, 0.4);
  expect_rate("mixed traffic, CplD payload on tl_tx", cpl, 0.4);
  expect_rate("mixed traffic, payload on tl_tx summed", mwr + cpl, 0.9);
  figure("mixed traffic, tl_rx idle with nothing queued", real'(u_link_rx.idle_empty), "cycles",
         "no target");
  figure("mixed traffic, tl_rx idle waiting for credits", real'(u_link_rx.idle_credits),
         "cycles", "no target");
  expect_rate("mixed traffic, beats taken on tl_rx",
              rate(u_link_rx.beats_sent - rx_first, MEASURE_CYCLES), 0.9);
endtask

//----------------------------------------------------------------------------
// latency
//----------------------------------------------------------------------------

// edge of the next posedge at which the condition of the kind holds
task automatic wait_for(int kind, output longint at, input int bound = 2000);
  for (int waited = 0; waited < bound; waited++) begin
    bit hit;
    @(posedge clk);
    case (kind)
      0: hit = s_axi_arvalid && s_axi_arready;
      1: hit = tl_tx_valid && tl_tx_sop;
      2: hit = s_axi_wvalid && s_axi_wready && s_axi_wlast;
      3: hit = tl_rx_valid && tl_rx_eop;
      4: hit = m_axi_awvalid;
      5: hit = m_axi_arvalid;
      6: hit = s_axi_rvalid;
      default: hit = m_axi_rvalid && m_axi_rready && m_axi_rlast;
    endcase
    if (hit) begin
      at = edges;
      return;
    end
  end
  at = -1;
  tb_error($sformatf("latency: event %0d never came", kind));
endtask

task automatic expect_latency(string name, longint from, longint to);
  figure($sformatf("latency, %s", name), real'(to - from), "cycles", "target at most 4");
  if (to < 0 || from < 0 || to - from > 4)
    tb_error($sformatf("latency %s: %0d cycles", name, to - from));
endtask

task automatic case_latency();
  longint from;
  longint to;
  perf_start();
  u_link_tx.cpl_latency_min = 20;
  u_link_tx.cpl_latency_max = 20;
  u_memory.b_latency_min = 5;
  u_memory.b_latency_max = 5;
  u_memory.r_latency_min = 5;
  u_memory.r_latency_max = 5;
  u_link_tx.cpl_split = 0;
  fork
    u_master.read(0, OB_AXI_BASE[0] + 48'h100, 0);
    begin
      wait_for(0, from);
      wait_for(1, to);
    end
  join
  expect_latency("AR to MRd sop", from, to);
  wait_for(3, from);
  wait_for(6, to);
  expect_latency("final completion beat to RVALID", from, to);
  drain();
  fork
    u_master.write(0, OB_AXI_BASE[0] + 48'h200, 1);
    begin
      wait_for(2, from);
      wait_for(1, to);
    end
  join
  expect_latency("last W beat to MWr sop", from, to);
  drain();
  fork
    u_link_rx.send(u_link_rx.access(1'b1, IB_PCIE_BASE[0] + 64'h300, 64));
    begin
      wait_for(3, from);
      wait_for(4, to);
    end
  join
  expect_latency("tl_rx eop to AWVALID", from, to);
  drain();
  fork
    u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h300, 64));
    begin
      wait_for(3, from);
      wait_for(5, to);
    end
  join
  expect_latency("tl_rx eop to ARVALID", from, to);
  wait_for(7, from);
  wait_for(1, to);
  expect_latency("R beat completing a CplD to its sop", from, to);
endtask

// AW and W arrival orders
bit watch_writes;
longint aw_edges[$];
longint wlast_edges[$];
longint sop_edges[$];
longint stall_edges[$];

always @(posedge clk) begin
  if (watch_writes) begin
    if (s_axi_awvalid && s_axi_awready) aw_edges.push_back(edges);
    // wready may wait for AWVALID, so a W beat counts as stalled only once its AW has transferred
    if (s_axi_wvalid && s_axi_wready) begin
      if (s_axi_wlast) wlast_edges.push_back(edges);
    end else if (s_axi_wvalid && aw_edges.size() > wlast_edges.size() &&
                 aw_edges[wlast_edges.size()] < edges) begin
      stall_edges.push_back(edges);
    end
    if (tl_tx_valid && tl_tx_sop) sop_edges.push_back(edges);
  end
end

function automatic void clear_write_watch();
  aw_edges.delete();
  wlast_edges.delete();
  sop_edges.delete();
  stall_edges.delete();
endfunction

function automatic string edge_list(longint list[$]);
  string text = "";
  foreach (list[i]) text = {text, $sformatf("%s%0d", i == 0 ? "" : " ", list[i])};
  return text;
endfunction

task automatic expect_no_w_stall(string name);
  if (stall_edges.size() != 0)
    tb_error($sformatf("%s: wready low with wvalid held and its AW taken at edges %s (AW at %s, wlast at %s)",
                       name, edge_list(stall_edges), edge_list(aw_edges), edge_list(wlast_edges)));
endtask

// One burst alone. W is offered lead cycles after AW, or before it when lead is negative.
task automatic write_in_order(int len, int lead, int index);
  bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[0] + 48'h4000 + 48'(256 * index);
  string name;
  longint done;
  longint sop = -1;
  int waited = 0;

  clear_write_watch();
  watch_writes = 1'b1;
  u_master.w_early = 1'b1;
  u_master.aw_hold = 1'b1;
  u_master.w_hold = 1'b1;
  u_master.write(index % 4, addr, len);
  step(2);
  if (lead < 0) begin
    u_master.w_hold = 1'b0;
    step(-lead);
    u_master.aw_hold = 1'b0;
  end else begin
    u_master.aw_hold = 1'b0;
    step(lead);
    u_master.w_hold = 1'b0;
  end
  while ((wlast_edges.size() == 0 || aw_edges.size() == 0 || sop_edges.size() == 0) &&
         waited++ < 200)
    step(1);
  drain();
  watch_writes = 1'b0;
  u_master.w_early = 1'b0;

  if (lead == 0) name = $sformatf("%0d-beat burst, W offered with AW", len + 1);
  else
    name = $sformatf("%0d-beat burst, W offered %0d cycle%s %s AW", len + 1,
                     lead < 0 ? -lead : lead, (lead == 1 || lead == -1) ? "" : "s",
                     lead < 0 ? "before" : "after");
  if (aw_edges.size() != 1 || wlast_edges.size() != 1 || sop_edges.size() != 1) begin
    tb_error($sformatf("%s: AW at %s, wlast at %s, sop at %s", name, edge_list(aw_edges),
                       edge_list(wlast_edges), edge_list(sop_edges)));
    return;
  end
  // when every W beat came first, the burst is complete only once its AW transfers
  done = wlast_edges[0] > aw_edges[0] ? wlast_edges[0] : aw_edges[0];
  sop = sop_edges[0];
  if (sop <= done) tb_error($sformatf("%s: MWr sop at %0d, before the burst was complete at %0d",
                                      name, sop, done));
  expect_latency($sformatf("%s (AW at %0d, wlast at %0d), last of AW and W to MWr sop", name,
                           aw_edges[0], wlast_edges[0]), done, sop);
  expect_no_w_stall(name);
endtask

task automatic case_latency_w_order();
  int lengths[3] = '{0, 1, 7};
  int leads[6] = '{-3, -1, 0, 1, 2, 5};
  int train[6] = '{1, 0, 1, 7, 1, 1};
  int index = 0;
  perf_start();

  foreach (lengths[l])
    foreach (leads[k]) begin
      write_in_order(lengths[l], leads[k], index);
      index++;
    end

  // a train of bursts offered at once, AW and the first W beat together
  clear_write_watch();
  watch_writes = 1'b1;
  u_master.w_early = 1'b1;
  foreach (train[i]) u_master.write(i % 4, OB_AXI_BASE[0] + 48'h8000 + 48'(256 * i), train[i]);
  drain();
  watch_writes = 1'b0;
  u_master.w_early = 1'b0;
  figure("train of six bursts, W beats stalled after their AW", real'(stall_edges.size()),
         "cycles", "target 0");
  if (wlast_edges.size() != 6)
    tb_error($sformatf("train: %0d bursts completed on W, expected 6", wlast_edges.size()));
  expect_no_w_stall("train of six bursts");
endtask
