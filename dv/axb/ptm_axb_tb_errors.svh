// Bridge bench error tests, included in ptm_axb_tb

// results of a test: the model's prediction is compared first, then the bench's own figures
task automatic settle_and_read();
  drain();
  compare_results();
endtask

task automatic expect_log(int unsigned class_id, hdr_t hdr, bit check_hdr = 1'b1);
  if (err_log[0] != (32'h8000_0000 | class_id))
    tb_error($sformatf("ERR_LOG reads %08x, expected class %0d logged", err_log[0], class_id));
  if (check_hdr)
    for (int k = 0; k < 4; k++)
      if (err_log[k+1] != hdr[32*k+:32])
        tb_error($sformatf("ERR_LOG_HDR(%0d) reads %08x, expected %08x", k, err_log[k+1],
                           hdr[32*k+:32]));
endtask

task automatic expect_no_log();
  if (err_log[0] != 0) tb_error($sformatf("ERR_LOG reads %08x, expected nothing logged", err_log[0]));
endtask

function automatic read_result_c last_read();
  if (r_results.size() == 0) return null;
  return r_results[$];
endfunction

task automatic expect_read_resp(read_result_c r, bit [1:0] resp[$]);
  if (r == null) begin
    tb_error("no read completed");
    return;
  end
  foreach (resp[k])
    if (k >= r.resp.size() || r.resp[k] != resp[k])
      tb_error($sformatf("read #%0d beat %0d resp %0d, expected %0d", r.serial, k,
                         k < r.resp.size() ? int'(r.resp[k]) : -1, resp[k]));
endtask

// one request of the far end, waiting until its credits came back (or not)
task automatic send_settled(tlp_c t, bit credits_at_once = 1'b1);
  u_link_rx.send(t);
  while (rx_req_queue.size() > 0 || u_link_rx.now != null) step(1);
  step(5);
  if (credits_at_once && !u_link_rx.credits_back())
    tb_error($sformatf("credits of a dropped TLP not back within four cycles: %s", t.show()));
endtask

//----------------------------------------------------------------------------
// AXI requests on the slave port
//----------------------------------------------------------------------------

task automatic case_ob_refused();
  start();
  reg_write(AXB_CTRL, 0);
  step(4);
  u_master.write(0, OB_AXI_BASE[0], 3);
  u_master.read(1, OB_AXI_BASE[0], 3);
  drain();
  reg_write(AXB_CTRL, 1);
  set_link(1'b0);
  step(10);
  u_master.write(2, OB_AXI_BASE[1], 0, 2);
  u_master.read(3, OB_AXI_BASE[1] + 48'h44, 1, 2);
  drain();
  link_up();
  step(8);
  u_master.write(4, OB_AXI_BASE[0] + 48'h100, 1);
  u_master.read(5, OB_AXI_BASE[0] + 48'h100, 1);
  settle_and_read();
  expect_counter(CNT_REFUSED, 4);
  expect_counter(CNT_TX_MWR, 1);
  expect_error_bits(1 << ERR_REFUSED);
  expect_no_log();
  if (!irq) tb_error("irq low with ERR_REFUSED set and enabled");
  reg_write(AXB_ERR_STATUS, 1 << ERR_REFUSED);
  step(3);
  if (irq) tb_error("irq high after ERR_STATUS was cleared");
endtask

task automatic case_ob_burst();
  start();
  for (int kind = 0; kind < 4; kind++) begin
    axi_burst_c w;
    axi_burst_c r;
    if (kind == AXI_BURST_INCR) continue;
    w = u_master.make(1'b1, kind, OB_AXI_BASE[0] + 48'h200, 3, 5);
    r = u_master.make(1'b0, kind, OB_AXI_BASE[0] + 48'h200, 3, 5);
    w.burst = 2'(kind);
    r.burst = 2'(kind);
    u_master.push(w);
    u_master.push(r);
  end
  // the burst check comes before the window check
  begin
    axi_burst_c w = u_master.make(1'b1, 0, OB_AXI_BASE[3], 0, 5);
    w.burst = AXI_BURST_FIXED;
    u_master.push(w);
  end
  // beats wider than the bus count as a bad burst too
  for (int size = 6; size < 8; size++) begin
    axi_burst_c w = u_master.make(1'b1, 1, OB_AXI_BASE[0] + 48'h400, 1, 5);
    axi_burst_c r = u_master.make(1'b0, 2, OB_AXI_BASE[0] + 48'h400, 1, 5);
    w.size = size;
    r.size = size;
    u_master.push(w);
    u_master.push(r);
  end
  settle_and_read();
  expect_counter(CNT_S_AXI_ERR, 11);
  expect_counter(CNT_TX_MWR, 0);
  expect_counter(CNT_TX_MRD, 0);
  expect_error_bits(1 << ERR_S_BURST);
endtask

task automatic case_ob_decode();
  start();
  // a window whose size field is outside 12 to 47 never matches
  set_ob_window(3, 1'b1, OB_AXI_BASE[3], 11, OB_PCIE_BASE[3]);
  step(4);
  u_master.write(0, OB_AXI_BASE[3] + 48'h10, 1);
  u_master.read(1, OB_AXI_BASE[3] + 48'h10, 2);
  set_ob_window(3, 1'b1, OB_AXI_BASE[3], 48, OB_PCIE_BASE[3]);
  step(4);
  u_master.write(2, OB_AXI_BASE[3] + 48'h10, 1);
  u_master.read(3, OB_AXI_BASE[3] + 48'h10, 2);
  // beyond the 4 KB of window 2
  u_master.write(0, OB_AXI_BASE[2] + 48'h1000, 0);
  u_master.read(1, OB_AXI_BASE[2] + 48'h1000, 7, 3);
  settle_and_read();
  expect_counter(CNT_S_AXI_ERR, 6);
  expect_error_bits(1 << ERR_S_DECODE);
  expect_no_log();
  // the lowest-numbered window wins where two overlap: window 1 carries RO, window 3 not
  set_ob_window(3, 1'b1, OB_AXI_BASE[1], 12, OB_PCIE_BASE[1]);
  set_ob_window(0, 1'b1, OB_AXI_BASE[1], 12, OB_PCIE_BASE[1] + 64'h1000, 1'b1, 1'b1);
  step(4);
  tx_log.delete();
  tx_log_on = 1'b1;
  u_master.write(0, OB_AXI_BASE[1] + 48'h20, 0);
  drain();
  if (tx_log.size() != 1 || tx_log[0].address() != OB_PCIE_BASE[1] + 64'h1020 ||
      !tx_log[0].hdr[H_RO_BIT])
    tb_error("overlapping windows: the MWr did not take window 0");
  tx_log_on = 1'b0;
endtask

task automatic case_ob_exclusive();
  axi_burst_c w;
  axi_burst_c r;
  start();
  w = u_master.make(1'b1, 5, OB_AXI_BASE[0] + 48'h300, 1, 5);
  w.lock = 1'b1;
  r = u_master.make(1'b0, 6, OB_AXI_BASE[0] + 48'h300, 1, 5);
  r.lock = 1'b1;
  u_master.push(w);
  drain();
  u_master.push(r);
  settle_and_read();
  expect_error_bits(0);
  expect_read_resp(last_read(), '{AXI_OKAY, AXI_OKAY});
endtask

//----------------------------------------------------------------------------
// completions of outbound reads
//----------------------------------------------------------------------------

// a 256-byte read answered in 64-byte completions, the second one hit by the fault
task automatic faulted_read(fault_e fault, bit [AXI_ADDR_W-1:0] addr);
  int injected = u_link_tx.faults_done[fault];
  u_link_tx.cpl_split = 1;
  u_link_tx.cpl_rcb = 64;
  u_link_tx.fault_at = 1;
  u_link_tx.fault_next.push_back(fault);
  u_master.r_errors_ok = 1'b1;
  u_master.read(0, addr, 7);
  drain();
  if (u_link_tx.faults_done[fault] == injected) tb_error($sformatf("fault %s never happened", fault.name()));
endtask

task automatic case_cpl_status();
  tlp_c first;
  start();
  u_link_rx.rx_log_on = 1'b1;
  faulted_read(FAULT_UR, OB_AXI_BASE[0] + 48'h1000);
  first = u_link_rx.rx_log[1];
  expect_read_resp(last_read(), '{AXI_OKAY, AXI_OKAY, AXI_DECERR, AXI_DECERR, AXI_DECERR,
                                  AXI_DECERR, AXI_DECERR, AXI_DECERR});
  faulted_read(FAULT_CA, OB_AXI_BASE[0] + 48'h2000);
  expect_read_resp(last_read(), '{AXI_OKAY, AXI_OKAY, AXI_SLVERR, AXI_SLVERR, AXI_SLVERR,
                                  AXI_SLVERR, AXI_SLVERR, AXI_SLVERR});
  faulted_read(FAULT_OTHER_STATUS, OB_AXI_BASE[0] + 48'h3000);
  expect_read_resp(last_read(), '{AXI_OKAY, AXI_OKAY, AXI_SLVERR, AXI_SLVERR, AXI_SLVERR,
                                  AXI_SLVERR, AXI_SLVERR, AXI_SLVERR});
  settle_and_read();
  expect_counter(CNT_RX_UR, 1);
  expect_counter(CNT_RX_CA, 2);
  expect_counter(CNT_RX_CPL, 6);
  expect_error_bits(1 << ERR_CPL_STATUS);
  expect_log(ERR_CPL_STATUS, first.hdr);
endtask

task automatic case_cpl_poisoned();
  tlp_c hit;
  start();
  u_link_rx.rx_log_on = 1'b1;
  faulted_read(FAULT_POISON, OB_AXI_BASE[0] + 48'h1000);
  hit = u_link_rx.rx_log[1];
  expect_read_resp(last_read(), '{AXI_OKAY, AXI_OKAY, AXI_SLVERR, AXI_SLVERR, AXI_OKAY,
                                  AXI_OKAY, AXI_OKAY, AXI_OKAY});
  settle_and_read();
  expect_counter(CNT_POISONED, 1);
  expect_counter(CNT_RX_CPL, 4);
  expect_error_bits(1 << ERR_POISONED);
  expect_log(ERR_POISONED, hit.hdr);
endtask

task automatic case_cpl_malformed();
  tlp_c first;
  start();
  u_link_rx.rx_log_on = 1'b1;
  for (int kind = 0; kind < 5; kind++) begin
    u_link_tx.corrupt_kind = kind;
    faulted_read(FAULT_CORRUPT, OB_AXI_BASE[0] + 48'h1000 * (kind + 1));
    if (kind == 0) first = u_link_rx.rx_log[1];
    expect_read_resp(last_read(), '{AXI_OKAY, AXI_OKAY, AXI_OKAY, AXI_OKAY, AXI_OKAY,
                                    AXI_OKAY, AXI_OKAY, AXI_OKAY});
  end
  settle_and_read();
  expect_counter(CNT_MALFORMED, 5);
  expect_counter(CNT_RX_CPL, 25);
  expect_counter(CNT_CPL_TIMEOUT, 0);
  expect_error_bits(1 << ERR_MALFORMED);
  expect_log(ERR_MALFORMED, first.hdr);
endtask

// completions that match nothing: another requester ID, free tags, tags above 31, CplLk
task automatic case_cpl_unexpected();
  tlp_c sent_first;
  ptm_cpl_hdr_t c;
  start();
  for (int kind = 0; kind < 5; kind++) begin
    tlp_c t = new();
    c = '0;
    c.fmt = FMT_3DW_DATA;
    c.length = 1;
    c.byte_count = 4;
    c.requester_id = (kind == 0) ? 16'h0109 : cfg_req_id;
    c.tag = (kind == 2) ? 8'd32 : (kind == 3) ? 8'd200 : 8'd3;
    t.hdr = pack_cpl_hdr(c);
    if (kind == 4) t.hdr[H_TYPE_LSB+:5] = TYPE_CPL_LOCK;
    t.dw.push_back(32'h1234_5678);
    if (kind == 0) sent_first = t;
    rx_cpl_queue.push_back(t);
  end
  // and one for a tag that is outstanding, under the wrong requester ID
  u_link_tx.fault_next.push_back(FAULT_UNEXPECTED);
  u_link_tx.fault_at = 0;
  u_master.read(0, OB_AXI_BASE[0] + 48'h40, 0, 5);
  settle_and_read();
  expect_counter(CNT_UNEXPECTED_CPL, 6);
  expect_counter(CNT_RX_CPL, 7);
  expect_error_bits(1 << ERR_UNEXPECTED_CPL);
  expect_log(ERR_UNEXPECTED_CPL, sent_first.hdr);
  expect_read_resp(last_read(), '{AXI_OKAY});
endtask

//----------------------------------------------------------------------------
// requests from the link
//----------------------------------------------------------------------------

function automatic tlp_c raw(bit [2:0] fmt, bit [4:0] tlp_type, int length, bit [63:0] addr,
                             bit [3:0] first_be = 4'hF, bit [3:0] last_be = 4'hF);
  tlp_c t = u_link_rx.request(fmt[1], addr, length, first_be, last_be, 1'b0, 1'b0, tlp_type);
  t.hdr[H_FMT_LSB+:3] = fmt;
  return t;
endfunction

task automatic case_rx_malformed();
  bit [63:0] base = IB_PCIE_BASE[0];
  tlp_c first;
  tlp_c t;
  start(128);
  // a prefix and a reserved type
  first = raw(FMT_PREFIX, 5'b00000, 1, base);
  send_settled(first);
  send_settled(raw(FMT_3DW, 5'b00011, 1, base, 4'hF, 4'h0));
  // payload beats that disagree with Length, both ways
  t = u_link_rx.access(1'b1, base + 64'h100, 64);
  t.extra_beats = 1;
  send_settled(t);
  t = u_link_rx.access(1'b1, base + 64'h100, 64);
  t.extra_beats = -1;
  send_settled(t);
  t = u_link_rx.access(1'b0, base + 64'h100, 4);
  t.extra_beats = 1;
  send_settled(t);
  // 4 KB crossings, a write above MPS, and byte enables PCIe forbids
  send_settled(u_link_rx.request(1'b1, base + 64'hFFC, 2, 4'hF, 4'hF));
  send_settled(u_link_rx.request(1'b0, base + 64'h1FF8, 4, 4'hF, 4'hF));
  send_settled(u_link_rx.request(1'b1, base + 64'h200, 64, 4'hF, 4'hF));
  send_settled(u_link_rx.request(1'b1, base + 64'h300, 1, 4'hF, 4'h1));
  send_settled(u_link_rx.request(1'b1, base + 64'h300, 3, 4'h0, 4'hF));
  send_settled(u_link_rx.request(1'b0, base + 64'h300, 3, 4'hF, 4'h0));
  settle_and_read();
  expect_counter(CNT_MALFORMED, 11);
  expect_counter(CNT_RX_P, 8);
  expect_counter(CNT_RX_NP, 3);
  expect_counter(CNT_TX_CPL, 0);
  expect_error_bits(1 << ERR_MALFORMED);
  expect_log(ERR_MALFORMED, first.hdr);
  if (u_memory.aw_count != 0 || u_memory.ar_count != 0)
    tb_error("a malformed TLP reached the master port");
endtask

task automatic case_rx_unsupported();
  bit [63:0] base = IB_PCIE_BASE[0];
  tlp_c first;
  tlp_c t;
  start();
  // poisoned write, window misses, a disabled bridge, messages
  first = u_link_rx.request(1'b1, base + 64'h40, 2, 4'hF, 4'hF, 1'b0, 1'b1);
  send_settled(first);
  send_settled(u_link_rx.access(1'b1, IB_PCIE_BASE[3] + 64'h40, 8));
  send_settled(raw(FMT_4DW, 5'b10000, 1, 64'h0, 4'h0, 4'h0));
  send_settled(raw(FMT_4DW_DATA, 5'b10011, 2, 64'h0, 4'h0, 4'h0));
  u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[3] + 64'h41, 6));
  // every other request type gets UR
  u_link_rx.send(raw(FMT_3DW, TYPE_MEM_LOCK, 1, base, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW, TYPE_IO, 1, 64'h100, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW_DATA, TYPE_IO, 1, 64'h100, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW, TYPE_CFG0, 1, 64'h10, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW_DATA, TYPE_CFG0, 1, 64'h10, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW, TYPE_CFG1, 1, 64'h10, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW_DATA, TYPE_CFG1, 1, 64'h10, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW_DATA, TYPE_FETCH_ADD, 1, base, 4'hF, 4'h0));
  u_link_rx.send(raw(FMT_3DW_DATA, TYPE_SWAP, 2, base, 4'hF, 4'hF));
  u_link_rx.send(raw(FMT_3DW_DATA, TYPE_CAS, 2, base, 4'hF, 4'hF));
  drain();
  reg_write(AXB_CTRL, 0);
  step(4);
  send_settled(u_link_rx.access(1'b1, base + 64'h80, 16));
  u_link_rx.send(u_link_rx.access(1'b0, base + 64'h80, 16));
  settle_and_read();
  expect_counter(CNT_POISONED, 1);
  expect_counter(CNT_DROPPED_WR, 4);
  expect_counter(CNT_TX_UR, 12);
  expect_counter(CNT_TX_CPL, 12);
  expect_error_bits((1 << ERR_POISONED) | (1 << ERR_UNSUPPORTED));
  expect_log(ERR_POISONED, first.hdr);
  if (u_memory.aw_count != 0 || u_memory.ar_count != 0)
    tb_error("an unsupported request reached the master port");
endtask

task automatic case_rx_zero_length();
  bit [63:0] base = IB_PCIE_BASE[0];
  start();
  u_memory.b_latency_min = 200;
  u_memory.b_latency_max = 200;
  u_link_rx.send(u_link_rx.access(1'b1, base + 64'h200, 64));
  u_link_rx.send(u_link_rx.request(1'b1, base + 64'h240, 1, 4'h0, 4'h0));
  u_link_rx.send(u_link_rx.request(1'b0, base + 64'h240, 1, 4'h0, 4'h0));
  // the flush waits for the write's B
  step(100);
  if (u_link_rx.outstanding() == 0) tb_error("the flush completed before the write's B");
  settle_and_read();
  expect_counter(CNT_TX_CPL, 1);
  expect_error_bits(0);
  if (u_memory.aw_count != 1) tb_error($sformatf("%0d AW for one write", u_memory.aw_count));
endtask

// fills one credit class with the master port stalled, then sends one TLP beyond it
task automatic case_rx_overflow();
  bit [63:0] base = IB_PCIE_BASE[0];
  tlp_c over;
  start(256);
  u_link_rx.rx_log_on = 1'b1;
  // W may go ahead of AW, and the credits come back after the last W beat
  u_memory.aw_hold = 1'b1;
  u_memory.w_hold = 1'b1;
  u_memory.ar_hold = 1'b1;
  for (int k = 0; k < RX_PH_CREDITS; k++) u_link_rx.send(u_link_rx.access(1'b1, base + 64'(8 * k), 4));
  over = u_link_rx.access(1'b1, base + 64'h400, 4);
  over.ignore_credits = 1'b1;
  u_link_rx.send(over);
  for (int k = 0; k < RX_NPH_CREDITS; k++) u_link_rx.send(u_link_rx.access(1'b0, base + 64'(8 * k), 4));
  begin
    tlp_c t = u_link_rx.access(1'b0, base + 64'h400, 4);
    t.ignore_credits = 1'b1;
    u_link_rx.send(t);
  end
  step(200);
  drain();
  // data credits: sixteen writes of 256 bytes take all 256 PD credits
  u_memory.aw_hold = 1'b1;
  u_memory.w_hold = 1'b1;
  for (int k = 0; k < 16; k++) u_link_rx.send(u_link_rx.access(1'b1, base + 64'(256 * k), 256));
  begin
    tlp_c t = u_link_rx.access(1'b1, base + 64'h2000, 16);
    t.ignore_credits = 1'b1;
    u_link_rx.send(t);
  end
  step(300);
  settle_and_read();
  expect_counter(CNT_RX_OVERFLOW, 3);
  expect_counter(CNT_RX_P, RX_PH_CREDITS + 16);
  expect_counter(CNT_RX_NP, RX_NPH_CREDITS);
  expect_error_bits(1 << ERR_RX_OVERFLOW);
  expect_log(ERR_RX_OVERFLOW, over.hdr);
  if (u_link_rx.overflows_sent != 3) tb_error("the bench sent no overflow");
endtask

// SLVERR and DECERR on the master port, for writes and reads
task automatic case_m_axi_err();
  bit [63:0] base = IB_PCIE_BASE[0];
  start(256, 512, 64);
  u_memory.b_resp_next = '{AXI_SLVERR, AXI_OKAY, AXI_DECERR};
  for (int k = 0; k < 3; k++) u_link_rx.send(u_link_rx.access(1'b1, base + 64'(64 * k), 64));
  drain();
  u_memory.r_resp_next = '{AXI_SLVERR, AXI_OKAY, AXI_DECERR};
  for (int k = 0; k < 3; k++) u_link_rx.send(u_link_rx.access(1'b0, base + 64'(512 * k) + 64'h24, 400));
  settle_and_read();
  expect_counter(CNT_M_AXI_ERR, 4);
  expect_counter(CNT_TX_CA, 1);
  expect_counter(CNT_TX_UR, 1);
  expect_error_bits(1 << ERR_M_AXI);
  expect_no_log();
endtask
