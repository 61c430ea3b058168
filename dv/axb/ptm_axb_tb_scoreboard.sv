// Port monitors feeding the reference model
module ptm_axb_tb_scoreboard
  import ptm_axb_pkg::*;
  import ptm_axb_tb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [  AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_awlock,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [    DATA_W-1:0] s_axi_wdata,
    input logic [    STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [  AXI_ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic                  s_axi_arlock,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [    DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awlock,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [    DATA_W-1:0] m_axi_wdata,
    input logic [    STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arlock,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [    DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    input logic                 tl_tx_valid,
    input logic                 tl_tx_ready,
    input logic                 tl_tx_sop,
    input logic                 tl_tx_eop,
    input logic [    HDR_W-1:0] tl_tx_hdr,
    input logic [   DATA_W-1:0] tl_tx_data,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    input logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    input logic [   FC_NUM-1:0] tl_tx_fc_inf,
    input logic                 tl_rx_valid,
    input logic                 tl_rx_sop,
    input logic                 tl_rx_eop,
    input logic [    HDR_W-1:0] tl_rx_hdr,
    input logic [   DATA_W-1:0] tl_rx_data,
    input logic [          1:0] tl_rx_ret_ph,
    input logic [          8:0] tl_rx_ret_pd,
    input logic [          1:0] tl_rx_ret_nph,
    input logic [          1:0] tl_rx_ret_npd,
    input logic                 tl_link_up,
    input logic                 tl_rx_buffers_empty,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  bit was_reset = 1'b1;
  bit link_seen;
  bit empty_seen;
  bit irq_seen;
  longint checks;
  longint failures;

  function automatic void verdict(int failed, string what);
    checks++;
    if (failed != 0) begin
      failures++;
      tb_error($sformatf("model: %s: %s", what, ptm_axb_ref_last_error(model)));
    end
  endfunction

  // Inputs of an edge go to the model before the checks of its outputs.
  always @(posedge clk) begin
    automatic longint t = edges;
    if (!model_on || model == null) begin
      // nothing
    end else if (!rst_n) begin
      was_reset = 1'b1;
    end else begin
      if (was_reset) begin
        ptm_axb_ref_reset(model, t - 1);
        was_reset = 1'b0;
        link_seen = 1'b0;
        empty_seen = 1'b0;
        irq_seen = 1'b0;
      end
      if (tl_link_up != link_seen) begin
        ptm_axb_ref_link(model, t, int'(tl_link_up));
        link_seen = tl_link_up;
      end
      if (psel && penable && pready && pwrite)
        verdict(ptm_axb_ref_apb_write(model, t, int'(paddr), pwdata, int'(pstrb), int'(pslverr)),
                $sformatf("APB write %03x", paddr));
      if (s_axi_awvalid && s_axi_awready)
        ptm_axb_ref_s_aw(model, t, int'(s_axi_awid), 64'(s_axi_awaddr), int'(s_axi_awlen),
                         int'(s_axi_awsize), int'(s_axi_awburst), int'(s_axi_awlock));
      if (s_axi_wvalid && s_axi_wready)
        ptm_axb_ref_s_w(model, t, s_axi_wdata, s_axi_wstrb, int'(s_axi_wlast));
      if (s_axi_arvalid && s_axi_arready)
        ptm_axb_ref_s_ar(model, t, int'(s_axi_arid), 64'(s_axi_araddr), int'(s_axi_arlen),
                         int'(s_axi_arsize), int'(s_axi_arburst), int'(s_axi_arlock));
      if (m_axi_bvalid && m_axi_bready) ptm_axb_ref_m_b(model, t, int'(m_axi_bresp));
      if (m_axi_rvalid && m_axi_rready)
        ptm_axb_ref_m_r(model, t, m_axi_rdata, int'(m_axi_rresp), int'(m_axi_rlast));
      if (tl_rx_valid)
        ptm_axb_ref_rx_beat(model, t, int'(tl_rx_sop), int'(tl_rx_eop), tl_rx_hdr, tl_rx_data);

      if (s_axi_bvalid && s_axi_bready)
        verdict(ptm_axb_ref_s_b(model, t, int'(s_axi_bid), int'(s_axi_bresp)), "s_axi B");
      if (s_axi_rvalid && s_axi_rready)
        verdict(ptm_axb_ref_s_r(model, t, int'(s_axi_rid), s_axi_rdata, int'(s_axi_rresp),
                                int'(s_axi_rlast)), "s_axi R");
      if (m_axi_awvalid && m_axi_awready)
        verdict(ptm_axb_ref_m_aw(model, t, int'(m_axi_awid), 64'(m_axi_awaddr),
                                 int'(m_axi_awlen), int'(m_axi_awsize), int'(m_axi_awburst),
                                 int'(m_axi_awlock), int'(m_axi_awcache), int'(m_axi_awprot)),
                "m_axi AW");
      if (m_axi_wvalid && m_axi_wready)
        verdict(ptm_axb_ref_m_w(model, t, m_axi_wdata, m_axi_wstrb, int'(m_axi_wlast)),
                "m_axi W");
      if (m_axi_arvalid && m_axi_arready)
        verdict(ptm_axb_ref_m_ar(model, t, int'(m_axi_arid), 64'(m_axi_araddr),
                                 int'(m_axi_arlen), int'(m_axi_arsize), int'(m_axi_arburst),
                                 int'(m_axi_arlock), int'(m_axi_arcache), int'(m_axi_arprot)),
                "m_axi AR");
      if (tl_tx_valid && tl_tx_ready)
        verdict(ptm_axb_ref_tx_beat(model, t, int'(tl_tx_sop), int'(tl_tx_eop), tl_tx_hdr,
                                    tl_tx_data, int'(tl_tx_fc_ph), int'(tl_tx_fc_pd),
                                    int'(tl_tx_fc_nph), int'(tl_tx_fc_npd), int'(tl_tx_fc_cplh),
                                    int'(tl_tx_fc_cpld), int'(tl_tx_fc_inf)), "tl_tx beat");
      if (tl_rx_ret_ph != 0 || tl_rx_ret_pd != 0 || tl_rx_ret_nph != 0 || tl_rx_ret_npd != 0)
        verdict(ptm_axb_ref_rx_credits(model, t, int'(tl_rx_ret_ph), int'(tl_rx_ret_pd),
                                       int'(tl_rx_ret_nph), int'(tl_rx_ret_npd)),
                "credit return");
      if (tl_rx_buffers_empty != empty_seen) begin
        verdict(ptm_axb_ref_rx_empty(model, t, int'(tl_rx_buffers_empty)),
                "tl_rx_buffers_empty");
        empty_seen = tl_rx_buffers_empty;
      end
      if (irq != irq_seen) begin
        verdict(ptm_axb_ref_irq(model, t, int'(irq)), "irq");
        irq_seen = irq;
      end
      if (psel && penable && pready && !pwrite)
        verdict(ptm_axb_ref_apb_read(model, t, int'(paddr), prdata, int'(pslverr)),
                $sformatf("APB read %03x", paddr));
    end
  end

  //----------------------------------------------------------------------------
  // port rules that need no model
  //----------------------------------------------------------------------------

  // valid outputs are low from the first edge that samples rst_n low
  property quiet_in_reset;
    @(posedge clk) !rst_n |=> !(s_axi_bvalid || s_axi_rvalid || m_axi_awvalid || m_axi_wvalid ||
                                m_axi_arvalid || tl_tx_valid || tl_rx_buffers_empty || irq ||
                                tl_rx_ret_ph != 0 || tl_rx_ret_pd != 0 || tl_rx_ret_nph != 0 ||
                                tl_rx_ret_npd != 0);
  endproperty

  // outputs come from flops, so the first edge of a reset is where they clear
  bit reset_edge_seen;
  always @(posedge clk) reset_edge_seen <= !rst_n;

  property readies_low_in_reset;
    @(posedge clk) !rst_n && reset_edge_seen |-> !(s_axi_awready || s_axi_wready ||
                                                   s_axi_arready || m_axi_bready ||
                                                   m_axi_rready || pready);
  endproperty

  // AXI and the transmit stream hold a beat until it is taken
  property hold(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_quiet_in_reset :
  assert property (quiet_in_reset)
  else tb_error("a valid output, a credit return, tl_rx_buffers_empty or irq is high in reset");

  a_readies_low_in_reset :
  assert property (readies_low_in_reset)
  else tb_error("a ready output is high in reset");

  a_b_hold :
  assert property (hold(s_axi_bvalid, s_axi_bready, 512'({s_axi_bid, s_axi_bresp})))
  else tb_error("s_axi B changed before it was taken");

  a_r_hold :
  assert property (hold(s_axi_rvalid, s_axi_rready, 512'({s_axi_rid, s_axi_rresp, s_axi_rlast,
                                                           s_axi_rdata})))
  else tb_error("s_axi R changed before it was taken");

  a_aw_hold :
  assert property (hold(m_axi_awvalid, m_axi_awready, 512'({m_axi_awaddr, m_axi_awlen,
                                                             m_axi_awsize, m_axi_awburst,
                                                             m_axi_awid})))
  else tb_error("m_axi AW changed before it was taken");

  a_w_hold :
  assert property (hold(m_axi_wvalid, m_axi_wready, 512'({m_axi_wstrb, m_axi_wlast,
                                                           m_axi_wdata})))
  else tb_error("m_axi W changed before it was taken");

  a_ar_hold :
  assert property (hold(m_axi_arvalid, m_axi_arready, 512'({m_axi_araddr, m_axi_arlen,
                                                             m_axi_arsize, m_axi_arburst,
                                                             m_axi_arid})))
  else tb_error("m_axi AR changed before it was taken");

  // A link down may withdraw a TLP whose sop has not transferred, so the rule rests then.
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !tl_link_up)
                   tl_tx_valid && !tl_tx_ready |=> tl_tx_valid &&
                   $stable({tl_tx_sop, tl_tx_eop, tl_tx_data, tl_tx_sop ? tl_tx_hdr : 128'h0}))
  else tb_error("tl_tx beat changed before it was taken");

  a_pready :
  assert property (@(posedge clk) pready == rst_n)
  else tb_error("pready differs from rst_n");

endmodule
