// Assertions on outbound reads: AR, descriptor and NP handshakes, the split of each read, NP order
module ptm_axb_ob_read_checker
  import ptm_axb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic link_up,
    input logic link_drop,

    input logic s_axi_arvalid,
    input logic s_axi_arready,

    // descriptor and space
    input logic                          ar_valid,
    input logic                          ar_ready,
    input ptm_ar_desc_t                  ar,
    input logic         [  CPL_LINE_W:0] space_avail,
    input logic         [CPL_LINE_W-1:0] space_base,

    // split
    input logic                      split_load,
    input logic                      load_stale,
    input logic          [     12:0] load_addr,
    input logic          [     15:0] load_requester_id,
    input logic                      load_ro,
    input logic                      load_ns,
    input logic          [      7:0] load_len,
    input logic          [      2:0] load_size,
    input logic          [      1:0] split_mrrs,
    input logic                      split_valid,
    input logic                      split_discard,
    input logic                      tag_valid,
    input logic          [TAG_W-1:0] tag,
    input logic                      mrd_valid,
    input ptm_mrd_desc_t             mrd,
    input logic          [HDR_W-1:0] mrd_hdr,
    input logic          [SEQ_W-1:0] p_queued,
    input logic          [SEQ_W-1:0] p_sent,

    // NP queue and source
    input logic                 np_full,
    input logic                 np_empty,
    input logic                 np_take,
    input logic                 np_discard,
    input logic                 tlp_valid,
    input logic                 tlp_ready,
    input logic                 tlp_sop,
    input logic                 tlp_eop,
    input logic [    HDR_W-1:0] tlp_hdr,
    input logic [DCREDIT_W-1:0] tlp_dcredits,
    input logic [    SEQ_W-1:0] head_p_count,
    input logic                 tlp_p_clear,
    input logic                 tlp_ro
);

  localparam int DEPTH = OB_NP_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int BYTES_W = 14;
  localparam int GHOST_W = 64;

  logic link_gone;

  assign link_gone = !link_up || link_drop;

  // P TLPs queued and started, as counts that never wrap
  // Each follows its modular count by the step it took since the cycle before. p_queued steps
  // back at a link drop, by the P TLPs discarded there. An MRd may wait for NPH credits while
  // any number of P TLPs start, so we keep 64 bits, which one TLP a cycle cannot wrap.
  logic [  SEQ_W-1:0] p_queued_before;
  logic [  SEQ_W-1:0] p_sent_before;
  logic [GHOST_W-1:0] ghost_queued_before;
  logic [GHOST_W-1:0] ghost_sent_before;
  logic [GHOST_W-1:0] ghost_queued;
  logic [GHOST_W-1:0] ghost_sent;
  logic [GHOST_W-1:0] p_waiting;

  assign ghost_queued = ghost_queued_before + GHOST_W'($signed(SEQ_W'(p_queued - p_queued_before)));
  assign ghost_sent = ghost_sent_before + GHOST_W'(SEQ_W'(p_sent - p_sent_before));
  assign p_waiting = ghost_queued - ghost_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_queued_before <= '0;
      p_sent_before <= '0;
      ghost_queued_before <= '0;
      ghost_sent_before <= '0;
    end else begin
      p_queued_before <= p_queued;
      p_sent_before <= p_sent;
      ghost_queued_before <= ghost_queued;
      ghost_sent_before <= ghost_sent;
    end
  end

  // expected split of the read being issued
  // Rebuilt from the AR fields alone: the bytes still to go, the next MRd's first byte and how
  // far into the region it lies.
  logic [   BYTES_W-1:0] left_bytes;
  logic [   BYTES_W-1:0] done_bytes;
  logic [          11:0] next_offset;
  logic [           4:0] first_in_line;
  logic [CPL_LINE_W-1:0] region_base;
  logic [          15:0] region_requester_id;
  logic                  region_ro;
  logic                  region_ns;
  logic [   BYTES_W-1:0] load_bytes;
  logic [          12:0] size_mask;

  assign size_mask = (13'd1 << load_size) - 1'b1;
  assign load_bytes = (BYTES_W'(load_len) + 1'b1) * (BYTES_W'(1) << load_size)
      - BYTES_W'(load_addr[12:0] & size_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_bytes <= '0;
    end else if (split_load) begin
      left_bytes    <= load_bytes;
      done_bytes    <= '0;
      next_offset   <= load_addr[11:0];
      first_in_line <= load_addr[4:0];
      region_base   <= space_base;
      region_requester_id <= load_requester_id;
      region_ro <= load_ro;
      region_ns <= load_ns;
    end else if (link_gone) begin
      left_bytes <= '0;
    end else if (mrd_valid) begin
      left_bytes  <= left_bytes - BYTES_W'(mrd.bytes);
      done_bytes  <= done_bytes + BYTES_W'(mrd.bytes);
      next_offset <= next_offset + 12'(mrd.bytes);
    end
  end

  // header the MRd must carry
  ptm_req_hdr_t        fields;
  logic         [11:0] mrd_last;
  logic         [11:0] block_mask;
  logic         [ 9:0] want_length;
  logic         [ 3:0] want_first_be;
  logic         [ 3:0] want_last_be;
  logic         [12:0] dw_span;

  assign fields = unpack_req_hdr(mrd_hdr);
  assign mrd_last = mrd.addr + 12'(mrd.bytes) - 1'b1;
  assign block_mask = (12'd128 << split_mrrs) - 1'b1;
  assign dw_span = 13'(mrd.addr[1:0]) + 13'(mrd.bytes) + 13'd3;
  assign want_length = 10'(dw_span >> 2);
  assign want_first_be = (want_length == 10'd1)
      ? ((4'b1111 << mrd.addr[1:0]) & (4'b1111 >> (2'd3 - mrd_last[1:0])))
      : (4'b1111 << mrd.addr[1:0]);
  assign want_last_be = (want_length == 10'd1) ? 4'b0000 : (4'b1111 >> (2'd3 - mrd_last[1:0]));

  // reference NP queue, each MRd with the P TLPs queued before it
  logic [GHOST_W-1:0] ref_p_before[DEPTH];
  logic [  HDR_W-1:0] ref_hdr     [DEPTH];
  logic [  PTR_W-1:0] ref_head;
  logic [  PTR_W-1:0] ref_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_head <= '0;
      ref_tail <= '0;
    end else begin
      if (mrd_valid && !np_full) begin
        ref_p_before[ref_tail] <= ghost_queued;
        ref_hdr[ref_tail] <= mrd_hdr;
        ref_tail <= ref_tail + 1'b1;
      end
      if ((np_take || np_discard) && !np_empty) ref_head <= ref_head + 1'b1;
    end
  end

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // reset, from the edge after one that sampled rst_n low
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n
      |=> !s_axi_arready && !ar_valid && !mrd_valid && !tlp_valid)
  else $error("a ready or valid is high after a reset edge");

  // descriptor handshake
  a_desc_held :
  assert property (ar_valid && !ar_ready && !link_gone |=> ar_valid || link_gone)
  else $error("AR descriptor withdrawn before ar_ready");

  a_desc_stable :
  assert property (ar_valid && !ar_ready && !link_gone |=> $stable(ar) || link_gone)
  else $error("AR descriptor changed before ar_ready");

  a_desc_space :
  assert property (ar_valid && (ar.resp == AXI_OKAY)
      |-> (ar.lines != '0) && (space_avail >= (CPL_LINE_W + 1)'(ar.lines))
      && (ar.base_line == space_base))
  else
    $error("read descriptor of %0d lines with %0d free", $sampled(ar.lines), $sampled(space_avail));

  a_desc_error_lines :
  assert property (ar_valid && (ar.resp != AXI_OKAY) |-> ar.lines == '0)
  else $error("error descriptor reserves lines");

  a_load_with_desc :
  assert property (split_load |-> ar_valid && ar_ready && ((ar.resp == AXI_OKAY) != load_stale)
      && (!split_valid || (mrd_valid && (left_bytes == BYTES_W'(mrd.bytes)))))
  else $error("splitter loaded without a good descriptor or while busy");

  a_stale_discarded :
  assert property (split_load && load_stale |=> split_valid && split_discard)
  else $error("read from before a link drop loaded for issue");

  // MRd registration
  a_mrd_tag :
  assert property (mrd_valid |-> tag_valid && !np_full)
  else $error("MRd registered without a tag or queue room");

  a_mrd_link :
  assert property (mrd_valid |-> !link_gone && !split_discard)
  else $error("MRd registered with the link down or for a discarded read");

  a_mrd_in_region :
  assert property (mrd_valid |-> (mrd.addr == next_offset) && (left_bytes >= BYTES_W'(mrd.bytes))
      && (mrd.bytes != '0))
  else
    $error(
        "MRd at %h of %0d bytes, expected %h with %0d left",
        $sampled(
            mrd.addr
        ),
        $sampled(
            mrd.bytes
        ),
        $sampled(
            next_offset
        ),
        $sampled(
            left_bytes
        )
    );

  a_mrd_line :
  assert property (mrd_valid
      |-> mrd.line == region_base + CPL_LINE_W'((BYTES_W'(first_in_line) + done_bytes) >> 5))
  else $error("MRd line %0d, expected another", $sampled(mrd.line));

  a_mrd_block :
  assert property (mrd_valid |-> ((mrd.addr & ~block_mask) == (mrd_last & ~block_mask))
      && ((BYTES_W'(mrd.bytes) == left_bytes) || ((mrd_last & block_mask) == block_mask)))
  else
    $error(
        "MRd at %h of %0d bytes crosses or stops short of an MRRS boundary",
        $sampled(
            mrd.addr
        ),
        $sampled(
            mrd.bytes
        )
    );

  a_split_ends :
  assert property (split_valid && !split_discard |-> left_bytes != '0)
  else $error("splitter busy after every byte of the read was issued");

  a_mrd_header :
  assert property (mrd_valid |-> (fields.fmt[1] == 1'b0) && (fields.tlp_type == TYPE_MEM)
      && (fields.tc == '0) && !fields.ep && (fields.tag == 8'(tag))
      && (fields.requester_id == region_requester_id) && (fields.ro == region_ro)
      && (fields.ns == region_ns)
      && (fields.length == want_length) && (fields.first_be == want_first_be)
      && (fields.last_be == want_last_be) && (fields.address[11:2] == mrd.addr[11:2]))
  else
    $error(
        "MRd header %h does not match %h of %0d bytes",
        $sampled(
            mrd_hdr
        ),
        $sampled(
            mrd.addr
        ),
        $sampled(
            mrd.bytes
        )
    );


  // NP queue
  a_no_push_full :
  assert property (mrd_valid |-> !np_full)
  else $error("NP queue pushed while full");

  a_no_pop_empty :
  assert property (np_take || np_discard |-> !np_empty)
  else $error("NP queue popped while empty");

  a_discard_only_down :
  assert property (np_discard |-> !np_take)
  else $error("NP entry both sent and discarded");

  // NP source
  a_np_order :
  assert property (tlp_valid |-> (tlp_hdr == ref_hdr[ref_head])
      && (head_p_count == SEQ_W'(ref_p_before[ref_head])))
  else $error("NP head is not the oldest queued MRd");

  // PCIe ordering: an MRd starts only after every P TLP queued before it has started, and it is
  // offered as clear as soon as they have, however long it waited
  a_np_after_p :
  assert property (tlp_valid && tlp_ready |-> $signed(ghost_sent - ref_p_before[ref_head]) >= 0)
  else $error("MRd started before a P TLP queued ahead of it");

  // The compare at the push is exact only while fewer than half the sequence space of P TLPs wait.
  a_p_waiting :
  assert property (p_waiting < GHOST_W'(2 ** (SEQ_W - 1)))
  else $error("%0d P TLPs queued and not started", $sampled(p_waiting));

  a_np_clear :
  assert property (tlp_valid |-> tlp_p_clear == ($signed(ghost_sent - ref_p_before[ref_head]) >= 0))
  else $error("MRd offered with p_clear %0d against the P TLPs started", $sampled(tlp_p_clear));

  a_np_beat :
  assert property (tlp_valid |-> tlp_sop && tlp_eop && (tlp_dcredits == '0)
      && (tlp_ro == tlp_hdr[H_RO_BIT]))
  else $error("NP source shows a beat other than one header-only TLP");

  a_np_held :
  assert property (tlp_valid && !tlp_ready && !link_gone |=> tlp_valid || link_gone)
  else $error("NP valid withdrawn before ready");

  a_np_stable :
  assert property (tlp_valid && !tlp_ready && !link_gone |=> $stable(tlp_hdr) || link_gone)
  else $error("NP header changed before ready");

  a_np_link :
  assert property (link_gone |-> !tlp_valid)
  else $error("NP valid with the link down");

  c_split_many :
  cover property (mrd_valid && (left_bytes > BYTES_W'(mrd.bytes)) ##1 mrd_valid);

  c_discard :
  cover property (np_discard);

  c_stale_read :
  cover property (split_load && load_stale);

  c_ar_back_to_back :
  cover property (s_axi_arvalid && s_axi_arready ##1 s_axi_arvalid && s_axi_arready);
`endif

endmodule

bind ptm_axb_ob_read ptm_axb_ob_read_checker u_ob_read_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_up          (cfg.link_up),
    .link_drop        (cfg.link_drop),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .ar_valid         (rdreq.ar_valid),
    .ar_ready         (rdreq.ar_ready),
    .ar               (rdreq.ar),
    .space_avail      (rdreq.space_avail),
    .space_base       (rdreq.space_base),
    .split_load       (split_load),
    .load_stale       (check_stale_read),
    .load_addr        (check_entry.addr[12:0]),
    .load_requester_id(check_entry.requester_id),
    .load_ro          (check_entry.ro),
    .load_ns          (check_entry.ns),
    .load_len         (check_entry.len),
    .load_size        (check_entry.size),
    .split_mrrs       (split_mrrs),
    .split_valid      (split_valid),
    .split_discard    (split_discard),
    .tag_valid        (rdreq.tag_valid),
    .tag              (rdreq.tag),
    .mrd_valid        (rdreq.mrd_valid),
    .mrd              (rdreq.mrd),
    .mrd_hdr          (mrd_hdr),
    .p_queued         (order.p_queued),
    .p_sent           (order.p_sent),
    .np_full          (np_full),
    .np_empty         (np_empty),
    .np_take          (np_take),
    .np_discard       (np_discard),
    .tlp_valid        (tlp.valid),
    .tlp_ready        (tlp.ready),
    .tlp_sop          (tlp.sop),
    .tlp_eop          (tlp.eop),
    .tlp_hdr          (tlp.hdr),
    .tlp_dcredits     (tlp.dcredits),
    .head_p_count     (np_p_count),
    .tlp_p_clear      (tlp.p_clear),
    .tlp_ro           (tlp.ro)
);
