// Replay ordering of the retry controller, seen from its ports
module ptm_retry_order_sva
  import ptm_pkg::*;
#(
    parameter int DEPTH = RETRY_DEPTH,
    parameter int SEQ_W = ptm_pkg::SEQ_W,
    parameter int BEAT_W = ptm_pkg::BEAT_W,
    parameter int PROGRESS_BOUND = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input ptm_link_e              state,
    input logic                   pop,
    input logic                   head_beat,
    input logic      [BEAT_W-1:0] head_data,
    input logic                   issue,
    input logic                   credit,
    input logic                   valid,
    input logic                   beat,
    input logic      [BEAT_W-1:0] data,
    input logic                   replay,
    input logic                   rx_valid,
    input logic                   rx_nak,
    input logic      [ SEQ_W-1:0] rx_seq
);

  localparam int SEQS = 1 << SEQ_W;

  typedef logic [SEQ_W-1:0] seq_t;

  // beat 0 without the adapter-owned header fields
  function automatic logic [BEAT_W-1:0] payload0(input logic [BEAT_W-1:0] value);
    logic [BEAT_W-1:0] result;
    result = value;
    result[3:0] = '0;
    result[B0_SEQ_LSB+:8] = '0;
    result[B0_ACK_LSB+:8] = '0;
    return result;
  endfunction

  // Sequence state rebuilt from the ports
  seq_t next_seq;
  seq_t acked;
  seq_t new_out;
  logic beat1_due;
  logic [BEAT_W-1:0] shadow0[SEQS];
  logic [BEAT_W-1:0] shadow1[SEQS];

  seq_t unacked;
  seq_t distance;
  logic retires;
  logic nak_replays;
  seq_t nak_from;
  logic was_active;

  assign unacked  = next_seq - seq_t'(1) - acked;
  assign distance = rx_seq - acked;
  assign retires  = rx_valid && distance <= unacked && distance != 0;
  always_comb begin
    nak_replays = 1'b0;
    nak_from = rx_seq + seq_t'(1);
    if (rx_valid && rx_nak) begin
      if (distance < unacked) begin
        nak_replays = 1'b1;
      end else if (int'(distance) >= SEQS - DEPTH && unacked != 0) begin
        nak_replays = 1'b1;
        nak_from = acked + seq_t'(1);
      end
    end
  end

  // Every started flit is tagged with the lowest sequence a replay may begin with at its start,
  // and whether it is the first start after a replaying Nak.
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

  seq_t out_seq;
  logic out_payload;
  logic out_head;
  assign out_seq = data[B0_SEQ_LSB+:SEQ_W];
  assign out_payload = data[1:0] == KIND_PAYLOAD;
  assign out_head = valid && !beat;

  always_ff @(posedge clk) begin
    if (!rst_n || state == LINK_RESET) begin
      next_seq <= '0;
      acked <= '1;
      new_out <= '0;
      beat1_due <= 1'b0;
      nak_wait <= 1'b0;
      prev_valid <= 1'b0;
      tag_write <= '0;
      tag_read <= '0;
      was_active <= 1'b0;
    end else begin
      was_active <= state == LINK_ACTIVE;

      // new flits as popped from ingress
      // a new flit takes its sequence number when its beat 0 is popped
      if (pop && !head_beat) begin
        shadow0[next_seq] <= payload0(head_data);
        next_seq <= next_seq + seq_t'(1);
        beat1_due <= 1'b1;
      end
      if (pop && head_beat && beat1_due) begin
        shadow1[next_seq-seq_t'(1)] <= head_data;
        beat1_due <= 1'b0;
      end

      // starts and their tags; a Nak in the cycle of a start acts from the next start
      if (issue) begin
        tag_low[tag_write] <= nak_wait ? nak_seq : acked + seq_t'(1);
        tag_first[tag_write] <= nak_wait && acked + seq_t'(1) != next_seq;
        tag_write <= tag_write + 2'd1;
      end
      if (out_head) tag_read <= tag_read + 2'd1;
      if (retires) acked <= rx_seq;
      if (nak_replays) begin
        nak_wait <= 1'b1;
        nak_seq  <= nak_from;
      end else if (issue) begin
        nak_wait <= 1'b0;
      end

      // previous payload flit on the output
      if (out_head && out_payload) begin
        prev_valid <= 1'b1;
        prev_replay <= replay;
        prev_seq <= out_seq;
        if (!replay) new_out <= new_out + seq_t'(1);
      end
    end
  end

  // seq within [low, last + 1], the flits a restart from low may begin with
  function automatic logic from_range(input seq_t seq, input seq_t low, input seq_t last);
    return seq_t'(seq - low) <= seq_t'(last + seq_t'(1) - low);
  endfunction

  // verilog_format: off
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || state == LINK_RESET);

  // Never more than DEPTH flits unacked.
  window_bound :
  assert property (unacked <= seq_t'(DEPTH))
  else $error("window_bound failed, %0d unacked", unacked);

  // New flits leave in sequence order.
  new_in_order :
  assert property (out_head && out_payload && !replay |-> out_seq == new_out)
  else $error("new_in_order failed, SEQ %0d", out_seq);

  // A replayed flit follows the previous replayed one, or restarts where its start allowed.
  replay_in_order :
  assert property (out_head && out_payload && replay |->
                   (prev_valid && prev_replay && out_seq == prev_seq + seq_t'(1))
                   || from_range(out_seq, tag_low[tag_read], acked))
  else $error("replay_in_order failed, SEQ %0d", out_seq);

  // The first flit started after a replaying Nak replays from the Nak's sequence + 1.
  nak_restart :
  assert property (out_head && tag_first[tag_read] |->
                   out_payload && replay && from_range(out_seq, tag_low[tag_read], acked))
  else $error("nak_restart failed, SEQ %0d", out_seq);

  // A replayed flit carries the data written for its sequence.
  replay_data0 :
  assert property (out_head && out_payload && replay |-> payload0(data) == shadow0[out_seq])
  else $error("replay_data0 failed, SEQ %0d", out_seq);
  replay_data1 :
  assert property (out_head && out_payload && replay |=> valid && beat
                   && data == shadow1[$past(out_seq)])
  else $error("replay_data1 failed, SEQ %0d", out_seq);

  // Beats follow their start, and a pending replay starts within the bound while no ack or
  // Nak arrives.
  beats_follow :
  assert property (issue |=> valid && !beat ##1 valid && beat)
  else $error("beats_follow failed");
  replay_progress :
  assert property (not ((nak_wait && tag_write == tag_read && acked + seq_t'(1) != next_seq
                         && credit && state == LINK_ACTIVE && was_active && !issue
                         && !rx_valid)
                        [* PROGRESS_BOUND]))
  else $error("replay_progress failed");
  // verilog_format: on

endmodule
