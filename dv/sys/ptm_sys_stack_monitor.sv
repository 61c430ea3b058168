// Receive ports of one stack behind an arbiter, checked against what the far stack sent
module ptm_sys_stack_monitor
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
  import ptm_sys_pkg::*;
#(
    parameter int SIDE   = 0,
    parameter int STACK  = 0,
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       1:0] state,
    input logic              pl_trdy,
    input logic              pl_nio_req,
    input logic              pl_valid,
    input beat_t             pl_data,
    input logic              pl_dllp_valid,
    input logic [DLLP_W-1:0] pl_dllp,
    input logic              pl_dllp_ofc,
    input logic [       1:0] ad_state,
    input logic              ad_nio_req
);

  localparam int DLLP_BEATS = DLLP_BITS / DLLP_W;
  localparam int FAR = 1 - SIDE;

  logic [1:0] state_before = LINK_RESET;
  logic [1:0] ad_state_before = LINK_RESET;
  bit ad_nio_before;
  bit low_before;
  bit running;

  bit beat_one;
  beat_t beat0;
  longint beat0_cycle;
  bit beat0_left;

  int dllp_beat;
  logic [31:0] dllp_word;
  bit dllp_is_ofc;

  function automatic void delivered(flit_t flit, longint decision, bit left);
    int serial = flit_serial(flit, FAR, STACK);
    flit_t expected;
    string problem;
    if (serial < 0) begin
      int origin = flit_origin(flit);
      tb_error($sformatf("%s: delivered flit names no flit of far stack %0d (origin %0d)",
                         stream_name(FAR, STACK), STACK, origin));
      return;
    end
    expected = expected_delivery(sent_flit[FAR][STACK][serial]);
    if (flit != expected) begin
      int first = 0;
      while (flit[8*first+:8] == expected[8*first+:8]) first++;
      tb_error($sformatf("%s: flit %0d delivered with byte %0d = %02x, expected %02x",
                         stream_name(FAR, STACK), serial, first, flit[8*first+:8],
                         expected[8*first+:8]));
    end
    // a flit that a message took the place of counts as delivered before this one
    if (injected_serial[FAR][STACK].exists(serial - 1) && far_order[FAR][STACK].any &&
        far_order[FAR][STACK].session == sent_session[FAR][STACK][serial] &&
        far_order[FAR][STACK].index == sent_index[FAR][STACK][serial] - 2) begin
      far_order[FAR][STACK].index++;
      injected_serial[FAR][STACK].delete(serial - 1);
    end
    problem = next_in_order(far_order[FAR][STACK], sent_session[FAR][STACK][serial],
                            sent_index[FAR][STACK][serial], left, 1'b1);
    far_order[FAR][STACK].decision = decision;
    if (problem != "")
      tb_error($sformatf("%s at the far stack: %s", stream_name(FAR, STACK), problem));
    // A delivery that ends at a reset edge was counted before that edge, and the reset clears it.
    if (rst_n) port_delivered[SIDE][STACK]++;
    if (rx_flit_cycle[SIDE][STACK].exists(serial)) begin
      longint latency = decision + 1 - rx_flit_cycle[SIDE][STACK][serial];
      if (latency != 2)
        tb_error($sformatf("%s: flit %0d reached the stack %0d cycles after the adapter gave it",
                           stream_name(FAR, STACK), serial, latency));
      if (latency > rx_latency_max_beat[SIDE]) rx_latency_max_beat[SIDE] = latency;
      if (latency < rx_latency_min_beat[SIDE]) rx_latency_min_beat[SIDE] = latency;
      rx_flit_cycle[SIDE][STACK].delete(serial);
    end
    if (measuring) begin
      if (measured_flits[FAR][STACK] == 0) measured_first[FAR][STACK] = cycle;
      measured_flits[FAR][STACK]++;
      measured_last[FAR][STACK] = cycle;
    end
    if (trace)
      $display("cycle %0d: %s delivers flit %0d (session %0d, flit %0d)", cycle,
               stream_name(FAR, STACK), serial, sent_session[FAR][STACK][serial],
               sent_index[FAR][STACK][serial]);
  endfunction

  longint dllp_first;

  function automatic void dllp_delivered(logic [31:0] value, bit ofc);
    int origin = dllp_stack_of(value);
    int serial = dllp_lookup(FAR, origin, value);
    int slot;
    int restored;
    if (value == '0 || (ofc && value[31])) begin
      tb_error($sformatf("%s end %s: %s %08x on pl_dllp", "stack", end_name(SIDE),
                         value == '0 ? "NOP DLLP" : "Optimized_Update_FC with bit 31", value));
      return;
    end
    if (rst_n) port_dllp_delivered[SIDE][STACK]++;
    if (serial < 0 || dllp_value[FAR][origin][serial] != value ||
        dllp_ofc[FAR][origin][serial] != ofc) begin
      tb_error($sformatf("stack %0d of %s: DLLP %08x ofc %0d was never sent by a far stack", STACK,
                         end_name(SIDE), value, ofc));
      return;
    end
    if (origin != STACK)
      tb_error($sformatf("stack %0d of %s: DLLP %08x of far stack %0d delivered here", STACK,
                         end_name(SIDE), value, origin));

    // this end's map table names the stack and restores byte 0 of what crossed the link
    restored = ptm_arb_ref_map_rx(map_model[SIDE], int'(ofc), dllp_mapped[FAR][origin][serial]);
    if (restored < 0 || restored >> 8 != STACK || restored[7:0] != value[7:0])
      tb_error($sformatf("stack %0d of %s: DLLP %08x delivered, the map gives %s %0d byte 0 %02x",
                         STACK, end_name(SIDE), value, "stack", restored >> 8, restored[7:0]));
    if (!dllp_accepted[FAR][origin][serial] || dllp_mapped[FAR][origin][serial] < 0)
      tb_error($sformatf("stack %0d of %s: DLLP %08x delivered, but the far arbiter %s", STACK,
                         end_name(SIDE), value, "had to drop it"));
    if (rx_dllp_cycle[SIDE][origin].exists(serial)) begin
      longint latency = dllp_first - rx_dllp_cycle[SIDE][origin][serial];
      if (latency != DLLP_BEATS + 1)
        tb_error($sformatf("%s: DLLP %08x reached the stack %0d cycles after the adapter gave it",
                           stream_name(FAR, origin), value, latency));
      if (latency > dllp_rx_latency_max[SIDE]) dllp_rx_latency_max[SIDE] = latency;
      rx_dllp_cycle[SIDE][origin].delete(serial);
    end
    slot = dllp_slot[FAR][origin][serial];
    if (slot >= 0) begin
      if (serial <= dllp_delivered_slot[FAR][origin][slot])
        tb_error($sformatf("%s: DLLP #%0d (%08x) delivered after #%0d of the same slot %0d",
                           stream_name(FAR, origin), serial, value,
                           dllp_delivered_slot[FAR][origin][slot], slot));
      else dllp_delivered_slot[FAR][origin][slot] = serial;
    end
    if (trace)
      $display("cycle %0d: %s delivers DLLP %08x ofc %0d", cycle, stream_name(FAR, origin), value,
               ofc);
  endfunction

  always @(posedge clk) begin
    // ports in reset and the state shown, also after a reset of one cycle
    if (!rst_n && pl_trdy !== 1'b0)
      tb_error($sformatf("end %s: s%0d_pl_trdy high while rst_n is low", end_name(SIDE), STACK));
    if (running && low_before &&
        (pl_valid !== 1'b0 || pl_dllp_valid !== 1'b0 || pl_nio_req !== 1'b0 ||
         state !== LINK_RESET))
      tb_error($sformatf("end %s: stack %0d outputs not quiet after a reset edge", end_name(SIDE),
                         STACK));
    if (running && rst_n) begin
      if (pl_trdy === 1'b1 && state != LINK_ACTIVE)
        tb_error($sformatf("end %s: s%0d_pl_trdy high with state %0d", end_name(SIDE), STACK,
                           state));
      // the adapter's Reset and LinkError both reach the stack as Reset
      if (state == LINK_ERROR)
        tb_error($sformatf("end %s: s%0d_pl_state_sts shows LinkError", end_name(SIDE), STACK));
      else if (!low_before && state != LINK_RESET && state != ad_state_before)
        tb_error($sformatf("end %s: s%0d_pl_state_sts %0d, the adapter showed %0d",
                           end_name(SIDE), STACK, state, ad_state_before));
      if (!low_before && pl_nio_req !== (ad_nio_before && state_before != LINK_RESET))
        tb_error($sformatf("end %s: s%0d_pl_nio_req %b after ad_pl_nio_req %0d in %s",
                           end_name(SIDE), STACK, pl_nio_req, ad_nio_before,
                           state_name(state_before)));
    end

    // Flits come in beat pairs. The state shown in the cycle before beat 0 decides, and only a
    // reset sampled at the edge after beat 0 may cut the pair.
    if (pl_valid === 1'b1 && !low_before && running) begin
      if (!beat_one) begin
        beat0 = pl_data;
        beat0_cycle = cycle;
        beat_one = 1'b1;
        beat0_left = last_reset[SIDE][STACK] > far_order[FAR][STACK].decision;
        if (state_before == LINK_RESET)
          tb_error($sformatf("end %s: stack %0d got a flit while it showed Reset",
                             end_name(SIDE), STACK));
      end else begin
        delivered({pl_data, beat0}, beat0_cycle - 1, beat0_left);
        beat_one = 1'b0;
      end
    end else if (beat_one) begin
      if (!low_before)
        tb_error($sformatf("end %s: stack %0d got beat 0 at cycle %0d with no beat 1",
                           end_name(SIDE), STACK, beat0_cycle));
      beat_one = 1'b0;
    end
    if (state == LINK_RESET) last_reset[SIDE][STACK] = cycle;

    // DLLPs in consecutive cycles
    if (pl_dllp_valid === 1'b1 && !low_before && running) begin
      if (dllp_beat == 0) begin
        dllp_is_ofc = pl_dllp_ofc;
        dllp_first = cycle;
        if (state_before == LINK_RESET)
          tb_error($sformatf("end %s: stack %0d got a DLLP while it showed Reset",
                             end_name(SIDE), STACK));
      end else if (pl_dllp_ofc != dllp_is_ofc)
        tb_error($sformatf("end %s: s%0d_pl_dllp_ofc changed within a DLLP", end_name(SIDE),
                           STACK));
      dllp_word[dllp_beat*DLLP_W+:DLLP_W] = pl_dllp;
      dllp_beat++;
      if (dllp_beat == DLLP_BEATS) begin
        dllp_delivered(dllp_word, dllp_is_ofc);
        dllp_beat = 0;
      end
    end else if (dllp_beat != 0) begin
      // only the edge that samples rst_n low or the adapter's Reset may cut the DLLP
      if (!low_before && ad_state_before != LINK_RESET && ad_state_before != LINK_ERROR)
        tb_error($sformatf("end %s: s%0d_pl_dllp beats not in consecutive cycles",
                           end_name(SIDE), STACK));
      dllp_beat = 0;
    end

    state_before = state;
    ad_state_before = ad_state;
    ad_nio_before = ad_nio_req;
    low_before = !rst_n;
    running = 1'b1;
  end

endmodule
