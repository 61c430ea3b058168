// Proof harness for the AR descriptors that outbound reads hand to completion receive
module ptm_axb_ar_lines_formal
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 2
) (
    input logic clk,

    // AXI AR, with the master's handshake rule assumed below
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,

    // registers, link and completion receive, all free
    input logic                            tl_link_up,
    input logic                            enable,
    input logic           [          15:0] requester_id,
    input logic           [           1:0] mrrs,
    input ptm_ob_window_t                  ob_window   [WINDOWS],
    input logic           [     SEQ_W-1:0] p_queued,
    input logic           [     SEQ_W-1:0] p_sent,
    input logic                            np_ready,
    input logic           [CPL_LINE_W-1:0] space_base,
    input logic           [  CPL_LINE_W:0] space_avail,
    input logic                            ar_ready,
    input logic                            tag_valid,
    input logic           [     TAG_W-1:0] tag
);

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // environment
  logic link_up;
  logic link_drop;

  always_ff @(posedge clk) begin
    if (init) begin
      link_up   <= 1'b0;
      link_drop <= 1'b0;
    end else begin
      link_up   <= tl_link_up;
      link_drop <= link_up && !tl_link_up;
    end
  end

  // An AR stays valid and unchanged until it is taken (AXI).
  logic                  arready;
  logic                  ar_wait;
  logic [  AXI_ID_W-1:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [           7:0] arlen_q;
  logic [           2:0] arsize_q;
  logic [           1:0] arburst_q;

  always_ff @(posedge clk) begin
    ar_wait   <= !init && arvalid && !arready;
    arid_q    <= arid;
    araddr_q  <= araddr;
    arlen_q   <= arlen;
    arsize_q  <= arsize;
    arburst_q <= arburst;
  end

  always_comb begin
    if (ar_wait) begin
      assume (arvalid && arid == arid_q && araddr == araddr_q && arlen == arlen_q
              && arsize == arsize_q && arburst == arburst_q);
    end
  end

  // completion receive never counts more free lines than the buffer has
  always_comb assume (space_avail <= (CPL_LINE_W + 1)'(CPL_LINES));

  ptm_axb_cfg_if cfg ();
  ptm_axb_event_if events ();
  ptm_axb_order_if order ();
  ptm_axb_rdreq_if rdreq ();
  ptm_axb_tlp_if tlp_np ();

  always_comb begin
    cfg.enable = enable;
    cfg.link_up = link_up;
    cfg.link_drop = link_drop;
    cfg.link_rise = 1'b0;
    cfg.requester_id = requester_id;
    cfg.mrrs = mrrs;
    cfg.ob_window = ob_window;

    // not read by outbound reads
    cfg.mps = SIZE_128;
    cfg.rcb = 1'b0;
    cfg.cpl_timeout = '0;
    cfg.cpl_timeout_write = 1'b0;
    for (int w = 0; w < WINDOWS; w++) cfg.ib_window[w] = '0;
    order.posted_done = '0;
    rdreq.np_sent = 1'b0;
    rdreq.np_sent_tag = '0;
    tlp_np.withdrawn = '0;

    order.p_queued = p_queued;
    order.p_sent = p_sent;
    rdreq.space_base = space_base;
    rdreq.space_avail = space_avail;
    rdreq.ar_ready = ar_ready;
    rdreq.tag_valid = tag_valid;
    rdreq.tag = tag;
    tlp_np.ready = np_ready;
  end

  // unit
  ptm_axb_ob_read #(
      .AXI_ID_W(AXI_ID_W)
  ) u_ob_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (1'b0),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .cfg          (cfg.unit),
      .ev           (events.unit),
      .order        (order.reader),
      .rdreq        (rdreq.ob_read),
      .tlp          (tlp_np.src)
  );

  // reference burst lines
  localparam int ADDR_W = 14;

  logic [ADDR_W-1:0] first_byte;
  logic [ADDR_W-1:0] last_byte;
  logic [ADDR_W-1:0] size_bytes;
  logic [ADDR_W-6:0] burst_lines;
  logic              handover;

  assign size_bytes = ADDR_W'(1) << rdreq.ar.size;
  assign first_byte = ADDR_W'(rdreq.ar.addr);
  assign last_byte = (first_byte & ~(size_bytes - 1'b1))
      + ((ADDR_W'(rdreq.ar.len) + 1'b1) << rdreq.ar.size) - 1'b1;
  assign burst_lines = last_byte[ADDR_W-1:5] - first_byte[ADDR_W-1:5] + 1'b1;
  assign handover = rdreq.ar_valid && rdreq.ar_ready;

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && handover) begin
      // a region starts at space_base
      assert (rdreq.ar.base_line == space_base);

      // a good burst takes its lines from the free ones, an erroneous one none
      if (rdreq.ar.resp == AXI_OKAY) begin
        assert (rdreq.ar.size <= AXI_SIZE_LINE);
        assert ((ADDR_W - 5)'(rdreq.ar.lines) == burst_lines);
        assert (rdreq.ar.lines != '0 && (CPL_LINE_W + 1)'(rdreq.ar.lines) <= space_avail);
      end else begin
        assert (rdreq.ar.lines == '0);
      end
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a burst of 255 lines, the most one region holds
      cover (handover && rdreq.ar.resp == AXI_OKAY && rdreq.ar.lines == 8'd255);
      // a good burst that takes every free line
      cover (handover && rdreq.ar.resp == AXI_OKAY
             && (CPL_LINE_W + 1)'(rdreq.ar.lines) == space_avail);
      // a narrow burst whose beats share lines
      cover (handover && rdreq.ar.resp == AXI_OKAY && rdreq.ar.size == 3'd2
             && rdreq.ar.lines == 8'd2 && rdreq.ar.len == 8'd15);
    end
  end

endmodule
