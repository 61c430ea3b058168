  // APB masters, one per adapter and arbiter

  task automatic apb_access(input int port, input bit write, input int unsigned address,
                            input int unsigned wdata, output int unsigned rdata,
                            output bit error, input bit [3:0] strobe = 4'hF);
    psel[port] <= 1'b1;
    penable[port] <= 1'b0;
    pwrite[port] <= write;
    paddr[port] <= address[11:0];
    pwdata[port] <= wdata;
    pstrb[port] <= strobe;
    @(posedge clk);
    penable[port] <= 1'b1;
    @(posedge clk);
    while (pready[port] !== 1'b1) @(posedge clk);
    rdata = prdata[port];
    error = pslverr[port];
    psel[port] <= 1'b0;
    penable[port] <= 1'b0;
  endtask

  task automatic adapter_write(input int unsigned address, input int unsigned data,
                               input int side = BOTH_ENDS);
    int unsigned rdata;
    bit error;
    for (int s = 0; s < 2; s++) begin
      if (side != BOTH_ENDS && side != s) continue;
      apb_access(2 * s + ADAPTER, 1'b1, address, data, rdata, error);
      if (error) tb_error($sformatf("%s: pslverr on adapter write to %03x", end_name(s), address));
      if (address >= REG_DCLS_BASE && address < REG_DCLS_BASE + 4 * CLS_ROWS)
        ptm_ref_set_row(model[s], (address - REG_DCLS_BASE) / 4, data);
    end
  endtask

  task automatic adapter_read(input int unsigned address, output int unsigned data,
                              input int side);
    bit error;
    apb_access(2 * side + ADAPTER, 1'b0, address, 0, data, error);
    if (error) tb_error($sformatf("%s: pslverr on adapter read of %03x", end_name(side), address));
  endtask

  // A map write is refused while a stack it names is Active, so the caller says what to expect.
  int map_refusals[2];

  task automatic arb_write(input int unsigned address, input int unsigned data,
                           input int side = BOTH_ENDS, input bit refused = 1'b0);
    int unsigned rdata;
    bit error;
    for (int s = 0; s < 2; s++) begin
      if (side != BOTH_ENDS && side != s) continue;
      apb_access(2 * s + ARBITER, 1'b1, address, data, rdata, error);
      if (error != refused)
        tb_error($sformatf("%s: pslverr %0d on arbiter write of %08x to %03x, expected %0d",
                           end_name(s), error, data, address, refused));
      if (refused) map_refusals[s]++;
      if (address >= PTM_ARB_MAP(0) && address < PTM_ARB_MAP(PTM_ARB_MAP_ROWS) && !refused)
        ptm_arb_ref_map_write(map_model[s], (address - PTM_ARB_MAP(0)) / 4, data);
    end
  endtask

  task automatic arb_read(input int unsigned address, output int unsigned data, input int side);
    bit error;
    apb_access(2 * side + ARBITER, 1'b0, address, 0, data, error);
    if (error) tb_error($sformatf("%s: pslverr on arbiter read of %03x", end_name(side), address));
  endtask

  task automatic arb_expect(input int side, input int unsigned address, input int unsigned value,
                            input int unsigned mask = 32'hFFFF_FFFF);
    int unsigned data;
    arb_read(address, data, side);
    if ((data & mask) != (value & mask))
      tb_error($sformatf("%s: arbiter register %03x reads %08x, expected %08x (mask %08x)",
                         end_name(side), address, data, value, mask));
  endtask

  // Both ends' enables written in the same cycle
  task automatic arb_enable_both(input int unsigned enables_a, input int unsigned enables_b);
    int unsigned rdata_a;
    int unsigned rdata_b;
    bit error_a;
    bit error_b;
    fork
      apb_access(2 * END_A + ARBITER, 1'b1, PTM_ARB_CTRL, enables_a, rdata_a, error_a);
      apb_access(2 * END_B + ARBITER, 1'b1, PTM_ARB_CTRL, enables_b, rdata_b, error_b);
    join
    if (error_a || error_b) tb_error("pslverr on a CTRL write");
  endtask

  // The adapter models follow the APB writes that change what they predict, and the map models
  // forget their rows with the arbiter's reset.
  int unsigned nak_retry_value[2];
  bit reset_before[2];

  // The map rows are forgotten at the edge after each reset edge, whether or not that edge
  // samples rst_n low, because a DLLP whose last beat is sampled at the reset edge still left
  // the arbiter under the old rows.
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      automatic int port = 2 * side + ADAPTER;
      automatic chandle rx = model[1-side];
      if (map_model[side] != null && reset_before[side])
        for (int row = 0; row < PTM_ARB_MAP_ROWS; row++)
          ptm_arb_ref_map_write(map_model[side], row, 0);
      if (!rst_n[side]) begin
        nak_retry_value[side] = NAK_RETRY_RESET;
        if (model[side] != null) ptm_ref_rows_reset(model[side], cycle);
      end else if (psel[port] && penable[port] && pready[port] && pwrite[port] && rx != null) begin
        if (paddr[port] >= REG_DCLS_BASE && paddr[port] < REG_DCLS_BASE + 4 * CLS_ROWS &&
            paddr[port][1:0] == 0)
          ptm_ref_row_write(model[side], (paddr[port] - REG_DCLS_BASE) / 4, pwdata[port],
                            int'(pstrb[port]), cycle);
        if (paddr[port] >= PTM_CNT(0) && paddr[port] < PTM_CNT(CNT_NUM) && paddr[port][1:0] == 0)
          ptm_ref_rx_clear(rx, (paddr[port] - PTM_CNT(0)) / 4, cycle);
        if (paddr[port] == REG_ERR_LOG) ptm_ref_log_write(rx, cycle);
        if (paddr[port] == REG_NAK_RETRY) begin
          for (int lane = 0; lane < 2; lane++)
            if (pstrb[port][lane]) nak_retry_value[side][8*lane+:8] = pwdata[port][8*lane+:8];
          ptm_ref_rx_nak_retry(rx, nak_retry_value[side]);
        end
      end
      reset_before[side] = !rst_n[side];
    end
  end

  // bring-up

  function automatic logic [7:0] vc_of_slot(int index);
    return index < 2 ? 8'(index) : 8'(index + 2);
  endfunction

  // Slot 4k + j takes Update_FC type k of VC 0, 1, 4 and 5 in both formats, so stack 1's VC 0
  // and 1, which the map sends as VC 4 and 5, get slots of their own. Slots 12 to 15 take the
  // plain types of both stacks.
  task automatic configure_adapter(input int side, input bit enable = 1'b1);
    for (int kind = 0; kind < 3; kind++) begin
      for (int index = 0; index < 4; index++) begin
        int slot = 4 * kind + index;
        int unsigned row = PTM_DCLS_ROW(FC_CODE[kind] | vc_of_slot(index), 8'hFF, slot, 1);
        adapter_write(PTM_DCLS(slot), row, side);
        adapter_write(PTM_DCLS(CLS_ROWS_PER_KIND + slot), row, side);
      end
    end
    adapter_write(PTM_DCLS(12), PTM_DCLS_ROW(OTHER_CODE, 8'hFF, 12, 0), side);
    adapter_write(PTM_DCLS(13), PTM_DCLS_ROW(OTHER_CODE + 1, 8'hFF, 13, 0), side);
    adapter_write(PTM_DCLS(14), PTM_DCLS_ROW(OTHER_CODE | STACK1_OTHER_XOR, 8'hFF, 14, 0), side);
    adapter_write(PTM_DCLS(15), PTM_DCLS_ROW((OTHER_CODE | STACK1_OTHER_XOR) + 1, 8'hFF, 15, 0),
                  side);
    for (int index = 0; index < 4; index++) begin
      logic [7:0] code = BAD_RX_CODE + 8'(2 * (index / 2) + 8 * (index % 2));
      adapter_write(PTM_DCLS(28 + index), PTM_DCLS_ROW(code, 8'hFF, 12 + index, 0), side);
    end
    adapter_write(REG_CTRL, int'(enable) << CTRL_LINK_EN_BIT, side);
  endtask

  function automatic int unsigned map_row_value(int row);
    case (row)
      0: return PTM_ARB_MAP_ROW(0, 1'b0, 1'b1, 'h80, 'h84, 0);
      1: return PTM_ARB_MAP_ROW(0, 1'b1, 1'b1, 'h80, 'h84, 0);
      2: return PTM_ARB_MAP_ROW(1, 1'b0, 1'b1, 'h80, 'h84, STACK1_FC_XOR);
      3: return PTM_ARB_MAP_ROW(1, 1'b1, 1'b1, 'h80, 'h84, STACK1_FC_XOR);
      4: return PTM_ARB_MAP_ROW(0, 1'b0, 1'b0, OTHER_CODE, 'hFE, 0);
      5: return PTM_ARB_MAP_ROW(1, 1'b0, 1'b0, OTHER_CODE, 'hFE, STACK1_OTHER_XOR);
      default: return 0;
    endcase
  endfunction

  task automatic configure_arbiter(input int side, input int unsigned enables = 3,
                                   input int unsigned weights = 32'h0101);
    for (int row = 0; row < 6; row++) arb_write(PTM_ARB_MAP(row), map_row_value(row), side);
    arb_write(PTM_ARB_WEIGHT, weights, side);
    arb_write(PTM_ARB_CTRL, enables, side);
  endtask

  task automatic configure_end(input int side, input int unsigned enables = 3);
    configure_arbiter(side, enables);
    configure_adapter(side);
  endtask

  task automatic reset_ends(input int side = BOTH_ENDS, input int cycles = 6);
    for (int s = 0; s < 2; s++) if (side == BOTH_ENDS || side == s) rst_n[s] <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int s = 0; s < 2; s++) if (side == BOTH_ENDS || side == s) rst_n[s] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_link_up(input int timeout = 4000);
    int waited = 0;
    while (!(ad_pl_state_sts[END_A] == LINK_ACTIVE && ad_pl_state_sts[END_B] == LINK_ACTIVE))
    begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error("the link did not come up");
        return;
      end
    end
  endtask

  task automatic wait_adapters(input logic [1:0] state, input int timeout = 2000);
    int waited = 0;
    while (!(ad_pl_state_sts[END_A] == state && ad_pl_state_sts[END_B] == state)) begin
      @(posedge clk);
      if (++waited > timeout) begin
        tb_error($sformatf("the adapters did not reach state %0d", state));
        return;
      end
    end
  endtask

  // Waits for a stack to show a state at one end or both.
  task automatic wait_stack(input int side, input int stack, input logic [1:0] state,
                            input int timeout = 2000);
    int waited = 0;
    for (int s = 0; s < 2; s++) begin
      if (side != BOTH_ENDS && side != s) continue;
      while (s_pl_state_sts[s][stack] != state) begin
        @(posedge clk);
        if (++waited > timeout) begin
          tb_error($sformatf("stack %0d of %s did not show state %0d within %0d cycles", stack,
                             end_name(s), state, timeout));
          return;
        end
      end
    end
  endtask

  task automatic wait_stacks_active(input int timeout = 4000);
    for (int stack = 0; stack < 2; stack++) wait_stack(BOTH_ENDS, stack, LINK_ACTIVE, timeout);
  endtask

  task automatic bring_up(input int unsigned enables_a = 3, input int unsigned enables_b = 3);
    reset_ends();
    configure_arbiter(END_A, enables_a);
    configure_arbiter(END_B, enables_b);
    configure_adapter(END_A);
    configure_adapter(END_B);
    wait_link_up();
  endtask
