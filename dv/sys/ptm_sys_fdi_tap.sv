// The FDI between an arbiter and its adapter: what the arbiter sends, checked against the
// stacks, fed to the adapter's model, and what the adapter delivers, counted per stack
module ptm_sys_fdi_tap
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
  import ptm_sys_pkg::*;
#(
    parameter int SIDE   = 0,
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       1:0] ad_state,
    input logic              lp_valid,
    input beat_t             lp_data,
    input logic              pl_trdy,
    input logic              lp_dllp_valid,
    input logic [DLLP_W-1:0] lp_dllp,
    input logic              lp_dllp_ofc,
    input logic              pl_valid,
    input beat_t             pl_data,
    input logic              pl_dllp_valid,
    input logic [DLLP_W-1:0] pl_dllp,
    input logic              pl_dllp_ofc
);

  localparam int DLLP_BEATS = DLLP_BITS / DLLP_W;
  localparam int FAR = 1 - SIDE;

  logic [1:0] ad_state_before = LINK_RESET;
  bit low_before;
  bit running;
  bit held;
  beat_t held_data;
  bit shown_before;
  bit moved_before;

  // transmit side
  bit out_beat_one;
  beat_t out_beat0;
  int out_stack;
  int out_serial;
  bit out_message;
  int lp_beat;
  logic [31:0] lp_word;
  bit lp_ofc;
  bit lp_ofc_changed;
  longint lp_first;

  // receive side
  bit in_beat_one;
  beat_t in_beat0;
  longint in_cycle0;
  int pl_beat;
  logic [31:0] pl_word;
  bit pl_ofc;
  longint pl_first;

  function automatic bit is_down(logic [1:0] state);
    return state == LINK_RESET || state == LINK_ERROR;
  endfunction

  // A beat first shown on ad_lp_data. For a data flit that went straight through, this is the
  // arbiter's transmit latency.
  function automatic void beat_shown(beat_t data, bit second);
    int stack = data[7];
    int serial;
    longint accepted;
    longint latency;
    if (!second) begin
      if (ad_state_before != LINK_ACTIVE)
        tb_error($sformatf("end %s: a flit started after a cycle with the adapter in state %0d",
                           end_name(SIDE), ad_state_before));
      if (data[6]) return;
      serial = flit_serial({{BEAT_W{1'b0}}, data}, SIDE, stack);
      if (serial < 0) return;
      accepted = sent_beat0_cycle[SIDE][stack][serial];
      if (sent_beat1_cycle[SIDE][stack][serial] != accepted + 1) return;
    end else begin
      if (out_message || out_serial < 0) return;
      stack = out_stack;
      serial = out_serial;
      accepted = sent_beat1_cycle[SIDE][stack][serial];
      if (accepted != sent_beat0_cycle[SIDE][stack][serial] + 1) return;
    end
    latency = cycle - 1 - accepted;
    if (latency > tx_latency_max_beat[SIDE]) tx_latency_max_beat[SIDE] = latency;
    if (latency < tx_latency_min_beat[SIDE]) tx_latency_min_beat[SIDE] = latency;
  endfunction

  function automatic void message_out(flit_t flit);
    int stack = flit[7];
    flit_t expected = '0;
    int code = flit[8*4+:8];
    expected[7:0] = {1'(stack), 1'b1, 6'b0};
    expected[8*4+:8] = flit[8*4+:8];
    if (flit != expected || !(code inside {PTM_ARB_MSG_ACTIVE, PTM_ARB_MSG_RESET}))
      tb_error($sformatf("end %s: malformed message flit, byte 0 %02x, code %02x",
                         end_name(SIDE), flit[7:0], code));
    tap_msgs_out[SIDE][stack]++;
    $display("cycle %0d: end %s sends %s(%0d)", cycle, end_name(SIDE),
             code == PTM_ARB_MSG_ACTIVE ? "ACTIVE" : code == PTM_ARB_MSG_RESET ? "RESET" : "?",
             stack);
  endfunction

  function automatic void data_out(flit_t flit);
    int stack = flit[7];
    int serial = flit_serial(flit, SIDE, stack);
    flit_t expected;
    string problem;
    if (serial < 0) begin
      tb_error($sformatf("end %s: flit for stack %0d to the adapter is no flit that stack sent",
                         end_name(SIDE), stack));
      return;
    end
    expected = sent_flit[SIDE][stack][serial];
    expected[7:6] = {1'(stack), 1'b0};
    if (flit != expected) begin
      int first = 0;
      while (flit[8*first+:8] == expected[8*first+:8]) first++;
      tb_error($sformatf("%s: flit %0d to the adapter with byte %0d = %02x, expected %02x",
                         stream_name(SIDE, stack), serial, first, flit[8*first+:8],
                         expected[8*first+:8]));
    end
    problem = next_in_order(out_order[SIDE][stack], sent_session[SIDE][stack][serial],
                            sent_index[SIDE][stack][serial], 1'b0, 1'b0);
    if (problem != "")
      tb_error($sformatf("%s at the adapter: %s", stream_name(SIDE, stack), problem));
    tap_flits_out[SIDE][stack]++;
    if (measuring) begin
      if (share_flits[SIDE][0] + share_flits[SIDE][1] == 0) share_first[SIDE] = cycle;
      share_flits[SIDE][stack]++;
      share_last[SIDE] = cycle;
    end
  endfunction

  function automatic void adapter_takes(flit_t flit);
    int index;
    bit marker = flit[HDR_DLP_FLAG_BIT] && flit[8*DLP_BYTE+MARKER_BIT];
    tap_adapter_flits_in[SIDE]++;
    index = ptm_ref_tx_flit(model[SIDE], flit, int'(marker));
    ptm_ref_log_fdi_flit(model[SIDE], flit, cycle);
    if (index < 0) tb_error(ptm_ref_message(model[SIDE]));
  endfunction

  function automatic void dllp_out(logic [31:0] value, bit ofc);
    int stack = dllp_stack_of(value);
    int serial = dllp_lookup(SIDE, stack, value);
    int slot;
    if (raw_expected[SIDE].size() > 0 && raw_expected[SIDE][0] == value &&
        raw_expected_ofc[SIDE][0] == ofc) begin
      void'(raw_expected[SIDE].pop_front());
      void'(raw_expected_ofc[SIDE].pop_front());
      stack = raw_expected_stack[SIDE].pop_front();
      tap_dllps_out[SIDE][stack]++;
      return;
    end
    if (serial < 0) begin
      tb_error($sformatf("end %s: DLLP %08x ofc %0d to the adapter was never accepted from a stack",
                         end_name(SIDE), value, ofc));
      return;
    end
    if (!dllp_accepted[SIDE][stack][serial] || dllp_mapped[SIDE][stack][serial] < 0 ||
        value != {dllp_value[SIDE][stack][serial][31:8], 8'(dllp_mapped[SIDE][stack][serial])} ||
        ofc != dllp_ofc[SIDE][stack][serial])
      tb_error($sformatf("%s: DLLP %08x ofc %0d to the adapter, the stack sent %08x ofc %0d, %s",
                         stream_name(SIDE, stack), value, ofc, dllp_value[SIDE][stack][serial],
                         dllp_ofc[SIDE][stack][serial],
                         $sformatf("map gives %0d", dllp_mapped[SIDE][stack][serial])));
    if (serial <= dllp_taken_last[SIDE][stack])
      tb_error($sformatf("%s: DLLP #%0d (%08x) to the adapter after #%0d", stream_name(SIDE, stack),
                         serial, value, dllp_taken_last[SIDE][stack]));
    dllp_taken_last[SIDE][stack] = serial;
    slot = dllp_slot[SIDE][stack][serial];
    if (slot >= 0) dllp_taken_slot[SIDE][stack][slot] = serial;
    tap_dllps_out[SIDE][stack]++;
    if (lp_first - 1 - dllp_last_beat[SIDE][stack][serial] > dllp_tx_latency_max[SIDE])
      dllp_tx_latency_max[SIDE] = lp_first - 1 - dllp_last_beat[SIDE][stack][serial];
  endfunction

  function automatic void adapter_takes_dllp(logic [31:0] value, bit ofc);
    int slot = ptm_ref_classify(model[SIDE], int'(value[7:0]), int'(ofc));
    int entry;
    if (slot < 0) begin
      dllp_rejected[SIDE]++;
      return;
    end
    ptm_ref_set_cycle(model[SIDE], cycle);
    if (ofc) entry = ptm_ref_tx_ofc(model[SIDE], slot & 'hF, value);
    else entry = ptm_ref_tx_dllp(model[SIDE], slot & 'hF, value);
    if (entry < 0) tb_error(ptm_ref_message(model[SIDE]));
  endfunction

  function automatic void flit_in(flit_t flit);
    int stack = flit[7];
    if (flit[6]) begin
      tap_msgs_in[SIDE][stack]++;
      $display("cycle %0d: end %s receives %s(%0d)", cycle, end_name(SIDE),
               flit[8*4+:8] == PTM_ARB_MSG_ACTIVE ? "ACTIVE" :
               flit[8*4+:8] == PTM_ARB_MSG_RESET ? "RESET" : "a bad message", stack);
    end else begin
      int serial = flit_serial(flit, FAR, stack);
      tap_flits_in[SIDE][stack]++;
      if (trace)
        $display("cycle %0d: end %s: the adapter delivers flit %0d of stack %0d in %s", cycle,
                 end_name(SIDE), serial, stack, state_name(ad_state));
      if (serial >= 0) rx_flit_cycle[SIDE][stack][serial] = in_cycle0;
    end
  endfunction

  function automatic void dllp_in(logic [31:0] value, bit ofc);
    int restored = ptm_arb_ref_map_rx(map_model[SIDE], int'(ofc), int'(value[7:0]));
    int origin = dllp_stack_of(value);
    int serial = dllp_lookup(FAR, origin, value);
    tap_dllps_in[SIDE]++;
    if (restored < 0) begin
      tap_dllps_unmapped[SIDE]++;
      return;
    end
    if ({value[31:8], 8'(restored)} == '0 || (ofc && value[31]))
      tap_dllps_malformed[SIDE][restored>>8]++;
    if (serial < 0 || restored >> 8 != origin || dllp_mapped[FAR][origin][serial] != value[7:0] ||
        dllp_value[FAR][origin][serial][31:8] != value[31:8])
      return;
    rx_dllp_cycle[SIDE][origin][serial] = pl_first;
    if (stack_up[SIDE][origin] && dllp_slot[FAR][origin][serial] >= 0) begin
      dllp_forwarded_slot[FAR][origin][dllp_slot[FAR][origin][serial]] = serial;
      dllp_forwarded_cycle[FAR][origin][dllp_slot[FAR][origin][serial]] = cycle;
    end
  endfunction

  always @(posedge clk) begin
    automatic bit down = !rst_n || is_down(ad_state);
    automatic bit moved = lp_valid && pl_trdy;

    // the output register
    if (!rst_n) clear_end_counts(SIDE);
    if (!running) ;
    else if (!low_before && !is_down(ad_state_before)) begin
      if (held && (lp_valid !== 1'b1 || lp_data !== held_data))
        tb_error($sformatf("end %s: ad_lp_valid or ad_lp_data changed before the beat transferred",
                           end_name(SIDE)));
    end else if (lp_valid === 1'b1 || lp_dllp_valid === 1'b1) begin
      tb_error($sformatf("end %s: ad_lp_valid %b, ad_lp_dllp_valid %b after a cycle in Reset",
                         end_name(SIDE), lp_valid, lp_dllp_valid));
    end
    if (running && lp_valid === 1'b1 && rst_n && (!shown_before || moved_before))
      beat_shown(lp_data, out_beat_one);

    // flits into the adapter
    if (down) out_beat_one = 1'b0;
    else if (moved) begin
      if (!out_beat_one) begin
        out_beat0 = lp_data;
        out_beat_one = 1'b1;
        out_stack = lp_data[7];
        out_message = lp_data[6];
        out_serial = out_message ? -1 : flit_serial({{BEAT_W{1'b0}}, lp_data}, SIDE, out_stack);
      end else begin
        automatic flit_t flit = {lp_data, out_beat0};
        if (out_message) message_out(flit);
        else data_out(flit);
        adapter_takes(flit);
        out_beat_one = 1'b0;
      end
    end

    // DLLPs into the adapter, in consecutive cycles
    if (down) lp_beat = 0;
    else if (lp_dllp_valid === 1'b1) begin
      if (lp_beat == 0) begin
        lp_ofc = lp_dllp_ofc;
        lp_ofc_changed = 1'b0;
        lp_first = cycle;
      end else if (lp_dllp_ofc !== lp_ofc) lp_ofc_changed = 1'b1;
      lp_word[lp_beat*DLLP_W+:DLLP_W] = lp_dllp;
      lp_beat++;
      if (lp_beat == DLLP_BEATS) begin
        if (lp_ofc_changed)
          tb_error($sformatf("end %s: ad_lp_dllp_ofc changed within a DLLP", end_name(SIDE)));
        dllp_out(lp_word, lp_ofc);
        adapter_takes_dllp(lp_word, lp_ofc);
        lp_beat = 0;
      end
    end else if (lp_beat != 0) begin
      tb_error($sformatf("end %s: ad_lp_dllp beats of one DLLP not in consecutive cycles",
                         end_name(SIDE)));
      lp_beat = 0;
    end

    // flits from the adapter
    if (!rst_n) in_beat_one = 1'b0;
    else if (pl_valid === 1'b1) begin
      if (!in_beat_one) begin
        in_beat0 = pl_data;
        in_cycle0 = cycle;
        in_beat_one = 1'b1;
      end else begin
        flit_in({pl_data, in_beat0});
        in_beat_one = 1'b0;
      end
    end else in_beat_one = 1'b0;

    // DLLPs from the adapter: the adapter counts each one it finishes, and the arbiter drops one
    // that finishes as the adapter enters Reset
    if (!rst_n) pl_beat = 0;
    else if (pl_dllp_valid === 1'b1) begin
      if (pl_beat == 0) begin
        pl_ofc = pl_dllp_ofc;
        pl_first = cycle;
      end
      pl_word[pl_beat*DLLP_W+:DLLP_W] = pl_dllp;
      pl_beat++;
      if (pl_beat == DLLP_BEATS) begin
        tap_adapter_dllps_out[SIDE]++;
        if (!down) dllp_in(pl_word, pl_ofc);
        pl_beat = 0;
      end
    end else pl_beat = 0;

    held = lp_valid === 1'b1 && pl_trdy !== 1'b1 && rst_n;
    held_data = lp_data;
    shown_before = lp_valid === 1'b1 && rst_n;
    moved_before = moved;
    ad_state_before = ad_state;
    low_before = !rst_n;
    running = 1'b1;
  end

endmodule
