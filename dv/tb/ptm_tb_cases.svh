// Directed top-level cases, included inside ptm_tb_top

  // edge watchers

  int dllp_cuts[2];
  bit pl_dllp_second[2];
  bit rdi_in_second[2];
  logic [7:0] arrived_ack[2] = '{8'hFF, 8'hFF};
  int lp_dllp_beat[2];
  bit type_offered[2][16][2];

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (fdi_pl_dllp_valid[side] === 1'b1) pl_dllp_second[side] = !pl_dllp_second[side];
      else if (pl_dllp_second[side]) begin
        dllp_cuts[side]++;
        pl_dllp_second[side] = 1'b0;
        $display("cycle %0d: %s: DLLP cut after beat 0 on fdi_pl_dllp", cycle, side_name(side));
      end
      if (DLLP_W == 32) pl_dllp_second[side] = 1'b0;

      // DLLP types and formats offered on fdi_lp_dllp
      if (fdi_pl_state_sts[side] inside {LINK_RESET, LINK_ERROR}) lp_dllp_beat[side] = 0;
      else if (fdi_lp_dllp_valid[side] === 1'b1) begin
        if (lp_dllp_beat[side] == 0) begin
          automatic logic [7:0] code = fdi_lp_dllp[side][7:0];
          automatic int kind = -1;
          for (int k = 0; k < 3; k++) if (code[7:2] == FC_CODE[k][7:2]) kind = 4 * k + code[1:0];
          if (code[7:2] == OTHER_CODE[7:2]) kind = 12 + code[1:0];
          if (kind >= 0) type_offered[side][kind][fdi_lp_dllp_ofc[side]] = 1'b1;
        end
        lp_dllp_beat[side] = (lp_dllp_beat[side] + 1) % (DLLP_BITS / DLLP_W);
      end

      // ACK_SEQ of the last beat 0 in, for runs without errors
      if (fdi_pl_state_sts[side] != LINK_ACTIVE) rdi_in_second[side] = 1'b0;
      else if (rdi_pl_valid[side] === 1'b1) begin
        if (!rdi_in_second[side]) arrived_ack[side] = rdi_pl_data[side][8*ACK_BYTE+:8];
        rdi_in_second[side] = !rdi_in_second[side];
      end
    end
  end

  task automatic wait_hit_made(input int side, input int timeout, input string what);
    int waited = 0;
    while (hit_count[side] != 0) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("%s was never made", what));
        hit_count[side] = 0;
        return;
      end
    end
  endtask

  function automatic bit driver_beat_one(int side);
    return side == SIDE_A ? g_side[0].u_driver.beat_one : g_side[1].u_driver.beat_one;
  endfunction

  task automatic stall_between_beats(input int side);
    int waited = 0;
    beat1_hold[side] = 1'b1;
    while (!(driver_beat_one(side) && !fdi_lp_valid[side]) && waited++ < 200) @(posedge clk);
    if (!driver_beat_one(side))
      tb_error($sformatf("%s never stopped between beat 0 and beat 1", side_name(side)));
  endtask

  // Every DLLP taken on fdi_lp_dllp is picked once, replaced or dropped, and every one picked
  // reaches the far holds. Holds for an error-free run in one session, read after it drains.
  function automatic void check_dllp_conservation();
    for (int side = 0; side < 2; side++) begin
      int far = 1 - side;
      longint taken = longint'(counters[side][CNT_DLLP_TX_SENT]) +
          counters[side][CNT_DLLP_TX_REPLACED] + counters[side][CNT_DLLP_TX_DROP_NOREPLACE] +
          counters[side][CNT_DLLP_TX_UNCLASSIFIED] + counters[side][CNT_DLLP_TX_ZERO] +
          counters[side][CNT_DLLP_TX_OFC_BIT31] + counters[side][CNT_DLLP_TX_OFC_CHANGE];
      longint received = longint'(counters[far][CNT_DLLP_RX_FWD]) +
          counters[far][CNT_DLLP_RX_REPLACED] + counters[far][CNT_DLLP_RX_DROP_NOREPLACE] +
          counters[far][CNT_DLLP_RX_UNCLASSIFIED];
      if (taken != counters[side][CNT_DLLP_TX_IN])
        tb_error($sformatf("%s: %0d DLLPs in, but %0d sent, replaced or dropped", side_name(side),
                           counters[side][CNT_DLLP_TX_IN], taken));
      if (received != counters[side][CNT_DLLP_TX_SENT])
        tb_error($sformatf("%s sent %0d DLLPs, %s forwarded, replaced or dropped %0d",
                           side_name(side), counters[side][CNT_DLLP_TX_SENT], side_name(far),
                           received));
    end
  endfunction

  // beat_stall

  // A holds beat 1 of a flit for thousands of cycles while B sends at full rate.
  task automatic test_beat_stall();
    int stall_cycles = 3000;
    int b_new;
    int a_delivered;
    int a_nops;
    int b_dllps;
    int b_nak_replays;
    int b_timeouts;
    real b_rate;

    bring_up();
    send(-1, -1);
    repeat (500) @(posedge clk);

    stall_between_beats(SIDE_A);
    $display("cycle %0d: A stalls after beat 0", cycle);
    b_new = wire_new[SIDE_B];
    a_delivered = delivered[SIDE_A];
    a_nops = nops_sent[SIDE_A];
    b_dllps = dllp_checked[SIDE_B];
    b_nak_replays = replays_nak[SIDE_B];
    b_timeouts = replays_timeout[SIDE_B];

    // a lost flit from B must draw a Nak that rides one of A's NOP flits
    repeat (1000) @(posedge clk);
    hit_kind[SIDE_B] = HIT_PAYLOAD;
    hit_count[SIDE_B] = 1;
    repeat (stall_cycles - 1000) @(posedge clk);

    if (!driver_beat_one(SIDE_A)) tb_error("A left the stall early");
    b_rate = 2.0 * real'(wire_new[SIDE_B] - b_new) / real'(stall_cycles);
    $display("during the stall: B sent %0d new flits (%.3f per two cycles), A delivered %0d,",
             wire_new[SIDE_B] - b_new, b_rate, delivered[SIDE_A] - a_delivered);
    $display("  A sent %0d NOP flits, B forwarded %0d DLLPs from A, B made %0d Nak replays",
             nops_sent[SIDE_A] - a_nops, dllp_checked[SIDE_B] - b_dllps,
             replays_nak[SIDE_B] - b_nak_replays);
    if (b_rate < 0.9) tb_error($sformatf("B slowed to %.3f flits per two cycles", b_rate));
    if (delivered[SIDE_A] - a_delivered < stall_cycles / 3)
      tb_error("A delivered too few of B's flits during the stall");
    if (nops_sent[SIDE_A] - a_nops < stall_cycles / 8) tb_error("A sent too few NOP flits");
    if (dllp_checked[SIDE_B] - b_dllps < stall_cycles / 8)
      tb_error("A's DLLPs stopped during the stall");
    if (hit_count[SIDE_B] != 0) tb_error("the aimed error on B's flit was never made");
    if (replays_nak[SIDE_B] == b_nak_replays) tb_error("A's Nak never reached B");
    if (replays_timeout[SIDE_B] != b_timeouts) tb_error("B's replay timer expired");
    if (phy_retrains != 0) tb_error("the link retrained during the stall");

    beat1_hold[SIDE_A] = 1'b0;
    repeat (500) @(posedge clk);
    stop_and_drain();
    check_counters();
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CNT_REPLAY_TIMEOUT, 0);
      expect_counter(side, CNT_RETRAIN_TX, 0);
      expect_counter(side, CNT_RETRAIN_RX, 0);
    end
  endtask

  // With a round trip longer than 64 flits, A's window fills while complete flits wait. NOP
  // flits must still leave for acks and DLLPs.
  task automatic test_beat_stall_window();
    int full_cycles = 0;
    int nops_in_full = 0;
    int nops_before;
    bit full = 1'b0;

    bring_up();
    send(-1, -1);
    repeat (4000) begin
      nops_before = nops_sent[SIDE_A];
      @(posedge clk);
      if (full && nops_sent[SIDE_A] != nops_before) nops_in_full++;
      // up to four unacked flits may still wait in A's output buffer
      full = 8'(stat(SIDE_A, STAT_WIRE_NEW) - 1) - arrived_ack[SIDE_A] >= RETRY_DEPTH - 4 &&
          fdi_lp_valid[SIDE_A] && !fdi_pl_trdy[SIDE_A];
      if (full) full_cycles++;
    end
    $display("A had a full window and a waiting flit for %0d cycles and sent %0d NOP flits then",
             full_cycles, nops_in_full);
    if (full_cycles < 500) tb_error("A's window seldom ran full");
    if (nops_in_full < full_cycles / 20) tb_error("the full window held up A's NOP flits");
    stop_and_drain();
    check_counters();
    check_dllp_conservation();
  endtask

  // beat_stall_events

  // A Retrain while A holds half a flit keeps it, and a link Reset drops it as one flushed flit.
  task automatic test_beat_stall_events();
    int unsigned flushed;
    longint sent_before;
    bring_up();
    send(-1, -1);
    repeat (500) @(posedge clk);

    stall_between_beats(SIDE_A);
    sent_before = stat(SIDE_A, STAT_TX_FLITS);
    repeat (300) @(posedge clk);
    force_retrain = 1'b1;
    wait_link_state(LINK_RETRAIN, 200);
    wait_link_up();
    repeat (300) @(posedge clk);
    if (!driver_beat_one(SIDE_A)) tb_error("A's driver lost its half flit in Retrain");
    beat1_hold[SIDE_A] = 1'b0;
    repeat (200) @(posedge clk);
    if (stat(SIDE_A, STAT_TX_FLITS) <= sent_before)
      tb_error("the half flit did not complete after Retrain");

    read_counter(SIDE_A, CNT_FDI_FLUSH_FLITS, flushed);
    if (flushed != 0) tb_error("flits flushed without a link Reset");
    stall_between_beats(SIDE_A);
    repeat (300) @(posedge clk);
    apb_write(REG_CTRL, 0, SIDE_B);
    wait_link_state(LINK_RESET, 200);
    beat1_hold[SIDE_A] = 1'b0;
    apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, SIDE_B);
    wait_link_up();
    repeat (1000) @(posedge clk);
    stop_and_drain();
    // A's own flits were all acked during the stall, B's were in flight
    expect_counter(SIDE_A, CNT_FDI_FLUSH_FLITS, 1);
    expect_counter(SIDE_A, CNT_TX_FLUSH_FLITS, 0);
    expect_counter_above(SIDE_B, CNT_TX_FLUSH_FLITS, 0);
    if (phy_retrains != 1 || phy_session != 2)
      tb_error($sformatf("%0d retrains and %0d sessions, expected one and two", phy_retrains,
                         phy_session));
  endtask

  // flit deliveries at link Reset

  bit watch_reset_start[2];
  logic [1:0] start_state_previous[2] = '{LINK_RESET, LINK_RESET};
  bit start_second[2];
  longint reset_entry[2];
  int reset_starts_decided[2];
  int reset_starts_refused[2];

  // A delivery may start in the first or second cycle that shows Reset or LinkError, and only for
  // a flit decided before Reset, whose beat 1 was sampled at least three edges before the end of
  // the first such cycle. The model gives the beat 1 edge of the next flit it expects on FDI.
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      automatic bit in_reset = fdi_pl_state_sts[side] inside {LINK_RESET, LINK_ERROR};
      automatic bit start = fdi_pl_valid[side] === 1'b1 && !start_second[side];
      automatic longint beat1;
      if (in_reset && !(start_state_previous[side] inside {LINK_RESET, LINK_ERROR}))
        reset_entry[side] = cycle;
      if (watch_reset_start[side] && rst_n[side] && in_reset && start) begin
        beat1 = ptm_ref_stat(model[1-side], STAT_RX_NEXT_BEAT1);
        if (cycle > reset_entry[side] + 1) begin
          reset_starts_refused[side]++;
          tb_error($sformatf("%s: a flit delivery started on fdi_pl_valid in Reset cycle %0d",
                             side_name(side), cycle - reset_entry[side] + 1));
        end else if (beat1 < 0 || beat1 > reset_entry[side] - 3) begin
          reset_starts_refused[side]++;
          tb_error($sformatf("%s: a flit delivery started on fdi_pl_valid in link state Reset %s",
                             side_name(side), beat1 < 0 ? "with no accepted flit left" :
                             $sformatf("for a flit with beat 1 at edge %0d, Reset from edge %0d",
                                       beat1, reset_entry[side])));
        end else begin
          reset_starts_decided[side]++;
        end
      end
      start_state_previous[side] = fdi_pl_state_sts[side];
      start_second[side] = start;
    end
  end

  // short_reset

  int reset_side;
  bit short_reset_watch;
  bit short_reset_reported;
  bit short_reset_up;
  int short_reset_beats_ignored;

  always @(posedge clk) begin
    automatic int far = 1 - reset_side;
    if (short_reset_watch) begin
      if (!short_reset_reported) begin
        if (rdi_lp_valid[reset_side] !== 1'b0 || fdi_pl_valid[reset_side] !== 1'b0 ||
            fdi_pl_dllp_valid[reset_side] !== 1'b0 || fdi_pl_trdy[reset_side] !== 1'b0 ||
            fdi_pl_state_sts[reset_side] !== LINK_RESET ||
            rdi_lp_state_req[reset_side] !== LINK_RESET)
          tb_error($sformatf("%s took part in the link before the physical layer reported Reset",
                             side_name(reset_side)));
        if (rdi_pl_valid[reset_side] === 1'b1) short_reset_beats_ignored++;
        if (rdi_pl_state_sts[reset_side] === LINK_RESET) short_reset_reported = 1'b1;
      end else if (!short_reset_up) begin
        if (fdi_pl_valid[reset_side] === 1'b1)
          tb_error($sformatf("%s delivered a flit before the new session", side_name(reset_side)));
        if (fdi_pl_state_sts[reset_side] === LINK_ACTIVE) short_reset_up = 1'b1;
      end
    end
  end

  // One adapter is reset for fewer cycles than the physical layer takes to act on its Reset
  // request (+RESET_DELAY), and link enable is set again at once.
  task automatic test_short_reset(input int side);
    ptm_rng rng = new(longint'(seed) * 61 + 5 + side);
    int width = 2 + rng.below(3);
    int far = 1 - side;
    int good_before;
    int delivered_before;

    reset_side = side;
    bring_up();
    flit_gap_pct = '{10, 10};
    send(-1, -1);
    repeat (1000 + rng.below(500)) @(posedge clk);

    // DLLPs pause so that none meets the table before it is loaded again
    dllp_on = '{1'b0, 1'b0};
    repeat (20) @(posedge clk);
    $display("cycle %0d: %s held in reset for %0d cycles", cycle, side_name(side), width);
    rst_n[side] <= 1'b0;
    @(posedge clk);
    good_before = crc_good_seen[side];
    delivered_before = delivered[side];

    // outputs are checked from the cycle after the first edge that samples rst_n low
    @(negedge clk);
    short_reset_watch = 1'b1;
    watch_reset_start[far] = 1'b1;
    repeat (width - 1) @(posedge clk);
    rst_n[side] <= 1'b1;
    @(posedge clk);
    apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, side);
    $display("cycle %0d: %s has link enable, the physical layer reports %0d", cycle,
             side_name(side), rdi_pl_state_sts[side]);
    if (rdi_pl_state_sts[side] != LINK_ACTIVE)
      tb_error("the physical layer reported Reset before link enable was set, case missed");
    configure(side, 1'b0);
    wait_link_up();
    dllp_on = '{1'b1, 1'b1};
    if (!short_reset_reported || !short_reset_up) tb_error("the watcher missed the reset");
    $display("%s ignored %0d beats from %s before the physical layer reported Reset",
             side_name(side), short_reset_beats_ignored, side_name(far));
    if (short_reset_beats_ignored == 0) tb_error("no beat reached the reset side in the window");
    repeat (1500) @(posedge clk);
    short_reset_watch = 1'b0;
    watch_reset_start[far] = 1'b0;

    stop_and_drain();
    if (phy_session != 2) tb_error($sformatf("%0d link sessions, expected two", phy_session));
    expect_counter_above(far, CNT_TX_FLUSH_FLITS, 0);
    expect_counter(side, CNT_RX_FLIT_GOOD, crc_good_seen[side] - good_before);
    expect_counter(side, CNT_RX_FLIT_ACCEPT, delivered[side] - delivered_before);
  endtask

  // nop_only_retrain

  task automatic test_nop_only_retrain();
    int unsigned status;
    int unsigned log;
    longint delivered_before;
    int waited = 0;

    bring_up();
    dllp_interval = '{100, 60};
    repeat (500) @(posedge clk);

    // Every NOP flit from A is corrupted until B gives up on its Naks. A sends nothing of its
    // own accord once its DLLPs stop, so one more DLLP makes the first NOP flit due.
    dllp_on[SIDE_A] = 1'b0;
    repeat (200) @(posedge clk);
    blackout[SIDE_A] = 1'b1;
    dllp_interval[SIDE_A] = 1;
    dllp_on[SIDE_A] = 1'b1;
    while (fdi_lp_dllp_valid[SIDE_A] !== 1'b1 && waited++ < 20) @(posedge clk);
    dllp_on[SIDE_A] = 1'b0;
    waited = 0;
    wait_for(COUNT_RETRAINS, SIDE_A, 1, 6000, "a retrain");
    blackout[SIDE_A] = 1'b0;

    // B's first error is that NOP flit: SEQ 255, since A has sent no payload flit, expected 0
    apb_read(REG_ERR_LOG, log, SIDE_B);
    if (log != (32'h8000_0000 | ERR_RX_CRC << 16 | 32'hFF00))
      tb_error($sformatf("B: ERR_LOG %08x after the corrupted NOP flits, expected %08x", log,
                         32'h8000_0000 | ERR_RX_CRC << 16 | 32'hFF00));
    check_log(SIDE_B, "the corrupted NOP flits");
    wait_link_state(LINK_RETRAIN, 100);

    // one DLLP offered during Retrain waits for Active
    delivered_before = stat(SIDE_A, STAT_DLLP_DELIVERED);
    dllp_interval[SIDE_A] = 1;
    dllp_on[SIDE_A] = 1'b1;
    while (fdi_lp_dllp_valid[SIDE_A] !== 1'b1 && waited++ < 20) @(posedge clk);
    dllp_on[SIDE_A] = 1'b0;
    if (fdi_pl_state_sts[SIDE_A] != LINK_RETRAIN)
      tb_error("the DLLP was not offered during Retrain");
    wait_link_up();
    repeat (400) @(posedge clk);
    if (stat(SIDE_A, STAT_DLLP_DELIVERED) != delivered_before + 1)
      tb_error($sformatf("the DLLP offered in Retrain did not arrive (%0d forwarded)",
                         stat(SIDE_A, STAT_DLLP_DELIVERED) - delivered_before));

    read_counters();
    expect_counter(SIDE_A, CNT_TX_FLIT_NEW, 0);
    expect_counter(SIDE_B, CNT_TX_FLIT_NEW, 0);
    expect_counter(SIDE_B, CNT_RETRAIN_RX, 1);
    expect_counter(SIDE_B, CNT_RX_NAK_RETRY, NAK_RUN_RESET);
    expect_counter(SIDE_B, CNT_RX_NAK_SCHED, 1);
    expect_counter_above(SIDE_B, CNT_RX_CRC_BAD, 0);
    expect_counter_above(SIDE_A, CNT_NAK_NOOP, 0);
    expect_counter(SIDE_A, CNT_RETRAIN_TX, 0);
    apb_read(REG_ERR_STATUS, status, SIDE_B);
    expect_error_bit(SIDE_B, status, ERR_RETRAIN);
    if (phy_retrains != 1) tb_error($sformatf("%0d retrains, expected one", phy_retrains));

    dllp_interval = '{2, 2};
    dllp_on = '{1'b1, 1'b1};
    send(100, 100);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
  endtask

  // fc_backpressure

  // Long rdi_pl_trdy stalls with the output buffer full and sparse DLLPs, so that most DLLPs
  // find the store empty and must ride one of the next two flits.
  task automatic test_fc_backpressure();
    ptm_rng rng = new(longint'(seed) * 73 + 11);
    longint offered_in_stalls = 0;

    reset_both();
    apb_write(REG_REPLAY_TIMEOUT, 8000);
    apb_write(REG_NAK_RETRY, 6000);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    ofc_pct = '{50, 50};
    marker_pct = '{15, 15};
    send(-1, -1);

    for (int round = 0; round < 10; round++) begin
      int side = rng.below(3);
      longint offered = stat(SIDE_A, STAT_DLLP_OFFERED) + stat(SIDE_B, STAT_DLLP_OFFERED);
      dllp_interval = '{20 + rng.below(60), 20 + rng.below(60)};
      stall_pct = '{0, 0};
      for (int s = 0; s < 2; s++) stall_hold[s] = side == SIDE_BOTH || side == s;
      repeat (200 + rng.below(500)) @(posedge clk);
      stall_hold = '{1'b0, 1'b0};
      offered_in_stalls += stat(SIDE_A, STAT_DLLP_OFFERED) + stat(SIDE_B, STAT_DLLP_OFFERED) -
          offered;
      stall_pct = '{rng.below(50), rng.below(50)};
      repeat (100 + rng.below(200)) @(posedge clk);
    end
    stop_and_drain(1'b1);
    check_counters();
    check_dllp_conservation();
    $display("%0d DLLPs were offered during stalls", offered_in_stalls);
    if (offered_in_stalls < 40) tb_error("too few DLLPs met a stalled link");
    if (phy_retrains != 0 || phy_session != 1) tb_error("the link left Active");
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CNT_REPLAY, 0);
      check_dllp_latency(side);
      if (bin(side, 1) + bin(side, 2) == 0) tb_error("no DLLP was measured");
    end
  endtask

  // rows_32

  // All 32 rows in use: 16 types, each with its Optimized_Update_FC row sharing the slot, and
  // the slots scrambled against the rows.
  task automatic test_rows_32();
    ptm_rng rng = new(longint'(seed) * 89 + 13);
    reset_both();
    for (int kind = 0; kind < 16; kind++) begin
      logic [7:0] code = kind < 12 ? FC_CODE[kind/4] | 8'(kind % 4) : OTHER_CODE + 8'(kind - 12);
      int slot = (7 * kind + 3) % 16;
      apb_write(PTM_DCLS(kind), PTM_DCLS_ROW(code, 8'hFF, slot, 1));
      apb_write(PTM_DCLS(CLS_ROWS_PER_KIND + kind), PTM_DCLS_ROW(code, 8'hFF, slot, 1));
    end
    apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT);
    wait_link_up();

    other_dllp_pct = '{25, 25};
    ofc_pct = '{50, 50};
    ofc_other = '{1'b1, 1'b1};
    dllp_interval = '{2, 2};
    stall_pct = '{30, 30};
    flit_gap_pct = '{10, 10};
    send(800, 800);
    for (int round = 0; round < 6; round++) begin
      repeat (200 + rng.below(200)) @(posedge clk);
      stall_hold[round % 2] = 1'b1;
      repeat (50 + rng.below(150)) @(posedge clk);
      stall_hold[round % 2] = 1'b0;
    end
    wait_drained();
    final_checks(1'b1);
    print_measurements();
    print_counters();
    check_counters();
    check_dllp_conservation();
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CNT_DLLP_TX_UNCLASSIFIED, 0);
      expect_counter(side, CNT_DLLP_RX_UNCLASSIFIED, 0);
      expect_counter(side, CNT_DLLP_TX_DROP_NOREPLACE, 0);
      expect_counter(side, CNT_DLLP_RX_DROP_NOREPLACE, 0);
      expect_counter_above(side, CNT_DLLP_TX_REPLACED, 0);
      for (int kind = 0; kind < 16; kind++)
        for (int ofc = 0; ofc < 2; ofc++)
          if (!type_offered[side][kind][ofc])
            tb_error($sformatf("%s never offered type %0d with ofc %0d", side_name(side), kind,
                               ofc));
    end
  endtask

  // reset_mid_dllp

  // Link Resets and LinkErrors that fall between the two beats of a DLLP on fdi_lp_dllp of A
  // and, with luck of timing, on fdi_pl_dllp of either side.
  task automatic test_reset_mid_dllp();
    int rounds = 6;
    int lp_cuts = 0;
    int unsigned status;

    bring_up();
    flit_gap_pct = '{10, 10};
    send(-1, -1);
    for (int round = 0; round < rounds; round++) begin
      int waited = 0;
      repeat (400 + 37 * round) @(posedge clk);

      dllp_beat1_hold[SIDE_A] = 1'b1;
      while (!(g_side[0].u_driver.dllp_beat == 1 && !fdi_lp_dllp_valid[SIDE_A]) &&
             waited++ < 100)
        @(posedge clk);
      if (g_side[0].u_driver.dllp_beat == 1) lp_cuts++;

      // line the event up against a DLLP leaving on A's fdi_pl_dllp
      waited = 0;
      while (!(fdi_pl_dllp_valid[SIDE_A] && !pl_dllp_second[SIDE_A]) && waited++ < 200)
        @(posedge clk);
      repeat (round % 3) @(posedge clk);
      if (round % 2 == 0) begin
        $display("cycle %0d: LinkError with a DLLP half sent", cycle);
        force_link_error = 1'b1;
        wait_link_state(LINK_RESET, 200);
      end else begin
        $display("cycle %0d: link enable cleared with a DLLP half sent", cycle);
        apb_write(REG_CTRL, 0, SIDE_A);
        wait_link_state(LINK_RESET, 200);
        apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, SIDE_A);
      end
      dllp_beat1_hold[SIDE_A] = 1'b0;
      wait_link_up();
    end
    repeat (1000) @(posedge clk);
    stop_and_drain();
    $display("%0d DLLPs cut on A's fdi_lp_dllp, %0d and %0d on fdi_pl_dllp of A and B", lp_cuts,
             dllp_cuts[SIDE_A], dllp_cuts[SIDE_B]);
    if (DLLP_W == 16) begin
      if (lp_cuts != rounds) tb_error("not every round cut a DLLP on fdi_lp_dllp");
      if (dllp_cuts[SIDE_A] + dllp_cuts[SIDE_B] == 0) tb_error("no DLLP was cut on fdi_pl_dllp");
    end
    if (phy_session != rounds + 1) tb_error($sformatf("%0d link sessions", phy_session));
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CNT_DLLP_TX_UNCLASSIFIED, 0);
      expect_counter(side, CNT_DLLP_RX_UNCLASSIFIED, 0);
      expect_counter(side, CNT_DLLP_TX_ZERO, 0);
      expect_counter(side, CNT_DLLP_TX_OFC_CHANGE, 0);
      apb_read(REG_ERR_STATUS, status, side);
      if (status != 0) tb_error($sformatf("%s: ERR_STATUS %08x", side_name(side), status));
    end
  endtask

  // registers

  typedef struct {
    logic [11:0] address;
    int unsigned bits;
    int unsigned reset;
  } case_reg_t;

  case_reg_t rw_regs[] = '{
      '{REG_CTRL, 32'h3, 0},
      '{REG_IRQ_EN, 32'hF_FFFF, 0},
      '{REG_ACK_DELAY, 32'hFFFF, ACK_DELAY_RESET},
      '{REG_NAK_RETRY, 32'hFFFF, NAK_RETRY_RESET},
      '{REG_REPLAY_TIMEOUT, 32'hFFFF, REPLAY_TIMEOUT_RESET},
      '{REG_REFRESH, 32'hFFFF, REFRESH_RESET},
      '{REG_NAK_RUN, 32'hFF, NAK_RUN_RESET}
  };

  function automatic int unsigned lanes(bit [3:0] strobe);
    int unsigned mask = 0;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) mask |= 32'hFF << (8 * lane);
    return mask;
  endfunction

  task automatic expect_reset_values(input int side);
    foreach (rw_regs[i]) expect_read(side, rw_regs[i].address, rw_regs[i].reset);
    expect_read(side, REG_ERR_STATUS, 0);
    expect_read(side, REG_ERR_LOG, 0);
    for (int index = 0; index < CNT_NUM; index++) expect_read(side, PTM_CNT(index), 0);
    for (int row = 0; row < CLS_ROWS; row++) expect_read(side, PTM_DCLS(row), 0);
  endtask

  // Byte strobes on every writable register, then values kept across link resets and lost
  // only with rst_n.
  task automatic test_reg_reset();
    int unsigned data;
    int unsigned kept[2][CNT_NUM];
    bit error;
    reset_both();
    expect_reset_values(SIDE_A);

    foreach (rw_regs[i]) begin
      int unsigned value = rw_regs[i].reset;
      if (rw_regs[i].address == REG_CTRL) continue;
      for (int strobe = 1; strobe < 16; strobe++) begin
        int unsigned written = 32'hA5C3_5A3C ^ (strobe * 32'h0101_0101);
        apb_access(SIDE_A, 1'b1, rw_regs[i].address, written, data, error, 4'(strobe));
        if (error) tb_error($sformatf("pslverr on %03x", rw_regs[i].address));
        value = ((value & ~lanes(4'(strobe))) | (written & lanes(4'(strobe)))) & rw_regs[i].bits;
        expect_read(SIDE_A, rw_regs[i].address, value);
      end
    end
    for (int strobe = 0; strobe < 16; strobe++) begin
      apb_access(SIDE_A, 1'b1, PTM_DCLS(3 + strobe), 32'hFFFF_FFFF, data, error, 4'(strobe));
      expect_read(SIDE_A, PTM_DCLS(3 + strobe), lanes(4'(strobe)) & 32'h810F_FFFF);
    end
    apb_access(SIDE_A, 1'b1, REG_ERR_STATUS, 32'hFFFF_FFFF, data, error);
    expect_read(SIDE_A, REG_ERR_STATUS, 0);

    // programmed values and an error survive link resets
    reset_both();
    apb_write(REG_ACK_DELAY, 20);
    apb_write(REG_NAK_RETRY, 300);
    apb_write(REG_REPLAY_TIMEOUT, 400);
    apb_write(REG_REFRESH, 500);
    apb_write(REG_NAK_RUN, 9);
    apb_write(REG_IRQ_EN, 1 << ERR_DLLP_TX_UNCLASSIFIED);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    send(-1, -1);
    repeat (300) @(posedge clk);
    dllp_bad[SIDE_A] = 1;
    repeat (300) @(posedge clk);
    flits_left = '{0, 0};
    wait_drained(20000, 1'b0, 300);
    read_counters();
    kept = counters;
    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        apb_write(REG_CTRL, 0, SIDE_B);
        wait_link_state(LINK_RESET);
        apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, SIDE_B);
      end else begin
        force_link_error = 1'b1;
        wait_link_state(LINK_RESET);
      end
      wait_link_up();
      repeat (200) @(posedge clk);
    end
    expect_read(SIDE_A, REG_ACK_DELAY, 20);
    expect_read(SIDE_A, REG_NAK_RETRY, 300);
    expect_read(SIDE_A, REG_REPLAY_TIMEOUT, 400);
    expect_read(SIDE_A, REG_REFRESH, 500);
    expect_read(SIDE_A, REG_NAK_RUN, 9);
    expect_read(SIDE_A, REG_CTRL, 1 << CTRL_LINK_EN_BIT);
    expect_read(SIDE_A, REG_IRQ_EN, 1 << ERR_DLLP_TX_UNCLASSIFIED);
    expect_read(SIDE_A, PTM_DCLS(0), PTM_DCLS_ROW(FC_CODE[0], 8'hFF, 0, 1));
    expect_read(SIDE_A, REG_ERR_STATUS, 1 << ERR_DLLP_TX_UNCLASSIFIED);
    expect_read(SIDE_A, PTM_CNT(CNT_DLLP_TX_UNCLASSIFIED), 1);
    if (irq[SIDE_A] !== 1'b1) tb_error("irq fell across the link resets");
    read_counters();
    for (int side = 0; side < 2; side++)
      for (int index = 0; index < CNT_NUM; index++)
        if (counters[side][index] < kept[side][index])
          tb_error($sformatf("%s: counter %0d fell from %0d to %0d across link resets",
                             side_name(side), index, kept[side][index], counters[side][index]));
    expect_counter(SIDE_A, CNT_FDI_FLIT_IN, kept[SIDE_A][CNT_FDI_FLIT_IN]);
    send(-1, -1);

    // rst_n in mid-traffic brings back every reset value
    rst_n[SIDE_A] <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n[SIDE_A] <= 1'b1;
    @(posedge clk);
    expect_reset_values(SIDE_A);
    expect_read(SIDE_A, REG_STATUS, 0);
    if (irq[SIDE_A] !== 1'b0) tb_error("irq high after rst_n");
    configure(SIDE_A, 1'b0);
    wait_link_up();
    repeat (500) @(posedge clk);
    stop_and_drain();
  endtask

  // A counter write meeting an increment: CNT_RDI_FLIT_OUT steps every second cycle at full
  // rate, and a read straight after the clear shows only an increment that the clear met.
  task automatic test_counter_clear();
    int unsigned data;
    bit error;
    int ones[2];
    int status_kept = 0;
    int log_kept = 0;
    bring_up();
    dllp_on = '{1'b1, 1'b1};
    send(-1, -1);
    repeat (400) @(posedge clk);
    for (int trial = 0; trial < 16; trial++) begin
      int side = trial % 2 == 0 ? SIDE_A : SIDE_B;
      int index = trial % 4 < 2 ? CNT_RDI_FLIT_OUT : CNT_RX_FLIT_GOOD;
      apb_access(side, 1'b1, PTM_CNT(index), 32'h1234_5678, data, error, 4'(trial));
      apb_access(side, 1'b0, PTM_CNT(index), 0, data, error);
      if (data > 1)
        tb_error($sformatf("%s: counter %0d reads %0d right after its clear", side_name(side),
                           index, data));
      if (data == 1) ones[side]++;
      repeat (1 + trial % 3) @(posedge clk);
    end
    $display("reads of 1 right after a clear: A %0d, B %0d of 8", ones[SIDE_A], ones[SIDE_B]);
    if (ones[SIDE_A] == 0 || ones[SIDE_B] == 0)
      tb_error("no clear kept the increment it met");

    // the same for ERR_STATUS and ERR_LOG against a CRC error in nearly every flit
    blackout[SIDE_A] = 1'b1;
    repeat (20) @(posedge clk);
    for (int trial = 0; trial < 12; trial++) begin
      apb_access(SIDE_B, 1'b1, REG_ERR_STATUS, 1 << ERR_RX_CRC, data, error);
      apb_access(SIDE_B, 1'b0, REG_ERR_STATUS, 0, data, error);
      if (data[ERR_RX_CRC]) status_kept++;
      apb_access(SIDE_B, 1'b1, REG_ERR_LOG, 0, data, error);
      apb_access(SIDE_B, 1'b0, REG_ERR_LOG, 0, data, error);
      if (data[31]) begin
        log_kept++;
        if (data[20:16] != ERR_RX_CRC) tb_error($sformatf("ERR_LOG %08x during CRC errors", data));
      end
      repeat (1 + trial % 3) @(posedge clk);
    end
    blackout[SIDE_A] = 1'b0;
    $display("set right after the clear: ERR_STATUS %0d, ERR_LOG %0d of 12", status_kept,
             log_kept);
    if (status_kept == 0) tb_error("no ERR_STATUS clear kept the error it met");
    if (log_kept == 0) tb_error("no ERR_LOG write kept the error it met");

    // saturation needs 2^32 events, far beyond a simulation run
    $display("counter saturation: not checked, 2^32 events cannot be reached at the ports");
    stop_and_drain();
  endtask

  // irq_classes

  task automatic raise_rx_fault(input int side, input hit_e kind, input fault_e fault,
                                input string what);
    hit_kind[side] = kind;
    hit_fault[side] = fault;
    hit_count[side] = 1;
    wait_hit_made(side, 3000, what);
    repeat (400) @(posedge clk);
  endtask

  // The log of the receiving adapter is cleared before the fault and read after it.
  task automatic logged_fault(input int side, input hit_e kind, input fault_e fault,
                              input string what);
    apb_write(REG_ERR_LOG, 0, 1 - side);
    raise_rx_fault(side, kind, fault, what);
    check_log(1 - side, what);
  endtask

  task automatic check_irq_per_class(input int side, input int unsigned expected);
    int unsigned status;
    int unsigned data;
    bit error;
    apb_read(REG_ERR_STATUS, status, side);
    $display("%s: ERR_STATUS %05x", side_name(side), status);
    for (int n = 0; n < ERR_NUM; n++) if (expected[n]) expect_error_bit(side, status, n);
    for (int n = 0; n < ERR_NUM; n++) begin
      apb_access(side, 1'b1, REG_IRQ_EN, 1 << n, data, error);
      repeat (2) @(posedge clk);
      if (irq[side] !== status[n])
        tb_error($sformatf("%s: irq %b with IRQ_EN bit %0d and ERR_STATUS %05x", side_name(side),
                           irq[side], n, status));
    end
    apb_access(side, 1'b1, REG_IRQ_EN, 32'hF_FFFF, data, error);
    for (int n = 0; n < ERR_NUM; n++) begin
      if (!status[n]) continue;
      apb_access(side, 1'b1, REG_ERR_STATUS, 1 << n, data, error);
      status[n] = 1'b0;
      repeat (2) @(posedge clk);
      if (irq[side] !== (status != 0))
        tb_error($sformatf("%s: irq %b after clearing class %0d", side_name(side), irq[side], n));
    end
    apb_access(side, 1'b1, REG_IRQ_EN, 0, data, error);
  endtask

  // Each class that the ports can raise is raised, then irq is checked against ERR_STATUS for
  // every single enable bit and after every clear.
  task automatic test_irq_classes();
    int unsigned expected_a = 0;
    int unsigned expected_b = 0;
    reset_both();
    apb_write(REG_NAK_RUN, 2, SIDE_A);
    apb_write(REG_NAK_RUN, 255, SIDE_B);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    flit_gap_pct = '{20, 20};
    send(-1, -1);
    repeat (500) @(posedge clk);

    logged_fault(SIDE_A, HIT_PAYLOAD, FAULT_CORRUPT, "a CRC error");
    logged_fault(SIDE_A, HIT_PAYLOAD, FAULT_SEQ_SKIP, "a sequence gap");
    logged_fault(SIDE_A, HIT_PAYLOAD, FAULT_SEQ_AHEAD, "an out-of-window flit");
    logged_fault(SIDE_A, HIT_NOP, FAULT_SEQ_AHEAD, "a NOP flit with a bad SEQ");
    logged_fault(SIDE_A, HIT_PAYLOAD, FAULT_KIND_RSVD, "a reserved kind");
    logged_fault(SIDE_A, HIT_PAYLOAD, FAULT_DLP_UNCLASSIFIED, "an unclassified DLLP");
    dllp_on[SIDE_A] = 1'b0;
    logged_fault(SIDE_A, HIT_ZERO_DLP, FAULT_FLAG_ZERO, "a flag over a zero DLP");
    dllp_on[SIDE_A] = 1'b1;
    logged_fault(SIDE_B, HIT_PAYLOAD, FAULT_ACK_AHEAD, "a bad ack");
    logged_fault(SIDE_B, HIT_PAYLOAD, FAULT_NAK_RETIRED, "a Nak for a retired flit");
    expected_b |= 1 << ERR_RX_CRC | 1 << ERR_RX_SEQ_GAP | 1 << ERR_RX_OUT_OF_WINDOW |
        1 << ERR_RX_NOP_SEQ | 1 << ERR_RX_KIND_RSVD | 1 << ERR_DLLP_RX_UNCLASSIFIED |
        1 << ERR_DLP_FLAG_ZERO;
    expected_a |= 1 << ERR_ACK_BAD | 1 << ERR_NAK_RETIRED;

    // bad DLLPs and a bad marker flag from A's protocol layer
    for (int bad = 1; bad <= 3; bad++) begin
      apb_write(REG_ERR_LOG, 0, SIDE_A);
      dllp_bad[SIDE_A] = bad;
      repeat (100) @(posedge clk);
      check_log(SIDE_A, $sformatf("bad DLLP %0d", bad));
    end
    if (DLLP_W < 32) begin
      apb_write(REG_ERR_LOG, 0, SIDE_A);
      ofc_toggle[SIDE_A] = 1'b1;
      expected_a |= 1 << ERR_DLLP_TX_OFC_CHANGE;
      repeat (100) @(posedge clk);
      check_log(SIDE_A, "a changing fdi_lp_dllp_ofc");
    end
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    bad_flags[SIDE_A] = 1;
    repeat (300) @(posedge clk);
    check_log(SIDE_A, "a bad marker flag");
    expected_a |= 1 << ERR_DLLP_TX_UNCLASSIFIED | 1 << ERR_DLLP_TX_ZERO |
        1 << ERR_DLLP_TX_OFC_BIT31 | 1 << ERR_FDI_MARKER_FLAG;

    // a second DLLP of a non-replacing type while the first waits behind a stall
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    other_dllp_pct[SIDE_A] = 100;
    stall_hold[SIDE_A] = 1'b1;
    repeat (150) @(posedge clk);
    stall_hold[SIDE_A] = 1'b0;
    other_dllp_pct[SIDE_A] = 0;
    repeat (300) @(posedge clk);
    check_log(SIDE_A, "a dropped DLLP");
    expected_a |= 1 << ERR_DLLP_TX_DROP;

    // B's flits are lost: A times out, and A's Nak run of two asks for a retrain
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    blackout[SIDE_B] = 1'b1;
    wait_for(COUNT_RETRAINS, SIDE_A, 1, 8000, "a retrain");
    blackout[SIDE_B] = 1'b0;
    wait_link_up();
    check_log(SIDE_A, "the lost flits of B and the retrain");
    expected_a |= 1 << ERR_REPLAY_TIMEOUT | 1 << ERR_RETRAIN | 1 << ERR_RX_CRC;
    repeat (500) @(posedge clk);

    // latency-optimized mode for the last two classes
    apb_write(REG_CTRL, 1 << CTRL_MODE_LO_BIT);
    wait_link_state(LINK_RESET);
    apb_write(REG_CTRL, 1 << CTRL_MODE_LO_BIT | 1 << CTRL_LINK_EN_BIT);
    wait_link_up();
    repeat (300) @(posedge clk);
    logged_fault(SIDE_A, HIT_PAYLOAD, FAULT_DLP_MARKER, "a marker in the DLP");
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    bad_flags[SIDE_A] = 1;
    repeat (300) @(posedge clk);
    check_log(SIDE_A, "a marker flag in the wrong mode");
    expected_b |= 1 << ERR_LO_DLP_MARKER;
    expected_a |= 1 << ERR_FDI_WRONG_MODE;

    flits_left = '{0, 0};
    traffic_on = '{1'b0, 1'b0};
    wait_drained();
    check_irq_per_class(SIDE_A, expected_a);
    check_irq_per_class(SIDE_B, expected_b);
    $display("not raised here: ERR_DLLP_RX_DROP, because the holds drain as fast as flits arrive");
    final_checks(1'b0);
    print_counters();
  endtask

  // A PTM_DCLS row moved, split and withdrawn while flits flow. Only A sends DLLPs, and they
  // pause around each write so that the table in the model and in both adapters agree.
  task automatic test_dcls_live();
    bring_up();
    dllp_on[SIDE_B] = 1'b0;
    ofc_pct = '{40, 40};
    other_dllp_pct = '{20, 20};
    flit_gap_pct = '{10, 10};
    send(-1, -1);
    repeat (600) @(posedge clk);

    for (int step = 0; step < 3; step++) begin
      dllp_on[SIDE_A] = 1'b0;
      repeat (rtt + 60) @(posedge clk);
      case (step)
        // Update_FC P of VC 0 now shares slot 5 with NP of VC 1
        0: apb_write(PTM_DCLS(0), PTM_DCLS_ROW(FC_CODE[0], 8'hFF, 5, 1));
        // a catch-all row for every Optimized_Update_FC, behind row 16
        1: apb_write(PTM_DCLS(17), PTM_DCLS_ROW(0, 0, 9, 1));
        // Cpl of every VC withdrawn
        default:
        for (int vc = 0; vc < 4; vc++) begin
          apb_write(PTM_DCLS(8 + vc), 0);
          apb_write(PTM_DCLS(CLS_ROWS_PER_KIND + 8 + vc), 0);
        end
      endcase
      dllp_on[SIDE_A] = 1'b1;
      repeat (800) @(posedge clk);
    end
    stop_and_drain();
    check_counters();
    check_dllp_conservation();
    expect_counter(SIDE_A, CNT_DLLP_TX_UNCLASSIFIED, dllp_rejected[SIDE_A]);
    expect_counter_above(SIDE_A, CNT_DLLP_TX_UNCLASSIFIED, 0);
    expect_counter(SIDE_B, CNT_DLLP_RX_UNCLASSIFIED, 0);
  endtask

  // dcls_meet

  // Forces one DLLP of type OTHER_CODE onto A's adapter inputs, with an APB write
  // of row_word to PTM_DCLS(12) whose access phase is the classification cycle (lead 0) or the
  // cycle before it (lead 1). Inputs change at the falling edge, away from the sampling edge.
  logic [DLLP_W-1:0] meet_beat;

  task automatic dllp_meets_row_write(input logic [31:0] value, input int unsigned row_word,
                                      input int lead, input bit expect_accept);
    localparam int BEATS = DLLP_BITS / DLLP_W;
    for (int i = -1; i <= BEATS + 1; i++) begin
      @(negedge clk);
      if (i >= 0 && i < BEATS) begin
        meet_beat = value[i*DLLP_W+:DLLP_W];
        force g_side[0].u_adapter.fdi_lp_dllp_valid = 1'b1;
        force g_side[0].u_adapter.fdi_lp_dllp = meet_beat;
        force g_side[0].u_adapter.fdi_lp_dllp_ofc = 1'b0;
      end else begin
        force g_side[0].u_adapter.fdi_lp_dllp_valid = 1'b0;
      end
      if (i == BEATS && expect_accept) begin
        ptm_ref_set_cycle(model[SIDE_A], cycle);
        if (ptm_ref_tx_dllp(model[SIDE_A], 12, value) < 0) tb_error(ptm_ref_message(model[SIDE_A]));
      end
      if (i == BEATS - lead - 1) begin
        psel[SIDE_A] = 1'b1;
        penable[SIDE_A] = 1'b0;
        pwrite[SIDE_A] = 1'b1;
        paddr[SIDE_A] = PTM_DCLS(12);
        pwdata[SIDE_A] = row_word;
        pstrb[SIDE_A] = 4'hF;
      end else if (i == BEATS - lead) begin
        penable[SIDE_A] = 1'b1;
      end else if (i == BEATS - lead + 1) begin
        if (pslverr[SIDE_A] !== 1'b0) tb_error("pslverr on the row write");
        psel[SIDE_A] = 1'b0;
        penable[SIDE_A] = 1'b0;
      end
    end
    @(negedge clk);
    release g_side[0].u_adapter.fdi_lp_dllp_valid;
    release g_side[0].u_adapter.fdi_lp_dllp;
    release g_side[0].u_adapter.fdi_lp_dllp_ofc;
  endtask

  // An APB write to a row in the cycle a DLLP is classified must leave that DLLP to the old row,
  // and a write one cycle earlier must not.
  task automatic test_dcls_meet();
    int unsigned valid_row = PTM_DCLS_ROW(OTHER_CODE, 8'hFF, 12, 0);
    int unsigned unclassified;
    longint delivered_before;
    bit accepted;
    bring_up();
    dllp_on = '{1'b0, 1'b0};
    flit_gap_pct = '{50, 50};
    send(-1, -1);
    repeat (300) @(posedge clk);

    for (int step = 0; step < 4; step++) begin
      int lead = step / 2;
      bit to_valid = step % 2 == 1;
      read_counter(SIDE_A, CNT_DLLP_TX_UNCLASSIFIED, unclassified);
      delivered_before = stat(SIDE_A, STAT_DLLP_DELIVERED);

      // lead 0 keeps the old row, lead 1 takes the new one
      accepted = lead == 0 ? !to_valid : to_valid;
      if (accepted) ptm_ref_set_row(model[SIDE_A], 12, valid_row);
      $display("cycle %0d: row 12 made %s with the write %s the classification", cycle,
               to_valid ? "valid" : "invalid", lead == 0 ? "in the cycle of" : "one cycle before");
      dllp_meets_row_write({1'b0, 23'(24'h5A0 + step), OTHER_CODE}, to_valid ? valid_row : 0,
                           lead, accepted);
      repeat (rtt + 100) @(posedge clk);
      ptm_ref_set_row(model[SIDE_A], 12, to_valid ? valid_row : 0);

      expect_read(SIDE_A, PTM_DCLS(12), to_valid ? valid_row : 0);
      expect_read(SIDE_A, PTM_CNT(CNT_DLLP_TX_UNCLASSIFIED), unclassified + (accepted ? 0 : 1));
      if (stat(SIDE_A, STAT_DLLP_DELIVERED) != delivered_before + (accepted ? 1 : 0))
        tb_error($sformatf("%0d DLLPs reached B's fdi_pl_dllp, expected %0d",
                           stat(SIDE_A, STAT_DLLP_DELIVERED) - delivered_before, accepted));
    end
    stop_and_drain();
    check_dllp_conservation();
  endtask

  // seq_gap

  // A CRC-good flit whose SEQ is one ahead looks like a lost flit: counted, logged with its SEQ
  // and the expected one, Nak'd and replayed.
  task automatic test_seq_gap();
    int unsigned log;
    bring_up();
    flit_gap_pct = '{20, 20};
    send(-1, -1);
    repeat (800) @(posedge clk);
    hit_kind[SIDE_A] = HIT_PAYLOAD;
    hit_fault[SIDE_A] = FAULT_SEQ_SKIP;
    hit_count[SIDE_A] = 1;
    wait_hit_made(SIDE_A, 2000, "the sequence gap");
    repeat (1000) @(posedge clk);
    stop_and_drain();
    check_counters();
    check_dllp_conservation();
    expect_counter(SIDE_B, CNT_RX_SEQ_GAP, 1);
    expect_counter(SIDE_B, CNT_RX_NAK_SCHED, 1);
    expect_counter(SIDE_B, CNT_RX_OUT_OF_WINDOW, 0);
    expect_counter(SIDE_A, CNT_REPLAY, 1);
    check_first_error(SIDE_B, ERR_RX_SEQ_GAP, log);
    if (8'(log[15:8] - log[7:0]) != 8'd1)
      tb_error($sformatf("ERR_LOG %08x: SEQ and expected are not one apart", log));
    check_log(SIDE_B, "the sequence gap");
  endtask

  // reset_delivery

  bit watch_reset_delivery;
  bit dllp_second[2];
  logic [1:0] state_previous[2];
  int reset_dllp_starts[2];

  // A DLLP may finish on FDI after the link state enters Reset, but none may start after a full
  // cycle of Reset, when the holds are flushed.
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      automatic bit held_in_reset = rst_n[side] &&
          fdi_pl_state_sts[side] inside {LINK_RESET, LINK_ERROR} &&
          state_previous[side] inside {LINK_RESET, LINK_ERROR};
      if (watch_reset_delivery && held_in_reset && fdi_pl_dllp_valid[side] === 1'b1 &&
          !dllp_second[side]) begin
        reset_dllp_starts[side]++;
        tb_error($sformatf("%s: a DLLP started on fdi_pl_dllp in link state Reset",
                           side_name(side)));
      end
      state_previous[side] = fdi_pl_state_sts[side];
      dllp_second[side] = DLLP_W == 16 && fdi_pl_dllp_valid[side] === 1'b1 && !dllp_second[side];
    end
  end

  // Link Resets of every cause under full traffic both ways.
  task automatic test_reset_delivery();
    ptm_rng rng = new(longint'(seed) * 43 + 29);
    bring_up();
    send(-1, -1);
    watch_reset_delivery = 1'b1;
    watch_reset_start = '{1'b1, 1'b1};
    for (int round = 0; round < 8; round++) begin
      int side = round % 2;
      repeat (300 + rng.below(300)) @(posedge clk);
      case (round / 2)
        0: begin
          $display("cycle %0d: LinkError", cycle);
          force_link_error = 1'b1;
          wait_link_state(LINK_RESET, 200);
        end
        1: begin
          $display("cycle %0d: link enable of %s cleared", cycle, side_name(side));
          apb_write(REG_CTRL, 0, side);
          wait_link_state(LINK_RESET, 200);
          apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, side);
        end
        default: begin
          $display("cycle %0d: reset of %s", cycle, side_name(side));
          dllp_on = '{1'b0, 1'b0};
          rst_n[side] <= 1'b0;
          repeat (5 + rng.below(10)) @(posedge clk);
          rst_n[side] <= 1'b1;
          @(posedge clk);
          configure(side, 1'b0);
          dllp_on = '{1'b1, 1'b1};
        end
      endcase
      wait_link_up();
    end
    repeat (500) @(posedge clk);
    watch_reset_delivery = 1'b0;
    watch_reset_start = '{1'b0, 1'b0};
    stop_and_drain();
    $display("deliveries started in Reset of flits decided before it: A %0d, B %0d",
             reset_starts_decided[SIDE_A], reset_starts_decided[SIDE_B]);
    $display("deliveries started in Reset against the rule: A %0d, B %0d",
             reset_starts_refused[SIDE_A], reset_starts_refused[SIDE_B]);
    $display("DLLPs started after a full cycle of Reset: A %0d, B %0d", reset_dllp_starts[SIDE_A],
             reset_dllp_starts[SIDE_B]);
    if (phy_session != 9) tb_error($sformatf("%0d link sessions, expected nine", phy_session));
  endtask

  // crc_log

  // The first CRC-bad flit B takes on RDI once armed, with its SEQ as it arrived
  bit crc_watch;
  bit crc_in_second;
  beat_t crc_in_beat0;
  bit crc_bad_caught;
  logic [7:0] crc_bad_seq;
  longint crc_bad_cycle;

  always @(posedge clk) begin
    if (fdi_pl_state_sts[SIDE_B] != LINK_ACTIVE) crc_in_second = 1'b0;
    else if (rdi_pl_valid[SIDE_B] === 1'b1) begin
      if (!crc_in_second) crc_in_beat0 = rdi_pl_data[SIDE_B];
      else if (crc_watch && !crc_bad_caught &&
               ptm_ref_crc_ok({rdi_pl_data[SIDE_B], crc_in_beat0}) == 0) begin
        crc_bad_caught = 1'b1;
        crc_bad_seq = crc_in_beat0[8*SEQ_BYTE+:8];
        crc_bad_cycle = cycle;
      end
      crc_in_second = !crc_in_second;
    end
  end

  // One payload flit from A arrives CRC-bad well into the session. B's ERR_LOG must show class
  // ERR_RX_CRC with the SEQ as received and the expected sequence, which is the number of A's
  // flits delivered so far. B sends less than A so that its own sequence fields differ.
  task automatic test_crc_log();
    ptm_rng rng = new(longint'(seed) * 67 + 23);
    int target = 100 + rng.below(100);
    int waited = 0;
    logic [7:0] expected;
    int unsigned log;

    bring_up();
    flit_gap_pct = '{10, 40};
    send(-1, -1);
    while (stat(SIDE_A, STAT_RX_NEXT) < target && waited++ < 5000) @(posedge clk);
    if (stat(SIDE_A, STAT_RX_NEXT) < target) tb_error("B was slow to take A's first flits");

    apb_write(REG_ERR_STATUS, 32'hF_FFFF, SIDE_B);
    apb_write(REG_ERR_LOG, 0, SIDE_B);
    expect_read(SIDE_B, REG_ERR_LOG, 0);
    crc_watch = 1'b1;
    hit_kind[SIDE_A] = HIT_PAYLOAD;
    hit_fault[SIDE_A] = FAULT_CORRUPT;
    hit_count[SIDE_A] = 1;
    wait_hit_made(SIDE_A, 2000, "the CRC error");
    waited = 0;
    while (!crc_bad_caught && waited++ < rtt + 100) @(posedge clk);
    if (!crc_bad_caught) tb_error("B never took the CRC-bad flit");

    // Flits behind the bad one are go-back-N fill until the replay comes, so once the flits
    // ahead of it have left on FDI the delivered count stands at the expected sequence.
    repeat (10) @(posedge clk);
    expected = 8'(stat(SIDE_A, STAT_RX_NEXT));
    $display("cycle %0d: B took a CRC-bad flit with SEQ %0d, expected sequence %0d",
             crc_bad_cycle, crc_bad_seq, expected);
    repeat (1000) @(posedge clk);
    stop_and_drain();
    check_counters();
    expect_counter(SIDE_B, CNT_RX_CRC_BAD, 1);
    expect_read(SIDE_B, REG_ERR_STATUS, 1 << ERR_RX_CRC);
    apb_read(REG_ERR_LOG, log, SIDE_B);
    $display("B: ERR_LOG %08x", log);
    if (log != {1'b1, 10'h0, 5'(ERR_RX_CRC), crc_bad_seq, expected})
      tb_error($sformatf("B: ERR_LOG %08x, expected class %0d, SEQ %0d and expected sequence %0d",
                         log, ERR_RX_CRC, crc_bad_seq, expected));
    check_log(SIDE_B, "the CRC-bad flit");
  endtask

  // status_replay

  localparam int STATUS_REPLAY_BIT = 6;
  localparam int unsigned STATUS_IDLE = {28'h0, LINK_ACTIVE, LINK_ACTIVE};

  // A corrupted payload flit makes A replay about a round trip of flits at full rate. STATUS
  // bit 6 must show the replay to a read while it runs, and read 0 before and after it.
  task automatic test_status_replay();
    int unsigned status;
    int replays_before;
    int reads = 0;
    int reads_set = 0;
    int early_set = 0;
    longint start;
    longint replay_end = 0;

    bring_up();
    expect_read(SIDE_A, REG_STATUS, STATUS_IDLE);
    send(-1, -1);
    repeat (300) @(posedge clk);

    // traffic without errors
    repeat (100) begin
      apb_read(REG_STATUS, status, SIDE_A);
      if (status[STATUS_REPLAY_BIT]) early_set++;
    end
    if (replays[SIDE_A] != 0) tb_error("A replayed on an error-free link");
    if (early_set != 0) tb_error($sformatf("STATUS showed a replay in %0d of 100 reads before any",
                                           early_set));

    // the replay, polled from the hit until 16 cycles after the model saw its last flit leave
    replays_before = replays[SIDE_A];
    start = cycle;
    hit_kind[SIDE_A] = HIT_PAYLOAD;
    hit_fault[SIDE_A] = FAULT_CORRUPT;
    hit_count[SIDE_A] = 1;
    while (replay_end == 0 || cycle < replay_end + 16) begin
      apb_read(REG_STATUS, status, SIDE_A);
      reads++;
      if (status[STATUS_REPLAY_BIT]) reads_set++;
      if (replay_end == 0 && replays[SIDE_A] > replays_before && stat(SIDE_A, STAT_REPLAYING) == 0)
        replay_end = cycle;
      if (replay_end == 0 && cycle > start + 3000) begin
        tb_error("A did not replay after the CRC error");
        break;
      end
    end
    $display("replay of %0d cycles: STATUS bit 6 set in %0d of %0d reads from the hit on",
             replay_end - replay_started[SIDE_A], reads_set, reads);
    if (reads_set == 0) tb_error("STATUS bit 6 was never seen set during the replay");
    stop_and_drain();
    check_counters();
    expect_read(SIDE_A, REG_STATUS, STATUS_IDLE);
  endtask

  // clean_status

  ptm_cnt_e quiet_counters[] = '{
      CNT_RX_CRC_BAD,
      CNT_RX_SEQ_GAP,
      CNT_RX_OUT_OF_WINDOW,
      CNT_RX_NOP_SEQ_BAD,
      CNT_RX_KIND_RSVD,
      CNT_RX_DUPLICATE,
      CNT_RX_GBN_FILL,
      CNT_RX_NAK_SCHED,
      CNT_RX_NAK_RETRY,
      CNT_RX_PARTIAL_DROP,
      CNT_NAK_RX,
      CNT_NAK_NOOP,
      CNT_NAK_RETIRED,
      CNT_ACK_BAD,
      CNT_REPLAY,
      CNT_TX_FLIT_REPLAY,
      CNT_REPLAY_TIMEOUT,
      CNT_RETRAIN_TX,
      CNT_RETRAIN_RX,
      CNT_DLLP_TX_DROP_NOREPLACE,
      CNT_DLLP_TX_UNCLASSIFIED,
      CNT_DLLP_TX_ZERO,
      CNT_DLLP_TX_OFC_BIT31,
      CNT_DLLP_TX_OFC_CHANGE,
      CNT_DLLP_RX_DROP_NOREPLACE,
      CNT_DLLP_RX_UNCLASSIFIED,
      CNT_DLP_FLAG_ZERO,
      CNT_LO_DLP_MARKER,
      CNT_FDI_MARKER_FLAG_BAD,
      CNT_FDI_WRONG_MODE
  };

  // Random traffic both ways on an error-free link leaves no error class, no log, no irq and
  // no count of anything gone wrong. Plain DLLP types stay out, because their rows forbid
  // replacement and a second one offered while the first waits is a protocol-layer error.
  task automatic test_clean_status(input bit lo);
    ptm_rng rng = new(longint'(seed) * 79 + 31 + lo);
    ber_ppm = 0;
    reset_both();
    apb_write(REG_IRQ_EN, 32'hF_FFFF);
    configure(SIDE_BOTH, lo);
    wait_link_up();
    for (int side = 0; side < 2; side++) begin
      flit_gap_pct[side] = rng.below(30);
      beat_gap_pct[side] = rng.below(20);
      marker_pct[side] = 5 + rng.below(20);
      stall_pct[side] = rng.below(30);
      dllp_gap_pct[side] = rng.below(30);
      ofc_pct[side] = rng.below(60);
      $display("%s: flit gaps %0d%%, beat gaps %0d%%, markers %0d%%, stalls %0d%%, DLLP gaps %0d%%",
               side_name(side), flit_gap_pct[side], beat_gap_pct[side], marker_pct[side],
               stall_pct[side], dllp_gap_pct[side]);
    end
    send(1500, 1500);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();

    for (int side = 0; side < 2; side++) begin
      expect_read(side, REG_ERR_STATUS, 0);
      expect_read(side, REG_ERR_LOG, 0);
      if (irq[side] !== 1'b0) tb_error($sformatf("%s: irq %b on a clean link", side_name(side),
                                                 irq[side]));
      foreach (quiet_counters[i]) expect_counter(side, quiet_counters[i], 0);
      expect_counter_above(side, CNT_MARKER_RX, 0);
      expect_counter_above(side, CNT_DLLP_RX_FWD, 0);
    end
    if (phy_session != 1 || phy_retrains != 0)
      tb_error($sformatf("%0d link sessions and %0d retrains, expected one and none", phy_session,
                         phy_retrains));
  endtask

  // linkup_restart_beat

  // The cycle each end's link state last entered Active, and the beat it took in that cycle
  bit restart_beat[2];
  beat_t restart_data[2];
  longint restart_cycle[2];
  longint restart_delivery[2];
  longint restart_reported[2];
  logic [1:0] restart_previous[2] = '{LINK_RESET, LINK_RESET};
  logic [1:0] restart_sts_previous[2] = '{LINK_RESET, LINK_RESET};

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (rdi_pl_state_sts[side] == LINK_ACTIVE && restart_sts_previous[side] != LINK_ACTIVE)
        restart_reported[side] = cycle;
      restart_sts_previous[side] = rdi_pl_state_sts[side];
      if (fdi_pl_state_sts[side] == LINK_ACTIVE && restart_previous[side] != LINK_ACTIVE) begin
        restart_cycle[side] = cycle;
        restart_beat[side] = rdi_pl_valid[side] === 1'b1;
        restart_data[side] = rdi_pl_data[side];
        restart_delivery[side] = 0;
      end
      if (fdi_pl_valid[side] === 1'b1 && restart_delivery[side] == 0)
        restart_delivery[side] = cycle;
      restart_previous[side] = fdi_pl_state_sts[side];
    end
  end

  // One end hears Active so much later than the other that the early end's first flit waits
  // on the wire, and its beat 0 arrives in the first cycle of the late end's Active. The beat
  // counts as beat 0 there, so flit 0 of the session is delivered at once and nothing is lost.
  task automatic check_restart_beat(input int late, input int unsigned counted[CNT_NUM],
                                    input int good_before, input int delivered_before);
    int early = 1 - late;
    logic [7:0] header = restart_data[late][7:0];
    read_counters();
    $display("%s entered Active at cycle %0d with a beat %s: kind %0d, SEQ %0d; first delivery at %0d",
             side_name(late), restart_cycle[late], restart_beat[late] ? "present" : "absent",
             header[1:0], restart_data[late][8*SEQ_BYTE+:8], restart_delivery[late]);
    if (restart_cycle[late] != restart_reported[late] + 1)
      tb_error($sformatf("%s: link state Active at cycle %0d, the physical layer reported it at %0d",
                         side_name(late), restart_cycle[late], restart_reported[late]));
    if (!restart_beat[late] || header[1:0] != KIND_PAYLOAD ||
        restart_data[late][8*SEQ_BYTE+:8] != 8'd0)
      tb_error($sformatf("%s: no beat 0 of flit 0 in the first Active cycle, case missed",
                         side_name(late)));
    else if (restart_delivery[late] == 0 || restart_delivery[late] > restart_cycle[late] + 7)
      tb_error($sformatf("%s: flit 0 was not delivered within 6 cycles of its beat 0",
                         side_name(late)));
    if (counters[late][CNT_RX_PARTIAL_DROP] != counted[CNT_RX_PARTIAL_DROP] ||
        counters[late][CNT_RX_CRC_BAD] != counted[CNT_RX_CRC_BAD] ||
        counters[late][CNT_RX_NAK_SCHED] != counted[CNT_RX_NAK_SCHED])
      tb_error($sformatf("%s: %0d partial drops, %0d CRC errors, %0d Naks in the session",
                         side_name(late),
                         counters[late][CNT_RX_PARTIAL_DROP] - counted[CNT_RX_PARTIAL_DROP],
                         counters[late][CNT_RX_CRC_BAD] - counted[CNT_RX_CRC_BAD],
                         counters[late][CNT_RX_NAK_SCHED] - counted[CNT_RX_NAK_SCHED]));
    if (counters[late][CNT_RX_FLIT_GOOD] - counted[CNT_RX_FLIT_GOOD] !=
        crc_good_seen[late] - good_before)
      tb_error($sformatf("%s: %0d CRC-good flits counted, %0d taken at the port", side_name(late),
                         counters[late][CNT_RX_FLIT_GOOD] - counted[CNT_RX_FLIT_GOOD],
                         crc_good_seen[late] - good_before));
    if (counters[late][CNT_RX_FLIT_ACCEPT] - counted[CNT_RX_FLIT_ACCEPT] !=
        delivered[late] - delivered_before)
      tb_error($sformatf("%s: %0d flits counted as accepted, %0d delivered", side_name(late),
                         counters[late][CNT_RX_FLIT_ACCEPT] - counted[CNT_RX_FLIT_ACCEPT],
                         delivered[late] - delivered_before));
    for (int side = 0; side < 2; side++) expect_read(side, REG_ERR_STATUS, 0);
    if (delivered[late] - delivered_before < 200 || delivered[early] == 0)
      tb_error("too few flits were delivered in the session");
  endtask

  task automatic restart_session(input int late, input bit first);
    int skew = rtt / 2 + 24;
    int unsigned counted[CNT_NUM];
    int good_before;
    int delivered_before;

    u_link.set_skew(late == SIDE_B ? skew : -skew);
    read_counters();
    counted = counters[late];
    good_before = crc_good_seen[late];
    delivered_before = delivered[late];

    // DLLPs wait for the link, so that the first flit from the early end carries SEQ 0
    dllp_on = '{1'b0, 1'b0};
    flit_gap_pct = '{10, 10};
    send(-1, -1);
    if (first) configure(SIDE_BOTH, 1'b0);
    else apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT);
    wait_link_up(4000 + skew);
    dllp_on = '{1'b1, 1'b1};
    repeat (1500) @(posedge clk);
    stop_and_drain();
    if (first) check_counters();
    check_restart_beat(late, counted, good_before, delivered_before);
  endtask

  // The early end's first flits wait out the skew before their acks can come, so the timers
  // are set above that wait.
  task automatic test_linkup_restart_beat();
    reset_both();
    apb_write(REG_REPLAY_TIMEOUT, 4 * rtt + 200);
    apb_write(REG_NAK_RETRY, 4 * rtt + 100);
    restart_session(SIDE_B, 1'b1);

    // a second session with A late, once every report of the first has drained from the model
    apb_write(REG_CTRL, 0);
    wait_link_state(LINK_RESET, 1000);
    repeat (200) @(posedge clk);
    restart_session(SIDE_A, 1'b0);
    if (phy_session != 2 || phy_retrains != 0)
      tb_error($sformatf("%0d link sessions and %0d retrains, expected two and none", phy_session,
                         phy_retrains));
  endtask

  // crc_seq_byte, crc_ack_byte

  // B's receive decisions on A's flits from the flipped one to its replayed copy, worked out
  // at B's RDI input from the window table
  bit flip_watch;
  logic [7:0] flip_target;
  logic [7:0] flip_expected;
  bit flip_in_second;
  beat_t flip_in_beat0;
  int flip_bad;
  logic [7:0] flip_bad_seq;
  bit flip_pending;
  int flip_fill;
  int flip_duplicates;
  int flip_copies;
  bit flip_nak_second;
  beat_t flip_nak_beat0;
  bit flip_nak_seen;
  logic [7:0] flip_nak_ack;

  always @(posedge clk) begin
    if (fdi_pl_state_sts[SIDE_B] != LINK_ACTIVE) flip_in_second = 1'b0;
    else if (rdi_pl_valid[SIDE_B] === 1'b1) begin
      if (!flip_in_second) flip_in_beat0 = rdi_pl_data[SIDE_B];
      else begin
        automatic flit_t flit = {rdi_pl_data[SIDE_B], flip_in_beat0};
        automatic logic [7:0] seq = flit[8*SEQ_BYTE+:8];
        automatic logic [7:0] distance = seq - flip_expected;
        if (ptm_ref_crc_ok(flit) == 0) begin
          if (flip_watch) begin
            flip_bad++;
            flip_bad_seq = seq;
            flip_pending = 1'b1;
          end
        end else if (flit[1:0] == KIND_PAYLOAD) begin
          if (flip_watch && seq == flip_target) flip_copies++;
          if (distance == 8'd0) begin
            if (flip_watch && flip_bad > 0 && seq == flip_target) flip_watch = 1'b0;
            flip_expected++;
            flip_pending = 1'b0;
          end else if (distance >= 8'd192) flip_duplicates++;
          else if (distance < 8'd64 && flip_pending) flip_fill++;
        end
      end
      flip_in_second = !flip_in_second;
    end


    // the first Nak that reaches A with a good CRC once armed
    if (fdi_pl_state_sts[SIDE_A] != LINK_ACTIVE) flip_nak_second = 1'b0;
    else if (rdi_pl_valid[SIDE_A] === 1'b1) begin
      if (!flip_nak_second) flip_nak_beat0 = rdi_pl_data[SIDE_A];
      else if (flip_watch && !flip_nak_seen && flip_nak_beat0[HDR_NAK_BIT] &&
               ptm_ref_crc_ok({rdi_pl_data[SIDE_A], flip_nak_beat0}) != 0) begin
        flip_nak_seen = 1'b1;
        flip_nak_ack  = flip_nak_beat0[8*ACK_BYTE+:8];
      end
      flip_nak_second = !flip_nak_second;
    end
  end

  // One bit of the SEQ byte (byte 2) or the ACK_SEQ byte (byte 3) of a payload flit from A is
  // flipped on the wire, each of the eight bits in turn in an order drawn from the seed. For
  // each, B must log the CRC error with the SEQ as it arrived and the expected sequence, use
  // nothing else of the flit, Nak once, and take the replayed copy in order.
  task automatic flip_one_bit(input int field_byte, input int bit_index);
    logic [7:0] arrived_seq;
    int unsigned log;
    int waited = 0;

    apb_write(REG_ERR_STATUS, 32'hF_FFFF, SIDE_B);
    apb_write(REG_ERR_LOG, 0, SIDE_B);
    flip_bad = 0;
    flip_copies = 0;
    flip_nak_seen = 1'b0;
    flip_target = 8'(stat(SIDE_A, STAT_WIRE_NEW) + 6);
    arrived_seq = field_byte == SEQ_BYTE ? flip_target ^ 8'(1 << bit_index) : flip_target;
    u_link.flip_seq[SIDE_A] = flip_target;
    u_link.flip_bit[SIDE_A] = 8 * field_byte + bit_index;
    flip_watch = 1'b1;
    while (flip_watch && waited++ < 2000) @(posedge clk);
    if (u_link.flip_bit[SIDE_A] >= 0) tb_error("the flit to corrupt never left A");
    if (flip_watch) tb_error("B never accepted the flit that arrived corrupted");
    flip_watch = 1'b0;
    repeat (100) @(posedge clk);

    apb_read(REG_ERR_LOG, log, SIDE_B);
    $display("bit %0d of byte %0d in SEQ %0d: B took %0d CRC-bad flit with SEQ %0d, then %0d good copy, ERR_LOG %08x, Nak ACK_SEQ %0d",
             bit_index, field_byte, flip_target, flip_bad, flip_bad_seq, flip_copies, log,
             flip_nak_ack);
    if (flip_bad != 1 || flip_bad_seq != arrived_seq)
      tb_error($sformatf("B took %0d CRC-bad flits, the last with SEQ %0d, expected one with %0d",
                         flip_bad, flip_bad_seq, arrived_seq));
    if (flip_copies != 1)
      tb_error($sformatf("%0d CRC-good copies of SEQ %0d reached B, expected the replayed one",
                         flip_copies, flip_target));
    expect_read(SIDE_B, REG_ERR_STATUS, 1 << ERR_RX_CRC);
    if (log != {1'b1, 10'h0, 5'(ERR_RX_CRC), arrived_seq, flip_target})
      tb_error($sformatf("B: ERR_LOG %08x, expected class %0d, SEQ %0d and expected sequence %0d",
                         log, ERR_RX_CRC, arrived_seq, flip_target));
    check_log(SIDE_B, $sformatf("the flipped bit %0d", bit_index));
    if (!flip_nak_seen || flip_nak_ack != flip_target - 8'd1)
      tb_error($sformatf("A's first Nak %s ACK_SEQ %0d, expected %0d",
                         flip_nak_seen ? "carried" : "never came,", flip_nak_ack,
                         flip_target - 8'd1));
  endtask

  task automatic test_crc_byte(input int field_byte);
    ptm_rng rng = new(longint'(seed) * 71 + 19 + field_byte);
    int order[8];
    int bits = 8;

    reset_both();
    apb_write(REG_NAK_RETRY, 1000);
    apb_write(REG_REPLAY_TIMEOUT, 2000);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    flip_expected = 8'd0;
    flip_fill = 0;
    flip_duplicates = 0;
    flit_gap_pct = '{10, 30};
    send(-1, -1);
    repeat (800 + rng.below(400)) @(posedge clk);
    for (int side = 0; side < 2; side++) expect_read(side, REG_ERR_STATUS, 0);

    foreach (order[i]) order[i] = i;
    for (int i = bits - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[i]) flip_one_bit(field_byte, order[i]);
    stop_and_drain();
    check_counters();

    // B: the decisions on the flits behind each bad one
    $display("B discarded %0d flits as go-back-N fill and %0d as duplicates", flip_fill,
             flip_duplicates);
    expect_counter(SIDE_B, CNT_RX_CRC_BAD, bits);
    expect_counter(SIDE_B, CNT_RX_NAK_SCHED, bits);
    expect_counter(SIDE_B, CNT_RX_NAK_RETRY, 0);
    expect_counter(SIDE_B, CNT_RX_GBN_FILL, flip_fill);
    expect_counter(SIDE_B, CNT_RX_DUPLICATE, flip_duplicates);
    expect_counter(SIDE_B, CNT_RX_SEQ_GAP, 0);
    expect_counter(SIDE_B, CNT_RX_OUT_OF_WINDOW, 0);
    expect_counter(SIDE_B, CNT_RX_NOP_SEQ_BAD, 0);
    expect_counter(SIDE_B, CNT_RX_KIND_RSVD, 0);
    expect_counter(SIDE_B, CNT_RX_PARTIAL_DROP, 0);
    expect_counter(SIDE_B, CNT_REPLAY, 0);

    // A: one replay per Nak, nothing else
    expect_counter(SIDE_A, CNT_REPLAY, bits);
    expect_counter(SIDE_A, CNT_NAK_NOOP, 0);
    expect_counter(SIDE_A, CNT_NAK_RETIRED, 0);
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CNT_ACK_BAD, 0);
      expect_counter(side, CNT_REPLAY_TIMEOUT, 0);
      expect_counter(side, CNT_RETRAIN_TX, 0);
      expect_counter(side, CNT_RETRAIN_RX, 0);
    end
    expect_read(SIDE_A, REG_ERR_STATUS, 0);
    if (phy_session != 1 || phy_retrains != 0)
      tb_error($sformatf("%0d link sessions and %0d retrains, expected one and none", phy_session,
                         phy_retrains));
  endtask

  // replay_backpressure, replay_backpressure_macro

  // Every payload flit leaving A's RDI output: a new one leaves its payload CRC (zlib's crc32
  // over the protocol layer's bytes) under its SEQ, and every later copy must match it.
  bit copy_watch;
  bit copy_second;
  beat_t copy_beat0;
  logic [7:0] copy_next;
  int unsigned copy_crc[256];
  int copies_checked;
  int copies_bad;

  function automatic int unsigned payload_crc(flit_t flit);
    flit[4:0] = '0;
    flit[8*SEQ_BYTE+:8] = '0;
    flit[8*ACK_BYTE+:8] = '0;
    flit[8*DLP_BYTE+:64] = '0;
    return ptm_ref_crc(flit, CRC_COVER_BYTES);
  endfunction

  always @(posedge clk) begin
    if (fdi_pl_state_sts[SIDE_A] != LINK_ACTIVE) copy_second = 1'b0;
    else if (rdi_lp_valid[SIDE_A] === 1'b1 && rdi_pl_trdy[SIDE_A] === 1'b1) begin
      if (!copy_second) copy_beat0 = rdi_lp_data[SIDE_A];
      else if (copy_watch && copy_beat0[1:0] == KIND_PAYLOAD) begin
        automatic flit_t flit = {rdi_lp_data[SIDE_A], copy_beat0};
        automatic logic [7:0] seq = flit[8*SEQ_BYTE+:8];
        if (ptm_ref_crc_ok(flit) == 0) begin
          copies_bad++;
          tb_error($sformatf("A sent SEQ %0d with CRC %08x, zlib gives %08x", seq,
                             flit[8*CRC_BYTE+:32], ptm_ref_crc(flit, CRC_COVER_BYTES)));
        end
        if (seq == copy_next) begin
          copy_crc[seq] = payload_crc(flit);
          copy_next++;
        end else begin
          copies_checked++;
          if (payload_crc(flit) != copy_crc[seq]) begin
            copies_bad++;
            tb_error($sformatf("A replayed SEQ %0d with payload CRC %08x, first sent with %08x",
                               seq, payload_crc(flit), copy_crc[seq]));
          end
        end
      end
      copy_second = !copy_second;
    end
  end

  // A's rdi_pl_trdy is held low from the moment a corrupted flit leaves, so A's output buffer
  // is full when B's Nak comes back and the replay waits for room. The stall then lasts 0 to
  // 12 cycles more, so the replay's first read of the retry buffer is used after waits of
  // every length.
  task automatic test_replay_backpressure();
    int rounds = 13;
    int full_at_nak = 0;

    reset_both();
    apb_write(REG_NAK_RETRY, 1000);
    apb_write(REG_REPLAY_TIMEOUT, 2000);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    copy_next = 8'd0;
    copy_watch = 1'b1;
    send(-1, -1);
    repeat (600) @(posedge clk);

    for (int hold = 0; hold < rounds; hold++) begin
      int replays_before = replays[SIDE_A];
      int naks_before = naks_seen[SIDE_A];
      longint stall_start;
      longint nak_cycle;
      longint release_cycle;
      int waited = 0;

      hit_kind[SIDE_A] = HIT_PAYLOAD;
      hit_fault[SIDE_A] = FAULT_CORRUPT;
      hit_count[SIDE_A] = 1;
      wait_hit_made(SIDE_A, 2000, "the CRC error");
      stall_hold[SIDE_A] = 1'b1;
      stall_start = cycle;

      while (naks_seen[SIDE_A] == naks_before && waited++ < 1000) @(posedge clk);
      nak_cycle = cycle;
      if (fdi_lp_valid[SIDE_A] === 1'b1 && fdi_pl_trdy[SIDE_A] === 1'b0 &&
          rdi_lp_valid[SIDE_A] === 1'b1 && rdi_pl_trdy[SIDE_A] === 1'b0)
        full_at_nak++;
      repeat (hold) @(posedge clk);
      stall_hold[SIDE_A] = 1'b0;
      release_cycle = cycle;
      wait_for(COUNT_REPLAYS, SIDE_A, replays_before + 1, 1000, "the replay");
      $display("round %0d: stall from cycle %0d, Nak in at %0d, release at %0d, replay at %0d",
               hold, stall_start, nak_cycle, release_cycle, replay_started[SIDE_A]);
      if (naks_seen[SIDE_A] == naks_before) tb_error("no Nak reached A during the stall");
      if (replay_started[SIDE_A] < release_cycle)
        tb_error("the replay started while rdi_pl_trdy was still low");
      repeat (400) @(posedge clk);
    end
    stop_and_drain();
    check_counters();
    $display("%0d replayed copies checked against their first copy, %0d bad", copies_checked,
             copies_bad);
    if (full_at_nak != rounds)
      tb_error($sformatf("A's transmit path was full and stalled at the Nak in %0d of %0d rounds",
                         full_at_nak, rounds));
    if (copies_checked < 3 * rounds) tb_error("too few replayed flits were checked");
    expect_counter(SIDE_A, CNT_REPLAY, rounds);
    expect_counter(SIDE_B, CNT_RX_CRC_BAD, rounds);
    expect_counter(SIDE_B, CNT_RX_NAK_SCHED, rounds);
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CNT_REPLAY_TIMEOUT, 0);
      expect_counter(side, CNT_RX_NAK_RETRY, 0);
      expect_counter(side, CNT_ACK_BAD, 0);
    end
    if (phy_session != 1 || phy_retrains != 0)
      tb_error($sformatf("%0d link sessions and %0d retrains, expected one and none", phy_session,
                         phy_retrains));
  endtask

  // first_cycle

  function automatic void offer_in_reset(input bit on);
    g_side[0].u_driver.offer_in_reset = on;
    g_side[1].u_driver.offer_in_reset = on;
  endfunction

  // Reads ID with the access phase in the first cycle of Active, and checks that the FDI beat
  // offered since the link went down transfers in that cycle. The adapter's link state follows
  // rdi_pl_state_sts one cycle late, so the setup phase goes in the cycle the physical layer
  // first reports Active. Inputs change at the falling edge.
  task automatic first_active_cycle(input int side, input string after);
    int waited = 0;
    @(negedge clk);
    while (!(rdi_pl_state_sts[side] == LINK_ACTIVE && fdi_pl_state_sts[side] != LINK_ACTIVE) &&
           waited++ < 20000)
      @(negedge clk);
    psel[side] = 1'b1;
    penable[side] = 1'b0;
    pwrite[side] = 1'b0;
    paddr[side] = REG_ID;
    @(negedge clk);
    penable[side] = 1'b1;
    if (fdi_pl_state_sts[side] != LINK_ACTIVE || state_previous[side] == LINK_ACTIVE)
      tb_error($sformatf("%s: the first Active cycle after %s was missed", side_name(side), after));
    if (pready[side] !== 1'b1 || prdata[side] !== PTM_ID_VALUE)
      tb_error($sformatf("%s: read of ID in the first Active cycle after %s gave %08x, pready %b",
                         side_name(side), after, prdata[side], pready[side]));
    if (fdi_lp_valid[side] !== 1'b1 || fdi_pl_trdy[side] !== 1'b1)
      tb_error($sformatf("%s: no FDI beat transferred in the first Active cycle after %s",
                         side_name(side), after));
    @(negedge clk);
    psel[side] = 1'b0;
    penable[side] = 1'b0;
  endtask

  // An APB access and an FDI transfer in the first cycle of Active after rst_n of A, rst_n of
  // B, link enable cleared, LinkError and Retrain. The ingress buffers are empty each time.
  task automatic test_first_cycle();
    string after[5] = '{"rst_n of A", "rst_n of B", "link enable cleared", "LinkError",
                        "Retrain"};
    bring_up();
    dllp_on = '{1'b0, 1'b0};
    offer_in_reset(1'b1);
    for (int kind = 0; kind < 5; kind++) begin
      int side = kind % 2;
      send(20, 20);
      wait_drained(20000, 1'b0, 200);
      traffic_on = '{1'b0, 1'b0};
      $display("cycle %0d: %s", cycle, after[kind]);
      case (kind)
        0, 1: begin
          rst_n[side] <= 1'b0;
          repeat (8) @(posedge clk);
          rst_n[side] <= 1'b1;
          @(posedge clk);
          configure(side, 1'b0);
        end
        2: begin
          apb_write(REG_CTRL, 0, side);
          wait_link_state(LINK_RESET, 200);
          apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, side);
        end
        3: begin
          force_link_error = 1'b1;
          wait_link_state(LINK_RESET, 200);
        end
        default: begin
          force_retrain = 1'b1;
          wait_link_state(LINK_RETRAIN, 200);
        end
      endcase
      send(1, 1);
      first_active_cycle(side, after[kind]);
      wait_link_up();
    end
    offer_in_reset(1'b0);
    repeat (200) @(posedge clk);
    stop_and_drain();
    if (phy_session != 5 || phy_retrains != 1)
      tb_error($sformatf("%0d link sessions and %0d retrains, expected five and one", phy_session,
                         phy_retrains));
  endtask
