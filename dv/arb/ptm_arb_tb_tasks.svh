// Bring-up, register access, traffic settings and end-of-test checks, included in ptm_arb_tb

ptm_arb_rng test_rng;
int weight_used[2];

function automatic void defaults();
  for (int s = 0; s < 2; s++) begin
    flits_on[s] = 1'b0;
    flit_gap_pct[s] = 0;
    beat_gap_pct[s] = 0;
    beat1_hold[s] = 1'b0;
    bad_bits[s] = 0;
    dllps_on[s] = 1'b0;
    dllp_interval[s] = 8;
    dllp_gap_pct[s] = 0;
    ofc_pct[s] = 30;
    other_pct[s] = 20;
    dllp_code_only[s] = -1;
    dllp_ofc_alternate[s] = 1'b0;
    dllp_bad[s] = BAD_NONE;
    dllp_hold_last[s] = 1'b0;
    flit_budget[s] = 0;
    dllp_budget[s] = 0;
    offer_in_reset[s] = 1'b0;
    rx_flits_on[s] = 1'b0;
    rx_dllps_on[s] = 1'b0;
    far_enable[s] = 1'b1;
    weight_used[s] = 1;
  end
  adapter_state = LINK_RESET;
  ad_stall_pct = 0;
  ad_stall_hold = 1'b0;
  nio_pct = 0;
  rx_gap_pct = 30;
  rx_dllp_gap_pct = 50;
  rx_ofc_pct = 30;
  rx_in_retrain = 1'b1;
  test_rng = new(longint'(seed) * 1000 + 5);
  clear_measurements();
endfunction

task automatic step(int cycles);
  repeat (cycles) @(negedge clk);
endtask

//----------------------------------------------------------------------------
// APB
//----------------------------------------------------------------------------

task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                   input bit [3:0] strobe, output int unsigned rdata, output bit error);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = 12'(addr);
  pwdata = data;
  pstrb = strobe;
  @(negedge clk);
  penable = 1'b1;
  do @(posedge clk); while (!pready);
  rdata = prdata;
  error = pslverr;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
endtask

task automatic reg_write(int unsigned addr, int unsigned data, bit [3:0] strobe = 4'hF,
                         bit expect_error = 1'b0);
  int unsigned rdata;
  bit error;
  apb(1'b1, addr, data, strobe, rdata, error);
  if (error != expect_error)
    tb_error($sformatf("write of %08x to %03x: pslverr %0d, expected %0d", data, addr, error,
                       expect_error));
endtask

task automatic reg_read(int unsigned addr, output int unsigned data);
  bit error;
  apb(1'b0, addr, 0, 4'h0, data, error);
endtask

//----------------------------------------------------------------------------
// bring-up
//----------------------------------------------------------------------------

function automatic int unsigned bench_row(int row);
  case (row)
    0: return map_row(0, 1'b0, 1'b1, 'h80, 'h84, 'h00);
    1: return map_row(0, 1'b1, 1'b1, 'h80, 'h84, 'h00);
    2: return map_row(1, 1'b0, 1'b1, 'h80, 'h84, 'h04);
    3: return map_row(1, 1'b1, 1'b1, 'h80, 'h84, 'h04);
    4: return map_row(0, 1'b0, 1'b0, 'h20, 'hFC, 'h00);
    5: return map_row(1, 1'b0, 1'b0, 'h20, 'hFC, 'h08);
    6: return map_row(1, 1'b0, 1'b0, 'h00, 'hFF, ZERO_CODE_WIRE);
    default: return 0;
  endcase
endfunction

task automatic reset_dut(int cycles = 4);
  @(negedge clk);
  rst_n = 1'b0;
  adapter_state = LINK_RESET;
  step(cycles);
  rst_n = 1'b1;
endtask

task automatic program_map();
  for (int row = 0; row < 8; row++) begin
    reg_write(reg_map(row), bench_row(row));
    ptm_arb_ref_map_write(far_map, row, bench_row(row));
  end
endtask

task automatic set_weights(int w0, int w1);
  reg_write(ARB_REG_WEIGHT, (w0 & 'hF) | ((w1 & 'hF) << 8));
  weight_used[0] = w0 == 0 ? 1 : w0;
  weight_used[1] = w1 == 0 ? 1 : w1;
endtask

task automatic wait_active(int stack, bit want = 1'b1, int bound = 2000);
  int waited = 0;
  while ((s_pl_state_sts[stack] != LINK_RESET) != want) begin
    step(1);
    waited++;
    if (waited > bound) begin
      tb_error($sformatf("stack %0d did not %s within %0d cycles", stack,
                         want ? "go Active" : "go to Reset", bound));
      return;
    end
  end
endtask

task automatic link_up(bit [1:0] stacks = 2'b11);
  adapter_state = LINK_ACTIVE;
  for (int s = 0; s < 2; s++) if (stacks[s]) wait_active(s);
endtask

// The stacks are enabled either before the adapter goes Active, so their ACTIVE messages wait
// for the first start edge, or a few cycles after.
task automatic start(int w0 = 1, int w1 = 1, bit [1:0] enables = 2'b11, bit enable_first = 1'b0);
  reset_dut();
  program_map();
  set_weights(w0, w1);
  reg_write(ARB_REG_IRQ_EN, ERR_ALL);
  if (enable_first) begin
    reg_write(ARB_REG_CTRL, enables);
    step(5);
  end else begin
    adapter_state = LINK_ACTIVE;
    step(5);
    reg_write(ARB_REG_CTRL, enables);
  end
  link_up(enables);
endtask

task automatic set_enables(bit [1:0] enables);
  reg_write(ARB_REG_CTRL, enables);
endtask

task automatic stack_traffic(int stack, bit on, int flit_gap = 20, int beat_gap = 20,
                             bit dllps = 1'b1, int interval = 12, int dllp_gap = 20);
  flits_on[stack] = on;
  flit_gap_pct[stack] = flit_gap;
  beat_gap_pct[stack] = beat_gap;
  dllps_on[stack] = on && dllps;
  dllp_interval[stack] = interval;
  dllp_gap_pct[stack] = dllp_gap;
endtask

task automatic rx_traffic(bit on);
  for (int s = 0; s < 2; s++) begin
    rx_flits_on[s] = on;
    rx_dllps_on[s] = on;
  end
endtask

//----------------------------------------------------------------------------
// end of a test
//----------------------------------------------------------------------------

task automatic quiesce();
  for (int s = 0; s < 2; s++) begin
    flits_on[s] = 1'b0;
    dllps_on[s] = 1'b0;
    beat1_hold[s] = 1'b0;
    dllp_hold_last[s] = 1'b0;
    offer_in_reset[s] = 1'b0;
    rx_flits_on[s] = 1'b0;
    rx_dllps_on[s] = 1'b0;
  end
  ad_stall_hold = 1'b0;
  ad_stall_pct = 0;
  nio_pct = 0;
  if (adapter_state != LINK_ACTIVE) adapter_state = LINK_ACTIVE;
  step(400);
endtask

int unsigned counter[2][32];
int unsigned rx_unmapped_count;
int unsigned rx_partial_count;
int unsigned err_status;

task automatic read_registers();
  int unsigned value;
  reg_read(ARB_REG_ID, value);
  if (value != ID_VALUE) tb_error($sformatf("ID reads %08x", value));
  reg_read(ARB_REG_CTRL, value);
  reg_read(ARB_REG_STATUS, value);
  reg_read(ARB_REG_IRQ_EN, value);
  reg_read(ARB_REG_WEIGHT, value);
  reg_read(ARB_REG_ERR_STATUS, err_status);
  reg_read(ARB_REG_CNT_RX_UNMAPPED, rx_unmapped_count);
  reg_read(ARB_REG_CNT_RX_PARTIAL, rx_partial_count);
  for (int row = 0; row < 8; row++) reg_read(reg_map(row), value);
  for (int s = 0; s < 2; s++)
    for (int k = 0; k < STACK_COUNTERS; k++) reg_read(reg_cnt(s, k), counter[s][k]);
endtask

task automatic expect_counter(int stack, int index, int unsigned want, string name);
  if (counter[stack][index] != want)
    tb_error($sformatf("stack %0d %s reads %0d, expected %0d", stack, name,
                       counter[stack][index], want));
endtask

task automatic finish_test(string test);
  quiesce();
  read_registers();
  for (int s = 0; s < 2; s++) begin
    if (beats0_accepted[s] != counter[s][CNT_FLIT_TX] + counter[s][CNT_FLIT_FLUSH])
      tb_error($sformatf("stack %0d: %0d flits accepted, but CNT_FLIT_TX %0d + CNT_FLIT_FLUSH %0d",
                         s, beats0_accepted[s], counter[s][CNT_FLIT_TX],
                         counter[s][CNT_FLIT_FLUSH]));
    if (ad_flits_total[s] != counter[s][CNT_FLIT_TX])
      tb_error($sformatf("stack %0d: %0d flits reached the adapter, CNT_FLIT_TX %0d", s,
                         ad_flits_total[s], counter[s][CNT_FLIT_TX]));
    if (delivered[s] != counter[s][CNT_FLIT_RX])
      tb_error($sformatf("stack %0d: %0d flits delivered, CNT_FLIT_RX %0d", s, delivered[s],
                         counter[s][CNT_FLIT_RX]));
    // a link reset cuts off a DLLP that was counted as forwarded
    if (link_downs == 0 ? rx_dllps_delivered[s] != counter[s][CNT_RX_DLLP_FWD]
                        : rx_dllps_delivered[s] > counter[s][CNT_RX_DLLP_FWD])
      tb_error($sformatf("stack %0d: %0d DLLPs delivered, CNT_RX_DLLP_FWD %0d", s,
                         rx_dllps_delivered[s], counter[s][CNT_RX_DLLP_FWD]));
    if (rx_data_flits[s] != counter[s][CNT_FLIT_RX] + counter[s][CNT_FLIT_RX_DROP])
      tb_error($sformatf("stack %0d: %0d data flits received, CNT_FLIT_RX %0d + CNT_FLIT_RX_DROP %0d",
                         s, rx_data_flits[s], counter[s][CNT_FLIT_RX],
                         counter[s][CNT_FLIT_RX_DROP]));
    begin
      // every accepted DLLP is sent, replaced, dropped with a count, or flushed
      longint settled = longint'(counter[s][CNT_DLLP_TX]) + counter[s][CNT_DLLP_REPLACED] +
          counter[s][CNT_DLLP_MALFORMED] + counter[s][CNT_DLLP_UNMAPPED] +
          counter[s][CNT_DLLP_FULL] + counter[s][CNT_DLLP_OFC_CHANGE];
      if (settled > counter[s][CNT_DLLP_IN] ||
          counter[s][CNT_DLLP_IN] - settled > counter[s][CNT_DLLP_FLUSH])
        tb_error($sformatf("stack %0d: CNT_DLLP_IN %0d against %0d settled and %0d flushed", s,
                           counter[s][CNT_DLLP_IN], settled, counter[s][CNT_DLLP_FLUSH]));
      if (link_downs == 0 ? ad_dllps[s] != counter[s][CNT_DLLP_TX]
                          : ad_dllps[s] > counter[s][CNT_DLLP_TX])
        tb_error($sformatf("stack %0d: %0d DLLPs reached the adapter, CNT_DLLP_TX %0d", s,
                           ad_dllps[s], counter[s][CNT_DLLP_TX]));
    end
    if (counter[s][CNT_DLLP_IN] > dllps_sent[s])
      tb_error($sformatf("stack %0d: CNT_DLLP_IN %0d above the %0d DLLPs sent", s,
                         counter[s][CNT_DLLP_IN], dllps_sent[s]));
  end
  begin
    longint received = longint'(rx_unmapped_count);
    for (int s = 0; s < 2; s++)
      received += longint'(counter[s][CNT_RX_DLLP_FWD]) + counter[s][CNT_RX_DLLP_DROP] +
          counter[s][CNT_RX_DLLP_MALFORMED];
    if (link_downs == 0 ? received != rx_dllps_all : received > rx_dllps_all)
      tb_error($sformatf("%0d DLLPs forwarded by the adapter, %0d counted by the arbiter",
                         rx_dllps_all, received));
  end
  $display("counts: stack 0 flits %0d sent %0d delivered, stack 1 flits %0d sent %0d delivered, beats checked %0d",
           counter[0][CNT_FLIT_TX], counter[0][CNT_FLIT_RX], counter[1][CNT_FLIT_TX],
           counter[1][CNT_FLIT_RX], u_scoreboard.beats_checked);
  $display("counts: DLLPs in %0d/%0d, to the adapter %0d/%0d, forwarded %0d/%0d, ERR_STATUS %05x",
           counter[0][CNT_DLLP_IN], counter[1][CNT_DLLP_IN], counter[0][CNT_DLLP_TX],
           counter[1][CNT_DLLP_TX], counter[0][CNT_RX_DLLP_FWD], counter[1][CNT_RX_DLLP_FWD],
           err_status);
  if (u_scoreboard.edges < 100) tb_error("the scoreboard saw almost no edges");
  if (errors == 0) $display("TEST %s PASSED", test);
  else $fatal(1, "TEST %s FAILED with %0d errors", test, errors);
  $finish;
endtask

function automatic void figure(string name, real value, string unit, string target);
  if (unit == "") $display("FIGURE %s: %0.5f (%s)", name, value, target);
  else $display("FIGURE %s: %0.5f %s (%s)", name, value, unit, target);
endfunction

//----------------------------------------------------------------------------
// random traffic with events
//----------------------------------------------------------------------------

task automatic random_event();
  int kind = int'(test_rng.below(13));
  int s = int'(test_rng.below(2));
  int unsigned value;
  bit error;
  case (kind)
    11: begin
      // refused while a stack that the row names is Active, the model tells which
      int row = int'(test_rng.below(7));
      apb(1'b1, reg_map(row), bench_row(row), 4'hF, value, error);
    end
    12: begin
      int k = int'(test_rng.below(STACK_COUNTERS));
      reg_read(test_rng.percent(50) ? reg_cnt(s, k) : ARB_REG_STATUS, value);
      reg_read(ARB_REG_ERR_STATUS, value);
    end
    0: begin
      set_enables(s == 0 ? 2'b10 : 2'b01);
      step(test_rng.range(20, 300));
      set_enables(2'b11);
    end
    1: begin
      far_enable[s] = 1'b0;
      step(test_rng.range(20, 300));
      far_enable[s] = 1'b1;
    end
    2: begin
      adapter_state = LINK_RETRAIN;
      step(test_rng.range(3, 40));
      adapter_state = LINK_ACTIVE;
    end
    3: begin
      adapter_state = test_rng.percent(50) ? LINK_RESET : LINK_ERROR;
      step(test_rng.range(4, 30));
      adapter_state = LINK_ACTIVE;
    end
    4: begin
      set_weights(int'(test_rng.below(16)), int'(test_rng.below(16)));
    end
    5: begin
      bad_bits[s] = test_rng.range(1, 3);
      dllp_bad[s] = bad_dllp_e'(test_rng.range(1, 4));
    end
    6: begin
      u_adapter.push_message(s, test_rng.percent(50) ? 'h07 : MSG_ACTIVE);
      u_adapter.push_dllp(32'h0012_3400 | UNMAPPED_CODE, 1'b0);
    end
    7: begin
      beat1_hold[s] = 1'b1;
      step(test_rng.range(5, 60));
      beat1_hold[s] = 1'b0;
    end
    8: begin
      ad_stall_hold = 1'b1;
      step(test_rng.range(5, 60));
      ad_stall_hold = 1'b0;
    end
    9: begin
      dllp_hold_last[s] = 1'b1;
      step(test_rng.range(5, 60));
      dllp_hold_last[s] = 1'b0;
    end
    default: begin
      set_enables(2'b00);
      step(test_rng.range(1, 6));
      set_enables(2'b11);
    end
  endcase
endtask

task automatic random_run(int cycles, bit events);
  longint stop = cycle + cycles;
  for (int s = 0; s < 2; s++) stack_traffic(s, 1'b1, 20, 20, 1'b1, 10, 20);
  rx_traffic(1'b1);
  ad_stall_pct = 30;
  nio_pct = 5;
  while (cycle < stop) begin
    step(test_rng.range(100, 600));
    if (events) random_event();
  end
endtask
