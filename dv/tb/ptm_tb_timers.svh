// Timer tests at the ports, included inside ptm_tb_top

  // port watchers, every time as the clock edge it happened at

  longint retrain_request_edge[2];
  int retrain_requests[2];
  longint nio_rise[2][$];
  longint nio_fall[2][$];
  longint dllp_last_edge[2][$];
  logic [31:0] dllp_last_value[2][$];
  logic [1:0] request_before[2];
  bit nio_before[2];
  int dllp_beats_in[2];
  logic [31:0] dllp_word_in[2];

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (rdi_lp_state_req[side] == LINK_RETRAIN && request_before[side] != LINK_RETRAIN) begin
        retrain_request_edge[side] = cycle - 1;
        retrain_requests[side]++;
        if (rst_n[side]) ptm_ref_log_retrain(model[1-side], cycle - 1);
      end
      request_before[side] = rdi_lp_state_req[side];

      if (fdi_pl_nio_req[side] === 1'b1 && !nio_before[side]) nio_rise[side].push_back(cycle - 1);
      if (fdi_pl_nio_req[side] !== 1'b1 && nio_before[side]) nio_fall[side].push_back(cycle - 1);
      nio_before[side] = fdi_pl_nio_req[side] === 1'b1;

      if (!rst_n[side] || fdi_pl_state_sts[side] inside {LINK_RESET, LINK_ERROR})
        dllp_beats_in[side] = 0;
      else if (fdi_lp_dllp_valid[side] === 1'b1) begin
        dllp_word_in[side][dllp_beats_in[side]*DLLP_W+:DLLP_W] = fdi_lp_dllp[side];
        dllp_beats_in[side]++;
        if (dllp_beats_in[side] == DLLP_BITS / DLLP_W) begin
          dllp_last_edge[side].push_back(cycle);
          dllp_last_value[side].push_back(dllp_word_in[side]);
          dllp_beats_in[side] = 0;
        end
      end
    end
  end

  function automatic void expect_edge(string what, longint seen, longint expected);
    $display("%s: edge %0d, the specification gives %0d", what, seen, expected);
    if (seen != expected)
      tb_error($sformatf("%s at edge %0d, expected %0d (%0d off)", what, seen, expected,
                         seen - expected));
  endfunction

  // commit edge of the flit that carried a DLLP, -1 if none did
  function automatic longint commit_of_dllp(int side, logic [31:0] value);
    for (int i = 0; i < wire_dlp[side].size(); i++)
      if (wire_dlp[side][i][31:0] == value) return wire_commit[side][i];
    return -1;
  endfunction

  // the first edge in a list after a given edge, -1 if none
  function automatic longint first_after(longint edges[$], longint after);
    foreach (edges[i]) if (edges[i] > after) return edges[i];
    return -1;
  endfunction

  // One DLLP of the given slot from the protocol layer, returning the edge of its last beat.
  task automatic offer_dllp(input int side, input int slot, output longint last_edge,
                            output logic [31:0] value);
    int count = dllp_last_edge[side].size();
    int waited = 0;
    dllp_slot_only[side] = slot;
    ofc_pct[side] = 0;
    dllp_interval[side] = 1;
    dllp_on[side] = 1'b1;
    while (fdi_lp_dllp_valid[side] !== 1'b1 && waited++ < 50) @(posedge clk);
    dllp_on[side] = 1'b0;
    while (dllp_last_edge[side].size() == count && waited++ < 100) @(posedge clk);
    if (dllp_last_edge[side].size() == count) begin
      tb_error("the DLLP was not offered");
      last_edge = 0;
      value = 0;
      return;
    end
    last_edge = dllp_last_edge[side][$];
    value = dllp_last_value[side][$];
  endtask

  task automatic expect_log(input int side, input int error_class, input bit rx_run,
                            input int log_seq, input int log_ref, input string what);
    int unsigned log;
    int unsigned expected = 32'h8000_0000 | int'(rx_run) << 21 | error_class << 16 |
        (log_seq & 8'hFF) << 8 | (log_ref & 8'hFF);
    apb_read(REG_ERR_LOG, log, side);
    $display("%s: ERR_LOG %08x after %s, expected %08x", side_name(side), log, what, expected);
    if (log != expected)
      tb_error($sformatf("%s: ERR_LOG %08x after %s, expected %08x", side_name(side), log, what,
                         expected));
    check_log(side, what);
  endtask

  task automatic quiet_link(input int settle = 600);
    blackout = '{1'b0, 1'b0};
    wait_link_up(20000);
    wait_drained(20000, 1'b0, settle);
  endtask

  // The ack for B's lone flit rides a NOP flit of A driven after edge E + ACK_DELAY + 6.
  task automatic check_ack_delay(input int delay);
    int nops = nops_sent[SIDE_A];
    int waited = 0;
    apb_write(REG_ACK_DELAY, delay, SIDE_A);
    flits_left[SIDE_B] = 1;
    while (nops_sent[SIDE_A] == nops && waited++ < delay + 2000) @(posedge clk);
    if (nops_sent[SIDE_A] == nops) tb_error("A never acked B's flit");
    else
      expect_edge($sformatf("ACK_DELAY %0d: commit of A's NOP flit", delay), nop_start[SIDE_A] - 1,
                  payload_arrival[SIDE_A] + delay + 6);
    quiet_link(300);
  endtask

  // A's lone flit loses its acks. Its first timeout replay is driven after t + T + 2, and the
  // next one T + 1 after that. With T = 0 no replay comes at all. A's own Nak retries are off,
  // because the CRC-bad ack from B opens a Nak episode at A whose retry run would also count
  // toward NAK_RUN.
  task automatic check_replay_timeout(input int timeout, input bit with_log);
    int earlier = replay_start_list[SIDE_A].size();
    int timeouts = replays_timeout[SIDE_A];
    longint first;
    int waited = 0;
    apb_write(REG_REPLAY_TIMEOUT, timeout, SIDE_A);
    apb_write(REG_NAK_RETRY, 0, SIDE_A);
    blackout[SIDE_B] = 1'b1;
    flits_left[SIDE_A] = 1;
    if (timeout == 0) begin
      repeat (3000) @(posedge clk);
      if (replay_start_list[SIDE_A].size() != earlier)
        tb_error("REPLAY_TIMEOUT 0: a lost ack led to a replay");
      else $display("REPLAY_TIMEOUT 0: no replay in 3000 cycles after the lost ack");
      blackout[SIDE_B] = 1'b0;
      // B acks the flit with its next flit, so nothing stays unacked for the next check
      flits_left[SIDE_B] = 1;
      quiet_link();
      apb_write(REG_NAK_RETRY, NAK_RETRY_RESET, SIDE_A);
      return;
    end

    // B's one ack NOP flit hits A as a CRC error, so the log is cleared after it
    if (with_log) begin
      repeat (rtt + 150) @(posedge clk);
      apb_write(REG_ERR_LOG, 0, SIDE_A);
    end
    while (replays_timeout[SIDE_A] == timeouts && waited++ < timeout + 3000) @(posedge clk);
    if (with_log) begin
      repeat (20) @(posedge clk);
      expect_log(SIDE_A, ERR_REPLAY_TIMEOUT, 1'b0, wire_new[SIDE_A] - 1, wire_new[SIDE_A] - 1,
                 "a replay timeout");
    end
    while (replay_start_list[SIDE_A].size() < earlier + 2 && waited++ < 2 * timeout + 3000)
      @(posedge clk);
    if (replay_start_list[SIDE_A].size() < earlier + 2) begin
      tb_error($sformatf("REPLAY_TIMEOUT %0d: fewer than two timeout replays", timeout));
    end else begin
      first = replay_start_list[SIDE_A][earlier] - 1;
      if (replay_cause_list[SIDE_A][earlier] != 1 || replay_cause_list[SIDE_A][earlier+1] != 1)
        tb_error("the replays were not timeouts");
      expect_edge($sformatf("REPLAY_TIMEOUT %0d: first timeout replay", timeout), first,
                  new_start[SIDE_A] - 1 + timeout + 2);
      expect_edge($sformatf("REPLAY_TIMEOUT %0d: second timeout replay", timeout),
                  replay_start_list[SIDE_A][earlier+1] - 1, first + timeout + 1);
    end
    blackout[SIDE_B] = 1'b0;
    quiet_link();
    apb_write(REG_NAK_RETRY, NAK_RETRY_RESET, SIDE_A);
  endtask

  // A's lone flit is lost, so B's Nak goes unanswered. B asks again NAK_RETRY + 1 cycles after
  // each Nak's commit point. With NAK_RETRY 0 B sends one Nak only.
  task automatic check_nak_retry(input int period, input int naks);
    int unsigned retried_before;
    int unsigned retried;
    int waited = 0;
    apb_write(REG_NAK_RETRY, period, SIDE_B);
    // A replays only on B's Naks
    apb_write(REG_REPLAY_TIMEOUT, 8000, SIDE_A);
    read_counter(SIDE_B, CNT_RX_NAK_RETRY, retried_before);
    nak_start[SIDE_B].delete();
    blackout[SIDE_A] = 1'b1;
    flits_left[SIDE_A] = 1;
    if (period == 0) begin
      repeat (3000) @(posedge clk);
      read_counter(SIDE_B, CNT_RX_NAK_RETRY, retried);
      $display("NAK_RETRY 0: %0d Nak flits from B, %0d retries counted", nak_start[SIDE_B].size(),
               retried - retried_before);
      if (nak_start[SIDE_B].size() != 1 || retried != retried_before)
        tb_error($sformatf("NAK_RETRY 0: %0d Nak flits and %0d retries in one episode",
                           nak_start[SIDE_B].size(), retried - retried_before));
    end else begin
      while (nak_start[SIDE_B].size() < naks && waited++ < naks * (period + 200)) @(posedge clk);
      if (nak_start[SIDE_B].size() < naks)
        tb_error($sformatf("NAK_RETRY %0d: only %0d Nak flits", period, nak_start[SIDE_B].size()));
      for (int i = 1; i < naks && i < nak_start[SIDE_B].size(); i++)
        expect_edge($sformatf("NAK_RETRY %0d: commit of Nak %0d", period, i),
                    nak_start[SIDE_B][i] - 1, nak_start[SIDE_B][i-1] - 1 + period + 1);
    end
    blackout[SIDE_A] = 1'b0;
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
    quiet_link();
  endtask

  // B's Nak retry run asks for a Retrain at edge N + NAK_RETRY - 2, N being the commit point of
  // the Nak before the request that reaches NAK_RUN. Both directions are blacked out and A's
  // replay timer and Nak retry are slowed or off, so that the only CRC error B sees after its
  // first Nak is A's single Nak, about one round trip later.
  task automatic check_retry_run_retrain(input int period, input int run);
    int requests = retrain_requests[SIDE_B];
    int retrains = phy_retrains;
    int unsigned counted_before;
    int unsigned counted;
    int waited = 0;
    int unsigned expected_seq;
    apb_write(REG_NAK_RETRY, period, SIDE_B);
    apb_write(REG_NAK_RUN, run, SIDE_B);
    apb_write(REG_REPLAY_TIMEOUT, 8000, SIDE_A);
    apb_write(REG_NAK_RETRY, 0, SIDE_A);
    read_counter(SIDE_B, CNT_RETRAIN_RX, counted_before);
    nak_start[SIDE_B].delete();
    blackout = '{1'b1, 1'b1};
    expected_seq = wire_new[SIDE_A];
    flits_left[SIDE_A] = 1;

    // The log is cleared after the CRC error of A's Nak with a run of two or more, and right
    // after B's first Nak with a run of one, whose request comes first.
    while (nak_start[SIDE_B].size() < (run > 1 ? 2 : 1) && waited++ < 2000) @(posedge clk);
    apb_write(REG_ERR_LOG, 0, SIDE_B);
    while (retrain_requests[SIDE_B] == requests && waited++ < (run + 2) * (period + 200))
      @(posedge clk);
    blackout = '{1'b0, 1'b0};
    if (retrain_requests[SIDE_B] == requests || nak_start[SIDE_B].size() < run) begin
      tb_error($sformatf("NAK_RUN %0d: B did not ask for a Retrain after %0d Naks", run,
                         nak_start[SIDE_B].size()));
    end else begin
      expect_edge($sformatf("NAK_RETRY %0d, NAK_RUN %0d: B's Retrain request", period, run),
                  retrain_request_edge[SIDE_B], nak_start[SIDE_B][run-1] - 1 + period - 2);
      if (nak_start[SIDE_B].size() > run + 1)
        tb_error($sformatf("%0d Nak flits before the Retrain request", nak_start[SIDE_B].size()));
      // A's flit never arrived, so B still expects it
      expect_log(SIDE_B, ERR_RETRAIN, 1'b1, expected_seq - 1, expected_seq, "the Nak retry run");
    end
    wait_for(COUNT_RETRAINS, SIDE_A, retrains + 1, 1000, "the Retrain");
    quiet_link();
    read_counter(SIDE_B, CNT_RETRAIN_RX, counted);
    if (counted != counted_before + 1)
      tb_error($sformatf("CNT_RETRAIN_RX rose by %0d, expected 1", counted - counted_before));
    apb_write(REG_NAK_RUN, NAK_RUN_RESET, SIDE_B);
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
    apb_write(REG_NAK_RETRY, NAK_RETRY_RESET, SIDE_A);
  endtask

  // B's Nak retry run while A's flits still arrive. A's first flit is lost and B's Naks never
  // reach A, so A's later flits are all CRC-good at B and none closes B's episode. A answers B's
  // corrupted flits with a Nak on a NOP flit, which we corrupt too, because arriving CRC-good it
  // would restart B's run at a point that depends on RTT. With late set, A sends one more flit
  // once B's first Nak has left, timed by the lost flit's latency to be decided at B's second
  // retry request. The task works out from the ports which retry request first met a decision
  // edge (meet, 0 for none) and which one reached NAK_RUN (request), and only then checks the
  // Retrain's edge.
  task automatic check_retry_run_good_flit(input int period, input int run, input int flits,
                                           input int meet, input int request,
                                           input bit late = 1'b0);
    int requests = retrain_requests[SIDE_B];
    int retrains = phy_retrains;
    int unsigned counted_before;
    int unsigned counted;
    int waited = 0;
    int count = 0;
    int next_good = 0;
    int reached = 0;
    int met = 0;
    int bad_before = crc_bad_seen[SIDE_B];
    bit late_sent = 1'b0;
    longint sent_edge;
    longint lost_arrival = -1;
    longint request_edge;
    longint expected = -1;
    string name = $sformatf("NAK_RETRY %0d, NAK_RUN %0d, A's flits %0d%s", period, run, flits,
                            late ? " and one late" : "");

    apb_write(REG_NAK_RETRY, period, SIDE_B);
    apb_write(REG_NAK_RUN, run, SIDE_B);
    apb_write(REG_REPLAY_TIMEOUT, 8000, SIDE_A);
    apb_write(REG_NAK_RETRY, 0, SIDE_A);
    read_counter(SIDE_B, CNT_RETRAIN_RX, counted_before);

    // one lost payload flit, then A's flits and B's Naks
    nak_start[SIDE_B].delete();
    good_arrival[SIDE_B].delete();
    good_arrival_on[SIDE_B] = 1'b1;
    blackout[SIDE_B] = 1'b1;
    hit_kind[SIDE_A] = HIT_PAYLOAD;
    hit_fault[SIDE_A] = FAULT_CORRUPT;
    hit_count[SIDE_A] = 1;
    flits_left[SIDE_A] = flits;
    sent_edge = cycle;
    while (retrain_requests[SIDE_B] == requests && waited++ < (run + 2) * (period + 200)) begin
      if (hit_kind[SIDE_A] == HIT_PAYLOAD && hit_count[SIDE_A] == 0) begin
        hit_kind[SIDE_A] = HIT_NOP;
        hit_count[SIDE_A] = 64;
      end
      if (lost_arrival < 0 && crc_bad_seen[SIDE_B] != bad_before)
        lost_arrival = crc_bad_last[SIDE_B];

      // decided at N + 2 * NAK_RETRY - 2, the edge of the second request
      if (late && !late_sent && lost_arrival >= 0 && nak_start[SIDE_B].size() > 0 &&
          cycle >= nak_start[SIDE_B][0] - 1 + 2 * period - 4 - (lost_arrival - sent_edge)) begin
        flits_left[SIDE_A] = 1;
        late_sent = 1'b1;
      end
      @(posedge clk);
    end
    blackout[SIDE_B] = 1'b0;
    good_arrival_on[SIDE_B] = 1'b0;
    hit_kind[SIDE_A] = HIT_NONE;
    hit_count[SIDE_A] = 0;

    // retry requests at N + NAK_RETRY - 3, the run restarting at each decision edge
    if (retrain_requests[SIDE_B] == requests) begin
      tb_error($sformatf("%s: B did not ask for a Retrain after %0d Naks", name,
                         nak_start[SIDE_B].size()));
    end else begin
      for (int i = 0; i < nak_start[SIDE_B].size() && expected < 0; i++) begin
        bit decided_here = 1'b0;
        request_edge = nak_start[SIDE_B][i] - 1 + period - 3;
        while (next_good < good_arrival[SIDE_B].size() &&
               good_arrival[SIDE_B][next_good] + 2 <= request_edge) begin
          count = 0;
          decided_here = good_arrival[SIDE_B][next_good] + 2 == request_edge;
          next_good++;
        end
        if (met == 0 && decided_here) met = i + 1;
        count++;
        $display("%s: retry request %0d at edge %0d, run %0d%s", name, i + 1, request_edge,
                 count, decided_here ? ", a CRC-good flit decided at the same edge" : "");
        if (count >= run) begin
          expected = request_edge + 1;
          reached = i + 1;
        end
      end
      if (expected < 0)
        tb_error($sformatf("%s: B asked for a Retrain at edge %0d, before its run reached NAK_RUN",
                           name, retrain_request_edge[SIDE_B]));
      else if (met != meet || reached != request)
        tb_error($sformatf("%s: the case was not made (request %0d on a decision edge, %0d %s)",
                           name, met, reached, "at NAK_RUN"));
      else expect_edge($sformatf("%s: B's Retrain request", name),
                       retrain_request_edge[SIDE_B], expected);
    end

    wait_for(COUNT_RETRAINS, SIDE_A, retrains + 1, 1000, "the Retrain");
    quiet_link();
    read_counter(SIDE_B, CNT_RETRAIN_RX, counted);
    if (counted != counted_before + 1)
      tb_error($sformatf("CNT_RETRAIN_RX rose by %0d, expected 1", counted - counted_before));
    apb_write(REG_NAK_RUN, NAK_RUN_RESET, SIDE_B);
    apb_write(REG_NAK_RETRY, NAK_RETRY_RESET);
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
  endtask

  // A's Nak run reaches NAK_RUN through timeouts: Retrain from edge Z - 3 of the last one.
  task automatic check_timeout_run_retrain(input int timeout, input int run);
    int requests = retrain_requests[SIDE_A];
    int retrains = phy_retrains;
    int waited = 0;
    longint replay_edge;
    apb_write(REG_REPLAY_TIMEOUT, timeout, SIDE_A);
    apb_write(REG_NAK_RUN, run, SIDE_A);
    apb_write(REG_NAK_RETRY, 0, SIDE_A);
    blackout[SIDE_B] = 1'b1;
    flits_left[SIDE_A] = 1;
    while (retrain_requests[SIDE_A] == requests && waited++ < (run + 2) * (timeout + 200))
      @(posedge clk);
    blackout[SIDE_B] = 1'b0;
    if (retrain_requests[SIDE_A] == requests) begin
      tb_error($sformatf("REPLAY_TIMEOUT %0d, NAK_RUN %0d: A did not ask for a Retrain", timeout,
                         run));
    end else begin
      replay_edge = new_start[SIDE_A] - 1 + timeout + 2 + (run - 1) * (timeout + 1);
      expect_edge($sformatf("REPLAY_TIMEOUT %0d, NAK_RUN %0d: A's Retrain request", timeout, run),
                  retrain_request_edge[SIDE_A], replay_edge - 3);
    end
    wait_for(COUNT_RETRAINS, SIDE_A, retrains + 1, 1000, "the Retrain");
    quiet_link();
    apb_write(REG_NAK_RUN, NAK_RUN_RESET);
    apb_write(REG_NAK_RETRY, NAK_RETRY_RESET, SIDE_A);
  endtask

  // A's Nak run reaches NAK_RUN through B's Naks: Retrain after edge E + 4 of the last one.
  task automatic check_nak_run_retrain(input int run);
    int requests = retrain_requests[SIDE_A];
    int retrains = phy_retrains;
    int waited = 0;
    int first_seq = wire_new[SIDE_A];
    apb_write(REG_REPLAY_TIMEOUT, 8000, SIDE_A);
    apb_write(REG_NAK_RUN, run, SIDE_A);
    apb_write(REG_NAK_RETRY, 300, SIDE_B);
    apb_write(REG_NAK_RUN, 255, SIDE_B);
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    nak_arrival[SIDE_A].delete();
    blackout[SIDE_A] = 1'b1;
    flits_left[SIDE_A] = 3;
    while (retrain_requests[SIDE_A] == requests && waited++ < (run + 2) * 600) @(posedge clk);
    blackout[SIDE_A] = 1'b0;
    if (retrain_requests[SIDE_A] == requests || nak_arrival[SIDE_A].size() < run) begin
      tb_error($sformatf("NAK_RUN %0d: A did not ask for a Retrain after %0d Naks", run,
                         nak_arrival[SIDE_A].size()));
    end else begin
      expect_edge($sformatf("NAK_RUN %0d: A's Retrain request", run),
                  retrain_request_edge[SIDE_A], nak_arrival[SIDE_A][run-1] + 4);
      expect_log(SIDE_A, ERR_RETRAIN, 1'b0, first_seq, first_seq + 2, "the Nak run");
    end
    wait_for(COUNT_RETRAINS, SIDE_A, retrains + 1, 1000, "the Retrain");
    quiet_link();
    apb_write(REG_NAK_RUN, NAK_RUN_RESET);
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
  endtask

  // With NAK_RUN 0 neither run asks for a Retrain, however long the Naks and timeouts go on.
  task automatic check_no_retrain();
    int requests[2] = '{retrain_requests[SIDE_A], retrain_requests[SIDE_B]};
    int retrains = phy_retrains;
    int unsigned counted_before[2];
    int unsigned counted[2];
    read_counter(SIDE_A, CNT_RETRAIN_TX, counted_before[SIDE_A]);
    read_counter(SIDE_B, CNT_RETRAIN_RX, counted_before[SIDE_B]);
    apb_write(REG_NAK_RUN, 0);
    apb_write(REG_NAK_RETRY, 40, SIDE_B);
    apb_write(REG_REPLAY_TIMEOUT, 100, SIDE_A);
    blackout[SIDE_A] = 1'b1;
    flits_left[SIDE_A] = 3;
    repeat (4000) @(posedge clk);
    blackout[SIDE_A] = 1'b0;
    read_counter(SIDE_A, CNT_RETRAIN_TX, counted[SIDE_A]);
    read_counter(SIDE_B, CNT_RETRAIN_RX, counted[SIDE_B]);
    $display("NAK_RUN 0: %0d replays by A, %0d Nak flits by B, Retrain requests A %0d B %0d",
             replay_start_list[SIDE_A].size(), nak_start[SIDE_B].size(),
             retrain_requests[SIDE_A] - requests[SIDE_A],
             retrain_requests[SIDE_B] - requests[SIDE_B]);
    if (retrain_requests[SIDE_A] != requests[SIDE_A] ||
        retrain_requests[SIDE_B] != requests[SIDE_B] || phy_retrains != retrains ||
        counted[SIDE_A] != counted_before[SIDE_A] || counted[SIDE_B] != counted_before[SIDE_B])
      tb_error("NAK_RUN 0: a Retrain was requested");
    quiet_link();
    apb_write(REG_NAK_RUN, NAK_RUN_RESET);
    apb_write(REG_NAK_RETRY, NAK_RETRY_RESET, SIDE_B);
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
  endtask

  // A DLLP waits at the head of an empty queue behind a stalled output register. The request
  // rises at edge F + REFRESH + 1, falls at the commit point that takes the DLLP, and rises
  // again at the next edge for a second DLLP that has waited long enough.
  task automatic check_refresh(input int period, input bit write_zero);
    longint unused_edge;
    longint head_edge;
    longint quiet_from;
    longint rise;
    longint write_edge;
    longint commit_head;
    longint commit_next;
    logic [31:0] first_value;
    logic [31:0] head_value;
    logic [31:0] next_value;
    apb_write(REG_REFRESH, period, SIDE_A);
    stall_hold[SIDE_A] = 1'b1;
    repeat (20) @(posedge clk);

    // the first DLLP's NOP flit takes the output register and stays there
    offer_dllp(SIDE_A, 0, unused_edge, first_value);
    repeat (30) @(posedge clk);
    offer_dllp(SIDE_A, 1, head_edge, head_value);
    quiet_from = head_edge;
    repeat (period + 40) @(posedge clk);
    rise = first_after(nio_rise[SIDE_A], head_edge);
    if (period == 0) begin
      if (rise >= 0) tb_error($sformatf("REFRESH 0: fdi_pl_nio_req rose at edge %0d", rise));
    end else begin
      expect_edge($sformatf("REFRESH %0d: fdi_pl_nio_req rises", period), rise,
                  head_edge + period + 1);
    end

    // a write of 0 takes a raised request low at the next edge
    if (write_zero) begin
      apb_write(REG_REFRESH, 0, SIDE_A);
      write_edge = cycle;
      repeat (4) @(posedge clk);
      expect_edge("REFRESH written to 0: fdi_pl_nio_req falls",
                  first_after(nio_fall[SIDE_A], head_edge), write_edge + 1);
      period = 0;
      quiet_from = write_edge + 1;
    end

    offer_dllp(SIDE_A, 2, unused_edge, next_value);
    repeat (period + 40) @(posedge clk);
    stall_hold[SIDE_A] = 1'b0;
    repeat (100) @(posedge clk);
    commit_head = commit_of_dllp(SIDE_A, head_value);
    commit_next = commit_of_dllp(SIDE_A, next_value);
    if (commit_head < 0 || commit_next < 0 || commit_of_dllp(SIDE_A, first_value) < 0)
      tb_error("a DLLP offered for the refresh check never left");
    else if (period == 0) begin
      if (first_after(nio_rise[SIDE_A], quiet_from) >= 0)
        tb_error("fdi_pl_nio_req rose with REFRESH 0");
    end else begin
      expect_edge("fdi_pl_nio_req falls at the pick", first_after(nio_fall[SIDE_A], head_edge),
                  commit_head);
      expect_edge("fdi_pl_nio_req rises again for the new head",
                  first_after(nio_rise[SIDE_A], commit_head - 1), commit_head + 1);
      expect_edge("fdi_pl_nio_req falls at the second pick",
                  first_after(nio_fall[SIDE_A], commit_head), commit_next);
    end
    dllp_slot_only[SIDE_A] = -1;
    quiet_link(200);
    apb_write(REG_REFRESH, REFRESH_RESET, SIDE_A);
  endtask

  task automatic timers_bring_up();
    reset_both();
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    dllp_on = '{1'b0, 1'b0};
    send(0, 0);
    repeat (300) @(posedge clk);
  endtask

  task automatic test_timers();
    timers_bring_up();
    check_ack_delay(50);
    check_replay_timeout(500, 1'b1);
    check_nak_retry(300, 3);
    check_retry_run_retrain(300, 3);
    check_timeout_run_retrain(400, 2);
    check_nak_run_retrain(2);
    check_refresh(64, 1'b0);
    send(100, 100);
    wait_drained();
    final_checks(1'b0);
    print_counters();
  endtask

  // Every timer and the Nak-run threshold at 0 and at 1.
  task automatic test_timers_zero();
    timers_bring_up();
    check_ack_delay(0);
    check_ack_delay(1);
    check_replay_timeout(0, 1'b0);
    apb_write(REG_NAK_RUN, 255, SIDE_A);
    check_replay_timeout(1, 1'b0);
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
    apb_write(REG_NAK_RUN, NAK_RUN_RESET, SIDE_A);
    check_nak_retry(0, 1);
    apb_write(REG_NAK_RUN, 255);
    check_nak_retry(1, 4);
    apb_write(REG_NAK_RUN, NAK_RUN_RESET);
    apb_write(REG_NAK_RETRY, NAK_RETRY_RESET, SIDE_B);
    check_refresh(0, 1'b0);
    check_refresh(1, 1'b0);
    check_refresh(1, 1'b1);
    check_no_retrain();
    check_retry_run_retrain(100, 1);
    check_timeout_run_retrain(100, 1);
    check_nak_run_retrain(1);
    send(100, 100);
    wait_drained();
    final_checks(1'b0);
    print_counters();
  endtask

  // A Nak retry request at the decision edge of a CRC-good flit is the first of its run. NAK_RETRY
  // 41 puts B's first retry request on a decision edge of A's back-to-back flits and 40 puts it
  // between two. With NAK_RUN 1 that request asks for a Retrain. With NAK_RUN 2 and 22 flits
  // from A, the last of them is decided at that request's edge and the next request asks. With
  // NAK_RETRY 40 instead, the last flit is decided one edge after the first request and starts
  // the run again, so the third request asks. A lone flit decided at the second request's edge
  // makes that request the first of a new run, so with NAK_RUN 2 the third request asks.
  task automatic test_retry_run_good_flit();
    timers_bring_up();
    check_retry_run_good_flit(41, 1, 40, 1, 1);
    check_retry_run_good_flit(40, 1, 40, 0, 1);
    check_retry_run_good_flit(41, 2, 22, 1, 2);
    check_retry_run_good_flit(40, 2, 22, 0, 3);
    check_retry_run_good_flit(101, 2, 1, 2, 3, 1'b1);
    send(100, 100);
    wait_drained();
    final_checks(1'b0);
    print_counters();
  endtask

  // With NAK_RUN 1 at A, a Nak for a retired flit fires class 6 and, through the Nak run, class 8
  // in the same cycle. The log must hold class 6.
  task automatic test_log_same_cycle();
    int requests;
    longint arrival;
    bring_up();
    apb_write(REG_NAK_RUN, 1, SIDE_A);
    flit_gap_pct = '{20, 20};
    send(-1, -1);
    repeat (800) @(posedge clk);
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    requests = retrain_requests[SIDE_A];
    nak_arrival[SIDE_A].delete();
    hit_kind[SIDE_B] = HIT_PAYLOAD;
    hit_fault[SIDE_B] = FAULT_NAK_RETIRED;
    hit_count[SIDE_B] = 1;
    wait_hit_made(SIDE_B, 3000, "the Nak for a retired flit");
    repeat (400) @(posedge clk);
    if (retrain_requests[SIDE_A] == requests || nak_arrival[SIDE_A].size() == 0) begin
      tb_error("the Nak for a retired flit asked for no Retrain, so the classes did not meet");
    end else begin
      arrival = nak_arrival[SIDE_A][0];
      expect_edge("A's Retrain request after the Nak for a retired flit",
                  retrain_request_edge[SIDE_A], arrival + 4);
    end
    check_log(SIDE_A, "classes 6 and 8 in one cycle");
    apb_write(REG_NAK_RUN, NAK_RUN_RESET, SIDE_A);
    stop_and_drain();
  endtask
