// Hand-out, retirement, timeout and quarantine of outbound read tags, seen from the table ports
module ptm_axb_tags_sva
  import ptm_axb_pkg::CPL_TIMEOUT_W;
#(
    parameter int TAGS  = ptm_axb_pkg::TAGS,
    parameter int TAG_W = $clog2(TAGS)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [CPL_TIMEOUT_W-1:0] cpl_timeout,
    input logic                     cpl_timeout_write,
    input logic                     link_drop,
    input logic                     head_valid,
    input logic [        TAG_W-1:0] head_tag,
    input logic                     take,
    input logic                     np_sent,
    input logic [        TAG_W-1:0] np_sent_tag,
    input logic                     retire,
    input logic [        TAG_W-1:0] retire_tag,
    input logic [         TAGS-1:0] outstanding,
    input logic [         TAGS-1:0] quarantined,
    input logic [         TAGS-1:0] expire
);

  // tick reference
  logic [CPL_TIMEOUT_W-1:0] ref_count;
  logic                     ref_tick;
  logic                     timer_off;

  assign timer_off = cpl_timeout == '0;
  assign ref_tick = !timer_off && !cpl_timeout_write
      && CPL_TIMEOUT_W'(ref_count + 1'b1) == cpl_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n || cpl_timeout_write || ref_tick || timer_off) ref_count <= '0;
    else ref_count <= ref_count + 1'b1;
  end

  // Each tag's request: sent, and seen a tick since. A send of a tag that is not outstanding, or
  // of one already sent, is ignored as the unit ignores it.
  logic [TAGS-1:0] ref_sent;
  logic [TAGS-1:0] ref_ticked;
  logic [TAGS-1:0] ref_expire;
  logic [TAGS-1:0] free;
  logic [TAGS-1:0] taken;
  logic [TAGS-1:0] finished;
  logic [TAGS-1:0] returned;

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    assign free[t] = !outstanding[t] && !quarantined[t];
    assign taken[t] = take && head_tag == TAG_W'(t);
    assign ref_expire[t] = outstanding[t] && ref_sent[t] && ref_ticked[t] && ref_tick;
    assign finished[t] = outstanding[t]
        && (link_drop || ref_expire[t] || (retire && retire_tag == TAG_W'(t)));
    assign returned[t] = !free[t] && (link_drop
        || (outstanding[t] && !ref_expire[t] && retire && retire_tag == TAG_W'(t))
        || (quarantined[t] && (ref_tick || timer_off)));

    always_ff @(posedge clk) begin
      if (!rst_n || taken[t]) begin
        ref_sent[t]   <= 1'b0;
        ref_ticked[t] <= 1'b0;
      end else if (outstanding[t] && np_sent && np_sent_tag == TAG_W'(t) && !ref_sent[t]) begin
        ref_sent[t]   <= 1'b1;
        ref_ticked[t] <= 1'b0;
      end else if (outstanding[t] && ref_sent[t] && ref_tick) begin
        ref_ticked[t] <= 1'b1;
      end
    end
  end

  // Free list order: each tag's place in the order of return, tags returned together in tag order.
  int unsigned returns;
  int unsigned return_rank [TAGS];
  logic        head_oldest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returns <= TAGS;
      for (int t = 0; t < TAGS; t++) return_rank[t] <= t;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (returned[t]) return_rank[t] <= returns + t;
      end
      if (returned != '0) returns <= returns + TAGS;
    end
  end

  // Ranks are compared modulo 2^32 because the count wraps after about 2^27 returns. This holds
  // while free tags were returned fewer than TAGS events apart, as the list hands out the oldest.
  always_comb begin
    head_oldest = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (free[t] && $signed(return_rank[t] - return_rank[head_tag]) < 0) head_oldest = 1'b0;
    end
  end

  // Hand-outs less retirements of each tag
  logic [1:0] balance[TAGS];

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (!rst_n) balance[t] <= '0;
      else balance[t] <= balance[t] + 2'(taken[t]) - 2'(finished[t]);
    end
  end

  // verilog_format: off
  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  // A tag is handed out only while free, so never twice and never from quarantine.
  take_free :
  assert property (take |-> head_valid && free[head_tag])
  else $error("tag %0d handed out while outstanding or quarantined", $sampled(head_tag));

  head_valid_free :
  assert property (head_valid == (free != '0) && (!head_valid || free[head_tag]))
  else $error("head of the tag free list is not a free tag");

  head_fifo :
  assert property (head_valid |-> head_oldest)
  else $error("head tag %0d is not the tag free longest", $sampled(head_tag));

  one_state :
  assert property ((outstanding & quarantined) == '0)
  else $error("a tag is outstanding and quarantined at once");

  for (genvar t = 0; t < TAGS; t++) begin : g_check
    // outstanding from its hand-out to exactly one retirement
    issue_start :
    assert property (!outstanding[t] && !taken[t] |=> !outstanding[t])
    else $error("tag %0d became outstanding without a hand-out", t);

    issue_end :
    assert property (outstanding[t] && !finished[t] |=> outstanding[t])
    else $error("tag %0d stopped being outstanding without completion, timeout or link down", t);

    retire_once :
    assert property (balance[t] == 2'(outstanding[t]))
    else $error("tag %0d handed out and retired out of step", t);

    // timeout at the second tick after the send, then quarantine until the next tick
    timeout_edge :
    assert property (expire[t] == ref_expire[t])
    else $error("tag %0d timed out off the second tick after its MRd was sent", t);

    quarantine_start :
    assert property (!(ref_expire[t] && !link_drop) && !quarantined[t] |=> !quarantined[t])
    else $error("tag %0d quarantined without a timeout", t);

    quarantine_entry :
    assert property (ref_expire[t] && !link_drop |=> quarantined[t])
    else $error("tag %0d timed out and was not quarantined", t);

    quarantine_hold :
    assert property (quarantined[t] && !returned[t] |=> quarantined[t])
    else $error("tag %0d left quarantine before the next tick", t);

    quarantine_end :
    assert property (quarantined[t] && returned[t] |=> free[t])
    else $error("tag %0d stayed in quarantine past its tick or link down", t);
  end
  // verilog_format: on

endmodule

bind ptm_axb_cpl_tags ptm_axb_tags_sva #(
    .TAGS(TAGS)
) u_tags_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .cpl_timeout      (cpl_timeout),
    .cpl_timeout_write(cpl_timeout_write),
    .link_drop        (link_drop),
    .head_valid       (head_valid),
    .head_tag         (head_tag),
    .take             (take),
    .np_sent          (np_sent),
    .np_sent_tag      (np_sent_tag),
    .retire           (retire),
    .retire_tag       (retire_tag),
    .outstanding      (outstanding),
    .quarantined      (quarantined),
    .expire           (expire)
);
