// DLLP transmit merge. We collect each stack's DLLPs from its lp_dllp, check them, rewrite
// byte 0 through the map table and keep them in a queue of four per stack. A single serializer
// takes the queue heads in turn and sends them on the adapter's lp_dllp back to back.
// A DLLP whose row allows replacement overwrites the newest entry of its stack's queue when that
// entry holds the same rewritten byte 0 and kind and is not being taken.
module ptm_arb_dllp_tx
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    ptm_arb_cfg_if.unit          cfg,
    ptm_arb_event_if.dllp_tx_src ev,

    input logic [STACKS-1:0] lp_dllp_valid,
    input logic [DLLP_W-1:0] lp_dllp      [STACKS],
    input logic [STACKS-1:0] lp_dllp_ofc,

    input  logic [       1:0] ad_pl_state_sts,
    output logic              ad_lp_dllp_valid,
    output logic [DLLP_W-1:0] ad_lp_dllp,
    output logic              ad_lp_dllp_ofc
);

  localparam int BEATS = DLLP_BITS / DLLP_W;
  localparam int BEAT_CNT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int PTR_W = $clog2(DLLP_QUEUE_DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  if (DLLP_W != 16 && DLLP_W != 32) begin : g_width_check
    $error("DLLP_W must be 16 or 32");
  end

  typedef struct packed {
    logic                 ofc;
    logic [DLLP_BITS-1:0] dllp;
  } entry_t;

  ptm_arb_dllp_tx_ev_t events;
  localparam int FLUSH_W = $bits(events.flush_0);

  ptm_link_e                        ad_state;
  logic                             link_cut;
  logic                             link_down;

  // deserializer
  logic            [    STACKS-1:0] live;
  logic            [    STACKS-1:0] beat_in;
  logic            [    STACKS-1:0] drop;
  logic            [BEAT_CNT_W-1:0] beat_count   [STACKS];
  logic            [    STACKS-1:0] first_beat;
  logic            [    STACKS-1:0] last_beat;
  logic            [ DLLP_BITS-1:0] word         [STACKS];
  logic            [    STACKS-1:0] word_ofc;
  logic            [    STACKS-1:0] word_ofc_bad;
  logic            [    STACKS-1:0] pending;

  // checks and map
  ptm_map_result_t                  map_result   [STACKS];
  logic            [    STACKS-1:0] accept;
  logic            [    STACKS-1:0] word_zero;
  logic            [    STACKS-1:0] word_bit31;
  logic            [    STACKS-1:0] ofc_change;
  logic            [    STACKS-1:0] malformed;
  logic            [    STACKS-1:0] unmapped;
  logic            [    STACKS-1:0] mapped;
  entry_t                           new_entry    [STACKS];

  // queues
  entry_t                           head_entry   [STACKS];
  entry_t                           newest_entry [STACKS];
  logic            [     PTR_W-1:0] head_ptr     [STACKS];
  logic            [     PTR_W-1:0] tail_ptr     [STACKS];
  logic            [     PTR_W-1:0] newest_ptr   [STACKS];
  logic            [   COUNT_W-1:0] count        [STACKS];
  logic            [    STACKS-1:0] newest_kept;
  logic            [    STACKS-1:0] newest_same;
  logic            [    STACKS-1:0] room;
  logic            [    STACKS-1:0] replace;
  logic            [    STACKS-1:0] append;
  logic            [    STACKS-1:0] full;
  logic            [   FLUSH_W-1:0] flush_count  [STACKS];

  // merge and serializer
  logic            [    STACKS-1:0] head_ready;
  logic                             can_load;
  logic                             take_any;
  logic                             take_stack;
  logic                             last_stack;
  logic            [    STACKS-1:0] take;
  entry_t                           take_entry;
  logic                             ser_valid;
  logic            [BEAT_CNT_W-1:0] ser_beat;
  logic                             ser_last;
  logic                             ser_ofc;
  logic            [ DLLP_BITS-1:0] ser_word;
  logic            [ DLLP_BITS-1:0] ser_shifted;

  // adapter state
  // The cut uses the raw port so that ad_lp_dllp_valid drops one cycle after the adapter shows
  // Reset or LinkError. Loads also wait for the registered state, which the flushes follow.
  assign ad_state  = ptm_link_e'(ad_pl_state_sts);
  assign link_cut  = (ad_state == LINK_RESET) || (ad_state == LINK_ERROR);
  assign link_down = link_cut || (cfg.link_state == LINK_RESET) || (cfg.link_state == LINK_ERROR);

  for (genvar s = 0; s < STACKS; s++) begin : g_stack

    // lp_dllp deserializer
    assign live[s] = cfg.active[s]
        && ((cfg.link_state == LINK_ACTIVE) || (cfg.link_state == LINK_RETRAIN));
    assign beat_in[s] = lp_dllp_valid[s] && live[s];
    assign drop[s] = cfg.flush[s] || !live[s];
    assign first_beat[s] = (beat_count[s] == '0);
    assign last_beat[s] = (beat_count[s] == BEAT_CNT_W'(BEATS - 1));

    always_ff @(posedge clk) begin
      if (!rst_n || drop[s]) begin
        beat_count[s]   <= '0;
        pending[s]      <= 1'b0;
        word_ofc[s]     <= 1'b0;
        word_ofc_bad[s] <= 1'b0;
      end else begin
        pending[s] <= beat_in[s] && last_beat[s];
        if (beat_in[s]) begin
          beat_count[s] <= last_beat[s] ? '0 : beat_count[s] + 1'b1;
          if (first_beat[s]) begin
            word_ofc[s]     <= lp_dllp_ofc[s];
            word_ofc_bad[s] <= 1'b0;
          end else if (lp_dllp_ofc[s] != word_ofc[s]) begin
            word_ofc_bad[s] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_in[s]) word[s][beat_count[s]*DLLP_W+:DLLP_W] <= lp_dllp[s];
    end

    // checks in order
    ptm_arb_map #(
        .RESTORE(1'b0)
    ) u_map (
        .rows    (cfg.map_row),
        .stack_id(1'(s)),
        .ofc     (word_ofc[s]),
        .byte0   (word[s][7:0]),
        .result  (map_result[s])
    );

    assign accept[s] = pending[s] && live[s] && !cfg.flush[s];
    assign word_zero[s] = (word[s] == '0);
    assign word_bit31[s] = word_ofc[s] && word[s][MARKER_BIT];

    assign ofc_change[s] = accept[s] && word_ofc_bad[s];
    assign malformed[s] = accept[s] && !word_ofc_bad[s] && (word_zero[s] || word_bit31[s]);
    assign unmapped[s] = accept[s] && !word_ofc_bad[s] && !word_zero[s] && !word_bit31[s]
        && !map_result[s].hit;
    assign mapped[s] = accept[s] && !word_ofc_bad[s] && !word_zero[s] && !word_bit31[s]
        && map_result[s].hit;

    assign new_entry[s] = {word_ofc[s], word[s][DLLP_BITS-1:8], map_result[s].byte0};

    // replace, append or drop
    // The newest entry stays after this edge unless it is the only one and is being taken.
    assign newest_ptr[s] = tail_ptr[s] - 1'b1;
    assign newest_kept[s] = (count[s] > COUNT_W'(1)) || ((count[s] == COUNT_W'(1)) && !take[s]);
    assign newest_same[s] = newest_kept[s] && (newest_entry[s].ofc == word_ofc[s])
        && (newest_entry[s].dllp[7:0] == map_result[s].byte0);
    assign room[s] = (count[s] != COUNT_W'(DLLP_QUEUE_DEPTH)) || take[s];

    assign replace[s] = mapped[s] && map_result[s].replace && newest_same[s];
    assign append[s] = mapped[s] && !replace[s] && room[s];
    assign full[s] = mapped[s] && !replace[s] && !room[s];

    // queue
    entry_t slots[DLLP_QUEUE_DEPTH];

    always_ff @(posedge clk) begin
      if (!rst_n || cfg.flush[s]) begin
        head_ptr[s] <= '0;
        tail_ptr[s] <= '0;
        count[s]    <= '0;
      end else begin
        if (take[s]) head_ptr[s] <= head_ptr[s] + 1'b1;
        if (append[s]) tail_ptr[s] <= tail_ptr[s] + 1'b1;
        count[s] <= count[s] + COUNT_W'(append[s]) - COUNT_W'(take[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (append[s]) slots[tail_ptr[s]] <= new_entry[s];
      else if (replace[s]) slots[newest_ptr[s]] <= new_entry[s];
    end

    assign head_entry[s]   = slots[head_ptr[s]];
    assign newest_entry[s] = slots[newest_ptr[s]];

    // flush count
    // A head taken at the flush edge is sent, so it is not counted. A partial DLLP includes a
    // beat sampled at the flush edge, and a complete DLLP waiting for its accept edge counts too.
    always_comb begin
      flush_count[s] = '0;
      if (cfg.flush[s]) flush_count[s] = FLUSH_W'(count[s]) - FLUSH_W'(take[s]);
      if (drop[s] && pending[s]) flush_count[s] = flush_count[s] + 1'b1;
      if (drop[s] && (!first_beat[s] || beat_in[s])) flush_count[s] = flush_count[s] + 1'b1;
    end

    assign head_ready[s] = (count[s] != '0) && cfg.active[s];
  end

  // round-robin merge
  // A queue whose stack has left Active waits for its flush and is never taken.
  assign ser_last   = (ser_beat == BEAT_CNT_W'(BEATS - 1));
  assign can_load   = !ser_valid || ser_last;
  assign take_any   = can_load && !link_down && (head_ready != '0);
  assign take_stack = (head_ready == '1) ? !last_stack : head_ready[1];

  always_comb begin
    take = '0;
    take[take_stack] = take_any;
  end

  assign take_entry = head_entry[take_stack];

  always_ff @(posedge clk) begin
    if (!rst_n) last_stack <= 1'b1;
    else if (take_any) last_stack <= take_stack;
  end

  // serializer
  if (BEATS > 1) begin : g_shift
    assign ser_shifted = DLLP_BITS'(ser_word[DLLP_BITS-1:DLLP_W]);
  end else begin : g_no_shift
    assign ser_shifted = ser_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_cut) begin
      ser_valid <= 1'b0;
      ser_beat  <= '0;
      ser_ofc   <= 1'b0;
      ser_word  <= '0;
    end else if (take_any) begin
      ser_valid <= 1'b1;
      ser_beat  <= '0;
      ser_ofc   <= take_entry.ofc;
      ser_word  <= take_entry.dllp;
    end else if (ser_valid && !ser_last) begin
      ser_beat <= ser_beat + 1'b1;
      ser_word <= ser_shifted;
    end else begin
      ser_valid <= 1'b0;
      ser_beat  <= '0;
      ser_ofc   <= 1'b0;
    end
  end

  assign ad_lp_dllp_valid = ser_valid;
  assign ad_lp_dllp = ser_word[DLLP_W-1:0];
  assign ad_lp_dllp_ofc = ser_ofc;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.dllp_in    <= accept;
      events.dllp_sent  <= take;
      events.replaced   <= replace;
      events.malformed  <= malformed;
      events.unmapped   <= unmapped;
      events.full       <= full;
      events.ofc_change <= ofc_change;
      events.flush_0    <= flush_count[0];
      events.flush_1    <= flush_count[1];
    end
  end

  assign ev.dllp_tx = events;

endmodule
