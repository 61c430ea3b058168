// Assertions on completion receive: R handshake and burst framing, tags, buffer lines and the
// completion ordering gate, bound into ptm_axb_cpl_rx
module ptm_axb_cpl_rx_checker
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [AXI_ID_W-1:0] s_axi_rid,
    input logic [  DATA_W-1:0] s_axi_rdata,
    input logic [         1:0] s_axi_rresp,
    input logic                s_axi_rlast,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,

    input logic                          ar_valid,
    input logic                          ar_ready,
    input ptm_ar_desc_t                  ar,
    input logic         [CPL_LINE_W-1:0] space_base,
    input logic         [  CPL_LINE_W:0] free_lines,
    input logic                          line_free,

    input logic                tag_take,
    input logic [   TAG_W-1:0] tag_head,
    input logic [    TAGS-1:0] outstanding,
    input logic [    TAGS-1:0] quarantined,
    input logic [CPL_LINE_W:0] mrd_lines,
    input logic                slots_full,
    input logic                orphan_push,
    input logic                head_valid,
    input logic                head_pop,

    input logic                  main_write,
    input logic                  spill_write,
    input logic [CPL_LINE_W-1:0] cur_line,
    input logic [CPL_LINE_W-1:0] spill_line,

    input logic                  fill,
    input logic                  fill_ro,
    input logic [     SEQ_W-1:0] fill_seq,
    input logic [CPL_LINE_W-1:0] fill_next_line,
    input logic [           4:0] fill_end,
    input logic [           4:0] fill_accepted,
    input logic [     SEQ_W-1:0] posted_done,

    input logic                  issue,
    input logic                  issue_released,
    input logic [CPL_LINE_W-1:0] issue_line
);

  localparam int MAX_REQUEST_LINES = 16;

  function automatic logic reached(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // reserved lines
  // Kept from the AR descriptors and the returned beats alone: lines are reserved in order from
  // space_base and freed in the same order from free_ptr.
  logic [ CPL_LINES-1:0] reserved;
  logic [CPL_LINE_W-1:0] free_ptr;
  logic                  reserve_clash;
  int                    reserved_count;

  always_comb begin
    reserve_clash = 1'b0;
    for (int i = 0; i < CPL_LINES; i++) begin
      if (ar_valid && ar_ready && (i < int'(ar.lines))
          && reserved[space_base+CPL_LINE_W'(unsigned'(i))]) begin
        reserve_clash = 1'b1;
      end
    end
    reserved_count = 0;
    for (int i = 0; i < CPL_LINES; i++) reserved_count += int'(reserved[i]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      free_ptr <= '0;
    end else begin
      if (line_free) begin
        reserved[free_ptr] <= 1'b0;
        free_ptr <= free_ptr + 1'b1;
      end
      if (ar_valid && ar_ready) begin
        for (int i = 0; i < CPL_LINES; i++) begin
          if (i < int'(ar.lines)) reserved[space_base+CPL_LINE_W'(unsigned'(i))] <= 1'b1;
        end
      end
    end
  end

  // gate reference
  // Each line filled by a good completion keeps its posted_seq and whether posted_done has
  // reached it since, or the completion had RO.
  logic [ CPL_LINES-1:0] line_open;
  logic [     SEQ_W-1:0] line_seq   [CPL_LINES];
  logic [CPL_LINE_W-1:0] fill_first;
  int                    fill_count;

  assign fill_count = int'(fill_end) - int'(fill_accepted);
  assign fill_first = fill_next_line - CPL_LINE_W'(fill_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open <= '0;
    end else begin
      for (int i = 0; i < CPL_LINES; i++) begin
        if (reached(posted_done, line_seq[i])) line_open[i] <= 1'b1;
      end
      if (fill) begin
        for (int i = 0; i < MAX_REQUEST_LINES; i++) begin
          if (i < fill_count) begin
            line_seq[fill_first+CPL_LINE_W'(unsigned'(i))] <= fill_seq;
            line_open[fill_first+CPL_LINE_W'(unsigned'(i))] <= fill_ro || reached(
                posted_done, fill_seq
            );
          end
        end
      end
    end
  end

  // bursts waiting for R
  typedef struct {
    logic [7:0] id;
    logic [7:0] len;
  } burst_t;

  burst_t bursts      [$];
  int     beat;
  logic   frame_ok;
  logic   frame_known;

  always_comb begin
    frame_known = (bursts.size() != 0);
    frame_ok = frame_known && (s_axi_rid == AXI_ID_W'(bursts[0].id))
        && (s_axi_rlast == (beat == int'(bursts[0].len)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      beat <= 0;
    end else begin
      if (s_axi_rvalid && s_axi_rready && frame_known) begin
        if (beat == int'(bursts[0].len)) begin
          void'(bursts.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
      if (ar_valid && ar_ready) bursts.push_back('{id: ar.id_low, len: ar.len});
    end
  end

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // R handshake
  a_r_held :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid)
  else $error("RVALID withdrawn before RREADY");

  a_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("R payload changed before RREADY");

  a_r_framing :
  assert property (s_axi_rvalid |-> frame_ok)
  else $error("R beat %0d has the wrong ID or RLAST, or no burst waits for it", $sampled(beat));

  a_r_error_data :
  assert property (s_axi_rvalid && (s_axi_rresp != AXI_OKAY) |-> s_axi_rdata == '0)
  else $error("R beat with an error response carries data");

  // tags
  a_tag_free :
  assert property (tag_take |-> !outstanding[tag_head] && !quarantined[tag_head])
  else $error("tag %0d registered while outstanding or quarantined", $sampled(tag_head));

  a_tag_states :
  assert property ((outstanding & quarantined) == '0)
  else $error("a tag is outstanding and quarantined at once");

  a_request_lines :
  assert property (tag_take |-> (mrd_lines != '0) && (int'(mrd_lines) <= MAX_REQUEST_LINES))
  else $error("MRd of %0d lines", $sampled(mrd_lines));

  // request slots
  a_slot_push :
  assert property (tag_take || orphan_push |-> !slots_full)
  else $error("request slot pushed while full");

  a_slot_one_push :
  assert property (!(tag_take && orphan_push))
  else $error("MRd and orphan lines pushed in one cycle");

  a_slot_pop :
  assert property (head_pop |-> head_valid)
  else $error("request slot popped while empty");

  // lines
  a_reserve_base :
  assert property (ar_valid && ar_ready |-> ar.base_line == space_base)
  else
    $error("AR reserves from %0d, space_base is %0d", $sampled(ar.base_line), $sampled(space_base));

  a_reserve_room :
  assert property (ar_valid && ar_ready |-> (CPL_LINE_W + 1)'(ar.lines) <= free_lines)
  else $error("AR reserves %0d lines with %0d free", $sampled(ar.lines), $sampled(free_lines));

  a_no_overlap :
  assert property (!reserve_clash)
  else $error("AR reserves a line that is still reserved");

  a_free_once :
  assert property (line_free |-> reserved[free_ptr])
  else $error("line %0d freed while not reserved", $sampled(free_ptr));

  a_free_count :
  assert property (int'(free_lines) == CPL_LINES - reserved_count)
  else $error("space_avail %0d, %0d lines reserved", $sampled(free_lines), reserved_count);

  a_write_reserved :
  assert property ((!main_write || reserved[cur_line]) && (!spill_write || reserved[spill_line]))
  else $error("completion data written to a line no request holds");

  // ordering gate
  a_gate :
  assert property (issue && issue_released |-> line_open[issue_line])
  else $error("line %0d read before posted_done reached its completion", $sampled(issue_line));

  c_spill :
  cover property (spill_write);

  c_ro_pass :
  cover property (fill && fill_ro && !reached(posted_done, fill_seq));

  c_slots_full :
  cover property (slots_full);
`endif

endmodule

bind ptm_axb_cpl_rx ptm_axb_cpl_rx_checker #(
    .AXI_ID_W(AXI_ID_W)
) u_cpl_rx_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_rid     (s_axi_rid),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .s_axi_rlast   (s_axi_rlast),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .ar_valid      (rdreq.ar_valid),
    .ar_ready      (rdreq.ar_ready),
    .ar            (rdreq.ar),
    .space_base    (space_base),
    .free_lines    (free_lines),
    .line_free     (line_free),
    .tag_take      (tag_take),
    .tag_head      (tag_head),
    .outstanding   (outstanding),
    .quarantined   (quarantined),
    .mrd_lines     (mrd_lines),
    .slots_full    (slots_full),
    .orphan_push   (orphan_push),
    .head_valid    (head_valid),
    .head_pop      (head_pop),
    .main_write    (main_write),
    .spill_write   (spill_write),
    .cur_line      (cur_line),
    .spill_line    (spill_line),
    .fill          (fill),
    .fill_ro       (done_ro),
    .fill_seq      (done_seq),
    .fill_next_line(done_next_line),
    .fill_end      (done_end),
    .fill_accepted (fill_accepted),
    .posted_done   (order.posted_done),
    .issue         (issue),
    .issue_released(issue_released),
    .issue_line    (rd_line)
);
