// Proof harness for the outbound read tag table
module ptm_axb_tags_formal
  import ptm_axb_pkg::CPL_TIMEOUT_W;
#(
    parameter int TAGS  = ptm_axb_pkg::TAGS,
    parameter int TAG_W = $clog2(TAGS)
) (
    input logic clk,

    // free inputs, constrained below
    input logic [CPL_TIMEOUT_W-1:0] cpl_timeout,
    input logic                     cpl_timeout_write,
    input logic                     link_drop,
    input logic                     take,
    input logic [        TAG_W-1:0] take_slot,
    input logic                     np_sent,
    input logic [        TAG_W-1:0] np_sent_tag,
    input logic                     retire,
    input logic [        TAG_W-1:0] retire_tag,
    input logic [        TAG_W-1:0] pair_first_choice,
    input logic [        TAG_W-1:0] pair_second_choice
);

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // unit
  logic             head_valid;
  logic [TAG_W-1:0] head_tag;
  logic [ TAGS-1:0] outstanding;
  logic [ TAGS-1:0] quarantined;
  logic [ TAGS-1:0] expire;
  logic [TAG_W-1:0] tag_slot    [TAGS];

  ptm_axb_cpl_tags #(
      .TAGS  (TAGS),
      .SLOT_W(TAG_W)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpl_timeout      (cpl_timeout),
      .cpl_timeout_write(cpl_timeout_write),
      .link_drop        (link_drop),
      .head_valid       (head_valid),
      .head_tag         (head_tag),
      .take             (take),
      .take_slot        (take_slot),
      .np_sent          (np_sent),
      .np_sent_tag      (np_sent_tag),
      .retire           (retire),
      .retire_tag       (retire_tag),
      .outstanding      (outstanding),
      .quarantined      (quarantined),
      .expire           (expire),
      .tag_slot         (tag_slot)
  );

  // reference tag states
  typedef enum logic [1:0] {
    REF_FREE,
    REF_OUTSTANDING,
    REF_QUARANTINED
  } ref_state_e;

  ref_state_e                     ref_state       [TAGS];
  logic       [         TAGS-1:0] ref_sent;
  logic       [         TAGS-1:0] ref_ticked;
  logic       [         TAGS-1:0] ref_free;
  logic       [         TAGS-1:0] ref_outstanding;
  logic       [         TAGS-1:0] ref_quarantined;
  logic       [         TAGS-1:0] ref_expire;
  logic       [         TAGS-1:0] ref_returned;
  logic       [         TAGS-1:0] ref_taken;

  // A tick every cpl_timeout cycles from reset or from the last write, none while it is 0.
  logic       [CPL_TIMEOUT_W-1:0] ref_count;
  logic                           ref_tick;

  assign ref_tick = cpl_timeout != '0 && !cpl_timeout_write
      && CPL_TIMEOUT_W'(ref_count + 1'b1) == cpl_timeout;

  always_ff @(posedge clk) begin
    if (init || cpl_timeout_write || ref_tick || cpl_timeout == '0) ref_count <= '0;
    else ref_count <= ref_count + 1'b1;
  end

  // The register and its write strobe are set at the same edge, so the period changes only in a
  // cycle that also restarts the count.
  logic [CPL_TIMEOUT_W-1:0] timeout_q;

  always_ff @(posedge clk) timeout_q <= cpl_timeout;
  always_comb if (rst_n && cpl_timeout != timeout_q) assume (cpl_timeout_write);

  // Periods stay below 16 because pdr does not relate two 24-bit counts. The tags see the timer
  // only through its tick and a period of 0, and rewriting the period can hold off any tick, so
  // every tick pattern is still reached. The tick itself is proven at full width on its own.
  always_comb assume (cpl_timeout < CPL_TIMEOUT_W'(16));

  // Completion receive takes the head only while the list has one and the link is live.
  always_comb if (take) assume (head_valid && !link_drop);

  // Each MRd is sent at most once. A send for a tag that is not outstanding is left free, so the
  // table is shown to ignore it.
  always_comb if (np_sent) assume (!(ref_outstanding[np_sent_tag] && ref_sent[np_sent_tag]));

  // A request ends by its final or error completion, by timeout or at link down, and a completion
  // in the timeout's cycle loses. A quarantined tag comes back at the next tick, at once while
  // the timer is off, or at link down.
  for (genvar t = 0; t < TAGS; t++) begin : g_ref
    assign ref_free[t] = ref_state[t] == REF_FREE;
    assign ref_outstanding[t] = ref_state[t] == REF_OUTSTANDING;
    assign ref_quarantined[t] = ref_state[t] == REF_QUARANTINED;
    assign ref_taken[t] = take && head_tag == TAG_W'(t);
    assign ref_expire[t] = ref_outstanding[t] && ref_sent[t] && ref_ticked[t] && ref_tick;
    assign ref_returned[t] = (ref_outstanding[t] && !ref_expire[t]
                              && (link_drop || (retire && retire_tag == TAG_W'(t))))
        || (ref_quarantined[t] && (link_drop || ref_tick || cpl_timeout == '0))
        || (ref_outstanding[t] && ref_expire[t] && link_drop);

    always_ff @(posedge clk) begin
      if (init) begin
        ref_state[t]  <= REF_FREE;
        ref_sent[t]   <= 1'b0;
        ref_ticked[t] <= 1'b0;
      end else if (ref_returned[t]) begin
        ref_state[t] <= REF_FREE;
      end else if (ref_expire[t]) begin
        ref_state[t] <= REF_QUARANTINED;
      end else if (ref_taken[t]) begin
        ref_state[t]  <= REF_OUTSTANDING;
        ref_sent[t]   <= 1'b0;
        ref_ticked[t] <= 1'b0;
      end else if (ref_outstanding[t] && np_sent && np_sent_tag == TAG_W'(t)) begin
        ref_sent[t]   <= 1'b1;
        ref_ticked[t] <= 1'b0;
      end else if (ref_outstanding[t] && ref_sent[t] && ref_tick) begin
        ref_ticked[t] <= 1'b1;
      end
    end
  end

  // Hand-outs and retirements of each tag as the unit shows them. A tag retires when it stops
  // being outstanding, and the cause must be one of the three the specification allows.
  logic [TAGS-1:0] outstanding_q;
  logic [TAGS-1:0] taken_q;
  logic [TAGS-1:0] cause_q;
  logic [TAGS-1:0] left;
  logic [TAGS-1:0] balanced;
  logic [     1:0] issues        [TAGS];
  logic [     1:0] retires       [TAGS];

  for (genvar t = 0; t < TAGS; t++) begin : g_count
    assign left[t] = outstanding_q[t] && !outstanding[t];
    assign balanced[t] = issues[t] - retires[t] - 2'(left[t]) == 2'(outstanding[t]);

    always_ff @(posedge clk) begin
      if (init) begin
        outstanding_q[t] <= 1'b0;
        taken_q[t] <= 1'b0;
        cause_q[t] <= 1'b0;
        issues[t] <= '0;
        retires[t] <= '0;
      end else begin
        outstanding_q[t] <= outstanding[t];
        taken_q[t] <= ref_taken[t];
        cause_q[t] <= link_drop || expire[t] || (retire && retire_tag == TAG_W'(t));
        issues[t] <= issues[t] + 2'(ref_taken[t]);
        retires[t] <= retires[t] + 2'(left[t]);
      end
    end
  end

  // Free list order of one pair of tags, picked once
  logic [TAG_W-1:0] pair_first;
  logic [TAG_W-1:0] pair_second;
  logic             first_older;

  always_ff @(posedge clk) begin
    if (init) begin
      pair_first  <= pair_first_choice;
      pair_second <= pair_second_choice;
      first_older <= pair_first_choice < pair_second_choice;
    end else if (ref_returned[pair_first] && ref_returned[pair_second]) begin
      first_older <= pair_first < pair_second;
    end else if (ref_returned[pair_first]) begin
      first_older <= 1'b0;
    end else if (ref_returned[pair_second]) begin
      first_older <= 1'b1;
    end
  end

  always_comb if (rst_n) assume (pair_first != pair_second);

  // properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a tag handed out is free, never outstanding or quarantined
      if (take) assert (ref_free[head_tag]);
      assert (head_valid == (ref_free != '0));
      if (head_valid) assert (ref_free[head_tag]);

      // tag states, timeouts and quarantine as specified
      assert (outstanding == ref_outstanding);
      assert (quarantined == ref_quarantined);
      assert (expire == ref_expire);

      // every issued tag retired exactly once, by one of the three causes
      assert ((left & ~cause_q) == '0);
      assert ((~outstanding_q & outstanding & ~taken_q) == '0);
      assert (balanced == '1);

      // the head is the tag free longest
      if (ref_free[pair_first] && ref_free[pair_second])
        assert (head_tag != (first_older ? pair_second : pair_first));
    end
  end

  // reachability
  logic [TAGS-1:0] handed_out;
  logic [TAGS-1:0] expired;

  always_ff @(posedge clk) begin
    if (init) begin
      handed_out <= '0;
      expired <= '0;
    end else begin
      handed_out <= handed_out | ref_taken;
      expired <= (expired | expire) & ~ref_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a tag handed out a second time
      cover (take && handed_out[head_tag]);
      // a tag handed out again after its timeout and quarantine
      cover (take && expired[head_tag] && cpl_timeout != '0);
      // a completion for a quarantined tag, which must leave it quarantined
      cover (retire && quarantined[retire_tag] && !link_drop && !ref_tick);
      // a final completion in the cycle its own request times out
      cover (retire && expire[retire_tag] && !link_drop);
      // a final completion and another tag's timeout in the same tick cycle
      cover (retire && outstanding[retire_tag] && expire != '0 && !expire[retire_tag]);
      // a quarantined tag returns to the list at the next tick
      cover (ref_tick && !link_drop && quarantined != '0);
      // a link drop returns two quarantined tags and an outstanding one together
      cover (link_drop && $countones(quarantined) >= 2 && outstanding != '0);
      // a tag returned by its final completion is handed out after an older free tag
      cover (take && ref_free[pair_first] && ref_free[pair_second] && !first_older
             && head_tag == pair_second);
    end
  end

endmodule
