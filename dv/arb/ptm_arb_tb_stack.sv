// One protocol stack on the arbiter: flits and DLLPs out, deliveries checked in
module ptm_arb_tb_stack
  import ptm_pkg::*;
  import ptm_arb_tb_pkg::*;
#(
    parameter int STACK  = 0,
    parameter int DLLP_W = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       1:0] state,
    output logic              lp_valid,
    output beat_t             lp_data,
    input  logic              pl_trdy,
    output logic              lp_dllp_valid,
    output logic [DLLP_W-1:0] lp_dllp,
    output logic              lp_dllp_ofc,
    input  logic              pl_nio_req,
    input  logic              pl_valid,
    input  beat_t             pl_data,
    input  logic              pl_dllp_valid,
    input  logic [DLLP_W-1:0] pl_dllp,
    input  logic              pl_dllp_ofc
);

  localparam int DLLP_BEATS = 32 / DLLP_W;

  ptm_arb_rng rng;
  flit_t flit;
  bit have_flit;
  bit beat_one;
  int unsigned next_seq;

  logic [31:0] dllp_word;
  bit dllp_is_ofc;
  bit dllp_flip;
  int dllp_beat;
  longint last_dllp_start = -1000;
  int unsigned dllp_count;
  bit ofc_next;

  initial begin
    lp_valid = 1'b0;
    lp_data = '0;
    lp_dllp_valid = 1'b0;
    lp_dllp = '0;
    lp_dllp_ofc = 1'b0;
  end

  function automatic flit_t make_flit();
    flit_t bytes;
    for (int w = 0; w < 2 * BEAT_W / 32; w++) bytes[32*w+:32] = rng.next();
    bytes[7:6] = 2'b00;
    if (bad_bits[STACK] > 0) begin
      bytes[7:6] = 2'(1 + rng.below(3));
      bad_bits[STACK]--;
    end
    bytes = tag_flit(bytes, STACK, next_seq);
    next_seq++;
    if (flit_budget[STACK] > 0) begin
      flit_budget[STACK]--;
      if (flit_budget[STACK] == 0) flits_on[STACK] = 1'b0;
    end
    return bytes;
  endfunction

  // flits
  always @(posedge clk) begin
    if (rng == null) rng = new(longint'(seed) * 1000 + 11 + STACK);

    if (lp_valid && pl_trdy) begin
      if (!beat_one) begin
        beat_one = 1'b1;
        beats0_accepted[STACK]++;
        tx_accept0[STACK][tag_seq(flit[BEAT_W-1:0])] = cycle;
      end else begin
        beat_one = 1'b0;
        have_flit = 1'b0;
        tx_accept1[STACK][tag_seq(flit[BEAT_W-1:0])] = cycle;
      end
    end

    if (!rst_n || !(state inside {LINK_ACTIVE, LINK_RETRAIN})) begin
      // the arbiter flushes a partial flit and frames from beat 0 at the next Active
      lp_valid <= 1'b0;
      if (beat_one) have_flit = 1'b0;
      beat_one = 1'b0;
      // a beat offered while the stack sees Reset must not transfer
      if (offer_in_reset[STACK]) begin
        if (!have_flit) begin
          flit = make_flit();
          have_flit = 1'b1;
        end
        lp_valid <= 1'b1;
        lp_data  <= flit[BEAT_W-1:0];
      end
    end else if (!(lp_valid && !pl_trdy)) begin
      lp_valid <= 1'b0;
      if (beat_one) begin
        if (!beat1_hold[STACK] && !rng.percent(beat_gap_pct[STACK])) begin
          lp_valid <= 1'b1;
          lp_data  <= flit[2*BEAT_W-1:BEAT_W];
        end
      end else if (flits_on[STACK] || have_flit) begin
        if (!have_flit && !rng.percent(flit_gap_pct[STACK])) begin
          flit = make_flit();
          have_flit = 1'b1;
        end
        if (have_flit) begin
          lp_valid <= 1'b1;
          lp_data  <= flit[BEAT_W-1:0];
        end
      end
    end
  end

  function automatic void make_dllp();
    logic [7:0] code;
    dllp_count++;
    dllp_is_ofc = 1'b0;
    if (dllp_code_only[STACK] >= 0) begin
      code = 8'(dllp_code_only[STACK]);
      dllp_is_ofc = dllp_ofc_alternate[STACK] ? ofc_next : rng.percent(ofc_pct[STACK]);
      ofc_next = !ofc_next;
    end else if (rng.percent(other_pct[STACK])) begin
      code = OTHER_CODE + 8'(rng.below(4));
    end else begin
      code = FC_CODE[rng.below(3)] | 8'(rng.below(4));
      dllp_is_ofc = rng.percent(ofc_pct[STACK]);
    end
    dllp_word = dllp_value(STACK, dllp_count, code);
    dllp_flip = 1'b0;
    case (dllp_bad[STACK])
      BAD_UNMAPPED: begin
        dllp_word[7:0] = UNMAPPED_CODE;
        dllp_is_ofc = 1'b0;
      end
      BAD_ZERO: begin
        dllp_word = '0;
        dllp_is_ofc = 1'b0;
      end
      BAD_OFC_BIT31: begin
        dllp_word[31] = 1'b1;
        dllp_word[7:0] = FC_CODE[0];
        dllp_is_ofc = 1'b1;
      end
      BAD_OFC_CHANGE: dllp_flip = DLLP_BEATS > 1;
      default: ;
    endcase
    dllp_bad[STACK] = BAD_NONE;
    if (dllp_budget[STACK] > 0) begin
      dllp_budget[STACK]--;
      if (dllp_budget[STACK] == 0) dllps_on[STACK] = 1'b0;
    end
  endfunction

  // DLLPs, byte 0 first, no backpressure
  always @(posedge clk) begin
    if (rng == null) rng = new(longint'(seed) * 1000 + 11 + STACK);
    if (!rst_n || !(state inside {LINK_ACTIVE, LINK_RETRAIN})) begin
      lp_dllp_valid <= 1'b0;
      dllp_beat = 0;
      if (offer_in_reset[STACK]) begin
        lp_dllp_valid <= 1'b1;
        lp_dllp <= DLLP_W'(dllp_value(STACK, 0, FC_CODE[0]));
        lp_dllp_ofc <= 1'b0;
      end
    end else begin
      if (lp_dllp_valid) begin
        if (dllp_beat == 0) tx_dllp_first[STACK][dllp_word[29:8]] = cycle;
        dllp_beat++;
        if (dllp_beat == DLLP_BEATS) begin
          dllps_sent[STACK]++;
          dllp_beat = 0;
        end
      end

      lp_dllp_valid <= 1'b0;
      if (dllp_beat > 0) begin
        if (!dllp_hold_last[STACK] && !rng.percent(dllp_gap_pct[STACK])) begin
          lp_dllp_valid <= 1'b1;
          lp_dllp <= dllp_word[dllp_beat*DLLP_W+:DLLP_W];
          lp_dllp_ofc <= (dllp_flip && dllp_beat == DLLP_BEATS - 1) ? !dllp_is_ofc : dllp_is_ofc;
        end
      end else if ((dllps_on[STACK] || dllp_bad[STACK] != BAD_NONE) &&
                   cycle - last_dllp_start >= dllp_interval[STACK]) begin
        make_dllp();
        last_dllp_start = cycle;
        lp_dllp_valid <= 1'b1;
        lp_dllp <= dllp_word[0+:DLLP_W];
        lp_dllp_ofc <= dllp_is_ofc;
      end
    end
  end

  // deliveries: whole flits in order, arbiter bits clear
  bit pl_beat_one;
  int unsigned last_rx_seq;
  bit rx_seen;
  logic [31:0] pl_word;
  int pl_dllp_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      pl_beat_one  = 1'b0;
      pl_dllp_beat = 0;
    end else begin
      if (pl_beat_one) begin
        if (!pl_valid) tb_error($sformatf("s%0d_pl_valid: beat 0 without its beat 1", STACK));
        pl_beat_one = 1'b0;
      end else if (pl_valid) begin
        pl_beat_one = 1'b1;
        if (pl_data[7:6] != 2'b00)
          tb_error($sformatf("s%0d_pl_data: arbiter bits %b left set", STACK, pl_data[7:6]));
        if (tag_valid(pl_data)) begin
          automatic int unsigned seq = tag_seq(pl_data);
          if (tag_stack(pl_data) != STACK)
            tb_error($sformatf("s%0d_pl_data: flit of stack %0d", STACK, tag_stack(pl_data)));
          else if (rx_seen && seq <= last_rx_seq)
            tb_error($sformatf("s%0d_pl_data: flit %0d after %0d", STACK, seq, last_rx_seq));
          last_rx_seq = seq;
          rx_seen = 1'b1;
          if (rx_sent_cycle[STACK].exists(seq)) begin
            automatic longint latency = cycle - rx_sent_cycle[STACK][seq];
            if (latency > rx_latency_max) rx_latency_max = latency;
            rx_latency_samples++;
            rx_sent_cycle[STACK].delete(seq);
          end
        end
        delivered[STACK]++;
      end

      if (pl_dllp_valid) begin
        if (pl_dllp_beat == 0) pl_word = '0;
        pl_word[pl_dllp_beat*DLLP_W+:DLLP_W] = pl_dllp;
        pl_dllp_beat++;
        if (pl_dllp_beat == DLLP_BEATS) begin
          pl_dllp_beat = 0;
          rx_dllps_delivered[STACK]++;
          if (pl_word == '0) tb_error($sformatf("s%0d_pl_dllp: NOP delivered", STACK));
          if (pl_dllp_ofc && pl_word[31])
            tb_error($sformatf("s%0d_pl_dllp: Optimized_Update_FC with bit 31", STACK));
          if (pl_word[30] == 1'(STACK) && pl_word != '0) begin
            automatic int unsigned number = pl_word[29:8];
            if (rx_dllp_first[STACK].exists(number)) begin
              automatic longint latency = cycle - rx_dllp_first[STACK][number] - (DLLP_BEATS - 1);
              if (latency > dllp_rx_latency_max) dllp_rx_latency_max = latency;
              dllp_rx_latency_samples++;
              rx_dllp_first[STACK].delete(number);
            end
          end
        end
      end else begin
        pl_dllp_beat = 0;
      end
    end
  end

endmodule
