// Standalone bench of the PCIe-to-AXI bridge
module ptm_axb_tb
  import ptm_axb_pkg::*;
  import ptm_axb_tb_pkg::*;
#(
    parameter int AXI_ID_W = 6
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;
  always @(negedge clk) edges++;

  // slave port
  logic [  AXI_ID_W-1:0] s_axi_awid;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [           7:0] s_axi_awlen;
  logic [           2:0] s_axi_awsize;
  logic [           1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [    DATA_W-1:0] s_axi_wdata;
  logic [    STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [  AXI_ID_W-1:0] s_axi_bid;
  logic [           1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [  AXI_ID_W-1:0] s_axi_arid;
  logic [AXI_ADDR_W-1:0] s_axi_araddr;
  logic [           7:0] s_axi_arlen;
  logic [           2:0] s_axi_arsize;
  logic [           1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [  AXI_ID_W-1:0] s_axi_rid;
  logic [    DATA_W-1:0] s_axi_rdata;
  logic [           1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // master port
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [    DATA_W-1:0] m_axi_wdata;
  logic [    STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [    DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // transaction layer
  logic tl_tx_valid;
  logic tl_tx_ready;
  logic tl_tx_sop;
  logic tl_tx_eop;
  logic [    HDR_W-1:0] tl_tx_hdr;
  logic [   DATA_W-1:0] tl_tx_data;
  logic [ FC_HDR_W-1:0] tl_tx_fc_ph;
  logic [FC_DATA_W-1:0] tl_tx_fc_pd;
  logic [ FC_HDR_W-1:0] tl_tx_fc_nph;
  logic [FC_DATA_W-1:0] tl_tx_fc_npd;
  logic [ FC_HDR_W-1:0] tl_tx_fc_cplh;
  logic [FC_DATA_W-1:0] tl_tx_fc_cpld;
  logic [   FC_NUM-1:0] tl_tx_fc_inf;
  logic tl_rx_valid;
  logic tl_rx_sop;
  logic tl_rx_eop;
  logic [    HDR_W-1:0] tl_rx_hdr;
  logic [   DATA_W-1:0] tl_rx_data;
  logic [          1:0] tl_rx_ret_ph;
  logic [          8:0] tl_rx_ret_pd;
  logic [          1:0] tl_rx_ret_nph;
  logic [          1:0] tl_rx_ret_npd;
  logic tl_link_up = 1'b0;
  logic tl_rx_buffers_empty;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = 4'hF;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

`ifdef PTM_NETLIST
  ptm_axi_bridge u_dut (
`else
  ptm_axi_bridge #(
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
`endif
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_awlock       (s_axi_awlock),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
      .s_axi_wlast        (s_axi_wlast),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_bid          (s_axi_bid),
      .s_axi_bresp        (s_axi_bresp),
      .s_axi_bvalid       (s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_arlock       (s_axi_arlock),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .tl_tx_valid        (tl_tx_valid),
      .tl_tx_ready        (tl_tx_ready),
      .tl_tx_sop          (tl_tx_sop),
      .tl_tx_eop          (tl_tx_eop),
      .tl_tx_hdr          (tl_tx_hdr),
      .tl_tx_data         (tl_tx_data),
      .tl_tx_fc_ph        (tl_tx_fc_ph),
      .tl_tx_fc_pd        (tl_tx_fc_pd),
      .tl_tx_fc_nph       (tl_tx_fc_nph),
      .tl_tx_fc_npd       (tl_tx_fc_npd),
      .tl_tx_fc_cplh      (tl_tx_fc_cplh),
      .tl_tx_fc_cpld      (tl_tx_fc_cpld),
      .tl_tx_fc_inf       (tl_tx_fc_inf),
      .tl_rx_valid        (tl_rx_valid),
      .tl_rx_sop          (tl_rx_sop),
      .tl_rx_eop          (tl_rx_eop),
      .tl_rx_hdr          (tl_rx_hdr),
      .tl_rx_data         (tl_rx_data),
      .tl_rx_ret_ph       (tl_rx_ret_ph),
      .tl_rx_ret_pd       (tl_rx_ret_pd),
      .tl_rx_ret_nph      (tl_rx_ret_nph),
      .tl_rx_ret_npd      (tl_rx_ret_npd),
      .tl_link_up         (tl_link_up),
      .tl_rx_buffers_empty(tl_rx_buffers_empty),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq)
  );

  ptm_axb_tb_master #(
      .AXI_ID_W(AXI_ID_W)
  ) u_master (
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
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready)
  );

  ptm_axb_tb_memory #(
      .AXI_ID_W(AXI_ID_W)
  ) u_memory (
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
      .m_axi_rready (m_axi_rready)
  );

  ptm_axb_tb_link_tx u_link_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_tx_valid  (tl_tx_valid),
      .tl_tx_ready  (tl_tx_ready),
      .tl_tx_sop    (tl_tx_sop),
      .tl_tx_eop    (tl_tx_eop),
      .tl_tx_hdr    (tl_tx_hdr),
      .tl_tx_data   (tl_tx_data),
      .tl_tx_fc_ph  (tl_tx_fc_ph),
      .tl_tx_fc_pd  (tl_tx_fc_pd),
      .tl_tx_fc_nph (tl_tx_fc_nph),
      .tl_tx_fc_npd (tl_tx_fc_npd),
      .tl_tx_fc_cplh(tl_tx_fc_cplh),
      .tl_tx_fc_cpld(tl_tx_fc_cpld),
      .tl_tx_fc_inf (tl_tx_fc_inf),
      .tl_link_up   (tl_link_up)
  );

  ptm_axb_tb_link_rx u_link_rx (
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
      .tl_link_up         (tl_link_up)
  );

  ptm_axb_tb_scoreboard #(
      .AXI_ID_W(AXI_ID_W)
  ) u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_awlock       (s_axi_awlock),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
      .s_axi_wlast        (s_axi_wlast),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_bid          (s_axi_bid),
      .s_axi_bresp        (s_axi_bresp),
      .s_axi_bvalid       (s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_arlock       (s_axi_arlock),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .tl_tx_valid        (tl_tx_valid),
      .tl_tx_ready        (tl_tx_ready),
      .tl_tx_sop          (tl_tx_sop),
      .tl_tx_eop          (tl_tx_eop),
      .tl_tx_hdr          (tl_tx_hdr),
      .tl_tx_data         (tl_tx_data),
      .tl_tx_fc_ph        (tl_tx_fc_ph),
      .tl_tx_fc_pd        (tl_tx_fc_pd),
      .tl_tx_fc_nph       (tl_tx_fc_nph),
      .tl_tx_fc_npd       (tl_tx_fc_npd),
      .tl_tx_fc_cplh      (tl_tx_fc_cplh),
      .tl_tx_fc_cpld      (tl_tx_fc_cpld),
      .tl_tx_fc_inf       (tl_tx_fc_inf),
      .tl_rx_valid        (tl_rx_valid),
      .tl_rx_sop          (tl_rx_sop),
      .tl_rx_eop          (tl_rx_eop),
      .tl_rx_hdr          (tl_rx_hdr),
      .tl_rx_data         (tl_rx_data),
      .tl_rx_ret_ph       (tl_rx_ret_ph),
      .tl_rx_ret_pd       (tl_rx_ret_pd),
      .tl_rx_ret_nph      (tl_rx_ret_nph),
      .tl_rx_ret_npd      (tl_rx_ret_npd),
      .tl_link_up         (tl_link_up),
      .tl_rx_buffers_empty(tl_rx_buffers_empty),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq)
  );

  `include "ptm_axb_tb_tasks.svh"
  `include "ptm_axb_tb_errors.svh"
  `include "ptm_axb_tb_flow.svh"
  `include "ptm_axb_tb_order.svh"
  `include "ptm_axb_tb_wrap.svh"
  `include "ptm_axb_tb_perf.svh"
  `include "ptm_axb_tb_edges.svh"
  `include "ptm_axb_tb_cases.svh"

  // watchdog: a hard limit, and a limit on cycles without a transfer on any port while the
  // bench still waits for something
  longint limit = 2_000_000;
  int stall_limit = 30_000;
  longint last_progress;

  always @(posedge clk) begin
    if (s_axi_awvalid && s_axi_awready || s_axi_wvalid && s_axi_wready ||
        s_axi_bvalid && s_axi_bready || s_axi_arvalid && s_axi_arready ||
        s_axi_rvalid && s_axi_rready || m_axi_awvalid && m_axi_awready ||
        m_axi_wvalid && m_axi_wready || m_axi_bvalid && m_axi_bready ||
        m_axi_arvalid && m_axi_arready || m_axi_rvalid && m_axi_rready ||
        tl_tx_valid && tl_tx_ready || tl_rx_valid || psel)
      last_progress = edges;
  end

  // On a stall the status registers are read once for the log, then the test ends.
  bit stall_dumped;

  task automatic dump_status();
    int unsigned status;
    int unsigned levels0;
    int unsigned levels1;
    reg_read(AXB_STATUS, status);
    reg_read(AXB_LEVELS0, levels0);
    reg_read(AXB_LEVELS1, levels1);
    $display("stalled: STATUS %08x LEVELS0 %08x LEVELS1 %08x", status, levels0, levels1);
  endtask

  always @(negedge clk) begin
    if (edges > limit) $fatal(1, "TEST did not finish within %0d cycles", limit);
    if (edges - last_progress > stall_limit && !stall_dumped) begin
      stall_dumped = 1'b1;
      fork
        dump_status();
      join_none
    end
    if (edges - last_progress > stall_limit + 20) begin
      $display("stalled: master %0d, memory %0d, far requests %0d, rx queues %0d/%0d, waiting %0d",
               u_master.outstanding(), u_memory.outstanding(), u_link_tx.outstanding.size(),
               rx_cpl_queue.size(), rx_req_queue.size(), u_link_rx.outstanding());
      $display("stalled: tl_tx limits %0d %0d %0d %0d %0d %0d, consumed %0d %0d %0d %0d %0d %0d",
               tl_tx_fc_ph, tl_tx_fc_pd, tl_tx_fc_nph, tl_tx_fc_npd, tl_tx_fc_cplh,
               tl_tx_fc_cpld, u_link_tx.consumed[FC_PH], u_link_tx.consumed[FC_PD],
               u_link_tx.consumed[FC_NPH], u_link_tx.consumed[FC_NPD],
               u_link_tx.consumed[FC_CPLH], u_link_tx.consumed[FC_CPLD]);
      $display("stalled: far end waits for%s", u_link_rx.show_waiting());
      $display("stalled: master AW %0d W %0d B %0d AR %0d R %0d, model pending %0d",
               u_master.aw_queue.size(), u_master.w_queue.size(), u_master.b_wait.size(),
               u_master.ar_queue.size(), u_master.r_wait.size(),
               model == null ? 0 : ptm_axb_ref_pending(model));
      $fatal(1, "TEST made no progress on any port for %0d cycles", stall_limit);
    end
  end

  initial begin
    string test;
    int width;
    if (!$value$plusargs("TEST=%s", test)) test = "axb_smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("LIMIT=%d", limit));
    void'($value$plusargs("MAX_ERRORS=%d", error_limit));
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("AXI_ID_W=%d", width) && width != AXI_ID_W)
      $fatal(1, "+AXI_ID_W=%0d asks for a build with AXI_ID_W %0d, this one has %0d", width,
             width, AXI_ID_W);
    // triage only: the bench's own checks without the model, and never a pass
    model_on = !$test$plusargs("MODEL_OFF");
    if (model_on) begin
      model = ptm_axb_ref_new(AXI_ID_W);
      ptm_axb_ref_trace(model, int'(trace));
    end
    defaults(test);
    $display("TEST %s seed %0d AXI_ID_W %0d", test, seed, AXI_ID_W);
    run_case(test);
    finish_test(test);
  end

endmodule
