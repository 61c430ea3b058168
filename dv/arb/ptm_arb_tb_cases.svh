// Test cases of the stack arbiter bench, included in ptm_arb_tb

task automatic case_smoke();
  int unsigned value;
  start(1, 1, 2'b11, 1'b1);
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1);
  rx_traffic(1'b1);
  ad_stall_pct = 20;
  step(3000);
  quiesce();
  // any write clears a counter
  reg_write(reg_cnt(0, CNT_FLIT_TX), 0, 4'h1);
  reg_read(reg_cnt(0, CNT_FLIT_TX), value);
  if (value != 0) tb_error($sformatf("CNT_FLIT_TX reads %0d after a write", value));
  beats0_accepted[0] = 0;
  ad_flits_total[0] = 0;
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1);
  rx_traffic(1'b1);
  step(1000);
endtask

task automatic case_random(int cycles);
  start(2, 3);
  random_run(cycles, 1'b1);
endtask

task automatic measure_throughput(bit [1:0] stacks, string name);
  longint first_transfers;
  longint stalls[2];
  longint offered[2];
  real rate;
  start();
  for (int s = 0; s < 2; s++) if (stacks[s]) stack_traffic(s, 1'b1, 0, 0, 1'b1, 16, 0);
  step(200);
  first_transfers = ad_flit_transfers;
  for (int s = 0; s < 2; s++) begin
    stalls[s]  = 0;
    offered[s] = 0;
  end
  for (int i = 0; i < 8000; i++) begin
    @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (s_lp_valid[s]) offered[s]++;
      if (s_lp_valid[s] && !s_pl_trdy[s]) stalls[s]++;
    end
  end
  rate = 2.0 * real'(ad_flit_transfers - first_transfers) / 8000.0;
  figure($sformatf("adapter-side flits per two cycles, %s", name), rate, "flits",
         "target at least 0.98");
  for (int s = 0; s < 2; s++)
    if (stacks[s])
      figure($sformatf("stack %0d cycles offered with s%0d_pl_trdy low, %s", s, s, name),
             100.0 * real'(stalls[s]) / real'(offered[s] == 0 ? 1 : offered[s]), "%",
             "no target");
  if (rate < 0.98) tb_error($sformatf("throughput %0.4f below 0.98 flits per two cycles", rate));
  // a stack alone that offers a beat in every cycle sees s0_pl_trdy high in every cycle
  if (stacks == 2'b01 && stalls[0] != 0)
    tb_error($sformatf("stack 0 alone saw s0_pl_trdy low in %0d cycles", stalls[0]));
endtask

task automatic case_share(int w0, int w1);
  longint first[2];
  longint total;
  real share[2];
  start(w0, w1);
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 0, 0, 1'b0);
  step(300);
  for (int s = 0; s < 2; s++) first[s] = ad_flits[s];
  do begin
    step(1000);
    total = (ad_flits[0] - first[0]) + (ad_flits[1] - first[1]);
  end while (total < 12000);
  for (int s = 0; s < 2; s++) begin
    real want = real'(weight_used[s]) / real'(weight_used[0] + weight_used[1]);
    longint waited = ptm_arb_ref_stat(model, s, STAT_WAIT_FLITS);
    share[s] = real'(ad_flits[s] - first[s]) / real'(total);
    figure($sformatf("stack %0d share at weights %0d:%0d over %0d flits", s, w0, w1, total),
           share[s], "", $sformatf("target %0.4f within 1%%", want));
    figure($sformatf("stack %0d longest wait of a complete flit at weights %0d:%0d", s, w0, w1),
           real'(waited), "flits of the other stack",
           $sformatf("bound %0d", weight_used[1-s]));
    figure($sformatf("stack %0d longest wait in cycles at weights %0d:%0d", s, w0, w1),
           real'(ptm_arb_ref_stat(model, s, STAT_WAIT_CYCLES)), "cycles", "no target");
    if (share[s] < want * 0.99 || share[s] > want * 1.01)
      tb_error($sformatf("stack %0d share %0.5f, expected %0.5f within 1%%", s, share[s], want));
    if (waited > weight_used[1-s])
      tb_error($sformatf("stack %0d waited %0d flits, bound %0d", s, waited, weight_used[1-s]));
  end
endtask

task automatic case_latency();
  start();
  clear_measurements();
  for (int i = 0; i < 20; i++) begin
    int s = i % 2;
    flit_budget[s] = 1;
    stack_traffic(s, 1'b1, 0, 0, 1'b0);
    step(30);
    dllp_budget[s] = 1;
    dllps_on[s] = 1'b1;
    dllp_gap_pct[s] = 0;
    step(30);
    u_adapter.push_data(s);
    step(30);
    u_adapter.push_dllp(u_adapter.far_dllp(s), 1'b0);
    step(30);
  end
  rx_gap_pct = 30;
  figure("transmit beat latency, stack port to adapter port", real'(tx_latency_max[0] > tx_latency_max[1] ? tx_latency_max[0] : tx_latency_max[1]),
         "cycles", "target at most 2");
  figure("receive beat latency, adapter port to stack port", real'(rx_latency_max), "cycles",
         "target at most 2");
  figure("transmit DLLP latency, first beat to first beat", real'(dllp_tx_latency_max),
         "cycles", $sformatf("target at most %0d", 2 + DLLP_BEATS));
  figure("receive DLLP latency, first beat to first beat", real'(dllp_rx_latency_max),
         "cycles", $sformatf("target at most %0d", 2 + DLLP_BEATS));
  if (tx_latency_samples[0] + tx_latency_samples[1] < 40 || rx_latency_samples < 20 ||
      dllp_tx_latency_samples < 20 || dllp_rx_latency_samples < 20)
    tb_error($sformatf("too few latency samples: %0d %0d %0d %0d %0d", tx_latency_samples[0],
                       tx_latency_samples[1], rx_latency_samples, dllp_tx_latency_samples,
                       dllp_rx_latency_samples));
  if (tx_latency_max[0] > 2 || tx_latency_max[1] > 2) tb_error("transmit beat latency above 2");
  if (rx_latency_max > 2) tb_error("receive beat latency above 2");
  if (dllp_tx_latency_max > 2 + DLLP_BEATS) tb_error("transmit DLLP latency above target");
  if (dllp_rx_latency_max > 2 + DLLP_BEATS) tb_error("receive DLLP latency above target");
endtask

task automatic case_dllp_rate();
  int unsigned full[2];
  start();
  for (int s = 0; s < 2; s++) begin
    stack_traffic(s, 1'b1, 10, 10, 1'b1, 2 * DLLP_BEATS, 0);
    other_pct[s] = 100;
  end
  step(10000);
  for (int s = 0; s < 2; s++) dllps_on[s] = 1'b0;
  step(50);
  for (int s = 0; s < 2; s++) reg_read(reg_cnt(s, CNT_DLLP_FULL), full[s]);
  for (int s = 0; s < 2; s++) begin
    figure($sformatf("stack %0d DLLPs dropped with both stacks offering one every %0d cycles",
                     s, DLLP_BEATS), real'(ptm_arb_ref_stat(model, s, STAT_DLLP_DROPPED)),
           $sformatf("of %0d", ptm_arb_ref_stat(model, s, STAT_DLLP_ACCEPTED)), "target 0");
    if (full[s] != 0 || ptm_arb_ref_stat(model, s, STAT_DLLP_DROPPED) != 0)
      tb_error($sformatf("stack %0d dropped DLLPs at the full rate (CNT_DLLP_FULL %0d)", s,
                         full[s]));
    if (ptm_arb_ref_stat(model, s, STAT_DLLP_ACCEPTED) < 10000 / (2 * DLLP_BEATS) - 20)
      tb_error($sformatf("stack %0d sent too few DLLPs", s));
  end
endtask

task automatic case_dllp_replace();
  int unsigned replaced;
  longint stop;
  start();
  stack_traffic(0, 1'b1, 20, 20, 1'b1, DLLP_BEATS, 0);
  dllp_code_only[0] = FC_CODE[0];
  ofc_pct[0] = 50;
  stack_traffic(1, 1'b1, 20, 20, 1'b1, DLLP_BEATS, 0);
  // a lighter load now and then leaves one entry in the queue when the next one arrives
  stop = cycle + 40000;
  while (cycle < stop && ptm_arb_ref_stat(model, 0, STAT_REPLACED_AT_TAKE) < 5) begin
    dllp_interval[0] = test_rng.range(DLLP_BEATS, 3 * DLLP_BEATS);
    dllp_gap_pct[0] = test_rng.percent(50) ? 0 : 30;
    step(500);
  end
  dllp_interval[0] = DLLP_BEATS;
  dllp_gap_pct[0] = 0;
  step(2000);
  dllp_ofc_alternate[0] = 1'b1;
  step(2000);
  reg_read(reg_cnt(0, CNT_DLLP_REPLACED), replaced);
  figure("stack 0 DLLPs replaced in the queue", real'(replaced), "", "above 0");
  figure("stack 0 replacements met by a take at the same edge",
         real'(ptm_arb_ref_stat(model, 0, STAT_REPLACED_AT_TAKE)), "", "above 0");
  if (replaced == 0) tb_error("no DLLP was replaced");
  if (ptm_arb_ref_stat(model, 0, STAT_REPLACED_AT_TAKE) == 0)
    tb_error("no replacement met a take of the newest entry");
endtask

task automatic case_dllp_full();
  int unsigned full;
  start();
  stack_traffic(0, 1'b1, 20, 20, 1'b1, DLLP_BEATS, 0);
  other_pct[0] = 100;
  stack_traffic(1, 1'b1, 20, 20, 1'b1, DLLP_BEATS, 0);
  other_pct[1] = 100;
  step(3000);
  reg_read(reg_cnt(0, CNT_DLLP_FULL), full);
  figure("stack 0 DLLPs dropped on a full queue", real'(full), "", "above 0");
  if (full == 0) tb_error("no DLLP met a full queue");
  if (ptm_arb_ref_stat(model, 0, STAT_FULL_AFTER_TAKE) == 0)
    $display("note: no full queue met a take at the same edge");
endtask

task automatic case_bad_dllp();
  bad_dllp_e kinds[4] = '{BAD_UNMAPPED, BAD_ZERO, BAD_OFC_BIT31, BAD_OFC_CHANGE};
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 30, 10, 1'b1, 20, 0);
  for (int k = 0; k < 4; k++) begin
    for (int s = 0; s < 2; s++) begin
      step(40);
      dllp_bad[s] = kinds[k];
      step(40);
    end
  end
  // from the far end: unmapped, restored to zero, restored to bit 31 set
  u_adapter.push_dllp(32'h0012_3400 | UNMAPPED_CODE, 1'b0);
  step(20);
  u_adapter.push_dllp({24'h0, ZERO_CODE_WIRE}, 1'b0);
  step(20);
  u_adapter.push_dllp(32'h8000_1100 | FC_CODE[0], 1'b1);
  step(20);
  quiesce();
  read_registers();
  for (int s = 0; s < 2; s++) begin
    expect_counter(s, CNT_DLLP_UNMAPPED, 1, "CNT_DLLP_UNMAPPED");
    expect_counter(s, CNT_DLLP_MALFORMED, 2, "CNT_DLLP_MALFORMED");
    expect_counter(s, CNT_DLLP_OFC_CHANGE, DLLP_BEATS > 1 ? 1 : 0, "CNT_DLLP_OFC_CHANGE");
    expect_counter(s, CNT_RX_DLLP_MALFORMED, 1, "CNT_RX_DLLP_MALFORMED");
    if (!(err_status & err_bit(s, ERR_DLLP_MALFORMED)) ||
        !(err_status & err_bit(s, ERR_DLLP_UNMAPPED)) ||
        !(err_status & err_bit(s, ERR_RX_DLLP_MALFORMED)))
      tb_error($sformatf("ERR_STATUS %05x misses a class of stack %0d", err_status, s));
  end
  if (rx_unmapped_count != 1) tb_error($sformatf("CNT_RX_UNMAPPED reads %0d", rx_unmapped_count));
  if (!(err_status & ERR_RX_UNMAPPED)) tb_error("ERR_RX_UNMAPPED not set");
endtask

task automatic case_stack_bits();
  start();
  for (int s = 0; s < 2; s++) begin
    stack_traffic(s, 1'b1, 20, 20, 1'b0);
    bad_bits[s] = 6;
  end
  rx_traffic(1'b1);
  step(2000);
  quiesce();
  read_registers();
  for (int s = 0; s < 2; s++) begin
    expect_counter(s, CNT_FLIT_BITS, 6, "CNT_FLIT_BITS");
    if (!(err_status & err_bit(s, ERR_FLIT_BITS)))
      tb_error($sformatf("ERR_FLIT_BITS of stack %0d not set", s));
  end
endtask

task automatic case_map_refused();
  int unsigned value;
  int unsigned err;
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1);
  // a row of an Active stack
  reg_write(reg_map(0), bench_row(0) ^ 'h0000_0100, 4'hF, 1'b1);
  reg_read(reg_map(0), value);
  if (value != bench_row(0)) tb_error($sformatf("refused write changed MAP(0) to %08x", value));
  reg_read(ARB_REG_ERR_STATUS, err);
  if (!(err & ERR_MAP_REFUSED)) tb_error("ERR_MAP_REFUSED not set by a refused write");
  reg_write(ARB_REG_ERR_STATUS, ERR_MAP_REFUSED);
  // an invalid row made to name an Active stack, also through one byte lane
  reg_write(reg_map(7), map_row(1, 1'b0, 1'b0, 'h40, 'hF0, 'h00), 4'hF, 1'b1);
  reg_write(reg_map(7), MAP_VALID, 4'h8, 1'b1);
  reg_read(reg_map(7), value);
  if (value != 0) tb_error($sformatf("refused write changed MAP(7) to %08x", value));
  // a row of a stack in Reset may be written, unless it would name an Active one
  set_enables(2'b01);
  wait_active(1, 1'b0);
  reg_write(reg_map(7), map_row(1, 1'b0, 1'b0, 'h40, 'hF0, 'h00));
  reg_read(reg_map(7), value);
  if (value != map_row(1, 1'b0, 1'b0, 'h40, 'hF0, 'h00))
    tb_error($sformatf("MAP(7) reads %08x after an allowed write", value));
  reg_write(reg_map(7), map_row(0, 1'b0, 1'b0, 'h40, 'hF0, 'h00), 4'hF, 1'b1);
  reg_write(reg_map(7), 0);
  reg_write(reg_map(5), bench_row(5) & ~MAP_REPLACE, 4'h8);
  reg_write(reg_map(5), bench_row(5));
  // addresses outside the map
  reg_write(12'h018, 0, 4'hF, 1'b1);
  reg_write(12'h003, 0, 4'hF, 1'b1);
  reg_write(12'h14C, 0, 4'hF, 1'b1);
  reg_read(12'h0A0, value);
  reg_read(12'h1CC, value);
  reg_read(12'h081, value);
  set_enables(2'b11);
  wait_active(1);
  step(500);
  reg_read(ARB_REG_ERR_STATUS, err);
  if (!(err & ERR_MAP_REFUSED)) tb_error("ERR_MAP_REFUSED not set by the later refusals");
endtask

task automatic case_weight_change();
  int pairs[6][2] = '{'{1, 1}, '{4, 1}, '{1, 7}, '{15, 0}, '{0, 15}, '{3, 2}};
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 0, 0, 1'b0);
  ad_stall_pct = 10;
  for (int p = 0; p < 6; p++) begin
    longint first[2];
    for (int s = 0; s < 2; s++) first[s] = ad_flits[s];
    set_weights(pairs[p][0], pairs[p][1]);
    step(1500);
    figure($sformatf("stack 0 share after WEIGHT %0d:%0d", pairs[p][0], pairs[p][1]),
           real'(ad_flits[0] - first[0]) /
               real'(ad_flits[0] - first[0] + ad_flits[1] - first[1] + 1), "", "no target");
  end
endtask

task automatic case_disable();
  start();
  stack_traffic(0, 1'b1, 10, 10, 1'b1, 4 * DLLP_BEATS, 0);
  other_pct[0] = 100;
  stack_traffic(1, 1'b1, 10, 10, 1'b1, 4 * DLLP_BEATS, 20);
  rx_traffic(1'b1);
  step(500);
  repeat (3) begin
    // in the middle of a flit
    beat1_hold[1] = 1'b1;
    step(20);
    set_enables(2'b01);
    beat1_hold[1] = 1'b0;
    step(test_rng.range(10, 200));
    set_enables(2'b11);
    wait_active(1);
    step(200);
    // in the middle of a DLLP
    dllp_hold_last[1] = 1'b1;
    step(3 * DLLP_BEATS + 20);
    set_enables(2'b01);
    dllp_hold_last[1] = 1'b0;
    step(test_rng.range(10, 200));
    set_enables(2'b11);
    wait_active(1);
    step(200);
    // quickly twice
    set_enables(2'b01);
    set_enables(2'b11);
    set_enables(2'b01);
    set_enables(2'b11);
    wait_active(1);
    step(300);
  end
  quiesce();
  read_registers();
  expect_counter(0, CNT_FLIT_FLUSH, 0, "CNT_FLIT_FLUSH");
  expect_counter(0, CNT_DLLP_FLUSH, 0, "CNT_DLLP_FLUSH");
  expect_counter(0, CNT_DLLP_FULL, 0, "CNT_DLLP_FULL");
  if (ad_seq_gaps[0] != 0 || ad_dllp_gaps[0] != 0)
    tb_error($sformatf("stack 0 lost flits or DLLPs: %0d flit gaps, %0d DLLP gaps",
                       ad_seq_gaps[0], ad_dllp_gaps[0]));
  if (counter[1][CNT_FLIT_FLUSH] == 0) tb_error("no flit of stack 1 was flushed");
  if (counter[1][CNT_DLLP_FLUSH] == 0) tb_error("no DLLP of stack 1 was flushed");
endtask

task automatic case_msg_bad();
  int unsigned partial;
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1);
  rx_traffic(1'b1);
  step(300);
  // unknown codes and a second ACTIVE to an Active stack
  u_adapter.push_message(0, 'h07);
  u_adapter.push_message(1, 'hFF);
  u_adapter.push_message(0, MSG_ACTIVE);
  step(300);
  // a RESET to a stack that holds the far ACTIVE but has not sent its own
  set_enables(2'b01);
  step(300);
  u_adapter.push_message(1, MSG_RESET);
  step(100);
  u_adapter.push_message(1, MSG_ACTIVE);
  step(100);
  // a beat 0 whose beat 1 never comes
  u_adapter.push_lone_beat0(0);
  step(100);
  set_enables(2'b11);
  far_enable[1] = 1'b0;
  step(300);
  far_enable[1] = 1'b1;
  wait_active(1);
  wait_active(0);
  step(500);
  reg_read(ARB_REG_CNT_RX_PARTIAL, partial);
  if (partial != 1) tb_error($sformatf("CNT_RX_PARTIAL reads %0d", partial));
  quiesce();
  read_registers();
  if (counter[0][CNT_MSG_BAD] < 1 || counter[1][CNT_MSG_BAD] < 1)
    tb_error("an unknown message code was not counted in CNT_MSG_BAD");
endtask

// the output register holds beat 1 of a flit whose beat 0 transferred
task automatic hold_half_flit();
  int waited = 0;
  while (!(ad_lp_valid && ad_pl_trdy && !ad_lp_data[6]) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  @(negedge clk);
  ad_stall_hold = 1'b1;
  step(3);
endtask

task automatic hold_half_dllp();
  int waited = 0;
  while (!ad_lp_dllp_valid && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic case_link_event(int down_state);
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 10, 10, 1'b1, DLLP_BEATS + 2, 0);
  rx_traffic(1'b1);
  ad_stall_pct = 20;
  for (int round = 0; round < 6; round++) begin
    step(test_rng.range(100, 400));
    case (round % 3)
      0: hold_half_flit();
      1: hold_half_dllp();
      default: ;
    endcase
    @(negedge clk);
    adapter_state = round == 5 && down_state != LINK_RETRAIN ? LINK_ERROR : down_state;
    ad_stall_hold = 1'b0;
    step(test_rng.range(4, 40));
    adapter_state = LINK_ACTIVE;
    if (down_state != LINK_RETRAIN) begin
      wait_active(0);
      wait_active(1);
    end
  end
  step(500);
  $display("link events: %0d flits and %0d DLLPs cut at the adapter", flits_cut, dllps_cut);
  if (down_state != LINK_RETRAIN && flits_cut == 0) tb_error("no flit was cut by a link reset");
  if (down_state != LINK_RETRAIN && DLLP_BEATS > 1 && dllps_cut == 0)
    tb_error("no DLLP was cut by a link reset");
  if (down_state == LINK_RETRAIN) begin
    quiesce();
    read_registers();
    for (int s = 0; s < 2; s++) begin
      expect_counter(s, CNT_FLIT_FLUSH, 0, "CNT_FLIT_FLUSH");
      expect_counter(s, CNT_DLLP_FLUSH, 0, "CNT_DLLP_FLUSH");
    end
  end
endtask

task automatic expect_read(int unsigned addr, int unsigned want, string what);
  int unsigned value;
  reg_read(addr, value);
  if (value != want) tb_error($sformatf("%s: %03x reads %08x, expected %08x", what, addr, value, want));
endtask

task automatic case_registers();
  int unsigned value;
  int unsigned outside[6] = '{12'h018, 12'h048, 12'h0A0, 12'h14C, 12'h1CC, 12'hFFC};
  reset_dut();
  // reset values
  expect_read(ARB_REG_ID, ID_VALUE, "ID");
  expect_read(ARB_REG_CTRL, 0, "CTRL after reset");
  expect_read(ARB_REG_STATUS, 0, "STATUS after reset");
  expect_read(ARB_REG_IRQ_EN, 0, "IRQ_EN after reset");
  expect_read(ARB_REG_ERR_STATUS, 0, "ERR_STATUS after reset");
  expect_read(ARB_REG_WEIGHT, 32'h0000_0101, "WEIGHT after reset");
  for (int row = 0; row < 8; row++) expect_read(reg_map(row), 0, "MAP after reset");
  // writable bits, byte lanes, a weight of 0
  reg_write(ARB_REG_CTRL, 32'hFFFF_FFFF);
  expect_read(ARB_REG_CTRL, 3, "CTRL written with ones");
  reg_write(ARB_REG_CTRL, 32'h0000_0002, 4'h2);
  expect_read(ARB_REG_CTRL, 3, "CTRL written through lane 1 only");
  reg_write(ARB_REG_CTRL, 0);
  reg_write(ARB_REG_WEIGHT, 32'hFFFF_FFFF);
  expect_read(ARB_REG_WEIGHT, 32'h0000_0F0F, "WEIGHT written with ones");
  reg_write(ARB_REG_WEIGHT, 32'h0000_0500, 4'h2);
  expect_read(ARB_REG_WEIGHT, 32'h0000_050F, "WEIGHT written through lane 1");
  reg_write(ARB_REG_WEIGHT, 0);
  expect_read(ARB_REG_WEIGHT, 32'h0000_0101, "WEIGHT written with 0");
  reg_write(ARB_REG_IRQ_EN, 32'hFFFF_FFFF);
  expect_read(ARB_REG_IRQ_EN, ERR_ALL, "IRQ_EN written with ones");
  reg_write(ARB_REG_IRQ_EN, 0, 4'h4);
  expect_read(ARB_REG_IRQ_EN, ERR_ALL & 32'h0000_FFFF, "IRQ_EN lane 2 cleared");
  reg_write(reg_map(3), 32'hFFFF_FFFF);
  expect_read(reg_map(3), 32'hF0FF_FFFF, "MAP written with ones");
  reg_write(reg_map(3), 0);
  // read-only registers ignore writes
  reg_write(ARB_REG_ID, 0);
  reg_write(ARB_REG_STATUS, 32'hFFFF_FFFF);
  expect_read(ARB_REG_ID, ID_VALUE, "ID after a write");
  expect_read(ARB_REG_STATUS, 0, "STATUS after a write");
  // addresses outside the map and not word-aligned
  foreach (outside[i]) begin
    reg_write(outside[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    reg_read(outside[i], value);
  end
  reg_write(ARB_REG_CTRL + 1, 3, 4'hF, 1'b1);
  expect_read(ARB_REG_CTRL, 0, "CTRL after a misaligned write");
  reg_read(ARB_REG_WEIGHT + 2, value);

  // errors, irq and W1C
  program_map();
  reg_write(ARB_REG_IRQ_EN, err_bit(0, ERR_DLLP_UNMAPPED));
  adapter_state = LINK_ACTIVE;
  step(5);
  reg_write(ARB_REG_CTRL, 3);
  link_up();
  stack_traffic(0, 1'b1, 30, 10, 1'b1, 20, 0);
  dllp_bad[0] = BAD_UNMAPPED;
  step(100);
  if (!irq) tb_error("irq low with ERR_DLLP_UNMAPPED of stack 0 set and enabled");
  reg_write(ARB_REG_ERR_STATUS, 32'hFFFF_FFFF, 4'hE);
  step(3);
  if (!irq) tb_error("irq fell after a W1C write that missed the bit's byte lane");
  reg_write(ARB_REG_ERR_STATUS, err_bit(0, ERR_DLLP_UNMAPPED));
  step(3);
  if (irq) tb_error("irq high after the only enabled error was cleared");
  expect_read(ARB_REG_ERR_STATUS, 0, "ERR_STATUS after W1C");
  dllp_bad[1] = BAD_ZERO;
  step(100);
  if (irq) tb_error("irq high for a class that IRQ_EN does not enable");
  // a write with no byte lanes still clears a counter
  reg_write(reg_cnt(0, CNT_MSG_TX), 32'hFFFF_FFFF, 4'h0);
  expect_read(reg_cnt(0, CNT_MSG_TX), 0, "counter after a write");
  reg_write(ARB_REG_CNT_RX_UNMAPPED, 0, 4'h0);
  step(200);
endtask

function automatic void clear_tallies();
  for (int s = 0; s < 2; s++) begin
    beats0_accepted[s] = 0;
    ad_flits_total[s] = 0;
    ad_dllps[s] = 0;
    delivered[s] = 0;
    rx_dllps_delivered[s] = 0;
    rx_data_flits[s] = 0;
    dllps_sent[s] = 0;
  end
  rx_dllps_all = 0;
endfunction

task automatic expect_status(int stack, bit sent, bit got, string when);
  int unsigned status;
  reg_read(ARB_REG_STATUS, status);
  if (status[8+stack] != sent || status[12+stack] != got || status[4+stack] != (sent && got))
    tb_error($sformatf("%s: STATUS %08x, expected stack %0d sent %0d got %0d", when, status,
                       stack, sent, got));
endtask

task automatic expect_messages(int stack, int unsigned active_count, int unsigned reset_count,
                               string when);
  if (ad_messages[stack][1] != active_count || ad_messages[stack][2] != reset_count)
    tb_error($sformatf("%s: stack %0d sent %0d ACTIVE and %0d RESET, expected %0d and %0d", when,
                       stack, ad_messages[stack][1], ad_messages[stack][2], active_count,
                       reset_count));
endtask

// The end under test is A; the adapter model plays B, scripted here.
task automatic case_handshake();
  int unsigned bad;
  start(1, 1, 2'b01);
  stack_traffic(0, 1'b1);
  rx_flits_on[0] = 1'b1;
  for (int s = 0; s < 2; s++) ad_messages[s] = '{0, 0, 0, 0};

  // a far ACTIVE before ours, then ours makes the stack Active at once
  step(100);
  expect_status(1, 1'b0, 1'b1, "far ACTIVE held while disabled");
  set_enables(2'b11);
  wait_active(1, 1'b1, 50);
  step(5);
  expect_messages(1, 1, 0, "enable with a far ACTIVE held");

  // disabled and left disabled: B answers our RESET with a new ACTIVE, which is held
  set_enables(2'b01);
  step(200);
  expect_messages(1, 1, 1, "disable of an Active stack");
  expect_status(1, 1'b0, 1'b1, "after the far end answered the RESET");

  // B disabled with its ACTIVE standing: ours pairs with it, B ends that session with a RESET,
  // and our next ACTIVE waits at B; withdrawn and renewed locally, it is not sent again
  far_enable[1] = 1'b0;
  set_enables(2'b11);
  step(200);
  expect_messages(1, 3, 1, "ACTIVE to a disabled far end");
  expect_status(1, 1'b1, 1'b0, "waiting for the far ACTIVE");
  set_enables(2'b01);
  step(20);
  set_enables(2'b11);
  step(100);
  expect_messages(1, 3, 1, "disable and enable while waiting");
  far_enable[1] = 1'b1;
  wait_active(1, 1'b1, 300);

  // a waiting end disabled when the far ACTIVE arrives sends RESET at once, never Active
  far_enable[1] = 1'b0;
  set_enables(2'b01);
  step(200);
  set_enables(2'b11);
  step(100);
  expect_status(1, 1'b1, 1'b0, "waiting again");
  set_enables(2'b01);
  step(20);
  far_enable[1] = 1'b1;
  for (int i = 0; i < 300; i++) begin
    @(posedge clk);
    if (s_pl_state_sts[1] != LINK_RESET) tb_error("stack 1 went Active while disabled");
  end
  expect_status(1, 1'b0, 1'b1, "after the far ACTIVE met a disabled waiting end");
  set_enables(2'b11);
  wait_active(1, 1'b1, 300);

  // disable and enable while grants wait for Active: RESET, then ACTIVE
  step(100);
  begin
    int unsigned before_active = ad_messages[1][1];
    int unsigned before_reset = ad_messages[1][2];
    adapter_state = LINK_RETRAIN;
    step(5);
    set_enables(2'b01);
    set_enables(2'b11);
    step(5);
    adapter_state = LINK_ACTIVE;
    wait_active(1, 1'b0, 100);
    wait_active(1, 1'b1, 300);
    expect_messages(1, before_active + 1, before_reset + 1, "re-enable while a RESET waits");
  end

  // an ACTIVE owed and withdrawn during Retrain is never sent
  set_enables(2'b01);
  step(200);
  begin
    int unsigned before_active = ad_messages[1][1];
    int unsigned before_reset = ad_messages[1][2];
    adapter_state = LINK_RETRAIN;
    step(5);
    set_enables(2'b11);
    set_enables(2'b01);
    step(5);
    adapter_state = LINK_ACTIVE;
    step(200);
    expect_messages(1, before_active, before_reset, "enable withdrawn during Retrain");
  end

  // a link reset while a RESET is owed: the RESET is never sent
  set_enables(2'b11);
  wait_active(1, 1'b1, 300);
  begin
    int unsigned before_reset = ad_messages[1][2];
    adapter_state = LINK_RETRAIN;
    step(5);
    set_enables(2'b01);
    step(5);
    adapter_state = LINK_RESET;
    step(20);
    adapter_state = LINK_ACTIVE;
    step(200);
    expect_messages(1, ad_messages[1][1], before_reset, "link reset with a RESET owed");
  end
  set_enables(2'b11);
  wait_active(0, 1'b1, 300);
  wait_active(1, 1'b1, 300);
  step(300);
  reg_read(reg_cnt(1, CNT_MSG_BAD), bad);
  if (bad != 0) tb_error($sformatf("stack 1 counted %0d bad messages from a correct far end", bad));
endtask

task automatic case_reset();
  int unsigned value;
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 10, 10, 1'b1, 10, 10);
  rx_traffic(1'b1);
  step(777);
  // rst_n in mid-traffic, with a read whose access phase is the first cycle after reset
  @(negedge clk);
  rst_n = 1'b0;
  adapter_state = LINK_RESET;
  for (int s = 0; s < 2; s++) offer_in_reset[s] = 1'b1;
  step(3);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = 12'(ARB_REG_WEIGHT);
  step(1);
  rst_n = 1'b1;
  penable = 1'b1;
  @(posedge clk);
  if (!pready || pslverr) tb_error("the access in the first cycle after reset did not complete");
  if (prdata != 32'h0000_0101)
    tb_error($sformatf("WEIGHT reads %08x in the first cycle after reset", prdata));
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  step(5);
  for (int s = 0; s < 2; s++) offer_in_reset[s] = 1'b0;
  clear_tallies();
  reg_read(ARB_REG_CTRL, value);
  program_map();
  reg_write(ARB_REG_CTRL, 3);
  link_up();
  step(2000);
endtask

// counts and error bits of every kind the bench can raise
task automatic raise_errors();
  for (int s = 0; s < 2; s++) begin
    bad_bits[s] = 1;
    dllp_bad[s] = BAD_UNMAPPED;
  end
  u_adapter.push_message(0, 'h07);
  u_adapter.push_lone_beat0(1);
  u_adapter.push_dllp(32'h0012_3400 | UNMAPPED_CODE, 1'b0);
  reg_write(reg_map(0), bench_row(0) ^ 'h0000_0100, 4'hF, 1'b1);
endtask

task automatic expect_raised();
  int unsigned want = ERR_RX_UNMAPPED | ERR_RX_PARTIAL | ERR_MAP_REFUSED |
      err_bit(0, ERR_MSG_BAD);
  int unsigned value;
  for (int s = 0; s < 2; s++) want |= err_bit(s, ERR_FLIT_BITS) | err_bit(s, ERR_DLLP_UNMAPPED);
  reg_read(ARB_REG_ERR_STATUS, value);
  if ((value & want) != want)
    tb_error($sformatf("before reset: ERR_STATUS %05x lacks %05x", value, want & ~value));
  reg_read(ARB_REG_STATUS, value);
  if (value[5:4] != 2'b11) tb_error($sformatf("before reset: STATUS %08x", value));
  reg_read(ARB_REG_CNT_RX_UNMAPPED, value);
  if (value == 0) tb_error("before reset: CNT_RX_UNMAPPED reads 0");
  reg_read(ARB_REG_CNT_RX_PARTIAL, value);
  if (value == 0) tb_error("before reset: CNT_RX_PARTIAL reads 0");
  for (int s = 0; s < 2; s++) begin
    reg_read(reg_cnt(s, CNT_FLIT_TX), value);
    if (value == 0) tb_error($sformatf("before reset: stack %0d CNT_FLIT_TX reads 0", s));
  end
  if (!irq) tb_error("before reset: irq low");
endtask

task automatic expect_reset_values(int unsigned weight);
  expect_read(ARB_REG_ID, ID_VALUE, "ID after reset");
  expect_read(ARB_REG_CTRL, 0, "CTRL after reset");
  expect_read(ARB_REG_STATUS, 0, "STATUS after reset");
  expect_read(ARB_REG_IRQ_EN, 0, "IRQ_EN after reset");
  expect_read(ARB_REG_ERR_STATUS, 0, "ERR_STATUS after reset");
  expect_read(ARB_REG_WEIGHT, weight, "WEIGHT after reset");
  expect_read(ARB_REG_CNT_RX_UNMAPPED, 0, "CNT_RX_UNMAPPED after reset");
  expect_read(ARB_REG_CNT_RX_PARTIAL, 0, "CNT_RX_PARTIAL after reset");
  for (int row = 0; row < 8; row++)
    expect_read(reg_map(row), 0, $sformatf("MAP(%0d) after reset", row));
  for (int s = 0; s < 2; s++)
    for (int k = 0; k < STACK_COUNTERS; k++)
      expect_read(reg_cnt(s, k), 0, $sformatf("stack %0d counter %0d after reset", s, k));
  if (irq) tb_error("irq high after reset");
endtask

// rst_n low for exactly one edge, with the setup phase of an access in that cycle
task automatic pulse_reset(bit write, int unsigned addr, int unsigned data,
                           int unsigned read_want);
  @(negedge clk);
  rst_n = 1'b0;
  adapter_state = LINK_RESET;
  for (int s = 0; s < 2; s++) offer_in_reset[s] = 1'b1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = 12'(addr);
  pwdata = data;
  pstrb = 4'hF;

  @(negedge clk);
  rst_n = 1'b1;
  penable = 1'b1;
  @(posedge clk);
  if (!pready || pslverr)
    tb_error($sformatf("access to %03x in the first cycle after a one-cycle reset: pready %0d pslverr %0d",
                       addr, pready, pslverr));
  if (!write && prdata != read_want)
    tb_error($sformatf("%03x reads %08x in the first cycle after a one-cycle reset, expected %08x",
                       addr, prdata, read_want));
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  step(5);
  for (int s = 0; s < 2; s++) offer_in_reset[s] = 1'b0;
  clear_tallies();
endtask

task automatic bring_up_again();
  program_map();
  reg_write(ARB_REG_IRQ_EN, ERR_ALL);
  adapter_state = LINK_ACTIVE;
  step(5);
  reg_write(ARB_REG_CTRL, 3);
  link_up();
endtask

task automatic case_reset_one_cycle();
  start(5, 3);
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 10, 10, 1'b1, 10, 10);
  rx_traffic(1'b1);

  // a read of a counter that held counts
  step(300);
  raise_errors();
  step(400);
  expect_raised();
  step(37);
  pulse_reset(1'b0, reg_cnt(0, CNT_FLIT_TX), 0, 0);
  expect_reset_values(32'h0000_0101);

  // a write in the first cycle, the second time
  bring_up_again();
  set_weights(5, 3);
  step(300);
  raise_errors();
  step(400);
  expect_raised();
  step(41);
  pulse_reset(1'b1, ARB_REG_WEIGHT, 32'h0000_0702, 0);
  weight_used = '{2, 7};
  expect_reset_values(32'h0000_0702);

  bring_up_again();
  step(2000);
endtask

task automatic case_rx_drop();
  start();
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1);
  rx_traffic(1'b1);
  step(300);
  set_enables(2'b01);
  wait_active(1, 1'b0);
  step(200);
  // flits and DLLPs of an old session
  far_answer = 1'b0;
  for (int i = 0; i < 5; i++) begin
    u_adapter.push_data(1);
    u_adapter.push_dllp(u_adapter.far_dllp(1), 1'b0);
    step(20);
  end
  step(100);
  far_answer = 1'b1;
  set_enables(2'b11);
  wait_active(1);
  step(500);
  quiesce();
  read_registers();
  if (counter[1][CNT_FLIT_RX_DROP] < 5) tb_error("stale flits were not dropped and counted");
  if (counter[1][CNT_RX_DLLP_DROP] < 5) tb_error("stale DLLPs were not dropped and counted");
  if (!(err_status & err_bit(1, ERR_RX_DROP))) tb_error("ERR_RX_DROP of stack 1 not set");
endtask

task automatic case_nio();
  int high[2];
  start(1, 1, 2'b01);
  stack_traffic(0, 1'b1);
  nio_pct = 20;
  for (int phase = 0; phase < 3; phase++) begin
    high = '{0, 0};
    if (phase == 1) begin
      set_enables(2'b11);
      wait_active(1);
    end else if (phase == 2) begin
      set_enables(2'b10);
      wait_active(0, 1'b0);
      // the request of the last Active cycle still reaches the stack
      step(2);
    end
    repeat (1500) begin
      @(posedge clk);
      for (int s = 0; s < 2; s++) if (s_pl_nio_req[s]) high[s]++;
    end
    $display("nio phase %0d: cycles with s0_pl_nio_req %0d, s1_pl_nio_req %0d", phase, high[0],
             high[1]);
    if (phase == 0 && (high[0] == 0 || high[1] != 0)) tb_error("nio fan-out wrong in phase 0");
    if (phase == 1 && (high[0] == 0 || high[1] == 0)) tb_error("nio fan-out wrong in phase 1");
    if (phase == 2 && (high[0] != 0 || high[1] == 0)) tb_error("nio fan-out wrong in phase 2");
  end
endtask

task automatic run_case(string test);
  case (test)
    "arb_smoke": case_smoke();
    "arb_random", "arb_random_w32": case_random(60000);
    "arb_random_init": case_random(15000);
    "arb_throughput_one": measure_throughput(2'b01, "stack 0 alone");
    "arb_throughput_both": measure_throughput(2'b11, "both stacks");
    "arb_share_1_1": case_share(1, 1);
    "arb_share_3_1": case_share(3, 1);
    "arb_share_15_1": case_share(15, 1);
    "arb_latency", "arb_latency_w32": case_latency();
    "arb_dllp_rate", "arb_dllp_rate_w32": case_dllp_rate();
    "arb_dllp_replace": case_dllp_replace();
    "arb_dllp_full", "arb_dllp_full_w32": case_dllp_full();
    "arb_bad_dllp", "arb_bad_dllp_w32": case_bad_dllp();
    "arb_stack_bits": case_stack_bits();
    "arb_map_refused": case_map_refused();
    "arb_weight_change": case_weight_change();
    "arb_disable": case_disable();
    "arb_msg_bad": case_msg_bad();
    "arb_link_reset": case_link_event(LINK_RESET);
    "arb_retrain": case_link_event(LINK_RETRAIN);
    "arb_reset": case_reset();
    "arb_rx_drop": case_rx_drop();
    "arb_nio": case_nio();
    "arb_handshake": case_handshake();
    "arb_registers": case_registers();
    "arb_reset_init": case_reset();
    "arb_reset_one_cycle": case_reset_one_cycle();
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
