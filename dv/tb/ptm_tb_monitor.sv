// Scoreboard of one adapter: its RDI output, its RDI input and its FDI receive ports
module ptm_tb_monitor
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
#(
    parameter int SIDE   = 0,
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       1:0] state,
    input logic              lp_dllp_valid,
    input logic [DLLP_W-1:0] lp_dllp,
    input logic              lp_dllp_ofc,
    input logic              rdi_lp_valid,
    input beat_t             rdi_lp_data,
    input logic              rdi_pl_trdy,
    input logic              rdi_pl_valid,
    input beat_t             rdi_pl_data,
    input logic              fdi_pl_valid,
    input beat_t             fdi_pl_data,
    input logic              fdi_pl_dllp_valid,
    input logic [DLLP_W-1:0] fdi_pl_dllp,
    input logic              fdi_pl_dllp_ofc
);

  localparam int DLLP_BEATS = DLLP_BITS / DLLP_W;
  localparam int FAR = 1 - SIDE;

  logic [1:0] previous_state = LINK_RESET;
  bit up;

  // RDI output
  bit out_beat_one;
  beat_t out_beat0;
  bit start_valid;
  longint start_cycle;
  bit beat1_seen;
  longint beat1_cycle;
  bit held;
  beat_t held_data;
  longint last_replay_cycle;
  logic [7:0] last_ack;
  longint unloaded_since = -1;

  // RDI input
  bit in_beat_one;
  beat_t in_beat0;
  longint in_arrival0;
  longint arrival0[256];
  longint arrival1[256];
  bit arrival_valid[256];
  longint last_nak_cycle;
  int last_nak_seq;
  longint last_retrain_cycle;

  // DLLPs taken on fdi_lp_dllp
  int lp_beat;
  logic [31:0] lp_word;
  bit lp_ofc;
  bit lp_ofc_changed;
  bit lp_complete;
  bit store_flushed;

  // FDI receive
  bit fdi_beat_one;
  beat_t fdi_beat0;
  longint fdi_cycle0;
  int dllp_beat;
  logic [31:0] dllp_value;
  bit dllp_ofc;

  function automatic void link_up();
    ptm_ref_tx_link_up(model[SIDE], phy_session);
    if (ptm_ref_rx_link_up(model[FAR], phy_session) < 0) tb_error(ptm_ref_message(model[FAR]));
    mode_active[SIDE] = mode_programmed[SIDE];
    for (int i = 0; i < 256; i++) arrival_valid[i] = 1'b0;
    start_valid = 1'b0;
    last_ack = 8'hFF;
  endfunction

  // ACK_SEQ is expected - 1 when the flit started: it never steps back, and it is at most a few
  // flits ahead of what this side has delivered on FDI.
  function automatic void check_ack(logic [7:0] ack);
    logic [7:0] delivered_last = 8'(ptm_ref_stat(model[FAR], STAT_RX_NEXT)) - 8'd1;
    logic [7:0] step = ack - last_ack;
    logic [7:0] lead = ack - delivered_last;
    if (step > 8'd64)
      tb_error($sformatf("%s: ACK_SEQ %0d after %0d", side_name(SIDE), ack, last_ack));
    if (lead > 8'd4 && lead < 8'd192)
      tb_error($sformatf("%s: ACK_SEQ %0d while flit %0d was the last delivered", side_name(SIDE),
                         ack, delivered_last));
    last_ack = ack;
  endfunction

  function automatic void wire_flit(flit_t flit);
    int index;
    int result = ptm_ref_wire_flit(model[SIDE], flit, start_cycle, index);
    if (trace)
      $display("cycle %0d: %s sends kind %0d SEQ %0d ACK_SEQ %0d%s flag %0d DLP %08x", cycle,
               side_name(SIDE), flit[1:0], flit[8*SEQ_BYTE+:8], flit[8*ACK_BYTE+:8],
               flit[HDR_NAK_BIT] ? " Nak" : "", flit[HDR_DLP_FLAG_BIT], flit[8*DLP_BYTE+:32]);
    if (result < 0) begin
      tb_error(ptm_ref_message(model[SIDE]));
      return;
    end
    check_ack(flit[8*ACK_BYTE+:8]);
    wire_commit[SIDE].push_back(start_cycle - 1);
    wire_dlp[SIDE].push_back({flit[HDR_DLP_FLAG_BIT], flit[8*DLP_BYTE+:32]});
    if (flit[HDR_NAK_BIT]) begin
      nak_start[SIDE].push_back(start_cycle);
      ptm_ref_rx_nak_flit(model[FAR], 1, cycle, 0);
    end
    if (result == WIRE_NOP) begin
      nop_start[SIDE] = start_cycle;
      nops_sent[SIDE]++;
    end
    if (result == WIRE_NEW) begin
      new_start[SIDE] = start_cycle;
      if (wire_new[SIDE] == 0) wire_new_first[SIDE] = start_cycle;
      wire_new[SIDE]++;
      wire_new_last[SIDE] = start_cycle;
      if (fdi_accept0[SIDE].exists(index) && beat1_seen) begin
        longint beat0_latency = start_cycle - 1 - fdi_accept0[SIDE][index];
        longint beat1_latency = beat1_cycle - 1 - fdi_accept1[SIDE][index];
        longint worst = beat0_latency > beat1_latency ? beat0_latency : beat1_latency;
        longint best = beat0_latency < beat1_latency ? beat0_latency : beat1_latency;
        if (worst > tx_latency_max[SIDE]) tx_latency_max[SIDE] = worst;
        if (best < tx_latency_min[SIDE]) tx_latency_min[SIDE] = best;
        tx_latency_samples[SIDE]++;
        fdi_accept0[SIDE].delete(index);
        fdi_accept1[SIDE].delete(index);
      end
    end else if (result == WIRE_REPLAY_START) begin
      string cause;
      int code;
      if (last_retrain_cycle > last_replay_cycle) begin
        cause = "retrain";
        code = 2;
        replays_retrain[SIDE]++;
      end else if (last_nak_cycle > last_replay_cycle) begin
        cause = $sformatf("Nak ACK_SEQ %0d at cycle %0d", last_nak_seq, last_nak_cycle);
        code = 0;
        replays_nak[SIDE]++;
      end else begin
        cause = "timeout";
        code = 1;
        replays_timeout[SIDE]++;
      end
      ptm_ref_log_replay(model[SIDE], int'(code == 1), flit[8*SEQ_BYTE+:8], start_cycle - 1,
                         int'(unloaded_since >= 0 && unloaded_since <= start_cycle - 6));
      replay_start_list[SIDE].push_back(start_cycle);
      replay_cause_list[SIDE].push_back(code);
      replays[SIDE]++;
      last_replay_cycle = start_cycle;
      replay_started[SIDE] = start_cycle;
      $display("cycle %0d: replay %s: from SEQ %0d, cause %s", start_cycle, side_name(SIDE),
               flit[8*SEQ_BYTE+:8], cause);
    end
  endfunction

  function automatic void arrived(flit_t flit);
    int decision = ptm_ref_rx_arrived(model[FAR], flit, cycle);
    if (trace)
      $display("cycle %0d: %s receives kind %0d SEQ %0d ACK_SEQ %0d%s CRC %s, decision %0d",
               cycle, side_name(SIDE), flit[1:0], flit[8*SEQ_BYTE+:8], flit[8*ACK_BYTE+:8],
               flit[HDR_NAK_BIT] ? " Nak" : "", ptm_ref_crc_ok(flit) ? "good" : "bad", decision);
    if (ptm_ref_arrived(model[FAR], flit) == 0) begin
      crc_bad_seen[SIDE]++;
      crc_bad_last[SIDE] = cycle;
      return;
    end
    crc_good_seen[SIDE]++;
    if (good_arrival_on[SIDE]) good_arrival[SIDE].push_back(cycle);
    if (flit[1:0] == KIND_PAYLOAD) begin
      int seq = flit[8*SEQ_BYTE+:8];
      logic [7:0] ahead = 8'(seq) - 8'(ptm_ref_stat(model[FAR], STAT_RX_NEXT));
      payload_arrival[SIDE] = cycle;
      if (ahead < 64) begin
        arrival0[seq] = in_arrival0;
        arrival1[seq] = cycle;
        arrival_valid[seq] = 1'b1;
      end
    end
    if (flit[1:0] inside {KIND_PAYLOAD, KIND_NOP} && flit[HDR_NAK_BIT]) begin
      naks_seen[SIDE]++;
      if (ptm_ref_stat(model[SIDE], STAT_REPLAYING) != 0) naks_in_replay[SIDE]++;
      last_nak_cycle = cycle;
      last_nak_seq = flit[8*ACK_BYTE+:8];
      nak_arrival[SIDE].push_back(cycle);
    end
  endfunction

  function automatic void delivered_flit(flit_t flit);
    flit_t expected;
    int index = ptm_ref_rx_flit(model[FAR], flit, expected);
    if (index < 0) begin
      tb_error(ptm_ref_message(model[FAR]));
      return;
    end
    if (delivered[SIDE] == 0) delivered_first[SIDE] = cycle;
    delivered[SIDE]++;
    delivered_last[SIDE] = cycle;
    if (arrival_valid[index%256]) begin
      longint beat0_latency = fdi_cycle0 - 1 - arrival0[index%256];
      longint beat1_latency = cycle - 1 - arrival1[index%256];
      longint worst = beat0_latency > beat1_latency ? beat0_latency : beat1_latency;
      longint best = beat0_latency < beat1_latency ? beat0_latency : beat1_latency;
      if (worst > rx_latency_max[SIDE]) rx_latency_max[SIDE] = worst;
      if (best < rx_latency_min[SIDE]) rx_latency_min[SIDE] = best;
      rx_latency_samples[SIDE]++;
      arrival_valid[index%256] = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    bit in_reset;
    in_reset = !rst_n || state == LINK_RESET || state == LINK_ERROR;

    // link sessions
    if (!rst_n) ptm_ref_rx_reset(model[FAR], cycle);
    else ptm_ref_rx_state(model[FAR], int'(state), cycle);
    if (in_reset) up = 1'b0;
    else if (state == LINK_ACTIVE && !up) begin
      up = 1'b1;
      link_up();
    end
    if (state == LINK_RETRAIN) last_retrain_cycle = cycle;
    if (state == LINK_ERROR) error_seen[SIDE] = 1'b1;

    // DLLPs into the transmit store model: the last beat is sampled at edge L and the DLLP is
    // accepted at L + 1 unless the link state is Reset in the cycle ending there
    if (in_reset) begin
      lp_beat = 0;
      lp_complete = 1'b0;
      if (!store_flushed) begin
        ptm_ref_store_flush(model[SIDE], cycle);
        if (trace) $display("cycle %0d: %s: DLLP store flushed", cycle, side_name(SIDE));
      end
      store_flushed = 1'b1;
    end else begin
      store_flushed = 1'b0;
      if (lp_complete) begin
        ptm_ref_store_accept(model[SIDE], lp_word, int'(lp_ofc), int'(lp_ofc_changed), cycle);
        if (trace)
          $display("cycle %0d: %s: DLLP %08x ofc %0d accepted", cycle, side_name(SIDE), lp_word,
                   lp_ofc);
      end
      lp_complete = 1'b0;
      if (lp_dllp_valid === 1'b1) begin
        if (lp_beat == 0) begin
          lp_ofc = lp_dllp_ofc;
          lp_ofc_changed = 1'b0;
        end else if (lp_dllp_ofc !== lp_ofc) begin
          lp_ofc_changed = 1'b1;
        end
        lp_word[lp_beat*DLLP_W+:DLLP_W] = lp_dllp;
        lp_beat++;
        if (lp_beat == DLLP_BEATS) begin
          lp_complete = 1'b1;
          lp_beat = 0;
        end
      end
    end

    // the transmit path is unloaded as the specification defines it, from the cycle it qualifies
    if (in_reset || state != LINK_ACTIVE || !rdi_pl_trdy) unloaded_since = -1;
    else if (unloaded_since < 0 && previous_state == LINK_ACTIVE && !rdi_lp_valid)
      unloaded_since = cycle;

    // RDI output: every beat that transfers is checked as part of its flit
    if (held && state == LINK_ACTIVE && (!rdi_lp_valid || rdi_lp_data != held_data))
      tb_error($sformatf("%s: rdi_lp_valid or rdi_lp_data changed before the beat transferred",
                         side_name(SIDE)));
    held = rdi_lp_valid && !rdi_pl_trdy;
    held_data = rdi_lp_data;

    // The commit point is the edge after which beat 0 is first driven with rdi_lp_valid high. A
    // beat 0 loaded at the edge the link leaves Active is not driven until the link is back, so
    // the data register alone does not tell the commit point.
    if (in_reset) begin
      out_beat_one = 1'b0;
      start_valid  = 1'b0;
    end else begin
      if (rdi_lp_valid && state != LINK_ACTIVE)
        tb_error($sformatf("%s: rdi_lp_valid outside Active", side_name(SIDE)));
      if (rdi_lp_valid && !out_beat_one && !start_valid) begin
        start_valid = 1'b1;
        start_cycle = cycle;
        if (rdi_lp_data[HDR_NAK_BIT])
          ptm_ref_rx_nak_flit(model[FAR], 0, start_cycle,
                              int'(unloaded_since >= 0 && unloaded_since <= start_cycle - 5));
      end
      if (rdi_lp_valid && out_beat_one && !beat1_seen) begin
        beat1_seen  = 1'b1;
        beat1_cycle = cycle;
      end
      if (rdi_lp_valid && rdi_pl_trdy) begin
        if (!out_beat_one) begin
          out_beat0 = rdi_lp_data;
          out_beat_one = 1'b1;
          beat1_seen = 1'b0;
        end else begin
          wire_flit({rdi_lp_data, out_beat0});
          out_beat_one = 1'b0;
          start_valid  = 1'b0;
        end
      end
      // a flit whose beat 0 has left is sent again from beat 0, with the DLP it already took
      if (state != LINK_ACTIVE) out_beat_one = 1'b0;
    end

    // RDI input
    if (in_reset || (state == LINK_ACTIVE && previous_state != LINK_ACTIVE)) in_beat_one = 1'b0;
    if (!in_reset && rdi_pl_valid && state inside {LINK_ACTIVE, LINK_RETRAIN}) begin
      if (!in_beat_one) begin
        in_beat0 = rdi_pl_data;
        in_arrival0 = cycle;
        in_beat_one = 1'b1;
      end else begin
        arrived({rdi_pl_data, in_beat0});
        in_beat_one = 1'b0;
      end
    end

    // flits delivered on FDI
    if (!rst_n) fdi_beat_one = 1'b0;
    else if (fdi_pl_valid) begin
      if (!fdi_beat_one) begin
        fdi_beat0 = fdi_pl_data;
        fdi_cycle0 = cycle;
        fdi_beat_one = 1'b1;
      end else begin
        delivered_flit({fdi_pl_data, fdi_beat0});
        fdi_beat_one = 1'b0;
      end
    end else if (fdi_beat_one) begin
      tb_error($sformatf("%s: beat 1 on fdi_pl_data did not follow beat 0", side_name(SIDE)));
      fdi_beat_one = 1'b0;
    end

    // DLLPs forwarded on FDI
    if (in_reset) dllp_beat = 0;
    else if (fdi_pl_dllp_valid) begin
      if (dllp_beat == 0) begin
        dllp_value = '0;
        dllp_ofc   = fdi_pl_dllp_ofc;
      end else if (fdi_pl_dllp_ofc != dllp_ofc) begin
        tb_error($sformatf("%s: fdi_pl_dllp_ofc changed within a DLLP", side_name(SIDE)));
      end
      dllp_value[dllp_beat*DLLP_W+:DLLP_W] = fdi_pl_dllp;
      dllp_beat++;
      if (dllp_beat == DLLP_BEATS) begin
        if (ptm_ref_rx_dllp(model[FAR], dllp_value, int'(dllp_ofc)) < 0)
          tb_error(ptm_ref_message(model[FAR]));
        dllp_checked[SIDE]++;
        dllp_beat = 0;
      end
    end else if (dllp_beat != 0) begin
      tb_error($sformatf("%s: fdi_pl_dllp beats of one DLLP not in consecutive cycles",
                         side_name(SIDE)));
      dllp_beat = 0;
    end

    previous_state = state;
  end

endmodule
