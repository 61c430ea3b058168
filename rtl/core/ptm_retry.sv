// Retry buffer, replay and flit arbiter.
// Every two cycles we start one whole flit: a pending replay first, then a complete new flit
// while fewer than DEPTH are unacked, then an adapter NOP flit when one is due. New flits are
// written into the two beat banks at SEQ mod DEPTH, and a replay reads them back one beat per
// cycle. Bank 0 is read a cycle ahead, and again in every cycle the replay waits, so the SRAM
// latency never shows on txbeat and read data is used only in the cycle after its read.
module ptm_retry #(
    parameter int DEPTH  = ptm_pkg::RETRY_DEPTH,
    parameter int SEQ_W  = ptm_pkg::SEQ_W,
    parameter int BEAT_W = ptm_pkg::BEAT_W
) (
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.unit       ctrl,
    ptm_event_if.retry_src ev,
    ptm_ingress_if.dst     in,
    ptm_txbeat_if.src      out,
    ptm_ack_if.tx          ack,
    ptm_pick_if.waiting    waiting
);

  import ptm_pkg::LINK_ACTIVE;
  import ptm_pkg::LINK_RESET;
  import ptm_pkg::TIMER_W;
  import ptm_pkg::ptm_retry_ev_t;
  import ptm_pkg::ptm_kind_e;
  import ptm_pkg::KIND_PAYLOAD;
  import ptm_pkg::KIND_NOP;
  import ptm_pkg::HDR_KIND_LSB;
  import ptm_pkg::HDR_RSVD_BIT;
  import ptm_pkg::HDR_NAK_BIT;
  import ptm_pkg::B0_SEQ_LSB;
  import ptm_pkg::B0_ACK_LSB;

  localparam int IDX_W = $clog2(DEPTH);
  localparam int SEQ_SPACE = 2 ** SEQ_W;
  localparam logic [SEQ_W-1:0] SEQ_ONE = SEQ_W'(1);
  localparam logic [SEQ_W-1:0] SEQ_LAST = SEQ_W'(SEQ_SPACE - 1);
  localparam logic [SEQ_W-1:0] BEHIND_MIN = SEQ_W'(SEQ_SPACE - DEPTH);
  localparam logic [SEQ_W-1:0] DEPTH_SEQ = SEQ_W'(DEPTH);
  localparam int FIELD_W = 8;

  if (2 * DEPTH > SEQ_SPACE) begin : g_bad_params
    $error("ptm_retry needs at least two sequence numbers per buffer entry");
  end

  typedef enum logic [1:0] {
    SRC_NEW,
    SRC_REPLAY,
    SRC_NOP
  } flit_src_e;

  ptm_retry_ev_t ev_q;
  localparam int LOG_W = $bits(ev_q.log_seq);
  localparam int FLUSH_W = $bits(ev_q.flush_flits);

  // link state
  logic                    active;
  logic                    flush;
  logic                    was_active_q;
  logic                    returning;

  // sequence state
  logic      [  SEQ_W-1:0] next_q;
  logic      [  SEQ_W-1:0] last_q;
  logic      [  SEQ_W-1:0] acked_q;
  logic      [  SEQ_W-1:0] unacked_q;
  logic      [  SEQ_W-1:0] next_d;
  logic      [  SEQ_W-1:0] acked_d;
  logic      [  SEQ_W-1:0] unacked_d;
  logic      [  SEQ_W-1:0] unacked_retired;
  logic                    room;

  // received ack and Nak
  logic      [  SEQ_W-1:0] ahead;
  logic                    window_wraps;
  logic                    at_acked;
  logic                    at_last;
  logic                    in_window;
  logic                    behind;
  logic                    rx_nak;
  logic                    retire;
  logic                    nak_replay;
  logic                    nak_noop;
  logic                    nak_behind;
  logic                    ack_bad;

  // replay state
  logic                    replay_q;
  logic      [  SEQ_W-1:0] replay_seq_q;
  logic                    replay_d;
  logic      [  SEQ_W-1:0] replay_seq_d;
  logic                    prefetch_ok_q;
  logic                    prefetch_read;
  logic      [  SEQ_W-1:0] replay_restart_seq;
  logic      [  SEQ_W-1:0] ack_to_replay;
  logic                    replay_last;
  logic                    replay_overtaken;
  logic                    replay_starts;
  logic                    timeout_replay;

  // timers and Nak run
  logic      [TIMER_W-1:0] replay_timer_q;
  logic                    timer_on;
  logic                    timer_restart;
  logic                    replay_expired;
  logic      [TIMER_W-1:0] ack_timer_q;
  logic                    ack_due;
  logic      [        7:0] nak_run_q;
  logic                    run_on;
  logic                    run_step;
  logic                    run_at_limit;
  logic                    first_at_limit;
  logic                    retrain_fire;
  logic                    retrain_wait_q;
  logic                    nop_owed_q;
  logic                    nop_due;

  // arbiter
  logic                    new_ready;
  logic                    can_start;
  logic                    start_replay;
  logic                    start_new;
  logic                    start_nop;
  logic                    start_any;
  logic                    second_q;
  flit_src_e               src_q;
  logic      [  IDX_W-1:0] new_index_q;
  logic                    finish_beat1;
  logic                    unused_ingress;

  // retry banks and side bits
  logic                    bank0_en;
  logic                    bank1_en;
  logic                    bank1_we;
  logic      [  IDX_W-1:0] bank0_addr;
  logic      [  IDX_W-1:0] bank1_addr;
  logic      [ BEAT_W-1:0] bank0_rdata;
  logic      [ BEAT_W-1:0] bank1_rdata;
  logic      [  DEPTH-1:0] fixed_q;

  // header insertion and txbeat
  logic      [ BEAT_W-1:0] beat0_body;
  logic      [ BEAT_W-1:0] beat0_data;
  logic      [ BEAT_W-1:0] beat1_data;
  logic      [  SEQ_W-1:0] header_seq;
  ptm_kind_e               header_kind;
  logic                    flit_fixed;
  logic                    out_valid_q;
  logic                    out_beat_q;
  logic      [ BEAT_W-1:0] out_data_q;
  logic                    out_fixed_q;
  logic                    out_replay_q;

  assign active = (ctrl.state == LINK_ACTIVE);
  assign flush = (ctrl.state == LINK_RESET);
  assign returning = active && !was_active_q;

  // ack and Nak decode
  // The window acked..next-1 is tested as a circular interval on the flops, and last_q keeps
  // next-1 in a flop of its own, to avoid a subtract ahead of every compare.
  assign window_wraps = (acked_q > last_q);
  assign in_window = window_wraps ? (ack.rx_seq >= acked_q || ack.rx_seq <= last_q)
      : (ack.rx_seq >= acked_q && ack.rx_seq <= last_q);
  assign at_acked = (ack.rx_seq == acked_q);
  assign at_last = (ack.rx_seq == last_q);
  assign ahead = ack.rx_seq - acked_q;
  assign behind = (ahead >= BEHIND_MIN);
  // The ack fields of a flit decided just before Reset arrive in the first Reset cycle. We still
  // decode them against the state as it stands, for their counts, and the flush clears it.
  assign rx_nak = ack.rx_valid && ack.rx_nak;

  assign retire = ack.rx_valid && in_window && !at_acked;
  assign nak_replay = rx_nak && in_window && !at_last;
  assign nak_noop = rx_nak && in_window && at_last;
  assign nak_behind = rx_nak && !in_window && behind;
  assign ack_bad = ack.rx_valid && !in_window && !(ack.rx_nak && behind);

  // sequence state next values
  assign room = (unacked_q < DEPTH_SEQ);
  assign next_d = next_q + SEQ_W'(start_new);
  assign acked_d = retire ? ack.rx_seq : acked_q;
  assign unacked_retired = retire ? last_q - ack.rx_seq : unacked_q;
  assign unacked_d = unacked_retired + SEQ_W'(start_new);

  // replay timer, off at REPLAY_TIMEOUT 0
  assign timer_on = (ctrl.cfg.replay_timeout != '0);
  assign replay_expired = timer_on && (replay_timer_q >= ctrl.cfg.replay_timeout);
  assign timeout_replay = active && replay_expired && (unacked_q != '0) && !retire && !replay_q
      && !nak_replay && !nak_behind;
  assign timer_restart = !active || !timer_on || (unacked_q == '0) || retire || replay_starts
      || replay_expired;

  // Every restart begins at the oldest unacked flit after this cycle's retirement. No new flit
  // can start in a cycle that returns to Active or moves a running replay, so unacked_retired
  // is the count left in those two cases.
  assign replay_starts = !flush && ((returning && (unacked_retired != '0)) || nak_replay
      || (nak_behind && (unacked_q != '0)) || timeout_replay);

  // An ack that retires the flit the replay would send next moves the replay up to the new
  // oldest entry, so a retired entry is never sent again. Both sequences lie in acked+1..next-1
  // here, so the top bit of their difference tells which one is older.
  assign ack_to_replay = ack.rx_seq - replay_seq_q;
  assign replay_overtaken = replay_q && retire && !ack_to_replay[SEQ_W-1];
  assign replay_last = (replay_seq_q == last_q);
  assign replay_restart_seq = (retire ? ack.rx_seq : acked_q) + SEQ_ONE;

  always_comb begin
    replay_d     = replay_q;
    replay_seq_d = replay_seq_q;
    if (replay_starts) begin
      replay_d     = 1'b1;
      replay_seq_d = replay_restart_seq;
    end else if (replay_overtaken) begin
      replay_d     = (unacked_retired != '0);
      replay_seq_d = replay_restart_seq;
    end else if (start_replay) begin
      replay_d     = !replay_last;
      replay_seq_d = replay_seq_q + SEQ_ONE;
    end
  end

  // Bank 0 is read in every cycle of a replay at the pointer the replay will have next cycle,
  // because the macro keeps its read data for one cycle only. The bank takes no write during a
  // replay, so rereading while a start waits for credit is safe. Credit stays out of the enable
  // to keep it off the SRAM pins, and the read past the last flit does no harm.
  assign prefetch_read = (replay_q || replay_starts) && !start_new && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_q         <= '0;
      last_q         <= SEQ_LAST;
      acked_q        <= SEQ_LAST;
      unacked_q      <= '0;
      replay_q       <= 1'b0;
      replay_seq_q   <= '0;
      prefetch_ok_q  <= 1'b0;
      replay_timer_q <= '0;
    end else begin
      next_q        <= next_d;
      last_q        <= last_q + SEQ_W'(start_new);
      acked_q       <= acked_d;
      unacked_q     <= unacked_d;

      replay_q      <= replay_d;
      replay_seq_q  <= replay_seq_d;
      prefetch_ok_q <= prefetch_read;

      if (timer_restart) begin
        replay_timer_q <= '0;
      end else begin
        replay_timer_q <= replay_timer_q + 1'b1;
      end
    end
  end

  // Nak run and retrain request, off at NAK_RUN 0
  assign run_on = (ctrl.cfg.nak_run != '0);
  assign run_step = nak_replay || (nak_behind && (unacked_q != '0)) || timeout_replay;
  // Both limit compares come from flops, so a retirement only selects between them.
  assign run_at_limit = (nak_run_q + 8'd1 >= ctrl.cfg.nak_run);
  assign first_at_limit = (ctrl.cfg.nak_run <= 8'd1);
  assign retrain_fire = active && run_on && !retrain_wait_q && run_step
      && (retire ? first_at_limit : run_at_limit);

  always_ff @(posedge clk) begin
    if (!rst_n || !active) begin
      nak_run_q      <= '0;
      retrain_wait_q <= 1'b0;
    end else if (retrain_wait_q || retrain_fire) begin
      nak_run_q      <= '0;
      retrain_wait_q <= 1'b1;
    end else if (!run_on) begin
      nak_run_q <= '0;
    end else begin
      nak_run_q <= (retire ? '0 : nak_run_q) + 8'(run_step);
    end
  end

  // NOP flit due
  assign ack_due = ack.ack_owed && (ack_timer_q >= ctrl.cfg.ack_delay);
  assign nop_due = ack.nak_req || ack_due || waiting.avail || nop_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ack_timer_q <= '0;
      nop_owed_q  <= 1'b0;
    end else begin
      if (!ack.ack_owed || start_any) begin
        ack_timer_q <= '0;
      end else if (!(&ack_timer_q)) begin
        ack_timer_q <= ack_timer_q + 1'b1;
      end

      if (nak_noop || (nak_behind && (unacked_q == '0))) begin
        nop_owed_q <= 1'b1;
      end else if (start_nop) begin
        nop_owed_q <= 1'b0;
      end
    end
  end

  // arbiter
  assign new_ready = in.flit_ready && room;
  assign can_start = active && was_active_q && !second_q && out.credit;
  assign start_replay = can_start && replay_q && prefetch_ok_q;
  assign start_new = can_start && !replay_q && new_ready;
  assign start_nop = can_start && !replay_q && !new_ready && nop_due;
  assign start_any = start_replay || start_new || start_nop;
  assign finish_beat1 = second_q && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_active_q <= 1'b0;
      second_q     <= 1'b0;
      src_q        <= SRC_NOP;
      new_index_q  <= '0;
    end else begin
      was_active_q <= active;
      second_q     <= start_any;
      if (start_any) begin
        src_q       <= start_replay ? SRC_REPLAY : (start_new ? SRC_NEW : SRC_NOP);
        new_index_q <= next_q[IDX_W-1:0];
      end
    end
  end

  assign in.pop = start_new || (finish_beat1 && (src_q == SRC_NEW));

  // ingress status the arbiter does not need, since flit_ready implies it
  assign unused_ingress = ^{in.head_valid, in.head_beat};

  // retry banks
  // Bank 0 is written when a new flit starts and read ahead in every replay cycle. Bank 1 is
  // read when a replayed flit starts and written in the second beat of a new one.
  assign bank0_en = start_new || prefetch_read;
  assign bank0_addr = start_new ? next_q[IDX_W-1:0] : replay_seq_d[IDX_W-1:0];
  assign bank1_we = finish_beat1 && (src_q == SRC_NEW);
  assign bank1_en = start_replay || bank1_we;
  assign bank1_addr = bank1_we ? new_index_q : replay_seq_q[IDX_W-1:0];

  ptm_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (bank0_en),
      .we   (start_new),
      .addr (bank0_addr),
      .wdata(in.data),
      .rdata(bank0_rdata)
  );

  ptm_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (bank1_en),
      .we   (bank1_we),
      .addr (bank1_addr),
      .wdata(in.data),
      .rdata(bank1_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_q <= '0;
    end else if (start_new) begin
      fixed_q[next_q[IDX_W-1:0]] <= in.dlp_fixed;
    end
  end

  // header insertion
  always_comb begin
    if (replay_q) begin
      beat0_body  = bank0_rdata;
      header_seq  = replay_seq_q;
      header_kind = KIND_PAYLOAD;
      flit_fixed  = fixed_q[replay_seq_q[IDX_W-1:0]];
    end else if (new_ready) begin
      beat0_body  = in.data;
      header_seq  = next_q;
      header_kind = KIND_PAYLOAD;
      flit_fixed  = in.dlp_fixed;
    end else begin
      beat0_body  = '0;
      header_seq  = last_q;
      header_kind = KIND_NOP;
      flit_fixed  = 1'b0;
    end

    beat0_data = beat0_body;
    beat0_data[HDR_KIND_LSB+:2] = header_kind;
    beat0_data[HDR_RSVD_BIT] = 1'b0;
    beat0_data[HDR_NAK_BIT] = ack.nak_req;
    beat0_data[B0_SEQ_LSB+:FIELD_W] = FIELD_W'(header_seq);
    beat0_data[B0_ACK_LSB+:FIELD_W] = FIELD_W'(ack.ack_seq);
  end

  always_comb begin
    case (src_q)
      SRC_REPLAY: beat1_data = bank1_rdata;
      SRC_NEW: beat1_data = in.data;
      default: beat1_data = '0;
    endcase
  end

  // txbeat register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_beat_q   <= 1'b0;
      out_fixed_q  <= 1'b0;
      out_replay_q <= 1'b0;
    end else begin
      out_valid_q <= start_any || finish_beat1;
      out_beat_q  <= second_q;
      if (start_any) begin
        out_fixed_q  <= flit_fixed;
        out_replay_q <= start_replay;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_any) out_data_q <= beat0_data;
    else if (finish_beat1) out_data_q <= beat1_data;
  end

  assign out.issue = start_any;
  assign out.valid = out_valid_q;
  assign out.beat = out_beat_q;
  assign out.data = out_data_q;
  assign out.dlp_fixed = out_fixed_q;
  assign out.replay = out_replay_q;

  // ack and Nak sent with the flit header
  assign ack.ack_sent = start_any;
  assign ack.nak_sent = start_any && ack.nak_req;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else begin
      ev_q.flit_new       <= start_new;
      ev_q.flit_replay    <= start_replay;
      ev_q.flit_nop       <= start_nop;
      ev_q.replay_start   <= replay_starts;
      ev_q.replay_timeout <= timeout_replay;
      ev_q.nak_rx         <= rx_nak;
      ev_q.nak_noop       <= nak_noop;
      ev_q.nak_retired    <= nak_behind;
      ev_q.ack_bad        <= ack_bad;
      ev_q.retrain_req    <= retrain_fire;
      ev_q.replay_active  <= replay_q;
      ev_q.flush_flits    <= flush ? FLUSH_W'(unacked_q) : '0;
      // A bad ack or a Nak for a retired flit logs what arrived, anything else the replay range
      if (ack_bad || nak_behind) begin
        ev_q.log_seq <= LOG_W'(ack.rx_seq);
        ev_q.log_ref <= LOG_W'(acked_q);
      end else begin
        ev_q.log_seq <= LOG_W'(replay_restart_seq);
        ev_q.log_ref <= LOG_W'(last_q);
      end
    end
  end

  assign ev.retry = ev_q;

endmodule
