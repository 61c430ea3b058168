// Bring-up, registers, link control, the agents' operations and end-of-test checks,
// included in ptm_axbloop_tb

loop_rng test_rng;
int mps;
int mrrs;
int rcb;
bit pause_issue;
bit stop_agents;
int agent_busy[AGENTS];
int agent_max_busy = 4;
int agent_gap_max = 4;
longint bridge_txn_target;
longint traffic_start;
longint traffic_end;
int unsigned counter[SIDES][CNT_NUM];
int unsigned err_status[SIDES];

// operations of an agent
typedef enum int {
  OP_WRITE,
  OP_READ,
  OP_STATUS,
  OP_PRODUCE,
  OP_CONSUME,
  OP_CROSS_PRODUCE,
  OP_CROSS_CONSUME,
  OP_CROSS_CHECK,
  OP_LOCAL_WRITE,
  OP_LOCAL_READ,
  OP_LOCAL_CONSUME,
  OP_NUM
} op_e;

int op_weight[OP_NUM];

// slots of the producer-consumer patterns, in the lower half of each window's region: data in
// windows 0 and 2, flags in windows 1 and 3
localparam int SLOTS = 16;
localparam int SLOT_BYTES = 512;
localparam int FLAG_BYTES = 32;
localparam int FREE_BASE = REGION_BYTES / 2;

function automatic void defaults();
  default_knobs();
  test_rng = new(7);
  mps = test_rng.below(3);
  mrrs = test_rng.below(3);
  rcb = test_rng.below(2);
  pause_issue = 1'b0;
  stop_agents = 1'b0;
  bridge_txn_target = 0;
  foreach (agent_busy[a]) agent_busy[a] = 0;
  foreach (op_weight[i]) op_weight[i] = 0;
  for (int s = 0; s < SIDES; s++) begin
    answered[s] = 0;
    issued[s] = 0;
    outstanding[s] = 0;
  end
  reset_images();
endfunction

task automatic step(int cycles);
  repeat (cycles) @(posedge clk);
endtask

//----------------------------------------------------------------------------
// APB
//----------------------------------------------------------------------------

task automatic apb(int side, bit write, logic [11:0] addr, logic [31:0] data,
                   output logic [31:0] rdata, output bit error);
  @(posedge clk);
  psel[side] <= 1'b1;
  penable[side] <= 1'b0;
  pwrite[side] <= write;
  paddr[side] <= addr;
  pwdata[side] <= data;
  pstrb[side] <= 4'hF;
  @(posedge clk);
  penable[side] <= 1'b1;
  do @(posedge clk); while (!pready[side]);
  rdata = prdata[side];
  error = pslverr[side];
  psel[side] <= 1'b0;
  penable[side] <= 1'b0;
endtask

task automatic apb_write(int side, logic [11:0] addr, logic [31:0] data);
  logic [31:0] unused;
  bit error;
  apb(side, 1'b1, addr, data, unused, error);
  if (error) fail($sformatf("bridge %0d: APB write of %h to %h answered PSLVERR", side, data, addr));
endtask

task automatic apb_read(int side, logic [11:0] addr, output logic [31:0] data);
  bit error;
  apb(side, 1'b0, addr, '0, data, error);
  if (error) fail($sformatf("bridge %0d: APB read of %h answered PSLVERR", side, addr));
  if ($isunknown(data)) fail($sformatf("bridge %0d: APB read of %h gave %h", side, addr, data));
endtask

function automatic logic [11:0] window_reg(logic [11:0] base, int n, logic [4:0] offset);
  return base + 12'(n) * AXB_WIN_STRIDE + 12'(offset);
endfunction

// both bridges the same way: outbound window n of each lands in inbound window n of the other
task automatic configure(int side);
  apb_write(side, AXB_REQ_ID, side == 0 ? 32'h0100 : 32'h0200);
  apb_write(side, AXB_MPS, 32'(mps));
  apb_write(side, AXB_MRRS, 32'(mrrs));
  apb_write(side, AXB_RCB, 32'(rcb));
  apb_write(side, AXB_CPL_TIMEOUT, 32'h0010_0000);
  for (int n = 0; n < WINDOWS; n++) begin
    logic [31:0] ow_ctrl = 32'(WIN_LOG2) << WIN_SIZE_LSB | 32'(1) << WIN_ENABLE_BIT |
        32'(window_ro[side][n]) << WIN_RO_BIT | 32'(n == 2) << WIN_NS_BIT;
    apb_write(side, window_reg(AXB_OW_BASE, n, WIN_SRC_LO), {ow_axi_base(n)[31:12], 12'h0});
    apb_write(side, window_reg(AXB_OW_BASE, n, WIN_SRC_HI), 32'(ow_axi_base(n)[47:32]));
    apb_write(side, window_reg(AXB_OW_BASE, n, WIN_DST_LO), {pcie_base(n)[31:12], 12'h0});
    apb_write(side, window_reg(AXB_OW_BASE, n, WIN_DST_HI), pcie_base(n)[63:32]);
    apb_write(side, window_reg(AXB_OW_BASE, n, WIN_CTRL), ow_ctrl);
    apb_write(side, window_reg(AXB_IW_BASE, n, WIN_SRC_LO), {pcie_base(n)[31:12], 12'h0});
    apb_write(side, window_reg(AXB_IW_BASE, n, WIN_SRC_HI), pcie_base(n)[63:32]);
    apb_write(side, window_reg(AXB_IW_BASE, n, WIN_DST_LO), {iw_axi_base(n)[31:12], 12'h0});
    apb_write(side, window_reg(AXB_IW_BASE, n, WIN_DST_HI), 32'(iw_axi_base(n)[47:32]));
    apb_write(side, window_reg(AXB_IW_BASE, n, WIN_CTRL),
              32'(WIN_LOG2) << WIN_SIZE_LSB | 32'(1) << WIN_ENABLE_BIT);
  end
  apb_write(side, AXB_CTRL, 32'h1);
  // a request accepted two edges after the write sees it
  step(2);
  enabled[side] = 1'b1;
endtask

task automatic read_registers();
  for (int s = 0; s < SIDES; s++) begin
    logic [31:0] value;
    for (int n = 0; n < CNT_NUM; n++) begin
      apb_read(s, AXB_CNT_BASE + 12'(4 * n), value);
      counter[s][n] = value;
    end
    apb_read(s, AXB_ERR_STATUS, value);
    err_status[s] = value;
  end
endtask

//----------------------------------------------------------------------------
// reset and link
//----------------------------------------------------------------------------

task automatic link_go_down();
  @(posedge clk);
  link_up <= 1'b0;
  link_is_up = 1'b0;
  link_downs++;
  down_cycle = cycle + 1;
  mark_unfinished_lost();
  if (trace) $display("cycle %0d: link down", cycle + 1);
endtask

// up again once both bridges show empty inbound buffers, as the transaction layer must wait
task automatic link_go_up();
  longint start;
  while (cycle < down_cycle + 3) @(posedge clk);
  start = cycle;
  while (!(tl_rx_buffers_empty[0] && tl_rx_buffers_empty[1])) begin
    @(posedge clk);
    if (cycle - start > stall_limit)
      $fatal(1, "tl_rx_buffers_empty did not rise within %0d cycles of link down", stall_limit);
  end
  link_up <= 1'b1;
  mark_unfinished_lost();
  link_is_up = 1'b1;
  up_cycle = cycle + 1;
  if (trace) $display("cycle %0d: link up", cycle + 1);
  note_progress();
endtask

task automatic apply_reset(int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  link_up <= 1'b0;
  link_is_up = 1'b0;
  down_cycle = cycle + 1;
  for (int s = 0; s < SIDES; s++) begin
    enabled[s] = 1'b0;
    psel[s] <= 1'b0;
    penable[s] <= 1'b0;
  end
  mark_unfinished_lost();
  step(cycles);
endtask

task automatic bring_up();
  for (int s = 0; s < SIDES; s++) begin
    psel[s] = 1'b0;
    penable[s] = 1'b0;
    pwrite[s] = 1'b0;
    paddr[s] = '0;
    pwdata[s] = '0;
    pstrb[s] = 4'hF;
  end
  apply_reset(8);
  @(posedge clk);
  rst_n <= 1'b1;
  step(2);
  for (int s = 0; s < SIDES; s++) configure(s);
  link_go_up();
  step(4);
  $display("TEST config: seed %0d RTT %0d MPS %0d MRRS %0d RCB %0d", seed, rtt, 128 << mps,
           128 << mrrs, rcb ? 128 : 64);
endtask

//----------------------------------------------------------------------------
// agents' operations
//----------------------------------------------------------------------------

task automatic wait_done(axi_txn t);
  while (!t.done) @(posedge clk);
endtask

function automatic int pick_size(loop_rng rng);
  int roll = rng.below(100);
  return roll < 70 ? 5 : roll < 80 ? 4 : roll < 90 ? 3 : 2;
endfunction

// bytes from a DW-aligned offset that stay within one 4 KB page
function automatic int fit_page(int offset, int bytes);
  int room = PAGE_BYTES - offset % PAGE_BYTES;
  return bytes > room ? room : bytes;
endfunction

function automatic int free_offset(loop_rng rng, int bytes);
  return FREE_BASE + 4 * rng.below((REGION_BYTES - FREE_BASE - bytes) / 4 + 1);
endfunction

task automatic remote_write(int agent, int window, int offset, int bytes, loop_rng rng,
                            output axi_txn t);
  int size = pick_size(rng);
  int sparse = rng.chance(20) ? 20 : 0;
  t = build_write(agent, window, offset, fit_page(offset, bytes), size, sparse, rng.chance(20),
                  rng);
  submit(t);
  wait_done(t);
endtask

task automatic remote_write_whole(int agent, int window, int offset, int bytes, loop_rng rng,
                                  output axi_txn t);
  t = build_write(agent, window, offset, fit_page(offset, bytes), 5, 0, 1'b0, rng);
  submit(t);
  wait_done(t);
endtask

task automatic remote_read(int agent, int window, int offset, int bytes, loop_rng rng,
                           output axi_txn t);
  t = build_read(agent, window, offset, fit_page(offset, bytes), pick_size(rng), rng);
  submit(t);
  wait_done(t);
endtask

function automatic bit [MAX_WRITE_DWS-1:0] full_mask(int dws);
  bit [MAX_WRITE_DWS-1:0] mask = '0;
  for (int i = 0; i < dws; i++) mask[i] = 1'b1;
  return mask;
endfunction

function automatic int random_bytes(loop_rng rng, int most);
  int roll = rng.below(100);
  if (roll < 30) return 4 * rng.range(1, 8);
  if (roll < 80) return 4 * rng.range(8, 64);
  return 4 * rng.range(64, most / 4);
endfunction

task automatic run_op(int agent, op_e op, loop_rng rng);
  axi_txn t;
  axi_txn u;
  int slot = rng.below(SLOTS);
  int window = rng.below(WINDOWS);
  int bytes = random_bytes(rng, 512);
  int offset = free_offset(rng, bytes);
  case (op)
    OP_WRITE: remote_write(agent, window, offset, bytes, rng, t);
    OP_READ: remote_read(agent, window, offset, bytes, rng, t);
    OP_STATUS: begin
      remote_write(agent, window, offset, bytes, rng, t);
      if (t.resp == AXI_OKAY && !t.aborted) remote_read(agent, window, offset, bytes, rng, u);
    end
    OP_PRODUCE: begin
      remote_write_whole(agent, 0, slot * SLOT_BYTES, 4 * rng.range(8, SLOT_BYTES / 4), rng, t);
      if (t.resp == AXI_OKAY && !t.aborted)
        remote_write_whole(agent, 1, slot * FLAG_BYTES, 4 * rng.range(1, FLAG_BYTES / 4), rng, u);
    end
    OP_CONSUME: begin
      remote_read(agent, 1, slot * FLAG_BYTES, 4, rng, t);
      remote_read(agent, 0, slot * SLOT_BYTES, SLOT_BYTES, rng, u);
    end
    OP_CROSS_PRODUCE: begin
      remote_write_whole(agent, 2, slot * SLOT_BYTES, 4 * rng.range(8, SLOT_BYTES / 4), rng, t);
      if (t.resp == AXI_OKAY && !t.aborted)
        local_write(agent, 3, slot * FLAG_BYTES, 1, full_mask(1));
    end
    OP_CROSS_CONSUME: begin
      // the flag comes back in a completion, which must not pass the data written ahead of it
      remote_read(agent, 3, slot * FLAG_BYTES, 4, rng, t);
      if (!t.aborted) void'(local_read(agent, 2, slot * SLOT_BYTES, SLOT_BYTES / 4));
    end
    OP_CROSS_CHECK: begin
      void'(local_read(agent, 3, slot * FLAG_BYTES, 1));
      remote_read(agent, 2, slot * SLOT_BYTES, SLOT_BYTES, rng, t);
    end
    OP_LOCAL_WRITE: local_write(agent, window, offset, bytes / 4, full_mask(bytes / 4));
    OP_LOCAL_READ: void'(local_read(agent, window, offset, bytes / 4));
    OP_LOCAL_CONSUME: begin
      void'(local_read(agent, 1, slot * FLAG_BYTES, 1));
      void'(local_read(agent, 0, slot * SLOT_BYTES, SLOT_BYTES / 4));
    end
    default: ;
  endcase
  @(posedge clk);
endtask

function automatic op_e pick_op(loop_rng rng);
  int total = 0;
  int roll;
  foreach (op_weight[i]) total += op_weight[i];
  roll = rng.below(total);
  foreach (op_weight[i]) begin
    if (roll < op_weight[i]) return op_e'(i);
    roll -= op_weight[i];
  end
  return OP_READ;
endfunction

function automatic bit target_reached();
  return bridge_txn_target > 0 && issued[0] + issued[1] >= bridge_txn_target;
endfunction

// one agent: operations in parallel up to its limit, until the test stops it
task automatic agent_run(int agent, int ops);
  loop_rng rng = new(5000 + agent);
  for (int i = 0; (ops == 0 || i < ops) && !stop_agents && !target_reached(); i++) begin
    while (pause_issue || agent_busy[agent] >= agent_max_busy) @(posedge clk);
    agent_busy[agent]++;
    fork
      automatic int who = agent;
      automatic op_e op = pick_op(rng);
      automatic loop_rng op_rng = new(longint'(agent) << 32 | longint'(i));
      begin
        run_op(who, op, op_rng);
        agent_busy[who]--;
      end
    join_none
    step(rng.range(0, agent_gap_max));
  end
  while (agent_busy[agent] > 0) @(posedge clk);
endtask

//----------------------------------------------------------------------------
// end of test
//----------------------------------------------------------------------------

// every answer in, the wires empty, every credit returned, the memories idle
task automatic drain();
  longint start = cycle;
  while (outstanding[0] + outstanding[1] > 0 || link_in_flight[0] + link_in_flight[1] > 0 ||
         mem_pending[0] + mem_pending[1] > 0 || !(link_outstanding[0][0] == 0 &&
         link_outstanding[0][1] == 0 && link_outstanding[0][2] == 0 &&
         link_outstanding[0][3] == 0 && link_outstanding[1][0] == 0 &&
         link_outstanding[1][1] == 0 && link_outstanding[1][2] == 0 &&
         link_outstanding[1][3] == 0)) begin
    @(posedge clk);
    if (cycle - start > stall_limit) begin
      for (int d = 0; d < SIDES; d++)
        fail($sformatf("link %0d: credits still out after the traffic: PH %0d PD %0d NPH %0d NPD %0d",
                       d, link_outstanding[d][0], link_outstanding[d][1],
                       link_outstanding[d][2], link_outstanding[d][3]));
      $fatal(1, "the bench did not drain: %0d and %0d transactions outstanding, memories %0d %0d",
             outstanding[0], outstanding[1], mem_pending[0], mem_pending[1]);
    end
  end
  step(8);
endtask

task automatic check_exactly_once();
  int whole = 0;
  int lost = 0;
  foreach (writes[i]) begin
    write_rec w = writes[i];
    if (i == 0 || w.local_write || w.failed || w.log_index < 0) continue;
    if (w.lost) begin
      lost++;
      continue;
    end
    whole++;
    if (w.committed != w.expected)
      fail($sformatf("write %0d of agent %0d answered OKAY, %0d of its %0d DWs landed", w.uid,
                     w.agent, w.committed, w.expected));
  end
  $display("TEST writes answered OKAY and landed whole: %0d, lost at a link down or reset: %0d",
           whole, lost);
endtask

// Counters agree with the link and with each other when no link down came since reset. Only
// the allowed error classes may be raised.
task automatic check_counters(bit exact, int unsigned allowed);
  int zero[$] = '{CNT_MALFORMED, CNT_UNEXPECTED_CPL, CNT_CPL_TIMEOUT, CNT_POISONED,
                  CNT_DROPPED_WR, CNT_RX_OVERFLOW, CNT_M_AXI_ERR, CNT_S_AXI_ERR, CNT_RX_UR,
                  CNT_RX_CA, CNT_TX_UR, CNT_TX_CA};
  read_registers();
  for (int s = 0; s < SIDES; s++) begin
    int far = 1 - s;
    if (err_status[s] & ~allowed)
      fail($sformatf("bridge %0d: ERR_STATUS %h", s, err_status[s]));
    foreach (zero[i])
      if (counter[s][zero[i]] != 0)
        fail($sformatf("bridge %0d: counter %0d is %0d", s, zero[i], counter[s][zero[i]]));
    if (exact) begin
      if (counter[s][CNT_TX_MWR] != link_tlps[s][CLASS_P] ||
          counter[far][CNT_RX_P] != link_tlps[s][CLASS_P])
        fail($sformatf("link %0d carried %0d MWr, CNT_TX_MWR %0d, far CNT_RX_P %0d", s,
                       link_tlps[s][CLASS_P], counter[s][CNT_TX_MWR], counter[far][CNT_RX_P]));
      if (counter[s][CNT_TX_MRD] != link_tlps[s][CLASS_NP] ||
          counter[far][CNT_RX_NP] != link_tlps[s][CLASS_NP])
        fail($sformatf("link %0d carried %0d MRd, CNT_TX_MRD %0d, far CNT_RX_NP %0d", s,
                       link_tlps[s][CLASS_NP], counter[s][CNT_TX_MRD], counter[far][CNT_RX_NP]));
      if (counter[s][CNT_TX_CPL] != link_tlps[s][CLASS_CPL] ||
          counter[far][CNT_RX_CPL] != link_tlps[s][CLASS_CPL])
        fail($sformatf("link %0d carried %0d completions, CNT_TX_CPL %0d, far CNT_RX_CPL %0d",
                       s, link_tlps[s][CLASS_CPL], counter[s][CNT_TX_CPL],
                       counter[far][CNT_RX_CPL]));
      if ((counter[s][CNT_REFUSED] != 0 && !allowed[ERR_REFUSED]) ||
          counter[s][CNT_TX_DISCARD] != 0 ||
          counter[s][CNT_RX_DISCARD] != 0 || counter[s][CNT_CPL_DISCARD] != 0)
        fail($sformatf("bridge %0d: refused %0d, discards %0d %0d %0d without a link down", s,
                       counter[s][CNT_REFUSED], counter[s][CNT_TX_DISCARD],
                       counter[s][CNT_RX_DISCARD], counter[s][CNT_CPL_DISCARD]));
    end
  end
endtask

task automatic print_figures();
  longint cycles = traffic_end - traffic_start;
  if (cycles < 1) cycles = 1;
  for (int s = 0; s < SIDES; s++) begin
    $display("TEST side %0d: %0d AXI transactions, %0d bytes written and %0d read in %0d cycles, %.2f bytes per cycle",
             s, answered[s], bytes_written[s], bytes_read[s], cycles,
             real'(bytes_written[s] + bytes_read[s]) / real'(cycles));
    $display("TEST side %0d: read latency mean %0d max %0d cycles from AR to the last R beat", s,
             reads_done[s] > 0 ? read_latency_sum[s] / reads_done[s] : 0, read_latency_max[s]);
    $display("TEST link %0d: %0d MWr, %0d MRd, %0d completions, %.3f payload beats per cycle, %0d beats lost at link down",
             s, link_tlps[s][CLASS_P], link_tlps[s][CLASS_NP], link_tlps[s][CLASS_CPL],
             real'(link_payload_beats[s]) / real'(cycles), link_beats_dropped[s]);
  end
  $display("TEST ordering checks %0d over %0d DWs read, %0d DWs written", ordering_checks,
           dws_checked, dws_committed);
endtask

task automatic finish_test(string test);
  g_side[0].u_ref.finish();
  g_side[1].u_ref.finish();
  if (error_count == 0) begin
    $display("TEST %s PASSED", test);
  end else begin
    $display("TEST %s FAILED with %0d errors", test, error_count);
    $fatal(1, "TEST %s FAILED", test);
  end
  $finish;
endtask
