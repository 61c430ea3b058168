// Bridge bench ordering, mode and reset tests, included in ptm_axb_tb

//----------------------------------------------------------------------------
// review rows B1 to B3
//----------------------------------------------------------------------------

// B1 outbound: an RO window, P credits used up, a write (B OKAY on queueing) and a read of it
task automatic case_ro_read_outbound();
  bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[1] + 48'h400;
  longint reads_before;
  u_link_tx.initial_credit[FC_PH] = 2;
  u_link_tx.initial_credit[FC_PD] = 64;
  start();
  u_link_tx.credit_hold[FC_PH] = 1'b1;
  u_link_tx.credit_hold[FC_PD] = 1'b1;
  u_master.write(0, OB_AXI_BASE[1] + 48'h100, 0);
  u_master.write(0, OB_AXI_BASE[1] + 48'h200, 0);
  u_master.write(1, addr, 1);
  while (u_master.b_wait.size() > 0 || u_master.aw_queue.size() > 0) step(1);
  reads_before = u_link_tx.mrd_count;
  u_master.read(2, addr, 1);
  step(300);
  if (u_link_tx.mrd_count != reads_before)
    tb_error("the MRd of an RO window left ahead of an earlier MWr held by PH credits");
  u_link_tx.credit_hold = '0;
  drain();
  if (last_read() == null || last_read().resp[0] != AXI_OKAY)
    tb_error("the read of the written line failed");
  else if (u_master.bytes_checked < 64) tb_error("the read after the write was not checked");
endtask

// B1 inbound: MWr X then MRd X with RO; the AR waits for the write's B
task automatic case_ro_read_inbound();
  bit [63:0] addr = IB_PCIE_BASE[1] + 64'h800;
  start();
  for (int round = 0; round < 20; round++) begin
    u_memory.b_hold = 1'b1;
    u_link_rx.send(u_link_rx.access(1'b1, addr + 64'(16 * round), 128));
    u_link_rx.send(u_link_rx.access(1'b0, addr + 64'(16 * round), 128, 1'b1));
    step(150);
    if (u_memory.ar_count != round)
      tb_error($sformatf("round %0d: the AR of an RO read left before the write's B", round));
    u_memory.b_hold = 1'b0;
    drain();
  end
endtask

// B2: data in one window, then a flag in another, under a memory that reorders such writes
task automatic case_data_flag();
  start(256);
  u_memory.b_latency_min = 1;
  u_memory.b_latency_max = 80;
  for (int round = 0; round < 40; round++) begin
    int data_serial;
    int flag_serial;
    int data_at = -1;
    int flag_at = -1;
    u_memory.commit_order.delete();
    u_link_rx.send(u_link_rx.access(1'b1, IB_PCIE_BASE[0] + 64'(256 * (round % 8)), 256));
    u_link_rx.send(u_link_rx.access(1'b1, IB_PCIE_BASE[2] + 64'h10, 4));
    drain();
    data_serial = ib_writes[ib_writes.size()-2].serial;
    flag_serial = ib_writes[ib_writes.size()-1].serial;
    foreach (u_memory.commit_order[i]) begin
      if (u_memory.commit_order[i] == data_serial) data_at = i;
      if (u_memory.commit_order[i] == flag_serial) flag_at = i;
    end
    if (data_at < 0 || flag_at < 0 || flag_at < data_at)
      tb_error($sformatf("round %0d: the flag committed before the data", round));
  end
  // and the same with traffic to both windows
  u_memory.b_latency_max = 40;
  for (int k = 0; k < 200; k++) begin
    u_link_rx.send(ib_request(1'b1, 0, 256, 'h1000));
    step(test_rng.range(0, 6));
  end
endtask

// B3: inbound buffers full behind a stalled AW, link down and up, then a full window again
task automatic case_buffers_full_link();
  bit [63:0] base = IB_PCIE_BASE[0];
  results_free = 1'b1;
  start(256);
  u_memory.aw_hold = 1'b1;
  for (int k = 0; k < 16; k++) u_link_rx.send(u_link_rx.access(1'b1, base + 64'(256 * k), 256));
  for (int k = 0; k < RX_NPH_CREDITS; k++)
    u_link_rx.send(u_link_rx.access(1'b0, base + 64'(256 * k), 64));
  while (rx_req_queue.size() > 0 || u_link_rx.now != null) step(1);
  step(20);
  set_link(1'b0);
  step(30);
  // the write whose AW is up must finish before the buffers report empty
  if (tl_rx_buffers_empty && m_axi_awvalid) tb_error("buffers empty while an AW waits");
  u_memory.aw_hold = 1'b0;
  link_up();
  for (int k = 0; k < 16; k++)
    u_link_rx.send(u_link_rx.access(1'b1, base + 64'h4000 + 64'(256 * k), 256));
  for (int k = 0; k < RX_NPH_CREDITS; k++)
    u_link_rx.send(u_link_rx.access(1'b0, base + 64'h4000 + 64'(256 * k), 64));
  settle_and_read();
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_counter(CNT_RX_DISCARD, 31, 32);
  expect_counter(CNT_RX_P, 32);
  expect_counter(CNT_RX_NP, 2 * RX_NPH_CREDITS);
  if ((err_status & (1 << ERR_LINK_DOWN)) == 0) tb_error("ERR_LINK_DOWN not set");
  if ((err_status & (1 << ERR_RX_OVERFLOW)) != 0) tb_error("an overflow after link up");
endtask

// completions wait for earlier inbound writes' B unless they carry RO
task automatic case_cpl_gate();
  start();
  for (int ro = 0; ro < 2; ro++) begin
    longint r_before;
    u_link_tx.cpl_ro_mode = ro ? 2 : 1;
    u_link_tx.cpl_latency_min = 60;
    u_link_tx.cpl_latency_max = 60;
    u_master.read(0, OB_AXI_BASE[0] + 48'h3000, 3);
    step(30);
    u_memory.b_hold = 1'b1;
    u_link_rx.send(u_link_rx.access(1'b1, IB_PCIE_BASE[0] + 64'h100, 64));
    r_before = u_master.r_beats;
    step(200);
    if (ro == 0 && u_master.r_beats != r_before)
      tb_error("R data of a completion passed an earlier inbound write without its B");
    if (ro != 0 && u_master.r_beats == r_before)
      tb_error("an RO completion waited for an inbound write's B");
    u_memory.b_hold = 1'b0;
    drain();
  end
  u_link_tx.cpl_ro_mode = 0;
endtask

// A class without transmit credits never blocks another, and the limits wrap. P is not held
// here, since NP and Cpl entries wait for earlier P by the ordering rules.
task automatic case_tx_credits();
  u_link_tx.initial_credit = '{4, 64, 2, 32, 4, 64};
  u_link_tx.release_latency = 20;
  u_link_tx.fc_delay = 3;
  start();
  for (int n = FC_NPH; n <= FC_CPLH; n += 2) begin
    longint mwr = u_link_tx.mwr_count;
    longint mrd = u_link_tx.mrd_count;
    longint cpl = u_link_tx.cpl_count;
    u_link_tx.credit_hold[n] = 1'b1;
    u_link_tx.credit_hold[n+1] = 1'b1;
    traffic(edges + 3000, 60, 60, 0, 60);
    if (u_link_tx.mwr_count - mwr < 20)
      tb_error($sformatf("MWr stalled while credit class %0d was held", n));
    if (n != FC_NPH && u_link_tx.mrd_count - mrd < 20)
      tb_error($sformatf("MRd stalled while credit class %0d was held", n));
    if (n != FC_CPLH && u_link_tx.cpl_count - cpl < 20)
      tb_error($sformatf("completions stalled while credit class %0d was held", n));
    u_link_tx.credit_hold = '0;
    drain();
  end
  // infinite flags on some classes, small limits on the others
  u_link_tx.infinite = 6'b110011;
  traffic(edges + 4000);
endtask

//----------------------------------------------------------------------------
// mode changes
//----------------------------------------------------------------------------

// Writes accepted around a link down may be lost, so their bytes become optional, and those
// the link never carried are forgotten when it comes back.
task automatic link_flap(int down_cycles);
  int last_serial;
  set_link(1'b0);
  step(3);
  last_serial = u_master.serial;
  foreach (ob_expect[a, i]) ob_expect[a][i].optional = 1'b1;
  step(down_cycles);
  link_up();
  foreach (ob_expect[a]) begin
    for (int i = ob_expect[a].size() - 1; i >= 0; i--)
      if (ob_expect[a][i].optional && ob_expect[a][i].burst <= last_serial) ob_expect[a].delete(i);
    if (ob_expect[a].size() == 0) ob_expect.delete(a);
  end
endtask

task automatic case_link_flap();
  results_free = 1'b1;
  random_start();
  backpressure(20);
  for (int round = 0; round < 8; round++) begin
    traffic(edges + test_rng.range(200, 1500));
    link_flap(test_rng.range(5, 300));
  end
  traffic(edges + 1000);
endtask

task automatic case_disable();
  results_free = 1'b1;
  random_start();
  backpressure(20);
  for (int round = 0; round < 8; round++) begin
    traffic(edges + test_rng.range(200, 1500), 50, 50, 50, 50, 0, 1'b1, 3);
    reg_write(AXB_CTRL, 0);
    traffic(edges + test_rng.range(5, 300));
    reg_write(AXB_CTRL, 1);
  end
  traffic(edges + 1000);
endtask

// every register written while traffic runs; windows keep their places
task automatic case_registers_live();
  longint stop;
  results_free = 1'b1;
  random_start();
  backpressure(20);
  u_link_tx.check_attributes = 1'b0;
  // a new REQ_ID turns the completions of reads in flight into unexpected ones
  u_master.r_errors_ok = 1'b1;
  stop = edges + 19000;
  fork
    traffic(edges + 20000);
    begin
      while (edges < stop) begin
        int pick = test_rng.range(0, 12);
        int n = test_rng.range(0, 2);
        case (pick)
          0: reg_write(AXB_MPS, test_rng.range(0, 3));
          1: reg_write(AXB_MRRS, test_rng.range(0, 3));
          2: reg_write(AXB_RCB, test_rng.range(0, 1));
          3: reg_write(AXB_REQ_ID, test_rng.range(0, 'hFFFF));
          4: reg_write(AXB_CPL_TIMEOUT, test_rng.range(4000, 9000));
          5: reg_write(AXB_IRQ_EN, test_rng.range(0, 'hFFF));
          6: reg_write(AXB_ERR_STATUS, test_rng.range(0, 'hFFF));
          7: reg_write(AXB_ERR_LOG, 0);
          8: reg_write(AXB_CNT_BASE + 4 * test_rng.range(0, CNT_NUM - 1), 0);
          9: reg_write(window_reg(1'b0, n, WIN_CTRL), (OB_SIZE[n] << WIN_SIZE_LSB) |
                                                      (test_rng.range(0, 3) << WIN_RO_BIT) | 1);
          10: begin
            int unsigned addr = window_reg(test_rng.percent(50), n, 4 * test_rng.range(1, 4));
            reg_write(addr, reg_word.exists(addr) ? reg_word[addr] : 0);
          end
          11: reg_write(window_reg(1'b1, n, WIN_CTRL), (IB_SIZE[n] << WIN_SIZE_LSB) | 1);
          default: reg_write(AXB_CTRL, 1);
        endcase
        step(test_rng.range(1, 200));
      end
    end
  join
endtask

// reset with traffic in flight, twice, and traffic after each
task automatic case_reset_mid();
  random_start();
  backpressure(20);
  for (int round = 0; round < 3; round++) begin
    traffic(edges + test_rng.range(300, 2000));
    reset_dut(test_rng.range(1, 6));
    configure(256, 512, 64, 1'b1, 8192);
    link_up();
    step(8);
  end
  traffic(edges + 1000);
endtask

// an access on every port in the first cycle after reset: AXI is refused, the APB write lands
task automatic case_reset_first_cycle();
  tlp_c t;
  start();
  traffic(edges + 500);
  @(negedge clk);
  rst_n = 1'b0;
  step(3);
  forget_traffic();
  reg_word.delete();
  foreach (ob_win[n]) ob_win[n] = '{default: 0};
  foreach (ib_win[n]) ib_win[n] = '{default: 0};
  cfg_enable = 1'b0;
  u_master.offer_at_rise = 1'b1;
  u_link_rx.gap_pct = 0;
  u_link_rx.beat_gap_pct = 0;
  b_results.delete();
  r_results.delete();
  u_master.write(3, OB_AXI_BASE[0] + 48'h40, 0);
  u_master.read(4, OB_AXI_BASE[0] + 48'h40, 0);
  // The first edge that samples rst_n high ends the reset, so the first ordinary cycle is the
  // one sampled at the edge after it: the APB access, the AXI handshakes and the tl_rx beat.
  @(negedge clk);
  rst_n = 1'b1;
  psel = 1'b1;
  pwrite = 1'b1;
  paddr = AXB_IRQ_EN;
  pwdata = 32'h0000_0FFF;
  pstrb = 4'hF;
  t = u_link_rx.access(1'b1, IB_PCIE_BASE[0] + 64'h40, 16);
  u_link_rx.send(t);
  @(negedge clk);
  penable = 1'b1;
  @(posedge clk);
  if (!pready || !s_axi_awvalid || !s_axi_awready || !s_axi_arvalid || !s_axi_arready ||
      !tl_rx_valid || !tl_rx_sop)
    tb_error("a port did not take its transfer in the first cycle after reset");
  mirror(AXB_IRQ_EN, 32'hFFF, 4'hF);
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  u_master.offer_at_rise = 1'b0;
  drain();
  if (b_results.size() != 1 || b_results[0].resp != AXI_SLVERR)
    tb_error("the write of the first cycle after reset was not refused");
  expect_read_resp(last_read(), '{AXI_SLVERR});
  compare_results();
  expect_counter(CNT_REFUSED, 2);
  expect_counter(CNT_DROPPED_WR, 1);
  if (err_status != ((1 << ERR_REFUSED) | (1 << ERR_UNSUPPORTED)))
    tb_error($sformatf("ERR_STATUS %03x after the first cycle", err_status));
  configure();
  traffic(edges + 1000);
endtask
