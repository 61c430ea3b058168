// Bridge bench tests of the ordering model's cases, included in ptm_axb_tb

//----------------------------------------------------------------------------
// helpers
//----------------------------------------------------------------------------

typedef enum {
  TX_MWR,
  TX_MRD,
  TX_CPL
} tx_kind_e;

function automatic bit tx_is(tlp_c t, tx_kind_e kind);
  case (kind)
    TX_MWR: return t.is_mem_req() && t.has_data();
    TX_MRD: return t.is_mem_req() && !t.has_data();
    default: return t.is_cpl();
  endcase
endfunction

// place in tx_log of the n-th TLP of a kind, -1 when there is none
function automatic int tx_place(tx_kind_e kind, int n = 0);
  foreach (tx_log[i])
    if (tx_is(tx_log[i], kind) && n-- == 0) return i;
  return -1;
endfunction

task automatic wait_requests_sent(int bound = 5000);
  int waited = 0;
  while (rx_req_queue.size() > 0 || u_link_rx.now != null) begin
    step(1);
    if (++waited > bound) begin
      tb_error("the far end could not send its requests");
      return;
    end
  end
endtask

task automatic wait_writes_answered(int bound = 5000);
  int waited = 0;
  while (u_master.aw_queue.size() > 0 || u_master.b_wait.size() > 0) begin
    step(1);
    if (++waited > bound) begin
      tb_error("the bridge did not answer the AXI writes");
      return;
    end
  end
endtask

// the far end's requests all answered within the bound, or an error naming the step
task automatic wait_answered(string what, int bound = 3000);
  int waited = 0;
  while (rx_req_queue.size() > 0 || u_link_rx.now != null || u_link_rx.outstanding() > 0) begin
    step(1);
    if (++waited > bound) begin
      tb_error($sformatf("%s: no completion within %0d cycles, waiting for%s", what, bound,
                         u_link_rx.show_waiting()));
      return;
    end
  end
endtask

task automatic expect_b_okay(int count);
  for (int i = b_results.size() - count; i < b_results.size(); i++)
    if (i < 0 || b_results[i].resp != AXI_OKAY)
      tb_error("a write held by PH credits was not answered OKAY at queueing");
endtask

//----------------------------------------------------------------------------
// transmit order against held posted writes
//----------------------------------------------------------------------------

// One PH credit at the far end and no return: A is written twice and then read. The first
// MWr takes the credit, and the MRd must wait for the second, with RO clear and with RO set
// on the window.
task automatic case_order_mrd_after_p();
  u_link_tx.initial_credit[FC_PH] = 1;
  start();
  for (int n = 0; n < 2; n++) begin
    bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[n] + 48'h2000;
    axi_burst_c first = u_master.make(1'b1, 0, addr, 0, 5);
    axi_burst_c second = u_master.make(1'b1, 1, addr, 0, 5);
    longint mwr_before = u_link_tx.mwr_count;
    longint mrd_before = u_link_tx.mrd_count;
    read_result_c r;
    int second_at;
    int mrd_at;
    u_link_tx.credit_hold[FC_PH] = 1'b1;
    tx_log.delete();
    tx_log_on = 1'b1;
    u_master.push(first);
    u_master.push(second);
    wait_writes_answered();
    expect_b_okay(2);
    u_master.read(2, addr, 0);
    step(300);
    if (u_link_tx.mwr_count != mwr_before + 1)
      tb_error($sformatf("window %0d: %0d MWr sent with one PH credit", n,
                         u_link_tx.mwr_count - mwr_before));
    if (u_link_tx.mrd_count != mrd_before)
      tb_error($sformatf("window %0d (RO %0d): the MRd left ahead of an MWr held by PH credits",
                         n, ob_win[n].ro));
    u_link_tx.credit_hold = '0;
    drain();
    tx_log_on = 1'b0;
    second_at = tx_place(TX_MWR, 1);
    mrd_at = tx_place(TX_MRD);
    if (second_at < 0 || mrd_at < 0 || mrd_at < second_at)
      tb_error($sformatf("window %0d: MRd at place %0d, second MWr at %0d on tl_tx", n, mrd_at,
                         second_at));
    r = last_read();
    if (r == null || r.resp[0] != AXI_OKAY) tb_error($sformatf("window %0d: the read failed", n));
    else if (r.data[0] != second.data[0])
      tb_error($sformatf("window %0d: the read did not return the second write's data", n));
  end
  settle_and_read();
  expect_counter(CNT_TX_MWR, 4);
  expect_counter(CNT_TX_MRD, 2);
  expect_error_bits(0);
endtask

// The master's write X waits for PH credits when the far end reads a local line. Without RO
// the CplD stays behind X. With RO it passes X, since CplH credits are there and PH are not.
task automatic case_order_cpl_after_p();
  u_link_tx.initial_credit[FC_PH] = 1;
  start();
  for (int ro = 0; ro < 2; ro++) begin
    axi_burst_c filler = u_master.make(1'b1, 0, OB_AXI_BASE[0] + 48'h4000, 0, 5);
    axi_burst_c x = u_master.make(1'b1, 1, OB_AXI_BASE[0] + 48'h4100 + 48'(32 * ro), 0, 5);
    longint mwr_before = u_link_tx.mwr_count;
    longint cpl_before;
    int waited = 0;
    int mwr_at;
    int cpl_at;
    u_link_tx.credit_hold[FC_PH] = 1'b1;
    u_master.push(filler);
    while (u_link_tx.mwr_count == mwr_before && waited++ < 2000) step(1);
    tx_log.delete();
    tx_log_on = 1'b1;
    u_master.push(x);
    wait_writes_answered();
    expect_b_okay(2);
    cpl_before = u_link_tx.cpl_count;
    u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h3000 + 64'(256 * ro), 64, ro));
    step(300);
    if (u_link_tx.mwr_count != mwr_before + 1)
      tb_error($sformatf("RO %0d: MWr X left without PH credits", ro));
    if (ro == 0 && u_link_tx.cpl_count != cpl_before)
      tb_error("a CplD without RO left ahead of an earlier MWr held by PH credits");
    if (ro == 1 && u_link_tx.cpl_count == cpl_before)
      tb_error("an RO CplD waited for an MWr held by PH credits while CplH credits were there");
    u_link_tx.credit_hold = '0;
    drain();
    tx_log_on = 1'b0;
    mwr_at = tx_place(TX_MWR);
    cpl_at = tx_place(TX_CPL);
    if (mwr_at < 0 || cpl_at < 0 || (ro == 0) != (mwr_at < cpl_at))
      tb_error($sformatf("RO %0d: MWr X at place %0d, CplD at %0d on tl_tx", ro, mwr_at, cpl_at));
  end
  settle_and_read();
  expect_counter(CNT_TX_MWR, 4);
  expect_counter(CNT_TX_CPL, 2);
  expect_error_bits(0);
endtask

//----------------------------------------------------------------------------
// link down and the posted count
//----------------------------------------------------------------------------

// Queued inbound writes are discarded at link down and count as done, so a read or a write to
// another window in the next session does not wait for them. The first round holds AWREADY,
// and the write whose AW is up finishes. The second holds a B, and the write behind it waits
// for its window change.
task automatic case_link_discard_done();
  int discards = 0;
  start(256);
  for (int round = 0; round < 2; round++) begin
    bit [63:0] base = IB_PCIE_BASE[0] + 64'h5000 + 64'(64'h1000 * round);
    bit [63:0] other = IB_PCIE_BASE[1] + 64'h800 + 64'(64'h1000 * round);
    longint aw_before = u_memory.aw_count;
    bit aw_up;
    if (round == 0) begin
      u_memory.aw_hold = 1'b1;
      u_link_rx.send(u_link_rx.access(1'b1, base, 64));
      u_link_rx.send(u_link_rx.access(1'b1, base + 64'h100, 64));
    end else begin
      u_memory.b_hold = 1'b1;
      u_link_rx.send(u_link_rx.access(1'b1, base, 64));
      u_link_rx.send(u_link_rx.access(1'b1, other, 64));
    end
    wait_requests_sent();
    step(30);
    aw_up = m_axi_awvalid;
    set_link(1'b0);
    step(40);
    if (tl_rx_buffers_empty)
      tb_error($sformatf("round %0d: buffers empty with a write open", round));
    u_memory.aw_hold = 1'b0;
    u_memory.b_hold = 1'b0;
    link_up();
    step(8);
    if (round == 0) begin
      if (u_memory.aw_count - aw_before != longint'(aw_up))
        tb_error($sformatf("%0d AW after the link went down, AWVALID was %0d at the time",
                           u_memory.aw_count - aw_before, aw_up));
      discards += aw_up ? 1 : 2;
    end else begin
      if (u_memory.aw_count - aw_before != 1)
        tb_error("the write waiting for its window change was issued after the link went down");
      discards++;
    end
    // the new session: a read after the discarded writes, then another window
    u_link_rx.send(u_link_rx.access(1'b0, base, 64));
    wait_answered($sformatf("round %0d read after a discarded write", round));
    u_link_rx.send(u_link_rx.access(1'b1, other + 64'h40, 64));
    u_link_rx.send(u_link_rx.access(1'b0, other + 64'h40, 64));
    wait_answered($sformatf("round %0d write and read of window 1", round));
  end
  settle_and_read();
  expect_counter(CNT_RX_DISCARD, discards);
  expect_counter(CNT_CPL_DISCARD, 0);
  expect_counter(CNT_TX_CPL, 4);
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_error_bits(1 << ERR_LINK_DOWN);
endtask

// Once tl_rx_buffers_empty rises after a link down, the levels must show empty buffers: a
// stale request left in a queue would take an entry that the next session's credits count.
task automatic expect_empty_levels(string what);
  int unsigned levels0;
  int unsigned levels1;
  wait_rx_empty();
  reg_read(AXB_LEVELS0, levels0);
  reg_read(AXB_LEVELS1, levels1);
  if (levels0[31:24] != 0 || levels1[12:0] != 0)
    tb_error($sformatf("%s: tl_rx_buffers_empty high with LEVELS0 %08x LEVELS1 %08x", what,
                       levels0, levels1));
endtask

// A read held inside the bridge at link down, first behind a write's B and then behind a full
// completion buffer, and the next session's reads at the whole NPH credit.
task automatic case_fc_init_wait();
  bit [63:0] base = IB_PCIE_BASE[0] + 64'h8000;
  longint ar_before;
  start(256);

  // held by posted_done
  u_memory.b_hold = 1'b1;
  u_link_rx.send(u_link_rx.access(1'b1, base, 64));
  u_link_rx.send(u_link_rx.access(1'b0, base + 64'h400, 64));
  wait_requests_sent();
  step(30);
  ar_before = u_memory.ar_count;
  set_link(1'b0);
  for (int k = 0; k < 60; k++) begin
    step(1);
    if (tl_rx_buffers_empty) begin
      tb_error("tl_rx_buffers_empty high while a write waits for its B");
      break;
    end
  end
  u_memory.b_hold = 1'b0;
  expect_empty_levels("read behind a write");
  if (u_memory.ar_count != ar_before) tb_error("the held read was issued after the link went down");

  // held by the completion buffer: eight 512-byte reads fill its 4 KB, and their CplDs wait
  // for CplH credits that the far end never gives
  u_link_tx.initial_credit[FC_CPLH] = 0;
  link_up();
  step(8);
  ar_before = u_memory.ar_count;
  for (int k = 0; k < 9; k++) u_link_rx.send(u_link_rx.access(1'b0, base + 64'(512 * k), 512));
  wait_requests_sent();
  step(300);
  if (u_memory.ar_count - ar_before != 8)
    tb_error($sformatf("%0d AR with room for eight reads in the completion buffer",
                       u_memory.ar_count - ar_before));
  if (u_memory.outstanding() != 0) tb_error("the eight reads did not finish on AXI");
  ar_before = u_memory.ar_count;
  set_link(1'b0);
  step(3);
  if (tl_rx_buffers_empty) tb_error("tl_rx_buffers_empty high at D + 2 with CplDs queued");
  expect_empty_levels("read behind a full completion buffer");
  if (u_memory.ar_count != ar_before)
    tb_error("the ninth read was issued after the link went down");

  // the next session: every NPH credit used while AR is held
  u_link_tx.initial_credit[FC_CPLH] = 32;
  link_up();
  step(8);
  u_memory.ar_hold = 1'b1;
  for (int k = 0; k < RX_NPH_CREDITS; k++)
    u_link_rx.send(u_link_rx.access(1'b0, base + 64'h4000 + 64'(64 * k), 64));
  wait_requests_sent();
  step(50);
  u_memory.ar_hold = 1'b0;
  wait_answered("reads at the whole NPH credit");
  settle_and_read();
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_counter(CNT_RX_NP, 1 + 9 + RX_NPH_CREDITS);
  expect_counter(CNT_RX_DISCARD, 2);
  expect_counter(CNT_CPL_DISCARD, 8);
  expect_counter(CNT_TX_CPL, RX_NPH_CREDITS);
  expect_error_bits(1 << ERR_LINK_DOWN);
endtask

// A write on AXI owes its PH and PD when the link goes down. Its W finishes in the down time,
// and those credits never come back: the next session starts with exactly the initial credits.
task automatic case_link_owed_credits();
  bit [63:0] base = IB_PCIE_BASE[0] + 64'hC000;
  start(256);
  u_memory.w_hold = 1'b1;
  u_link_rx.send(u_link_rx.access(1'b1, base, 64));
  wait_requests_sent();
  step(30);
  if (u_memory.aw_count != 1) tb_error("the write did not reach AW");
  if (u_link_rx.returned_ph != 0) tb_error("PH credit returned before the write's last W beat");
  set_link(1'b0);
  step(10);
  u_memory.w_hold = 1'b0;
  wait_rx_empty();
  step(20);
  link_up();
  step(40);
  if (u_link_rx.returned_ph != 0 || u_link_rx.returned_pd != 0)
    tb_error($sformatf("credits of the old session after link up: PH %0d PD %0d",
                       u_link_rx.returned_ph, u_link_rx.returned_pd));

  // every header credit of both classes, then every PD credit
  u_memory.aw_hold = 1'b1;
  u_memory.ar_hold = 1'b1;
  for (int k = 0; k < RX_PH_CREDITS; k++)
    u_link_rx.send(u_link_rx.access(1'b1, base + 64'h1000 + 64'(32 * k), 32));
  for (int k = 0; k < RX_NPH_CREDITS; k++)
    u_link_rx.send(u_link_rx.access(1'b0, base + 64'h1000 + 64'(64 * k), 64));
  wait_requests_sent();
  step(50);
  drain();
  u_memory.aw_hold = 1'b1;
  for (int k = 0; k < RX_PD_CREDITS / 16; k++)
    u_link_rx.send(u_link_rx.access(1'b1, base + 64'h2000 + 64'(256 * k), 256));
  wait_requests_sent();
  step(50);
  settle_and_read();
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_counter(CNT_RX_P, 1 + RX_PH_CREDITS + RX_PD_CREDITS / 16);
  expect_counter(CNT_RX_NP, RX_NPH_CREDITS);
  expect_counter(CNT_RX_DISCARD, 0);
  expect_counter(CNT_CPL_DISCARD, 0);
  expect_error_bits(0);
endtask

//----------------------------------------------------------------------------
// non-posted requests that need no AR
//----------------------------------------------------------------------------

// One request of the far end on its own. Its completion leaves tl_tx and its credits come back
// before the next request goes, so the NP queue never holds two.
task automatic np_alone(tlp_c t, string what, int reads = 0);
  longint ar_before = u_memory.ar_count;
  longint checked = u_link_rx.completions_checked;
  int waited = 0;
  u_link_rx.send(t);
  while (u_link_rx.completions_checked == checked || u_link_rx.outstanding() > 0) begin
    step(1);
    if (++waited > 3000) begin
      tb_error($sformatf("%s: no completion within 3000 cycles", what));
      return;
    end
  end
  waited = 0;
  while (!u_link_rx.credits_back() && waited < 200) begin
    step(1);
    waited++;
  end
  if (!u_link_rx.credits_back())
    tb_error($sformatf("%s: credits not back within 200 cycles: NPH %0d/%0d NPD %0d/%0d", what,
                       u_link_rx.returned_nph, u_link_rx.consumed_nph, u_link_rx.returned_npd,
                       u_link_rx.consumed_npd));
  if (u_memory.ar_count != ar_before + reads)
    tb_error($sformatf("%s: %0d AR, expected %0d", what, u_memory.ar_count - ar_before, reads));
endtask

// a 4 DW read of window 0, whose CplD carries what R returned
task automatic np_window_read(bit [63:0] addr, string what, output tlp_c cpl);
  int first = tx_log.size();
  cpl = null;
  tx_log_on = 1'b1;
  np_alone(u_link_rx.access(1'b0, addr, 16), what, 1);
  tx_log_on = 1'b0;
  for (int i = first; i < tx_log.size(); i++) if (tx_is(tx_log[i], TX_CPL)) cpl = tx_log[i];
  if (cpl == null || !cpl.has_data() || cpl.dw.size() != 4)
    tb_error($sformatf("%s: no CplD of 4 DW on tl_tx", what));
endtask

// the second run's requests, one kind after another
function automatic tlp_c np_mixed(int k, output bit disabled, output bit ur);
  bit [63:0] window0 = IB_PCIE_BASE[0] + 64'h2000 + 64'(64 * k);
  bit [3:0] be = 4'hF << (k % 4);
  bit [2:0] tc = 3'(k);
  bit ro = k[0];
  bit ns = k[1];
  disabled = 1'b0;
  ur = 1'b1;
  case (k % 14)
    0: return u_link_rx.typed_request(FMT_3DW_DATA, TYPE_IO, 64'h100 + 64'(4 * k), 1, be, 4'h0);
    1: return u_link_rx.typed_request(FMT_3DW, TYPE_CFG0, 64'h10 + 64'(4 * k), 1, 4'hF, 4'h0);
    2: return u_link_rx.typed_request(FMT_3DW_DATA, TYPE_CFG0, 64'h40 + 64'(4 * k), 1, be, 4'h0);
    3: return u_link_rx.typed_request(FMT_3DW, TYPE_CFG1, 64'h80 + 64'(4 * k), 1, be, 4'h0);
    4: return u_link_rx.typed_request(FMT_3DW_DATA, TYPE_CFG1, 64'hC0, 1, 4'hF, 4'h0);
    5: return u_link_rx.typed_request(FMT_3DW, TYPE_IO, 64'h2000 + 64'(4 * k), 1, be, 4'h0);
    6: return u_link_rx.typed_request(FMT_3DW, TYPE_MEM_LOCK, window0, 1, 4'hF, 4'h0);
    7:
    return u_link_rx.typed_request(FMT_3DW_DATA, TYPE_FETCH_ADD, window0, 1, 4'hF, 4'h0, tc, ro,
                                   ns);
    8: return u_link_rx.typed_request(FMT_3DW_DATA, TYPE_SWAP, window0, 2, 4'hF, 4'hF, tc, ro, ns);
    9: return u_link_rx.typed_request(FMT_3DW_DATA, TYPE_CAS, window0, 4, 4'hF, 4'hF, tc, ro, ns);
    // window 3 is off, and window 1 ends 64 KB above its base
    10: begin
      tlp_c t = u_link_rx.access(1'b0, IB_PCIE_BASE[3] + 64'h41 + 64'(k), 5 + k, ro);
      ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
      r.tc = tc;
      t.hdr = pack_req_hdr(r);
      return t;
    end
    11:
    return u_link_rx.typed_request(FMT_4DW, TYPE_MEM, IB_PCIE_BASE[1] + 64'h1_0000 + 64'(8 * k),
                                   2, 4'hE, 4'h7, tc, ro, ns);
    // a flush, and while the bridge is disabled a flush or a read of three DW
    12: begin
      ur = 1'b0;
      return u_link_rx.typed_request(FMT_3DW, TYPE_MEM, window0, 1, 4'h0, 4'h0, tc, ro, ns);
    end
    default: begin
      disabled = 1'b1;
      if (k < 14) return u_link_rx.typed_request(FMT_3DW, TYPE_MEM, window0, 1, 4'h0, 4'h0);
      return u_link_rx.typed_request(FMT_3DW, TYPE_MEM, window0 + 64'h6, 3, 4'hC, 4'h1, tc, ro,
                                     ns);
    end
  endcase
endfunction

// Forty IORd, each sent once the one before has its completion, then a read that needs an AR.
// Then forty requests of the other kinds that need no AR, and a read behind a posted write.
task automatic case_np_no_ar_run();
  bit [63:0] addr = IB_PCIE_BASE[0] + 64'h1000;
  tlp_c first;
  tlp_c write;
  tlp_c cpl;
  int ur = 0;
  start();

  // IORd run
  for (int k = 0; k < 40; k++) begin
    tlp_c t = u_link_rx.typed_request(FMT_3DW, TYPE_IO, 64'h100 + 64'(4 * k), 1, 4'hF, 4'h0);
    if (k == 0) first = t;
    np_alone(t, $sformatf("IORd %0d", k));
  end
  np_window_read(addr, "read after the IORd run", cpl);
  settle_and_read();
  expect_counter(CNT_RX_NP, 41);
  expect_counter(CNT_TX_UR, 40);
  expect_counter(CNT_TX_CPL, 41);
  expect_error_bits(1 << ERR_UNSUPPORTED);
  expect_log(ERR_UNSUPPORTED, first.hdr);
  clear_results();

  // mixed run
  for (int k = 0; k < 40; k++) begin
    bit disabled;
    bit is_ur;
    tlp_c t = np_mixed(k, disabled, is_ur);
    if (k == 0) first = t;
    if (disabled) begin
      reg_write(AXB_CTRL, 0);
      step(8);
    end
    np_alone(t, $sformatf("request %0d of the mixed run, %s", k, t.show()));
    if (disabled) begin
      reg_write(AXB_CTRL, 1);
      step(8);
    end
    ur += is_ur;
  end

  // the read must wait for the write's B and return its data
  u_memory.b_latency_min = 100;
  u_memory.b_latency_max = 100;
  write = u_link_rx.access(1'b1, addr, 16);
  u_link_rx.send(write);
  np_window_read(addr, "read after the mixed run", cpl);
  if (cpl != null && cpl.dw.size() == 4)
    for (int d = 0; d < 4; d++)
      if (cpl.dw[d] != write.dw[d])
        tb_error($sformatf("CplD DW %0d is %08x, the write before it had %08x", d, cpl.dw[d],
                           write.dw[d]));
  settle_and_read();
  expect_counter(CNT_RX_NP, 41);
  expect_counter(CNT_RX_P, 1);
  expect_counter(CNT_TX_UR, ur);
  expect_counter(CNT_TX_CPL, 41);
  expect_error_bits(1 << ERR_UNSUPPORTED);
  expect_log(ERR_UNSUPPORTED, first.hdr);
endtask

// A write whose last beat is taken at the link-down edge D is received whole and then
// discarded without an AW. We repeat that over more sessions than the record queue and the
// order checkers' shadows hold, with no AW in between, and then the next session writes to two
// windows and reads the second one.
task automatic case_link_discard_sessions();
  localparam int ROUNDS = 80;
  bit [63:0] base = IB_PCIE_BASE[0] + 64'h6000;
  bit [63:0] other = IB_PCIE_BASE[1] + 64'h400;
  longint aw_before;
  start(256);
  aw_before = u_memory.aw_count;

  // one write per session, its only beat meeting D
  for (int round = 0; round < ROUNDS; round++) begin
    u_link_rx.send(u_link_rx.access(1'b1, base + 64'(32 * (round % 64)), 32));
    set_link(1'b0);
    link_up();
    step(8);
  end
  if (u_memory.aw_count != aw_before)
    tb_error($sformatf("%0d AW for writes that met a link down", u_memory.aw_count - aw_before));

  // the next session
  u_link_rx.send(u_link_rx.access(1'b1, base, 64));
  u_link_rx.send(u_link_rx.access(1'b1, other, 64));
  u_link_rx.send(u_link_rx.access(1'b0, other, 64));
  wait_answered("writes to two windows and a read after the discarded ones");
  settle_and_read();
  expect_counter(CNT_RX_P, ROUNDS + 2);
  expect_counter(CNT_RX_DISCARD, ROUNDS);
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_counter(CNT_TX_CPL, 1);
  expect_error_bits(1 << ERR_LINK_DOWN);
endtask
