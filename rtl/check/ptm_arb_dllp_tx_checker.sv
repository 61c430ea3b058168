// Assertions on the arbiter's DLLP queues, merge and serializer, bound into ptm_arb_dllp_tx
module ptm_arb_dllp_tx_checker
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic              link_cut,
    input logic              link_down,
    input logic [STACKS-1:0] active,
    input logic [STACKS-1:0] flush,

    input logic [STACKS-1:0] accept,
    input logic [STACKS-1:0] ofc_change,
    input logic [STACKS-1:0] malformed,
    input logic [STACKS-1:0] unmapped,
    input logic [STACKS-1:0] mapped,
    input ptm_map_result_t map_result[STACKS],
    input logic [DLLP_BITS:0] new_entry[STACKS],
    input logic [STACKS-1:0] replace,
    input logic [STACKS-1:0] append,
    input logic [STACKS-1:0] full,

    input logic [$clog2(DLLP_QUEUE_DEPTH)-1:0] head_ptr  [          STACKS],
    input logic [  $clog2(DLLP_QUEUE_DEPTH):0] count     [          STACKS],
    input logic [                 DLLP_BITS:0] head_entry[          STACKS],
    input logic [                 DLLP_BITS:0] slots_0   [DLLP_QUEUE_DEPTH],
    input logic [                 DLLP_BITS:0] slots_1   [DLLP_QUEUE_DEPTH],

    input logic [STACKS-1:0] take,
    input logic              ad_lp_dllp_valid,
    input logic [DLLP_W-1:0] ad_lp_dllp,
    input logic              ad_lp_dllp_ofc
);

  localparam int BEATS = DLLP_BITS / DLLP_W;
  localparam int DEPTH = DLLP_QUEUE_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int GHOST_W = 8;
  localparam int WAIT_W = 8;
  localparam int OFC_BIT = DLLP_BITS;

  typedef logic [GHOST_W-1:0] seq_t;

  logic [DLLP_BITS:0] slots[STACKS][DEPTH];

  assign slots[0] = slots_0;
  assign slots[1] = slots_1;

  // a is newer than b within half the sequence space
  function automatic logic newer(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff != '0) && !diff[GHOST_W-1];
  endfunction

  // reference queues
  // Kept oldest first from the accept and take inputs alone, so the unit's replace, append and
  // full decisions and the queue it holds are checked against the rule, not copied from it.
  // Each entry carries a ghost number that rises with every write into its stack's queue.
  logic [  DEPTH-1:0] ref_valid       [STACKS];
  logic [DLLP_BITS:0] ref_entry       [STACKS] [DEPTH];
  seq_t               ref_seq         [STACKS] [DEPTH];
  seq_t               next_seq        [STACKS];
  logic [ STACKS-1:0] ref_newest_kept;
  logic [ STACKS-1:0] ref_newest_same;
  logic [ STACKS-1:0] ref_room;
  logic [ STACKS-1:0] ref_replace;
  logic [ STACKS-1:0] ref_append;
  logic [ STACKS-1:0] ref_full;
  logic [COUNT_W-1:0] ref_count       [STACKS];
  logic [  PTR_W-1:0] newest_index    [STACKS];
  logic [  PTR_W-1:0] write_index     [STACKS];

  // Indices are taken before the take's shift for the compare and after it for the write.
  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      ref_count[s] = '0;
      for (int i = 0; i < DEPTH; i++) ref_count[s] = ref_count[s] + COUNT_W'(ref_valid[s][i]);
      newest_index[s] = PTR_W'(ref_count[s] - COUNT_W'(1));
      write_index[s] = PTR_W'(ref_count[s] - COUNT_W'(take[s]));
      ref_newest_kept[s] = ref_count[s] > COUNT_W'(take[s]);
      ref_newest_same[s] = ref_newest_kept[s]
          && (ref_entry[s][newest_index[s]][OFC_BIT] == new_entry[s][OFC_BIT])
          && (ref_entry[s][newest_index[s]][7:0] == new_entry[s][7:0]);
      ref_room[s] = (ref_count[s] - COUNT_W'(take[s])) < COUNT_W'(DEPTH);
      ref_replace[s] = mapped[s] && map_result[s].replace && ref_newest_same[s];
      ref_append[s] = mapped[s] && !ref_replace[s] && ref_room[s];
      ref_full[s] = mapped[s] && !ref_replace[s] && !ref_room[s];
      if (ref_replace[s]) write_index[s] = write_index[s] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STACKS; s++) begin
      if (!rst_n) next_seq[s] <= '0;
      else if (ref_replace[s] || ref_append[s]) next_seq[s] <= next_seq[s] + 1'b1;

      if (!rst_n || flush[s]) begin
        ref_valid[s] <= '0;
      end else begin
        if (take[s]) begin
          for (int i = 0; i < DEPTH - 1; i++) begin
            ref_valid[s][i] <= ref_valid[s][i+1];
            ref_entry[s][i] <= ref_entry[s][i+1];
            ref_seq[s][i]   <= ref_seq[s][i+1];
          end
          ref_valid[s][DEPTH-1] <= 1'b0;
        end
        if (ref_replace[s] || ref_append[s]) begin
          ref_valid[s][write_index[s]] <= 1'b1;
          ref_entry[s][write_index[s]] <= new_entry[s];
          ref_seq[s][write_index[s]]   <= next_seq[s];
        end
      end
    end
  end

  // freshness and order
  // A take must send the reference head, whose number must be newer than the last one its
  // stack sent, and the unit's queue must read exactly as the reference, oldest first.
  seq_t              sent_seq [STACKS];
  logic [STACKS-1:0] sent_any;
  logic [STACKS-1:0] fresh_ok;
  logic [STACKS-1:0] order_ok;

  always_ff @(posedge clk) begin
    for (int s = 0; s < STACKS; s++) begin
      if (!rst_n) begin
        sent_seq[s] <= '0;
        sent_any[s] <= 1'b0;
      end else if (take[s]) begin
        sent_seq[s] <= ref_seq[s][0];
        sent_any[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      fresh_ok[s] = !take[s] || (ref_valid[s][0] && (head_entry[s] == ref_entry[s][0])
          && (!sent_any[s] || newer(ref_seq[s][0], sent_seq[s])));
      order_ok[s] = (count[s] == ref_count[s]);
      for (int i = 0; i < DEPTH; i++) begin
        if (ref_valid[s][i]) begin
          order_ok[s] &= (slots[s][head_ptr[s]+PTR_W'(i)] == ref_entry[s][i]);
          if (i > 0) order_ok[s] &= newer(ref_seq[s][i], ref_seq[s][i-1]);
        end
      end
    end
  end

  // serializer reference
  logic                 busy;
  logic [DLLP_BITS-1:0] busy_word;
  logic                 busy_ofc;
  int                   busy_beat;
  logic                 take_any;
  logic                 take_stack;

  assign take_any   = take != '0;
  assign take_stack = take[1];

  always_ff @(posedge clk) begin
    if (!rst_n || link_cut) begin
      busy      <= 1'b0;
      busy_beat <= 0;
    end else if (take_any) begin
      busy      <= 1'b1;
      busy_beat <= 0;
      busy_word <= head_entry[take_stack][DLLP_BITS-1:0];
      busy_ofc  <= head_entry[take_stack][OFC_BIT];
    end else if (busy && (busy_beat != BEATS - 1)) begin
      busy_beat <= busy_beat + 1;
    end else begin
      busy <= 1'b0;
    end
  end

  // count steps
  logic [COUNT_W-1:0] count_step[STACKS];
  logic [ STACKS-1:0] flushed;

  always_ff @(posedge clk) begin
    for (int s = 0; s < STACKS; s++) begin
      if (!rst_n) begin
        count_step[s] <= '0;
        flushed[s] <= 1'b0;
      end else begin
        count_step[s] <= count[s] + COUNT_W'(append[s]) - COUNT_W'(take[s]);
        flushed[s] <= flush[s];
      end
    end
  end

  // head wait
  logic [WAIT_W-1:0] wait_count[STACKS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < STACKS; s++) begin
      if (!rst_n || link_down || flush[s] || !active[s] || take[s] || (count[s] == '0)) begin
        wait_count[s] <= '0;
      end else if (wait_count[s] != '1) begin
        wait_count[s] <= wait_count[s] + 1'b1;
      end
    end
  end

  // Concurrent properties run in simulation only. The proof tools read the single-expression
  // forms further down.
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  for (genvar s = 0; s < STACKS; s++) begin : g_stack

    // queue bounds
    a_count_bound :
    assert property (count[s] <= COUNT_W'(DEPTH))
    else $error("stack %0d queue holds %0d entries", s, $sampled(count[s]));

    a_no_overflow :
    assert property (append[s] |-> (count[s] < COUNT_W'(DEPTH)) || take[s])
    else $error("stack %0d appended to a full queue", s);

    a_no_underflow :
    assert property (take[s] |-> count[s] != '0)
    else $error("stack %0d taken from an empty queue", s);

    a_count_step :
    assert property (flushed[s] || (count[s] == count_step[s]))
    else $error("stack %0d count does not follow append and take", s);

    a_flush_empties :
    assert property (flush[s] |=> count[s] == '0)
    else $error("stack %0d queue not empty after a flush", s);

    // accept outcome
    a_one_outcome :
    assert property ($onehot0(
        {ofc_change[s], malformed[s], unmapped[s], replace[s], append[s], full[s]}
    ) && ((ofc_change[s] || malformed[s] || unmapped[s] || replace[s] || append[s] || full[s]) ==
          accept[s]))
    else $error("stack %0d accept has no outcome or several", s);

    a_accept_active :
    assert property (accept[s] |-> active[s])
    else $error("stack %0d DLLP accepted while inactive", s);

    a_no_accept_in_flush :
    assert property (flush[s] |-> !accept[s])
    else $error("stack %0d DLLP accepted at a flush edge", s);

    a_no_marker_queued :
    assert property (append[s] || replace[s] |-> !(new_entry[s][OFC_BIT] && new_entry[s][MARKER_BIT]))
    else $error("stack %0d queued an Optimized_Update_FC with bit 31 set", s);

    // replacement
    a_replace_rule :
    assert property (replace[s] == ref_replace[s])
    else
      $error(
          "stack %0d replace is %0b, the newest entry gives %0b",
          s,
          $sampled(
              replace[s]
          ),
          $sampled(
              ref_replace[s]
          )
      );

    a_append_rule :
    assert property (append[s] == ref_append[s])
    else
      $error(
          "stack %0d append is %0b, expected %0b", s, $sampled(append[s]), $sampled(ref_append[s])
      );

    a_full_rule :
    assert property (full[s] == ref_full[s])
    else
      $error(
          "stack %0d full drop is %0b, expected %0b", s, $sampled(full[s]), $sampled(ref_full[s])
      );

    a_replace_newest_kept :
    assert property (replace[s] |-> count[s] > COUNT_W'(take[s]))
    else $error("stack %0d replaced an entry that leaves at this edge", s);

    a_count_matches_ref :
    assert property (count[s] == ref_count[s])
    else
      $error(
          "stack %0d holds %0d entries, expected %0d", s, $sampled(count[s]), $sampled(ref_count[s])
      );

    a_take_head :
    assert property (take[s] |-> head_entry[s] == ref_entry[s][0])
    else
      $error(
          "stack %0d took %h, expected %h", s, $sampled(head_entry[s]), $sampled(ref_entry[s][0])
      );

    // freshness and order
    a_fresh :
    assert property (fresh_ok[s])
    else $error("stack %0d sent a DLLP other than the freshest head", s);

    a_order :
    assert property (order_ok[s])
    else $error("stack %0d queue does not hold the expected entries oldest first", s);

    // merge
    a_take_live :
    assert property (take[s] |-> active[s] && !link_down)
    else $error("stack %0d taken while inactive or with the link down", s);

    a_head_taken :
    assert property (wait_count[s] < WAIT_W'(2 * BEATS))
    else $error("stack %0d head waited %0d cycles", s, $sampled(wait_count[s]));
  end

  // serializer
  a_one_take :
  assert property ($onehot0(take))
  else $error("both queues taken at one edge");

  a_no_interleave :
  assert property (take_any |-> !busy || (busy_beat == BEATS - 1))
  else $error("DLLP loaded while beat %0d of the previous one was out", $sampled(busy_beat));

  a_valid_runs :
  assert property (ad_lp_dllp_valid == busy)
  else
    $error("ad_lp_dllp_valid is %0b outside a run of %0d beats", $sampled(ad_lp_dllp_valid), BEATS);

  a_beat_data :
  assert property (busy |-> (ad_lp_dllp == busy_word[busy_beat*DLLP_W+:DLLP_W])
      && (ad_lp_dllp_ofc == busy_ofc))
  else
    $error(
        "beat %0d of a DLLP is %h, expected %h",
        $sampled(
            busy_beat
        ),
        $sampled(
            ad_lp_dllp
        ),
        $sampled(
            busy_word[busy_beat*DLLP_W+:DLLP_W]
        )
    );

  a_cut :
  assert property (link_cut |=> !ad_lp_dllp_valid)
  else $error("ad_lp_dllp_valid high after the adapter showed Reset or LinkError");

  a_no_take_when_down :
  assert property (link_down |-> !take_any)
  else $error("DLLP taken with the link down");

  c_replace :
  cover property (replace != '0);

  c_full :
  cover property (full != '0);

  c_back_to_back :
  cover property (take_any && busy);
`endif

  // proof forms
  logic [STACKS-1:0] bounds_ok;

  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      bounds_ok[s] = (count[s] <= COUNT_W'(DEPTH))
          && (!append[s] || (count[s] < COUNT_W'(DEPTH)) || take[s])
          && (!take[s] || (count[s] != '0))
          && (!replace[s] || (count[s] > COUNT_W'(take[s])));
    end
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_proof
    f_queue_bounds :
    assert property (@(posedge clk) !rst_n || bounds_ok[s]);

    f_fresh :
    assert property (@(posedge clk) !rst_n || fresh_ok[s]);

    f_order :
    assert property (@(posedge clk) !rst_n || order_ok[s]);
  end

endmodule

bind ptm_arb_dllp_tx ptm_arb_dllp_tx_checker #(
    .DLLP_W(DLLP_W)
) u_dllp_tx_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .link_cut        (link_cut),
    .link_down       (link_down),
    .active          (cfg.active),
    .flush           (cfg.flush),
    .accept          (accept),
    .ofc_change      (ofc_change),
    .malformed       (malformed),
    .unmapped        (unmapped),
    .mapped          (mapped),
    .map_result      (map_result),
    .new_entry       (new_entry),
    .replace         (replace),
    .append          (append),
    .full            (full),
    .head_ptr        (head_ptr),
    .count           (count),
    .head_entry      (head_entry),
    .slots_0         (g_stack[0].slots),
    .slots_1         (g_stack[1].slots),
    .take            (take),
    .ad_lp_dllp_valid(ad_lp_dllp_valid),
    .ad_lp_dllp      (ad_lp_dllp),
    .ad_lp_dllp_ofc  (ad_lp_dllp_ofc)
);
