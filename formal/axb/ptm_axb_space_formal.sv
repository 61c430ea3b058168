// Proof harness for completion buffer space: completion receive with free AR descriptors
module ptm_axb_space_formal
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 2
) (
    input logic clk,

    // descriptors from outbound reads, held to their proved form below
    input logic          ar_valid,
    input ptm_ar_desc_t  ar,
    input logic          mrd_valid,
    input ptm_mrd_desc_t mrd,
    input logic          rready,

    // registers, link and the other units, all free
    input logic                     tl_link_up,
    input logic [             15:0] requester_id,
    input logic [CPL_TIMEOUT_W-1:0] cpl_timeout,
    input logic                     cpl_timeout_write,
    input logic [        SEQ_W-1:0] posted_done,
    input logic                     np_sent,
    input logic [        TAG_W-1:0] np_sent_tag,
    input logic                     cpl_valid,
    input logic                     cpl_sop,
    input logic                     cpl_eop,
    input logic [        HDR_W-1:0] cpl_hdr,
    input logic [        SEQ_W-1:0] cpl_posted_seq,
    input logic                     cpl_length_ok,
    input logic [   CPL_LINE_W-1:0] watch_choice
);

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // environment

  // link_up and its drop pulse registered from tl_link_up as the control unit does
  logic link_up;
  logic link_drop;
  logic link_rise;

  always_ff @(posedge clk) begin
    if (init) begin
      link_up   <= 1'b0;
      link_drop <= 1'b0;
      link_rise <= 1'b0;
    end else begin
      link_up   <= tl_link_up;
      link_drop <= link_up && !tl_link_up;
      link_rise <= !link_up && tl_link_up;
    end
  end

  // Outbound reads hand over a descriptor at space_base, and a good one covers the lines from
  // the burst's first byte to its last within the free lines. An erroneous one reserves none.
  // The AR lines proof shows this of every descriptor.
  localparam int ADDR_W = 14;

  logic [ADDR_W-1:0] first_byte;
  logic [ADDR_W-1:0] last_byte;
  logic [ADDR_W-1:0] size_bytes;
  logic [ADDR_W-6:0] burst_lines;

  assign size_bytes = ADDR_W'(1) << ar.size;
  assign first_byte = ADDR_W'(ar.addr);
  assign last_byte = (first_byte & ~(size_bytes - 1'b1)) + ((ADDR_W'(ar.len) + 1'b1) << ar.size)
      - 1'b1;
  assign burst_lines = last_byte[ADDR_W-1:5] - first_byte[ADDR_W-1:5] + 1'b1;

  always_comb begin
    if (rst_n && ar_valid) begin
      assume (ar.base_line == rdreq.space_base);
      if (ar.resp == AXI_OKAY) begin
        assume (ar.size <= AXI_SIZE_LINE && (ADDR_W - 5)'(ar.lines) == burst_lines);
        assume (ar.lines != '0 && (CPL_LINE_W + 1)'(ar.lines) <= rdreq.space_avail);
      end else begin
        assume (ar.lines == '0);
      end
    end
  end

  // The period register and its write strobe are set at the same edge.
  logic [CPL_TIMEOUT_W-1:0] timeout_q;

  always_ff @(posedge clk) timeout_q <= cpl_timeout;
  always_comb if (rst_n && cpl_timeout != timeout_q) assume (cpl_timeout_write);

  ptm_axb_cfg_if cfg ();
  ptm_axb_event_if ev_cpl_rx ();
  ptm_axb_status_if status ();
  ptm_axb_order_if order ();
  ptm_axb_rdreq_if rdreq ();
  ptm_axb_rxc_if rxc ();

  always_comb begin
    cfg.link_up = link_up;
    cfg.link_drop = link_drop;
    cfg.link_rise = link_rise;
    cfg.requester_id = requester_id;
    cfg.cpl_timeout = cpl_timeout;
    cfg.cpl_timeout_write = cpl_timeout_write;

    // not read by completion receive
    cfg.enable = 1'b0;
    cfg.mps = SIZE_128;
    cfg.mrrs = SIZE_128;
    cfg.rcb = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      cfg.ob_window[w] = '0;
      cfg.ib_window[w] = '0;
    end
    order.p_queued = '0;
    order.p_sent = '0;

    // Completion payload is held at 0, because no property reads the buffer contents.
    rxc.data = '0;

    order.posted_done = posted_done;
    rdreq.ar_valid = ar_valid;
    rdreq.ar = ar;
    rdreq.mrd_valid = mrd_valid;
    rdreq.mrd = mrd;
    rdreq.np_sent = np_sent;
    rdreq.np_sent_tag = np_sent_tag;
    rxc.valid = cpl_valid;
    rxc.sop = cpl_sop;
    rxc.eop = cpl_eop;
    rxc.hdr = cpl_hdr;
    rxc.posted_seq = cpl_posted_seq;
    rxc.length_ok = cpl_length_ok;
  end

  // units
  logic [AXI_ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;

  ptm_axb_cpl_rx #(
      .AXI_ID_W(AXI_ID_W)
  ) u_cpl_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axi_rid   (rid),
      .s_axi_rdata (rdata),
      .s_axi_rresp (rresp),
      .s_axi_rlast (rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .cfg         (cfg.unit),
      .ev          (ev_cpl_rx.unit),
      .status      (status.cpl_rx),
      .order       (order.reader),
      .rdreq       (rdreq.cpl_rx),
      .rxc         (rxc.cpl_rx)
  );

  // reference reservations

  // Lines are reserved from space_base in AR order and freed in the same order from free_ptr.
  // We follow one line, picked once, which stands for every line.
  localparam int BURSTS = 32;
  localparam int BURST_W = $clog2(BURSTS);

  logic                  reserve;
  logic                  line_free;
  logic                  burst_end;
  logic [CPL_LINE_W-1:0] watch_line;
  logic                  watch_reserved;
  logic                  watch_in_region;
  logic                  watch_freed;
  logic [CPL_LINE_W-1:0] free_ptr;
  logic [CPL_LINE_W-1:0] free_next;
  logic [CPL_LINE_W-1:0] region_end      [BURSTS];
  logic [   BURST_W-1:0] burst_in;
  logic [   BURST_W-1:0] burst_out;

  assign reserve = rdreq.ar_valid && rdreq.ar_ready;
  assign line_free = u_cpl_rx.line_free;
  assign burst_end = rvalid && rready && rlast;
  assign free_next = free_ptr + CPL_LINE_W'(line_free);
  assign watch_in_region = reserve && CPL_LINE_W'(watch_line - rdreq.space_base) < rdreq.ar.lines;
  assign watch_freed = line_free && free_ptr == watch_line;

  always_ff @(posedge clk) begin
    if (init) begin
      watch_line <= watch_choice;
      watch_reserved <= 1'b0;
      free_ptr <= '0;
      burst_in <= '0;
      burst_out <= '0;
    end else begin
      if (watch_in_region) watch_reserved <= 1'b1;
      else if (watch_freed) watch_reserved <= 1'b0;
      free_ptr <= free_next;
      if (reserve) begin
        region_end[burst_in] <= rdreq.space_base + CPL_LINE_W'(rdreq.ar.lines);
        burst_in <= burst_in + 1'b1;
      end
      if (burst_end) burst_out <= burst_out + 1'b1;
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a region never covers a reserved line
      if (watch_in_region) assert (!watch_reserved);

      // every line freed exactly once, each burst freeing its own region by its last beat
      if (watch_freed) assert (watch_reserved);
      if (burst_end) assert (burst_in != burst_out && free_next == region_end[burst_out]);
    end
  end

  // reachability
  logic watch_was_freed;

  always_ff @(posedge clk) begin
    if (init) watch_was_freed <= 1'b0;
    else if (watch_freed) watch_was_freed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a region that wraps past the top of the buffer
      cover (reserve && int'(rdreq.space_base) + int'(rdreq.ar.lines) > CPL_LINES + 1);
      // a freed line reserved again
      cover (watch_in_region && watch_was_freed);
      // a burst returned with its lines freed
      cover (burst_end && line_free && rresp == AXI_OKAY);
    end
  end

endmodule
