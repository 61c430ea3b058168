// Tests of the looped bench, included in ptm_axbloop_tb

localparam bit [AGENTS-1:0] ALL_AGENTS = '1;
localparam bit [AGENTS-1:0] SIDE_A = AGENTS'((1 << AGENTS_PER_SIDE) - 1);
localparam bit [AGENTS-1:0] SIDE_B = SIDE_A << AGENTS_PER_SIDE;
// the last agent of each side spins on the flags in the flag test
localparam bit [AGENTS-1:0] SPINNERS = AGENTS'(1 << (AGENTS_PER_SIDE - 1) |
                                               1 << (AGENTS - 1));

task automatic run_agent_set(int ops, bit [AGENTS-1:0] which);
  for (int a = 0; a < AGENTS; a++) begin
    if (!which[a]) continue;
    fork
      automatic int who = a;
      agent_run(who, ops);
    join_none
  end
  wait fork;
endtask

function automatic void storm_mix();
  op_weight[OP_WRITE] = 20;
  op_weight[OP_READ] = 20;
  op_weight[OP_STATUS] = 10;
  op_weight[OP_PRODUCE] = 10;
  op_weight[OP_CONSUME] = 10;
  op_weight[OP_CROSS_PRODUCE] = 6;
  op_weight[OP_CROSS_CONSUME] = 6;
  op_weight[OP_CROSS_CHECK] = 4;
  op_weight[OP_LOCAL_WRITE] = 5;
  op_weight[OP_LOCAL_READ] = 5;
  op_weight[OP_LOCAL_CONSUME] = 8;
endfunction

function automatic void expect_own_data(axi_txn w, axi_txn r, string what);
  if (w.resp != AXI_OKAY || r.rresp.size() == 0 || r.rresp[0] != AXI_OKAY)
    fail($sformatf("%s: write answered %0d, read %0d", what, w.resp,
                   r.rresp.size() > 0 ? r.rresp[0] : 2'bxx));
  else if (r.seen_first != w.uid)
    fail($sformatf("%s: read returned write %0d, expected %0d", what, r.seen_first, w.uid));
endfunction

// Spin on every flag slot of the agent's own memory and read the data as soon as a flag
// changes, so that a flag landing ahead of its data is seen.
task automatic spin_flags(int agent);
  int last[SLOTS];
  foreach (last[k]) last[k] = -1;
  while (!stop_agents) begin
    for (int k = 0; k < SLOTS; k++) begin
      int flag = local_read(agent, 1, k * FLAG_BYTES, 1);
      if (flag != last[k]) begin
        last[k] = flag;
        void'(local_read(agent, 0, k * SLOT_BYTES, SLOT_BYTES / 4));
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_smoke();
  logic [31:0] value;
  axi_txn w;
  axi_txn r;
  loop_rng rng = new(11);
  bring_up();
  for (int s = 0; s < SIDES; s++) begin
    apb_read(s, AXB_ID, value);
    if (value != AXB_ID_VALUE) fail($sformatf("bridge %0d: ID reads %h", s, value));
  end
  traffic_start = cycle;

  // each side writes a block into the other's memory and reads it back
  for (int s = 0; s < SIDES; s++) begin
    int agent = s * AGENTS_PER_SIDE;
    remote_write_whole(agent, 0, FREE_BASE, 64, rng, w);
    remote_read(agent, 0, FREE_BASE, 64, rng, r);
    expect_own_data(w, r, $sformatf("side %0d write and read back", s));
    remote_write_whole(agent, 3, FREE_BASE + 4, 200, rng, w);
    remote_read(agent, 3, FREE_BASE + 4, 200, rng, r);
    expect_own_data(w, r, $sformatf("side %0d 4 DW header write and read back", s));
  end

  // data then flag into B's memory from A, read on B's side of the fabric
  run_op(0, OP_PRODUCE, rng);
  run_op(AGENTS_PER_SIDE, OP_LOCAL_CONSUME, rng);

  // a short mix of everything
  storm_mix();
  run_agent_set(25, ALL_AGENTS);
  traffic_end = cycle;
  drain();
  check_exactly_once();
  check_counters(1'b1, 0);
  print_figures();
endtask

task automatic test_storm();
  longint target = 20_000;
  void'($value$plusargs("TXNS=%d", target));
  bring_up();
  storm_mix();
  agent_max_busy = 6;
  agent_gap_max = 2;
  bridge_txn_target = target;
  traffic_start = cycle;
  run_agent_set(0, ALL_AGENTS);
  traffic_end = cycle;
  drain();
  if (answered[0] + answered[1] < target)
    fail($sformatf("%0d AXI transactions answered, the storm needs %0d", answered[0] + answered[1],
                   target));
  check_exactly_once();
  check_counters(1'b1, 0);
  print_figures();
endtask

// Data and flag in different windows. The memories commit them in either order unless the
// bridge waits for the data's B.
task automatic test_flag();
  int rounds = 150;
  void'($value$plusargs("ROUNDS=%d", rounds));
  bring_up();
  for (int s = 0; s < SIDES; s++) begin
    mem_commit_delay_max[s] = 80;
    mem_young_first_pct[s] = 90;
    mem_aw_stall_pct[s] = 5;
    mem_b_delay_max[s] = 20;
  end
  op_weight[OP_PRODUCE] = 12;
  op_weight[OP_CROSS_PRODUCE] = 8;
  op_weight[OP_CONSUME] = 6;
  op_weight[OP_CROSS_CONSUME] = 6;
  op_weight[OP_CROSS_CHECK] = 4;
  op_weight[OP_LOCAL_CONSUME] = 6;
  traffic_start = cycle;
  fork
    spin_flags(AGENTS_PER_SIDE - 1);
    spin_flags(AGENTS - 1);
    begin
      run_agent_set(rounds, ALL_AGENTS & ~SPINNERS);
      stop_agents = 1'b1;
    end
  join
  traffic_end = cycle;
  drain();
  check_exactly_once();
  check_counters(1'b1, 0);
  print_figures();
endtask

// RO on every outbound window, with posted writes held back by withheld credits (outbound) or
// late B responses (inbound). Reads issued after a write's B must still see it.
task automatic test_ro();
  int ops = 40;
  void'($value$plusargs("OPS=%d", ops));
  for (int s = 0; s < SIDES; s++) for (int n = 0; n < WINDOWS; n++) window_ro[s][n] = 1'b1;
  bring_up();
  traffic_start = cycle;

  // outbound: the posted credits towards the far side stop while a side writes and reads back
  op_weight[OP_WRITE] = 10;
  op_weight[OP_STATUS] = 20;
  op_weight[OP_CROSS_CHECK] = 5;
  for (int s = 0; s < SIDES; s++) begin
    link_p_hold[s] = 1'b1;
    fork
      run_agent_set(ops, s == 0 ? SIDE_A : SIDE_B);
      begin
        step(3000);
        link_p_hold[s] = 1'b0;
      end
    join
  end

  // inbound: the far memory holds its B responses and commits late
  foreach (op_weight[i]) op_weight[i] = 0;
  op_weight[OP_STATUS] = 20;
  op_weight[OP_PRODUCE] = 5;
  op_weight[OP_CONSUME] = 5;
  for (int s = 0; s < SIDES; s++) begin
    mem_commit_delay_max[1-s] = 120;
    mem_b_delay_max[1-s] = 120;
    run_agent_set(ops / 2, s == 0 ? SIDE_A : SIDE_B);
    mem_commit_delay_max[1-s] = 20;
    mem_b_delay_max[1-s] = 10;
  end

  // everything at once, where RO completions may pass posted writes
  storm_mix();
  run_agent_set(ops, ALL_AGENTS);
  traffic_end = cycle;
  drain();
  check_exactly_once();
  check_counters(1'b1, 0);
  print_figures();
endtask

// link down and up in mid-traffic, once with the far inbound posted buffer full
task automatic test_link_toggle();
  int bounces = 12;
  void'($value$plusargs("BOUNCES=%d", bounces));
  bring_up();
  storm_mix();
  traffic_start = cycle;
  fork
    run_agent_set(0, ALL_AGENTS);
    begin
      for (int k = 0; k < bounces; k++) begin
        step(test_rng.range(1500, 4000));
        if (k == 2) begin
          // A's writes fill B's inbound posted buffer behind a held AWREADY
          op_weight[OP_WRITE] = 60;
          mem_aw_hold[1] = 1'b1;
          step(1000);
          link_go_down();
          step(20);
          mem_aw_hold[1] = 1'b0;
          link_go_up();
          // the partner sends at its full advertised credit
          link_ready_pct[0] = 100;
          step(2000);
          link_ready_pct[0] = 90;
          storm_mix();
        end else begin
          link_go_down();
          step(test_rng.range(10, 300));
          link_go_up();
        end
      end
      step(3000);
      stop_agents = 1'b1;
    end
  join
  traffic_end = cycle;
  drain();
  check_exactly_once();
  check_counters(1'b0, 1 << ERR_REFUSED | 1 << ERR_LINK_DOWN);
  if (counter[1][CNT_RX_DISCARD] == 0)
    fail("bridge 1 discarded no inbound request at the link down with its posted buffer full");
  print_figures();
endtask

// both ends reset together in mid-traffic, with requests on the ports in the first cycle after it
task automatic test_reset();
  axi_txn first[$];
  loop_rng rng = new(13);
  bring_up();
  storm_mix();
  traffic_start = cycle;
  fork
    run_agent_set(0, ALL_AGENTS);
    begin
      step(4000);
      pause_issue = 1'b1;
      apply_reset(6);

      // requests and an APB read of ID timed for the first cycle after reset, the APB setup
      // phase still in reset
      @(negedge clk);
      for (int s = 0; s < SIDES; s++) begin
        axi_txn w = build_write(s * AGENTS_PER_SIDE, 0, FREE_BASE, 64, 5, 0, 1'b0, rng);
        axi_txn r = build_read(s * AGENTS_PER_SIDE, 0, FREE_BASE, 64, 5, rng);
        submit(w);
        submit(r);
        first.push_back(w);
        first.push_back(r);
        release_with_traffic[s] = 1'b1;
        psel[s] = 1'b1;
        penable[s] = 1'b0;
        pwrite[s] = 1'b0;
        paddr[s] = AXB_ID;
      end
      @(posedge clk);
      rst_n <= 1'b1;
      for (int s = 0; s < SIDES; s++) penable[s] <= 1'b1;
      @(posedge clk);
      for (int s = 0; s < SIDES; s++) begin
        if (!pready[s] || prdata[s] !== AXB_ID_VALUE)
          fail($sformatf("bridge %0d: APB read in the first cycle after reset: PREADY %0d, %h",
                         s, pready[s], prdata[s]));
        psel[s] <= 1'b0;
        penable[s] <= 1'b0;
      end
      foreach (first[i]) wait_done(first[i]);
      foreach (first[i]) begin
        if (!first[i].expect_refused)
          fail($sformatf("side %0d: a request of the first cycle was taken as enabled",
                         first[i].side));
      end

      for (int s = 0; s < SIDES; s++) configure(s);
      link_go_up();
      pause_issue = 1'b0;
      step(6000);
      stop_agents = 1'b1;
    end
  join
  traffic_end = cycle;
  drain();
  check_exactly_once();
  check_counters(1'b1, 1 << ERR_REFUSED);
  for (int s = 0; s < SIDES; s++)
    if (counter[s][CNT_REFUSED] < 2)
      fail($sformatf("bridge %0d: CNT_REFUSED %0d after two refused requests", s,
                     counter[s][CNT_REFUSED]));
  print_figures();
endtask

task automatic run_case(string test);
  $display("TEST %s seed %0d RTT %0d", test, seed, rtt);
  case (test)
    "axb_loop_smoke": test_smoke();
    "axb_loop_storm": test_storm();
    "axb_loop_flag": test_flag();
    "axb_loop_ro": test_ro();
    "axb_loop_link_toggle": test_link_toggle();
    "axb_loop_reset": test_reset();
    default: $fatal(1, "no test named %s", test);
  endcase
endtask
