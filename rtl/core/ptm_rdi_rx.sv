// RDI receive: beat assembly, CRC check, the sequence window and Nak scheduling.
// Beat 0 is held until the flit's CRC is known, and then every CRC-good payload or NOP flit goes
// to DLP receive with its two beats in consecutive cycles, marked for delivery when it was the
// expected one. The sequence distance is worked out one cycle before the CRC compare, so the
// decision stage only combines the two with the Nak state.
module ptm_rdi_rx
  import ptm_pkg::*;
  import ptm_crc_pkg::*;
  import ptm_crc_block_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.unit        ctrl,
    ptm_event_if.rdi_rx_src ev,
    ptm_ack_if.rx           ack,
    ptm_rxflit_if.src       out,

    input logic              rdi_pl_valid,
    input logic [BEAT_W-1:0] rdi_pl_data
);

  localparam int WINDOW_W = 6;
  localparam int RUN_W = 8;

  logic flush;
  logic active;
  logic live;
  logic was_active_q;
  logic link_up;

  assign flush   = ctrl.state == LINK_RESET;
  assign active  = ctrl.state == LINK_ACTIVE;
  assign live    = active || ctrl.state == LINK_RETRAIN;
  assign link_up = active && !was_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) was_active_q <= 1'b0;
    else was_active_q <= active;
  end

  // Beat assembly

  // Beats that were already on the wire still arrive during Retrain, so we keep assembling then
  // and restart the framing at link-up, where a lone beat 0 is the sender's rewound flit.
  logic              take;
  logic              beat_count_q;
  logic              framing_reset;
  logic              partial_drop;
  logic              assembly_valid_q;
  logic              assembly_beat_q;
  logic [BEAT_W-1:0] assembly_data_q;

  assign framing_reset = link_up || !live;
  assign partial_drop  = framing_reset && beat_count_q;
  assign take          = rdi_pl_valid && live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count_q     <= 1'b0;
      assembly_valid_q <= 1'b0;
      assembly_beat_q  <= 1'b0;
    end else begin
      if (framing_reset) beat_count_q <= take;
      else if (take) beat_count_q <= !beat_count_q;
      assembly_valid_q <= take;
      if (take) assembly_beat_q <= framing_reset ? 1'b0 : beat_count_q;
    end
  end

  // Loaded every cycle and used only with assembly_valid_q, to save an enable on 1024 bits
  always_ff @(posedge clk) begin
    assembly_data_q <= rdi_pl_data;
  end

  // Matrix stage

  logic [BEAT_W-1:0] matrix_in;
  logic [ CRC_W-1:0] beat_crc;
  logic [ CRC_W-1:0] tail_crc;
  logic [BEAT_W-1:0] hold_data_q;
  logic [ CRC_W-1:0] head_crc_q;
  logic [BEAT_W-1:0] tail_data_q;
  logic [ CRC_W-1:0] tail_crc_q;
  logic [ CRC_W-1:0] expect_crc_q;
  logic              check_valid_q;

  assign matrix_in = assembly_beat_q ? {assembly_data_q[B1_CRC_COVER_W-1:0], CRC_W'(0)} :
      assembly_data_q;

  assign beat_crc = block_crc(matrix_in);

  assign tail_crc = tail_crc_of(head_crc_q);

  always_ff @(posedge clk) begin
    if (assembly_valid_q && !assembly_beat_q) begin
      hold_data_q <= assembly_data_q;
      head_crc_q  <= beat_crc;
    end
    if (assembly_valid_q && assembly_beat_q) begin
      tail_data_q  <= assembly_data_q;
      tail_crc_q   <= beat_crc;
      expect_crc_q <= CRC_ZERO_BODY ^ tail_crc ^ assembly_data_q[B1_CRC_LSB+:CRC_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) check_valid_q <= 1'b0;
    else check_valid_q <= assembly_valid_q && assembly_beat_q && !flush;
  end

  // Sequence distance

  logic [SEQ_W-1:0] expected_q;
  logic [SEQ_W-1:0] hold_seq;
  logic [SEQ_W-1:0] distance;
  logic             distance_zero_q;
  logic             distance_ahead_q;
  logic             distance_behind_q;
  logic             distance_last_q;
  logic             distance_near_q;
  logic [SEQ_W-1:0] seq_next_q;

  assign hold_seq = hold_data_q[B0_SEQ_LSB+:SEQ_W];
  assign distance = hold_seq - expected_q;

  // ahead 1..63, behind 192..255, last 255, near 0..63
  always_ff @(posedge clk) begin
    if (assembly_valid_q && assembly_beat_q) begin
      distance_zero_q   <= distance == '0;
      distance_near_q   <= distance[SEQ_W-1:WINDOW_W] == '0;
      distance_ahead_q  <= distance[SEQ_W-1:WINDOW_W] == '0 && distance != '0;
      distance_behind_q <= &distance[SEQ_W-1:WINDOW_W];
      distance_last_q   <= &distance;
      seq_next_q        <= hold_seq + SEQ_W'(1);
    end
  end

  // Decision

  logic      decide;
  logic      crc_good;
  logic      good;
  logic      bad;
  ptm_kind_e kind;
  logic      payload;
  logic      nop;
  logic      accept;
  logic      duplicate;
  logic      seq_ahead;
  logic      gbn_fill;
  logic      seq_gap;
  logic      out_of_window;
  logic      nop_current;
  logic      nop_ahead;
  logic      nop_seq_bad;
  logic      kind_rsvd;
  logic      pass;
  logic      want_nak;
  logic      schedule;
  logic      episode_end;
  logic      nak_pending_q;
  logic      nak_req_q;
  logic      nak_open;

  // The Nak state clears at the end of the first cycle outside Active, but counts as closed in it.
  assign nak_open = nak_pending_q && active;

  // This is the one Reset cut on received flits. DLP receive and the retry unit finish a flit
  // decided here, with its counts, even when they see it after the link state has gone to Reset.
  assign decide = check_valid_q && !flush;
  assign crc_good = tail_crc_q == expect_crc_q;
  assign good = decide && crc_good;
  assign bad = decide && !crc_good;
  assign kind = ptm_kind_e'(hold_data_q[HDR_KIND_LSB+:2]);
  assign payload = good && kind == KIND_PAYLOAD;
  assign nop = good && kind == KIND_NOP;
  assign kind_rsvd = good && (kind == KIND_RSVD2 || kind == KIND_RSVD3);

  assign accept = payload && distance_zero_q;
  assign duplicate = payload && distance_behind_q;
  assign seq_ahead = payload && distance_ahead_q;
  assign gbn_fill = seq_ahead && nak_open;
  assign seq_gap = seq_ahead && !nak_open;
  assign out_of_window = payload && !distance_near_q && !distance_behind_q;
  assign nop_current = nop && distance_last_q;
  assign nop_ahead = nop && distance_near_q;
  assign nop_seq_bad = nop && !distance_last_q && !distance_near_q;
  assign pass = payload || nop;

  assign want_nak = bad || seq_ahead || out_of_window || nop_ahead;
  assign schedule = want_nak && !nak_open && active;
  assign episode_end = accept || nop_current;

  // Expected sequence and ack

  logic [SEQ_W-1:0] ack_seq_q;
  logic             ack_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected_q <= '0;
      ack_seq_q  <= '1;
      ack_owed_q <= 1'b0;
    end else begin
      if (accept) begin
        expected_q <= seq_next_q;
        ack_seq_q  <= expected_q;
      end
      if (accept || duplicate) ack_owed_q <= 1'b1;
      else if (ack.ack_sent) ack_owed_q <= 1'b0;
    end
  end

  assign ack.ack_seq  = ack_seq_q;
  assign ack.ack_owed = ack_owed_q;

  // Nak retry timer and Nak run

  logic               timer_run_q;
  logic [TIMER_W-1:0] timer_q;
  logic               retry_on;
  logic               run_on;
  logic               resend;
  logic [  RUN_W-1:0] run_next_q;
  logic [  RUN_W-1:0] run_count;
  logic               retrain;

  // NAK_RETRY and NAK_RUN of 0 switch the retry and the run off. Both ORs come from register flops
  // and run beside the compares.
  assign retry_on = ctrl.cfg.nak_retry != '0;
  assign run_on = ctrl.cfg.nak_run != '0;

  assign resend = retry_on && timer_run_q && timer_q >= ctrl.cfg.nak_retry && nak_pending_q &&
      !nak_req_q && !episode_end && active;
  // The run register holds the count the next re-sent Nak reaches, which keeps an adder out of the
  // threshold compare.
  assign run_count = good ? RUN_W'(1) : run_next_q;
  assign retrain = resend && run_on && run_count >= ctrl.cfg.nak_run;

  always_ff @(posedge clk) begin
    if (!rst_n || !active) begin
      nak_pending_q <= 1'b0;
      nak_req_q     <= 1'b0;
      timer_run_q   <= 1'b0;
      timer_q       <= '0;
      run_next_q    <= RUN_W'(1);
    end else begin
      if (episode_end) begin
        nak_pending_q <= 1'b0;
        nak_req_q     <= 1'b0;
        timer_run_q   <= 1'b0;
      end else if (schedule) begin
        nak_pending_q <= 1'b1;
        nak_req_q     <= 1'b1;
      end else if (resend) begin
        nak_req_q   <= 1'b1;
        timer_run_q <= 1'b0;
      end else if (ack.nak_sent && nak_req_q) begin
        nak_req_q   <= 1'b0;
        timer_run_q <= 1'b1;
        timer_q     <= TIMER_W'(1);
      end else if (timer_run_q && timer_q != '1) begin
        timer_q <= timer_q + TIMER_W'(1);
      end

      // The count stops at its top while the run is off, so it never wraps back to a low value.
      if (resend && !retrain) begin
        if (run_count != '1) run_next_q <= run_count + RUN_W'(1);
      end else if (resend || good) begin
        run_next_q <= RUN_W'(1);
      end
    end
  end

  assign ack.nak_req = nak_req_q;

  // Received ack fields

  logic             rx_valid_q;
  logic             rx_nak_q;
  logic [SEQ_W-1:0] rx_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      rx_nak_q   <= 1'b0;
      rx_seq_q   <= '0;
    end else begin
      rx_valid_q <= pass;
      if (pass) begin
        rx_nak_q <= hold_data_q[HDR_NAK_BIT];
        rx_seq_q <= hold_data_q[B0_ACK_LSB+:SEQ_W];
      end
    end
  end

  assign ack.rx_valid = rx_valid_q;
  assign ack.rx_nak   = rx_nak_q;
  assign ack.rx_seq   = rx_seq_q;

  // Output register

  // Beat 1 stays in the matrix stage register for two cycles because the next beat 1 can reach
  // that register no earlier than the edge that moves this one out.
  logic              out_valid_q;
  logic              out_beat_q;
  logic              out_deliver_q;
  logic [BEAT_W-1:0] out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_beat_q    <= 1'b0;
      out_deliver_q <= 1'b0;
    end else if (pass) begin
      out_valid_q   <= 1'b1;
      out_beat_q    <= 1'b0;
      out_deliver_q <= accept;
    end else if (out_valid_q && !out_beat_q) begin
      out_beat_q <= 1'b1;
    end else begin
      out_valid_q   <= 1'b0;
      out_beat_q    <= 1'b0;
      out_deliver_q <= 1'b0;
    end
  end

  // Without a pass the register takes beat 1, which is don't care unless beat 0 went out before
  always_ff @(posedge clk) begin
    out_data_q <= pass ? hold_data_q : tail_data_q;
  end

  assign out.valid   = out_valid_q;
  assign out.beat    = out_beat_q;
  assign out.data    = out_data_q;
  assign out.deliver = out_deliver_q;

  // Events

  ptm_rdi_rx_ev_t events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.flit_good     <= good;
      events_q.flit_accept   <= accept;
      events_q.crc_bad       <= bad;
      events_q.duplicate     <= duplicate;
      events_q.gbn_fill      <= gbn_fill;
      events_q.seq_gap       <= seq_gap;
      events_q.out_of_window <= out_of_window;
      events_q.nop_seq_bad   <= nop_seq_bad;
      events_q.kind_rsvd     <= kind_rsvd;
      events_q.nak_sched     <= schedule;
      events_q.nak_retry     <= resend;
      events_q.partial_drop  <= partial_drop;
      events_q.retrain_req   <= retrain;
      events_q.log_ref       <= expected_q;
      if (decide) events_q.log_seq <= hold_seq;
    end
  end

  assign ev.rdi_rx = events_q;

endmodule
