  // Handshake scenarios of stack 1, one per test, while stack 0 streams through each of them.

  localparam int ACTIVE = PTM_ARB_MSG_ACTIVE;
  localparam int RESET = PTM_ARB_MSG_RESET;

  int retrain_deliveries[2][2];

  always @(posedge clk)
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        if (s_pl_valid[side][stack] === 1'b1 && s_pl_state_sts[side][stack] == LINK_RETRAIN)
          retrain_deliveries[side][stack]++;

  function automatic void expect_no_bad_messages();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        if (expect_msg_bad[side][stack] != 0)
          tb_error($sformatf("end %s received %0d messages for stack %0d %s", end_name(side),
                             expect_msg_bad[side][stack], stack, "that no correct far end sends"));
  endfunction

  task automatic hs_start(input int unsigned enables_a, input int unsigned enables_b);
    bring_up(enables_a, enables_b);
    wait_stack(BOTH_ENDS, 0, LINK_ACTIVE);
    stream();
    repeat (300) @(posedge clk);
  endtask

  task automatic hs_end(input bit stack0_sessions = 1);
    repeat (600) @(posedge clk);
    finish_traffic();
    if (stack0_sessions) expect_stack0_untouched();
  endtask

  // T1, T2: B has sent its ACTIVE(1) and A goes Active on it. B is disabled before A's ACTIVE(1)
  // arrives, so B answers that ACTIVE with RESET(1) and never goes Active.
  task automatic hs_waiting_end_disabled(input bit flits_from_a);
    longint arrival;
    hs_start(1, 1);
    flits_on[END_A][1] = flits_from_a;
    set_enables(END_B, 3);
    wait_granted(END_B, 1, ACTIVE, 1);
    repeat (20) @(posedge clk);
    set_enables(END_A, 3);
    wait_stack(END_A, 1, LINK_ACTIVE, 2 * rtt);
    set_enables(END_B, 1);
    if (received_count(END_B, 1, ACTIVE) != 0)
      tb_error("A's ACTIVE(1) reached B before B was disabled, the scenario was missed");
    if (granted(END_B, 1, RESET) != 0) tb_error("B sent RESET(1) before A's ACTIVE(1) arrived");
    wait_received(END_B, 1, ACTIVE, 1, 2 * rtt);
    arrival = msg_received_cycle[END_B][1][1];
    wait_granted(END_B, 1, RESET, 1, 40);
    $display("B sent RESET(1) %0d cycles after A's ACTIVE(1) arrived",
             msg_granted_cycle[END_B][1][2] - arrival);
    wait_stack(END_A, 1, LINK_RESET, 2 * rtt);
    wait_granted(END_A, 1, ACTIVE, 2, 100);
    wait_received(END_B, 1, ACTIVE, 2, 2 * rtt);
    repeat (20) @(posedge clk);
    expect_flags(END_B, 1, 0, 0, 1);
    expect_equal(active_entries[END_B][1], 0, "B's stack 1 entries into Active");
    flits_on[END_A][1] = 1'b1;
    set_enables(END_B, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    read_counters();
    if (flits_from_a && arb_counts[END_B][1][PTM_ARB_CNT_FLIT_RX_DROP] == 0)
      tb_error("no flit of A's first stack 1 session was dropped at B");
    expect_no_bad_messages();
  endtask

  // T3: A's ACTIVE(1) waits at B, and A is disabled and enabled again meanwhile.
  task automatic hs_waiting_end_toggled();
    hs_start(1, 1);
    set_enables(END_A, 3);
    wait_received(END_B, 1, ACTIVE, 1, 2 * rtt);
    repeat (10) @(posedge clk);
    expect_flags(END_B, 1, 0, 0, 1);
    set_enables(END_A, 1);
    repeat (5) @(posedge clk);
    set_enables(END_A, 3);
    repeat (3 * rtt) @(posedge clk);
    expect_equal(granted(END_A, 1, ACTIVE), 1, "ACTIVE(1) sent by A");
    expect_equal(granted(END_A, 1, RESET), 0, "RESET(1) sent by A");
    expect_flags(END_A, 1, 0, 1, 0);
    set_enables(END_B, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    expect_no_bad_messages();
  endtask

  // T4: A's grant is held while B's ACTIVE(1) arrives, so A goes Active at its own grant and sends
  // flits at once. B is disabled before A's ACTIVE(1) reaches it.
  task automatic hs_disabled_before_far_active();
    hs_start(1, 1);
    flit_gap[END_A] = '{0, 0};
    hold_grants(END_A);
    arb_enable_both(3, 3);
    wait_received(END_A, 1, ACTIVE, 1, 2 * rtt);
    expect_equal(granted(END_A, 1, ACTIVE), 0, "ACTIVE(1) sent by A while its grants were held");
    stall_hold[END_A] = 1'b0;
    wait_stack(END_A, 1, LINK_ACTIVE, 100);
    set_enables(END_B, 1);
    if (received_count(END_B, 1, ACTIVE) != 0)
      tb_error("A's ACTIVE(1) reached B before B was disabled, the scenario was missed");
    wait_granted(END_B, 1, RESET, 1, 2 * rtt);
    wait_stack(END_A, 1, LINK_RESET, 2 * rtt);
    wait_granted(END_A, 1, ACTIVE, 2, 100);
    repeat (2 * rtt) @(posedge clk);
    expect_equal(active_entries[END_B][1], 0, "B's stack 1 entries into Active");
    set_enables(END_B, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    read_counters();
    if (arb_counts[END_B][1][PTM_ARB_CNT_FLIT_RX_DROP] == 0)
      tb_error("no flit of A's first stack 1 session was dropped at B");
    expect_no_bad_messages();
  endtask

  // T5: both ends disable and enable again before the other's RESET(1) arrives.
  task automatic hs_crossing_resets();
    int entries[2];
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (300) @(posedge clk);
    entries = '{active_entries[END_A][1], active_entries[END_B][1]};
    set_enables(END_A, 1);
    set_enables(END_A, 3);
    wait_granted(END_A, 1, RESET, 1, 40);
    set_enables(END_B, 1);
    set_enables(END_B, 3);
    if (received_count(END_B, 1, RESET) != 0)
      tb_error("A's RESET(1) reached B before B's own, the scenario was missed");
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    repeat (3 * rtt) @(posedge clk);
    for (int side = 0; side < 2; side++)
      expect_equal(active_entries[side][1] - entries[side], 1,
                   $sformatf("entries of stack 1 of %s into Active", end_name(side)));
    hs_end();
    expect_no_bad_messages();
  endtask

  // T6, T7: stack 1 of A is disabled and enabled while A cannot grant, in Retrain or behind a
  // backlog, so RESET(1) and ACTIVE(1) both wait and leave in that order.
  task automatic hs_reenable_while_reset_waits(input bit retrain);
    int sessions_b;
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (300) @(posedge clk);
    sessions_b = session[END_B][1];
    if (retrain) begin
      retrain_cycles = 300;
      force_retrain = 1'b1;
      wait_adapters(LINK_RETRAIN, 200);
    end else begin
      flit_gap[END_A] = '{0, 0};
      hold_grants(END_A);
    end
    set_enables(END_A, 1);
    set_enables(END_A, 3);
    repeat (20) @(posedge clk);
    expect_equal(granted(END_A, 1, RESET), 0, "RESET(1) sent by A while it could not grant");
    stall_hold[END_A] = 1'b0;
    wait_granted(END_A, 1, ACTIVE, 2, 800);
    if (msg_granted_cycle[END_A][1][2] >= msg_granted_cycle[END_A][1][1])
      tb_error("A sent ACTIVE(1) before RESET(1)");
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    retrain_cycles = -1;
    expect_equal(session[END_B][1] - sessions_b, 1, "new sessions of stack 1 at B");
    expect_equal(granted(END_A, 1, ACTIVE) + granted(END_A, 1, RESET), 3,
                 "stack 1 messages sent by A");
    hs_end();
    expect_no_bad_messages();
  endtask

  // T8: A is disabled and enabled again while B stays enabled and streams.
  task automatic hs_reset_at_active_end();
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (500) @(posedge clk);
    set_enables(END_A, 1);
    repeat (10) @(posedge clk);
    set_enables(END_A, 3);
    wait_received(END_B, 1, RESET, 1, 2 * rtt);
    wait_granted(END_B, 1, ACTIVE, 2, 100);
    if (msg_granted_cycle[END_B][1][1] < msg_received_cycle[END_B][1][2])
      tb_error("B sent its new ACTIVE(1) before A's RESET(1) arrived");
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    expect_no_bad_messages();
  endtask

  // T9: A is disabled and stays so, B's new ACTIVE(1) waits at A.
  task automatic hs_far_active_waits();
    longint arrival;
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (500) @(posedge clk);
    set_enables(END_A, 1);
    wait_stack(END_B, 1, LINK_RESET, 2 * rtt);
    wait_granted(END_B, 1, ACTIVE, 2, 100);
    wait_received(END_A, 1, ACTIVE, 2, 2 * rtt);
    repeat (10) @(posedge clk);
    expect_flags(END_A, 1, 0, 0, 1);
    repeat (3 * rtt) @(posedge clk);
    set_enables(END_A, 3);
    wait_received(END_B, 1, ACTIVE, 2, 2 * rtt);
    arrival = msg_received_cycle[END_B][1][1];
    wait_stack(END_B, 1, LINK_ACTIVE, 10);
    $display("B's stack 1 shows Active %0d cycles after A's ACTIVE(1) arrived", cycle - arrival);
    hs_end();
    expect_no_bad_messages();
  endtask

  // T10: a link reset while B holds A's ACTIVE(1) with its own stack disabled.
  task automatic hs_link_reset_with_got();
    hs_start(3, 1);
    wait_received(END_B, 1, ACTIVE, 1, 2 * rtt);
    repeat (10) @(posedge clk);
    expect_flags(END_B, 1, 0, 0, 1);
    link_error();
    wait_link_up();
    wait_granted(END_A, 1, ACTIVE, 2, 200);
    wait_received(END_B, 1, ACTIVE, 2, 2 * rtt);
    repeat (10) @(posedge clk);
    expect_flags(END_B, 1, 0, 0, 1);
    set_enables(END_B, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end(1'b0);
    expect_no_bad_messages();
  endtask

  // T11: B's ACTIVE(1) arrives at A while A's own is held behind a backlog.
  task automatic hs_far_active_first();
    hs_start(1, 1);
    flit_gap[END_A] = '{0, 0};
    hold_grants(END_A);
    arb_enable_both(3, 3);
    wait_received(END_A, 1, ACTIVE, 1, 2 * rtt);
    repeat (10) @(posedge clk);
    expect_equal(granted(END_A, 1, ACTIVE), 0, "ACTIVE(1) sent by A while its grants were held");
    expect_flags(END_A, 1, 0, 0, 1);
    stall_hold[END_A] = 1'b0;
    wait_granted(END_A, 1, ACTIVE, 1, 400);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    expect_no_bad_messages();
  endtask

  // T12: a Retrain while both stacks stream.
  task automatic hs_retrain_in_flight();
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (600) @(posedge clk);
    force_retrain = 1'b1;
    wait_adapters(LINK_RETRAIN, 200);
    wait_adapters(LINK_ACTIVE, 400);
    hs_end();
    for (int side = 0; side < 2; side++) expect_equal(session[side][1], 1, "stack 1 sessions");
    if (retrain_deliveries[END_A][1] + retrain_deliveries[END_B][1] == 0)
      tb_error("no stack 1 flit was delivered during the Retrain");
    expect_no_bad_messages();
  endtask

  // T13: stack 1 of A is enabled and disabled again during a Retrain.
  task automatic hs_withdrawn_before_grant();
    hs_start(1, 1);
    retrain_cycles = 300;
    force_retrain = 1'b1;
    wait_adapters(LINK_RETRAIN, 200);
    set_enables(END_A, 3);
    repeat (20) @(posedge clk);
    set_enables(END_A, 1);
    wait_adapters(LINK_ACTIVE, 600);
    retrain_cycles = -1;
    repeat (3 * rtt) @(posedge clk);
    expect_equal(granted(END_A, 1, ACTIVE) + granted(END_A, 1, RESET), 0,
                 "stack 1 messages sent by A");
    expect_equal(received_count(END_B, 1, ACTIVE) + received_count(END_B, 1, RESET), 0,
                 "stack 1 messages received by B");
    expect_flags(END_A, 1, 0, 0, 0);
    hs_end();
    expect_no_bad_messages();
  endtask

  // T14: a link reset while A owes RESET(1) behind a backlog.
  task automatic hs_link_reset_with_reset_owed();
    int active_b;
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (300) @(posedge clk);
    flit_gap[END_A] = '{0, 0};
    hold_grants(END_A);
    set_enables(END_A, 1);
    repeat (10) @(posedge clk);
    active_b = granted(END_B, 1, ACTIVE);
    link_error();
    stall_hold[END_A] = 1'b0;
    wait_link_up();
    wait_granted(END_B, 1, ACTIVE, active_b + 1, 200);
    wait_received(END_A, 1, ACTIVE, 2, 2 * rtt);
    repeat (3 * rtt) @(posedge clk);
    expect_equal(granted(END_A, 1, RESET), 0, "RESET(1) sent by A");
    expect_equal(granted(END_A, 1, ACTIVE), 1, "ACTIVE(1) sent by A");
    expect_flags(END_A, 1, 0, 0, 1);
    set_enables(END_A, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end(1'b0);
    expect_no_bad_messages();
  endtask

  // T15: both ends disable stack 1 at once and leave it so.
  task automatic hs_both_disabled();
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (500) @(posedge clk);
    arb_enable_both(1, 1);
    wait_stack(BOTH_ENDS, 1, LINK_RESET, 20);
    repeat (3 * rtt) @(posedge clk);
    for (int side = 0; side < 2; side++) begin
      expect_flags(side, 1, 0, 0, 0);
      for (int row = 2; row < 6; row++)
        if (row != 4) arb_write(PTM_ARB_MAP(row), map_row_value(row), side);
    end
    hs_end();
    expect_no_bad_messages();
  endtask

  // T16: A's RESET(1) reaches B while the link retrains.
  task automatic hs_reset_in_retrain();
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (500) @(posedge clk);
    stall_pct = '{0, 0};
    set_enables(END_A, 1);
    wait_granted(END_A, 1, RESET, 1, 40);
    // the Retrain starts as the RESET(1) flit leaves A on RDI, so it arrives during the Retrain
    while (!(rdi_lp_valid[END_A] && rdi_pl_trdy[END_A] && rdi_lp_data[END_A][7:6] == 2'b11 &&
             rdi_lp_data[END_A][8*4+:8] == RESET))
      @(posedge clk);
    force_retrain = 1'b1;
    wait_received(END_B, 1, RESET, 1, 2 * rtt);
    if (msg_received_state[END_B][1][2] != LINK_RETRAIN)
      tb_error($sformatf("RESET(1) reached B with the adapter in %s, not in Retrain",
                         state_name(msg_received_state[END_B][1][2])));
    wait_stack(END_B, 1, LINK_RESET, 10);
    wait_adapters(LINK_ACTIVE, 400);
    wait_granted(END_B, 1, ACTIVE, 2, 100);
    set_enables(END_A, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    expect_no_bad_messages();
  endtask

  // T17: messages that no correct far end sends, put in place of data flits arriving at B.
  task automatic hs_bad_messages();
    int active_b;
    hs_start(3, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE);
    repeat (500) @(posedge clk);
    inject_code[END_B][1] = ACTIVE;
    wait (inject_code[END_B][1] == 0);
    repeat (20) @(posedge clk);
    expect_flags(END_B, 1, 1, 1, 1);

    active_b = received_count(END_B, 1, ACTIVE);
    set_enables(END_B, 1);
    wait_received(END_B, 1, ACTIVE, active_b + 1, 2 * rtt + 100);
    repeat (10) @(posedge clk);
    expect_flags(END_B, 1, 0, 0, 1);
    inject_code[END_B][1] = RESET;
    wait (inject_code[END_B][1] == 0);
    repeat (20) @(posedge clk);
    expect_flags(END_B, 1, 0, 0, 1);

    inject_code[END_B][0] = 8'h55;
    wait (inject_code[END_B][0] == 0);
    repeat (20) @(posedge clk);
    expect_flags(END_B, 0, 1, 1, 1);
    arb_expect(END_B, PTM_ARB_ERR_STATUS,
               PTM_ARB_ERR_BIT(0, PTM_ARB_ERR_MSG_BAD) | PTM_ARB_ERR_BIT(1, PTM_ARB_ERR_MSG_BAD),
               PTM_ARB_ERR_BIT(0, PTM_ARB_ERR_MSG_BAD) | PTM_ARB_ERR_BIT(1, PTM_ARB_ERR_MSG_BAD));
    set_enables(END_B, 3);
    wait_stack(BOTH_ENDS, 1, LINK_ACTIVE, 2 * rtt + 100);
    hs_end();
    expect_equal(expect_msg_bad[END_B][0], 1, "bad stack 0 messages at B");
    expect_equal(expect_msg_bad[END_B][1], 2, "bad stack 1 messages at B");
  endtask

  task automatic run_handshake_test(input string test);
    case (test)
      "stack_hs_t1": hs_waiting_end_disabled(1'b0);
      "stack_hs_t2": hs_waiting_end_disabled(1'b1);
      "stack_hs_t3": hs_waiting_end_toggled();
      "stack_hs_t4": hs_disabled_before_far_active();
      "stack_hs_t5": hs_crossing_resets();
      "stack_hs_t6": hs_reenable_while_reset_waits(1'b1);
      "stack_hs_t7": hs_reenable_while_reset_waits(1'b0);
      "stack_hs_t8": hs_reset_at_active_end();
      "stack_hs_t9": hs_far_active_waits();
      "stack_hs_t10": hs_link_reset_with_got();
      "stack_hs_t11": hs_far_active_first();
      "stack_hs_t12": hs_retrain_in_flight();
      "stack_hs_t13": hs_withdrawn_before_grant();
      "stack_hs_t14": hs_link_reset_with_reset_owed();
      "stack_hs_t15": hs_both_disabled();
      "stack_hs_t16": hs_reset_in_retrain();
      "stack_hs_t17": hs_bad_messages();
      "stack_hs_t18": test_enable_mismatch();
      default: $fatal(1, "unknown test %s", test);
    endcase
  endtask
