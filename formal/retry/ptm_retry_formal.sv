// Proof harness for replay ordering: the retry controller at 4 entries and 3-bit sequences
module ptm_retry_formal
  import ptm_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int SEQ_W = 3,
    parameter int BEAT_W = 32,
    parameter int PROGRESS_BOUND = 4
) (
    input logic clk,

    // free inputs, constrained below
    input logic [1:0] state_choice,
    input logic [TIMER_W-1:0] replay_timeout_choice,
    input logic [TIMER_W-1:0] ack_delay_choice,
    input logic [7:0] nak_run_choice,
    input logic arrive,
    input logic [BEAT_W-1:0] arrive_data,
    input logic arrive_marker,
    input logic arrive_dlp_fixed,
    input logic credit_in,
    input logic rx_valid_in,
    input logic rx_nak_in,
    input logic [SEQ_W-1:0] rx_seq_in,
    input logic [SEQ_W-1:0] ack_seq_in,
    input logic ack_owed_in,
    input logic nak_req_in,
    input logic avail_in,
    input logic [SEQ_W-1:0] track_choice
);

  typedef logic [SEQ_W-1:0] seq_t;

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  ptm_ctrl_if ctrl_bus ();
  ptm_event_if events ();
  ptm_ingress_if #(.BEAT_W(BEAT_W)) ingress ();
  ptm_txbeat_if #(.BEAT_W(BEAT_W)) txbeat ();
  ptm_ack_if #(.SEQ_W(SEQ_W)) ack ();
  ptm_pick_if pick ();

  ptm_retry #(
      .DEPTH (DEPTH),
      .SEQ_W (SEQ_W),
      .BEAT_W(BEAT_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl_bus.unit),
      .ev     (events.retry_src),
      .in     (ingress.dst),
      .out    (txbeat.src),
      .ack    (ack.tx),
      .waiting(pick.waiting)
  );

  //--------------------------------------------------------------------------
  // Environment
  //--------------------------------------------------------------------------

  // link state moves only along the edges control can take
  ptm_link_e state;
  ptm_link_e state_next;
  always_comb begin
    state_next = ptm_link_e'(state_choice);
    if (state_next == LINK_ERROR) state_next = LINK_RESET;
    if (state == LINK_RESET && state_next == LINK_RETRAIN) state_next = LINK_RESET;
  end
  always_ff @(posedge clk) begin
    if (init) state <= LINK_RESET;
    else state <= state_next;
  end

  // timer settings chosen once, small enough to matter within the proof depth
  logic [TIMER_W-1:0] replay_timeout;
  logic [TIMER_W-1:0] ack_delay;
  logic [7:0] nak_run;
  always_ff @(posedge clk) begin
    if (init) begin
      replay_timeout <= replay_timeout_choice;
      ack_delay <= ack_delay_choice;
      nak_run <= nak_run_choice;
    end
  end
  always_comb begin
    assume (replay_timeout_choice >= 1 && replay_timeout_choice <= 12);
    assume (ack_delay_choice >= 1 && ack_delay_choice <= 8);
    assume (nak_run_choice >= 1 && nak_run_choice <= 6);
  end

  always_comb begin
    ctrl_bus.state = state;
    ctrl_bus.mode_lo = 1'b0;
    ctrl_bus.cfg.ack_delay = ack_delay;
    ctrl_bus.cfg.nak_retry = NAK_RETRY_RESET;
    ctrl_bus.cfg.replay_timeout = replay_timeout;
    ctrl_bus.cfg.refresh = REFRESH_RESET;
    ctrl_bus.cfg.nak_run = nak_run;
    ctrl_bus.cls = '0;
    txbeat.credit = credit_in;
    ack.rx_valid = rx_valid_in;
    ack.rx_nak = rx_nak_in;
    ack.rx_seq = rx_seq_in;
    ack.ack_seq = ack_seq_in;
    ack.ack_owed = ack_owed_in;
    ack.nak_req = nak_req_in;
    pick.avail = avail_in;
    pick.dllp = '0;
    pick.ofc = 1'b0;
  end

  // Ingress buffer of two beats, filled the way the FDI transmit unit fills it
  logic [1:0] held;
  logic [BEAT_W-1:0] held_data[2];
  logic held_beat[2];
  logic held_marker;
  logic held_dlp_fixed;
  logic arrive_beat;
  logic arriving;
  assign arriving = arrive && held < 2 && state != LINK_RESET;

  always_comb begin
    ingress.head_valid = held != 0;
    ingress.head_beat = held_beat[0];
    ingress.data = held_data[0];
    ingress.flit_ready = held != 0 && !held_beat[0] && (held == 2 || arriving && arrive_beat);
    ingress.dlp_fixed = held_dlp_fixed;
  end

  always_ff @(posedge clk) begin
    if (init || state == LINK_RESET) begin
      held <= '0;
      arrive_beat <= 1'b0;
      held_beat[0] <= 1'b0;
      held_beat[1] <= 1'b0;
    end else begin
      logic [1:0] count;
      count = held;
      if (ingress.pop && count != 0) begin
        held_data[0] <= held_data[1];
        held_beat[0] <= held_beat[1];
        count = count - 2'd1;
      end
      if (arriving) begin
        if (count == 0) begin
          held_data[0] <= arrive_data;
          held_beat[0] <= arrive_beat;
        end else begin
          held_data[1] <= arrive_data;
          held_beat[1] <= arrive_beat;
        end
        if (!arrive_beat) begin
          held_marker <= arrive_marker;
          held_dlp_fixed <= arrive_dlp_fixed;
        end
        arrive_beat <= !arrive_beat;
        count = count + 2'd1;
      end
      held <= count;
    end
  end

  //--------------------------------------------------------------------------
  // Sequence state rebuilt from the ports
  //--------------------------------------------------------------------------

  function automatic logic [BEAT_W-1:0] payload0(input logic [BEAT_W-1:0] value);
    logic [BEAT_W-1:0] result;
    result = value;
    result[3:0] = '0;
    result[B0_SEQ_LSB+:8] = '0;
    result[B0_ACK_LSB+:8] = '0;
    return result;
  endfunction

  function automatic logic from_range(input seq_t seq, input seq_t low, input seq_t last);
    return seq_t'(seq - low) <= seq_t'(last + seq_t'(1) - low);
  endfunction

  logic active;
  logic was_active;
  assign active = rst_n && state != LINK_RESET;

  seq_t next_seq;
  seq_t acked;
  seq_t new_out;
  logic beat1_due;

  seq_t unacked;
  seq_t distance;
  logic retires;
  logic nak_replays;
  seq_t nak_from;
  assign unacked  = next_seq - seq_t'(1) - acked;
  assign distance = ack.rx_seq - acked;
  assign retires  = ack.rx_valid && distance <= unacked && distance != 0;
  always_comb begin
    nak_replays = 1'b0;
    nak_from = ack.rx_seq + seq_t'(1);
    if (ack.rx_valid && ack.rx_nak) begin
      if (distance < unacked) begin
        nak_replays = 1'b1;
      end else if (int'(distance) >= (1 << SEQ_W) - DEPTH && unacked != 0) begin
        nak_replays = 1'b1;
        nak_from = acked + seq_t'(1);
      end
    end
  end

  // One tracked sequence number, any of them, with the data last written for it
  seq_t track;
  logic track_written;
  logic [BEAT_W-1:0] track0;
  logic [BEAT_W-1:0] track1;

  // tags of started flits, as in the simulation checker
  localparam int TAGS = 4;
  seq_t tag_low[TAGS];
  logic tag_first[TAGS];
  logic [1:0] tag_write;
  logic [1:0] tag_read;
  logic nak_wait;
  seq_t nak_seq;
  logic prev_valid;
  logic prev_replay;
  seq_t prev_seq;
  logic head_was;
  logic head_track;
  logic issued_1;
  logic issued_2;
  int unsigned stalled;

  seq_t out_seq;
  logic out_payload;
  logic out_head;
  assign out_seq = txbeat.data[B0_SEQ_LSB+:SEQ_W];
  assign out_payload = txbeat.data[1:0] == KIND_PAYLOAD;
  assign out_head = txbeat.valid && !txbeat.beat;

  always_ff @(posedge clk) begin
    if (init) track <= track_choice;
    if (!active) begin
      next_seq <= '0;
      acked <= '1;
      new_out <= '0;
      beat1_due <= 1'b0;
      nak_wait <= 1'b0;
      prev_valid <= 1'b0;
      tag_write <= '0;
      tag_read <= '0;
      was_active <= 1'b0;
      track_written <= 1'b0;
      head_was <= 1'b0;
      issued_1 <= 1'b0;
      issued_2 <= 1'b0;
      stalled <= 0;
    end else begin
      was_active <= state == LINK_ACTIVE;

      // a new flit takes its sequence number when its beat 0 is popped
      if (ingress.pop && !ingress.head_beat) begin
        if (next_seq == track) begin
          track0 <= payload0(ingress.data);
          track_written <= 1'b0;
        end
        next_seq  <= next_seq + seq_t'(1);
        beat1_due <= 1'b1;
      end
      if (ingress.pop && ingress.head_beat && beat1_due) begin
        if (next_seq - seq_t'(1) == track) begin
          track1 <= ingress.data;
          track_written <= 1'b1;
        end
        beat1_due <= 1'b0;
      end

      if (txbeat.issue) begin
        tag_low[tag_write] <= nak_wait ? nak_seq : acked + seq_t'(1);
        tag_first[tag_write] <= nak_wait && acked + seq_t'(1) != next_seq;
        tag_write <= tag_write + 2'd1;
      end
      if (out_head) tag_read <= tag_read + 2'd1;
      if (retires) acked <= ack.rx_seq;
      if (nak_replays) begin
        nak_wait <= 1'b1;
        nak_seq  <= nak_from;
      end else if (txbeat.issue) begin
        nak_wait <= 1'b0;
      end

      if (out_head && out_payload) begin
        prev_valid <= 1'b1;
        prev_replay <= txbeat.replay;
        prev_seq <= out_seq;
        if (!txbeat.replay) new_out <= new_out + seq_t'(1);
      end
      head_was   <= out_head && out_payload && txbeat.replay;
      head_track <= out_seq == track && track_written;

      issued_1   <= txbeat.issue;
      issued_2   <= issued_1;

      // a pending replay with credit and no ack or Nak arriving must start
      if (nak_wait && tag_write == tag_read && acked + seq_t'(1) != next_seq && txbeat.credit
          && state == LINK_ACTIVE && was_active && !txbeat.issue && !ack.rx_valid)
        stalled <= stalled + 1;
      else stalled <= 0;
    end
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (active) begin
      // never more than DEPTH flits unacked
      assert (unacked <= seq_t'(DEPTH));

      // new flits leave in sequence order
      if (out_head && out_payload && !txbeat.replay) assert (out_seq == new_out);

      // a replayed flit follows the previous one or restarts where its start allowed
      if (out_head && out_payload && txbeat.replay)
        assert ((prev_valid && prev_replay && out_seq == prev_seq + seq_t'(1)) || from_range(
            out_seq, tag_low[tag_read], acked
        ));

      // the first flit after a replaying Nak replays from the Nak's sequence + 1
      if (out_head && tag_first[tag_read])
        assert (out_payload && txbeat.replay && from_range(out_seq, tag_low[tag_read], acked));

      // a replayed flit carries the data written for its sequence
      if (out_head && out_payload && txbeat.replay && out_seq == track && track_written)
        assert (payload0(txbeat.data) == track0);
      if (txbeat.valid && txbeat.beat && head_was && head_track) assert (txbeat.data == track1);

      // beats follow their start, and a pending replay starts within the bound
      if (issued_1) assert (txbeat.valid && !txbeat.beat);
      if (issued_2) assert (txbeat.valid && txbeat.beat);
      assert (stalled < PROGRESS_BOUND);

      // starts only with credit, pops only with a beat at the head
      if (txbeat.issue) assert (txbeat.credit && state == LINK_ACTIVE);
      if (ingress.pop) assert (held != 0);
    end
  end

  // reachability of the interesting cases
  always_ff @(posedge clk) begin
    if (active) begin
      cover (out_head && out_payload && txbeat.replay && out_seq == track && track_written);
      cover (out_head && tag_first[tag_read] && prev_valid && prev_replay
             && out_seq != prev_seq + seq_t'(1));
      cover (out_head && out_payload && !txbeat.replay && new_out == seq_t'(7));
    end
  end

endmodule
