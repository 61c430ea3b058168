// Outbound reads. We decode each AR against the outbound windows as it is accepted, then work out
// its byte range, buffer lines and error response one stage later. A read's descriptor goes to
// completion receive once its lines are free, and at the same edge the splitter takes the read and
// issues one MRd per cycle at every MRRS-aligned boundary, each with a tag and its line in the
// completion buffer. The MRd headers wait in the NP queue with the P count of their queueing cycle,
// and each entry notes when every P TLP queued before it has started.
module ptm_axb_ob_read
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    ptm_axb_cfg_if.unit      cfg,
    ptm_axb_event_if.unit    ev,
    ptm_axb_order_if.reader  order,
    ptm_axb_rdreq_if.ob_read rdreq,
    ptm_axb_tlp_if.src       tlp
);

  ptm_ar_desc_t ar_desc;

  localparam int SPAN_W = 13;
  localparam int SUM_W = SPAN_W + 1;
  localparam int LINES_W = 9;
  localparam int DESC_LINES_W = $bits(ar_desc.lines);
  localparam int MAX_DESC_LINES = (1 << DESC_LINES_W) - 1;
  localparam int BLOCKS_W = 7;
  localparam int OFFSET_W = PAGE_LSB;
  localparam int LINE_LSB = $clog2(LINE_BYTES);
  localparam logic [2:0] MAX_SIZE = 3'($clog2(LINE_BYTES));
  localparam int ID_LOW_W = $bits(ar_desc.id_low);

  if (AXI_ID_W > ID_LOW_W) begin : g_id_check
    $error("AXI_ID_W is wider than the AR descriptor's ID field");
  end

  typedef logic [AXI_ADDR_W-1:PAGE_LSB] axi_page_t;
  typedef logic [PCIE_ADDR_W-1:PAGE_LSB] pcie_page_t;

  // one accepted AR with its window decoded and its config sampled
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            mrrs;
    logic [15:0]           requester_id;
    logic                  refused;
    logic                  burst_error;
    logic                  hit;
    logic                  ro;
    logic                  ns;
    axi_page_t             offset_mask;
    pcie_page_t            pcie_page;
  } ar_entry_t;

  // ------------------------------------------------------------------------------------------
  // window decode at the AR handshake

  ar_entry_t               accept_entry;
  logic      [WINDOWS-1:0] window_hit;
  logic      [  WIN_W-1:0] window_index;
  logic                    ar_take;

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      window_hit[w] = cfg.ob_window[w].enable
          && (((s_axi_araddr[AXI_ADDR_W-1:PAGE_LSB] ^ cfg.ob_window[w].axi_base)
               & ~cfg.ob_window[w].offset_mask) == '0);
    end
  end

  always_comb begin
    window_index = '0;
    for (int w = WINDOWS - 1; w >= 0; w--) begin
      if (window_hit[w]) window_index = WIN_W'(w);
    end
  end

  axi_page_t kept_page;

  assign kept_page = s_axi_araddr[AXI_ADDR_W-1:PAGE_LSB] & cfg.ob_window[window_index].offset_mask;

  always_comb begin
    accept_entry.id = s_axi_arid;
    accept_entry.addr = s_axi_araddr;
    accept_entry.len = s_axi_arlen;
    accept_entry.size = s_axi_arsize;
    accept_entry.mrrs = (cfg.mrrs > SIZE_512) ? SIZE_512 : cfg.mrrs;
    accept_entry.requester_id = cfg.requester_id;
    accept_entry.refused = !cfg.enable || !cfg.link_up;
    accept_entry.burst_error = (s_axi_arburst != AXI_BURST_INCR) || (s_axi_arsize > MAX_SIZE);
    accept_entry.hit = (window_hit != '0);
    accept_entry.ro = cfg.ob_window[window_index].ro;
    accept_entry.ns = cfg.ob_window[window_index].ns;
    accept_entry.offset_mask = cfg.ob_window[window_index].offset_mask;
    accept_entry.pcie_page = (cfg.ob_window[window_index].pcie_base
                          & ~pcie_page_t'(cfg.ob_window[window_index].offset_mask))
        | pcie_page_t'(kept_page);
  end

  // ------------------------------------------------------------------------------------------
  // AR skid and check stage

  ar_entry_t skid_entry;
  ar_entry_t check_entry;
  logic      skid_valid;
  logic      check_valid;
  logic      check_free;
  logic      desc_push;
  logic      ready_q;

  assign s_axi_arready = ready_q;
  assign ar_take = s_axi_arvalid && ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
      check_valid    <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      skid_valid <= (skid_valid || ar_take) && !check_free;
      check_valid    <= !check_free || skid_valid || ar_take;
      ready_q    <= !((skid_valid || ar_take) && !check_free);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take && !check_free) skid_entry <= accept_entry;
    if (check_free) check_entry <= skid_valid ? skid_entry : accept_entry;
  end

  // A read still waiting here at a link drop never issues an MRd. One taken at the edge that
  // saw the link down is refused, and an older one is answered SLVERR with its MRds counted as
  // discarded, which is what it would have got had it been split before the drop.
  logic skid_fresh;
  logic check_fresh;
  logic skid_late;
  logic skid_stale;
  logic check_late;
  logic check_stale;
  logic skid_late_now;
  logic skid_stale_now;
  logic check_late_now;
  logic check_stale_now;

  assign skid_late_now   = skid_late || (cfg.link_drop && skid_fresh);
  assign skid_stale_now  = skid_stale || (cfg.link_drop && skid_valid && !skid_fresh);
  assign check_late_now  = check_late || (cfg.link_drop && check_fresh);
  assign check_stale_now = check_stale || (cfg.link_drop && check_valid && !check_fresh);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_fresh  <= 1'b0;
      check_fresh <= 1'b0;
      skid_late   <= 1'b0;
      skid_stale  <= 1'b0;
      check_late  <= 1'b0;
      check_stale <= 1'b0;
    end else begin
      skid_fresh  <= ar_take && !check_free;
      check_fresh <= ar_take && check_free && !skid_valid;

      if (ar_take && !check_free) begin
        skid_late  <= 1'b0;
        skid_stale <= 1'b0;
      end else begin
        skid_late  <= skid_late_now;
        skid_stale <= skid_stale_now;
      end

      if (check_free) begin
        check_late  <= skid_valid && skid_late_now;
        check_stale <= skid_valid && skid_stale_now;
      end else begin
        check_late  <= check_late_now;
        check_stale <= check_stale_now;
      end
    end
  end

  // byte range and lines
  logic      [  SPAN_W-1:0] size_mask;
  logic      [  SPAN_W-1:0] span_last;
  logic      [  SPAN_W-1:0] aligned_low;
  logic      [   SUM_W-1:0] last_sum;
  logic      [ LINES_W-1:0] lines_less_one;
  logic      [ LINES_W-1:0] lines;
  logic      [   SUM_W-1:7] first_low;
  logic      [   SUM_W-1:7] last_low;
  axi_page_t                last_page;
  logic                     last_in_window;
  logic      [BLOCKS_W-1:0] blocks_less_one;
  logic                     too_many_lines;

  assign size_mask = (SPAN_W'(1) << check_entry.size) - 1'b1;
  assign span_last = (SPAN_W'(check_entry.len) << check_entry.size) | size_mask;
  assign aligned_low = check_entry.addr[SPAN_W-1:0] & ~size_mask;
  assign last_sum = SUM_W'(aligned_low) + SUM_W'(span_last);
  assign lines_less_one = LINES_W'((SUM_W'(aligned_low[LINE_LSB-1:0]) + SUM_W'(span_last))
                                   >> LINE_LSB);
  assign lines = lines_less_one + 1'b1;
  assign too_many_lines = (lines > LINES_W'(MAX_DESC_LINES));

  assign last_page = {
    check_entry.addr[AXI_ADDR_W-1:SPAN_W] + (AXI_ADDR_W - SPAN_W)'(last_sum[SPAN_W]),
    last_sum[PAGE_LSB]
  };
  assign last_in_window = (((last_page ^ check_entry.addr[AXI_ADDR_W-1:PAGE_LSB])
                            & ~check_entry.offset_mask) == '0);

  // MRds after the first, from the MRRS blocks the range touches
  assign first_low = check_entry.addr[SUM_W-1:7];
  assign last_low = {check_entry.addr[SPAN_W] ^ last_sum[SPAN_W], last_sum[SPAN_W-1:7]};

  // Each difference keeps its own width, so that it wraps at the top of the 14-bit window.
  logic [ SUM_W-8:0] blocks_128;
  logic [ SUM_W-9:0] blocks_256;
  logic [SUM_W-10:0] blocks_512;

  assign blocks_128 = last_low[SUM_W-1:7] - first_low[SUM_W-1:7];
  assign blocks_256 = last_low[SUM_W-1:8] - first_low[SUM_W-1:8];
  assign blocks_512 = last_low[SUM_W-1:9] - first_low[SUM_W-1:9];

  always_comb begin
    case (check_entry.mrrs)
      SIZE_128: blocks_less_one = BLOCKS_W'(blocks_128);
      SIZE_256: blocks_less_one = BLOCKS_W'(blocks_256);
      default:  blocks_less_one = BLOCKS_W'(blocks_512);
    endcase
  end

  // checks in precedence
  logic       check_refused;
  logic       check_burst_error;
  logic       check_decode_error;
  logic       check_stale_read;
  logic       check_error;
  logic [1:0] check_resp;
  logic       space_ok;
  logic       split_free;
  logic       link_gone;

  assign link_gone = !cfg.link_up || cfg.link_drop;
  assign check_refused = check_entry.refused || check_late_now;
  assign check_burst_error = !check_refused && (check_entry.burst_error || too_many_lines);
  assign check_decode_error = !check_refused && !check_burst_error
      && (!check_entry.hit || !last_in_window);
  assign check_stale_read = check_stale_now && !check_refused && !check_burst_error
      && !check_decode_error;
  assign check_error = check_refused || check_burst_error || check_decode_error || check_stale_read;
  assign check_resp = check_decode_error ? AXI_DECERR : (check_error ? AXI_SLVERR : AXI_OKAY);
  assign space_ok = (rdreq.space_avail > (CPL_LINE_W + 1)'(lines_less_one));

  // descriptor
  // A stale read reserves no lines, and passes through the splitter only to count its MRds.
  assign rdreq.ar_valid = check_valid && ((check_error && !check_stale_read)
      || (split_free && (check_stale_read || space_ok)));
  assign desc_push = rdreq.ar_valid && rdreq.ar_ready;
  assign check_free = !check_valid || desc_push;

  always_comb begin
    ar_desc.id_low = ID_LOW_W'(check_entry.id);
    ar_desc.addr = check_entry.addr[OFFSET_W-1:0];
    ar_desc.len = check_entry.len;
    ar_desc.size = check_entry.size;
    ar_desc.resp = check_resp;
    ar_desc.base_line = rdreq.space_base;
    ar_desc.lines = check_error ? '0 : DESC_LINES_W'(lines);
  end

  assign rdreq.ar = ar_desc;

  // ------------------------------------------------------------------------------------------
  // splitter

  logic                   split_valid;
  logic [PCIE_ADDR_W-1:0] split_addr;
  logic [   OFFSET_W-1:0] split_last_offset;
  logic [   BLOCKS_W-1:0] split_left;
  logic [            1:0] split_mrrs;
  logic [           15:0] split_requester_id;
  logic                   split_ro;
  logic                   split_ns;
  logic [ CPL_LINE_W-1:0] split_line_base;
  logic                   split_load;
  logic                   split_last;
  logic                   split_discard;
  logic                   split_drop;
  logic                   np_discard;
  logic                   issue;
  logic                   flush_mode;
  logic                   np_full;

  assign split_load = desc_push && (!check_error || check_stale_read);
  assign split_last = (split_left == '0);
  assign issue = split_valid && !split_discard && rdreq.tag_valid && !np_full && !flush_mode;
  assign split_free = !split_valid || (issue && split_last);

  // A read being split when the link drops, or a stale one, forms the rest of its MRds without
  // issuing them, one a cycle once the NP queue has drained, so that each counts as discarded.
  assign split_drop = split_discard && !np_discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_valid   <= 1'b0;
      split_left    <= '0;
      split_discard <= 1'b0;
    end else if (split_load) begin
      split_valid   <= 1'b1;
      split_left    <= blocks_less_one;
      split_discard <= check_stale_read;
    end else if (split_drop) begin
      split_valid   <= !split_last;
      split_left    <= split_left - 1'b1;
      split_discard <= !split_last;
    end else if (split_valid && link_gone) begin
      split_discard <= 1'b1;
    end else if (issue) begin
      split_valid <= !split_last;
      split_left  <= split_left - 1'b1;
    end
  end

  logic [PCIE_ADDR_W-1:0] next_addr;
  logic [   OFFSET_W-1:0] block_mask;

  always_ff @(posedge clk) begin
    if (split_load) begin
      split_addr <= {check_entry.pcie_page, check_entry.addr[OFFSET_W-1:0]};
      split_last_offset <= last_sum[OFFSET_W-1:0];
      split_mrrs <= check_entry.mrrs;
      split_requester_id <= check_entry.requester_id;
      split_ro <= check_entry.ro;
      split_ns <= check_entry.ns;
      split_line_base <= rdreq.space_base
          - {check_entry.pcie_page[PAGE_LSB], check_entry.addr[OFFSET_W-1:LINE_LSB]};
    end else if (issue) begin
      split_addr <= next_addr;
    end
  end

  // one MRd
  logic         [    OFFSET_W-1:0] end_offset;
  logic         [    OFFSET_W-1:0] start_offset;
  logic                            single_dw;
  logic         [       LEN_W-1:0] mrd_length;
  logic         [BYTE_COUNT_W-1:0] mrd_bytes;
  logic         [             3:0] first_be;
  logic         [             3:0] last_be;
  ptm_req_hdr_t                    mrd_fields;
  logic         [       HDR_W-1:0] mrd_hdr;

  assign block_mask = OFFSET_W'((13'd128 << split_mrrs) - 13'd1);
  assign start_offset = split_addr[OFFSET_W-1:0];
  assign end_offset = split_last ? split_last_offset : (start_offset | block_mask);
  assign next_addr = (split_addr | PCIE_ADDR_W'(block_mask)) + 1'b1;
  assign single_dw = (end_offset[OFFSET_W-1:2] == start_offset[OFFSET_W-1:2]);
  assign mrd_length = LEN_W'(end_offset[OFFSET_W-1:2] - start_offset[OFFSET_W-1:2]) + 1'b1;
  assign mrd_bytes = BYTE_COUNT_W'(end_offset - start_offset) + 1'b1;

  always_comb begin
    first_be = 4'b1111 << start_offset[1:0];
    last_be  = 4'b1111 >> ~end_offset[1:0];
    if (single_dw) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
  end

  always_comb begin
    mrd_fields = '0;
    mrd_fields.fmt = FMT_3DW;
    mrd_fields.tlp_type = TYPE_MEM;
    mrd_fields.ro = split_ro;
    mrd_fields.ns = split_ns;
    mrd_fields.length = mrd_length;
    mrd_fields.requester_id = split_requester_id;
    mrd_fields.tag = 8'(rdreq.tag);
    mrd_fields.last_be = last_be;
    mrd_fields.first_be = first_be;
    mrd_fields.address = split_addr;
  end

  assign mrd_hdr = pack_req_hdr(mrd_fields);

  // registration with completion receive
  assign rdreq.mrd_valid = issue;
  assign rdreq.mrd.line = split_line_base + split_addr[PAGE_LSB:LINE_LSB];
  assign rdreq.mrd.addr = start_offset;
  assign rdreq.mrd.bytes = mrd_bytes;

  // ------------------------------------------------------------------------------------------
  // NP queue

  logic [            HDR_W-1:0] np_head;
  logic                         np_empty;
  logic [$clog2(OB_NP_DEPTH):0] np_level;
  logic [            SEQ_W-1:0] np_p_count;
  logic                         np_p_clear;
  logic                         np_take;
  logic                         draining;

  // After a link drop we pop the queue one entry a cycle, so that each discard is counted, and
  // hold new MRds back until it is empty, so that no stale tag goes out after the link returns.
  assign flush_mode = draining || link_gone;
  assign np_take = tlp.valid && tlp.ready;
  assign np_discard = !np_empty && flush_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else begin
      draining <= flush_mode && (np_level > ($clog2(OB_NP_DEPTH) + 1)'(1));
    end
  end

  ptm_axb_wait_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(OB_NP_DEPTH)
  ) u_np_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .count      (order.p_sent),
      .push       (issue),
      .push_data  (mrd_hdr),
      .push_seq   (order.p_queued),
      .pop        (np_take || np_discard),
      .pop_data   (np_head),
      .pop_seq    (np_p_count),
      .pop_reached(np_p_clear),
      .empty      (np_empty),
      .full       (np_full),
      .level      (np_level)
  );

  // NP source
  assign tlp.valid = !np_empty && !flush_mode;
  assign tlp.sop = 1'b1;
  assign tlp.eop = 1'b1;
  assign tlp.hdr = np_head;
  assign tlp.data = '0;
  assign tlp.dcredits = '0;
  assign tlp.p_clear = np_p_clear;
  assign tlp.ro = np_head[H_RO_BIT];

  // ------------------------------------------------------------------------------------------
  // events

  logic [CNT_NUM-1:0] count_q;
  logic [ERR_NUM-1:0] error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      error_q <= '0;
    end else begin
      count_q <= '0;
      error_q <= '0;
      count_q[CNT_REFUSED] <= desc_push && check_refused;
      count_q[CNT_S_AXI_ERR] <= desc_push && (check_burst_error || check_decode_error);
      count_q[CNT_TX_DISCARD] <= np_discard || split_drop;
      error_q[ERR_REFUSED] <= desc_push && check_refused;
      error_q[ERR_S_BURST] <= desc_push && check_burst_error;
      error_q[ERR_S_DECODE] <= desc_push && check_decode_error;
      error_q[ERR_LINK_DOWN] <= np_discard || split_drop;
    end
  end

  assign ev.count = count_q;
  assign ev.error = error_q;
  assign ev.log_valid = 1'b0;
  assign ev.log_class = '0;
  assign ev.log_hdr = '0;

endmodule
