// Bridge bench tests of entries that wait while hundreds of posted writes go by, included in
// ptm_axb_tb

//----------------------------------------------------------------------------
// helpers
//----------------------------------------------------------------------------

// MWr TLPs on tl_tx ahead of a place in tx_log
function automatic int mwr_ahead(int place);
  int count = 0;
  for (int i = 0; i < place; i++) if (tx_is(tx_log[i], TX_MWR)) count++;
  return count;
endfunction

// AXI writes that become one MWr each (up to eight lines in one 256-byte block), then their B
task automatic push_mwr_group(int count, inout int slot, input int max_len = 7);
  for (int i = 0; i < count; i++) begin
    u_master.write(test_rng.range(0, 3), OB_AXI_BASE[0] + 48'h1_0000 + 48'(256 * slot),
                   test_rng.range(0, max_len));
    slot++;
  end
  wait_writes_answered(40 * count + 2000);
endtask

task automatic wait_mwr_sent(longint count, int bound = 20000);
  int waited = 0;
  while (u_link_tx.mwr_count < count) begin
    step(1);
    if (++waited > bound) begin
      tb_error($sformatf("%0d of %0d MWr left with PH credits free", u_link_tx.mwr_count, count));
      return;
    end
  end
endtask

// the far end's read is on AXI and its data back in the bridge
task automatic wait_read_done(longint ar_count, int bound = 3000);
  int waited = 0;
  while (u_memory.ar_count < ar_count || u_memory.outstanding() > 0) begin
    step(1);
    if (++waited > bound) begin
      tb_error("an inbound read did not finish on AXI");
      return;
    end
  end
  step(10);
endtask

function automatic int tag_of(tlp_c t);
  ptm_req_hdr_t r = unpack_req_hdr(t.hdr);
  return int'(r.tag);
endfunction

//----------------------------------------------------------------------------
// inbound read gate
//----------------------------------------------------------------------------

// CplH withheld: eight 512-byte reads fill the completion data buffer and a ninth waits for
// room while 384 to 484 later writes get their B. That leaves the ninth read's posted count
// between 128 and 255 behind posted_done mod 256 when CplH comes, where an 8-bit compare
// reads "not reached". Two of the writes ahead of the reads land in the ninth read's bytes.
task automatic case_gate_wrap_inbound();
  bit [63:0] base = IB_PCIE_BASE[0] + 64'h1_0000;
  bit [63:0] held_addr = base + 64'h1000;
  int later = 384 + test_rng.range(0, 100);
  tlp_c early[$];
  tlp_c held;
  ib_exp_c held_read;
  int held_index;
  bit [7:0] written[bit [63:0]];
  bit [63:0] next_byte;
  longint ar_before;
  longint b_before;
  int unsigned levels1;
  int waited = 0;
  int compared = 0;
  int completions = 0;

  u_link_tx.initial_credit[FC_CPLH] = 0;
  start(256);
  tx_log.delete();
  tx_log_on = 1'b1;

  // early writes
  early.push_back(u_link_rx.access(1'b1, held_addr + 64'h40, 64));
  early.push_back(u_link_rx.access(1'b1, held_addr + 64'h183, 13));
  early.push_back(u_link_rx.access(1'b1, base + 64'h3000, 128));
  early.push_back(u_link_rx.access(1'b1, base + 64'h3204, 40));
  foreach (early[i]) begin
    ptm_req_hdr_t r = unpack_req_hdr(early[i].hdr);
    for (int d = 0; d < early[i].length(); d++) begin
      bit [3:0] be = (d == 0) ? r.first_be : (d == early[i].length() - 1) ? r.last_be : 4'hF;
      for (int b = 0; b < 4; b++)
        if (be[b]) written[r.address + 64'(4 * d + b)] = early[i].dw[d][8*b+:8];
    end
    u_link_rx.send(early[i]);
  end

  // eight reads fill the buffer, the ninth waits
  ar_before = u_memory.ar_count;
  for (int k = 0; k < 8; k++) u_link_rx.send(u_link_rx.access(1'b0, base + 64'(512 * k), 512));
  held_index = ib_reads.size() + 8;
  held = u_link_rx.access(1'b0, held_addr, 512);
  u_link_rx.send(held);
  wait_requests_sent();
  step(300);
  if (u_memory.ar_count - ar_before != 8)
    tb_error($sformatf("%0d AR with room for eight reads in the completion buffer",
                       u_memory.ar_count - ar_before));
  if (held_index >= ib_reads.size()) begin
    tb_error("the ninth read was not taken as a good read");
    return;
  end
  held_read = ib_reads[held_index];
  if (held_read.writes_before != early.size())
    tb_error($sformatf("the ninth read follows %0d writes, the bench sent %0d",
                       held_read.writes_before, early.size()));

  // later writes
  b_before = u_memory.b_count;
  for (int i = 0; i < later; i++) begin
    int count = test_rng.range(4, 256);
    bit [63:0] addr = base + 64'h2_0000 + 64'(256 * i) + 64'(test_rng.range(0, 256 - count));
    u_link_rx.send(u_link_rx.access(1'b1, addr, count));
  end
  while (u_memory.b_count - b_before < later || rx_req_queue.size() > 0) begin
    step(1);
    if (++waited > 60 * later) begin
      tb_error($sformatf("%0d of %0d later writes got their B while a read waited for room",
                         u_memory.b_count - b_before, later));
      break;
    end
  end
  step(50);
  if (held_read.issued) tb_error("the ninth read was issued with the completion buffer full");
  reg_read(AXB_LEVELS1, levels1);
  if (levels1[7:0] != IB_CPL_LINES || levels1[12:8] != 1)
    tb_error($sformatf("LEVELS1 reads %08x with the buffer full and one read queued", levels1));
  $display("the ninth read waited through %0d B", u_memory.b_count - b_before);

  // CplH comes
  u_link_tx.grant(FC_CPLH, 32);
  wait_answered("reads after CplH came", 20000);
  if (!held_read.issued) begin
    tb_error("the ninth read never reached AR");
  end else begin
    for (int i = 0; i < held_read.writes_before; i++)
      if (!ib_writes[i].done || ib_writes[i].done_edge >= held_read.issue_edge)
        tb_error($sformatf("AR of the ninth read at edge %0d, B of early write #%0d at %0d",
                           held_read.issue_edge, ib_writes[i].serial, ib_writes[i].done_edge));
  end

  // the ninth read's CplDs carry the early writes' bytes
  next_byte = held_addr;
  foreach (tx_log[i]) begin
    ptm_cpl_hdr_t c;
    bit [63:0] start_addr;
    if (!tx_is(tx_log[i], TX_CPL)) continue;
    c = unpack_cpl_hdr(tx_log[i].hdr);
    if (int'(c.tag) != tag_of(held)) continue;
    completions++;
    start_addr = next_byte & ~64'h3;
    for (bit [63:0] a = next_byte; a < start_addr + 64'(4 * tx_log[i].dw.size()); a++) begin
      int offset = int'(a - start_addr);
      bit [7:0] got = tx_log[i].dw[offset/4][8*(offset%4)+:8];
      if (!written.exists(a)) continue;
      compared++;
      if (got != written[a]) begin
        tb_error($sformatf("the ninth read returns %02x at %016x, the early write had %02x", got,
                           a, written[a]));
        break;
      end
    end
    next_byte = start_addr + 64'(4 * tx_log[i].dw.size());
  end
  tx_log_on = 1'b0;
  if (completions == 0 || compared != 64 + 13)
    tb_error($sformatf("%0d completions of the ninth read, %0d written bytes compared",
                       completions, compared));

  settle_and_read();
  expect_counter(CNT_RX_P, early.size() + later);
  expect_counter(CNT_RX_NP, 9);
  expect_counter(CNT_TX_CPL, 18);
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_error_bits(0);
endtask

//----------------------------------------------------------------------------
// transmit gates of NP and Cpl entries
//----------------------------------------------------------------------------

// Groups of 60 to 110 MWr with a read after each, so that at the release the waiting entries
// are from about 60 to over 500 P TLPs behind. A last read follows MWrs held by PH credits and
// must stay behind them. NPH is withheld first, with the master's reads, and CplH then, with
// the far end's reads, one of them RO.
task automatic case_gate_wrap_outbound();
  int slot = 0;
  longint mwr_start;
  longint mrd_start;
  longint cpl_start;
  longint ar_done;
  int total;
  int count;
  int mrd_needs[bit [63:0]];
  int cpl_needs[int];
  tlp_c reads[$];
  tlp_c ro_tail;
  tlp_c tail;
  int seen;

  u_link_tx.initial_credit[FC_NPH] = 0;
  u_link_tx.initial_credit[FC_CPLH] = 0;
  start(256);

  // NPH withheld
  tx_log.delete();
  tx_log_on = 1'b1;
  mwr_start = u_link_tx.mwr_count;
  mrd_start = u_link_tx.mrd_count;
  total = 0;
  for (int k = 0; k < 6; k++) begin
    bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[0] + 48'hC_0000 + 48'(64 * k);
    count = test_rng.range(60, 110);
    push_mwr_group(count, slot);
    total += count;
    if (k == 5) break;
    u_master.read(k, addr, 1);
    mrd_needs[ob_translate(0, addr)] = total;
  end
  wait_mwr_sent(mwr_start + total);
  step(40);
  if (u_link_tx.mrd_count != mrd_start) tb_error("an MRd left without NPH credits");

  // PH held under the last read
  u_link_tx.credit_hold[FC_PH] = 1'b1;
  push_mwr_group(40, slot, 0);
  begin
    bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[0] + 48'hC_0000 + 48'(64 * 5);
    u_master.read(5, addr, 1);
    mrd_needs[ob_translate(0, addr)] = total + 40;
  end
  step(200);
  if (u_link_tx.mwr_count - mwr_start >= total + 40)
    tb_error("every MWr left with PH credits held");

  begin
    string behind = "";
    foreach (mrd_needs[a])
      if (u_link_tx.mwr_count - mwr_start >= mrd_needs[a])
        behind = {behind, $sformatf(" %0d", u_link_tx.mwr_count - mwr_start - mrd_needs[a])};
    $display("MRds wait with MWr gone by after them:%s", behind);
  end
  u_link_tx.grant(FC_NPH, 16);
  step(300);
  if (u_link_tx.mrd_count - mrd_start != 5)
    tb_error($sformatf("%0d MRd left once NPH came, expected the 5 ahead of the held MWrs",
                       u_link_tx.mrd_count - mrd_start));
  u_link_tx.credit_hold = '0;
  drain();
  total += 40;
  seen = 0;
  foreach (tx_log[i]) begin
    bit [63:0] addr;
    if (!tx_is(tx_log[i], TX_MRD)) continue;
    addr = tx_log[i].address();
    if (!mrd_needs.exists(addr)) begin
      tb_error($sformatf("MRd at %016x that no read of the test asked for", addr));
      continue;
    end
    seen++;
    if (mwr_ahead(i) < mrd_needs[addr])
      tb_error($sformatf("MRd at %016x left after %0d MWr, %0d were queued before it", addr,
                         mwr_ahead(i), mrd_needs[addr]));
  end
  if (seen != 6) tb_error($sformatf("%0d of 6 MRd on tl_tx", seen));
  if (u_link_tx.mwr_count - mwr_start != total)
    tb_error($sformatf("%0d MWr on tl_tx, expected %0d", u_link_tx.mwr_count - mwr_start, total));

  // CplH withheld
  tx_log.delete();
  mwr_start = u_link_tx.mwr_count;
  cpl_start = u_link_tx.cpl_count;
  total = 0;
  ar_done = u_memory.ar_count;
  for (int k = 0; k < 7; k++) begin
    int bytes = test_rng.range(4, 128);
    bit [63:0] addr = IB_PCIE_BASE[0] + 64'h4_0000 + 64'(128 * k) + 64'(test_rng.range(0,
                                                                        128 - bytes));
    tlp_c t = u_link_rx.access(1'b0, addr, bytes, k == 2);
    count = test_rng.range(60, 110);
    push_mwr_group(count, slot);
    total += count;
    if (k == 6) break;
    u_link_rx.send(t);
    reads.push_back(t);
    wait_read_done(++ar_done);
    cpl_needs[tag_of(t)] = (k == 2) ? 0 : total;
  end
  wait_mwr_sent(mwr_start + total);
  step(40);
  if (u_link_tx.cpl_count != cpl_start) tb_error("a completion left without CplH credits");

  // PH held under an RO read and a read without RO
  u_link_tx.credit_hold[FC_PH] = 1'b1;
  push_mwr_group(40, slot, 0);
  ro_tail = u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h4_1000, 64, 1'b1);
  tail = u_link_rx.access(1'b0, IB_PCIE_BASE[0] + 64'h4_1040, 64);
  u_link_rx.send(ro_tail);
  wait_read_done(++ar_done);
  u_link_rx.send(tail);
  wait_read_done(++ar_done);
  cpl_needs[tag_of(ro_tail)] = 0;
  cpl_needs[tag_of(tail)] = total + 40;
  step(100);
  if (u_link_tx.mwr_count - mwr_start >= total + 40)
    tb_error("every MWr left with PH credits held");

  begin
    string behind = "";
    foreach (cpl_needs[tag])
      if (cpl_needs[tag] > 0 && u_link_tx.mwr_count - mwr_start >= cpl_needs[tag])
        behind = {behind, $sformatf(" %0d", u_link_tx.mwr_count - mwr_start - cpl_needs[tag])};
    $display("completions wait with MWr gone by after them:%s", behind);
  end
  u_link_tx.grant(FC_CPLH, 32);
  step(300);
  if (u_link_tx.cpl_count - cpl_start != 7)
    tb_error($sformatf("%0d completions left once CplH came, expected the 6 ahead of the held MWrs and the RO one",
                       u_link_tx.cpl_count - cpl_start));
  u_link_tx.credit_hold = '0;
  drain();
  total += 40;
  seen = 0;
  foreach (tx_log[i]) begin
    ptm_cpl_hdr_t c;
    if (!tx_is(tx_log[i], TX_CPL)) continue;
    c = unpack_cpl_hdr(tx_log[i].hdr);
    if (!cpl_needs.exists(int'(c.tag))) begin
      tb_error($sformatf("completion with tag %0d that no read of the test asked for", c.tag));
      continue;
    end
    seen++;
    if (mwr_ahead(i) < cpl_needs[int'(c.tag)])
      tb_error($sformatf("completion of tag %0d (RO %0d) left after %0d MWr, %0d were queued before it",
                         c.tag, c.ro, mwr_ahead(i), cpl_needs[int'(c.tag)]));
  end
  if (seen != 8) tb_error($sformatf("%0d of 8 completions on tl_tx", seen));
  tx_log_on = 1'b0;

  settle_and_read();
  expect_counter(CNT_TX_MRD, 6);
  expect_counter(CNT_TX_CPL, 8);
  expect_counter(CNT_RX_NP, 8);
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_error_bits(0);
endtask

//----------------------------------------------------------------------------
// an MRd held by NPH credits for as long as the far end likes
//----------------------------------------------------------------------------

// counts moved by force and release, so static
longint unsigned queued_moved;
longint unsigned sent_moved;

// The outbound read checker follows P TLPs queued and started in 32-bit counts. An MRd can
// wait for NPH credits while any number of MWr go by, and no test can send the 2^31 that take
// those counts half way round. So we give no NPH credits, write A and read it, and once the MWr
// has left and the MRd waits we move both counts on by 2^31, which leaves the bridge's own 8-bit
// counts where they were. Four more MWr then pass the MRd, NPH comes, and the read must return
// A's data.
task automatic case_mrd_wait_wrap();
  bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[0] + 48'hD_0000;
  axi_burst_c written;
  longint mwr_before;
  longint mrd_before;
  read_result_c r;
  u_link_tx.initial_credit[FC_NPH] = 0;
  start();
  mwr_before = u_link_tx.mwr_count;
  mrd_before = u_link_tx.mrd_count;
  written = u_master.make(1'b1, 0, addr, 1, 5);
  u_master.push(written);
  wait_writes_answered();
  u_master.read(1, addr, 1);
  wait_mwr_sent(mwr_before + 1);
  step(100);
  if (u_link_tx.mrd_count != mrd_before) tb_error("the MRd left with no NPH credits");

`ifdef PTM_NETLIST
  $fatal(1, "axb_mrd_wait_wrap needs the bound read checker, which a netlist run leaves out");
`else
  @(negedge clk);
  queued_moved = u_dut.u_ob_read.u_ob_read_checker.ghost_queued_before + (64'd1 << 31);
  sent_moved = u_dut.u_ob_read.u_ob_read_checker.ghost_sent_before + (64'd1 << 31);
  force u_dut.u_ob_read.u_ob_read_checker.ghost_queued_before = queued_moved;
  force u_dut.u_ob_read.u_ob_read_checker.ghost_sent_before = sent_moved;
  release u_dut.u_ob_read.u_ob_read_checker.ghost_queued_before;
  release u_dut.u_ob_read.u_ob_read_checker.ghost_sent_before;
`endif

  for (int k = 0; k < 4; k++) u_master.write(k, addr + 48'h1000 + 48'(64 * k), 1);
  wait_writes_answered();
  wait_mwr_sent(mwr_before + 5);
  step(100);
  if (u_link_tx.mrd_count != mrd_before) tb_error("the MRd left with no NPH credits");
  u_link_tx.grant(FC_NPH, 16);
  drain();

  r = last_read();
  if (r == null || r.resp[0] != AXI_OKAY || r.resp[1] != AXI_OKAY) tb_error("the read of A failed");
  else if (r.data[0] != written.data[0] || r.data[1] != written.data[1])
    tb_error("the read did not return A's data");
  settle_and_read();
  expect_counter(CNT_TX_MWR, 5);
  expect_counter(CNT_TX_MRD, 1);
  expect_error_bits(0);
endtask

//----------------------------------------------------------------------------
// inbound AW and B counts of the write checker through their wrap
//----------------------------------------------------------------------------

// The inbound write checker counts AW and B handshakes in 32 bits. No test makes 2^32 writes,
// so we start both counts four short of the wrap, as after that many answered writes, and send
// eight single-line writes one at a time. Every B must still be matched to an AW.
task automatic case_b_count_wrap();
  bit [63:0] base = IB_PCIE_BASE[0] + 64'h7000;
  longint b_before;
  start();

`ifdef PTM_NETLIST
  $fatal(1, "axb_b_count_wrap needs the bound write checker, which a netlist run leaves out");
`else
  @(negedge clk);
  force u_dut.u_ib_write.u_ib_write_checker.aw_taken = 32'(0 - 4);
  force u_dut.u_ib_write.u_ib_write_checker.b_count = 32'(0 - 4);
  release u_dut.u_ib_write.u_ib_write_checker.aw_taken;
  release u_dut.u_ib_write.u_ib_write_checker.b_count;
`endif

  b_before = u_memory.b_count;
  for (int k = 0; k < 8; k++) begin
    u_link_rx.send(u_link_rx.access(1'b1, base + 64'(64 * k), 64));
    wait_requests_sent();
    while (u_memory.b_count < b_before + k + 1) step(1);
  end
  u_link_rx.send(u_link_rx.access(1'b0, base, 512));
  wait_answered("a read of the eight lines written");
  settle_and_read();
  expect_counter(CNT_RX_P, 8);
  expect_counter(CNT_RX_NP, 1);
  expect_error_bits(0);
endtask
