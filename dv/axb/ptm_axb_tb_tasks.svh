// Bridge bench tasks, included in ptm_axb_tb

int seed = 1;
longint timeout_write_edge;
axb_rng test_rng;
int unsigned reg_word[int];

// standard windows: three of each direction, the fourth left off for misses
localparam bit [AXI_ADDR_W-1:0] OB_AXI_BASE[WINDOWS] = '{
    48'h0000_8000_0000,
    48'h0000_9000_0000,
    48'h0000_A000_0000,
    48'h0000_B000_0000
};
localparam bit [63:0] OB_PCIE_BASE[WINDOWS] = '{
    64'h0000_0012_3450_0000,
    64'h0000_0000_4000_0000,
    64'h8000_0000_0010_0000,
    64'h0000_0000_6000_0000
};
localparam int OB_SIZE[WINDOWS] = '{20, 16, 12, 16};
localparam bit [63:0] IB_PCIE_BASE[WINDOWS] = '{
    64'h0000_0000_8000_0000,
    64'h0000_0010_0000_0000,
    64'h0000_0000_9000_0000,
    64'h0000_0000_A000_0000
};
localparam bit [AXI_ADDR_W-1:0] IB_AXI_BASE[WINDOWS] = '{
    48'h0000_1000_0000,
    48'h0000_2000_0000,
    48'h0000_3000_0000,
    48'h0000_4000_0000
};
localparam int IB_SIZE[WINDOWS] = '{20, 16, 12, 16};

function automatic void defaults(string test);
  longint mix = 0;
  // each test draws its own numbers from the one seed
  foreach (test[i]) mix = mix * 31 + longint'(test[i]);
  test_rng = new(longint'(seed) * 1000 + mix);
  u_master.seed(seed);
  u_memory.seed(seed);
  u_link_tx.seed(seed);
  u_link_rx.seed(seed);
endfunction

task automatic step(int cycles);
  repeat (cycles) @(negedge clk);
endtask

//----------------------------------------------------------------------------
// APB, with the bench's copy of the configuration
//----------------------------------------------------------------------------

function automatic void mirror(int unsigned addr, int unsigned data, bit [3:0] strobe);
  int unsigned word = reg_word.exists(addr) ? reg_word[addr] : 0;
  int block;
  for (int b = 0; b < 4; b++) if (strobe[b]) word[8*b+:8] = data[8*b+:8];
  last_change = edges;
  note($sformatf("register %03x written with %08x", addr, data));
  if (addr == AXB_MPS && word[1:0] == 2'd3) return;
  if (addr == AXB_MRRS && word[1:0] == 2'd3) return;
  reg_word[addr] = word;
  case (addr)
    AXB_CTRL: cfg_enable = word[0];
    AXB_REQ_ID: cfg_req_id = word[15:0];
    AXB_MPS: cfg_mps = 128 << word[1:0];
    AXB_MRRS: cfg_mrrs = 128 << word[1:0];
    AXB_RCB: cfg_rcb = word[0] ? 128 : 64;
    AXB_CPL_TIMEOUT: cfg_cpl_timeout = int'(word[23:0]);
    default: ;
  endcase
  if (addr >= AXB_OW_BASE && addr < AXB_IW_BASE + WINDOWS * AXB_WIN_STRIDE) begin
    bit inbound = addr >= AXB_IW_BASE;
    int offset = int'(addr % AXB_WIN_STRIDE);
    block = int'((addr - (inbound ? AXB_IW_BASE : AXB_OW_BASE)) / AXB_WIN_STRIDE);
    if (inbound) begin
      case (offset)
        WIN_CTRL: begin
          ib_win[block].enable = word[WIN_ENABLE_BIT];
          ib_win[block].size = int'(word[WIN_SIZE_LSB+:WIN_SIZE_W]);
        end
        WIN_SRC_LO: ib_win[block].pcie_base[31:12] = word[31:12];
        WIN_SRC_HI: ib_win[block].pcie_base[63:32] = word;
        WIN_DST_LO: ib_win[block].axi_base[31:12] = word[31:12];
        WIN_DST_HI: ib_win[block].axi_base[47:32] = word[15:0];
        default: ;
      endcase
    end else begin
      case (offset)
        WIN_CTRL: begin
          ob_win[block].enable = word[WIN_ENABLE_BIT];
          ob_win[block].ro = word[WIN_RO_BIT];
          ob_win[block].ns = word[WIN_NS_BIT];
          ob_win[block].size = int'(word[WIN_SIZE_LSB+:WIN_SIZE_W]);
        end
        WIN_SRC_LO: ob_win[block].axi_base[31:12] = word[31:12];
        WIN_SRC_HI: ob_win[block].axi_base[47:32] = word[15:0];
        WIN_DST_LO: ob_win[block].pcie_base[31:12] = word[31:12];
        WIN_DST_HI: ob_win[block].pcie_base[63:32] = word;
        default: ;
      endcase
    end
  end
endfunction

task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                   input bit [3:0] strobe, output int unsigned rdata, output bit error);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = 12'(addr);
  pwdata = data;
  pstrb = strobe;
  @(negedge clk);
  penable = 1'b1;
  do @(posedge clk); while (!pready);
  rdata = prdata;
  error = pslverr;
  if (write && !error) mirror(addr, data, strobe);
  if (write && addr == AXB_CPL_TIMEOUT) timeout_write_edge = edges;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
endtask

task automatic reg_write(int unsigned addr, int unsigned data, bit [3:0] strobe = 4'hF,
                         bit expect_error = 1'b0);
  int unsigned rdata;
  bit error;
  apb(1'b1, addr, data, strobe, rdata, error);
  if (error != expect_error)
    tb_error($sformatf("write of %08x to %03x: pslverr %0d, expected %0d", data, addr, error,
                       expect_error));
endtask

task automatic reg_read(int unsigned addr, output int unsigned data, input bit expect_error = 1'b0);
  bit error;
  apb(1'b0, addr, 0, 4'h0, data, error);
  if (error != expect_error)
    tb_error($sformatf("read of %03x: pslverr %0d, expected %0d", addr, error, expect_error));
endtask

function automatic int unsigned window_reg(bit inbound, int n, int offset);
  return (inbound ? AXB_IW_BASE : AXB_OW_BASE) + n * AXB_WIN_STRIDE + offset;
endfunction

task automatic set_ob_window(int n, bit enable, bit [AXI_ADDR_W-1:0] axi_base, int size,
                             bit [63:0] pcie_base, bit ro = 1'b0, bit ns = 1'b0);
  reg_write(window_reg(1'b0, n, WIN_SRC_LO), axi_base[31:0]);
  reg_write(window_reg(1'b0, n, WIN_SRC_HI), 32'(axi_base[47:32]));
  reg_write(window_reg(1'b0, n, WIN_DST_LO), pcie_base[31:0]);
  reg_write(window_reg(1'b0, n, WIN_DST_HI), pcie_base[63:32]);
  reg_write(window_reg(1'b0, n, WIN_CTRL), (size << WIN_SIZE_LSB) | (ns << WIN_NS_BIT) |
                                           (ro << WIN_RO_BIT) | enable);
endtask

task automatic set_ib_window(int n, bit enable, bit [63:0] pcie_base, int size,
                             bit [AXI_ADDR_W-1:0] axi_base);
  reg_write(window_reg(1'b1, n, WIN_SRC_LO), pcie_base[31:0]);
  reg_write(window_reg(1'b1, n, WIN_SRC_HI), pcie_base[63:32]);
  reg_write(window_reg(1'b1, n, WIN_DST_LO), axi_base[31:0]);
  reg_write(window_reg(1'b1, n, WIN_DST_HI), 32'(axi_base[47:32]));
  reg_write(window_reg(1'b1, n, WIN_CTRL), (size << WIN_SIZE_LSB) | enable);
endtask

function automatic int size_code(int bytes);
  return (bytes >= 512) ? 2 : (bytes >= 256) ? 1 : 0;
endfunction

//----------------------------------------------------------------------------
// bring-up
//----------------------------------------------------------------------------

function automatic void forget_traffic();
  ob_expect.delete();
  ib_writes.delete();
  ib_reads.delete();
  rx_cpl_queue.delete();
  rx_req_queue.delete();
  rx_raw_queue.delete();
  tx_cpls.delete();
  u_master.line_open.delete();
endfunction

task automatic reset_dut(int cycles = 4);
  @(negedge clk);
  rst_n = 1'b0;
  tl_link_up = 1'b0;
  link_state = 1'b0;
  step(cycles);
  forget_traffic();
  reg_word.delete();
  foreach (ob_win[n]) ob_win[n] = '{default: 0};
  foreach (ib_win[n]) ib_win[n] = '{default: 0};
  cfg_enable = 1'b0;
  cfg_req_id = '0;
  cfg_mps = 128;
  cfg_mrrs = 512;
  cfg_rcb = 64;
  cfg_cpl_timeout = int'(CPL_TIMEOUT_RESET);
  last_change = edges;
  rst_n = 1'b1;
endtask

task automatic set_link(bit up);
  @(negedge clk);
  tl_link_up = up;
  link_state = up;
  last_change = edges;
  note($sformatf("tl_link_up %0d", up));
  if (!up) u_master.link_down_edge = edges;
endtask

task automatic wait_rx_empty(int bound = 20000);
  int waited = 0;
  while (!tl_rx_buffers_empty) begin
    step(1);
    if (++waited > bound) begin
      tb_error("tl_rx_buffers_empty stayed low");
      return;
    end
  end
endtask

// The transaction layer raises the link only once the bridge's buffers are empty.
task automatic link_up();
  wait_rx_empty();
  set_link(1'b1);
endtask

task automatic configure(int mps = 256, int mrrs = 512, int rcb = 64, bit enable = 1'b1,
                         int timeout = 4096);
  for (int n = 0; n < 3; n++) begin
    set_ob_window(n, 1'b1, OB_AXI_BASE[n], OB_SIZE[n], OB_PCIE_BASE[n], n == 1, n >= 1);
    set_ib_window(n, 1'b1, IB_PCIE_BASE[n], IB_SIZE[n], IB_AXI_BASE[n]);
  end
  set_ob_window(3, 1'b0, OB_AXI_BASE[3], OB_SIZE[3], OB_PCIE_BASE[3]);
  set_ib_window(3, 1'b0, IB_PCIE_BASE[3], IB_SIZE[3], IB_AXI_BASE[3]);
  reg_write(AXB_REQ_ID, 32'h0000_0108);
  reg_write(AXB_MPS, size_code(mps));
  reg_write(AXB_MRRS, size_code(mrrs));
  reg_write(AXB_RCB, rcb == 128);
  reg_write(AXB_CPL_TIMEOUT, timeout);
  reg_write(AXB_IRQ_EN, 32'hFFF);
  reg_write(AXB_CTRL, enable);
endtask

task automatic start(int mps = 256, int mrrs = 512, int rcb = 64, int timeout = 4096);
  reset_dut();
  configure(mps, mrrs, rcb, 1'b1, timeout);
  link_up();
  step(8);
endtask

//----------------------------------------------------------------------------
// traffic
//----------------------------------------------------------------------------

// a random INCR burst inside an outbound window (or outside every one, miss_pct of the time)
function automatic axi_burst_c ob_burst(bit write, int miss_pct = 0, int region = 'h10000,
                                        int size = -1, strobe_e strobe = STRB_FULL,
                                        int max_beats = 64);
  int n = test_rng.range(0, 2);
  bit [AXI_ADDR_W-1:0] addr;
  int bytes_left;
  int beats;
  int len;
  axi_burst_c burst;
  if (size < 0) size = test_rng.percent(70) ? 5 : test_rng.range(0, 4);
  if (test_rng.percent(miss_pct)) n = 3;
  region = (region > (1 << OB_SIZE[n])) ? (1 << OB_SIZE[n]) : region;
  addr = OB_AXI_BASE[n] + AXI_ADDR_W'(test_rng.below(region));
  bytes_left = 4096 - int'(addr % 4096);
  beats = (bytes_left + int'(addr % (1 << size))) >> size;
  if (beats > max_beats) beats = max_beats;
  len = test_rng.range(0, beats - 1);
  burst = u_master.make(write, test_rng.range(0, 3), addr, len, size, strobe);
  burst.lock = test_rng.percent(5);
  return burst;
endfunction

// a random MWr or MRd inside an inbound window, of at most max_bytes
function automatic tlp_c ib_request(bit write, int miss_pct = 0, int max_bytes = -1,
                                    int region = 'h10000);
  int n = test_rng.range(0, 2);
  bit [63:0] addr;
  int count;
  if (max_bytes < 0) max_bytes = write ? cfg_mps : 512;
  if (test_rng.percent(miss_pct)) n = 3;
  region = (region > (1 << IB_SIZE[n])) ? (1 << IB_SIZE[n]) : region;
  addr = IB_PCIE_BASE[n] + 64'(test_rng.below(region));
  count = test_rng.range(1, max_bytes - int'(addr % 4));
  if (int'(addr % 4096) + count > 4096) count = 4096 - int'(addr % 4096);
  return u_link_rx.access(write, addr, count, test_rng.percent(20));
endfunction

// Keeps a few requests queued at every port until the edge given.
task automatic traffic(longint stop, int ob_write_pct = 50, int ob_read_pct = 50,
                       int ib_write_pct = 50, int ib_read_pct = 50, int miss_pct = 0,
                       bit sparse = 1'b1, int depth = 3);
  while (edges < stop) begin
    if (u_master.aw_queue.size() < depth && test_rng.percent(ob_write_pct))
      u_master.push(ob_burst(1'b1, miss_pct, 'h10000, -1,
                             sparse ? strobe_e'(test_rng.range(0, 3)) : STRB_FULL));
    if (u_master.ar_queue.size() < depth && test_rng.percent(ob_read_pct))
      u_master.push(ob_burst(1'b0, miss_pct));
    if (rx_req_queue.size() < depth && test_rng.percent(ib_write_pct))
      u_link_rx.send(ib_request(1'b1, miss_pct));
    if (rx_req_queue.size() < depth && test_rng.percent(ib_read_pct))
      u_link_rx.send(ib_request(1'b0, miss_pct));
    step(test_rng.range(1, 8));
  end
endtask

task automatic backpressure(int pct);
  u_master.aw_gap_pct = pct;
  u_master.w_gap_pct = pct;
  u_master.ar_gap_pct = pct;
  u_master.b_stall_pct = pct;
  u_master.r_stall_pct = pct;
  u_memory.aw_stall_pct = pct;
  u_memory.w_stall_pct = pct;
  u_memory.ar_stall_pct = pct;
  u_memory.r_gap_pct = pct;
  u_link_tx.ready_stall_pct = pct;
  u_link_rx.gap_pct = pct;
  u_link_rx.beat_gap_pct = pct / 2;
endtask

task automatic release_holds();
  note("holds released");
  u_master.aw_hold = 1'b0;
  u_master.w_hold = 1'b0;
  u_master.b_hold = 1'b0;
  u_master.r_hold = 1'b0;
  u_memory.aw_hold = 1'b0;
  u_memory.w_hold = 1'b0;
  u_memory.ar_hold = 1'b0;
  u_memory.b_hold = 1'b0;
  u_link_tx.ready_hold = 1'b0;
  u_link_tx.credit_hold = '0;
endtask

//----------------------------------------------------------------------------
// end of a test
//----------------------------------------------------------------------------

function automatic int partner_busy();
  int count = 0;
  foreach (u_link_tx.outstanding[tag])
    if (!u_link_tx.outstanding[tag].done && u_link_tx.outstanding[tag].fault != FAULT_WITHHOLD)
      count++;
  return count;
endfunction

function automatic bit idle();
  return u_master.outstanding() == 0 && u_memory.outstanding() == 0 && partner_busy() == 0 &&
      rx_cpl_queue.size() == 0 && rx_req_queue.size() == 0 && u_link_rx.now == null &&
      u_link_rx.outstanding() == 0 && !tl_tx_valid &&
      (model == null || ptm_axb_ref_pending(model) == 0);
endfunction

task automatic drain(int bound = 100000);
  int quiet = 0;
  int waited = 0;
  release_holds();
  while (quiet < 40) begin
    step(1);
    quiet = idle() ? quiet + 1 : 0;
    if (++waited > bound) begin
      tb_error($sformatf({"traffic did not drain within %0d cycles: master %0d, memory %0d, ",
                          "partner %0d, rx queues %0d/%0d, requests waiting %0d, model pending %0d"},
                         bound, u_master.outstanding(), u_memory.outstanding(), partner_busy(),
                         rx_cpl_queue.size(), rx_req_queue.size(), u_link_rx.outstanding(),
                         model == null ? 0 : ptm_axb_ref_pending(model)));
      return;
    end
  end
endtask

task automatic check_leftovers();
  int shown = 0;
  foreach (ob_expect[a, i])
      if (!ob_expect[a][i].optional && shown++ < 4)
        tb_error($sformatf("byte %016x of AXI write #%0d never reached the link", a,
                           ob_expect[a][i].burst));
  if (tl_link_up && !u_link_rx.credits_back())
    tb_error($sformatf("credits not returned: PH %0d/%0d PD %0d/%0d NPH %0d/%0d NPD %0d/%0d",
                       u_link_rx.returned_ph, u_link_rx.consumed_ph, u_link_rx.returned_pd,
                       u_link_rx.consumed_pd, u_link_rx.returned_nph, u_link_rx.consumed_nph,
                       u_link_rx.returned_npd, u_link_rx.consumed_npd));
endtask

int unsigned counter[CNT_NUM];
int unsigned err_status;
int unsigned err_log[5];

task automatic read_results();
  reg_read(AXB_ERR_STATUS, err_status);
  reg_read(AXB_ERR_LOG, err_log[0]);
  for (int k = 0; k < 4; k++) reg_read(AXB_ERR_LOG_HDR + 4 * k, err_log[k+1]);
  for (int n = 0; n < CNT_NUM; n++) reg_read(AXB_CNT_BASE + 4 * n, counter[n]);
endtask

function automatic string counter_name(int n);
  ptm_axb_cnt_e which = ptm_axb_cnt_e'(n);
  return which.name();
endfunction

// Where a test leaves an outcome free (a race the spec allows), the model gives the upper end
// of each count, and which error is logged first is not fixed either.
bit results_free;

task automatic compare_results();
  read_results();
  if (model == null) return;
  for (int n = 0; n < CNT_NUM; n++)
    if (results_free ? counter[n] > ptm_axb_ref_counter(model, n) :
                       counter[n] != ptm_axb_ref_counter(model, n))
      tb_error($sformatf("counter %s reads %0d, model %0d", counter_name(n), counter[n],
                         ptm_axb_ref_counter(model, n)));
  if (results_free ? (err_status & ~ptm_axb_ref_err_status(model)) != 0 :
                     err_status != ptm_axb_ref_err_status(model))
    tb_error($sformatf("ERR_STATUS reads %03x, model %03x", err_status,
                       ptm_axb_ref_err_status(model)));
  if (results_free) return;
  for (int k = 0; k < 5; k++)
    if (err_log[k] != ptm_axb_ref_err_log(model, k))
      tb_error($sformatf("ERR_LOG word %0d reads %08x, model %08x", k, err_log[k],
                         ptm_axb_ref_err_log(model, k)));
endtask

// directed expectations of a test, checked after compare_results
task automatic expect_counter(ptm_axb_cnt_e n, int unsigned low, int unsigned high = 0);
  if (high < low) high = low;
  if (counter[n] < low || counter[n] > high)
    tb_error($sformatf("counter %s reads %0d, expected %0d to %0d", n.name(), counter[n], low,
                       high));
endtask

task automatic expect_error_bits(int unsigned bits);
  if (err_status != bits)
    tb_error($sformatf("ERR_STATUS reads %03x, expected %03x", err_status, bits));
endtask

task automatic clear_results();
  for (int n = 0; n < CNT_NUM; n++) reg_write(AXB_CNT_BASE + 4 * n, 0);
  reg_write(AXB_ERR_STATUS, 32'hFFF);
  reg_write(AXB_ERR_LOG, 0);
endtask

function automatic void figure(string name, real value, string unit, string target);
  $display("FIGURE %s: %0.4f %s (%s)", name, value, unit, target);
endfunction

task automatic finish_test(string test);
  drain();
  check_leftovers();
  compare_results();
  if (model != null && ptm_axb_ref_finish(model, edges) != 0)
    tb_error($sformatf("model at the end: %s", ptm_axb_ref_last_error(model)));
  $display("counts: s_axi writes %0d reads %0d, m_axi AW %0d AR %0d, tl_tx TLPs %0d, tl_rx TLPs %0d, model checks %0d",
           u_master.writes_done, u_master.reads_done, u_memory.aw_count, u_memory.ar_count,
           u_link_tx.tlps, u_link_rx.tlps_sent, u_scoreboard.checks);
  $display("counts: read bytes checked %0d, completions checked %0d, ERR_STATUS %03x",
           u_master.bytes_checked, u_link_rx.completions_checked, err_status);
  if (u_scoreboard.checks == 0 && model != null) tb_error("the model checked nothing");
  if (!model_on) $fatal(1, "TEST %s ran without the model, %0d bench errors", test, errors);
  if (errors == 0) $display("TEST %s PASSED", test);
  else $fatal(1, "TEST %s FAILED with %0d errors", test, errors);
  $finish;
endtask
