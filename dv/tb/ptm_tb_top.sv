// Two adapters looped through the RDI channel model, with the top-level tests
module ptm_tb_top
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
#(
    parameter int DLLP_W = 16
);

  logic clk = 1'b0;
  logic rst_n[2] = '{1'b0, 1'b0};

  always #1 clk = !clk;
  always @(negedge clk) cycle++;

  // adapter ports
  logic fdi_lp_valid[2];
  beat_t fdi_lp_data[2];
  logic fdi_pl_trdy[2];
  logic fdi_lp_dllp_valid[2];
  logic [DLLP_W-1:0] fdi_lp_dllp[2];
  logic fdi_lp_dllp_ofc[2];
  logic fdi_pl_nio_req[2];
  logic fdi_pl_valid[2];
  beat_t fdi_pl_data[2];
  logic fdi_pl_dllp_valid[2];
  logic [DLLP_W-1:0] fdi_pl_dllp[2];
  logic fdi_pl_dllp_ofc[2];
  logic [1:0] fdi_pl_state_sts[2];
  logic rdi_lp_valid[2];
  beat_t rdi_lp_data[2];
  logic rdi_pl_trdy[2];
  logic rdi_pl_valid[2];
  beat_t rdi_pl_data[2];
  logic [1:0] rdi_pl_state_sts[2];
  logic [1:0] rdi_lp_state_req[2];
  logic psel[2] = '{1'b0, 1'b0};
  logic penable[2] = '{1'b0, 1'b0};
  logic pwrite[2] = '{1'b0, 1'b0};
  logic [11:0] paddr[2] = '{12'h0, 12'h0};
  logic [31:0] pwdata[2] = '{32'h0, 32'h0};
  logic [3:0] pstrb[2] = '{4'hF, 4'hF};
  logic [31:0] prdata[2];
  logic pready[2];
  logic pslverr[2];
  logic irq[2];

  for (genvar side = 0; side < 2; side++) begin : g_side
`ifdef PTM_NETLIST
    // the synthesized netlist is built at DLLP_W 16 and has no parameters
    ptm_adapter u_adapter (
`else
    ptm_adapter #(
        .DLLP_W(DLLP_W)
    ) u_adapter (
`endif
        .clk              (clk),
        .rst_n            (rst_n[side]),
        .fdi_lp_valid     (fdi_lp_valid[side]),
        .fdi_lp_data      (fdi_lp_data[side]),
        .fdi_pl_trdy      (fdi_pl_trdy[side]),
        .fdi_lp_dllp_valid(fdi_lp_dllp_valid[side]),
        .fdi_lp_dllp      (fdi_lp_dllp[side]),
        .fdi_lp_dllp_ofc  (fdi_lp_dllp_ofc[side]),
        .fdi_pl_nio_req   (fdi_pl_nio_req[side]),
        .fdi_pl_valid     (fdi_pl_valid[side]),
        .fdi_pl_data      (fdi_pl_data[side]),
        .fdi_pl_dllp_valid(fdi_pl_dllp_valid[side]),
        .fdi_pl_dllp      (fdi_pl_dllp[side]),
        .fdi_pl_dllp_ofc  (fdi_pl_dllp_ofc[side]),
        .fdi_pl_state_sts (fdi_pl_state_sts[side]),
        .rdi_lp_valid     (rdi_lp_valid[side]),
        .rdi_lp_data      (rdi_lp_data[side]),
        .rdi_pl_trdy      (rdi_pl_trdy[side]),
        .rdi_pl_valid     (rdi_pl_valid[side]),
        .rdi_pl_data      (rdi_pl_data[side]),
        .rdi_pl_state_sts (rdi_pl_state_sts[side]),
        .rdi_lp_state_req (rdi_lp_state_req[side]),
        .psel             (psel[side]),
        .penable          (penable[side]),
        .pwrite           (pwrite[side]),
        .paddr            (paddr[side]),
        .pwdata           (pwdata[side]),
        .pstrb            (pstrb[side]),
        .prdata           (prdata[side]),
        .pready           (pready[side]),
        .pslverr          (pslverr[side]),
        .irq              (irq[side])
    );

    ptm_tb_fdi_driver #(
        .SIDE  (side),
        .DLLP_W(DLLP_W)
    ) u_driver (
        .clk          (clk),
        .rst_n        (rst_n[side]),
        .state        (fdi_pl_state_sts[side]),
        .lp_valid     (fdi_lp_valid[side]),
        .lp_data      (fdi_lp_data[side]),
        .pl_trdy      (fdi_pl_trdy[side]),
        .lp_dllp_valid(fdi_lp_dllp_valid[side]),
        .lp_dllp      (fdi_lp_dllp[side]),
        .lp_dllp_ofc  (fdi_lp_dllp_ofc[side]),
        .pl_nio_req   (fdi_pl_nio_req[side])
    );

    ptm_tb_monitor #(
        .SIDE  (side),
        .DLLP_W(DLLP_W)
    ) u_monitor (
        .clk              (clk),
        .rst_n            (rst_n[side]),
        .state            (fdi_pl_state_sts[side]),
        .lp_dllp_valid    (u_adapter.fdi_lp_dllp_valid),
        .lp_dllp          (u_adapter.fdi_lp_dllp),
        .lp_dllp_ofc      (u_adapter.fdi_lp_dllp_ofc),
        .rdi_lp_valid     (rdi_lp_valid[side]),
        .rdi_lp_data      (rdi_lp_data[side]),
        .rdi_pl_trdy      (rdi_pl_trdy[side]),
        .rdi_pl_valid     (rdi_pl_valid[side]),
        .rdi_pl_data      (rdi_pl_data[side]),
        .fdi_pl_valid     (fdi_pl_valid[side]),
        .fdi_pl_data      (fdi_pl_data[side]),
        .fdi_pl_dllp_valid(fdi_pl_dllp_valid[side]),
        .fdi_pl_dllp      (fdi_pl_dllp[side]),
        .fdi_pl_dllp_ofc  (fdi_pl_dllp_ofc[side])
    );

    // Nothing transfers into an adapter in reset, and from the first edge that samples rst_n
    // low its outputs are quiet.
    bit reset_sampled;
    always @(posedge clk) begin
      if (!rst_n[side] && cycle > 2 && (fdi_pl_trdy[side] !== 1'b0 || pready[side] !== 1'b0))
        tb_error($sformatf("%s: fdi_pl_trdy %b, pready %b in reset", side_name(side),
                           fdi_pl_trdy[side], pready[side]));
      if (reset_sampled && !rst_n[side] &&
          (fdi_pl_valid[side] !== 1'b0 || fdi_pl_dllp_valid[side] !== 1'b0 ||
           rdi_lp_valid[side] !== 1'b0 || fdi_pl_nio_req[side] !== 1'b0 || irq[side] !== 1'b0 ||
           fdi_pl_state_sts[side] !== LINK_RESET || rdi_lp_state_req[side] !== LINK_RESET))
        tb_error($sformatf("%s: outputs not quiet in reset", side_name(side)));
      if (rst_n[side] && fdi_pl_trdy[side] === 1'b1 && fdi_pl_state_sts[side] != LINK_ACTIVE)
        tb_error($sformatf("%s: fdi_pl_trdy high outside Active", side_name(side)));
      reset_sampled = !rst_n[side];
    end
  end

  ptm_tb_link u_link (
      .clk           (clk),
      .a_lp_valid    (rdi_lp_valid[SIDE_A]),
      .a_lp_data     (rdi_lp_data[SIDE_A]),
      .a_pl_trdy     (rdi_pl_trdy[SIDE_A]),
      .a_pl_valid    (rdi_pl_valid[SIDE_A]),
      .a_pl_data     (rdi_pl_data[SIDE_A]),
      .a_pl_state_sts(rdi_pl_state_sts[SIDE_A]),
      .a_lp_state_req(rdi_lp_state_req[SIDE_A]),
      .b_lp_valid    (rdi_lp_valid[SIDE_B]),
      .b_lp_data     (rdi_lp_data[SIDE_B]),
      .b_pl_trdy     (rdi_pl_trdy[SIDE_B]),
      .b_pl_valid    (rdi_pl_valid[SIDE_B]),
      .b_pl_data     (rdi_pl_data[SIDE_B]),
      .b_pl_state_sts(rdi_pl_state_sts[SIDE_B]),
      .b_lp_state_req(rdi_lp_state_req[SIDE_B])
  );

  // APB master, one per adapter

  task automatic apb_access(input int side, input bit write, input int unsigned address,
                            input int unsigned wdata, output int unsigned rdata,
                            output bit error, input bit [3:0] strobe = 4'hF);
    psel[side] <= 1'b1;
    penable[side] <= 1'b0;
    pwrite[side] <= write;
    paddr[side] <= address[11:0];
    pwdata[side] <= wdata;
    pstrb[side] <= strobe;
    @(posedge clk);
    penable[side] <= 1'b1;
    @(posedge clk);
    while (pready[side] !== 1'b1) @(posedge clk);
    rdata = prdata[side];
    error = pslverr[side];
    psel[side] <= 1'b0;
    penable[side] <= 1'b0;
  endtask

  task automatic apb_write(input int unsigned address, input int unsigned data,
                           input int side = SIDE_BOTH);
    int unsigned rdata;
    bit error;
    for (int s = 0; s < 2; s++) begin
      if (side != SIDE_BOTH && side != s) continue;
      apb_access(s, 1'b1, address, data, rdata, error);
      if (error) tb_error($sformatf("%s: pslverr on write to %03x", side_name(s), address));
    end
    if (address >= REG_DCLS_BASE && address < REG_DCLS_BASE + 4 * CLS_ROWS) begin
      int row = (address - REG_DCLS_BASE) / 4;
      if (side == SIDE_BOTH) for (int s = 0; s < 2; s++) ptm_ref_set_row(model[s], row, data);
      else ptm_ref_set_row(model[side], row, data);
    end
    if (address == REG_CTRL) begin
      mode_lo = data[CTRL_MODE_LO_BIT];
      for (int s = 0; s < 2; s++) begin
        if (side == SIDE_BOTH || side == s) mode_programmed[s] = mode_lo;
        ptm_ref_set_mode(model[s], mode_lo);
      end
    end
  endtask

  task automatic apb_read(input int unsigned address, output int unsigned data,
                          input int side = SIDE_A);
    bit error;
    apb_access(side, 1'b0, address, 0, data, error);
    if (error) tb_error($sformatf("%s: pslverr on read of %03x", side_name(side), address));
  endtask

  task automatic read_counter(input int side, input int index, output int unsigned value);
    apb_read(PTM_CNT(index), value, side);
  endtask

  // bring-up

  task automatic configure(input int side, input bit lo, input bit enable = 1'b1);
    for (int kind = 0; kind < 3; kind++) begin
      for (int vc = 0; vc < 4; vc++) begin
        int slot = 4 * kind + vc;
        apb_write(PTM_DCLS(slot), PTM_DCLS_ROW(FC_CODE[kind] | vc, 8'hFF, slot, 1), side);
        apb_write(PTM_DCLS(CLS_ROWS_PER_KIND + slot), PTM_DCLS_ROW(FC_CODE[kind] | vc, 8'hFF,
                                                                    slot, 1), side);
      end
    end
    for (int other = 0; other < 4; other++)
      apb_write(PTM_DCLS(12 + other), PTM_DCLS_ROW(OTHER_CODE + other, 8'hFF, 12 + other, 0),
                side);
    apb_write(REG_CTRL, (int'(lo) << CTRL_MODE_LO_BIT) | (int'(enable) << CTRL_LINK_EN_BIT),
              side);
  endtask

  task automatic wait_link_up(input int timeout = 4000);
    int waited = 0;
    while (!(fdi_pl_state_sts[SIDE_A] == LINK_ACTIVE && fdi_pl_state_sts[SIDE_B] == LINK_ACTIVE))
    begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error("the link did not come up");
        return;
      end
    end
  endtask

  task automatic wait_link_state(input logic [1:0] state, input int timeout = 1000);
    int waited = 0;
    while (!(fdi_pl_state_sts[SIDE_A] == state && fdi_pl_state_sts[SIDE_B] == state)) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("the link did not reach state %0d", state));
        return;
      end
    end
  endtask

  task automatic reset_both();
    rst_n[SIDE_A] <= 1'b0;
    rst_n[SIDE_B] <= 1'b0;
    repeat (6) @(posedge clk);
    rst_n[SIDE_A] <= 1'b1;
    rst_n[SIDE_B] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic bring_up(input bit lo = 1'b0);
    reset_both();
    configure(SIDE_BOTH, lo);
    wait_link_up();
  endtask

  // traffic

  task automatic traffic_defaults();
    for (int side = 0; side < 2; side++) begin
      traffic_on[side] = 1'b0;
      flits_left[side] = 0;
      flit_gap_pct[side] = 0;
      beat_gap_pct[side] = 0;
      marker_pct[side] = 0;
      bad_flags[side] = 0;
      hit_position[side] = 0;
      dllp_on[side] = 1'b1;
      dllp_interval[side] = 2;
      dllp_gap_pct[side] = 0;
      ofc_pct[side] = 25;
      other_dllp_pct[side] = 0;
      dllp_slot_only[side] = -1;
      dllp_bad[side] = 0;
      stall_pct[side] = 0;
      stall_hold[side] = 1'b0;
      stall_after_beat0[side] = 1'b0;
      hit_kind[side] = HIT_NONE;
      hit_count[side] = 0;
      hit_skip[side] = 0;
      blackout[side] = 1'b0;
    end
  endtask

  task automatic send(input int count_a, input int count_b);
    flits_left[SIDE_A] = count_a;
    flits_left[SIDE_B] = count_b;
    traffic_on[SIDE_A] = 1'b1;
    traffic_on[SIDE_B] = 1'b1;
  endtask

  function automatic longint bin(int side, int flits);
    return ptm_ref_latency_bin(model[side], flits);
  endfunction

  function automatic longint stat(int side, int which);
    return ptm_ref_stat(model[side], which);
  endfunction

  function automatic longint pending(int side);
    return ptm_ref_stat(model[side], STAT_PENDING);
  endfunction

  // Waits until both protocol layers have sent their flits and every one has been delivered.
  task automatic wait_drained(input int timeout = 200000, input bit stop_dllps = 1'b1,
                              input int settle = -1);
    int waited = 0;
    while (flits_left[SIDE_A] != 0 || flits_left[SIDE_B] != 0 || pending(SIDE_A) != 0 ||
           pending(SIDE_B) != 0) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("traffic did not drain: %0d and %0d flits to send, %0d and %0d %s",
                           flits_left[SIDE_A], flits_left[SIDE_B], pending(SIDE_A),
                           pending(SIDE_B), "undelivered"));
        return;
      end
    end
    if (stop_dllps) begin
      dllp_on[SIDE_A] = 1'b0;
      dllp_on[SIDE_B] = 1'b0;
    end
    repeat (settle < 0 ? rtt + 400 : settle) @(posedge clk);
  endtask

  // results

  function automatic real rate(int count, longint first, longint last);
    if (count < 2 || last <= first) return 0.0;
    return 2.0 * real'(count - 1) / real'(last - first);
  endfunction

  function automatic real wire_rate(int side);
    return rate(wire_new[side], wire_new_first[side], wire_new_last[side]);
  endfunction

  function automatic real delivery_rate(int side);
    return rate(delivered[side], delivered_first[side], delivered_last[side]);
  endfunction

  bit measurements_printed;
  bit counters_printed;

  task automatic print_measurements();
    measurements_printed = 1'b1;
    for (int side = 0; side < 2; side++) begin
      int far = 1 - side;
      $display("%s to %s: %0d new flits at %.4f flits per two cycles on RDI, %0d delivered at %.4f",
               side_name(side), side_name(far), wire_new[side], wire_rate(side), delivered[far],
               delivery_rate(far));
      if (tx_latency_samples[side] > 0)
        $display("%s to %s: FDI-to-RDI latency %0d to %0d cycles over %0d flits", side_name(side),
                 side_name(far), tx_latency_min[side], tx_latency_max[side],
                 tx_latency_samples[side]);
      if (rx_latency_samples[far] > 0)
        $display("%s to %s: RDI-to-FDI latency %0d to %0d cycles over %0d flits", side_name(side),
                 side_name(far), rx_latency_min[far], rx_latency_max[far], rx_latency_samples[far]);
      $display("%s to %s: Update_FC latency in flits: 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7+:%0d",
               side_name(side), side_name(far), bin(side, 1), bin(side, 2), bin(side, 3),
               bin(side, 4), bin(side, 5), bin(side, 6), bin(side, 7));
      $display("%s to %s: %0d replays (%0d Nak, %0d timeout, %0d retrain)", side_name(side),
               side_name(far), replays[side], replays_nak[side], replays_timeout[side],
               replays_retrain[side]);
      $display("%s to %s: %0d flits corrupted and %0d rewritten by the channel", side_name(side),
               side_name(far), corrupted[side], rewritten[side]);
      $display("%s to %s: model: %0d flits sent, %0d new on RDI, %0d replayed, %0d NOP flits",
               side_name(side), side_name(far), stat(side, STAT_TX_FLITS),
               stat(side, STAT_WIRE_NEW), stat(side, STAT_WIRE_REPLAY), stat(side, STAT_WIRE_NOP));
      $display("%s to %s: model: %0d delivered, DLLPs %0d in, %0d on RDI, %0d arrived, %0d out",
               side_name(side), side_name(far), stat(side, STAT_DELIVERED),
               stat(side, STAT_DLLP_OFFERED), stat(side, STAT_DLLP_WIRE),
               stat(side, STAT_DLLP_ARRIVED), stat(side, STAT_DLLP_DELIVERED));
    end
    $display("link: %0d sessions, %0d retrains", phy_session, phy_retrains);
  endtask

  int unsigned counters[2][CNT_NUM];

  task automatic read_counters();
    for (int side = 0; side < 2; side++)
      for (int index = 0; index < CNT_NUM; index++)
        read_counter(side, index, counters[side][index]);
  endtask

  task automatic print_counters();
    counters_printed = 1'b1;
    read_counters();
    for (int index = 0; index < CNT_NUM; index++) begin
      ptm_cnt_e name = ptm_cnt_e'(index);
      string label = name.name();
      while (label.len() < 28) label = {label, " "};
      if (counters[SIDE_A][index] != 0 || counters[SIDE_B][index] != 0)
        $display("counter %s A %10d  B %10d", label, counters[SIDE_A][index],
                 counters[SIDE_B][index]);
    end
  endtask

  function automatic void expect_counter(int side, int index, longint value);
    ptm_cnt_e name = ptm_cnt_e'(index);
    if (counters[side][index] != value)
      tb_error($sformatf("%s: %s is %0d, the model says %0d", side_name(side), name.name(),
                         counters[side][index], value));
  endfunction

  function automatic void expect_counter_above(int side, int index, longint value);
    ptm_cnt_e name = ptm_cnt_e'(index);
    if (counters[side][index] <= value)
      tb_error($sformatf("%s: %s is %0d, expected more than %0d", side_name(side), name.name(),
                         counters[side][index], value));
  endfunction

  // Counters against the model, for runs in one link session.
  function automatic void check_counters();
    for (int side = 0; side < 2; side++) begin
      int far = 1 - side;
      expect_counter(side, CNT_FDI_FLIT_IN, ptm_ref_stat(model[side], STAT_TX_FLITS));
      expect_counter(side, CNT_TX_FLIT_NEW, ptm_ref_stat(model[side], STAT_WIRE_NEW));
      expect_counter(side, CNT_TX_FLIT_REPLAY, ptm_ref_stat(model[side], STAT_WIRE_REPLAY));
      expect_counter(side, CNT_TX_FLIT_NOP, ptm_ref_stat(model[side], STAT_WIRE_NOP));
      expect_counter(side, CNT_RDI_FLIT_OUT, ptm_ref_stat(model[side], STAT_WIRE_NEW) +
                     ptm_ref_stat(model[side], STAT_WIRE_REPLAY) +
                     ptm_ref_stat(model[side], STAT_WIRE_NOP));
      expect_counter(side, CNT_RX_FLIT_ACCEPT, ptm_ref_stat(model[far], STAT_DELIVERED));
      expect_counter(side, CNT_MARKER_RX, ptm_ref_stat(model[far], STAT_MARKERS_RX));
      expect_counter(side, CNT_DLLP_RX_FWD, dllp_checked[side]);
      expect_counter(side, CNT_DLLP_TX_SENT, ptm_ref_stat(model[side], STAT_DLLP_WIRE));
      expect_counter(side, CNT_DLLP_TX_IN, ptm_ref_stat(model[side], STAT_DLLP_OFFERED) +
                     dllp_rejected[side]);
      expect_counter(side, CNT_FDI_MARKER, ptm_ref_stat(model[side], STAT_MARKERS_TX));
      expect_counter(side, CNT_RX_FLIT_GOOD, crc_good_seen[side]);
      expect_counter(side, CNT_NAK_RX, naks_seen[side]);
      if (counters[side][CNT_REPLAY] < ptm_ref_stat(model[side], STAT_REPLAYS))
        tb_error($sformatf("%s: CNT_REPLAY %0d is below the %0d replays seen", side_name(side),
                           counters[side][CNT_REPLAY], ptm_ref_stat(model[side], STAT_REPLAYS)));
      expect_counter(far, CNT_RX_CRC_BAD, crc_bad_seen[far]);
    end
  endfunction

  // APB writes that the receive-decision model must follow, and the setup cycle of each access
  longint apb_setup_cycle[2];
  int unsigned nak_retry_value[2];

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      automatic chandle rx = model[1-side];
      if (!rst_n[side]) begin
        nak_retry_value[side] = NAK_RETRY_RESET;
        if (model[side] != null) ptm_ref_rows_reset(model[side], cycle);
      end else if (psel[side] && !penable[side]) apb_setup_cycle[side] = cycle;
      else if (psel[side] && penable[side] && pready[side] && pwrite[side] && rx != null) begin
        if (paddr[side] >= REG_DCLS_BASE && paddr[side] < REG_DCLS_BASE + 4 * CLS_ROWS &&
            paddr[side][1:0] == 0)
          ptm_ref_row_write(model[side], (paddr[side] - REG_DCLS_BASE) / 4, pwdata[side],
                            int'(pstrb[side]), cycle);
        if (paddr[side] >= PTM_CNT(0) && paddr[side] < PTM_CNT(CNT_NUM) && paddr[side][1:0] == 0)
          ptm_ref_rx_clear(rx, (paddr[side] - PTM_CNT(0)) / 4, cycle);
        if (paddr[side] == REG_ERR_LOG) ptm_ref_log_write(rx, cycle);
        if (paddr[side] == REG_NAK_RETRY) begin
          for (int lane = 0; lane < 2; lane++)
            if (pstrb[side][lane]) nak_retry_value[side][8*lane+:8] = pwdata[side][8*lane+:8];
          ptm_ref_rx_nak_retry(rx, nak_retry_value[side]);
        end
      end
    end
  end

  // Reads a receive counter until no event lies within the counter lag of the read. The model then
  // gives one value, or a range where flits met a link reset in the receive pipeline.
  task automatic check_rx_counter(input int side, input int which, inout int ranges);
    chandle rx = model[1-side];
    int index = ptm_ref_rx_counter(which);
    ptm_cnt_e name = ptm_cnt_e'(index);
    int unsigned seen;
    longint low;
    longint high;
    for (int attempt = 0; attempt < 8; attempt++) begin
      read_counter(side, index, seen);
      low  = ptm_ref_rx_expected(rx, which, apb_setup_cycle[side], 0);
      high = ptm_ref_rx_expected(rx, which, apb_setup_cycle[side], 1);
      if (ptm_ref_rx_expected(rx, which, apb_setup_cycle[side], 2) == 0) break;
      repeat (40) @(posedge clk);
    end
    counters[side][index] = seen;
    if (high != low) ranges++;
    if (seen < low || seen > high)
      tb_error($sformatf("%s: %s is %0d, the receive model expects %0d%s", side_name(side),
                         name.name(), seen, low, high == low ? "" : $sformatf(" to %0d", high)));
  endtask

  // Every requested Nak leaves in a flit, except one withdrawn when its episode closed first or
  // discarded when the link state entered Reset. The model counts those it can tell from the
  // ports, and the ones it cannot because a loaded transmit path hid the flit's start edge. There
  // the specification still bounds the start edge by the request and the commit point, which
  // bounds the retry edge and leaves the allowance below.
  task automatic check_nak_flits(input int side);
    chandle rx = model[1-side];
    int unsigned scheduled;
    int unsigned retried;
    int unsigned scheduled_again;
    int unsigned retried_again;
    longint first_read;
    bit quiet;
    longint requested;
    longint sent;
    longint withdrawn;
    longint allowance;
    for (int attempt = 0; attempt < 16 && !quiet; attempt++) begin
      read_counter(side, CNT_RX_NAK_SCHED, scheduled);
      first_read = apb_setup_cycle[side];
      read_counter(side, CNT_RX_NAK_RETRY, retried);
      repeat (64) @(posedge clk);
      read_counter(side, CNT_RX_NAK_SCHED, scheduled_again);
      read_counter(side, CNT_RX_NAK_RETRY, retried_again);
      quiet = scheduled == scheduled_again && retried == retried_again &&
          ptm_ref_rx_nak(rx, NAK_LAST_EVENT) < first_read - 32;
    end
    if (!quiet) begin
      tb_error($sformatf("%s: Nak flits still leaving, so they cannot be counted against %s",
                         side_name(side), "CNT_RX_NAK_SCHED + CNT_RX_NAK_RETRY"));
      return;
    end
    requested = longint'(scheduled) + longint'(retried);
    sent = ptm_ref_rx_nak(rx, NAK_WIRE);
    withdrawn = ptm_ref_rx_nak(rx, NAK_WITHDRAWN);
    allowance = ptm_ref_rx_nak(rx, NAK_ALLOWANCE);
    $display("%s: %0d Nak flits on RDI, %0d Naks scheduled and %0d retried, %0d %s, %0d more may be",
             side_name(side), sent, scheduled, retried, withdrawn, "withdrawn or discarded",
             allowance);
    if (sent > requested - withdrawn || sent < requested - withdrawn - allowance)
      tb_error($sformatf("%s: %0d Nak flits left on RDI, CNT_RX_NAK_SCHED %0d + %s %0d, %s %0d %s %0d",
                         side_name(side), sent, scheduled, "CNT_RX_NAK_RETRY", retried,
                         "withdrawn or discarded", withdrawn, "and at most", allowance));
  endtask

  // ERR_LOG against the log model, read again while an entry that may come first is within the
  // lag of the read
  int log_checks;
  int log_set_checks;

  task automatic check_log(input int side, input string what);
    chandle adapter = model[1-side];
    int unsigned log;
    int result = 1;
    for (int attempt = 0; attempt < 8 && result == 1; attempt++) begin
      if (attempt > 0) repeat (24) @(posedge clk);
      apb_read(REG_ERR_LOG, log, side);
      result = ptm_ref_log_check(adapter, log, apb_setup_cycle[side]);
    end
    log_checks++;
    if (result == 2) log_set_checks++;
    $display("%s: ERR_LOG %08x after %s%s", side_name(side), log, what,
             result == 2 ? ", one of a set the model allows" : "");
    if (result == 1) tb_error($sformatf("%s: ERR_LOG never settled after %s", side_name(side), what));
    else if (result < 0) tb_error($sformatf("after %s: %s", what, ptm_ref_message(adapter)));
  endtask

  // Receive decisions of both adapters, every counter exactly
  task automatic check_rx_decisions();
    for (int side = 0; side < 2; side++) begin
      int ranges = 0;
      for (int which = 0; which < RX_DECISIONS; which++) check_rx_counter(side, which, ranges);
      $display("%s: %0d receive-decision counters checked against the model, %0d of them %s",
               side_name(side), RX_DECISIONS, ranges, "against a range");
      check_nak_flits(side);
    end
  endtask

  function automatic void check_dllp_latency(int side);
    int late = ptm_ref_late_dllps(model[side]);
    if (late != 0)
      tb_error($sformatf("%s: %0d DLLPs that found nothing older waiting took more than two flits",
                         side_name(side), late));
  endfunction

  task automatic final_checks(input bit strict_dllp);
    for (int side = 0; side < 2; side++) begin
      if (ptm_ref_final(model[side], int'(strict_dllp)) < 0)
        tb_error(ptm_ref_message(model[side]));
      if (phy_session == 1 && phy_retrains == 0) check_dllp_latency(side);
    end
  endtask


  task automatic finish(input string test);
    if (!measurements_printed) print_measurements();
    if (!counters_printed) print_counters();
    check_rx_decisions();
    if (errors == 0) $display("TEST %s PASSED", test);
    else $fatal(1, "TEST %s FAILED with %0d errors", test, errors);
    $finish;
  endtask

  // tests

  task automatic test_crc_zlib();
    flit_t flit = '0;
    int unsigned crc;
    int mismatches = ptm_ref_crc_selftest(seed);
    if (mismatches != 0)
      tb_error($sformatf("model CRC differs from zlib in %0d cases", mismatches));

    crc = ptm_ref_crc(flit, CRC_COVER_BYTES);
    if (crc != 32'hA663_59F1) tb_error($sformatf("CRC of the all-zero flit body is %08x", crc));
    flit[7:0] = 8'h01;
    flit[8*SEQ_BYTE+:8] = 8'hFF;
    flit[8*ACK_BYTE+:8] = 8'hFF;
    crc = ptm_ref_crc(flit, CRC_COVER_BYTES);
    if (crc != 32'h08F5_1DE3) tb_error($sformatf("CRC of the first NOP flit is %08x", crc));

    bring_up();
    flit_gap_pct = '{20, 20};
    marker_pct = '{10, 10};
    send(300, 300);
    wait_drained();
    final_checks(1'b0);
    for (int side = 0; side < 2; side++)
      if (ptm_ref_stat(model[side], STAT_WIRE_NEW) < 300)
        tb_error($sformatf("%s: only %0d flits were checked on the wire", side_name(side),
                           ptm_ref_stat(model[side], STAT_WIRE_NEW)));
    print_measurements();
  endtask

  task automatic test_smoke();
    int unsigned status;
    bring_up();
    apb_read(REG_STATUS, status, SIDE_A);
    if (status[3:0] != {LINK_ACTIVE, LINK_ACTIVE} || status[6:4] != 0)
      tb_error($sformatf("STATUS %08x with the link up and idle", status));
    flit_gap_pct = '{20, 30};
    beat_gap_pct = '{20, 10};
    marker_pct = '{10, 5};
    other_dllp_pct = '{10, 10};
    send(400, 400);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
  endtask

  task automatic test_throughput();
    bring_up();
    ofc_pct = '{25, 25};
    send(4000, 4000);

    // shift the DLLPs by one cycle against the flits halfway through, to cover both phases
    repeat (4000) @(posedge clk);
    dllp_interval = '{3, 3};
    repeat (3) @(posedge clk);
    dllp_interval = '{2, 2};
    wait_drained();
    final_checks(1'b1);
    print_measurements();
    print_counters();
    check_counters();
    for (int side = 0; side < 2; side++) begin
      if (delivery_rate(side) < 0.98)
        tb_error($sformatf("%s receives %.4f flits per two cycles, the target is 0.98",
                           side_name(side), delivery_rate(side)));
      if (counters[side][CNT_DLLP_TX_DROP_NOREPLACE] != 0 ||
          counters[side][CNT_DLLP_RX_DROP_NOREPLACE] != 0 ||
          counters[side][CNT_DLLP_TX_UNCLASSIFIED] != 0 ||
          counters[side][CNT_DLLP_RX_UNCLASSIFIED] != 0)
        tb_error($sformatf("%s dropped DLLPs", side_name(side)));
      check_dllp_latency(side);
    end
  endtask

  // Runs the same traffic error-free and at the given error rate and compares the goodput.
  task automatic test_replay_storm();
    int flits = 20000;
    int error_rate = ber_ppm;
    real clean[2];
    real noisy[2];

    ber_ppm = 0;
    bring_up();
    marker_pct = '{5, 5};
    send(flits, flits);
    wait_drained();
    for (int side = 0; side < 2; side++) clean[side] = delivery_rate(side);
    final_checks(1'b0);

    // a new link session through link enable, so the second run starts like the first
    apb_write(REG_CTRL, 0);
    wait_link_state(LINK_RESET);
    traffic_defaults();
    clear_measurements();
    traffic_epoch++;
    ber_ppm = error_rate;
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    marker_pct = '{5, 5};
    send(flits, flits);
    wait_drained();
    for (int side = 0; side < 2; side++) noisy[side] = delivery_rate(side);
    final_checks(1'b0);
    print_measurements();
    print_counters();

    for (int side = 0; side < 2; side++) begin
      $display("%s receives %.4f flits per two cycles error-free, %.4f at %0d ppm (%.1f%%)",
               side_name(side), clean[side], noisy[side], error_rate,
               100.0 * noisy[side] / clean[side]);
      if (noisy[side] < 0.85 * clean[side])
        tb_error($sformatf("%s goodput %.4f is below 85%% of %.4f", side_name(side),
                           noisy[side], clean[side]));
    end
  endtask

  task automatic test_latency();
    ptm_rng rng = new(longint'(seed) * 31 + 7);
    bring_up();
    send(300, 300);
    wait_drained(200000, 1'b0);

    // single flits after idle periods, with an ack owed by the sender and few or no DLLPs
    dllp_interval = '{37, 41};
    for (int round = 0; round < 120; round++) begin
      int side = rng.below(2);
      dllp_on = '{round % 2, round % 2};
      flits_left[1-side] = 1;
      repeat (rtt / 2 + 8 + rng.below(30)) @(posedge clk);
      flits_left[side] = 1 + rng.below(3);
      wait_drained(20000, 1'b0, 20 + rng.below(100));
    end
    dllp_on = '{1'b0, 1'b0};
    repeat (rtt + 200) @(posedge clk);
    final_checks(1'b0);
    print_measurements();
    for (int side = 0; side < 2; side++) begin
      if (tx_latency_max[side] > 6)
        tb_error($sformatf("%s: FDI-to-RDI latency reached %0d cycles, the limit is 6",
                           side_name(side), tx_latency_max[side]));
      if (rx_latency_max[side] > 6)
        tb_error($sformatf("%s: RDI-to-FDI latency reached %0d cycles, the limit is 6",
                           side_name(side), rx_latency_max[side]));
      if (replays[side] != 0) tb_error("replays in an error-free latency run");
    end
  endtask

  // A round trip longer than 64 flits last, so the retry buffer runs full.
  task automatic test_window();
    bring_up();
    marker_pct = '{5, 5};
    send(3000, 3000);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
    for (int side = 0; side < 2; side++)
      if (delivery_rate(side) > 0.9)
        tb_error($sformatf("%s receives %.4f flits per two cycles, so the buffer never ran full",
                           side_name(side), delivery_rate(side)));
  endtask

  task automatic test_seq_wrap();
    bring_up();
    flit_gap_pct = '{10, 10};
    marker_pct = '{5, 5};
    if (!ber_given) ber_ppm = 2000;
    send(3000, 3000);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
  endtask

  task automatic test_backpressure();
    bring_up();
    stall_pct = '{30, 50};
    flit_gap_pct = '{10, 20};
    beat_gap_pct = '{20, 20};
    dllp_gap_pct = '{30, 30};
    marker_pct = '{5, 5};
    other_dllp_pct = '{10, 10};
    send(1500, 1500);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
  endtask

  // Resets one adapter in mid-traffic, with an APB access in the first cycle after reset.
  task automatic test_reset(input int side);
    ptm_rng rng = new(longint'(seed) * 57 + side);
    int unsigned id;
    bring_up();
    flit_gap_pct = '{10, 10};
    marker_pct = '{5, 5};
    send(-1, -1);
    repeat (1000 + rng.below(1000)) @(posedge clk);

    $display("cycle %0d: reset of %s", cycle, side_name(side));
    rst_n[side] <= 1'b0;
    repeat (10 + rng.below(10)) @(posedge clk);

    // a read whose access phase waits through the last reset cycles and ends in the first one after
    psel[side] <= 1'b1;
    penable[side] <= 1'b0;
    pwrite[side] <= 1'b0;
    paddr[side] <= REG_ID;
    @(posedge clk);
    penable[side] <= 1'b1;
    repeat (1 + rng.below(2)) @(posedge clk);
    if (pready[side] !== 1'b0) tb_error("pready high in reset");
    if (trace) $display("cycle %0d: rst_n rises after this edge, access phase held", cycle);
    rst_n[side] <= 1'b1;
    @(posedge clk);
    if (pready[side] !== 1'b1 || prdata[side] !== PTM_ID_VALUE)
      tb_error($sformatf("%s: read of ID in the first cycle after reset gave %08x, pready %b",
                         side_name(side), prdata[side], pready[side]));
    psel[side] <= 1'b0;
    penable[side] <= 1'b0;
    @(posedge clk);
    configure(side, mode_lo);
    wait_link_up();
    repeat (1500) @(posedge clk);

    flits_left = '{200, 200};
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    if (phy_session < 2) tb_error("the reset did not start a new link session");
  endtask


  // corner cases

  typedef enum int {
    COUNT_REPLAYS,
    COUNT_TIMEOUT_REPLAYS,
    COUNT_RETRAINS
  } count_e;

  function automatic int count_of(count_e which, int side);
    case (which)
      COUNT_REPLAYS: return replays[side];
      COUNT_TIMEOUT_REPLAYS: return replays_timeout[side];
      default: return phy_retrains;
    endcase
  endfunction

  task automatic wait_for(input count_e which, input int side, input int target,
                          input int timeout, input string what);
    int waited = 0;
    while (count_of(which, side) < target) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("%s did not happen within %0d cycles", what, timeout));
        return;
      end
    end
  endtask

  task automatic stop_and_drain(input bit strict_dllp = 1'b0);
    flits_left = '{0, 0};
    traffic_on = '{1'b0, 1'b0};
    wait_drained();
    final_checks(strict_dllp);
    print_measurements();
    print_counters();
  endtask

  task automatic test_nak_mid_replay();
    bring_up();
    send(-1, -1);
    repeat (600) @(posedge clk);
    hit_kind[SIDE_A] = HIT_PAYLOAD;
    hit_count[SIDE_A] = 1;
    wait_for(COUNT_REPLAYS, SIDE_A, 1, 2000, "the first replay");

    // a replayed flit is hit, and its Nak comes back while the replay still runs
    hit_kind[SIDE_A] = HIT_REPLAY_AT;
    hit_position[SIDE_A] = 2;
    hit_count[SIDE_A] = 1;
    wait_for(COUNT_REPLAYS, SIDE_A, 2, 2000, "the second replay");
    repeat (500) @(posedge clk);
    stop_and_drain();
    check_counters();
    if (naks_in_replay[SIDE_A] == 0) tb_error("no Nak reached A while it was replaying");
  endtask

  task automatic test_lost_nak();
    bring_up();
    send(-1, -1);
    repeat (600) @(posedge clk);
    hit_kind[SIDE_B] = HIT_NAK;
    hit_count[SIDE_B] = 1;
    hit_kind[SIDE_A] = HIT_PAYLOAD;
    hit_count[SIDE_A] = 1;
    wait_for(COUNT_REPLAYS, SIDE_A, 1, 3000, "the replay after the lost Nak");
    repeat (500) @(posedge clk);
    stop_and_drain();
    check_counters();
    if (hit_count[SIDE_B] != 0) tb_error("no Nak was lost");
    if (counters[SIDE_B][CNT_RX_NAK_RETRY] == 0 && counters[SIDE_A][CNT_REPLAY_TIMEOUT] == 0)
      tb_error("neither the Nak retry nor the replay timer recovered the lost Nak");
  endtask

  task automatic test_lost_ack();
    bring_up();
    dllp_on = '{1'b0, 1'b0};

    // A longer timeout leaves room to clear the log between the last CRC error and the expiry.
    // A's Nak retries are off, because each one draws another corrupted NOP flit from B.
    apb_write(REG_REPLAY_TIMEOUT, 600, SIDE_A);
    apb_write(REG_NAK_RETRY, 0, SIDE_A);
    send(20, 0);
    blackout[SIDE_B] = 1'b1;

    // B's corrupted ack flits log CRC errors at A, so the log is cleared once they stop
    for (int waited = 0; waited < 3000; waited++) begin
      if (crc_bad_seen[SIDE_A] != 0 && cycle - crc_bad_last[SIDE_A] >= 80) break;
      @(posedge clk);
    end
    $display("cycle %0d: A's log cleared, the last CRC-bad flit came at cycle %0d", cycle,
             crc_bad_last[SIDE_A]);
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    wait_for(COUNT_TIMEOUT_REPLAYS, SIDE_A, 1, 3000, "a replay timeout");
    check_log(SIDE_A, "the replay timeout");
    blackout[SIDE_B] = 1'b0;
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
    expect_counter_above(SIDE_A, CNT_REPLAY_TIMEOUT, 0);
    expect_counter_above(SIDE_B, CNT_RX_DUPLICATE, 0);
    if (phy_retrains != 0) tb_error("a lost ack led to a retrain");
  endtask

  task automatic test_fc_replace_replay();
    if (!ber_given) ber_ppm = 5000;
    bring_up();
    dllp_slot_only = '{1, 1};
    ofc_pct = '{50, 50};
    stall_pct = '{10, 10};
    send(3000, 3000);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
    if (replays[SIDE_A] == 0 || replays[SIDE_B] == 0) tb_error("no replays");
  endtask

  task automatic test_marker_replay();
    bring_up(mode_lo);
    marker_pct = '{20, 20};
    hit_kind = '{HIT_AFTER_MARKER, HIT_AFTER_MARKER};
    hit_count = '{8, 8};
    send(3000, 3000);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
    if (hit_count[SIDE_A] != 0 || hit_count[SIDE_B] != 0)
      tb_error("not every aimed error was made");
  endtask

  task automatic test_dllp_straddle();
    bring_up();
    dllp_gap_pct = '{50, 50};
    dllp_interval = '{1, 1};
    stall_pct = '{40, 40};
    ofc_pct = '{50, 50};
    flit_gap_pct = '{10, 10};
    send(1500, 1500);
    wait_drained();
    final_checks(1'b1);
    print_measurements();
    print_counters();
    check_counters();
  endtask

  task automatic test_nop_corrupt_idle();
    bring_up();
    dllp_on = '{1'b0, 1'b0};
    send(10, 10);
    wait_drained();
    hit_kind[SIDE_A] = HIT_NOP;
    hit_count[SIDE_A] = 1;
    flits_left[SIDE_B] = 1;
    repeat (4000) @(posedge clk);
    if (hit_count[SIDE_A] != 0) tb_error("the NOP flit was never sent");
    read_counters();
    expect_counter(SIDE_B, CNT_RX_CRC_BAD, 1);
    expect_counter_above(SIDE_A, CNT_NAK_NOOP, 0);
    expect_counter(SIDE_A, CNT_RETRAIN_TX, 0);
    expect_counter(SIDE_B, CNT_RETRAIN_RX, 0);
    if (counters[SIDE_B][CNT_RX_NAK_RETRY] > 1)
      tb_error($sformatf("B repeated its Nak %0d times on an idle link",
                         counters[SIDE_B][CNT_RX_NAK_RETRY]));
    if (phy_retrains != 0) tb_error("a corrupted NOP flit led to a retrain");
    send(50, 50);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
  endtask

  task automatic test_nak_run_retrain();
    bring_up();
    apb_write(REG_NAK_RUN, 3);
    send(-1, -1);
    repeat (500) @(posedge clk);
    apb_write(REG_ERR_LOG, 0);
    blackout[SIDE_A] = 1'b1;
    wait_for(COUNT_RETRAINS, SIDE_A, 1, 20000, "a retrain");
    blackout[SIDE_A] = 1'b0;
    repeat (2000) @(posedge clk);
    stop_and_drain();
    check_counters();
    check_log(SIDE_A, "A's Nak run");
    check_log(SIDE_B, "the corrupted flits of A");
    if (phy_retrains != 1) tb_error($sformatf("%0d retrains, expected one", phy_retrains));
    if (counters[SIDE_A][CNT_RETRAIN_TX] + counters[SIDE_B][CNT_RETRAIN_RX] == 0)
      tb_error("no retrain request was counted");
  endtask

  task automatic test_retrain_fifo();
    bring_up();
    send(-1, -1);
    repeat (700) @(posedge clk);
    stall_after_beat0 = '{1'b1, 1'b1};
    repeat (rtt + 100) @(posedge clk);
    force_retrain = 1'b1;
    wait_for(COUNT_RETRAINS, SIDE_A, 1, 1000, "the retrain");
    wait_link_state(LINK_RETRAIN);
    wait_link_up();
    stall_hold = '{1'b0, 1'b0};
    repeat (1000) @(posedge clk);
    stop_and_drain(1'b1);
    check_counters();
    expect_counter_above(SIDE_A, CNT_RX_PARTIAL_DROP, 0);
    expect_counter_above(SIDE_B, CNT_RX_PARTIAL_DROP, 0);
    if (phy_retrains != 1) tb_error($sformatf("%0d retrains, expected one", phy_retrains));
  endtask

  task automatic test_idle_update_fc();
    bring_up();
    dllp_interval = '{150, 170};
    repeat (6000) @(posedge clk);
    dllp_on = '{1'b0, 1'b0};
    repeat (500) @(posedge clk);
    final_checks(1'b1);
    print_measurements();
    print_counters();
    check_counters();
    for (int side = 0; side < 2; side++) begin
      if (ptm_ref_stat(model[side], STAT_DLLP_WIRE) < 30)
        tb_error($sformatf("%s sent only %0d DLLPs", side_name(side),
                           ptm_ref_stat(model[side], STAT_DLLP_WIRE)));
      check_dllp_latency(side);
    end
  endtask

  task automatic test_refresh_nio();
    reset_both();
    apb_write(REG_REFRESH, 64);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    marker_pct = '{100, 100};
    dllp_interval = '{40, 40};
    send(2000, 2000);
    wait_drained();
    final_checks(1'b1);
    print_measurements();
    print_counters();
    check_counters();
    expect_counter_above(SIDE_A, CNT_NIO_REQ, 0);
    expect_counter_above(SIDE_B, CNT_NIO_REQ, 0);
  endtask


  // link events

  task automatic test_link_error();
    bring_up();
    flit_gap_pct = '{10, 10};
    marker_pct = '{5, 5};
    send(-1, -1);
    repeat (1200) @(posedge clk);
    force_link_error = 1'b1;
    wait_link_state(LINK_RESET);
    wait_link_up();
    repeat (1500) @(posedge clk);
    stop_and_drain();
    if (!error_seen[SIDE_A] || !error_seen[SIDE_B])
      tb_error("fdi_pl_state_sts never showed LinkError");
    if (phy_session != 2) tb_error($sformatf("%0d link sessions, expected two", phy_session));
  endtask

  task automatic test_link_toggle();
    bring_up();
    flit_gap_pct = '{10, 10};
    send(-1, -1);
    for (int round = 0; round < 3; round++) begin
      repeat (800 + 300 * round) @(posedge clk);
      apb_write(REG_CTRL, 0, round % 2);
      wait_link_state(LINK_RESET);
      repeat (50) @(posedge clk);
      apb_write(REG_CTRL, 1 << CTRL_LINK_EN_BIT, round % 2);
      wait_link_up();
    end
    repeat (1000) @(posedge clk);
    stop_and_drain();
    if (phy_session != 4) tb_error($sformatf("%0d link sessions, expected four", phy_session));
  endtask

  // A mode write while the link is up waits for the next link-up.
  task automatic test_mode_switch();
    int unsigned status;
    bring_up(1'b0);
    marker_pct = '{20, 20};
    send(-1, -1);
    repeat (600) @(posedge clk);
    apb_write(REG_CTRL, (1 << CTRL_MODE_LO_BIT) | (1 << CTRL_LINK_EN_BIT));
    repeat (600) @(posedge clk);
    apb_read(REG_STATUS, status, SIDE_A);
    if (status[4] != 1'b0) tb_error("the mode changed while the link was up");
    apb_write(REG_CTRL, 1 << CTRL_MODE_LO_BIT, SIDE_B);
    wait_link_state(LINK_RESET);
    apb_write(REG_CTRL, (1 << CTRL_MODE_LO_BIT) | (1 << CTRL_LINK_EN_BIT), SIDE_B);
    wait_link_up();
    apb_read(REG_STATUS, status, SIDE_A);
    if (status[4] != 1'b1) tb_error("the mode did not change at the link-up");
    repeat (1200) @(posedge clk);
    stop_and_drain();
  endtask

  // Random traffic settings with link events, resets and error bursts thrown in.
  task automatic test_stress();
    ptm_rng rng = new(longint'(seed) * 97 + 3);
    int base_ber;
    bit lo = rng.below(2);
    if (!ber_given) ber_ppm = 2000;
    base_ber = ber_ppm;
    bring_up(lo);
    for (int side = 0; side < 2; side++) begin
      flit_gap_pct[side] = rng.below(40);
      beat_gap_pct[side] = rng.below(30);
      marker_pct[side] = rng.below(25);
      stall_pct[side] = rng.below(40);
      dllp_gap_pct[side] = rng.below(40);
      ofc_pct[side] = rng.below(60);
      other_dllp_pct[side] = rng.below(20);
    end
    send(-1, -1);

    for (int round = 0; round < 12; round++) begin
      int side = rng.below(2);
      int choice = rng.below(8);
      repeat (300 + rng.below(1500)) @(posedge clk);
      $display("cycle %0d: stress event %0d on %s", cycle, choice, side_name(side));
      case (choice)
        0: force_retrain = 1'b1;
        1: begin
          force_link_error = 1'b1;
          wait_link_state(LINK_RESET);
        end
        2: begin
          rst_n[side] <= 1'b0;
          repeat (5 + rng.below(30)) @(posedge clk);
          rst_n[side] <= 1'b1;
          @(posedge clk);
          configure(side, lo);
        end
        3: begin
          apb_write(REG_CTRL, int'(lo) << CTRL_MODE_LO_BIT, side);
          wait_link_state(LINK_RESET);
          repeat (rng.below(100)) @(posedge clk);
          apb_write(REG_CTRL, (int'(lo) << CTRL_MODE_LO_BIT) | (1 << CTRL_LINK_EN_BIT), side);
        end
        4: begin
          blackout[side] = 1'b1;
          repeat (50 + rng.below(350)) @(posedge clk);
          blackout[side] = 1'b0;
        end
        5: stall_pct[side] = rng.below(70);
        6: begin
          stall_hold = '{1'b1, 1'b1};
          repeat (100 + rng.below(900)) @(posedge clk);
          stall_hold = '{1'b0, 1'b0};
        end
        default: begin
          ber_ppm = 50000;
          repeat (100 + rng.below(300)) @(posedge clk);
          ber_ppm = base_ber;
        end
      endcase
      wait_link_up(20000);
    end
    repeat (1000) @(posedge clk);
    stop_and_drain();
  endtask

  // bad input

  function automatic void expect_error_bit(int side, int unsigned status, int error_class);
    ptm_err_e name = ptm_err_e'(error_class);
    if (!status[error_class])
      tb_error($sformatf("%s: ERR_STATUS %08x lacks %s", side_name(side), status, name.name()));
  endfunction

  task automatic check_first_error(input int side, input int error_class, output int unsigned log);
    int unsigned status;
    apb_read(REG_ERR_STATUS, status, side);
    apb_read(REG_ERR_LOG, log, side);
    expect_error_bit(side, status, error_class);
    if (!log[31] || log[20:16] != error_class)
      tb_error($sformatf("%s: ERR_LOG %08x, expected class %0d first", side_name(side), log,
                         error_class));
  endtask

  // One aimed rewrite of a CRC-good flit, then its counter, status bit and log.
  task automatic test_bad_rx(input int side, input hit_e kind, input fault_e fault,
                             input int counter, input int error_class, input bit lo = 1'b0);
    int far = 1 - side;
    int unsigned log;
    logic [7:0] distance;
    bit fields_ok;
    bring_up(lo);
    flit_gap_pct = '{20, 20};
    send(-1, -1);
    repeat (800) @(posedge clk);
    hit_kind[side] = kind;
    hit_fault[side] = fault;
    hit_count[side] = 1;
    repeat (2000) @(posedge clk);
    stop_and_drain();
    if (hit_count[side] != 0) tb_error("the aimed flit never came");
    expect_counter(far, counter, 1);
    if (error_class >= 0) begin
      check_first_error(far, error_class, log);
      distance = log[15:8] - log[7:0];
      case (error_class)
        ERR_RX_OUT_OF_WINDOW: fields_ok = distance == 8'd100;
        ERR_RX_KIND_RSVD: fields_ok = distance == 8'd0;
        ERR_RX_NOP_SEQ: fields_ok = distance == 8'd99;
        ERR_NAK_RETIRED: fields_ok = distance >= 8'd192;
        ERR_ACK_BAD: fields_ok = distance >= 8'd65 && distance < 8'd192;
        default: fields_ok = log[15:0] == 16'h0;
      endcase
      if (!fields_ok)
        tb_error($sformatf("ERR_LOG %08x: sequence fields do not fit the fault", log));
      check_log(far, "the aimed fault");
    end
  endtask

  task automatic test_bad_dllp_tx();
    int unsigned status;
    bring_up();
    send(300, 300);
    repeat (200) @(posedge clk);
    dllp_bad[SIDE_A] = 1;
    repeat (100) @(posedge clk);
    dllp_bad[SIDE_A] = 2;
    repeat (100) @(posedge clk);
    dllp_bad[SIDE_A] = 3;
    repeat (100) @(posedge clk);
    if (DLLP_W < 32) ofc_toggle[SIDE_A] = 1'b1;
    repeat (100) @(posedge clk);
    wait_drained();
    final_checks(1'b0);
    print_counters();
    expect_counter(SIDE_A, CNT_DLLP_TX_UNCLASSIFIED, 1);
    expect_counter(SIDE_A, CNT_DLLP_TX_ZERO, 1);
    expect_counter(SIDE_A, CNT_DLLP_TX_OFC_BIT31, 1);
    expect_counter(SIDE_A, CNT_DLLP_TX_OFC_CHANGE, DLLP_W < 32 ? 1 : 0);
    expect_counter(SIDE_B, CNT_DLLP_RX_UNCLASSIFIED, 0);
    apb_read(REG_ERR_STATUS, status, SIDE_A);
    expect_error_bit(SIDE_A, status, ERR_DLLP_TX_UNCLASSIFIED);
    expect_error_bit(SIDE_A, status, ERR_DLLP_TX_ZERO);
    expect_error_bit(SIDE_A, status, ERR_DLLP_TX_OFC_BIT31);
    if (DLLP_W < 32) expect_error_bit(SIDE_A, status, ERR_DLLP_TX_OFC_CHANGE);
  endtask

  task automatic test_bad_marker_flag(input bit lo);
    int unsigned log;
    bring_up(lo);
    if (!lo) marker_pct = '{10, 10};
    send(400, 400);
    repeat (300) @(posedge clk);
    bad_flags[SIDE_A] = 3;
    wait_drained();
    final_checks(1'b0);
    print_counters();
    check_counters();
    expect_counter(SIDE_A, lo ? CNT_FDI_WRONG_MODE : CNT_FDI_MARKER_FLAG_BAD, 3);
    check_first_error(SIDE_A, lo ? ERR_FDI_WRONG_MODE : ERR_FDI_MARKER_FLAG, log);
  endtask

  task automatic test_lo_mode();
    bring_up(1'b1);
    flit_gap_pct = '{20, 20};
    beat_gap_pct = '{10, 10};
    marker_pct = '{20, 20};
    stall_pct = '{10, 10};
    if (!ber_given) ber_ppm = 2000;
    send(1500, 1500);
    wait_drained();
    final_checks(1'b0);
    print_measurements();
    print_counters();
    check_counters();
  endtask

  // registers

  task automatic expect_read(input int side, input int unsigned address, input int unsigned value);
    int unsigned data;
    apb_read(address, data, side);
    if (data != value)
      tb_error($sformatf("%s: register %03x reads %08x, expected %08x", side_name(side), address,
                         data, value));
  endtask

  task automatic expect_slave_error(input int side, input int unsigned address);
    int unsigned data;
    bit error;
    apb_access(side, 1'b0, address, 0, data, error);
    if (!error || data != 0)
      tb_error($sformatf("read of %03x gave %08x, pslverr %b", address, data, error));
    apb_access(side, 1'b1, address, 32'hFFFF_FFFF, data, error);
    if (!error) tb_error($sformatf("write of %03x gave no pslverr", address));
  endtask

  int unsigned bad_addresses[] = '{12'h018, 12'h01C, 12'h034, 12'h0FC, 12'h1B8, 12'h280,
                                   12'hFFC, 12'h001, 12'h022, 12'h203};

  task automatic test_regs();
    int unsigned data;
    bit error;
    reset_both();

    // reset values
    for (int side = 0; side < 2; side++) begin
      expect_read(side, REG_ID, PTM_ID_VALUE);
      expect_read(side, REG_CTRL, 0);
      expect_read(side, REG_IRQ_EN, 0);
      expect_read(side, REG_ERR_STATUS, 0);
      expect_read(side, REG_ERR_LOG, 0);
      expect_read(side, REG_ACK_DELAY, ACK_DELAY_RESET);
      expect_read(side, REG_NAK_RETRY, NAK_RETRY_RESET);
      expect_read(side, REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET);
      expect_read(side, REG_REFRESH, REFRESH_RESET);
      expect_read(side, REG_NAK_RUN, NAK_RUN_RESET);
      for (int index = 0; index < CNT_NUM; index++) expect_read(side, PTM_CNT(index), 0);
      for (int row = 0; row < CLS_ROWS; row++) expect_read(side, PTM_DCLS(row), 0);
      expect_read(side, REG_STATUS, 0);
    end

    // widths, strobes and read-only registers
    apb_write(REG_ACK_DELAY, 32'hFFFF_FFFF, SIDE_A);
    expect_read(SIDE_A, REG_ACK_DELAY, 32'h0000_FFFF);
    apb_write(REG_NAK_RUN, 32'hFFFF_FFFF, SIDE_A);
    expect_read(SIDE_A, REG_NAK_RUN, 32'h0000_00FF);
    apb_write(REG_IRQ_EN, 32'hFFFF_FFFF, SIDE_A);
    expect_read(SIDE_A, REG_IRQ_EN, 32'h000F_FFFF);
    apb_write(REG_CTRL, 32'hFFFF_FFFC, SIDE_A);
    expect_read(SIDE_A, REG_CTRL, 0);
    apb_write(PTM_DCLS(7), 32'hFFFF_FFFF, SIDE_A);
    expect_read(SIDE_A, PTM_DCLS(7), 32'h810F_FFFF);
    apb_access(SIDE_A, 1'b1, REG_REPLAY_TIMEOUT, 32'h0000_1234, data, error, 4'b0001);
    expect_read(SIDE_A, REG_REPLAY_TIMEOUT, {16'h0, REPLAY_TIMEOUT_RESET[15:8], 8'h34});
    apb_access(SIDE_A, 1'b1, REG_ID, 0, data, error);
    if (error) tb_error("a write to ID gave pslverr");
    expect_read(SIDE_A, REG_ID, PTM_ID_VALUE);
    apb_access(SIDE_A, 1'b1, REG_STATUS, 32'hFFFF_FFFF, data, error);
    if (error) tb_error("a write to STATUS gave pslverr");
    expect_read(SIDE_A, REG_STATUS, 0);

    // outside the map
    foreach (bad_addresses[i]) expect_slave_error(SIDE_A, bad_addresses[i]);
    expect_read(SIDE_A, REG_ACK_DELAY, 32'h0000_FFFF);
    expect_read(SIDE_A, REG_NAK_RETRY, NAK_RETRY_RESET);

    // errors, interrupt, log and counter clear
    apb_write(REG_IRQ_EN, 0, SIDE_A);
    apb_write(REG_ACK_DELAY, ACK_DELAY_RESET, SIDE_A);
    apb_write(REG_NAK_RUN, NAK_RUN_RESET, SIDE_A);
    apb_write(REG_REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET, SIDE_A);
    configure(SIDE_BOTH, 1'b0);
    wait_link_up();
    send(50, 50);
    repeat (100) @(posedge clk);
    dllp_bad[SIDE_A] = 1;
    wait_drained();
    repeat (20) @(posedge clk);
    if (irq[SIDE_A] !== 1'b0) tb_error("irq high with IRQ_EN clear");
    apb_write(REG_IRQ_EN, 1 << ERR_DLLP_TX_UNCLASSIFIED, SIDE_A);
    repeat (2) @(posedge clk);
    if (irq[SIDE_A] !== 1'b1) tb_error("irq low with an enabled error set");
    expect_read(SIDE_A, REG_ERR_STATUS, 1 << ERR_DLLP_TX_UNCLASSIFIED);
    expect_read(SIDE_A, REG_ERR_LOG, 32'h8000_0000 | ERR_DLLP_TX_UNCLASSIFIED << 16);
    apb_write(REG_ERR_STATUS, 1 << ERR_DLLP_TX_UNCLASSIFIED, SIDE_A);
    repeat (2) @(posedge clk);
    if (irq[SIDE_A] !== 1'b0) tb_error("irq still high after the status bit was cleared");
    expect_read(SIDE_A, REG_ERR_STATUS, 0);
    apb_write(REG_ERR_LOG, 0, SIDE_A);
    expect_read(SIDE_A, REG_ERR_LOG, 0);
    expect_read(SIDE_A, PTM_CNT(CNT_FDI_FLIT_IN), 50);
    apb_access(SIDE_A, 1'b1, PTM_CNT(CNT_FDI_FLIT_IN), 0, data, error, 4'b0000);
    expect_read(SIDE_A, PTM_CNT(CNT_FDI_FLIT_IN), 0);
    final_checks(1'b0);
  endtask

  // A registered output before the first clock edge shows whether the state started random.
  beat_t start_state;
  initial begin
    #0.5 start_state = rdi_lp_data[SIDE_A];
  end

  `include "ptm_tb_cases.svh"
  `include "ptm_tb_timers.svh"
  `include "ptm_tb_edges.svh"

  // Starts the run, picks the test and reports.
  initial begin
    string test;
    real ber;
    int width;

    #1;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("RTT=%d", rtt)) rtt = 100;
    ber_given = $value$plusargs("BER=%f", ber);
    if (ber_given) ber_ppm = int'(ber * 1.0e6);
    if ($value$plusargs("DLLP_W=%d", width) && width != DLLP_W)
      $fatal(1, "+DLLP_W=%0d asks for a build with DLLP_W %0d, this one has %0d", width, width,
             DLLP_W);
    trace = $test$plusargs("TRACE");
    if (rtt < 8) $fatal(1, "RTT below 8 is not modelled");
    model[SIDE_A] = ptm_ref_new("A to B");
    model[SIDE_B] = ptm_ref_new("B to A");
    ptm_ref_pair(model[SIDE_A], model[SIDE_B]);
    traffic_defaults();
    clear_measurements();
    $display("test %s, seed %0d, RTT %0d, flit error rate %0d ppm, DLLP_W %0d", test, seed, rtt,
             ber_ppm, DLLP_W);

    case (test)
      "crc_zlib": test_crc_zlib();
      "smoke": test_smoke();
      "random_init": begin
        if ($isunknown(start_state) || start_state == '0)
          tb_error("the adapters did not start from random two-state values");
        test_smoke();
      end
      "throughput", "throughput_w32": test_throughput();
      "replay_storm": test_replay_storm();
      "replay_storm_macro": test_replay_storm();
      "latency": test_latency();
      "seq_wrap": test_seq_wrap();
      "window": test_window();
      "backpressure": test_backpressure();
      "reset_a": test_reset(SIDE_A);
      "reset_b": test_reset(SIDE_B);
      "nak_mid_replay": test_nak_mid_replay();
      "lost_nak": test_lost_nak();
      "lost_ack": test_lost_ack();
      "fc_replace_replay": test_fc_replace_replay();
      "marker_replay": test_marker_replay();
      "dllp_straddle": test_dllp_straddle();
      "nop_corrupt_idle": test_nop_corrupt_idle();
      "nak_run_retrain": test_nak_run_retrain();
      "retrain_fifo": test_retrain_fifo();
      "idle_update_fc": test_idle_update_fc();
      "refresh_nio": test_refresh_nio();
      "lo_mode", "lo_mode_w32": test_lo_mode();
      "link_error": test_link_error();
      "link_toggle": test_link_toggle();
      "mode_switch": test_mode_switch();
      "timers": test_timers();
      "timers_zero": test_timers_zero();
      "retry_run_good_flit": test_retry_run_good_flit();
      "stress", "stress_w32": test_stress();
      "bad_seq_window":
      test_bad_rx(SIDE_A, HIT_PAYLOAD, FAULT_SEQ_AHEAD, CNT_RX_OUT_OF_WINDOW, ERR_RX_OUT_OF_WINDOW);
      "bad_kind":
      test_bad_rx(SIDE_A, HIT_PAYLOAD, FAULT_KIND_RSVD, CNT_RX_KIND_RSVD, ERR_RX_KIND_RSVD);
      "bad_nop_seq":
      test_bad_rx(SIDE_A, HIT_NOP, FAULT_SEQ_AHEAD, CNT_RX_NOP_SEQ_BAD, ERR_RX_NOP_SEQ);
      "bad_nak_retired":
      test_bad_rx(SIDE_B, HIT_PAYLOAD, FAULT_NAK_RETIRED, CNT_NAK_RETIRED, ERR_NAK_RETIRED);
      "bad_ack": test_bad_rx(SIDE_B, HIT_PAYLOAD, FAULT_ACK_AHEAD, CNT_ACK_BAD, ERR_ACK_BAD);
      "bad_flag_zero":
      test_bad_rx(SIDE_A, HIT_ZERO_DLP, FAULT_FLAG_ZERO, CNT_DLP_FLAG_ZERO, ERR_DLP_FLAG_ZERO);
      "bad_rx_dllp":
      test_bad_rx(SIDE_A, HIT_PAYLOAD, FAULT_DLP_UNCLASSIFIED, CNT_DLLP_RX_UNCLASSIFIED,
                  ERR_DLLP_RX_UNCLASSIFIED);
      "bad_lo_dlp_marker":
      test_bad_rx(SIDE_A, HIT_PAYLOAD, FAULT_DLP_MARKER, CNT_LO_DLP_MARKER, ERR_LO_DLP_MARKER,
                  1'b1);
      "bad_dllp_tx": test_bad_dllp_tx();
      "bad_marker_flag": test_bad_marker_flag(1'b0);
      "bad_wrong_mode": test_bad_marker_flag(1'b1);
      "regs": test_regs();
      "beat_stall": test_beat_stall();
      "beat_stall_window": test_beat_stall_window();
      "short_reset": test_short_reset(SIDE_A);
      "short_reset_b": test_short_reset(SIDE_B);
      "nop_only_retrain": test_nop_only_retrain();
      "fc_backpressure", "fc_backpressure_w32": test_fc_backpressure();
      "rows_32": test_rows_32();
      "reset_mid_dllp": test_reset_mid_dllp();
      "reg_reset": test_reg_reset();
      "counter_clear": test_counter_clear();
      "irq_classes": test_irq_classes();
      "log_same_cycle": test_log_same_cycle();
      "dcls_live": test_dcls_live();
      "dcls_meet": test_dcls_meet();
      "seq_gap": test_seq_gap();
      "beat_stall_events": test_beat_stall_events();
      "reset_delivery": test_reset_delivery();
      "crc_log": test_crc_log();
      "status_replay": test_status_replay();
      "clean_status": test_clean_status(1'b0);
      "clean_status_lo": test_clean_status(1'b1);
      "linkup_restart_beat": test_linkup_restart_beat();
      "crc_seq_byte": test_crc_byte(SEQ_BYTE);
      "crc_ack_byte": test_crc_byte(ACK_BYTE);
      "replay_backpressure", "replay_backpressure_macro": test_replay_backpressure();
      "first_cycle": test_first_cycle();
      "retrain_commit": test_retrain_commit();
      "reset_at_decision": test_reset_at_decision();
      "reset_after_decision": test_reset_after_decision();
      "reset_one_cycle_a": test_reset_one_cycle(SIDE_A);
      "reset_one_cycle_b": test_reset_one_cycle(SIDE_B);
      default: $fatal(1, "unknown test %s", test);
    endcase
    finish(test);
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400000;
    wait (cycle >= limit);
    $fatal(1, "TEST did not finish within %0d cycles", limit);
  end

endmodule
