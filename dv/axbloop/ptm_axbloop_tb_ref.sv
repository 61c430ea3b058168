// The C reference model on one bridge's ports, as a second opinion when the run asks for +REF
module ptm_axbloop_tb_ref
  import ptm_axb_pkg::*;
  import ptm_axbloop_tb_pkg::*;
#(
    parameter int SIDE = 0,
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

  import "DPI-C" function chandle ptm_axb_ref_new(input int axi_id_w);
  import "DPI-C" function string ptm_axb_ref_last_error(input chandle handle);
  import "DPI-C" function void ptm_axb_ref_trace(
    input chandle handle,
    input int on
  );
  import "DPI-C" function void ptm_axb_ref_reset(
    input chandle handle,
    input longint t
  );
  import "DPI-C" function int ptm_axb_ref_apb_write(
    input chandle handle,
    input longint t,
    input int addr,
    input int unsigned data,
    input int strb,
    input int pslverr
  );
  import "DPI-C" function int ptm_axb_ref_apb_read(
    input chandle handle,
    input longint t,
    input int addr,
    input int unsigned prdata,
    input int pslverr
  );
  import "DPI-C" function void ptm_axb_ref_link(
    input chandle handle,
    input longint t,
    input int up
  );
  import "DPI-C" function void ptm_axb_ref_s_aw(
    input chandle handle,
    input longint t,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input int lock
  );
  import "DPI-C" function void ptm_axb_ref_s_w(
    input chandle handle,
    input longint t,
    input bit [255:0] data,
    input int unsigned strb,
    input int last
  );
  import "DPI-C" function void ptm_axb_ref_s_ar(
    input chandle handle,
    input longint t,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input int lock
  );
  import "DPI-C" function int ptm_axb_ref_s_b(
    input chandle handle,
    input longint t,
    input int id,
    input int resp
  );
  import "DPI-C" function int ptm_axb_ref_s_r(
    input chandle handle,
    input longint t,
    input int id,
    input bit [255:0] data,
    input int resp,
    input int last
  );
  import "DPI-C" function int ptm_axb_ref_m_aw(
    input chandle handle,
    input longint t,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input int lock,
    input int cache,
    input int prot
  );
  import "DPI-C" function int ptm_axb_ref_m_w(
    input chandle handle,
    input longint t,
    input bit [255:0] data,
    input int unsigned strb,
    input int last
  );
  import "DPI-C" function int ptm_axb_ref_m_ar(
    input chandle handle,
    input longint t,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input int lock,
    input int cache,
    input int prot
  );
  import "DPI-C" function void ptm_axb_ref_m_b(
    input chandle handle,
    input longint t,
    input int resp
  );
  import "DPI-C" function void ptm_axb_ref_m_r(
    input chandle handle,
    input longint t,
    input bit [255:0] data,
    input int resp,
    input int last
  );
  import "DPI-C" function void ptm_axb_ref_rx_beat(
    input chandle handle,
    input longint t,
    input int sop,
    input int eop,
    input bit [127:0] hdr,
    input bit [255:0] data
  );
  import "DPI-C" function int ptm_axb_ref_tx_beat(
    input chandle handle,
    input longint t,
    input int sop,
    input int eop,
    input bit [127:0] hdr,
    input bit [255:0] data,
    input int fc_ph,
    input int fc_pd,
    input int fc_nph,
    input int fc_npd,
    input int fc_cplh,
    input int fc_cpld,
    input int fc_inf
  );
  import "DPI-C" function int ptm_axb_ref_rx_credits(
    input chandle handle,
    input longint t,
    input int ph,
    input int pd,
    input int nph,
    input int npd
  );
  import "DPI-C" function int ptm_axb_ref_rx_empty(
    input chandle handle,
    input longint t,
    input int empty
  );
  import "DPI-C" function int ptm_axb_ref_irq(
    input chandle handle,
    input longint t,
    input int irq
  );
  import "DPI-C" function int ptm_axb_ref_finish(
    input chandle handle,
    input longint t
  );

  chandle model;
  bit on;
  logic link_q;
  logic empty_q;
  logic irq_q;

  function automatic void judge(int verdict, string what);
    if (verdict != 0)
      fail($sformatf(
           "reference model, bridge %0d, %s: %s", SIDE, what, ptm_axb_ref_last_error(model)));
  endfunction

  initial begin
    on = $test$plusargs("REF");
    if (on) begin
      model = ptm_axb_ref_new(AXI_ID_W);
      ptm_axb_ref_trace(model, int'(trace));
    end
    link_q  = 1'b0;
    empty_q = 1'b0;
    irq_q   = 1'b0;
  end

  always @(posedge clk) begin
    if (!on) begin
      // no model on this run
    end else if (!rst_n) begin
      ptm_axb_ref_reset(model, cycle);
      link_q  <= 1'b0;
      empty_q <= 1'b0;
      irq_q   <= 1'b0;
    end else begin
      // inputs of this edge
      if (psel && penable && pready && pwrite)
        judge(ptm_axb_ref_apb_write(model, cycle, int'(paddr), pwdata, int'(pstrb), int'(pslverr)),
              "APB write");
      if (tl_link_up !== link_q) ptm_axb_ref_link(model, cycle, int'(tl_link_up));
      link_q <= tl_link_up;
      if (s_axi_awvalid && s_axi_awready)
        ptm_axb_ref_s_aw(model, cycle, int'(s_axi_awid), longint'(s_axi_awaddr), int'(s_axi_awlen),
                         int'(s_axi_awsize), int'(s_axi_awburst), int'(s_axi_awlock));
      if (s_axi_wvalid && s_axi_wready)
        ptm_axb_ref_s_w(model, cycle, s_axi_wdata, s_axi_wstrb, int'(s_axi_wlast));
      if (s_axi_arvalid && s_axi_arready)
        ptm_axb_ref_s_ar(model, cycle, int'(s_axi_arid), longint'(s_axi_araddr), int'(s_axi_arlen),
                         int'(s_axi_arsize), int'(s_axi_arburst), int'(s_axi_arlock));
      if (m_axi_bvalid && m_axi_bready) ptm_axb_ref_m_b(model, cycle, int'(m_axi_bresp));
      if (m_axi_rvalid && m_axi_rready)
        ptm_axb_ref_m_r(model, cycle, m_axi_rdata, int'(m_axi_rresp), int'(m_axi_rlast));
      if (tl_rx_valid)
        ptm_axb_ref_rx_beat(model, cycle, int'(tl_rx_sop), int'(tl_rx_eop), tl_rx_hdr, tl_rx_data);

      // outputs of this edge
      if (psel && penable && pready && !pwrite)
        judge(ptm_axb_ref_apb_read(model, cycle, int'(paddr), prdata, int'(pslverr)), "APB read");
      if (s_axi_bvalid && s_axi_bready)
        judge(ptm_axb_ref_s_b(model, cycle, int'(s_axi_bid), int'(s_axi_bresp)), "B");
      if (s_axi_rvalid && s_axi_rready)
        judge(ptm_axb_ref_s_r(
              model, cycle, int'(s_axi_rid), s_axi_rdata, int'(s_axi_rresp), int'(s_axi_rlast)),
              "R");
      if (m_axi_awvalid && m_axi_awready)
        judge(ptm_axb_ref_m_aw(
              model,
              cycle,
              int'(m_axi_awid),
              longint'(m_axi_awaddr),
              int'(m_axi_awlen),
              int'(m_axi_awsize),
              int'(m_axi_awburst),
              int'(m_axi_awlock),
              int'(m_axi_awcache),
              int'(m_axi_awprot)
              ), "m_axi AW");
      if (m_axi_wvalid && m_axi_wready)
        judge(ptm_axb_ref_m_w(model, cycle, m_axi_wdata, m_axi_wstrb, int'(m_axi_wlast)),
              "m_axi W");
      if (m_axi_arvalid && m_axi_arready)
        judge(ptm_axb_ref_m_ar(
              model,
              cycle,
              int'(m_axi_arid),
              longint'(m_axi_araddr),
              int'(m_axi_arlen),
              int'(m_axi_arsize),
              int'(m_axi_arburst),
              int'(m_axi_arlock),
              int'(m_axi_arcache),
              int'(m_axi_arprot)
              ), "m_axi AR");
      if (tl_tx_valid && tl_tx_ready)
        judge(ptm_axb_ref_tx_beat(
              model,
              cycle,
              int'(tl_tx_sop),
              int'(tl_tx_eop),
              tl_tx_hdr,
              tl_tx_data,
              int'(tl_tx_fc_ph),
              int'(tl_tx_fc_pd),
              int'(tl_tx_fc_nph),
              int'(tl_tx_fc_npd),
              int'(tl_tx_fc_cplh),
              int'(tl_tx_fc_cpld),
              int'(tl_tx_fc_inf)
              ), "tl_tx beat");
      if ({tl_rx_ret_ph, tl_rx_ret_pd, tl_rx_ret_nph, tl_rx_ret_npd} != '0)
        judge(ptm_axb_ref_rx_credits(
              model,
              cycle,
              int'(tl_rx_ret_ph),
              int'(tl_rx_ret_pd),
              int'(tl_rx_ret_nph),
              int'(tl_rx_ret_npd)
              ), "credit return");
      if (tl_rx_buffers_empty !== empty_q)
        judge(ptm_axb_ref_rx_empty(model, cycle, int'(tl_rx_buffers_empty)), "tl_rx_buffers_empty");
      empty_q <= tl_rx_buffers_empty;
      if (irq !== irq_q) judge(ptm_axb_ref_irq(model, cycle, int'(irq)), "irq");
      irq_q <= irq;
    end
  end

  function automatic void finish();
    if (on) judge(ptm_axb_ref_finish(model, cycle), "end of test");
  endfunction

endmodule
