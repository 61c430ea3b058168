// Bridge bench tests at the edges of lengths and credits, included in ptm_axb_tb

// receive credits the bridge advertises
localparam int ADVERTISED_PH = 32;
localparam int ADVERTISED_PD = 256;
localparam int ADVERTISED_NPH = 16;

//----------------------------------------------------------------------------
// helpers
//----------------------------------------------------------------------------

// AR handshakes on the master port while a test watches them
bit ar_watch;
bit [AXI_ADDR_W-1:0] ar_seen_addr[$];
int ar_seen_len[$];

task automatic watch_ar();
  ar_seen_addr.delete();
  ar_seen_len.delete();
  ar_watch = 1'b1;
  fork
    while (ar_watch) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready) begin
        ar_seen_addr.push_back(m_axi_araddr);
        ar_seen_len.push_back(int'(m_axi_arlen));
      end
    end
  join_none
endtask

// The CplDs of one inbound read in tx_log, checked on their own against the split rule and
// the AXI memory. Returns the number of completions.
function automatic int check_read_cpls(tlp_c req, int window, int mps, int rcb);
  ptm_req_hdr_t r = unpack_req_hdr(req.hdr);
  int bytes = req_bytes(req.length(), r.first_be, r.last_be);
  bit [63:0] next_byte = r.address + 64'(first_enabled(r.first_be));
  bit [63:0] stop = next_byte + 64'(bytes);
  int count = 0;
  foreach (tx_log[i]) begin
    ptm_cpl_hdr_t c;
    bit [63:0] start_addr;
    bit [63:0] end_addr;
    int length;
    if (!tx_is(tx_log[i], TX_CPL)) continue;
    c = unpack_cpl_hdr(tx_log[i].hdr);
    if (int'(c.tag) != tag_of(req)) continue;
    count++;
    if (next_byte >= stop) begin
      tb_error($sformatf("completion of tag %0d after its last byte: %s", c.tag,
                         tx_log[i].show()));
      break;
    end
    start_addr = next_byte & ~64'h3;
    end_addr = stop;
    if (end_addr - start_addr > 64'(mps)) end_addr = (start_addr + 64'(mps)) / 64'(rcb) * 64'(rcb);
    length = int'((end_addr - start_addr + 3) / 4);
    if (!tx_log[i].has_data() || c.status != CPL_SC || tx_log[i].length() != length ||
        c.byte_count != 12'(stop - next_byte) || c.lower_address != next_byte[6:0]) begin
      tb_error($sformatf({"completion %0d of tag %0d: expected CplD Length %0d, Byte Count %0d, ",
                          "Lower Address %02x (MPS %0d, RCB %0d): %s"}, count, c.tag, length,
                         int'(stop - next_byte), next_byte[6:0], mps, rcb, tx_log[i].show()));
      break;
    end
    for (bit [63:0] a = next_byte; a < end_addr; a++) begin
      int offset = int'(a - start_addr);
      bit [7:0] got = tx_log[i].dw[offset/4][8*(offset%4)+:8];
      bit [7:0] want = axi_peek(64'(ib_translate(window, a)));
      if (got != want) begin
        tb_error($sformatf("CplD byte at %016x is %02x, the AXI memory holds %02x: %s", a, got,
                           want, tx_log[i].show()));
        break;
      end
    end
    next_byte = end_addr;
  end
  if (next_byte != stop)
    tb_error($sformatf("tag %0d: completions stop at %016x, the read ends at %016x", tag_of(req),
                       next_byte, stop));
  return count;
endfunction

//----------------------------------------------------------------------------
// inbound reads of a whole page
//----------------------------------------------------------------------------

// Length 0 means 1024 DW. Whole-page reads at three MPS and RCB settings, a Length 0 read
// with partial byte enables and two of Length 1023, each with its AR and every CplD checked.
task automatic case_rx_read_4k();
  int mps_list[3] = '{128, 256, 512};
  int rcb_list[3] = '{64, 128, 64};
  int cpls = 0;
  int round_index = 0;
  start(256);
  watch_ar();
  foreach (mps_list[m]) begin
    bit [63:0] page = IB_PCIE_BASE[0] + 64'h2_0000 + 64'(64'h8000 * m);
    tlp_c reads[$];
    reg_write(AXB_MPS, size_code(mps_list[m]));
    reg_write(AXB_RCB, rcb_list[m] == 128);
    step(8);
    tx_log.delete();
    tx_log_on = 1'b1;
    ar_seen_addr.delete();
    ar_seen_len.delete();
    for (int k = 0; k < 3; k++) reads.push_back(u_link_rx.access(1'b0, page + 64'(64'h1000 * k), 4096));
    reads.push_back(u_link_rx.access(1'b0, page + 64'h3001, 4094));
    reads.push_back(u_link_rx.access(1'b0, page + 64'h4000, 4092));
    reads.push_back(u_link_rx.access(1'b0, page + 64'h5004, 4092));
    foreach (reads[i]) begin
      ptm_req_hdr_t r = unpack_req_hdr(reads[i].hdr);
      bit [9:0] field = (i < 4) ? 10'd0 : 10'd1023;
      if (r.length != field) tb_error($sformatf("the bench built Length %0d for read %0d", r.length, i));
      u_link_rx.send(reads[i]);
    end
    wait_answered($sformatf("page reads at MPS %0d", mps_list[m]), 40000);
    tx_log_on = 1'b0;

    // AR: one per read, the first DW's line, 128 beats
    if (ar_seen_len.size() != reads.size())
      tb_error($sformatf("MPS %0d: %0d AR for %0d reads", mps_list[m], ar_seen_len.size(),
                         reads.size()));
    foreach (reads[i]) begin
      bit [AXI_ADDR_W-1:0] want_addr = ib_translate(0, reads[i].address());
      if (i >= ar_seen_len.size()) break;
      if (ar_seen_addr[i] != want_addr || ar_seen_len[i] != 127)
        tb_error($sformatf("read %0d: AR at %012x arlen %0d, expected %012x arlen 127", i,
                           ar_seen_addr[i], ar_seen_len[i], want_addr));
    end

    // every CplD
    foreach (reads[i]) begin
      int count = check_read_cpls(reads[i], 0, mps_list[m], rcb_list[m]);
      // every read covers the page up to a few bytes, so its CplDs are whole MPS blocks
      if (count != 4096 / mps_list[m])
        tb_error($sformatf("read %0d at MPS %0d: %0d completions, expected %0d", i, mps_list[m],
                           count, 4096 / mps_list[m]));
      cpls += count;
    end
    round_index++;
  end
  ar_watch = 1'b0;
  settle_and_read();
  expect_counter(CNT_RX_NP, 6 * round_index);
  expect_counter(CNT_TX_CPL, cpls);
  expect_counter(CNT_RX_OVERFLOW, 0);
  expect_error_bits(0);
endtask

//----------------------------------------------------------------------------
// receive credits at their edge
//----------------------------------------------------------------------------

// A TLP sent whatever the credits left, and the outcome the far end's count gives it: an
// overflow, logged with its header, or a malformed TLP (the large writes here are above MPS).
task automatic send_probe(tlp_c t, bit overflow, inout int overflows, inout int malformed);
  int unsigned log_word;
  int unsigned status;
  int unsigned count;
  int unsigned bad;
  longint sent = u_link_rx.overflows_sent;
  // the bench leaves a TLP next to a register write free, so the log is cleared well ahead
  reg_write(AXB_ERR_LOG, 0);
  step(8);
  t.ignore_credits = 1'b1;
  u_link_rx.send(t);
  wait_requests_sent();
  if (u_link_rx.overflows_sent - sent != longint'(overflow))
    tb_error($sformatf("the far end counted %0d overflows for a probe meant as %0d: %s",
                       u_link_rx.overflows_sent - sent, overflow, t.show()));
  if (overflow) overflows++;
  else malformed++;
  step(20);
  reg_read(AXB_CNT_BASE + 4 * CNT_RX_OVERFLOW, count);
  reg_read(AXB_CNT_BASE + 4 * CNT_MALFORMED, bad);
  reg_read(AXB_ERR_STATUS, status);
  reg_read(AXB_ERR_LOG, log_word);
  if (count != overflows || bad != malformed)
    tb_error($sformatf("CNT_RX_OVERFLOW %0d and CNT_MALFORMED %0d, expected %0d and %0d: %s",
                       count, bad, overflows, malformed, t.show()));
  if (!overflow) return;
  if (!status[ERR_RX_OVERFLOW]) tb_error("ERR_RX_OVERFLOW not set by an overflow");
  if (log_word != (32'h8000_0000 | ERR_RX_OVERFLOW))
    tb_error($sformatf("ERR_LOG reads %08x after overflow %0d", log_word, overflows));
  for (int k = 0; k < 4; k++) begin
    int unsigned word;
    reg_read(AXB_ERR_LOG_HDR + 4 * k, word);
    if (word != t.hdr[32*k+:32])
      tb_error($sformatf("ERR_LOG_HDR(%0d) reads %08x, the overflow had %08x", k, word,
                         t.hdr[32*k+:32]));
  end
endtask

// the inbound writes from index first on were all written, and nothing at the overflow's bytes
task automatic expect_writes_landed(int first, string what, bit [63:0] over_addr, int over_bytes);
  drain();
  for (int i = first; i < ib_writes.size(); i++)
    if (!ib_writes[i].done) tb_error($sformatf("%s: inbound write #%0d never got its B", what,
                                               ib_writes[i].serial));
  for (int b = 0; b < over_bytes; b++)
    if (axi_mem.exists(64'(ib_translate(0, over_addr + 64'(b))))) begin
      tb_error($sformatf("%s: the overflow's byte at %016x was written", what, over_addr + 64'(b)));
      break;
    end
endtask

// posted writes of total PD credits, at most one PH each, in 512-byte slots from base
function automatic void fill_pd(bit [63:0] base, int writes, bit offset_dw, ref tlp_c list[$]);
  int credits[$];
  int left = ADVERTISED_PD - writes;
  for (int k = 0; k < writes; k++) credits.push_back(1);
  while (left > 0) begin
    int k = test_rng.range(0, writes - 1);
    int add;
    if (credits[k] >= 32) continue;
    add = test_rng.range(1, 32 - credits[k]);
    if (add > left) add = left;
    credits[k] += add;
    left -= add;
  end
  foreach (credits[k]) begin
    int length = 4 * credits[k] - test_rng.range(0, 3);
    int offset = offset_dw ? test_rng.range(0, 128 - length) : 0;
    list.push_back(u_link_rx.access(1'b1, base + 64'(512 * k) + 64'(4 * offset), 4 * length));
  end
endfunction

task automatic refill(bit write, bit [63:0] base, int count);
  u_memory.aw_stall_pct = 40;
  u_memory.w_stall_pct = 40;
  u_memory.ar_stall_pct = 60;
  release_holds();
  for (int k = 0; k < count; k++) begin
    u_link_rx.send(u_link_rx.access(write, base + 64'(512 * k), test_rng.range(1, 512)));
  end
  drain();
  u_memory.aw_stall_pct = 0;
  u_memory.w_stall_pct = 0;
  u_memory.ar_stall_pct = 0;
endtask

// Each class is filled to its advertised credits with the master port held, then one TLP goes
// beyond them. Later the held port drains slowly under a queue of requests, so the far end
// keeps sending at the edge as credits come back.
task automatic case_rx_overflow_edge();
  bit [63:0] base = IB_PCIE_BASE[0] + 64'h4_0000;
  int overflows = 0;
  int malformed = 0;
  int p_sent = 0;
  int np_sent = 0;
  if (RX_PH_CREDITS != ADVERTISED_PH || RX_PD_CREDITS != ADVERTISED_PD ||
      RX_NPH_CREDITS != ADVERTISED_NPH)
    tb_error("the far end's credit limits are not the advertised ones");
  start(512);

  // PD: aligned writes, then writes at any DW
  for (int round = 0; round < 2; round++) begin
    bit [63:0] region = base + 64'(64'h1_0000 * round);
    bit [63:0] over_addr = region + 64'h8000;
    int first = ib_writes.size();
    tlp_c list[$];
    fill_pd(region, test_rng.range(9, ADVERTISED_PH - 1), round == 1, list);
    u_memory.aw_hold = 1'b1;
    u_memory.w_hold = 1'b1;
    foreach (list[i]) u_link_rx.send(list[i]);
    wait_requests_sent();
    step(40);
    if (u_link_rx.consumed_pd - u_link_rx.returned_pd != ADVERTISED_PD)
      tb_error($sformatf("PD round %0d: %0d PD credits in use at the edge", round,
                         u_link_rx.consumed_pd - u_link_rx.returned_pd));
    if (u_link_rx.overflows_sent != overflows) tb_error("a write at the PD edge was an overflow");
    send_probe(u_link_rx.access(1'b1, over_addr, 4), 1'b1, overflows, malformed);
    p_sent += list.size();
    expect_writes_landed(first, $sformatf("PD round %0d", round), over_addr, 4);
    if (ib_writes.size() - first != list.size())
      tb_error($sformatf("PD round %0d: %0d of %0d writes taken", round, ib_writes.size() - first,
                         list.size()));
  end

  // PD with whole-page writes on both sides of the edge: 1024 DW take 256 credits
  begin
    bit [63:0] region = base + 64'h7_0000;
    int first = ib_writes.size();
    u_memory.aw_hold = 1'b1;
    u_memory.w_hold = 1'b1;
    send_probe(u_link_rx.access(1'b1, region, 4096), 1'b0, overflows, malformed);
    u_link_rx.send(u_link_rx.access(1'b1, region + 64'h8000, 4));
    wait_requests_sent();
    step(20);
    send_probe(u_link_rx.access(1'b1, region + 64'h1000, 4 * 1020), 1'b0, overflows, malformed);
    send_probe(u_link_rx.access(1'b1, region + 64'h2000, 4096), 1'b1, overflows, malformed);
    send_probe(u_link_rx.access(1'b1, region + 64'h3000, 4 * 1021), 1'b1, overflows, malformed);
    for (int k = 0; k < 8; k++)
      u_link_rx.send(u_link_rx.access(1'b1, region + 64'h9000 + 64'(512 * k), k == 7 ? 496 : 512));
    wait_requests_sent();
    step(40);
    if (u_link_rx.consumed_pd - u_link_rx.returned_pd != ADVERTISED_PD)
      tb_error($sformatf("PD pages: %0d PD credits in use at the edge",
                         u_link_rx.consumed_pd - u_link_rx.returned_pd));
    send_probe(u_link_rx.access(1'b1, region + 64'h4000, 4096), 1'b1, overflows, malformed);
    send_probe(u_link_rx.access(1'b1, region + 64'h5000, 4 * 1020), 1'b1, overflows, malformed);
    send_probe(u_link_rx.access(1'b1, region + 64'h6000, 512), 1'b1, overflows, malformed);
    // nine writes and the two malformed ones
    p_sent += 11;
    expect_writes_landed(first, "PD pages", region, 4096);
    for (int b = 0; b < 7; b++)
      if (axi_mem.exists(64'(ib_translate(0, region + 64'h1000 * b + 64'h100))))
        tb_error($sformatf("PD pages: the dropped write to page %0d was written", b));
  end

  refill(1'b1, base + 64'h2_0000, 60);
  p_sent += 60;

  // PH: 32 small writes
  begin
    bit [63:0] region = base + 64'h3_0000;
    bit [63:0] over_addr = region + 64'h8000;
    int first = ib_writes.size();
    u_memory.aw_hold = 1'b1;
    u_memory.w_hold = 1'b1;
    for (int k = 0; k < ADVERTISED_PH; k++)
      u_link_rx.send(u_link_rx.access(1'b1, region + 64'(64 * k), test_rng.range(1, 64)));
    wait_requests_sent();
    step(40);
    if (u_link_rx.consumed_ph - u_link_rx.returned_ph != ADVERTISED_PH)
      tb_error($sformatf("PH edge: %0d PH credits in use", u_link_rx.consumed_ph -
                         u_link_rx.returned_ph));
    send_probe(u_link_rx.access(1'b1, over_addr, 4), 1'b1, overflows, malformed);
    p_sent += ADVERTISED_PH;
    expect_writes_landed(first, "PH edge", over_addr, 4);
    if (ib_writes.size() - first != ADVERTISED_PH)
      tb_error($sformatf("PH edge: %0d of %0d writes taken", ib_writes.size() - first,
                         ADVERTISED_PH));
  end
  refill(1'b1, base + 64'h4_0000, 80);
  p_sent += 80;

  // NPH: reads behind a held AR. A read waiting in the AR stage has left the NP queue and
  // returned its credit, so reads are added until 16 are in use and stay so.
  begin
    bit [63:0] region = base + 64'h5_0000;
    int reads = 0;
    u_memory.ar_hold = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int missing = ADVERTISED_NPH - (u_link_rx.consumed_nph - u_link_rx.returned_nph);
      if (missing <= 0) break;
      for (int k = 0; k < missing; k++) begin
        u_link_rx.send(u_link_rx.access(1'b0, region + 64'(256 * reads), test_rng.range(1, 256)));
        reads++;
      end
      wait_requests_sent();
      step(40);
    end
    np_sent += reads;
    if (u_link_rx.consumed_nph - u_link_rx.returned_nph != ADVERTISED_NPH)
      tb_error($sformatf("NPH edge: %0d NPH credits in use", u_link_rx.consumed_nph -
                         u_link_rx.returned_nph));
    $display("NPH edge: %0d reads sent with AR held", reads);
    send_probe(u_link_rx.access(1'b0, region + 64'h8000, 64), 1'b1, overflows, malformed);
    u_memory.ar_hold = 1'b0;
    wait_answered("reads at the NPH edge", 20000);
  end
  refill(1'b0, base + 64'h6_0000, 40);
  np_sent += 40;

  settle_and_read();
  expect_counter(CNT_RX_OVERFLOW, overflows);
  expect_counter(CNT_RX_P, p_sent);
  expect_counter(CNT_RX_NP, np_sent);
  expect_counter(CNT_MALFORMED, malformed);
  expect_error_bits((1 << ERR_RX_OVERFLOW) | (1 << ERR_MALFORMED));
  if (u_link_rx.overflows_sent != overflows)
    tb_error($sformatf("the far end sent %0d overflows, expected %0d", u_link_rx.overflows_sent,
                       overflows));
endtask

//----------------------------------------------------------------------------
// transmit data credits
//----------------------------------------------------------------------------

function automatic longint sent_count(tx_kind_e kind);
  case (kind)
    TX_MWR: return u_link_tx.mwr_count;
    TX_MRD: return u_link_tx.mrd_count;
    default: return u_link_tx.cpl_count;
  endcase
endfunction

task automatic wait_count(tx_kind_e kind, longint want, string what, int bound = 3000);
  int waited = 0;
  while (sent_count(kind) < want) begin
    step(1);
    if (++waited > bound) begin
      tb_error($sformatf("%s: %0d of %0d sent", what, sent_count(kind), want));
      return;
    end
  end
endtask

// After the first TLP 3 data credits are left. The second needs 4 (13 DW), the third 16.
// Each may leave only once its data credits are granted, to the exact credit, while its
// header credits are there all the time.
task automatic case_tx_pd_credits();
  bit [AXI_ADDR_W-1:0] ob = OB_AXI_BASE[0] + 48'h3_0000;
  bit [63:0] ib = IB_PCIE_BASE[0] + 64'h6_0000;
  longint sent_before;
  int unsigned value;
  u_link_tx.initial_credit[FC_PD] = 19;
  u_link_tx.initial_credit[FC_CPLD] = 19;
  u_link_tx.initial_credit[FC_NPD] = 0;
  start(256);
  u_link_tx.credit_hold[FC_PD] = 1'b1;
  u_link_tx.credit_hold[FC_CPLD] = 1'b1;
  u_link_tx.credit_hold[FC_NPD] = 1'b1;

  // MRd needs no data credits: NPD stays 0 throughout
  sent_before = u_link_tx.mrd_count;
  u_master.read(0, ob + 48'h1000, 0);
  u_master.read(1, ob + 48'h1200, 15);
  u_master.read(2, ob + 48'h1404, 3, 2);
  wait_count(TX_MRD, sent_before + 3, "MRd with no NPD credits");
  while (u_master.r_wait.size() > 0 || u_master.ar_queue.size() > 0) step(1);
  foreach (r_results[i])
    foreach (r_results[i].resp[k])
      if (r_results[i].resp[k] != AXI_OKAY)
        tb_error($sformatf("read #%0d beat %0d answered %0d", r_results[i].serial, k,
                           r_results[i].resp[k]));

  // MWr: 16 credits, then 4 with 3 left, then 16
  tx_log.delete();
  tx_log_on = 1'b1;
  sent_before = u_link_tx.mwr_count;
  u_master.write(0, ob, 7);
  u_master.write(1, ob + 48'h100, 12, 2);
  u_master.write(2, ob + 48'h200, 7);
  wait_writes_answered();
  wait_count(TX_MWR, sent_before + 1, "the first MWr");
  step(300);
  if (u_link_tx.mwr_count != sent_before + 1)
    tb_error($sformatf("%0d MWr left with 3 PD credits for a 13-DW one", u_link_tx.mwr_count - sent_before));
  u_link_tx.grant(FC_PD, 1);
  wait_count(TX_MWR, sent_before + 2, "the 13-DW MWr with its 4 PD credits");
  u_link_tx.grant(FC_PD, 15);
  step(300);
  if (u_link_tx.mwr_count != sent_before + 2)
    tb_error("the 256-byte MWr left with 15 PD credits");
  u_link_tx.grant(FC_PD, 1);
  wait_count(TX_MWR, sent_before + 3, "the 256-byte MWr with its 16 PD credits");
  // more writes with no PD left, then a grant for all of them
  for (int k = 0; k < 6; k++) u_master.write(k, ob + 48'h400 + 48'(64 * k), 1);
  wait_writes_answered();
  step(300);
  if (u_link_tx.mwr_count != sent_before + 3)
    tb_error($sformatf("%0d MWr left with no PD credits", u_link_tx.mwr_count - sent_before - 3));
  u_link_tx.grant(FC_PD, 6 * 4);
  wait_count(TX_MWR, sent_before + 9, "MWr after the last grant");
  tx_log_on = 1'b0;
  begin
    bit [63:0] far = ob_translate(0, ob);
    bit [63:0] want[$] = '{far, far + 64'h100, far + 64'h200};
    for (int k = 0; k < 6; k++) want.push_back(far + 64'h400 + 64'(64 * k));
    if (tx_log.size() != want.size())
      tb_error($sformatf("%0d TLPs on tl_tx, expected %0d MWr", tx_log.size(), want.size()));
    foreach (tx_log[i])
      if (i < want.size() && (!tx_is(tx_log[i], TX_MWR) || tx_log[i].address() != want[i]))
        tb_error($sformatf("TLP %0d on tl_tx is %s, expected the MWr at %016x", i,
                           tx_log[i].show(), want[i]));
  end
  drain();

  // CplD: the same steps with the far end's reads, and a Cpl that needs no CplD credits
  u_link_tx.credit_hold[FC_CPLD] = 1'b1;
  u_link_tx.credit_hold[FC_NPD] = 1'b1;
  sent_before = u_link_tx.cpl_count;
  u_link_rx.send(u_link_rx.access(1'b0, ib, 256));
  u_link_rx.send(u_link_rx.access(1'b0, ib + 64'h100, 52));
  u_link_rx.send(u_link_rx.access(1'b0, ib + 64'h200, 256));
  wait_count(TX_CPL, sent_before + 1, "the first CplD");
  step(300);
  if (u_link_tx.cpl_count != sent_before + 1)
    tb_error($sformatf("%0d CplD left with 3 CplD credits for a 13-DW one",
                       u_link_tx.cpl_count - sent_before));
  u_link_tx.grant(FC_CPLD, 1);
  wait_count(TX_CPL, sent_before + 2, "the 13-DW CplD with its 4 CplD credits");
  u_link_tx.grant(FC_CPLD, 15);
  step(300);
  if (u_link_tx.cpl_count != sent_before + 2) tb_error("the 256-byte CplD left with 15 CplD credits");
  u_link_tx.grant(FC_CPLD, 1);
  wait_count(TX_CPL, sent_before + 3, "the 256-byte CplD with its 16 CplD credits");
  u_link_rx.send(u_link_rx.access(1'b0, IB_PCIE_BASE[3] + 64'h40, 4));
  wait_count(TX_CPL, sent_before + 4, "a UR Cpl with no CplD credits left");
  wait_answered("reads under CplD credits");

  settle_and_read();
  expect_counter(CNT_TX_MWR, 9);
  expect_counter(CNT_TX_MRD, 3);
  expect_counter(CNT_TX_CPL, 4);
  expect_counter(CNT_TX_UR, 1);
  expect_error_bits(1 << ERR_UNSUPPORTED);
  reg_read(AXB_LEVELS0, value);
  if (value[7:0] != 0) tb_error($sformatf("LEVELS0 reads %08x after the last MWr left", value));
endtask

//----------------------------------------------------------------------------
// tag free list over a long run
//----------------------------------------------------------------------------

// The tag checker ranks free tags by a 32-bit count of return events that grows by TAGS at
// each one, so it wraps after about 2^27 completions. No test runs that long, so we start the
// count 8 events short of the wrap, as if every tag had come back at one link drop, and then
// send 40 reads one at a time. Each takes the tag free longest, so the k-th MRd carries tag k
// mod TAGS.
localparam int unsigned RANK_EVENTS_LEFT = 8;

// The ranks are moved by force and release, one generate branch per tag, because the checker's
// own always_ff is their only writer.
`ifndef PTM_NETLIST
event rank_preset;

for (genvar t = 0; t < TAGS; t++) begin : g_rank_preset
  always @(rank_preset) begin
    force u_dut.u_cpl_rx.u_tags.u_tags_sva.return_rank[t] =
        32'(0 - TAGS * (RANK_EVENTS_LEFT + 1) + t);
    release u_dut.u_cpl_rx.u_tags.u_tags_sva.return_rank[t];
  end
end
`endif

task automatic case_tag_rank_wrap();
  bit [AXI_ADDR_W-1:0] addr = OB_AXI_BASE[0] + 48'h900;
  int tags[$];
  start();

`ifdef PTM_NETLIST
  $fatal(1, "axb_tag_rank_wrap needs the bound tag checker, which a netlist run leaves out");
`else
  @(negedge clk);
  force u_dut.u_cpl_rx.u_tags.u_tags_sva.returns = 32'(0 - TAGS * RANK_EVENTS_LEFT);
  release u_dut.u_cpl_rx.u_tags.u_tags_sva.returns;
  ->rank_preset;
`endif

  tx_log.delete();
  tx_log_on = 1'b1;
  for (int k = 0; k < 40; k++) begin
    u_master.read(k % 4, addr + 48'(64 * (k % 8)), 1);
    while (u_master.ar_queue.size() > 0 || u_master.r_wait.size() > 0) step(1);
  end
  tx_log_on = 1'b0;

  foreach (tx_log[i]) if (tx_is(tx_log[i], TX_MRD)) tags.push_back(tag_of(tx_log[i]));
  if (tags.size() != 40) tb_error($sformatf("%0d of 40 MRd on tl_tx", tags.size()));
  foreach (tags[k])
    if (tags[k] != k % TAGS)
      tb_error($sformatf("read %0d took tag %0d, the tag free longest is %0d", k, tags[k],
                         k % TAGS));

  settle_and_read();
  expect_counter(CNT_TX_MRD, 40);
  expect_error_bits(0);
endtask
