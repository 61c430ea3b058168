// Bridge bench tests, included in ptm_axb_tb

task automatic case_smoke();
  int unsigned value;
  start();
  reg_read(AXB_ID, value);
  if (value != AXB_ID_VALUE) tb_error($sformatf("ID reads %08x", value));
  // the spec's translation example
  u_master.write(0, 48'h0000_8001_2344, 0, 2);
  u_master.read(1, 48'h0000_8001_2344, 0, 2);
  u_master.write(2, 48'h0000_8000_1080, 15, 5);
  u_master.read(3, 48'h0000_8000_1080, 15, 5);
  u_link_rx.send(u_link_rx.access(1'b1, IB_PCIE_BASE[0] + 64'h40, 64));
  u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h40, 64));
  drain();
  traffic(edges + 2000);
endtask

// random settings of the run: sizes, credits, latencies
task automatic random_settings();
  // data limits of at least one 512-byte TLP, as PCIe asks of a receiver
  u_link_tx.initial_credit = '{test_rng.range(2, 32), test_rng.range(32, 512),
                               test_rng.range(2, 16), 32, test_rng.range(2, 32), 512};
  u_link_tx.release_latency = test_rng.range(1, 40);
  u_link_tx.fc_delay = test_rng.range(0, 4);
  u_link_tx.cpl_split = test_rng.range(0, 2);
  u_link_tx.cpl_rcb = test_rng.percent(50) ? 64 : 128;
  u_link_tx.cpl_latency_min = test_rng.range(1, 20);
  u_link_tx.cpl_latency_max = u_link_tx.cpl_latency_min + test_rng.range(0, 100);
  u_memory.b_latency_min = test_rng.range(1, 10);
  u_memory.b_latency_max = u_memory.b_latency_min + test_rng.range(0, 60);
  u_memory.r_latency_min = test_rng.range(1, 10);
  u_memory.r_latency_max = u_memory.r_latency_min + test_rng.range(0, 60);
  u_master.w_early = test_rng.percent(50);
endtask

task automatic random_start();
  int mps = 128 << test_rng.range(0, 2);
  int mrrs = 128 << test_rng.range(0, 2);
  int rcb = test_rng.percent(50) ? 64 : 128;
  random_settings();
  start(mps, mrrs, rcb, 8192);
  $display("settings: MPS %0d MRRS %0d RCB %0d, far end RCB %0d split %0d", mps, mrrs, rcb,
           u_link_tx.cpl_rcb, u_link_tx.cpl_split);
endtask

task automatic case_random(int cycles, int pressure);
  random_start();
  backpressure(pressure);
  traffic(edges + cycles, 50, 50, 50, 50, 3);
endtask

// random traffic with error responses on the master port and faults at the far end
task automatic case_random_errors();
  random_start();
  backpressure(20);
  u_master.r_errors_ok = 1'b1;
  u_memory.b_error_pct = 5;
  u_memory.r_error_pct = 5;
  u_link_tx.fault_pct = 5;
  u_link_tx.fault_at = 0;
  traffic(edges + 20000, 50, 50, 50, 50, 3);
  u_memory.b_error_pct = 0;
  u_memory.r_error_pct = 0;
  u_link_tx.fault_pct = 0;
endtask

//----------------------------------------------------------------------------
// TLP formation
//----------------------------------------------------------------------------

task automatic expect_tlp(int index, bit [63:0] addr, int length, bit [3:0] first_be,
                          bit [3:0] last_be);
  ptm_req_hdr_t r;
  if (index >= tx_log.size()) begin
    tb_error($sformatf("TLP %0d missing: expected Length %0d at %016x", index, length, addr));
    return;
  end
  r = unpack_req_hdr(tx_log[index].hdr);
  if (r.address != addr || tx_log[index].length() != length || r.first_be != first_be ||
      r.last_be != last_be)
    tb_error($sformatf("TLP %0d is %016x Length %0d BE %b/%b, expected %016x Length %0d BE %b/%b",
                       index, r.address, tx_log[index].length(), r.first_be, r.last_be, addr,
                       length, first_be, last_be));
endtask

task automatic expect_tlp_count(int count);
  if (tx_log.size() != count)
    tb_error($sformatf("%0d TLPs on tl_tx, expected %0d", tx_log.size(), count));
endtask

task automatic log_tlps();
  drain();
  tx_log.delete();
  tx_log_on = 1'b1;
endtask

task automatic one_beat(bit [AXI_ADDR_W-1:0] addr, strb_t strobe, int size = 5, int len = 0);
  axi_burst_c b = u_master.make(1'b1, 0, addr, len, size, STRB_FULL);
  foreach (b.strb[k]) b.strb[k] = strobe;
  u_master.push(b);
  drain();
endtask

task automatic case_sparse_strobes();
  bit [63:0] far = OB_PCIE_BASE[0];
  start(256);
  // the spec's two examples
  log_tlps();
  one_beat(OB_AXI_BASE[0] + 48'h40, 32'h0000_F0FF);
  expect_tlp(0, far + 64'h40, 2, 4'hF, 4'hF);
  expect_tlp(1, far + 64'h4C, 1, 4'hF, 4'h0);
  expect_tlp_count(2);
  log_tlps();
  one_beat(OB_AXI_BASE[0] + 48'h40, 32'h0000_FF30);
  expect_tlp(0, far + 64'h44, 1, 4'h3, 4'h0);
  expect_tlp(1, far + 64'h48, 2, 4'hF, 4'hF);
  expect_tlp_count(2);
  // no strobe at all: no TLP, and still a B
  log_tlps();
  one_beat(OB_AXI_BASE[0] + 48'h80, 32'h0, 5, 3);
  expect_tlp_count(0);
  // a hole in the middle of a line closes the TLP, a QW-aligned pair stays one TLP
  log_tlps();
  one_beat(OB_AXI_BASE[0] + 48'hC0, 32'hFF0F_F0FF);
  expect_tlp(0, far + 64'hC0, 2, 4'hF, 4'hF);
  expect_tlp(1, far + 64'hCC, 2, 4'hF, 4'hF);
  expect_tlp(2, far + 64'hD8, 2, 4'hF, 4'hF);
  expect_tlp_count(3);
  tx_log_on = 1'b0;
  for (int k = 0; k < 200; k++) begin
    u_master.push(ob_burst(1'b1, 0, 'h4000, -1, test_rng.percent(50) ? STRB_SPARSE : STRB_RANDOM));
    if (test_rng.percent(30)) u_master.push(ob_burst(1'b0, 0, 'h4000));
    step(test_rng.range(0, 20));
  end
endtask

task automatic case_splits();
  bit [63:0] far = OB_PCIE_BASE[0];
  start(256, 128);
  // the spec's example: MPS 256, 512 bytes at 0x1080
  log_tlps();
  u_master.write(0, OB_AXI_BASE[0] + 48'h1080, 15);
  drain();
  expect_tlp(0, far + 64'h1080, 32, 4'hF, 4'hF);
  expect_tlp(1, far + 64'h1100, 64, 4'hF, 4'hF);
  expect_tlp(2, far + 64'h1200, 32, 4'hF, 4'hF);
  expect_tlp_count(3);
  // MRRS 128: the same bytes read as four MRds on 128-byte boundaries
  log_tlps();
  u_master.read(0, OB_AXI_BASE[0] + 48'h1080, 15);
  drain();
  for (int k = 0; k < 4; k++) expect_tlp(k, far + 64'h1080 + 64'(128 * k), 32, 4'hF, 4'hF);
  expect_tlp_count(4);
  // a whole page up to the 4 KB boundary, and the page after it, at MPS 512 and MRRS 512
  reg_write(AXB_MPS, SIZE_512);
  reg_write(AXB_MRRS, SIZE_512);
  step(4);
  log_tlps();
  u_master.write(0, OB_AXI_BASE[0] + 48'h2000, 127);
  u_master.write(0, OB_AXI_BASE[0] + 48'h3000, 0, 2);
  drain();
  u_master.read(0, OB_AXI_BASE[0] + 48'h2F00, 7);
  drain();
  for (int k = 0; k < 8; k++) expect_tlp(k, far + 64'h2000 + 64'(512 * k), 128, 4'hF, 4'hF);
  expect_tlp(8, far + 64'h3000, 1, 4'hF, 4'h0);
  expect_tlp(9, far + 64'h2F00, 64, 4'hF, 4'hF);
  tx_log_on = 1'b0;
  // random bursts at each MPS
  for (int code = 0; code < 3; code++) begin
    reg_write(AXB_MPS, code);
    reg_write(AXB_MRRS, 2 - code);
    step(4);
    for (int k = 0; k < 60; k++) begin
      u_master.push(ob_burst(1'b1, 0, 'h8000, 5, STRB_FULL, 128));
      u_master.push(ob_burst(1'b0, 0, 'h8000, 5, STRB_FULL, 128));
      u_link_rx.send(ib_request(1'b1));
      u_link_rx.send(ib_request(1'b0, 0, 4096 - 64));
      step(test_rng.range(0, 30));
    end
    drain();
  end
endtask

task automatic case_narrow();
  bit [63:0] far = OB_PCIE_BASE[0];
  start(256);
  // byte beats that fill one DW merge into one TLP
  log_tlps();
  u_master.write(0, OB_AXI_BASE[0] + 48'h100, 3, 0);
  drain();
  expect_tlp(0, far + 64'h100, 1, 4'hF, 4'h0);
  expect_tlp_count(1);
  // halfword beats from 0x102 to 0x109
  log_tlps();
  u_master.write(0, OB_AXI_BASE[0] + 48'h102, 3, 1);
  drain();
  expect_tlp(0, far + 64'h100, 3, 4'hC, 4'h3);
  expect_tlp_count(1);
  // an unaligned line burst starts at its first byte
  log_tlps();
  u_master.write(0, OB_AXI_BASE[0] + 48'h205, 1, 5);
  drain();
  expect_tlp(0, far + 64'h204, 15, 4'hE, 4'hF);
  expect_tlp_count(1);
  tx_log_on = 1'b0;
  for (int k = 0; k < 300; k++) begin
    int size = test_rng.range(0, 4);
    u_master.push(ob_burst(1'b1, 0, 'h2000, size, strobe_e'(test_rng.range(0, 2)), 32));
    u_master.push(ob_burst(1'b0, 0, 'h2000, size, STRB_FULL, 32));
    step(test_rng.range(0, 10));
  end
endtask

// completions split at the far end's RCB for outbound reads, and the bridge's own split of
// inbound reads at its RCB
task automatic case_rcb(int rcb);
  start(128, 512, rcb);
  u_link_tx.cpl_rcb = rcb;
  u_link_tx.cpl_split = 1;
  for (int k = 0; k < 40; k++) u_master.push(ob_burst(1'b0, 0, 'h8000, -1, STRB_FULL, 32));
  drain();
  u_link_tx.cpl_split = 2;
  // the spec's example of an inbound read: 256 bytes at 0x1020
  u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h1020, 256));
  for (int k = 0; k < 60; k++) begin
    u_master.push(ob_burst(1'b0, 0, 'h8000, -1, STRB_FULL, 32));
    u_link_rx.send(ib_request(1'b0, 0, 1024));
    step(test_rng.range(0, 20));
  end
  drain();
  reg_write(AXB_MPS, SIZE_512);
  step(4);
  for (int k = 0; k < 30; k++) u_link_rx.send(ib_request(1'b0, 0, 2048));
endtask

//----------------------------------------------------------------------------
// completion timeout
//----------------------------------------------------------------------------

// a one-line read whose completion the far end keeps, and the tag it got
task automatic withheld_read(bit [AXI_ADDR_W-1:0] addr, output int tag);
  u_link_tx.fault_next.push_back(FAULT_WITHHOLD);
  u_master.read(0, addr, 0);
  while (u_link_tx.withheld() == 0) step(1);
  tag = -1;
  foreach (u_link_tx.outstanding[t])
    if (u_link_tx.outstanding[t].fault == FAULT_WITHHOLD) tag = t;
endtask

task automatic case_cpl_timeout();
  int timeout = 300;
  int tag;
  longint sent;
  longint answered;
  int unsigned status;
  start(256, 512, 64, timeout);
  u_master.r_errors_ok = 1'b1;
  withheld_read(OB_AXI_BASE[0] + 48'h500, tag);
  sent = u_link_tx.outstanding[tag].sop_edge;
  while (u_master.r_wait.size() > 0) step(1);
  answered = last_read().first_edge;
  expect_read_resp(last_read(), '{AXI_SLVERR});
  if (answered - sent < timeout - 2 || answered - sent > 2 * timeout + 2 + 8)
    tb_error($sformatf("timeout answered %0d edges after the MRd, period %0d", answered - sent,
                       timeout));
  figure("completion timeout, MRd sop to R", real'(answered - sent), "cycles",
         $sformatf("between %0d and %0d", timeout, 2 * timeout));
  reg_read(AXB_STATUS, status);
  if (status[21:16] != 1) tb_error($sformatf("STATUS shows %0d tags in quarantine", status[21:16]));
  step(timeout + 10);
  reg_read(AXB_STATUS, status);
  if (status[21:16] != 0) tb_error("the tag stayed in quarantine past the next tick");
  // a request whose MRd waits for credits does not time out
  u_link_tx.credit_hold[FC_NPH] = 1'b1;
  for (int k = 0; k < 40; k++) u_master.read(0, OB_AXI_BASE[0] + 48'h600, 0);
  step(3 * timeout);
  u_link_tx.credit_hold[FC_NPH] = 1'b0;
  settle_and_read();
  expect_counter(CNT_CPL_TIMEOUT, 1);
  expect_error_bits(1 << ERR_CPL_TIMEOUT);
  expect_no_log();
endtask

// B4: tag 7 times out, reads go on at once, and its late completion comes during quarantine
task automatic case_tag_reuse();
  int timeout = 400;
  int tag;
  far_req_c late;
  start(256, 512, 64, timeout);
  u_master.r_errors_ok = 1'b1;
  for (int k = 0; k < 7; k++) u_master.read(0, OB_AXI_BASE[0] + 48'h700, 0);
  drain();
  withheld_read(OB_AXI_BASE[0] + 48'h700, tag);
  if (tag != 7) tb_error($sformatf("the eighth read after reset took tag %0d", tag));
  late = u_link_tx.outstanding[tag];
  while (u_master.r_wait.size() > 0) step(1);
  // new data where the old read pointed, then reads of the same size and lower address
  u_master.r_errors_ok = 1'b0;
  u_master.write(0, OB_AXI_BASE[0] + 48'h700, 0);
  for (int k = 0; k < 40; k++) u_master.read(0, OB_AXI_BASE[0] + 48'h700, 0);
  step(timeout / 2);
  late.fault = FAULT_NONE;
  u_link_tx.answer(late);
  if (u_link_tx.outstanding.exists(tag) && u_link_tx.outstanding[tag] == late)
    u_link_tx.outstanding.delete(tag);
  settle_and_read();
  expect_counter(CNT_CPL_TIMEOUT, 1);
  expect_counter(CNT_UNEXPECTED_CPL, 1);
  expect_error_bits((1 << ERR_CPL_TIMEOUT) | (1 << ERR_UNEXPECTED_CPL));
endtask

// a completion whose sop lands within two cycles of the tick that times its request out
task automatic case_cpl_at_timeout();
  int timeout = 200;
  int slverr_reads = 0;
  results_free = 1'b1;
  start(256, 512, 64, timeout);
  u_master.r_errors_ok = 1'b1;
  for (int offset = -2; offset <= 2; offset++) begin
    int tag;
    longint sop;
    longint first_tick;
    read_result_c r;
    withheld_read(OB_AXI_BASE[0] + 48'h900, tag);
    sop = u_link_tx.outstanding[tag].sop_edge;
    first_tick = timeout_write_edge + ((sop - timeout_write_edge) / timeout + 1) * timeout;
    u_link_tx.cpl_at_edge = first_tick + timeout + offset - 1;
    u_link_tx.release_withheld();
    while (u_master.r_wait.size() > 0) step(1);
    r = last_read();
    if (r.resp[0] != AXI_OKAY && r.resp[0] != AXI_SLVERR)
      tb_error($sformatf("read at offset %0d answered %0d", offset, r.resp[0]));
    if (r.resp[0] == AXI_SLVERR) slverr_reads++;
    $display("completion at tick offset %0d: %s", offset, r.resp[0] == AXI_OKAY ? "taken" : "late");
    step(2 * timeout + 10);
  end
  settle_and_read();
  expect_counter(CNT_CPL_TIMEOUT, slverr_reads);
  expect_counter(CNT_UNEXPECTED_CPL, slverr_reads);
endtask

//----------------------------------------------------------------------------
// registers
//----------------------------------------------------------------------------

task automatic expect_reg(int unsigned addr, int unsigned want);
  int unsigned value;
  reg_read(addr, value);
  if (value != want) tb_error($sformatf("register %03x reads %08x, expected %08x", addr, value, want));
endtask

task automatic case_registers();
  int unsigned value;
  int unsigned outside[8] = '{'h044, 'h0FC, 'h114, 'h1F4, 'h258, 'hFFC, 'h005, 'h032};
  reset_dut();
  step(2);
  // reset values
  expect_reg(AXB_ID, AXB_ID_VALUE);
  expect_reg(AXB_CTRL, 0);
  expect_reg(AXB_IRQ_EN, 0);
  expect_reg(AXB_ERR_STATUS, 0);
  expect_reg(AXB_ERR_LOG, 0);
  expect_reg(AXB_REQ_ID, 0);
  expect_reg(AXB_MPS, 0);
  expect_reg(AXB_MRRS, 2);
  expect_reg(AXB_RCB, 0);
  expect_reg(AXB_CPL_TIMEOUT, 16384);
  for (int n = 0; n < CNT_NUM; n++) expect_reg(AXB_CNT_BASE + 4 * n, 0);
  for (int n = 0; n < WINDOWS; n++)
    for (int w = 0; w < 5; w++) begin
      expect_reg(window_reg(1'b0, n, 4 * w), 0);
      expect_reg(window_reg(1'b1, n, 4 * w), 0);
    end
  // bits not listed read 0
  reg_write(AXB_CTRL, 32'hFFFF_FFFF);
  expect_reg(AXB_CTRL, 1);
  reg_write(AXB_IRQ_EN, 32'hFFFF_FFFF);
  expect_reg(AXB_IRQ_EN, 32'hFFF);
  reg_write(AXB_REQ_ID, 32'hFFFF_FFFF);
  expect_reg(AXB_REQ_ID, 32'hFFFF);
  reg_write(AXB_RCB, 32'hFFFF_FFFF);
  expect_reg(AXB_RCB, 1);
  reg_write(AXB_CPL_TIMEOUT, 32'hFFFF_FFFF);
  expect_reg(AXB_CPL_TIMEOUT, 32'hFF_FFFF);
  for (int n = 0; n < WINDOWS; n++) begin
    int unsigned ob_keep[5] = '{32'h3F07, 32'hFFFF_F000, 32'hFFFF, 32'hFFFF_F000, 32'hFFFF_FFFF};
    int unsigned ib_keep[5] = '{32'h3F01, 32'hFFFF_F000, 32'hFFFF_FFFF, 32'hFFFF_F000, 32'hFFFF};
    for (int w = 0; w < 5; w++) begin
      reg_write(window_reg(1'b0, n, 4 * w), 32'hFFFF_FFFF);
      expect_reg(window_reg(1'b0, n, 4 * w), ob_keep[w]);
      reg_write(window_reg(1'b1, n, 4 * w), 32'hFFFF_FFFF);
      expect_reg(window_reg(1'b1, n, 4 * w), ib_keep[w]);
      reg_write(window_reg(1'b0, n, 4 * w), 0);
      reg_write(window_reg(1'b1, n, 4 * w), 0);
    end
  end
  // a size code of 3 leaves MPS and MRRS alone
  reg_write(AXB_MPS, 1);
  reg_write(AXB_MPS, 3);
  expect_reg(AXB_MPS, 1);
  reg_write(AXB_MRRS, 3);
  expect_reg(AXB_MRRS, 2);
  // byte strobes
  reg_write(AXB_REQ_ID, 32'h0000_1234);
  reg_write(AXB_REQ_ID, 32'h0000_AB00, 4'b0010);
  expect_reg(AXB_REQ_ID, 32'hAB34);
  reg_write(AXB_CPL_TIMEOUT, 32'h0012_3456, 4'b0100);
  expect_reg(AXB_CPL_TIMEOUT, 32'h12FFFF);
  // read-only registers ignore writes
  reg_write(AXB_ID, 0);
  expect_reg(AXB_ID, AXB_ID_VALUE);
  // outside the map or not word-aligned: pslverr, read data 0, nothing written
  foreach (outside[i]) begin
    int unsigned addr = outside[i];
    reg_write(addr, 32'hFFFF_FFFF, 4'hF, 1'b1);
    reg_read(addr, value, 1'b1);
    if (value != 0) tb_error($sformatf("a read of %03x outside the map returned %08x", addr, value));
  end
  expect_reg(AXB_REQ_ID, 32'hAB34);
  // W1C status and the irq that follows it
  reg_write(AXB_CTRL, 0);
  reg_write(AXB_IRQ_EN, 1 << ERR_REFUSED);
  configure();
  reg_write(AXB_CTRL, 0);
  step(4);
  u_master.write(0, OB_AXI_BASE[0], 0);
  drain();
  step(4);
  expect_reg(AXB_ERR_STATUS, 1 << ERR_REFUSED);
  if (!irq) tb_error("irq low with ERR_REFUSED set and enabled");
  reg_write(AXB_ERR_STATUS, 1 << ERR_MALFORMED);
  expect_reg(AXB_ERR_STATUS, 1 << ERR_REFUSED);
  reg_write(AXB_IRQ_EN, 0);
  step(2);
  if (irq) tb_error("irq high with IRQ_EN clear");
  reg_write(AXB_ERR_STATUS, 1 << ERR_REFUSED);
  expect_reg(AXB_ERR_STATUS, 0);
  // any write clears a counter
  expect_reg(AXB_CNT_BASE + 4 * CNT_REFUSED, 1);
  reg_write(AXB_CNT_BASE + 4 * CNT_REFUSED, 32'h0, 4'h0);
  expect_reg(AXB_CNT_BASE + 4 * CNT_REFUSED, 0);
  // STATUS shows the link
  reg_read(AXB_STATUS, value);
  if (value[0] != 0) tb_error("STATUS shows the link up while it is down");
  set_link(1'b1);
  step(3);
  reg_read(AXB_STATUS, value);
  if (value[0] != 1 || value[1] != 1) tb_error($sformatf("STATUS reads %08x with the link up", value));
endtask

//----------------------------------------------------------------------------
// the list
//----------------------------------------------------------------------------

task automatic run_case(string test);
  case (test)
    "axb_smoke": case_smoke();
    "axb_registers": case_registers();
    "axb_random": case_random(30000, 25);
    "axb_random_busy": case_random(30000, 60);
    "axb_random_init": case_random(5000, 25);
    "axb_random_errors": case_random_errors();
    "axb_ob_refused": case_ob_refused();
    "axb_ob_burst": case_ob_burst();
    "axb_ob_decode": case_ob_decode();
    "axb_ob_exclusive": case_ob_exclusive();
    "axb_cpl_status": case_cpl_status();
    "axb_cpl_poisoned": case_cpl_poisoned();
    "axb_cpl_malformed": case_cpl_malformed();
    "axb_cpl_unexpected": case_cpl_unexpected();
    "axb_rx_malformed": case_rx_malformed();
    "axb_rx_unsupported": case_rx_unsupported();
    "axb_rx_zero_length": case_rx_zero_length();
    "axb_rx_overflow": case_rx_overflow();
    "axb_m_axi_err": case_m_axi_err();
    "axb_sparse_strobes": case_sparse_strobes();
    "axb_splits": case_splits();
    "axb_narrow": case_narrow();
    "axb_rcb64": case_rcb(64);
    "axb_rcb128": case_rcb(128);
    "axb_cpl_timeout": case_cpl_timeout();
    "axb_cpl_at_timeout": case_cpl_at_timeout();
    "axb_cpl_gate": case_cpl_gate();
    "axb_tx_credits": case_tx_credits();
    "axb_ro_read_outbound": case_ro_read_outbound();
    "axb_ro_read_inbound": case_ro_read_inbound();
    "axb_data_flag": case_data_flag();
    "axb_buffers_full_link": case_buffers_full_link();
    "axb_tag_reuse": case_tag_reuse();
    "axb_order_mrd_after_p": case_order_mrd_after_p();
    "axb_order_cpl_after_p": case_order_cpl_after_p();
    "axb_gate_wrap_inbound": case_gate_wrap_inbound();
    "axb_gate_wrap_outbound": case_gate_wrap_outbound();
    "axb_mrd_wait_wrap": case_mrd_wait_wrap();
    "axb_b_count_wrap": case_b_count_wrap();
    "axb_link_discard_done": case_link_discard_done();
    "axb_link_discard_sessions": case_link_discard_sessions();
    "axb_fc_init_wait": case_fc_init_wait();
    "axb_link_owed_credits": case_link_owed_credits();
    "axb_link_flap": case_link_flap();
    "axb_disable": case_disable();
    "axb_registers_live": case_registers_live();
    "axb_reset_mid": case_reset_mid();
    "axb_reset_mid_init": case_reset_mid();
    "axb_reset_first_cycle": case_reset_first_cycle();
    "axb_rx_read_4k": case_rx_read_4k();
    "axb_rx_overflow_edge": case_rx_overflow_edge();
    "axb_tx_pd_credits": case_tx_pd_credits();
    "axb_tag_rank_wrap": case_tag_rank_wrap();
    "axb_perf_ob_write": case_perf_ob_write();
    "axb_perf_ob_read": case_perf_ob_read();
    "axb_perf_ib_write": case_perf_ib_write();
    "axb_perf_ib_read": case_perf_ib_read();
    "axb_perf_mixed": case_perf_mixed();
    "axb_latency": case_latency();
    "axb_latency_w_order": case_latency_w_order();
    "axb_np_no_ar_run": case_np_no_ar_run();
    default: $fatal(1, "no test named %s", test);
  endcase
endtask
