// Two bridges back to back through a link model, each with its masters and its memory
module ptm_axbloop_tb;
  import ptm_axb_pkg::*;
  import ptm_axbloop_tb_pkg::*;

  localparam int AXI_ID_W = ID_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // the reset checks start at the first edge that samples rst_n low
  logic reset_sampled = 1'b0;
  logic rst_n_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_sampled <= 1'b1;
    rst_n_q <= rst_n;
  end

  // slave ports
  logic [AXI_ID_W-1:0] s_axi_awid[SIDES];
  logic [AXI_ADDR_W-1:0] s_axi_awaddr[SIDES];
  logic [7:0] s_axi_awlen[SIDES];
  logic [2:0] s_axi_awsize[SIDES];
  logic [1:0] s_axi_awburst[SIDES];
  logic s_axi_awlock[SIDES];
  logic s_axi_awvalid[SIDES];
  logic s_axi_awready[SIDES];
  logic [DATA_W-1:0] s_axi_wdata[SIDES];
  logic [STRB_W-1:0] s_axi_wstrb[SIDES];
  logic s_axi_wlast[SIDES];
  logic s_axi_wvalid[SIDES];
  logic s_axi_wready[SIDES];
  logic [AXI_ID_W-1:0] s_axi_bid[SIDES];
  logic [1:0] s_axi_bresp[SIDES];
  logic s_axi_bvalid[SIDES];
  logic s_axi_bready[SIDES];
  logic [AXI_ID_W-1:0] s_axi_arid[SIDES];
  logic [AXI_ADDR_W-1:0] s_axi_araddr[SIDES];
  logic [7:0] s_axi_arlen[SIDES];
  logic [2:0] s_axi_arsize[SIDES];
  logic [1:0] s_axi_arburst[SIDES];
  logic s_axi_arlock[SIDES];
  logic s_axi_arvalid[SIDES];
  logic s_axi_arready[SIDES];
  logic [AXI_ID_W-1:0] s_axi_rid[SIDES];
  logic [DATA_W-1:0] s_axi_rdata[SIDES];
  logic [1:0] s_axi_rresp[SIDES];
  logic s_axi_rlast[SIDES];
  logic s_axi_rvalid[SIDES];
  logic s_axi_rready[SIDES];

  // master ports
  logic [AXI_ID_W-1:0] m_axi_awid[SIDES];
  logic [AXI_ADDR_W-1:0] m_axi_awaddr[SIDES];
  logic [7:0] m_axi_awlen[SIDES];
  logic [2:0] m_axi_awsize[SIDES];
  logic [1:0] m_axi_awburst[SIDES];
  logic m_axi_awlock[SIDES];
  logic [3:0] m_axi_awcache[SIDES];
  logic [2:0] m_axi_awprot[SIDES];
  logic m_axi_awvalid[SIDES];
  logic m_axi_awready[SIDES];
  logic [DATA_W-1:0] m_axi_wdata[SIDES];
  logic [STRB_W-1:0] m_axi_wstrb[SIDES];
  logic m_axi_wlast[SIDES];
  logic m_axi_wvalid[SIDES];
  logic m_axi_wready[SIDES];
  logic [AXI_ID_W-1:0] m_axi_bid[SIDES];
  logic [1:0] m_axi_bresp[SIDES];
  logic m_axi_bvalid[SIDES];
  logic m_axi_bready[SIDES];
  logic [AXI_ID_W-1:0] m_axi_arid[SIDES];
  logic [AXI_ADDR_W-1:0] m_axi_araddr[SIDES];
  logic [7:0] m_axi_arlen[SIDES];
  logic [2:0] m_axi_arsize[SIDES];
  logic [1:0] m_axi_arburst[SIDES];
  logic m_axi_arlock[SIDES];
  logic [3:0] m_axi_arcache[SIDES];
  logic [2:0] m_axi_arprot[SIDES];
  logic m_axi_arvalid[SIDES];
  logic m_axi_arready[SIDES];
  logic [AXI_ID_W-1:0] m_axi_rid[SIDES];
  logic [DATA_W-1:0] m_axi_rdata[SIDES];
  logic [1:0] m_axi_rresp[SIDES];
  logic m_axi_rlast[SIDES];
  logic m_axi_rvalid[SIDES];
  logic m_axi_rready[SIDES];

  // transaction layer ports
  logic tl_tx_valid[SIDES];
  logic tl_tx_ready[SIDES];
  logic tl_tx_sop[SIDES];
  logic tl_tx_eop[SIDES];
  logic [HDR_W-1:0] tl_tx_hdr[SIDES];
  logic [DATA_W-1:0] tl_tx_data[SIDES];
  logic [FC_HDR_W-1:0] tl_tx_fc_ph[SIDES];
  logic [FC_DATA_W-1:0] tl_tx_fc_pd[SIDES];
  logic [FC_HDR_W-1:0] tl_tx_fc_nph[SIDES];
  logic [FC_DATA_W-1:0] tl_tx_fc_npd[SIDES];
  logic [FC_HDR_W-1:0] tl_tx_fc_cplh[SIDES];
  logic [FC_DATA_W-1:0] tl_tx_fc_cpld[SIDES];
  logic [FC_NUM-1:0] tl_tx_fc_inf[SIDES];
  logic tl_rx_valid[SIDES];
  logic tl_rx_sop[SIDES];
  logic tl_rx_eop[SIDES];
  logic [HDR_W-1:0] tl_rx_hdr[SIDES];
  logic [DATA_W-1:0] tl_rx_data[SIDES];
  logic [1:0] tl_rx_ret_ph[SIDES];
  logic [8:0] tl_rx_ret_pd[SIDES];
  logic [1:0] tl_rx_ret_nph[SIDES];
  logic [1:0] tl_rx_ret_npd[SIDES];
  logic tl_rx_buffers_empty[SIDES];

  // APB
  logic psel[SIDES];
  logic penable[SIDES];
  logic pwrite[SIDES];
  logic [11:0] paddr[SIDES];
  logic [31:0] pwdata[SIDES];
  logic [3:0] pstrb[SIDES];
  logic [31:0] prdata[SIDES];
  logic pready[SIDES];
  logic pslverr[SIDES];
  logic irq[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    ptm_axi_bridge #(
        .AXI_ID_W(AXI_ID_W)
    ) u_bridge (
        .clk                (clk),
        .rst_n              (rst_n),
        .s_axi_awid         (s_axi_awid[s]),
        .s_axi_awaddr       (s_axi_awaddr[s]),
        .s_axi_awlen        (s_axi_awlen[s]),
        .s_axi_awsize       (s_axi_awsize[s]),
        .s_axi_awburst      (s_axi_awburst[s]),
        .s_axi_awlock       (s_axi_awlock[s]),
        .s_axi_awvalid      (s_axi_awvalid[s]),
        .s_axi_awready      (s_axi_awready[s]),
        .s_axi_wdata        (s_axi_wdata[s]),
        .s_axi_wstrb        (s_axi_wstrb[s]),
        .s_axi_wlast        (s_axi_wlast[s]),
        .s_axi_wvalid       (s_axi_wvalid[s]),
        .s_axi_wready       (s_axi_wready[s]),
        .s_axi_bid          (s_axi_bid[s]),
        .s_axi_bresp        (s_axi_bresp[s]),
        .s_axi_bvalid       (s_axi_bvalid[s]),
        .s_axi_bready       (s_axi_bready[s]),
        .s_axi_arid         (s_axi_arid[s]),
        .s_axi_araddr       (s_axi_araddr[s]),
        .s_axi_arlen        (s_axi_arlen[s]),
        .s_axi_arsize       (s_axi_arsize[s]),
        .s_axi_arburst      (s_axi_arburst[s]),
        .s_axi_arlock       (s_axi_arlock[s]),
        .s_axi_arvalid      (s_axi_arvalid[s]),
        .s_axi_arready      (s_axi_arready[s]),
        .s_axi_rid          (s_axi_rid[s]),
        .s_axi_rdata        (s_axi_rdata[s]),
        .s_axi_rresp        (s_axi_rresp[s]),
        .s_axi_rlast        (s_axi_rlast[s]),
        .s_axi_rvalid       (s_axi_rvalid[s]),
        .s_axi_rready       (s_axi_rready[s]),
        .m_axi_awid         (m_axi_awid[s]),
        .m_axi_awaddr       (m_axi_awaddr[s]),
        .m_axi_awlen        (m_axi_awlen[s]),
        .m_axi_awsize       (m_axi_awsize[s]),
        .m_axi_awburst      (m_axi_awburst[s]),
        .m_axi_awlock       (m_axi_awlock[s]),
        .m_axi_awcache      (m_axi_awcache[s]),
        .m_axi_awprot       (m_axi_awprot[s]),
        .m_axi_awvalid      (m_axi_awvalid[s]),
        .m_axi_awready      (m_axi_awready[s]),
        .m_axi_wdata        (m_axi_wdata[s]),
        .m_axi_wstrb        (m_axi_wstrb[s]),
        .m_axi_wlast        (m_axi_wlast[s]),
        .m_axi_wvalid       (m_axi_wvalid[s]),
        .m_axi_wready       (m_axi_wready[s]),
        .m_axi_bid          (m_axi_bid[s]),
        .m_axi_bresp        (m_axi_bresp[s]),
        .m_axi_bvalid       (m_axi_bvalid[s]),
        .m_axi_bready       (m_axi_bready[s]),
        .m_axi_arid         (m_axi_arid[s]),
        .m_axi_araddr       (m_axi_araddr[s]),
        .m_axi_arlen        (m_axi_arlen[s]),
        .m_axi_arsize       (m_axi_arsize[s]),
        .m_axi_arburst      (m_axi_arburst[s]),
        .m_axi_arlock       (m_axi_arlock[s]),
        .m_axi_arcache      (m_axi_arcache[s]),
        .m_axi_arprot       (m_axi_arprot[s]),
        .m_axi_arvalid      (m_axi_arvalid[s]),
        .m_axi_arready      (m_axi_arready[s]),
        .m_axi_rid          (m_axi_rid[s]),
        .m_axi_rdata        (m_axi_rdata[s]),
        .m_axi_rresp        (m_axi_rresp[s]),
        .m_axi_rlast        (m_axi_rlast[s]),
        .m_axi_rvalid       (m_axi_rvalid[s]),
        .m_axi_rready       (m_axi_rready[s]),
        .tl_tx_valid        (tl_tx_valid[s]),
        .tl_tx_ready        (tl_tx_ready[s]),
        .tl_tx_sop          (tl_tx_sop[s]),
        .tl_tx_eop          (tl_tx_eop[s]),
        .tl_tx_hdr          (tl_tx_hdr[s]),
        .tl_tx_data         (tl_tx_data[s]),
        .tl_tx_fc_ph        (tl_tx_fc_ph[s]),
        .tl_tx_fc_pd        (tl_tx_fc_pd[s]),
        .tl_tx_fc_nph       (tl_tx_fc_nph[s]),
        .tl_tx_fc_npd       (tl_tx_fc_npd[s]),
        .tl_tx_fc_cplh      (tl_tx_fc_cplh[s]),
        .tl_tx_fc_cpld      (tl_tx_fc_cpld[s]),
        .tl_tx_fc_inf       (tl_tx_fc_inf[s]),
        .tl_rx_valid        (tl_rx_valid[s]),
        .tl_rx_sop          (tl_rx_sop[s]),
        .tl_rx_eop          (tl_rx_eop[s]),
        .tl_rx_hdr          (tl_rx_hdr[s]),
        .tl_rx_data         (tl_rx_data[s]),
        .tl_rx_ret_ph       (tl_rx_ret_ph[s]),
        .tl_rx_ret_pd       (tl_rx_ret_pd[s]),
        .tl_rx_ret_nph      (tl_rx_ret_nph[s]),
        .tl_rx_ret_npd      (tl_rx_ret_npd[s]),
        .tl_link_up         (link_up),
        .tl_rx_buffers_empty(tl_rx_buffers_empty[s]),
        .psel               (psel[s]),
        .penable            (penable[s]),
        .pwrite             (pwrite[s]),
        .paddr              (paddr[s]),
        .pwdata             (pwdata[s]),
        .pstrb              (pstrb[s]),
        .prdata             (prdata[s]),
        .pready             (pready[s]),
        .pslverr            (pslverr[s]),
        .irq                (irq[s])
    );

    ptm_axbloop_tb_master #(
        .SIDE    (s),
        .AXI_ID_W(AXI_ID_W)
    ) u_master (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axi_awid   (s_axi_awid[s]),
        .s_axi_awaddr (s_axi_awaddr[s]),
        .s_axi_awlen  (s_axi_awlen[s]),
        .s_axi_awsize (s_axi_awsize[s]),
        .s_axi_awburst(s_axi_awburst[s]),
        .s_axi_awlock (s_axi_awlock[s]),
        .s_axi_awvalid(s_axi_awvalid[s]),
        .s_axi_awready(s_axi_awready[s]),
        .s_axi_wdata  (s_axi_wdata[s]),
        .s_axi_wstrb  (s_axi_wstrb[s]),
        .s_axi_wlast  (s_axi_wlast[s]),
        .s_axi_wvalid (s_axi_wvalid[s]),
        .s_axi_wready (s_axi_wready[s]),
        .s_axi_bid    (s_axi_bid[s]),
        .s_axi_bresp  (s_axi_bresp[s]),
        .s_axi_bvalid (s_axi_bvalid[s]),
        .s_axi_bready (s_axi_bready[s]),
        .s_axi_arid   (s_axi_arid[s]),
        .s_axi_araddr (s_axi_araddr[s]),
        .s_axi_arlen  (s_axi_arlen[s]),
        .s_axi_arsize (s_axi_arsize[s]),
        .s_axi_arburst(s_axi_arburst[s]),
        .s_axi_arlock (s_axi_arlock[s]),
        .s_axi_arvalid(s_axi_arvalid[s]),
        .s_axi_arready(s_axi_arready[s]),
        .s_axi_rid    (s_axi_rid[s]),
        .s_axi_rdata  (s_axi_rdata[s]),
        .s_axi_rresp  (s_axi_rresp[s]),
        .s_axi_rlast  (s_axi_rlast[s]),
        .s_axi_rvalid (s_axi_rvalid[s]),
        .s_axi_rready (s_axi_rready[s])
    );

    ptm_axbloop_tb_memory #(
        .SIDE    (s),
        .AXI_ID_W(AXI_ID_W)
    ) u_memory (
        .clk          (clk),
        .rst_n        (rst_n),
        .m_axi_awid   (m_axi_awid[s]),
        .m_axi_awaddr (m_axi_awaddr[s]),
        .m_axi_awlen  (m_axi_awlen[s]),
        .m_axi_awsize (m_axi_awsize[s]),
        .m_axi_awburst(m_axi_awburst[s]),
        .m_axi_awlock (m_axi_awlock[s]),
        .m_axi_awcache(m_axi_awcache[s]),
        .m_axi_awprot (m_axi_awprot[s]),
        .m_axi_awvalid(m_axi_awvalid[s]),
        .m_axi_awready(m_axi_awready[s]),
        .m_axi_wdata  (m_axi_wdata[s]),
        .m_axi_wstrb  (m_axi_wstrb[s]),
        .m_axi_wlast  (m_axi_wlast[s]),
        .m_axi_wvalid (m_axi_wvalid[s]),
        .m_axi_wready (m_axi_wready[s]),
        .m_axi_bid    (m_axi_bid[s]),
        .m_axi_bresp  (m_axi_bresp[s]),
        .m_axi_bvalid (m_axi_bvalid[s]),
        .m_axi_bready (m_axi_bready[s]),
        .m_axi_arid   (m_axi_arid[s]),
        .m_axi_araddr (m_axi_araddr[s]),
        .m_axi_arlen  (m_axi_arlen[s]),
        .m_axi_arsize (m_axi_arsize[s]),
        .m_axi_arburst(m_axi_arburst[s]),
        .m_axi_arlock (m_axi_arlock[s]),
        .m_axi_arcache(m_axi_arcache[s]),
        .m_axi_arprot (m_axi_arprot[s]),
        .m_axi_arvalid(m_axi_arvalid[s]),
        .m_axi_arready(m_axi_arready[s]),
        .m_axi_rid    (m_axi_rid[s]),
        .m_axi_rdata  (m_axi_rdata[s]),
        .m_axi_rresp  (m_axi_rresp[s]),
        .m_axi_rlast  (m_axi_rlast[s]),
        .m_axi_rvalid (m_axi_rvalid[s]),
        .m_axi_rready (m_axi_rready[s])
    );

    // direction s carries bridge s's transmit to the other bridge's receive
    ptm_axbloop_tb_link #(
        .DIR(s)
    ) u_link (
        .clk     (clk),
        .rst_n   (rst_n),
        .link_up (link_up),
        .tx_valid(tl_tx_valid[s]),
        .tx_ready(tl_tx_ready[s]),
        .tx_sop  (tl_tx_sop[s]),
        .tx_eop  (tl_tx_eop[s]),
        .tx_hdr  (tl_tx_hdr[s]),
        .tx_data (tl_tx_data[s]),
        .fc_ph   (tl_tx_fc_ph[s]),
        .fc_pd   (tl_tx_fc_pd[s]),
        .fc_nph  (tl_tx_fc_nph[s]),
        .fc_npd  (tl_tx_fc_npd[s]),
        .fc_cplh (tl_tx_fc_cplh[s]),
        .fc_cpld (tl_tx_fc_cpld[s]),
        .fc_inf  (tl_tx_fc_inf[s]),
        .rx_valid(tl_rx_valid[1-s]),
        .rx_sop  (tl_rx_sop[1-s]),
        .rx_eop  (tl_rx_eop[1-s]),
        .rx_hdr  (tl_rx_hdr[1-s]),
        .rx_data (tl_rx_data[1-s]),
        .ret_ph  (tl_rx_ret_ph[1-s]),
        .ret_pd  (tl_rx_ret_pd[1-s]),
        .ret_nph (tl_rx_ret_nph[1-s]),
        .ret_npd (tl_rx_ret_npd[1-s])
    );

    ptm_axbloop_tb_ref #(
        .SIDE    (s),
        .AXI_ID_W(AXI_ID_W)
    ) u_ref (
        .clk(clk),
        .rst_n(rst_n),
        .s_axi_awid(s_axi_awid[s]),
        .s_axi_awaddr(s_axi_awaddr[s]),
        .s_axi_awlen(s_axi_awlen[s]),
        .s_axi_awsize(s_axi_awsize[s]),
        .s_axi_awburst(s_axi_awburst[s]),
        .s_axi_awlock(s_axi_awlock[s]),
        .s_axi_awvalid(s_axi_awvalid[s]),
        .s_axi_awready(s_axi_awready[s]),
        .s_axi_wdata(s_axi_wdata[s]),
        .s_axi_wstrb(s_axi_wstrb[s]),
        .s_axi_wlast(s_axi_wlast[s]),
        .s_axi_wvalid(s_axi_wvalid[s]),
        .s_axi_wready(s_axi_wready[s]),
        .s_axi_bid(s_axi_bid[s]),
        .s_axi_bresp(s_axi_bresp[s]),
        .s_axi_bvalid(s_axi_bvalid[s]),
        .s_axi_bready(s_axi_bready[s]),
        .s_axi_arid(s_axi_arid[s]),
        .s_axi_araddr(s_axi_araddr[s]),
        .s_axi_arlen(s_axi_arlen[s]),
        .s_axi_arsize(s_axi_arsize[s]),
        .s_axi_arburst(s_axi_arburst[s]),
        .s_axi_arlock(s_axi_arlock[s]),
        .s_axi_arvalid(s_axi_arvalid[s]),
        .s_axi_arready(s_axi_arready[s]),
        .s_axi_rid(s_axi_rid[s]),
        .s_axi_rdata(s_axi_rdata[s]),
        .s_axi_rresp(s_axi_rresp[s]),
        .s_axi_rlast(s_axi_rlast[s]),
        .s_axi_rvalid(s_axi_rvalid[s]),
        .s_axi_rready(s_axi_rready[s]),
        .m_axi_awid(m_axi_awid[s]),
        .m_axi_awaddr(m_axi_awaddr[s]),
        .m_axi_awlen(m_axi_awlen[s]),
        .m_axi_awsize(m_axi_awsize[s]),
        .m_axi_awburst(m_axi_awburst[s]),
        .m_axi_awlock(m_axi_awlock[s]),
        .m_axi_awcache(m_axi_awcache[s]),
        .m_axi_awprot(m_axi_awprot[s]),
        .m_axi_awvalid(m_axi_awvalid[s]),
        .m_axi_awready(m_axi_awready[s]),
        .m_axi_wdata(m_axi_wdata[s]),
        .m_axi_wstrb(m_axi_wstrb[s]),
        .m_axi_wlast(m_axi_wlast[s]),
        .m_axi_wvalid(m_axi_wvalid[s]),
        .m_axi_wready(m_axi_wready[s]),
        .m_axi_bresp(m_axi_bresp[s]),
        .m_axi_bvalid(m_axi_bvalid[s]),
        .m_axi_bready(m_axi_bready[s]),
        .m_axi_arid(m_axi_arid[s]),
        .m_axi_araddr(m_axi_araddr[s]),
        .m_axi_arlen(m_axi_arlen[s]),
        .m_axi_arsize(m_axi_arsize[s]),
        .m_axi_arburst(m_axi_arburst[s]),
        .m_axi_arlock(m_axi_arlock[s]),
        .m_axi_arcache(m_axi_arcache[s]),
        .m_axi_arprot(m_axi_arprot[s]),
        .m_axi_arvalid(m_axi_arvalid[s]),
        .m_axi_arready(m_axi_arready[s]),
        .m_axi_rdata(m_axi_rdata[s]),
        .m_axi_rresp(m_axi_rresp[s]),
        .m_axi_rlast(m_axi_rlast[s]),
        .m_axi_rvalid(m_axi_rvalid[s]),
        .m_axi_rready(m_axi_rready[s]),
        .tl_tx_valid(tl_tx_valid[s]),
        .tl_tx_ready(tl_tx_ready[s]),
        .tl_tx_sop(tl_tx_sop[s]),
        .tl_tx_eop(tl_tx_eop[s]),
        .tl_tx_hdr(tl_tx_hdr[s]),
        .tl_tx_data(tl_tx_data[s]),
        .tl_tx_fc_ph(tl_tx_fc_ph[s]),
        .tl_tx_fc_pd(tl_tx_fc_pd[s]),
        .tl_tx_fc_nph(tl_tx_fc_nph[s]),
        .tl_tx_fc_npd(tl_tx_fc_npd[s]),
        .tl_tx_fc_cplh(tl_tx_fc_cplh[s]),
        .tl_tx_fc_cpld(tl_tx_fc_cpld[s]),
        .tl_tx_fc_inf(tl_tx_fc_inf[s]),
        .tl_rx_valid(tl_rx_valid[s]),
        .tl_rx_sop(tl_rx_sop[s]),
        .tl_rx_eop(tl_rx_eop[s]),
        .tl_rx_hdr(tl_rx_hdr[s]),
        .tl_rx_data(tl_rx_data[s]),
        .tl_rx_ret_ph(tl_rx_ret_ph[s]),
        .tl_rx_ret_pd(tl_rx_ret_pd[s]),
        .tl_rx_ret_nph(tl_rx_ret_nph[s]),
        .tl_rx_ret_npd(tl_rx_ret_npd[s]),
        .tl_link_up(link_up),
        .tl_rx_buffers_empty(tl_rx_buffers_empty[s]),
        .psel(psel[s]),
        .penable(penable[s]),
        .pwrite(pwrite[s]),
        .paddr(paddr[s]),
        .pwdata(pwdata[s]),
        .pstrb(pstrb[s]),
        .prdata(prdata[s]),
        .pready(pready[s]),
        .pslverr(pslverr[s]),
        .irq(irq[s])
    );

    // reset: from the first edge that samples rst_n low, no valid, ready or return
    logic [5:0] valids;
    logic [4:0] readies;
    logic [1:0] status;
    logic returns;
    assign valids[5:3] = {s_axi_bvalid[s], s_axi_rvalid[s], m_axi_awvalid[s]};
    assign valids[2:0] = {m_axi_wvalid[s], m_axi_arvalid[s], tl_tx_valid[s]};
    assign readies[4:2] = {s_axi_awready[s], s_axi_wready[s], s_axi_arready[s]};
    assign readies[1:0] = {m_axi_bready[s], m_axi_rready[s]};
    assign status = {tl_rx_buffers_empty[s], irq[s]};
    assign returns = |{tl_rx_ret_ph[s], tl_rx_ret_pd[s], tl_rx_ret_nph[s], tl_rx_ret_npd[s]};

    property quiet_in_reset(logic [7:0] active);
      @(posedge clk) reset_sampled && !rst_n_q |-> active == '0;
    endproperty

    a_reset_valids :
    assert property (quiet_in_reset(8'(valids)))
    else fail($sformatf("bridge %0d: valids %b in reset", s, $sampled(valids)));
    a_reset_readies :
    assert property (quiet_in_reset(8'(readies)))
    else fail($sformatf("bridge %0d: readies %b in reset", s, $sampled(readies)));
    a_reset_returns :
    assert property (quiet_in_reset(8'(returns)))
    else fail($sformatf("bridge %0d: a credit return is nonzero or unknown in reset", s));
    a_reset_status :
    assert property (quiet_in_reset(8'(status)))
    else fail($sformatf("bridge %0d: empty and irq %b in reset", s, $sampled(status)));

    a_pready_is_reset :
    assert property (@(posedge clk) pready[s] == rst_n)
    else fail($sformatf("bridge %0d: PREADY is not rst_n", s));
  end

  // watchdog: nothing outstanding may sit still, and every test ends
  longint limit = 4_000_000;
  longint stall_limit = 40_000;

  `include "ptm_axbloop_tb_tasks.svh"
  `include "ptm_axbloop_tb_cases.svh"

  always @(posedge clk) begin
    if (cycle > limit) $fatal(1, "TEST did not finish within %0d cycles", limit);
    if (outstanding[0] + outstanding[1] + link_in_flight[0] + link_in_flight[1] > 0 &&
        cycle - progress_cycle > stall_limit) begin
      $display("%s", g_side[0].u_master.describe());
      $display("%s", g_side[1].u_master.describe());
      $display("%s", g_side[0].u_memory.describe());
      $display("%s", g_side[1].u_memory.describe());
      $fatal(
          1,
          "no progress for %0d cycles: transactions outstanding %0d %0d, queued AW %0d %0d AR %0d %0d, TLPs in flight %0d %0d, memories busy %0d %0d, tl_rx_buffers_empty %b %b",
          stall_limit, outstanding[0], outstanding[1], aw_queue[0].size(), aw_queue[1].size(),
          ar_queue[0].size(), ar_queue[1].size(), link_in_flight[0], link_in_flight[1],
          mem_pending[0], mem_pending[1], tl_rx_buffers_empty[0], tl_rx_buffers_empty[1]);
    end
  end

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "axb_loop_smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("RTT=%d", rtt));
    void'($value$plusargs("LIMIT=%d", limit));
    trace = $test$plusargs("TRACE");
    if (rtt < 2) rtt = 2;
    stall_limit = 40_000 + 8 * rtt;
    defaults();
    run_case(test);
    finish_test(test);
  end

endmodule
