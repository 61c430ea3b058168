// Directed tests at the edges of Retrain, link Reset and rst_n, included inside ptm_tb_top

  // port watchers

  longint state_edges[2][$];
  logic [1:0] state_values[2][$];
  logic [1:0] state_last[2] = '{LINK_RESET, LINK_RESET};
  longint rdi_valid_edge[2] = '{-1, -1};

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (fdi_pl_state_sts[side] !== state_last[side]) begin
        state_edges[side].push_back(cycle);
        state_values[side].push_back(fdi_pl_state_sts[side]);
        state_last[side] = fdi_pl_state_sts[side];
      end
      if (rdi_lp_valid[side] === 1'b1) rdi_valid_edge[side] = cycle;
    end
  end

  // The first edge after a given one whose cycle shows Retrain (down clear) or Reset or
  // LinkError (down set) on fdi_pl_state_sts, -1 if none.
  function automatic longint first_shown(int side, longint after, bit down);
    for (int i = 0; i < state_edges[side].size(); i++) begin
      logic [1:0] value = state_values[side][i];
      if (state_edges[side][i] <= after) continue;
      if (down ? value inside {LINK_RESET, LINK_ERROR} : value == LINK_RETRAIN)
        return state_edges[side][i];
    end
    return -1;
  endfunction

  function automatic void expect_delta(string name, int side, int index,
                                       int unsigned start_counts[CNT_NUM], longint expected);
    ptm_cnt_e counter = ptm_cnt_e'(index);
    longint delta = longint'(counters[side][index]) - longint'(start_counts[index]);
    if (delta != expected)
      tb_error($sformatf("%s: %s: %s rose by %0d, expected %0d", name, side_name(side),
                         counter.name(), delta, expected));
  endfunction

  // Called after a falling edge, so that the driver starts the DLLP at the next rising one.
  function automatic void offer_value(int side, logic [31:0] value);
    directed_dllp[side] = value;
    directed_dllp_pending[side] = 1'b1;
  endfunction

  // retrain_commit

  localparam logic [7:0] COMMIT_CODE = 8'hA0;
  localparam int COMMIT_SLOT = 2;

  // The flit that takes the first DLLP A sends after the Retrain must carry the given value, and
  // no other flit from index wired on may carry a DLLP.
  function automatic void expect_dllp_after_retrain(string name, int wired, logic [31:0] value);
    int carried = 0;
    if (wire_dlp[SIDE_A].size() <= wired) begin
      tb_error($sformatf("%s: A sent no flit after the Retrain", name));
      return;
    end
    if (wire_dlp[SIDE_A][wired] != {1'b0, value})
      tb_error($sformatf("%s: A's first flit after the Retrain carries DLP %08x flag %0d, %s %08x",
                         name, wire_dlp[SIDE_A][wired][31:0], wire_dlp[SIDE_A][wired][32],
                         "expected", value));
    for (int i = wired; i < wire_dlp[SIDE_A].size(); i++)
      if (wire_dlp[SIDE_A][i] != '0) carried++;
    if (carried != 1)
      tb_error($sformatf("%s: %0d of A's flits carried a DLLP, expected one", name, carried));
  endfunction

  // A DLLP for the slot arrives at an idle A. Its NOP flit starts at L + 2 and would commit at
  // L + 5, L being the edge that samples its last beat. The link model takes force_retrain at
  // L + 3 and A hears Retrain two edges later, so A's link state leaves Active at L + 5.
  task automatic leave_active_at_load(input string name, input logic [31:0] value,
                                      output longint last_edge);
    int count = dllp_last_edge[SIDE_A].size();
    longint requested;
    @(posedge clk);
    requested = cycle + 1;
    @(negedge clk);
    offer_value(SIDE_A, value);
    repeat (5) @(negedge clk);
    force_retrain = 1'b1;
    if (dllp_last_edge[SIDE_A].size() != count + 1) begin
      tb_error($sformatf("%s: the DLLP was not taken on fdi_lp_dllp", name));
      last_edge = 0;
      return;
    end
    last_edge = dllp_last_edge[SIDE_A][$];
    if (last_edge != requested + 2)
      tb_error($sformatf("%s: last beat of the DLLP at edge %0d, expected %0d", name, last_edge,
                         requested + 2));
    wait_link_state(LINK_RETRAIN, 100);
    @(posedge clk);
    expect_edge($sformatf("%s: first cycle of Retrain on A's fdi_pl_state_sts", name),
                first_shown(SIDE_A, last_edge, 1'b0), last_edge + 6);
    if (rdi_valid_edge[SIDE_A] > last_edge)
      tb_error($sformatf("%s: A drove a flit at edge %0d before it left Active, case missed",
                         name, rdi_valid_edge[SIDE_A]));
  endtask

  // The case of the report: 0x444405A0 waits when the link leaves Active at the edge that would
  // commit its NOP flit, and 0x555505A0 for the same slot comes during the Retrain.
  task automatic commit_replaced_in_retrain();
    string name = "replacement in Retrain";
    logic [31:0] first_value = 32'h4444_05A0;
    logic [31:0] second_value = 32'h5555_05A0;
    int unsigned before_a[CNT_NUM];
    int unsigned before_b[CNT_NUM];
    int wired;
    longint last_edge;

    read_counters();
    before_a = counters[SIDE_A];
    before_b = counters[SIDE_B];
    wired = wire_dlp[SIDE_A].size();
    leave_active_at_load(name, first_value, last_edge);

    repeat (5) @(posedge clk);
    @(negedge clk);
    offer_value(SIDE_A, second_value);
    repeat (4) @(posedge clk);
    if (fdi_pl_state_sts[SIDE_A] != LINK_RETRAIN)
      tb_error($sformatf("%s: the second DLLP was not accepted in Retrain", name));
    wait_link_up();
    repeat (200) @(posedge clk);

    expect_dllp_after_retrain(name, wired, second_value);
    for (int i = wired; i < wire_dlp[SIDE_A].size(); i++)
      if (wire_dlp[SIDE_A][i][31:0] == first_value)
        tb_error($sformatf("%s: A sent the replaced value %08x", name, first_value));
    read_counters();
    expect_delta(name, SIDE_A, CNT_DLLP_TX_IN, before_a, 2);
    expect_delta(name, SIDE_A, CNT_DLLP_TX_REPLACED, before_a, 1);
    expect_delta(name, SIDE_A, CNT_DLLP_TX_SENT, before_a, 1);
    expect_delta(name, SIDE_B, CNT_DLLP_RX_FWD, before_b, 1);
  endtask

  // A NOP flit for an owed ack would commit at the edge the link leaves Active, with no DLLP
  // waiting. A DLLP offered during the Retrain must ride that flit when it leaves.
  task automatic commit_ack_nop_in_retrain();
    string name = "ack NOP flit in Retrain";
    int delay = 40;
    logic [31:0] value = 32'h6666_05A0;
    int unsigned start_counts[CNT_NUM];
    int wired;
    int waited = 0;
    longint arrival_before = payload_arrival[SIDE_A];
    longint arrival;
    longint leave;

    apb_write(REG_ACK_DELAY, delay, SIDE_A);
    read_counters();
    start_counts = counters[SIDE_A];
    wired = wire_dlp[SIDE_A].size();
    send(0, 1);
    while (payload_arrival[SIDE_A] == arrival_before && waited++ < 1000) @(posedge clk);
    arrival = payload_arrival[SIDE_A];

    // the ack's NOP flit commits at E + ACK_DELAY + 6, and A hears Retrain two edges after the
    // link model takes it
    leave = arrival + delay + 6;
    while (cycle < leave - 3) @(posedge clk);
    @(negedge clk);
    force_retrain = 1'b1;
    wait_link_state(LINK_RETRAIN, 100);
    @(posedge clk);
    expect_edge($sformatf("%s: first cycle of Retrain on A's fdi_pl_state_sts", name),
                first_shown(SIDE_A, arrival, 1'b0), leave + 1);
    if (rdi_valid_edge[SIDE_A] > arrival)
      tb_error($sformatf("%s: A drove a flit at edge %0d before it left Active, case missed",
                         name, rdi_valid_edge[SIDE_A]));

    repeat (5) @(posedge clk);
    @(negedge clk);
    offer_value(SIDE_A, value);
    repeat (4) @(posedge clk);
    if (fdi_pl_state_sts[SIDE_A] != LINK_RETRAIN)
      tb_error($sformatf("%s: the DLLP was not accepted in Retrain", name));
    wait_link_up();
    repeat (300) @(posedge clk);

    expect_dllp_after_retrain(name, wired, value);
    read_counters();
    expect_delta(name, SIDE_A, CNT_DLLP_TX_IN, start_counts, 1);
    expect_delta(name, SIDE_A, CNT_DLLP_TX_REPLACED, start_counts, 0);
    expect_delta(name, SIDE_A, CNT_DLLP_TX_SENT, start_counts, 1);
    apb_write(REG_ACK_DELAY, ACK_DELAY_RESET, SIDE_A);
  endtask

  // With REFRESH 5 the DLLP that is still waiting in Retrain raises fdi_pl_nio_req at L + 6,
  // and the pick after the Retrain takes it low.
  task automatic refresh_in_retrain();
    string name = "refresh in Retrain";
    logic [31:0] value = 32'h7777_05A0;
    int unsigned start_counts[CNT_NUM];
    int wired;
    longint last_edge;

    apb_write(REG_REFRESH, 5, SIDE_A);
    read_counters();
    start_counts = counters[SIDE_A];
    wired = wire_dlp[SIDE_A].size();
    leave_active_at_load(name, value, last_edge);
    wait_link_up();
    repeat (200) @(posedge clk);

    expect_dllp_after_retrain(name, wired, value);
    expect_edge($sformatf("%s: fdi_pl_nio_req rises", name), first_after(nio_rise[SIDE_A],
                                                                         last_edge), last_edge + 6);
    expect_edge($sformatf("%s: fdi_pl_nio_req falls at the pick", name),
                first_after(nio_fall[SIDE_A], last_edge), commit_of_dllp(SIDE_A, value));
    read_counters();
    expect_delta(name, SIDE_A, CNT_NIO_REQ, start_counts, 1);
    expect_delta(name, SIDE_A, CNT_DLLP_TX_SENT, start_counts, 1);
    apb_write(REG_REFRESH, REFRESH_RESET, SIDE_A);
  endtask

  // Only one row is valid: byte 0 0xA0 to slot 2 with replacement. Both state reports reach the
  // ends after two cycles, which the edge arithmetic above relies on.
  task automatic test_retrain_commit();
    reset_both();
    u_link.set_skew(0);
    retrain_cycles = 30;
    apb_write(PTM_DCLS(0), PTM_DCLS_ROW(COMMIT_CODE, 8'hFF, COMMIT_SLOT, 1));
    apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT);
    wait_link_up();
    dllp_on = '{1'b0, 1'b0};
    repeat (300) @(posedge clk);

    commit_replaced_in_retrain();
    quiet_link(300);
    commit_ack_nop_in_retrain();
    quiet_link(300);
    refresh_in_retrain();
    quiet_link(300);

    send(50, 50);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    if (phy_session != 1 || phy_retrains != 3)
      tb_error($sformatf("%0d link sessions and %0d retrains, expected one and three",
                         phy_session, phy_retrains));
  endtask

  // reset_at_decision, reset_after_decision

  typedef enum int {
    CUT_PHY_RESET,
    CUT_LINK_ERROR,
    CUT_LINK_ENABLE
  } cut_e;

  // A sends one payload flit with B's expected SEQ, and the channel rewrites it with the given
  // fault (FAULT_CORRUPT leaves it untouched). With E the edge that samples its beat 1 at B, B's
  // link state enters Reset at E + entry and fdi_pl_state_sts first shows it in the cycle that
  // ends at E + entry + 1. The link model acts two edges before B hears it, and a CTRL write acts
  // one edge after its access phase.
  task automatic cut_round(input string name, input cut_e way, input int entry,
                           input fault_e fault, output int unsigned start_counts[CNT_NUM],
                           output int delivered_change);
    int delivered_before = delivered[SIDE_B];
    int waited = 0;
    longint beat1;

    apb_write(REG_ERR_STATUS, 32'hF_FFFF, SIDE_B);
    apb_write(REG_ERR_LOG, 0, SIDE_B);
    read_counters();
    start_counts = counters[SIDE_B];
    if (fault != FAULT_CORRUPT) begin
      hit_kind[SIDE_A] = HIT_PAYLOAD;
      hit_fault[SIDE_A] = fault;
      hit_count[SIDE_A] = 1;
    end
    send(1, 0);

    // beat 0 at B's RDI input
    @(posedge clk);
    while (rdi_pl_valid[SIDE_B] !== 1'b1 && waited++ < 2000) @(posedge clk);
    beat1 = cycle + 1;
    repeat (entry - 2) @(posedge clk);
    @(negedge clk);
    case (way)
      CUT_PHY_RESET: force_phy_reset = 1'b1;
      CUT_LINK_ERROR: force_link_error = 1'b1;
      default: begin
        psel[SIDE_B] = 1'b1;
        penable[SIDE_B] = 1'b0;
        pwrite[SIDE_B] = 1'b1;
        paddr[SIDE_B] = REG_CTRL;
        pwdata[SIDE_B] = 0;
        pstrb[SIDE_B] = 4'hF;
        @(negedge clk);
        penable[SIDE_B] = 1'b1;
        @(negedge clk);
        if (pslverr[SIDE_B] !== 1'b0) tb_error($sformatf("%s: pslverr on the CTRL write", name));
        psel[SIDE_B] = 1'b0;
        penable[SIDE_B] = 1'b0;
      end
    endcase

    wait_link_state(LINK_RESET, 200);
    if (way == CUT_LINK_ENABLE) apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, SIDE_B);
    wait_link_up();
    repeat (300) @(posedge clk);

    if (payload_arrival[SIDE_B] != beat1 || hit_count[SIDE_A] != 0)
      tb_error($sformatf("%s: A's flit had beat 1 at B at edge %0d, expected %0d, case missed",
                         name, payload_arrival[SIDE_B], beat1));
    expect_edge($sformatf("%s: first cycle of Reset on B's fdi_pl_state_sts", name),
                first_shown(SIDE_B, beat1, 1'b1), beat1 + entry + 1);
    read_counters();
    delivered_change = delivered[SIDE_B] - delivered_before;
    if (delivered_change != 1)
      tb_error($sformatf("%s: B delivered %0d flits on FDI, expected one", name,
                         delivered_change));
  endtask

  // Link state entering Reset at the decision edge: the flit is decided normally.
  task automatic cut_at_decision(input string name, input cut_e way, input bit nak);
    int unsigned start_counts[CNT_NUM];
    int unsigned status;
    int delivered_change;
    cut_round(name, way, 2, nak ? FAULT_NAK_SET : FAULT_CORRUPT, start_counts, delivered_change);
    expect_delta(name, SIDE_B, CNT_RX_FLIT_GOOD, start_counts, 1);
    expect_delta(name, SIDE_B, CNT_RX_FLIT_ACCEPT, start_counts, 1);
    expect_delta(name, SIDE_B, CNT_NAK_RX, start_counts, nak ? 1 : 0);
    expect_delta(name, SIDE_B, CNT_RX_PARTIAL_DROP, start_counts, 0);
    apb_read(REG_ERR_STATUS, status, SIDE_B);
    if (status != 0) tb_error($sformatf("%s: B's ERR_STATUS %08x, expected 0", name, status));
  endtask

  task automatic test_reset_at_decision();
    reset_both();
    u_link.set_skew(0);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    dllp_on = '{1'b0, 1'b0};
    repeat (300) @(posedge clk);

    cut_at_decision("Reset reported", CUT_PHY_RESET, 1'b0);
    cut_at_decision("Reset reported, Nak flit", CUT_PHY_RESET, 1'b1);
    cut_at_decision("LinkError reported, Nak flit", CUT_LINK_ERROR, 1'b1);
    cut_at_decision("link enable cleared, Nak flit", CUT_LINK_ENABLE, 1'b1);

    send(50, 50);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    if (phy_session != 5) tb_error($sformatf("%0d link sessions, expected five", phy_session));
  endtask

  // Link state entering Reset one or two edges after the decision: the bad DLP is still counted.
  task automatic cut_after_decision(input string name, input int after, input fault_e fault,
                                    input int counter, input int error_class);
    int unsigned start_counts[CNT_NUM];
    int unsigned status;
    int unsigned log;
    int delivered_change;
    cut_round(name, CUT_PHY_RESET, 2 + after, fault, start_counts, delivered_change);
    expect_delta(name, SIDE_B, CNT_RX_FLIT_ACCEPT, start_counts, 1);
    expect_delta(name, SIDE_B, counter, start_counts, 1);
    apb_read(REG_ERR_STATUS, status, SIDE_B);
    apb_read(REG_ERR_LOG, log, SIDE_B);
    if (status != 1 << error_class)
      tb_error($sformatf("%s: B's ERR_STATUS %08x, expected %08x", name, status,
                         1 << error_class));
    if (log != (32'h8000_0000 | error_class << 16))
      tb_error($sformatf("%s: B's ERR_LOG %08x, expected %08x", name, log,
                         32'h8000_0000 | error_class << 16));
  endtask

  task automatic test_reset_after_decision();
    reset_both();
    u_link.set_skew(0);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    dllp_on = '{1'b0, 1'b0};
    repeat (300) @(posedge clk);

    cut_after_decision("flag over zero DLP, Reset at D + 1", 1, FAULT_FLAG_ZERO,
                       CNT_DLP_FLAG_ZERO, ERR_DLP_FLAG_ZERO);
    cut_after_decision("unclassified DLLP, Reset at D + 1", 1, FAULT_DLP_UNCLASSIFIED,
                       CNT_DLLP_RX_UNCLASSIFIED, ERR_DLLP_RX_UNCLASSIFIED);
    cut_after_decision("unclassified DLLP, Reset at D + 2", 2, FAULT_DLP_UNCLASSIFIED,
                       CNT_DLLP_RX_UNCLASSIFIED, ERR_DLLP_RX_UNCLASSIFIED);

    send(50, 50);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    if (phy_session != 4) tb_error($sformatf("%0d link sessions, expected four", phy_session));
  endtask

  // reset_one_cycle_a, reset_one_cycle_b

  // rst_n of one adapter low for one edge in mid-traffic, with counts, an error bit, a log entry,
  // programmed timers and classification rows in place. The ID read has its setup phase in the
  // reset cycle and its access phase in the first cycle after it.
  task automatic test_reset_one_cycle(input int side);
    int far = 1 - side;
    int unsigned status;
    int unsigned log;
    int unsigned row;
    longint tx_before;
    longint new_before;
    longint replay_before;
    longint nop_before;
    longint accept_before;
    longint good_before;
    longint sent_before;
    longint offered_before;
    longint forwarded_before;

    reset_both();
    apb_write(REG_ACK_DELAY, 20, side);
    apb_write(REG_NAK_RETRY, 300, side);
    apb_write(REG_REPLAY_TIMEOUT, 400, side);
    apb_write(REG_REFRESH, 500, side);
    apb_write(REG_NAK_RUN, 9, side);
    apb_write(REG_IRQ_EN, 1 << ERR_DLLP_TX_UNCLASSIFIED, side);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    flit_gap_pct = '{10, 10};
    send(-1, -1);
    repeat (600) @(posedge clk);
    dllp_bad[side] = 1;
    repeat (400) @(posedge clk);

    // state before the reset
    read_counters();
    apb_read(REG_ERR_STATUS, status, side);
    apb_read(REG_ERR_LOG, log, side);
    apb_read(PTM_DCLS(0), row, side);
    if (status != 1 << ERR_DLLP_TX_UNCLASSIFIED || log != (32'h8000_0000 |
                                                         ERR_DLLP_TX_UNCLASSIFIED << 16))
      tb_error($sformatf("%s: ERR_STATUS %08x and ERR_LOG %08x before the reset", side_name(side),
                         status, log));
    if (counters[side][CNT_RDI_FLIT_OUT] == 0 || counters[side][CNT_RX_FLIT_ACCEPT] == 0 ||
        counters[side][CNT_DLLP_TX_UNCLASSIFIED] != 1 || row == 0 || irq[side] !== 1'b1)
      tb_error($sformatf("%s: counters, row 0 or irq not set up before the reset",
                         side_name(side)));

    @(negedge clk);
    $display("cycle %0d: %s: rst_n low for one cycle", cycle, side_name(side));
    rst_n[side] = 1'b0;
    psel[side] = 1'b1;
    penable[side] = 1'b0;
    pwrite[side] = 1'b0;
    paddr[side] = REG_ID;
    @(negedge clk);
    rst_n[side] = 1'b1;
    penable[side] = 1'b1;
    tx_before = stat(side, STAT_TX_FLITS);
    new_before = stat(side, STAT_WIRE_NEW);
    replay_before = stat(side, STAT_WIRE_REPLAY);
    nop_before = stat(side, STAT_WIRE_NOP);
    accept_before = stat(far, STAT_DELIVERED);
    good_before = crc_good_seen[side];
    sent_before = stat(side, STAT_DLLP_WIRE);
    offered_before = stat(side, STAT_DLLP_OFFERED) + dllp_rejected[side];
    forwarded_before = dllp_checked[side];
    @(posedge clk);
    if (pready[side] !== 1'b1 || pslverr[side] !== 1'b0 || prdata[side] !== PTM_ID_VALUE)
      tb_error($sformatf("%s: read of ID in the first cycle after rst_n gave %08x, pready %b",
                         side_name(side), prdata[side], pready[side]));
    @(negedge clk);
    psel[side] = 1'b0;
    penable[side] = 1'b0;

    // reset values, before link enable is set again
    expect_reset_values(side);
    if (irq[side] !== 1'b0) tb_error($sformatf("%s: irq high after rst_n", side_name(side)));

    // a new session, checked against the model from the reset on
    configure(side, 1'b0);
    wait_link_up();
    repeat (1500) @(posedge clk);
    stop_and_drain();
    expect_counter(side, CNT_FDI_FLIT_IN, stat(side, STAT_TX_FLITS) - tx_before);
    expect_counter(side, CNT_TX_FLIT_NEW, stat(side, STAT_WIRE_NEW) - new_before);
    expect_counter(side, CNT_TX_FLIT_REPLAY, stat(side, STAT_WIRE_REPLAY) - replay_before);
    expect_counter(side, CNT_TX_FLIT_NOP, stat(side, STAT_WIRE_NOP) - nop_before);
    expect_counter(side, CNT_RDI_FLIT_OUT, stat(side, STAT_WIRE_NEW) - new_before +
                   stat(side, STAT_WIRE_REPLAY) - replay_before + stat(side, STAT_WIRE_NOP) -
                   nop_before);
    expect_counter(side, CNT_RX_FLIT_ACCEPT, stat(far, STAT_DELIVERED) - accept_before);
    expect_counter(side, CNT_RX_FLIT_GOOD, crc_good_seen[side] - good_before);
    expect_counter(side, CNT_DLLP_TX_SENT, stat(side, STAT_DLLP_WIRE) - sent_before);
    expect_counter(side, CNT_DLLP_TX_IN, stat(side, STAT_DLLP_OFFERED) + dllp_rejected[side] -
                   offered_before);
    expect_counter(side, CNT_DLLP_RX_FWD, dllp_checked[side] - forwarded_before);
    expect_counter(side, CNT_DLLP_TX_UNCLASSIFIED, 0);
    expect_read(side, REG_ERR_STATUS, 0);
    expect_read(side, REG_ERR_LOG, 0);
    if (phy_session != 2) tb_error($sformatf("%0d link sessions, expected two", phy_session));
  endtask
