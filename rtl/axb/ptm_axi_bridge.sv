// PCIe-to-AXI bridge top: AXI4 slave and master, the transaction layer's TLP ports, APB
module ptm_axi_bridge
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    // AXI slave write
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [    DATA_W-1:0] s_axi_wdata,
    input  logic [    STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    // AXI slave read
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [    DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // AXI master write
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [    DATA_W-1:0] m_axi_wdata,
    output logic [    STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // AXI master read
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [    DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // transaction layer transmit
    output logic                 tl_tx_valid,
    input  logic                 tl_tx_ready,
    output logic                 tl_tx_sop,
    output logic                 tl_tx_eop,
    output logic [    HDR_W-1:0] tl_tx_hdr,
    output logic [   DATA_W-1:0] tl_tx_data,
    input  logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    input  logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    input  logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    input  logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    input  logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    input  logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    input  logic [   FC_NUM-1:0] tl_tx_fc_inf,

    // transaction layer receive
    input  logic                 tl_rx_valid,
    input  logic                 tl_rx_sop,
    input  logic                 tl_rx_eop,
    input  logic [    HDR_W-1:0] tl_rx_hdr,
    input  logic [   DATA_W-1:0] tl_rx_data,
    output logic [          1:0] tl_rx_ret_ph,
    output logic [          8:0] tl_rx_ret_pd,
    output logic [          1:0] tl_rx_ret_nph,
    output logic [          1:0] tl_rx_ret_npd,
    input  logic                 tl_link_up,
    output logic                 tl_rx_buffers_empty,

    // APB
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  ptm_axb_cfg_if cfg ();
  ptm_axb_status_if status ();
  ptm_axb_order_if order ();
  ptm_axb_tlp_if tlp_p ();
  ptm_axb_tlp_if tlp_np ();
  ptm_axb_tlp_if tlp_cpl ();
  ptm_axb_rdreq_if rdreq ();
  ptm_axb_rxw_if rxw ();
  ptm_axb_np_if ib_np ();
  ptm_axb_rxc_if rxc ();
  ptm_axb_event_if ev_ob_write ();
  ptm_axb_event_if ev_ob_read ();
  ptm_axb_event_if ev_cpl_rx ();
  ptm_axb_event_if ev_rx_parse ();
  ptm_axb_event_if ev_ib_write ();
  ptm_axb_event_if ev_ib_read ();
  ptm_axb_event_if ev_tx_arb ();

  // outbound writes
  ptm_axb_ob_write #(
      .AXI_ID_W(AXI_ID_W)
  ) u_ob_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .cfg          (cfg.unit),
      .ev           (ev_ob_write.unit),
      .status       (status.ob_write),
      .order        (order.ob_write),
      .tlp          (tlp_p.src)
  );

  // outbound reads
  ptm_axb_ob_read #(
      .AXI_ID_W(AXI_ID_W)
  ) u_ob_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .cfg          (cfg.unit),
      .ev           (ev_ob_read.unit),
      .order        (order.reader),
      .rdreq        (rdreq.ob_read),
      .tlp          (tlp_np.src)
  );

  // completions for outbound reads, and AXI R
  ptm_axb_cpl_rx #(
      .AXI_ID_W(AXI_ID_W)
  ) u_cpl_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axi_rid   (s_axi_rid),
      .s_axi_rdata (s_axi_rdata),
      .s_axi_rresp (s_axi_rresp),
      .s_axi_rlast (s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .cfg         (cfg.unit),
      .ev          (ev_cpl_rx.unit),
      .status      (status.cpl_rx),
      .order       (order.reader),
      .rdreq       (rdreq.cpl_rx),
      .rxc         (rxc.cpl_rx)
  );

  // receive checks and routing
  ptm_axb_rx_parse u_rx_parse (
      .clk                (clk),
      .rst_n              (rst_n),
      .tl_rx_valid        (tl_rx_valid),
      .tl_rx_sop          (tl_rx_sop),
      .tl_rx_eop          (tl_rx_eop),
      .tl_rx_hdr          (tl_rx_hdr),
      .tl_rx_data         (tl_rx_data),
      .tl_rx_ret_ph       (tl_rx_ret_ph),
      .tl_rx_ret_pd       (tl_rx_ret_pd),
      .tl_rx_ret_nph      (tl_rx_ret_nph),
      .tl_rx_ret_npd      (tl_rx_ret_npd),
      .tl_rx_buffers_empty(tl_rx_buffers_empty),
      .cfg                (cfg.unit),
      .ev                 (ev_rx_parse.unit),
      .status             (status.rx_parse),
      .rxw                (rxw.rx_parse),
      .np                 (ib_np.rx_parse),
      .rxc                (rxc.rx_parse)
  );

  // inbound writes
  ptm_axb_ib_write #(
      .AXI_ID_W(AXI_ID_W)
  ) u_ib_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .cfg          (cfg.unit),
      .ev           (ev_ib_write.unit),
      .status       (status.ib_write),
      .order        (order.ib_write),
      .rxw          (rxw.ib_write)
  );

  // inbound reads and their completions
  ptm_axb_ib_read #(
      .AXI_ID_W(AXI_ID_W)
  ) u_ib_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .cfg          (cfg.unit),
      .ev           (ev_ib_read.unit),
      .status       (status.ib_read),
      .order        (order.reader),
      .np           (ib_np.ib_read),
      .tlp          (tlp_cpl.src)
  );

  // transmit ordering and credits
  ptm_axb_tx_arb u_tx_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .tl_tx_valid (tl_tx_valid),
      .tl_tx_ready (tl_tx_ready),
      .tl_tx_sop   (tl_tx_sop),
      .tl_tx_eop   (tl_tx_eop),
      .tl_tx_hdr   (tl_tx_hdr),
      .tl_tx_data  (tl_tx_data),
      .tl_tx_fc_ph (tl_tx_fc_ph),
      .tl_tx_fc_pd (tl_tx_fc_pd),
      .tl_tx_fc_nph(tl_tx_fc_nph),
      .tl_tx_fc_npd(tl_tx_fc_npd),
      .tl_tx_fc_cplh(tl_tx_fc_cplh),
      .tl_tx_fc_cpld(tl_tx_fc_cpld),
      .tl_tx_fc_inf(tl_tx_fc_inf),
      .cfg         (cfg.unit),
      .ev          (ev_tx_arb.unit),
      .order       (order.tx_arb),
      .p           (tlp_p.dst),
      .np          (tlp_np.dst),
      .cpl         (tlp_cpl.dst),
      .rdreq       (rdreq.tx_arb)
  );

  // registers
  ptm_axb_ctrl u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .tl_link_up (tl_link_up),
      .cfg        (cfg.ctrl),
      .status     (status.ctrl),
      .ev_ob_write(ev_ob_write.ctrl),
      .ev_ob_read (ev_ob_read.ctrl),
      .ev_cpl_rx  (ev_cpl_rx.ctrl),
      .ev_rx_parse(ev_rx_parse.ctrl),
      .ev_ib_write(ev_ib_write.ctrl),
      .ev_ib_read (ev_ib_read.ctrl),
      .ev_tx_arb  (ev_tx_arb.ctrl)
  );

endmodule
