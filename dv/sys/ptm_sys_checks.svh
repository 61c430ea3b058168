  // traffic

  task automatic send(input int count, input int side = BOTH_ENDS, input int stack = BOTH_STACKS);
    for (int s = 0; s < 2; s++)
      for (int n = 0; n < 2; n++)
        if ((side == BOTH_ENDS || side == s) && (stack == BOTH_STACKS || stack == n)) begin
          send_left[s][n] = count;
          flits_on[s][n] = 1'b1;
        end
  endtask

  function automatic int flits_waiting();
    int total = 0;
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        if (flits_on[side][stack] && send_left[side][stack] > 0) total += send_left[side][stack];
        else total += pending_flits(side, stack);
    return total;
  endfunction

  // Waits until the stacks have sent their flits and the far stacks have every flit of the
  // sessions still up, then lets the link settle.
  task automatic wait_drained(input int timeout = 200000, input bit stop_dllps = 1'b1,
                              input int settle = -1);
    int waited = 0;
    while (flits_waiting() != 0 || ptm_ref_stat(model[SIDE_A], STAT_PENDING) != 0 ||
           ptm_ref_stat(model[SIDE_B], STAT_PENDING) != 0) begin
      @(posedge clk);
      if (++waited > timeout) begin
        for (int side = 0; side < 2; side++)
          for (int stack = 0; stack < 2; stack++)
            $display("%s: %0d flits to send, %0d sent and not delivered", stream_name(side, stack),
                     send_left[side][stack], pending_flits(side, stack));
        tb_error("traffic did not drain");
        return;
      end
    end
    if (stop_dllps) stop_dllps_all();
    repeat (settle < 0 ? rtt + 400 : settle) @(posedge clk);
  endtask

  function automatic void stop_dllps_all();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) dllps_on[side][stack] = 1'b0;
  endfunction

  // counters

  int unsigned arb_counts[2][2][PTM_ARB_STACK_CNT_NUM];
  int unsigned arb_rx_unmapped[2];
  int unsigned arb_rx_partial[2];
  int unsigned arb_errors[2];
  int unsigned adapter_counts[2][CNT_NUM];

  task automatic read_counters();
    for (int side = 0; side < 2; side++) begin
      for (int stack = 0; stack < 2; stack++)
        for (int k = 0; k < PTM_ARB_STACK_CNT_NUM; k++)
          arb_read(PTM_ARB_CNT(stack, k), arb_counts[side][stack][k], side);
      arb_read(PTM_ARB_CNT_RX_UNMAPPED, arb_rx_unmapped[side], side);
      arb_read(PTM_ARB_CNT_RX_PARTIAL, arb_rx_partial[side], side);
      arb_read(PTM_ARB_ERR_STATUS, arb_errors[side], side);
      for (int index = 0; index < CNT_NUM; index++)
        adapter_read(PTM_CNT(index), adapter_counts[side][index], side);
    end
  endtask

  function automatic void print_counters();
    for (int k = 0; k < PTM_ARB_STACK_CNT_NUM; k++) begin
      ptm_arb_cnt_t name = ptm_arb_cnt_t'(k);
      string label = name.name();
      bit any = 1'b0;
      for (int side = 0; side < 2; side++)
        for (int stack = 0; stack < 2; stack++) any |= arb_counts[side][stack][k] != 0;
      while (label.len() < 30) label = {label, " "};
      if (any)
        $display("counter %s A %8d %8d  B %8d %8d", label, arb_counts[END_A][0][k],
                 arb_counts[END_A][1][k], arb_counts[END_B][0][k], arb_counts[END_B][1][k]);
    end
    $display("counter PTM_ARB_CNT_RX_UNMAPPED         A %8d           B %8d",
             arb_rx_unmapped[END_A], arb_rx_unmapped[END_B]);
    $display("counter PTM_ARB_CNT_RX_PARTIAL          A %8d           B %8d",
             arb_rx_partial[END_A], arb_rx_partial[END_B]);
    $display("arbiter ERR_STATUS A %05x B %05x", arb_errors[END_A], arb_errors[END_B]);
  endfunction

  function automatic void expect_count(int side, int stack, ptm_arb_cnt_t k, longint value,
                                       string what);
    if (arb_counts[side][stack][k] != value)
      tb_error($sformatf("end %s stack %0d: %s is %0d, %s gives %0d", end_name(side), stack,
                         k.name(), arb_counts[side][stack][k], what, value));
  endfunction

  function automatic void expect_relation(bit holds, string text);
    if (!holds) tb_error(text);
  endfunction

  // The arbiters' counters against the bench's counts and each other. With cut set, the link was
  // reset under traffic, so counts across the link and at its edges are bounds.
  function automatic void check_counters(bit cut);
    for (int side = 0; side < 2; side++) begin
      int far = 1 - side;
      longint dllp_rx_total = arb_rx_unmapped[side];
      for (int stack = 0; stack < 2; stack++) begin
        int unsigned c[PTM_ARB_STACK_CNT_NUM] = arb_counts[side][stack];
        int unsigned f[PTM_ARB_STACK_CNT_NUM] = arb_counts[far][stack];
        string name = $sformatf("end %s stack %0d", end_name(side), stack);
        longint dllp_fates = longint'(c[PTM_ARB_CNT_DLLP_TX]) + c[PTM_ARB_CNT_DLLP_REPLACED] +
            c[PTM_ARB_CNT_DLLP_MALFORMED] + c[PTM_ARB_CNT_DLLP_UNMAPPED] +
            c[PTM_ARB_CNT_DLLP_FULL] + c[PTM_ARB_CNT_DLLP_OFC_CHANGE] + c[PTM_ARB_CNT_DLLP_FLUSH];

        // transmit side
        expect_count(side, stack, PTM_ARB_CNT_FLIT_TX, tap_flits_out[side][stack],
                     "the flits seen going to the adapter");
        expect_count(side, stack, PTM_ARB_CNT_FLIT_BITS, port_bits[side][stack],
                     "the stack's flits with bits 7:6 set");
        expect_relation(
            longint'(c[PTM_ARB_CNT_FLIT_TX]) + c[PTM_ARB_CNT_FLIT_FLUSH] == port_begun[side][stack],
            $sformatf("%s: CNT_FLIT_TX %0d + CNT_FLIT_FLUSH %0d, but the stack began %0d flits",
                      name, c[PTM_ARB_CNT_FLIT_TX], c[PTM_ARB_CNT_FLIT_FLUSH],
                      port_begun[side][stack]));
        expect_count(side, stack, PTM_ARB_CNT_DLLP_MALFORMED, port_malformed[side][stack],
                     "the reference");
        expect_count(side, stack, PTM_ARB_CNT_DLLP_UNMAPPED, port_unmapped[side][stack],
                     "the map reference");
        expect_count(side, stack, PTM_ARB_CNT_DLLP_OFC_CHANGE, port_ofc_change[side][stack],
                     "the stack's DLLPs with a changing ofc");
        if (!cut) begin
          expect_count(side, stack, PTM_ARB_CNT_MSG_TX, tap_msgs_out[side][stack],
                       "the message flits seen going to the adapter");
          expect_count(side, stack, PTM_ARB_CNT_DLLP_TX, tap_dllps_out[side][stack],
                       "the DLLPs seen going to the adapter");
          expect_count(side, stack, PTM_ARB_CNT_DLLP_IN,
                       port_dllps[side][stack] - port_dllp_boundary[side][stack],
                       "the DLLPs the stack sent, less those due after it left Active");
          expect_relation(dllp_fates == port_dllps[side][stack] + port_dllp_partial[side][stack],
                          $sformatf("%s: %0d DLLPs sent and %0d partial, but %0d %s", name,
                                    port_dllps[side][stack], port_dllp_partial[side][stack],
                                    dllp_fates, "sent, replaced, dropped or flushed"));
        end else begin
          expect_relation(c[PTM_ARB_CNT_MSG_TX] >= tap_msgs_out[side][stack],
                          $sformatf("%s: CNT_MSG_TX %0d below the %0d messages seen", name,
                                    c[PTM_ARB_CNT_MSG_TX], tap_msgs_out[side][stack]));
          expect_relation(c[PTM_ARB_CNT_DLLP_TX] >= tap_dllps_out[side][stack],
                          $sformatf("%s: CNT_DLLP_TX %0d below the %0d DLLPs seen", name,
                                    c[PTM_ARB_CNT_DLLP_TX], tap_dllps_out[side][stack]));
        end

        // receive side
        expect_count(side, stack, PTM_ARB_CNT_FLIT_RX, port_delivered[side][stack],
                     "the flits the stack received");
        expect_relation(
            longint'(c[PTM_ARB_CNT_FLIT_RX]) + c[PTM_ARB_CNT_FLIT_RX_DROP] ==
            tap_flits_in[side][stack],
            $sformatf("%s: CNT_FLIT_RX %0d + CNT_FLIT_RX_DROP %0d, but the adapter gave %0d",
                      name, c[PTM_ARB_CNT_FLIT_RX], c[PTM_ARB_CNT_FLIT_RX_DROP],
                      tap_flits_in[side][stack]));
        expect_relation(c[PTM_ARB_CNT_MSG_RX] <= tap_msgs_in[side][stack] &&
                        tap_msgs_in[side][stack] <= longint'(c[PTM_ARB_CNT_MSG_RX]) +
                                                    c[PTM_ARB_CNT_MSG_BAD],
                        $sformatf("%s: CNT_MSG_RX %0d and CNT_MSG_BAD %0d for %0d messages", name,
                                  c[PTM_ARB_CNT_MSG_RX], c[PTM_ARB_CNT_MSG_BAD],
                                  tap_msgs_in[side][stack]));
        expect_count(side, stack, PTM_ARB_CNT_MSG_BAD, expect_msg_bad[side][stack],
                     "the handshake reference");
        expect_count(side, stack, PTM_ARB_CNT_MSG_RX, expect_msg_rx[side][stack],
                     "the handshake reference");
        // a DLLP being forwarded is cut off when the adapter enters Reset
        if (!cut)
          expect_count(side, stack, PTM_ARB_CNT_RX_DLLP_FWD, port_dllp_delivered[side][stack],
                       "the DLLPs the stack received");
        else
          expect_relation(c[PTM_ARB_CNT_RX_DLLP_FWD] >= port_dllp_delivered[side][stack] &&
                          c[PTM_ARB_CNT_RX_DLLP_FWD] <= port_dllp_delivered[side][stack] + 8,
                          $sformatf("%s: CNT_RX_DLLP_FWD %0d for %0d DLLPs received", name,
                                    c[PTM_ARB_CNT_RX_DLLP_FWD],
                                    port_dllp_delivered[side][stack]));
        expect_count(side, stack, PTM_ARB_CNT_RX_DLLP_MALFORMED, tap_dllps_malformed[side][stack],
                     "the map reference's restored values");
        dllp_rx_total += longint'(c[PTM_ARB_CNT_RX_DLLP_FWD]) + c[PTM_ARB_CNT_RX_DLLP_DROP] +
            c[PTM_ARB_CNT_RX_DLLP_MALFORMED];

        // across the link: what left one arbiter reached the other
        if (!cut) begin
          expect_relation(
              f[PTM_ARB_CNT_FLIT_TX] == longint'(c[PTM_ARB_CNT_FLIT_RX]) +
                  c[PTM_ARB_CNT_FLIT_RX_DROP] + injected_flits[side][stack],
              $sformatf("stack %0d: %0d flits sent at %s, %0d delivered and %0d dropped at %s",
                        stack, f[PTM_ARB_CNT_FLIT_TX], end_name(far), c[PTM_ARB_CNT_FLIT_RX],
                        c[PTM_ARB_CNT_FLIT_RX_DROP], end_name(side)));
          expect_relation(f[PTM_ARB_CNT_MSG_TX] ==
                          tap_msgs_in[side][stack] - injected_msgs[side][stack],
                          $sformatf("stack %0d: %0d messages sent at %s, %0d arrived at %s",
                                    stack, f[PTM_ARB_CNT_MSG_TX], end_name(far),
                                    tap_msgs_in[side][stack] - injected_msgs[side][stack],
                                    end_name(side)));
        end

        // error status
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_DLLP_MALFORMED),
                        c[PTM_ARB_CNT_DLLP_MALFORMED] != 0, "ERR_DLLP_MALFORMED", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_DLLP_UNMAPPED),
                        c[PTM_ARB_CNT_DLLP_UNMAPPED] != 0, "ERR_DLLP_UNMAPPED", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_DLLP_FULL),
                        c[PTM_ARB_CNT_DLLP_FULL] != 0, "ERR_DLLP_FULL", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_DLLP_OFC_CHANGE),
                        c[PTM_ARB_CNT_DLLP_OFC_CHANGE] != 0, "ERR_DLLP_OFC_CHANGE", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_FLIT_BITS),
                        c[PTM_ARB_CNT_FLIT_BITS] != 0, "ERR_FLIT_BITS", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_MSG_BAD),
                        c[PTM_ARB_CNT_MSG_BAD] != 0, "ERR_MSG_BAD", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_RX_DROP),
                        c[PTM_ARB_CNT_FLIT_RX_DROP] != 0 || c[PTM_ARB_CNT_RX_DLLP_DROP] != 0,
                        "ERR_RX_DROP", stack);
        check_error_bit(side, PTM_ARB_ERR_BIT(stack, PTM_ARB_ERR_RX_DLLP_MALFORMED),
                        c[PTM_ARB_CNT_RX_DLLP_MALFORMED] != 0, "ERR_RX_DLLP_MALFORMED", stack);
      end

      expect_relation(dllp_rx_total == tap_dllps_in[side] ||
                      (cut && dllp_rx_total >= tap_dllps_in[side] &&
                       dllp_rx_total <= tap_adapter_dllps_out[side]),
                      $sformatf("end %s: %0d DLLPs forwarded, dropped or unmapped, %s %0d",
                                end_name(side), dllp_rx_total, "the adapter gave",
                                tap_dllps_in[side]));
      expect_relation(arb_rx_unmapped[side] == tap_dllps_unmapped[side],
                      $sformatf("end %s: CNT_RX_UNMAPPED %0d, the map reference gives %0d",
                                end_name(side), arb_rx_unmapped[side], tap_dllps_unmapped[side]));
      expect_relation(arb_rx_partial[side] == 0,
                      $sformatf("end %s: CNT_RX_PARTIAL %0d", end_name(side),
                                arb_rx_partial[side]));
      check_error_bit(side, PTM_ARB_ERR_RX_UNMAPPED, arb_rx_unmapped[side] != 0,
                      "ERR_RX_UNMAPPED", -1);
      check_error_bit(side, PTM_ARB_ERR_RX_PARTIAL, arb_rx_partial[side] != 0, "ERR_RX_PARTIAL",
                      -1);
      check_error_bit(side, PTM_ARB_ERR_MAP_REFUSED, map_refusals[side] != 0, "ERR_MAP_REFUSED",
                      -1);

      // the adapter's own counts of what crossed its FDI
      if (adapter_counts[side][CNT_FDI_FLIT_IN] != tap_adapter_flits_in[side])
        tb_error($sformatf("end %s: the adapter's CNT_FDI_FLIT_IN is %0d, %0d flits went in",
                           end_name(side), adapter_counts[side][CNT_FDI_FLIT_IN],
                           tap_adapter_flits_in[side]));
      if (adapter_counts[side][CNT_DLLP_RX_FWD] != tap_adapter_dllps_out[side])
        tb_error($sformatf("end %s: the adapter's CNT_DLLP_RX_FWD is %0d, %0d DLLPs came out",
                           end_name(side), adapter_counts[side][CNT_DLLP_RX_FWD],
                           tap_adapter_dllps_out[side]));
    end
  endfunction

  function automatic void check_error_bit(int side, int unsigned bit_mask, bit expected,
                                          string name, int stack);
    bit seen = (arb_errors[side] & bit_mask) != 0;
    if (seen != expected)
      tb_error($sformatf("end %s%s: %s is %0d in ERR_STATUS, its counter says %0d",
                         end_name(side), stack < 0 ? "" : $sformatf(" stack %0d", stack), name,
                         seen, expected));
  endfunction

  // end of run

  // DLLPs: the newest one a stack gave for each adapter slot left its arbiter, unless a full
  // queue dropped DLLPs of that stack or its session ended. The last one the far adapter
  // forwarded for the slot while the far stack was up reached that stack.
  function automatic void check_dllp_freshness();
    for (int side = 0; side < 2; side++) begin
      int far = 1 - side;
      for (int stack = 0; stack < 2; stack++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          int newest = dllp_newest_slot[side][stack][slot];
          int forwarded = dllp_forwarded_slot[side][stack][slot];
          if (newest >= fresh_from[side][stack] && newest >= 0 && stack_up[side][stack] &&
              dllp_session[side][stack][newest] == session[side][stack] &&
              arb_counts[side][stack][PTM_ARB_CNT_DLLP_FULL] == full_before[side][stack] &&
              dllp_taken_slot[side][stack][slot] != newest)
            tb_error($sformatf("%s: slot %0d: the newest DLLP #%0d (%08x) %s, the last was #%0d",
                               stream_name(side, stack), slot, newest,
                               dllp_value[side][stack][newest], "never left the arbiter",
                               dllp_taken_slot[side][stack][slot]));
          if (forwarded >= 0 && stack_up[far][stack] &&
              dllp_forwarded_cycle[side][stack][slot] > last_reset[far][stack] + 8 &&
              dllp_delivered_slot[side][stack][slot] != forwarded)
            tb_error($sformatf("%s: slot %0d: DLLP #%0d came out of the far adapter, %s #%0d",
                               stream_name(side, stack), slot, forwarded,
                               "the far stack's last was", dllp_delivered_slot[side][stack][slot]));
        end
      end
    end
  endfunction

  function automatic void check_sessions_drained();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++)
        if (pending_flits(side, stack) != 0)
          tb_error($sformatf("%s: %0d flits of the current session never arrived",
                             stream_name(side, stack), pending_flits(side, stack)));
  endfunction

  bit measurements_printed;
  bit link_cut;

  function automatic void print_measurements();
    measurements_printed = 1'b1;
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) begin
        $display("%s: %0d flits sent in %0d sessions, %0d delivered at %.4f flits per two cycles",
                 stream_name(side, stack), sent_flit[side][stack].size(), session[side][stack],
                 measured_flits[side][stack], stream_rate(side, stack));
      end
    for (int side = 0; side < 2; side++) begin
      longint total = share_flits[side][0] + share_flits[side][1];
      if (total > 0)
        $display("end %s shares: stack 0 %.2f%%, stack 1 %.2f%% of %0d flits", end_name(side),
                 100.0 * real'(share_flits[side][0]) / real'(total),
                 100.0 * real'(share_flits[side][1]) / real'(total), total);
      if (tx_latency_max_beat[side] > 0)
        $display("end %s arbiter transmit latency: %0d to %0d cycles per beat", end_name(side),
                 tx_latency_min_beat[side], tx_latency_max_beat[side]);
      if (rx_latency_max_beat[side] > 0)
        $display("end %s arbiter receive latency: %0d to %0d cycles per beat", end_name(side),
                 rx_latency_min_beat[side], rx_latency_max_beat[side]);
      if (dllp_tx_latency_max[side] > 0)
        $display("end %s arbiter DLLP latency: at most %0d cycles out, %0d cycles in",
                 end_name(side), dllp_tx_latency_max[side], dllp_rx_latency_max[1-side]);
      $display("end %s: %0d replays (%0d Nak, %0d timeout, %0d retrain), %0d flits corrupted",
               end_name(side), replays[side], replays_nak[side], replays_timeout[side],
               replays_retrain[side], corrupted[side]);
    end
    $display("link: %0d sessions, %0d retrains", phy_session, phy_retrains);
  endfunction

  task automatic finish(input string test);
    read_counters();
    print_counters();
    if (!measurements_printed) print_measurements();
    check_counters(link_cut);
    check_sessions_drained();
    check_dllp_freshness();
    for (int side = 0; side < 2; side++)
      if (ptm_ref_final(model[side], 0) < 0) tb_error(ptm_ref_message(model[side]));
    if (errors == 0) $display("TEST %s PASSED", test);
    else $fatal(1, "TEST %s FAILED with %0d errors", test, errors);
    $finish;
  endtask
