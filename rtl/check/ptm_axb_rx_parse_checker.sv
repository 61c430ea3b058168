// Assertions on receive parsing: TLP framing, the write and completion streams, credits and
// the posted count carried by reads and completions, bound into ptm_axb_rx_parse
module ptm_axb_rx_parse_checker
  import ptm_axb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic link_up,
    input logic link_drop,

    input logic tl_rx_valid,
    input logic tl_rx_sop,
    input logic active,
    input logic tlp_end,
    input logic end_overflow,
    input logic end_malformed,
    input logic commit,
    input logic push,
    input logic poisoned,
    input logic unsupported,
    input logic empty_write,
    input logic cpl_end,

    input logic [8:0] ph_used,
    input logic [8:0] pd_used,
    input logic [8:0] nph_used,
    input logic [8:0] npd_used,
    input logic       free_ph,
    input logic       free_nph,

    input logic               beat_valid,
    input logic [        3:0] beat_dws,
    input logic               write_commit,
    input logic               write_abort,
    input logic [  LEN_W-1:0] write_length,
    input logic               np_push,
    input logic [  SEQ_W-1:0] np_posted_seq,
    input logic               rxc_valid,
    input logic               rxc_sop,
    input logic               rxc_eop,
    input logic [  SEQ_W-1:0] rxc_posted_seq,
    input logic               ib_write_idle,
    input logic               ib_read_idle,
    input logic               buffers_empty,
    input logic [CNT_NUM-1:0] count,
    input logic               log_valid
);

  localparam int BEAT_COUNT_W = 8;

  // write stream beats
  logic [BEAT_COUNT_W-1:0] write_beats;
  logic [BEAT_COUNT_W-1:0] commit_beats;
  logic [   LEN_W+1-1:0] commit_dws;

  assign commit_beats = write_beats + 1'b1;
  assign commit_dws   = (write_length == '0) ? (LEN_W + 1)'(1024) : (LEN_W + 1)'(write_length);

  always_ff @(posedge clk) begin
    if (!rst_n || write_commit || write_abort) write_beats <= '0;
    else if (beat_valid) write_beats <= write_beats + 1'b1;
  end

  // completion stream, which simply stops when the link falls in mid-TLP
  logic cpl_open;

  always_ff @(posedge clk) begin
    if (!rst_n) cpl_open <= 1'b0;
    else if (rxc_valid) cpl_open <= !rxc_eop;
    else if (!link_up) cpl_open <= 1'b0;
  end

  // Writes committed on the write stream, counted here apart from the unit's own counter. A read
  // or completion must carry the count of commits made in cycles before its own output.
  logic [SEQ_W-1:0] commits_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) commits_seen <= '0;
    else if (write_commit) commits_seen <= commits_seen + 1'b1;
  end

  // reset state, from the edge after one that sampled rst_n low
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !beat_valid && !write_commit && !write_abort
      && !np_push && !rxc_valid && (count == '0) && !log_valid)
  else $error("rx_parse output valid in reset");

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // input framing
  a_sop_when_idle :
  assert property (tl_rx_valid && link_up && tl_rx_sop |-> !active)
  else $error("tl_rx first beat while a TLP is in progress");

  a_beat_in_tlp :
  assert property (tl_rx_valid && link_up && !tl_rx_sop |-> active)
  else $error("tl_rx beat outside a TLP");

  // one outcome per TLP
  a_one_outcome :
  assert property (tlp_end |-> $onehot(
      {end_overflow, end_malformed, commit, push, poisoned, unsupported, empty_write, cpl_end}
  ))
  else $error("TLP ended with no outcome or several");

  // Inbound reads take the registers of the cycle before the push, which needs one beat.
  a_np_single_beat :
  assert property (push |-> tl_rx_sop)
  else $error("non-posted request of more than one beat queued");

  a_outcome_at_end :
  assert property (!tlp_end |-> !(end_overflow || end_malformed || commit || push || poisoned
      || unsupported || empty_write || cpl_end))
  else $error("TLP outcome outside a last beat");

  // write stream
  a_commit_or_abort :
  assert property (!(write_commit && write_abort))
  else $error("write committed and aborted at once");

  a_commit_with_beat :
  assert property (write_commit |-> beat_valid)
  else $error("write committed without its last beat");

  a_abort_alone :
  assert property (write_abort |-> !beat_valid)
  else $error("write beat offered with an abort");

  a_beat_dws :
  assert property (beat_valid |-> (beat_dws != '0) && (beat_dws <= 4'(DW_PER_BEAT))
      && (write_commit || (beat_dws == 4'(DW_PER_BEAT))))
  else $error("write beat of %0d DWs", $sampled(beat_dws));

  a_commit_beats :
  assert property (write_commit |-> (32'(commit_beats) - 1) * DW_PER_BEAT + 32'(beat_dws)
      == 32'(commit_dws))
  else
    $error(
        "write committed after %0d beats for Length %0d",
        $sampled(
            commit_beats
        ),
        $sampled(
            commit_dws
        )
    );

  a_write_beats_bound :
  assert property (beat_valid |-> 32'(write_beats) < (PAGE_BYTES / LINE_BYTES))
  else $error("write stream longer than 4 KB");

  // completion stream
  a_cpl_sop :
  assert property (rxc_valid && rxc_sop |-> !cpl_open)
  else $error("completion first beat while one is open");

  a_cpl_beat :
  assert property (rxc_valid && !rxc_sop |-> cpl_open)
  else $error("completion beat outside a completion");

  // credits
  a_ph_bound :
  assert property (ph_used <= 9'(RX_PH_CREDITS))
  else $error("%0d PH credits held", $sampled(ph_used));

  a_pd_bound :
  assert property (pd_used <= 9'(RX_PD_CREDITS))
  else $error("%0d PD credits held", $sampled(pd_used));

  a_nph_bound :
  assert property (nph_used <= 9'(RX_NPH_CREDITS))
  else $error("%0d NPH credits held", $sampled(nph_used));

  a_npd_bound :
  assert property (npd_used <= 9'(RX_NPD_CREDITS))
  else $error("%0d NPD credits held", $sampled(npd_used));

  a_ph_free_held :
  assert property (free_ph |-> ph_used != '0)
  else $error("PH credit returned that was not held");

  a_nph_free_held :
  assert property (free_nph |-> nph_used != '0)
  else $error("NPH credit returned that was not held");

  a_used_cleared :
  assert property (link_drop |=> (ph_used == '0) && (pd_used == '0) && (nph_used == '0)
      && (npd_used == '0))
  else $error("credits of the old session still held after a link drop");

  // ordering: posted count carried by reads and completions
  a_np_posted_seq :
  assert property (np_push |-> np_posted_seq == commits_seen)
  else
    $error(
        "NP entry carries posted count %0d, %0d writes committed before it",
        $sampled(
            np_posted_seq
        ),
        $sampled(
            commits_seen
        )
    );

  a_cpl_posted_seq :
  assert property (rxc_valid && rxc_sop |-> rxc_posted_seq == commits_seen)
  else
    $error(
        "completion carries posted count %0d, %0d writes committed before it",
        $sampled(
            rxc_posted_seq
        ),
        $sampled(
            commits_seen
        )
    );

  // empty flag
  a_empty_idle :
  assert property (buffers_empty |-> $past(ib_write_idle) && $past(ib_read_idle) && !active)
  else $error("tl_rx_buffers_empty high with an inbound unit busy");

  c_overflow :
  cover property (end_overflow);

  c_abort :
  cover property (write_abort);

  c_drain_free :
  cover property (link_drop ##[1:$] free_ph);
`endif

  // proof forms
  logic credits_ok;

  assign credits_ok = (ph_used <= 9'(RX_PH_CREDITS)) && (pd_used <= 9'(RX_PD_CREDITS))
      && (nph_used <= 9'(RX_NPH_CREDITS)) && (npd_used <= 9'(RX_NPD_CREDITS));

  f_credit_bounds :
  assert property (@(posedge clk) !rst_n || credits_ok);

  f_np_posted_seq :
  assert property (@(posedge clk) !rst_n || !np_push || (np_posted_seq == commits_seen));

endmodule

bind ptm_axb_rx_parse ptm_axb_rx_parse_checker u_rx_parse_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_up       (cfg.link_up),
    .link_drop     (cfg.link_drop),
    .tl_rx_valid   (tl_rx_valid),
    .tl_rx_sop     (tl_rx_sop),
    .active        (active),
    .tlp_end       (tlp_end),
    .end_overflow  (end_overflow),
    .end_malformed (end_malformed),
    .commit        (commit),
    .push          (push),
    .poisoned      (poisoned),
    .unsupported   (unsupported),
    .empty_write   (empty_write),
    .cpl_end       (tlp_end && (cur_class == CLASS_CPL)),
    .ph_used       (9'(ph_used)),
    .pd_used       (9'(pd_used)),
    .nph_used      (9'(nph_used)),
    .npd_used      (9'(npd_used)),
    .free_ph       (free_ph),
    .free_nph      (free_nph),
    .beat_valid    (rxw.beat_valid),
    .beat_dws      (rxw.beat_dws),
    .write_commit  (rxw.commit),
    .write_abort   (rxw.abort),
    .write_length  (rxw.write.length),
    .np_push       (np.push),
    .np_posted_seq (np.entry.posted_seq),
    .rxc_valid     (rxc.valid),
    .rxc_sop       (rxc.sop),
    .rxc_eop       (rxc.eop),
    .rxc_posted_seq(rxc.posted_seq),
    .ib_write_idle (status.ib_write_idle),
    .ib_read_idle  (status.ib_read_idle),
    .buffers_empty (tl_rx_buffers_empty),
    .count         (ev.count),
    .log_valid     (ev.log_valid)
);
