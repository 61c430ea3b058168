  // tests

  function automatic void traffic_mix(int flit_pct, int beat_pct, int marker, int stall);
    for (int side = 0; side < 2; side++) begin
      for (int stack = 0; stack < 2; stack++) begin
        flit_gap[side][stack] = flit_pct;
        beat_gap[side][stack] = beat_pct;
        marker_rate[side][stack] = marker;
      end
      stall_pct[side] = stall;
    end
  endfunction

  task automatic expect_status(input int side, input int unsigned active_stacks);
    int unsigned expected = LINK_ACTIVE;
    for (int stack = 0; stack < 2; stack++)
      if (active_stacks[stack])
        expected |= PTM_ARB_STATUS_ACTIVE(stack) | PTM_ARB_STATUS_SENT(stack) |
            PTM_ARB_STATUS_GOT(stack);
    arb_expect(side, PTM_ARB_STATUS, expected, 32'h0000_3333);
  endtask

  // STATUS of one stack: bit 4 + N Active, 8 + N sent, 12 + N got
  task automatic expect_flags(input int side, input int stack, input bit active, input bit sent,
                              input bit got);
    int unsigned value = (active ? PTM_ARB_STATUS_ACTIVE(stack) : 0) |
        (sent ? PTM_ARB_STATUS_SENT(stack) : 0) | (got ? PTM_ARB_STATUS_GOT(stack) : 0);
    arb_expect(side, PTM_ARB_STATUS, value,
               PTM_ARB_STATUS_ACTIVE(stack) | PTM_ARB_STATUS_SENT(stack) |
               PTM_ARB_STATUS_GOT(stack));
  endtask

  function automatic void expect_equal(longint seen, longint expected, string what);
    if (seen != expected) tb_error($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  // Every stack streams until finish_traffic.
  task automatic stream(input int flit_pct = 20);
    traffic_mix(flit_pct, 10, 2, 10);
    send(-1);
  endtask

  // Streams of stacks that are up send a last few flits, the others stop, and all drain.
  task automatic finish_traffic(input int count = 150);
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) begin
        if (stack_up[side][stack] && flits_on[side][stack]) send_left[side][stack] = count;
        else flits_on[side][stack] = 1'b0;
        hold_beat1[side][stack] = 1'b0;
        hold_dllp_beat1[side][stack] = 1'b0;
        stall_hold[side] = 1'b0;
      end
    wait_drained();
  endtask

  // Stack 0 must have stayed up through the test at both ends.
  function automatic void expect_stack0_untouched(int sessions = 1);
    for (int side = 0; side < 2; side++)
      if (session[side][0] != sessions || !stack_up[side][0])
        tb_error($sformatf("stack 0 of %s went through %0d sessions, expected %0d",
                           end_name(side), session[side][0], sessions));
  endfunction

  task automatic wait_granted(input int side, input int stack, input int code, input int count,
                              input int timeout = 2000);
    int waited = 0;
    while (msg_granted[side][stack][code_index(code)] < count) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("end %s did not send %s within %0d cycles", end_name(side),
                           message_name(code, stack), timeout));
        return;
      end
    end
  endtask

  task automatic wait_received(input int side, input int stack, input int code, input int count,
                               input int timeout = 2000);
    int waited = 0;
    while (msg_received[side][stack][code_index(code)] < count) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("end %s did not receive %s within %0d cycles", end_name(side),
                           message_name(code, stack), timeout));
        return;
      end
    end
  endtask

  function automatic int granted(int side, int stack, int code);
    return msg_granted[side][stack][code_index(code)];
  endfunction

  function automatic int received_count(int side, int stack, int code);
    return msg_received[side][stack][code_index(code)];
  endfunction

  // The adapter of one end stops taking flits once its transmit path is stalled, so the arbiter's
  // output register holds a beat and no message can be granted there.
  task automatic hold_grants(input int side);
    int held = 0;
    stall_hold[side] = 1'b1;
    while (held < 16) begin
      @(posedge clk);
      held = ad_lp_valid[side] && !ad_pl_trdy[side] ? held + 1 : 0;
    end
  endtask

  task automatic set_enables(input int side, input int unsigned enables);
    $display("cycle %0d: end %s enables %02b", cycle, end_name(side), enables[1:0]);
    arb_write(PTM_ARB_CTRL, enables, side);
  endtask

  task automatic link_error();
    $display("cycle %0d: LinkError from the link model", cycle);
    force_link_error = 1'b1;
    link_cut = 1'b1;
    wait_adapters(LINK_RESET, 400);
  endtask

  // smoke and measurements

  // Single flits from one stack at a time, so nothing contends in either arbiter.
  task automatic latency_rounds(input int rounds);
    ptm_rng rng = new(longint'(seed) * 31 + 7);
    for (int side = 0; side < 2; side++) begin
      tx_latency_max_beat[side] = 0;
      tx_latency_min_beat[side] = 64'h7FFF_FFFF;
      dllp_tx_latency_max[side] = 0;
      dllp_rx_latency_max[side] = 0;
      for (int stack = 0; stack < 2; stack++) begin
        beat_gap[side][stack] = 0;
        flit_gap[side][stack] = 0;
        dllps_on[side][stack] = 1'b0;
        dllp_period[side][stack] = 41;
      end
    end
    for (int round = 0; round < rounds; round++) begin
      int side = rng.below(2);
      int stack = rng.below(2);
      dllps_on[side][stack] = 1'b1;
      send(1 + rng.below(2), side, stack);
      wait_drained(20000, 1'b1, 60 + rng.below(60));
    end
  endtask

  task automatic test_smoke();
    bring_up();
    wait_stacks_active();
    for (int side = 0; side < 2; side++) begin
      arb_expect(side, PTM_ARB_ID, PTM_ARB_ID_VALUE);
      expect_status(side, 3);
    end
    traffic_mix(20, 10, 5, 10);
    measuring = 1'b1;
    send(400);
    wait_drained();
    measuring = 1'b0;
    print_measurements();

    // throughput at the adapter side, from one stack alone and then from both
    traffic_mix(0, 0, 0, 0);
    for (int both = 0; both < 2; both++) begin
      clear_measurements_sys();
      measuring = 1'b1;
      send(1500, BOTH_ENDS, 1);
      if (both) send(1500, BOTH_ENDS, 0);
      wait_drained(200000, 1'b0, 200);
      measuring = 1'b0;
      for (int side = 0; side < 2; side++) begin
        $display("end %s throughput into the adapter from %s: %.4f flits per two cycles",
                 end_name(side), both ? "both stacks" : "stack 1 alone", adapter_rate(side));
        if (adapter_rate(side) < 0.98)
          tb_error($sformatf("end %s: %.4f flits per two cycles into the adapter, %s",
                             end_name(side), adapter_rate(side), "the target is 0.98"));
      end
    end

    latency_rounds(40);
    for (int side = 0; side < 2; side++) begin
      $display("end %s, no contention: transmit %0d to %0d cycles per beat, receive %0d, %s %0d",
               end_name(side), tx_latency_min_beat[side], tx_latency_max_beat[side],
               rx_latency_max_beat[side], "DLLP cycles added beyond its beats",
               dllp_tx_latency_max[side]);
      if (tx_latency_max_beat[side] > 2)
        tb_error($sformatf("end %s: transmit latency %0d cycles per beat, the target is 2",
                           end_name(side), tx_latency_max_beat[side]));
      if (dllp_tx_latency_max[side] > 2)
        tb_error($sformatf("end %s: a DLLP took %0d cycles beyond its beats, the target is 2",
                           end_name(side), dllp_tx_latency_max[side]));
    end
    expect_stack0_untouched();
    expect_no_full_queue();
  endtask

  // The stacks together offered at most one DLLP per DLLP time, so no queue may have filled.
  task automatic expect_no_full_queue();
    read_counters();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        if (arb_counts[side][stack][PTM_ARB_CNT_DLLP_FULL] != 0)
          tb_error($sformatf("end %s stack %0d dropped %0d DLLPs on a full queue", end_name(side),
                             stack, arb_counts[side][stack][PTM_ARB_CNT_DLLP_FULL]));
  endtask

  // Shares of two saturated stacks at weights 3:1 at A and 15:1 at B, over 16,000 flits each.
  task automatic test_shares();
    int unsigned weights[2] = '{32'h0103, 32'h010F};
    real expected[2] = '{0.75, 0.9375};
    reset_ends();
    for (int side = 0; side < 2; side++) begin
      configure_arbiter(side, 3, weights[side]);
      configure_adapter(side);
    end
    wait_link_up();
    wait_stacks_active();
    traffic_mix(0, 0, 0, 0);
    repeat (200) @(posedge clk);
    send(-1);
    repeat (400) @(posedge clk);
    measuring = 1'b1;
    while (share_flits[END_A][0] + share_flits[END_A][1] < 16000 ||
           share_flits[END_B][0] + share_flits[END_B][1] < 16000)
      @(posedge clk);
    measuring = 1'b0;
    for (int side = 0; side < 2; side++) begin
      longint total = share_flits[side][0] + share_flits[side][1];
      real share = real'(share_flits[side][0]) / real'(total);
      $display("end %s weights %0d:%0d: stack 0 %.2f%% of %0d flits (%.2f%% by weight), %.4f %s",
               end_name(side), weights[side][3:0], weights[side][11:8], 100.0 * share, total,
               100.0 * expected[side], adapter_rate(side), "flits per two cycles");
      if (share < expected[side] - 0.01 || share > expected[side] + 0.01)
        tb_error($sformatf("end %s: stack 0 share %.4f, the weights give %.4f", end_name(side),
                           share, expected[side]));
    end
    measurements_printed = 1'b1;
    finish_traffic();
  endtask

  // Both stacks saturated, the same traffic error-free and then at the given error rate in a new
  // link session, as the adapter's own storm test measures it.
  task automatic storm(input bit toggle);
    int flits = 8000;
    int error_rate = ber_ppm;
    real clean[2][2];
    real noisy[2][2];

    ber_ppm = 0;
    bring_up();
    wait_stacks_active();
    measuring = 1'b1;
    send(flits);
    wait_drained();
    measuring = 0;
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) clean[side][stack] = stream_rate(side, stack);
    print_measurements();
    measurements_printed = 1'b0;

    adapter_write(REG_CTRL, 0);
    wait_adapters(LINK_RESET);
    wait_stack(BOTH_ENDS, 0, LINK_RESET);
    wait_stack(BOTH_ENDS, 1, LINK_RESET);
    clear_measurements_sys();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) dllps_on[side][stack] = 1'b1;
    ber_ppm = error_rate;
    adapter_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT);
    wait_link_up();
    wait_stacks_active();
    measuring = 1'b1;
    send(flits);
    if (toggle) begin
      ptm_rng rng = new(longint'(seed) * 71 + 3);
      for (int round = 0; round < 6; round++) begin
        repeat (1500 + rng.below(1500)) @(posedge clk);
        set_enables(END_A, 1);
        wait_stack(BOTH_ENDS, 1, LINK_RESET, rtt * 4 + 200);
        repeat (50 + rng.below(400)) @(posedge clk);
        set_enables(END_A, 3);
        wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, rtt * 4 + 200);
      end
    end
    wait_drained(400000);
    measuring = 1'b0;
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) noisy[side][stack] = stream_rate(side, stack);
    print_measurements();

    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) begin
        real ratio = clean[side][stack] > 0.0 ? noisy[side][stack] / clean[side][stack] : 0.0;
        $display("%s goodput: %.4f flits per two cycles error-free, %.4f at %0d ppm (%.1f%%)",
                 stream_name(side, stack), clean[side][stack], noisy[side][stack], error_rate,
                 100.0 * ratio);
        if ((stack == 0 || !toggle) && ratio < 0.85)
          tb_error($sformatf("%s goodput %.4f is below 85%% of %.4f", stream_name(side, stack),
                             noisy[side][stack], clean[side][stack]));
      end
    expect_stack0_untouched(2);
    expect_no_full_queue();
  endtask

  // enables

  task automatic test_disable_one_end();
    longint disabled;
    bring_up();
    wait_stacks_active();
    stream();
    repeat (800) @(posedge clk);
    set_enables(END_A, 1);
    disabled = cycle;
    wait_stack(BOTH_ENDS, 1, LINK_RESET, 2 * rtt + 100);
    $display("stack 1 of B shows Reset %0d cycles after the disable at A", cycle - disabled);
    repeat (600) @(posedge clk);
    set_enables(END_A, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    repeat (800) @(posedge clk);
    finish_traffic();
    expect_stack0_untouched();
    for (int side = 0; side < 2; side++) expect_equal(session[side][1], 2, "stack 1 sessions");
  endtask

  task automatic test_disable_both_ends();
    bring_up();
    wait_stacks_active();
    stream();
    repeat (800) @(posedge clk);
    $display("cycle %0d: stack 1 disabled at both ends at once", cycle);
    arb_enable_both(1, 1);
    wait_stack(BOTH_ENDS, 1, LINK_RESET, 20);
    repeat (3 * rtt) @(posedge clk);
    for (int side = 0; side < 2; side++) expect_flags(side, 1, 0, 0, 0);
    arb_enable_both(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    repeat (800) @(posedge clk);
    finish_traffic();
    expect_stack0_untouched();
  endtask

  task automatic test_disable_twice();
    ptm_rng rng = new(longint'(seed) * 13 + 5);
    bring_up();
    wait_stacks_active();
    stream();
    for (int round = 0; round < 4; round++) begin
      repeat (500 + rng.below(500)) @(posedge clk);
      set_enables(END_A, 1);
      repeat (rng.below(8)) @(posedge clk);
      set_enables(END_A, 3);
      repeat (rng.below(3 * rtt)) @(posedge clk);
      set_enables(END_A, 1);
      repeat (rng.below(8)) @(posedge clk);
      set_enables(END_A, 3);
      wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 4 * rtt + 400);
    end
    repeat (600) @(posedge clk);
    finish_traffic();
    expect_stack0_untouched();
  endtask

  // A disable while stack 1 of A has given beat 0 and holds beat 1, and again while the adapter
  // holds a flit of stack 1 in the arbiter's output register.
  task automatic test_disable_mid_flit();
    int begun;
    bring_up();
    wait_stacks_active();
    stream();
    repeat (600) @(posedge clk);
    begun = port_begun[END_A][1];
    hold_beat1[END_A][1] = 1'b1;
    while (port_begun[END_A][1] == begun || port_begun[END_A][1] == port_done[END_A][1])
      @(posedge clk);
    repeat (5) @(posedge clk);
    set_enables(END_A, 1);
    hold_beat1[END_A][1] = 1'b0;
    wait_stack(BOTH_ENDS, 1, LINK_RESET, 2 * rtt + 100);
    set_enables(END_A, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    repeat (600) @(posedge clk);

    for (int round = 0; round < 3; round++) begin
      int held = 0;
      stall_hold[END_A] = 1'b1;
      while (!(held > 3 && ad_lp_data[END_A][7] && !ad_lp_data[END_A][6])) begin
        @(posedge clk);
        held = ad_lp_valid[END_A] && !ad_pl_trdy[END_A] ? held + 1 : 0;
        // a flit of stack 0 waits there, so let one or two through
        if (held > 3 && !ad_lp_data[END_A][7]) begin
          stall_hold[END_A] = 1'b0;
          repeat (1 + round) @(posedge clk);
          stall_hold[END_A] = 1'b1;
          held = 0;
        end
      end
      $display("cycle %0d: a flit of stack 1 waits in the output register of A", cycle);
      set_enables(END_A, 1);
      stall_hold[END_A] = 1'b0;
      wait_stack(BOTH_ENDS, 1, LINK_RESET, 2 * rtt + 100);
      set_enables(END_A, 3);
      wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
      repeat (400) @(posedge clk);
    end
    finish_traffic();
    if (port_partial[END_A][1] == 0) tb_error("stack 1 of A never left a partial flit behind");
    expect_stack0_untouched();
  endtask

  task automatic test_disable_mid_dllp();
    bring_up();
    wait_stacks_active();
    stream();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) dllp_period[side][stack] = 2;
    // even rounds leave beat 0 of a DLLP behind, odd ones a busy queue
    for (int round = 0; round < 4; round++) begin
      repeat (400) @(posedge clk);
      if (DLLP_W == 16 && round % 2 == 0) begin
        hold_dllp_beat1[END_A][1] = 1'b1;
        repeat (6) @(posedge clk);
      end
      set_enables(END_A, 1);
      wait_stack(BOTH_ENDS, 1, LINK_RESET, 2 * rtt + 100);
      hold_dllp_beat1[END_A][1] = 1'b0;
      set_enables(END_A, 3);
      wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    end
    repeat (400) @(posedge clk);
    finish_traffic();
    if (DLLP_W == 16 && port_dllp_partial[END_A][1] == 0)
      tb_error("stack 1 of A never left a partial DLLP behind");
    expect_stack0_untouched();
  endtask

  // link events

  task automatic test_link_reset();
    bring_up();
    wait_stacks_active();
    stream();
    for (int round = 0; round < 2; round++) begin
      repeat (1200) @(posedge clk);
      link_error();
      wait_link_up();
      wait_stacks_active();
    end
    repeat (800) @(posedge clk);
    finish_traffic();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        expect_equal(session[side][stack], 3, $sformatf("sessions of stack %0d of %s", stack,
                                                        end_name(side)));
  endtask

  int retrain_seen[2][2];

  always @(posedge clk)
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        if (s_pl_state_sts[side][stack] == LINK_RETRAIN) retrain_seen[side][stack]++;

  task automatic test_retrain();
    bring_up();
    wait_stacks_active();
    stream();
    for (int round = 0; round < 3; round++) begin
      repeat (1000) @(posedge clk);
      $display("cycle %0d: Retrain from the link model", cycle);
      force_retrain = 1'b1;
      wait_adapters(LINK_RETRAIN, 200);
      wait_adapters(LINK_ACTIVE, 400);
    end
    repeat (800) @(posedge clk);
    finish_traffic();
    expect_stack0_untouched();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) begin
        expect_equal(session[side][stack], 1, $sformatf("sessions of stack %0d of %s", stack,
                                                        end_name(side)));
        if (retrain_seen[side][stack] == 0)
          tb_error($sformatf("stack %0d of %s never showed Retrain", stack, end_name(side)));
      end
  endtask

  // resets of one end

  task automatic test_reset_end();
    ptm_rng rng = new(longint'(seed) * 57 + 1);
    bring_up();
    wait_stacks_active();
    stream();
    for (int round = 0; round < 2; round++) begin
      int side = round;
      int port = 2 * side + ARBITER;
      repeat (1000 + rng.below(1000)) @(posedge clk);
      $display("cycle %0d: reset of end %s", cycle, end_name(side));
      link_cut = 1'b1;
      rst_n[side] <= 1'b0;
      repeat (8 + rng.below(8)) @(posedge clk);

      // An access phase held through the last reset cycles ends in the first one after, and the
      // stacks offer a beat and a DLLP beat there.
      offer_in_reset[side] = '{1'b1, 1'b1};
      psel[port] <= 1'b1;
      penable[port] <= 1'b0;
      pwrite[port] <= 1'b0;
      paddr[port] <= PTM_ARB_ID[11:0];
      @(posedge clk);
      penable[port] <= 1'b1;
      repeat (2) @(posedge clk);
      if (pready[port] !== 1'b0) tb_error("the arbiter's pready is high in reset");
      rst_n[side] <= 1'b1;
      @(posedge clk);
      if (pready[port] !== 1'b1 || prdata[port] !== PTM_ARB_ID_VALUE || pslverr[port] !== 1'b0)
        tb_error($sformatf("end %s: read of ID in the first cycle after reset gave %08x, %s %b",
                           end_name(side), prdata[port], "pready", pready[port]));
      psel[port] <= 1'b0;
      penable[port] <= 1'b0;
      @(posedge clk);
      offer_in_reset[side] = '{1'b0, 1'b0};
      for (int stack = 0; stack < 2; stack++) wait_stack(1 - side, stack, LINK_RESET, 40);
      arb_expect(side, PTM_ARB_CTRL, 0);
      arb_expect(side, PTM_ARB_MAP(0), 0);
      arb_expect(side, PTM_ARB_WEIGHT, 32'h0101);
      configure_end(side);
      wait_link_up();
      wait_stacks_active();
    end
    repeat (800) @(posedge clk);
    finish_traffic();
  endtask

  // A reset at the edge that would take beat 1 of a delivery from the adapter, and one at the
  // edge after a beat 0 reached a stack.
  task automatic test_reset_delivery();
    bring_up();
    wait_stacks_active();
    stream(0);
    for (int round = 0; round < 4; round++) begin
      int side = END_B;
      repeat (700) @(posedge clk);
      link_cut = 1'b1;
      if (round % 2 == 0) begin
        do @(negedge clk);
        while (!(adp_pl_valid[side] && !adp_pl_data[side][6] && !delivery_odd(side)));
        $display("cycle %0d: reset between the two beats of a delivery from the adapter", cycle);
      end else begin
        do @(negedge clk); while (!(s_pl_valid[side][round/2] && !stack_beat_odd(side, round / 2)));
        $display("cycle %0d: reset between the two beats of a delivery to stack %0d", cycle,
                 round / 2);
      end
      rst_n[side] = 1'b0;
      repeat (8) @(posedge clk);
      rst_n[side] <= 1'b1;
      @(posedge clk);
      configure_end(side);
      wait_link_up();
      wait_stacks_active();
    end
    repeat (600) @(posedge clk);
    finish_traffic();
  endtask

  // beat parity at the falling edge: true when the beat on the port is a beat 1
  bit adapter_odd[2];
  bit stack_odd[2][2];

  always @(posedge clk)
    for (int side = 0; side < 2; side++) begin
      adapter_odd[side] = rst_n[side] && adp_pl_valid[side] ? !adapter_odd[side] : 1'b0;
      for (int stack = 0; stack < 2; stack++)
        stack_odd[side][stack] = rst_n[side] && s_pl_valid[side][stack] ?
            !stack_odd[side][stack] : 1'b0;
    end

  function automatic bit delivery_odd(int side);
    return adapter_odd[side];
  endfunction

  function automatic bit stack_beat_odd(int side, int stack);
    return stack_odd[side][stack];
  endfunction

  // one-cycle resets

  localparam int DLLP_BEATS = DLLP_BITS / DLLP_W;

  // The beat of a DLLP that the port shows at the falling edge, counted from 0. A stack's own
  // DLLP beats may have gaps, so its count only restarts where the arbiter drops a partial one.
  int stack_dllp_beat[2][2];
  int stack_lp_dllp_beat[2][2];
  bit stack_lp_dllp_done[2][2];
  int adapter_dllp_beat[2];

  always @(posedge clk)
    for (int side = 0; side < 2; side++) begin
      adapter_dllp_beat[side] = rst_n[side] && ad_pl_dllp_valid[side] ?
          (adapter_dllp_beat[side] + 1) % DLLP_BEATS : 0;
      for (int stack = 0; stack < 2; stack++) begin
        stack_dllp_beat[side][stack] = rst_n[side] && s_pl_dllp_valid[side][stack] ?
            (stack_dllp_beat[side][stack] + 1) % DLLP_BEATS : 0;
        stack_lp_dllp_done[side][stack] = 1'b0;
        if (!rst_n[side] || !(s_pl_state_sts[side][stack] inside {LINK_ACTIVE, LINK_RETRAIN}))
          stack_lp_dllp_beat[side][stack] = 0;
        else if (s_lp_dllp_valid[side][stack]) begin
          stack_lp_dllp_beat[side][stack] = (stack_lp_dllp_beat[side][stack] + 1) % DLLP_BEATS;
          stack_lp_dllp_done[side][stack] = stack_lp_dllp_beat[side][stack] == 0;
        end
      end
    end

  typedef enum int {
    AT_STACK_DLLP,
    AT_STACK_LP_DLLP,
    AT_STACK_LP_ACCEPT,
    AT_ADAPTER_DELIVERY,
    AT_STACK_DELIVERY,
    AT_ADAPTER_DLLP,
    AT_POINTS
  } reset_point_e;

  // True at a falling edge when the next rising edge, the reset edge, samples the point.
  function automatic bit at_reset_point(reset_point_e point, int side, int stack);
    case (point)
      AT_STACK_DLLP: return s_pl_dllp_valid[side][stack] && stack_dllp_beat[side][stack] == 0;
      AT_STACK_LP_DLLP:
      return s_lp_dllp_valid[side][stack] && s_pl_state_sts[side][stack] == LINK_ACTIVE &&
          stack_lp_dllp_beat[side][stack] == DLLP_BEATS - 1;
      AT_STACK_LP_ACCEPT:
      return stack_lp_dllp_done[side][stack] && s_pl_state_sts[side][stack] == LINK_ACTIVE;
      AT_ADAPTER_DELIVERY:
      return adp_pl_valid[side] && !adp_pl_data[side][6] && !delivery_odd(side);
      AT_STACK_DELIVERY: return s_pl_valid[side][stack] && !stack_beat_odd(side, stack);
      default: return ad_pl_dllp_valid[side] && adapter_dllp_beat[side] == 0;
    endcase
  endfunction

  function automatic string reset_point_name(reset_point_e point, int stack);
    case (point)
      AT_STACK_DLLP: return $sformatf("on the first beat of a DLLP on s%0d_pl_dllp", stack);
      AT_STACK_LP_DLLP: return $sformatf("on the last beat of a DLLP on s%0d_lp_dllp", stack);
      AT_STACK_LP_ACCEPT:
      return $sformatf("at the accept edge of a DLLP from s%0d_lp_dllp", stack);
      AT_ADAPTER_DELIVERY: return "on beat 0 of a delivery from the adapter";
      AT_STACK_DELIVERY: return $sformatf("on beat 0 of a delivery on s%0d_pl_data", stack);
      default: return "on the first beat of a DLLP on ad_pl_dllp";
    endcase
  endfunction

  // Returns at the falling edge before the point.
  task automatic wait_reset_point(input reset_point_e point, input int side, input int stack);
    int waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 4000) begin
        tb_error($sformatf("end %s: no reset edge %s within 4000 cycles", end_name(side),
                           reset_point_name(point, stack)));
        return;
      end
    end while (!at_reset_point(point, side, stack));
  endtask

  // rst_n low at exactly one edge. The setup phases of an arbiter access and an adapter ID read
  // fall in the reset cycle and their access phases in the first cycle after it.
  task automatic pulse_reset(input int side, input bit write);
    int arbiter = 2 * side + ARBITER;
    int adapter = 2 * side + ADAPTER;

    rst_n[side] = 1'b0;
    offer_in_reset[side] = '{1'b1, 1'b1};
    psel[arbiter] = 1'b1;
    penable[arbiter] = 1'b0;
    pwrite[arbiter] = write;
    paddr[arbiter] = write ? PTM_ARB_WEIGHT[11:0] : PTM_ARB_ID[11:0];
    pwdata[arbiter] = 32'h0000_0702;
    pstrb[arbiter] = 4'hF;
    psel[adapter] = 1'b1;
    penable[adapter] = 1'b0;
    pwrite[adapter] = 1'b0;
    paddr[adapter] = REG_ID;

    @(negedge clk);
    rst_n[side] = 1'b1;
    penable[arbiter] = 1'b1;
    penable[adapter] = 1'b1;
    @(posedge clk);
    if (pready[arbiter] !== 1'b1 || pslverr[arbiter] !== 1'b0 ||
        (!write && prdata[arbiter] !== PTM_ARB_ID_VALUE))
      tb_error($sformatf("end %s: arbiter access to %03x in the first cycle after rst_n: %s %b, %s",
                         end_name(side), paddr[arbiter], "pready", pready[arbiter],
                         $sformatf("pslverr %b, prdata %08x", pslverr[arbiter], prdata[arbiter])));
    if (pready[adapter] !== 1'b1 || pslverr[adapter] !== 1'b0 ||
        prdata[adapter] !== PTM_ID_VALUE)
      tb_error($sformatf("end %s: adapter ID read in the first cycle after rst_n gave %08x, %s %b",
                         end_name(side), prdata[adapter], "pready", pready[adapter]));
    @(negedge clk);
    psel[arbiter] = 1'b0;
    penable[arbiter] = 1'b0;
    pwrite[arbiter] = 1'b0;
    psel[adapter] = 1'b0;
    penable[adapter] = 1'b0;
  endtask

  // The arbiter of a reset end, before it is configured again
  task automatic expect_arbiter_reset(input int side, input int unsigned weights);
    int unsigned value;
    arb_expect(side, PTM_ARB_CTRL, 0);
    arb_expect(side, PTM_ARB_STATUS, 0);
    arb_expect(side, PTM_ARB_ERR_STATUS, 0);
    arb_expect(side, PTM_ARB_WEIGHT, weights);
    for (int row = 0; row < PTM_ARB_MAP_ROWS; row++) arb_expect(side, PTM_ARB_MAP(row), 0);
    for (int stack = 0; stack < 2; stack++)
      for (int k = 0; k < PTM_ARB_STACK_CNT_NUM; k++) begin
        arb_read(PTM_ARB_CNT(stack, k), value, side);
        if (value != 0) begin
          ptm_arb_cnt_t name = ptm_arb_cnt_t'(k);
          tb_error($sformatf("end %s stack %0d: %s reads %0d after rst_n", end_name(side), stack,
                             name.name(), value));
        end
      end
    arb_expect(side, PTM_ARB_CNT_RX_UNMAPPED, 0);
    arb_expect(side, PTM_ARB_CNT_RX_PARTIAL, 0);
    if (irq[2*side+ARBITER] !== 1'b0)
      tb_error($sformatf("end %s: the arbiter's irq is high after rst_n", end_name(side)));
  endtask

  // One end at a time is reset for one cycle while every stack streams flits and DLLPs both
  // ways, at each point on each end, and both ends come back to Active every time.
  task automatic test_reset_one_cycle();
    int rounds = 2 * AT_POINTS;
    bring_up();
    wait_stacks_active();
    stream();
    link_cut = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int side = round % 2;
      reset_point_e point = reset_point_e'(round / 2);
      int stack = (round + round / 2) % 2;
      bit write = point % 2 == 1;

      repeat (600) @(posedge clk);
      wait_reset_point(point, side, stack);
      $display("cycle %0d: rst_n of end %s low for one cycle, the reset edge %s", cycle,
               end_name(side), reset_point_name(point, stack));
      pulse_reset(side, write);
      for (int s = 0; s < 2; s++) wait_stack(1 - side, s, LINK_RESET, 40);
      expect_arbiter_reset(side, write ? 32'h0000_0702 : 32'h0000_0101);
      offer_in_reset[side] = '{1'b0, 1'b0};
      configure_end(side);
      wait_link_up();
      wait_stacks_active();
    end
    repeat (800) @(posedge clk);
    finish_traffic();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        expect_equal(session[side][stack], rounds + 1,
                     $sformatf("sessions of stack %0d of %s", stack, end_name(side)));
  endtask

  // DLLPs

  // Update_FC and Optimized_Update_FC of P VC 0 alternate from stack 0 while stack 1 keeps the
  // merge busy, first faster than the merge and then within it, at both ends.
  task automatic test_dllp_fresh();
    bring_up();
    wait_stacks_active();
    stream();
    for (int side = 0; side < 2; side++) begin
      fixed_code[side][0] = FC_CODE[0];
      ofc_alternate[side][0] = 1'b1;
      dllp_period[side][0] = 2;
      dllp_period[side][1] = 2;
      other_rate[side][1] = 0;
    end
    repeat (3000) @(posedge clk);

    // within the merge rate, so no queue fills and the newest of every slot must leave
    read_counters();
    for (int side = 0; side < 2; side++) begin
      for (int stack = 0; stack < 2; stack++) begin
        full_before[side][stack] = arb_counts[side][stack][PTM_ARB_CNT_DLLP_FULL];
        fresh_from[side][stack] = dllp_value[side][stack].size();
      end
      dllp_period[side][0] = 5;
      dllp_period[side][1] = 5;
    end
    repeat (2000) @(posedge clk);
    finish_traffic();
    read_counters();
    for (int side = 0; side < 2; side++) begin
      $display("end %s stack 0: %0d DLLPs replaced in the queue, %0d dropped on a full queue",
               end_name(side), arb_counts[side][0][PTM_ARB_CNT_DLLP_REPLACED],
               arb_counts[side][0][PTM_ARB_CNT_DLLP_FULL]);
    end
  endtask

  // Bad DLLPs from stack 0 of A and stack 1 of B: all zero, an Optimized_Update_FC with bit 31,
  // an unmapped code and a changing ofc flag are dropped before the map. Rows that differ
  // between the ends turn one value into all zero after the restore and leave another unmapped.
  // The same stacks also set the arbiter's bits in byte 0 of a few flits.
  task automatic test_bad_dllp();
    int unsigned tx_rows[2] = '{PTM_ARB_MAP_ROW(0, 1'b1, 1'b0, BAD_RX_CODE, 'hF7, 0),
                                PTM_ARB_MAP_ROW(1, 1'b1, 1'b0, BAD_RX_CODE + 2, 'hF7, 0)};
    int unsigned rx_rows[2] = '{PTM_ARB_MAP_ROW(1, 1'b1, 1'b0, 0, 'hFF, BAD_RX_CODE + 2),
                                PTM_ARB_MAP_ROW(0, 1'b1, 1'b0, 0, 'hFF, BAD_RX_CODE)};
    reset_ends();
    for (int side = 0; side < 2; side++) begin
      configure_arbiter(side, 0);
      arb_write(PTM_ARB_MAP(6 + side), tx_rows[side], side);
      arb_write(PTM_ARB_MAP(7 - side), rx_rows[side], side);
      arb_write(PTM_ARB_CTRL, 3, side);
      configure_adapter(side);
    end
    wait_link_up();
    wait_stacks_active();
    stream();
    repeat (500) @(posedge clk);
    for (int round = 0; round < 3; round++) begin
      for (int side = 0; side < 2; side++) begin
        int stack = side;
        int unsigned code = BAD_RX_CODE + 2 * side;
        bad_bits[side][stack] = 2;
        dllp_script[side][stack].push_back('{1'b1, 32'h0, 1'b0, 1'b0});
        dllp_script[side][stack].push_back('{1'b1, 32'h8000_0081, 1'b1, 1'b0});
        dllp_script[side][stack].push_back('{1'b0, UNMAPPED_CODE, 1'b0, 1'b0});
        dllp_script[side][stack].push_back('{1'b0, FC_CODE[1], 1'b0, 1'b1});
        dllp_script[side][stack].push_back('{1'b1, code, 1'b1, 1'b0});
        dllp_script[side][stack].push_back('{1'b0, code | 8'h08, 1'b1, 1'b0});
      end
      repeat (600) @(posedge clk);
    end
    finish_traffic();
    read_counters();
    for (int side = 0; side < 2; side++) begin
      int stack = side;
      int far = 1 - side;
      if (arb_counts[side][stack][PTM_ARB_CNT_DLLP_MALFORMED] != 6)
        tb_error($sformatf("end %s: %0d malformed DLLPs counted, 6 were sent", end_name(side),
                           arb_counts[side][stack][PTM_ARB_CNT_DLLP_MALFORMED]));
      if (arb_counts[side][stack][PTM_ARB_CNT_DLLP_UNMAPPED] != 3)
        tb_error($sformatf("end %s: %0d unmapped DLLPs counted, 3 were sent", end_name(side),
                           arb_counts[side][stack][PTM_ARB_CNT_DLLP_UNMAPPED]));
      if (DLLP_W == 16 && arb_counts[side][stack][PTM_ARB_CNT_DLLP_OFC_CHANGE] != 3)
        tb_error($sformatf("end %s: %0d DLLPs with a changing ofc counted, 3 were sent",
                           end_name(side), arb_counts[side][stack][PTM_ARB_CNT_DLLP_OFC_CHANGE]));
      if (arb_counts[side][stack][PTM_ARB_CNT_FLIT_BITS] != 6)
        tb_error($sformatf("end %s: %0d flits with bits 7:6 set counted, 6 were sent", end_name(side),
                           arb_counts[side][stack][PTM_ARB_CNT_FLIT_BITS]));
      if (arb_counts[far][stack][PTM_ARB_CNT_RX_DLLP_MALFORMED] == 0 || arb_rx_unmapped[far] == 0)
        tb_error($sformatf("end %s saw %0d restored to zero and %0d unmapped, expected some",
                           end_name(far), arb_counts[far][stack][PTM_ARB_CNT_RX_DLLP_MALFORMED],
                           arb_rx_unmapped[far]));
    end

    // irq follows ERR_STATUS & IRQ_EN one cycle later
    for (int side = 0; side < 2; side++) begin
      arb_write(PTM_ARB_IRQ_EN, PTM_ARB_ERR_ALL, side);
      repeat (2) @(posedge clk);
      if (irq[2*side+ARBITER] !== 1'b1) tb_error($sformatf("end %s: irq low with errors enabled",
                                                          end_name(side)));
      arb_write(PTM_ARB_IRQ_EN, 0, side);
      repeat (2) @(posedge clk);
      if (irq[2*side+ARBITER] !== 1'b0) tb_error($sformatf("end %s: irq high with IRQ_EN clear",
                                                          end_name(side)));
    end
  endtask

  // map table

  task automatic test_map_refused();
    bring_up();
    wait_stacks_active();
    stream();
    repeat (500) @(posedge clk);
    arb_write(PTM_ARB_MAP(2), map_row_value(2), END_A, 1'b1);
    arb_expect(END_A, PTM_ARB_MAP(2), map_row_value(2));
    arb_write(PTM_ARB_MAP(7), PTM_ARB_MAP_ROW(1, 1'b0, 1'b0, 'h33, 'hFF, 0), END_B, 1'b1);
    arb_expect(END_B, PTM_ARB_MAP(7), 0);
    arb_write(PTM_ARB_MAP(7), 32'h1034_5678, END_A);
    arb_expect(END_A, PTM_ARB_MAP(7), 32'h1034_5678);
    arb_write(PTM_ARB_MAP(7), 0, END_A);
    arb_expect(END_A, PTM_ARB_ERR_STATUS, PTM_ARB_ERR_MAP_REFUSED, PTM_ARB_ERR_MAP_REFUSED);

    arb_enable_both(1, 1);
    wait_stack(BOTH_ENDS, 1, LINK_RESET, 20);
    for (int side = 0; side < 2; side++) begin
      arb_write(PTM_ARB_MAP(0), map_row_value(2), side, 1'b1);
      for (int row = 2; row < 6; row++)
        if (row != 4) arb_write(PTM_ARB_MAP(row), map_row_value(row), side);
      arb_write(PTM_ARB_MAP(7), PTM_ARB_MAP_ROW(1, 1'b0, 1'b0, 'h33, 'hFF, 0), side);
      arb_write(PTM_ARB_MAP(7), 0, side);
    end
    arb_enable_both(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    repeat (800) @(posedge clk);
    finish_traffic();
    expect_stack0_untouched();
  endtask

  task automatic test_enable_mismatch();
    bring_up(3, 1);
    wait_stack(BOTH_ENDS, 0, LINK_ACTIVE);
    stream();
    repeat (1500) @(posedge clk);
    expect_flags(END_A, 1, 0, 1, 0);
    expect_flags(END_B, 1, 0, 0, 1);
    if (session[END_A][1] != 0 || session[END_B][1] != 0)
      tb_error("stack 1 came up with one end disabled");
    set_enables(END_B, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    repeat (800) @(posedge clk);
    set_enables(END_A, 1);
    wait_stack(BOTH_ENDS, 1, LINK_RESET, 2 * rtt + 100);
    repeat (600) @(posedge clk);
    expect_flags(END_A, 1, 0, 0, 1);
    expect_flags(END_B, 1, 0, 1, 0);
    set_enables(END_A, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 200);
    repeat (600) @(posedge clk);
    finish_traffic();
    expect_stack0_untouched();
  endtask

  `include "ptm_sys_handshake.svh"

  task automatic run_test(input string test);
    case (test)
      "stack_smoke", "stack_w32": test_smoke();
      "stack_storm": storm(1'b0);
      "stack_shares": test_shares();
      "stack_storm_toggle": storm(1'b1);
      "stack_disable_one_end": test_disable_one_end();
      "stack_disable_both_ends": test_disable_both_ends();
      "stack_disable_twice": test_disable_twice();
      "stack_disable_mid_flit": test_disable_mid_flit();
      "stack_disable_mid_dllp": test_disable_mid_dllp();
      "stack_link_reset": test_link_reset();
      "stack_retrain": test_retrain();
      "stack_reset_end": test_reset_end();
      "stack_reset_delivery": test_reset_delivery();
      "stack_reset_one_cycle", "stack_reset_one_cycle_w32": test_reset_one_cycle();
      "stack_dllp_fresh": test_dllp_fresh();
      "stack_bad_dllp": test_bad_dllp();
      "stack_map_refused": test_map_refused();
      "stack_enable_mismatch": test_enable_mismatch();
      default: run_handshake_test(test);
    endcase
  endtask
