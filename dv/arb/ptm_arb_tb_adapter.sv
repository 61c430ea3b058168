// The adapter's FDI as the arbiter sees it, with the far arbiter's messages and traffic
module ptm_arb_tb_adapter
  import ptm_pkg::*;
  import ptm_arb_tb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              lp_valid,
    input  beat_t             lp_data,
    output logic              pl_trdy,
    input  logic              lp_dllp_valid,
    input  logic [DLLP_W-1:0] lp_dllp,
    input  logic              lp_dllp_ofc,
    output logic              pl_nio_req,
    output logic              pl_valid,
    output beat_t             pl_data,
    output logic              pl_dllp_valid,
    output logic [DLLP_W-1:0] pl_dllp,
    output logic              pl_dllp_ofc,
    output logic [       1:0] pl_state_sts
);

  localparam int DLLP_BEATS = 32 / DLLP_W;

  typedef enum int {
    RX_DATA,
    RX_MESSAGE,
    RX_LONE_BEAT0
  } rx_kind_e;

  typedef struct {
    flit_t    flit;
    rx_kind_e kind;
    int       stack;
  } rx_item_t;

  typedef struct {
    longint due;
    int     stack;
    int     code;
  } far_event_t;

  ptm_arb_rng rng;

  // far arbiter
  bit far_sent[2];
  bit far_got[2];
  far_event_t far_events[$];
  rx_item_t rx_fifo[$];
  int unsigned rx_seq[2];

  // delivery in progress
  rx_item_t rx_current;
  bit rx_beat_one;
  bit rx_idle_next;

  // forwarded DLLP in progress and injected ones
  logic [31:0] rx_word;
  bit rx_word_ofc;
  int rx_dllp_beat;
  int unsigned rx_dllp_count[2];
  logic [32:0] dllp_inject[$];

  // transmit side as seen
  bit ad_beat_one;
  beat_t ad_beat0;
  int unsigned ad_last_seq[2];
  bit ad_seen[2];
  logic prev_valid;
  logic prev_trdy;
  beat_t prev_data;
  logic [1:0] prev_state;
  logic [31:0] ad_word;
  int ad_dllp_beat;
  int unsigned ad_last_dllp[2];
  bit ad_dllp_seen[2];

  initial begin
    pl_trdy = 1'b0;
    pl_nio_req = 1'b0;
    pl_valid = 1'b0;
    pl_data = '0;
    pl_dllp_valid = 1'b0;
    pl_dllp = '0;
    pl_dllp_ofc = 1'b0;
    pl_state_sts = LINK_RESET;
  end

  function automatic bit link_down(int state);
    return state == LINK_RESET || state == LINK_ERROR;
  endfunction

  function automatic flit_t message_flit(int stack, int code);
    flit_t bytes = '0;
    bytes[7] = 1'(stack);
    bytes[6] = 1'b1;
    bytes[32+:8] = 8'(code);
    return bytes;
  endfunction

  // test requests
  function automatic void push_message(int stack, int code);
    rx_item_t item;
    item.flit = message_flit(stack, code);
    item.kind = RX_MESSAGE;
    item.stack = stack;
    rx_fifo.push_back(item);
  endfunction

  function automatic void push_data(int stack);
    rx_item_t item;
    for (int w = 0; w < 2 * BEAT_W / 32; w++) item.flit[32*w+:32] = rng.next();
    item.flit[7] = 1'(stack);
    item.flit[6] = 1'b0;
    item.flit = tag_flit(item.flit, stack, rx_seq[stack]);
    rx_seq[stack]++;
    item.kind = RX_DATA;
    item.stack = stack;
    rx_fifo.push_back(item);
  endfunction

  function automatic void push_lone_beat0(int stack);
    rx_item_t item;
    item.flit = '0;
    item.flit[7] = 1'(stack);
    item.flit = tag_flit(item.flit, stack, 32'hFFFF_FFFF);
    item.kind = RX_LONE_BEAT0;
    item.stack = stack;
    rx_fifo.push_back(item);
  endfunction

  function automatic void push_dllp(logic [31:0] value, bit ofc);
    dllp_inject.push_back({ofc, value});
  endfunction

  // far stack's traffic as this end must restore it
  function automatic logic [32:0] far_dllp(int stack);
    logic [7:0] code;
    bit ofc = 1'b0;
    int wire_code;
    rx_dllp_count[stack]++;
    if (rng.percent(20)) code = OTHER_CODE + 8'(rng.below(4));
    else begin
      code = FC_CODE[rng.below(3)] | 8'(rng.below(4));
      ofc  = rng.percent(rx_ofc_pct);
    end
    wire_code = ptm_arb_ref_map_tx(far_map, stack, int'(ofc), int'(code));
    if (wire_code < 0) $fatal(1, "far map has no row for stack %0d code %02x", stack, code);
    return {ofc, dllp_value(stack, rx_dllp_count[stack], 8'(wire_code))};
  endfunction

  function automatic void far_reset();
    for (int s = 0; s < 2; s++) begin
      far_sent[s] = 1'b0;
      far_got[s]  = 1'b0;
    end
    far_events.delete();
    rx_fifo.delete();
  endfunction

  // a message from this end reaching the far arbiter
  function automatic void far_take(int stack, int code);
    if (code == MSG_ACTIVE) begin
      if (far_got[stack]) return;
      far_got[stack] = 1'b1;
      if (far_sent[stack] && !far_enable[stack]) begin
        push_message(stack, MSG_RESET);
        far_sent[stack] = 1'b0;
        far_got[stack]  = 1'b0;
      end
    end else if (code == MSG_RESET) begin
      if (far_got[stack]) begin
        far_sent[stack] = 1'b0;
        far_got[stack]  = 1'b0;
      end
    end
  endfunction

  always @(posedge clk) begin
    int state;
    if (rng == null) rng = new(longint'(seed) * 1000 + 71);
    state = adapter_state;

    // link state and backpressure for the coming cycle
    pl_state_sts <= 2'(state);
    if (state == LINK_ACTIVE) begin
      if (ad_stall_hold) pl_trdy <= 1'b0;
      else pl_trdy <= !rng.percent(ad_stall_pct);
    end else begin
      pl_trdy <= 1'b0;
    end
    if (nio_pct > 0 && rng.percent(nio_pct)) pl_nio_req <= !pl_nio_req;
    else if (nio_pct == 0) pl_nio_req <= 1'b0;

    // Deliveries, beat 1 always in the cycle after beat 0. As in the adapter, one may begin in
    // the first cycle that shows Reset or LinkError.
    pl_valid <= 1'b0;
    if (!rst_n) begin
      rx_beat_one = 1'b0;
    end else if (rx_beat_one) begin
      pl_valid <= 1'b1;
      pl_data <= rx_current.flit[2*BEAT_W-1:BEAT_W];
      rx_beat_one = 1'b0;
      if (!rx_current.flit[6]) rx_data_flits[rx_current.flit[7]]++;
    end else if (rx_idle_next) begin
      // the cycle after a lone beat 0 stays empty, so that beat is seen without its beat 1
      rx_idle_next = 1'b0;
    end else if ((state == LINK_ACTIVE || (state == LINK_RETRAIN && rx_in_retrain) ||
                  (link_down(state) && pl_state_sts == LINK_ACTIVE && rng.percent(50))) &&
                 rx_fifo.size() > 0 && !rng.percent(rx_gap_pct)) begin
      rx_current = rx_fifo.pop_front();
      pl_valid <= 1'b1;
      pl_data <= rx_current.flit[BEAT_W-1:0];
      rx_beat_one = rx_current.kind != RX_LONE_BEAT0;
      rx_idle_next = rx_current.kind == RX_LONE_BEAT0;
      if (rx_current.kind == RX_DATA)
        rx_sent_cycle[rx_current.stack][tag_seq(rx_current.flit[BEAT_W-1:0])] = cycle + 1;
    end

    if (!rst_n || link_down(state)) far_reset();
    if (rst_n && link_down(state) && !link_down(pl_state_sts)) link_downs++;

    // far arbiter: its ACTIVE, its disable, and what reaches it from here
    if (rst_n && state == LINK_ACTIVE && far_answer) begin
      for (int s = 0; s < 2; s++) begin
        if (far_enable[s] && !far_sent[s]) begin
          push_message(s, MSG_ACTIVE);
          far_sent[s] = 1'b1;
        end
        if (!far_enable[s] && far_sent[s] && far_got[s]) begin
          push_message(s, MSG_RESET);
          far_sent[s] = 1'b0;
          far_got[s]  = 1'b0;
        end
      end
    end
    while (far_events.size() > 0 && far_events[0].due <= cycle) begin
      automatic far_event_t event_now = far_events.pop_front();
      far_take(event_now.stack, event_now.code);
    end

    // far stacks' data flits
    for (int s = 0; s < 2; s++)
      if (rx_flits_on[s] && far_sent[s] && far_got[s] && rx_fifo.size() < 3 && rng.percent(50))
        push_data(s);

    // forwarded DLLPs in consecutive cycles, cut off by a link reset
    pl_dllp_valid <= 1'b0;
    if (!rst_n || link_down(state)) begin
      rx_dllp_beat = 0;
    end else if (rx_dllp_beat > 0) begin
      pl_dllp_valid <= 1'b1;
      pl_dllp <= rx_word[rx_dllp_beat*DLLP_W+:DLLP_W];
      pl_dllp_ofc <= rx_word_ofc;
      rx_dllp_beat = rx_dllp_beat + 1 == DLLP_BEATS ? 0 : rx_dllp_beat + 1;
    end else if (!rng.percent(rx_dllp_gap_pct)) begin
      logic [32:0] next_dllp;
      automatic bit have = 1'b0;
      if (dllp_inject.size() > 0) begin
        next_dllp = dllp_inject.pop_front();
        have = 1'b1;
      end else if (rx_dllps_on[0] || rx_dllps_on[1]) begin
        automatic int s = rx_dllps_on[0] && rx_dllps_on[1] ? int'(rng.below(2)) :
            int'(rx_dllps_on[1]);
        next_dllp = far_dllp(s);
        have = 1'b1;
      end
      if (have) begin
        automatic int hit = ptm_arb_ref_map_rx(far_map, int'(next_dllp[32]), int'(next_dllp[7:0]));
        if (hit >= 0 && next_dllp[30] == 1'(hit >> 8))
          rx_dllp_first[hit>>8][next_dllp[29:8]] = cycle + 1;
        rx_dllps_all++;
        rx_word = next_dllp[31:0];
        rx_word_ofc = next_dllp[32];
        pl_dllp_valid <= 1'b1;
        pl_dllp <= rx_word[0+:DLLP_W];
        pl_dllp_ofc <= rx_word_ofc;
        rx_dllp_beat = DLLP_BEATS > 1 ? 1 : 0;
      end
    end
  end

  // what the arbiter sends: held beats, whole flits, stack order, messages to the far end
  always @(posedge clk) begin
    if (!rst_n) begin
      ad_beat_one = 1'b0;
      ad_dllp_beat = 0;
    end else begin
      if (prev_valid && !prev_trdy && !link_down(prev_state)) begin
        if (!lp_valid) tb_error("ad_lp_valid fell before its beat transferred");
        else if (lp_data != prev_data) tb_error("ad_lp_data changed before the beat transferred");
      end

      if (lp_valid && (!prev_valid || prev_trdy)) begin
        if (!ad_beat_one && !lp_data[6] && tag_valid(lp_data)) begin
          automatic int s = int'(lp_data[7]);
          automatic int unsigned seq = tag_seq(lp_data);
          if (tx_accept0[s].exists(seq)) begin
            automatic longint latency = cycle - tx_accept0[s][seq];
            if (latency > tx_latency_max[s]) tx_latency_max[s] = latency;
            tx_latency_samples[s]++;
          end
        end
        if (ad_beat_one && !ad_beat0[6] && tag_valid(ad_beat0)) begin
          automatic int s = int'(ad_beat0[7]);
          automatic int unsigned seq = tag_seq(ad_beat0);
          if (tx_accept1[s].exists(seq)) begin
            automatic longint latency = cycle - tx_accept1[s][seq];
            if (latency > tx_latency_max[s]) tx_latency_max[s] = latency;
            tx_latency_samples[s]++;
          end
        end
      end

      if (link_down(pl_state_sts)) begin
        if (!link_down(prev_state) && (ad_beat_one || (lp_valid && !pl_trdy))) flits_cut++;
        if (!link_down(prev_state) && ad_dllp_beat != 0) dllps_cut++;
        ad_beat_one = 1'b0;
      end else if (lp_valid && pl_trdy) begin
        if (!ad_beat_one) begin
          ad_beat0 = lp_data;
          ad_beat_one = 1'b1;
        end else begin
          ad_beat_one = 1'b0;
          ad_flit_transfers++;
          if (ad_beat0[6]) begin
            automatic int s = int'(ad_beat0[7]);
            automatic int code = int'(ad_beat0[32+:8]);
            far_event_t event_new;
            ad_messages[s][code&3]++;
            if (ad_beat0[BEAT_W-1:0] != message_flit(s, code) || lp_data != '0)
              tb_error($sformatf("message flit of stack %0d is not zero outside bytes 0 and 4", s));
            event_new.due = cycle + rng.range(far_delay_min, far_delay_max);
            event_new.stack = s;
            event_new.code = code;
            far_events.push_back(event_new);
          end else if (tag_valid(ad_beat0)) begin
            automatic int s = int'(ad_beat0[7]);
            automatic int unsigned seq = tag_seq(ad_beat0);
            ad_flits[s]++;
            ad_flits_total[s]++;
            if (tag_stack(ad_beat0) != s)
              tb_error($sformatf("flit of stack %0d sent with stack bit %0d", tag_stack(ad_beat0), s));
            else if (ad_seen[s] && seq <= ad_last_seq[s])
              tb_error($sformatf("stack %0d: flit %0d sent after %0d", s, seq, ad_last_seq[s]));
            else if (ad_seen[s] && seq != ad_last_seq[s] + 1) ad_seq_gaps[s]++;
            ad_last_seq[s] = seq;
            ad_seen[s] = 1'b1;
            tx_accept0[s].delete(seq);
            tx_accept1[s].delete(seq);
          end
        end
      end

      // merged DLLPs: back to their stack by the far map, each stack in order
      if (lp_dllp_valid) begin
        if (ad_dllp_beat == 0) ad_word = '0;
        ad_word[ad_dllp_beat*DLLP_W+:DLLP_W] = lp_dllp;
        ad_dllp_beat++;
        if (ad_dllp_beat == DLLP_BEATS) begin
          int hit;
          ad_dllp_beat = 0;
          hit = ptm_arb_ref_map_rx(far_map, int'(lp_dllp_ofc), int'(ad_word[7:0]));
          if (hit < 0) begin
            tb_error($sformatf("ad_lp_dllp %08x ofc %0d maps to no stack", ad_word, lp_dllp_ofc));
          end else begin
            automatic int s = hit >> 8;
            automatic int unsigned number = ad_word[29:8];
            if (ad_word[30] != 1'(s))
              tb_error($sformatf("ad_lp_dllp %08x of stack %0d restores to stack %0d", ad_word,
                                 ad_word[30], s));
            else if (ad_dllp_seen[s] && number <= ad_last_dllp[s])
              tb_error($sformatf("stack %0d: DLLP %0d sent after %0d", s, number,
                                 ad_last_dllp[s]));
            else if (ad_dllp_seen[s] && number != ad_last_dllp[s] + 1) ad_dllp_gaps[s]++;
            ad_dllps[s]++;
            ad_last_dllp[s]  = number;
            ad_dllp_seen[s] = 1'b1;
            if (tx_dllp_first[s].exists(number)) begin
              automatic longint latency = cycle - tx_dllp_first[s][number] - (DLLP_BEATS - 1);
              if (latency > dllp_tx_latency_max) dllp_tx_latency_max = latency;
              dllp_tx_latency_samples++;
              tx_dllp_first[s].delete(number);
            end
          end
        end
      end else begin
        ad_dllp_beat = 0;
      end
    end
    prev_valid = lp_valid;
    prev_trdy  = pl_trdy;
    prev_data  = lp_data;
    prev_state = pl_state_sts;
  end

endmodule
