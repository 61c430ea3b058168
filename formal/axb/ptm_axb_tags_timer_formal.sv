// Proof harness for the completion timeout tick of the outbound read tag table
module ptm_axb_tags_timer_formal
  import ptm_axb_pkg::*;
(
    input logic clk,

    input logic [CPL_TIMEOUT_W-1:0] cpl_timeout,
    input logic                     cpl_timeout_write
);

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // unit, with no tag traffic
  logic             head_valid;
  logic [TAG_W-1:0] head_tag;
  logic [ TAGS-1:0] outstanding;
  logic [ TAGS-1:0] quarantined;
  logic [ TAGS-1:0] expire;
  logic [TAG_W-1:0] tag_slot    [TAGS];

  ptm_axb_cpl_tags #(
      .SLOT_W(TAG_W)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpl_timeout      (cpl_timeout),
      .cpl_timeout_write(cpl_timeout_write),
      .link_drop        (1'b0),
      .head_valid       (head_valid),
      .head_tag         (head_tag),
      .take             (1'b0),
      .take_slot        ('0),
      .np_sent          (1'b0),
      .np_sent_tag      ('0),
      .retire           (1'b0),
      .retire_tag       ('0),
      .outstanding      (outstanding),
      .quarantined      (quarantined),
      .expire           (expire),
      .tag_slot         (tag_slot)
  );

  // reference tick, as in the tag harness
  logic [CPL_TIMEOUT_W-1:0] ref_count;
  logic                     ref_tick;
  logic [CPL_TIMEOUT_W-1:0] timeout_q;

  assign ref_tick = cpl_timeout != '0 && !cpl_timeout_write
      && CPL_TIMEOUT_W'(ref_count + 1'b1) == cpl_timeout;

  always_ff @(posedge clk) begin
    if (init || cpl_timeout_write || ref_tick || cpl_timeout == '0) ref_count <= '0;
    else ref_count <= ref_count + 1'b1;
  end

  always_ff @(posedge clk) timeout_q <= cpl_timeout;
  always_comb if (rst_n && cpl_timeout != timeout_q) assume (cpl_timeout_write);

  // The count lemmas make the tick check 1-inductive at the full 24 bits.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_tags.tick == ref_tick);
      assert (u_tags.tick_count == ref_count);
      assert (ref_count == '0 || ref_count < timeout_q);
    end
  end

endmodule
