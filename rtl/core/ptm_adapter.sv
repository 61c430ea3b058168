// Patmos-D2D adapter link layer top: FDI on one side, RDI on the other, APB for software
module ptm_adapter
  import ptm_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    // FDI transmit
    input  logic              fdi_lp_valid,
    input  logic [BEAT_W-1:0] fdi_lp_data,
    output logic              fdi_pl_trdy,
    input  logic              fdi_lp_dllp_valid,
    input  logic [DLLP_W-1:0] fdi_lp_dllp,
    input  logic              fdi_lp_dllp_ofc,
    output logic              fdi_pl_nio_req,

    // FDI receive
    output logic              fdi_pl_valid,
    output logic [BEAT_W-1:0] fdi_pl_data,
    output logic              fdi_pl_dllp_valid,
    output logic [DLLP_W-1:0] fdi_pl_dllp,
    output logic              fdi_pl_dllp_ofc,
    output logic [       1:0] fdi_pl_state_sts,

    // RDI
    output logic              rdi_lp_valid,
    output logic [BEAT_W-1:0] rdi_lp_data,
    input  logic              rdi_pl_trdy,
    input  logic              rdi_pl_valid,
    input  logic [BEAT_W-1:0] rdi_pl_data,
    input  logic [       1:0] rdi_pl_state_sts,
    output logic [       1:0] rdi_lp_state_req,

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

  ptm_ctrl_if ctrl_bus ();
  ptm_event_if events ();
  ptm_ingress_if ingress ();
  ptm_txbeat_if txbeat ();
  ptm_pick_if dllp_pick ();
  ptm_ack_if ack ();
  ptm_rxflit_if rxflit ();

  ptm_fdi_tx u_fdi_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl_bus.unit),
      .ev          (events.fdi_tx_src),
      .out         (ingress.src),
      .fdi_lp_valid(fdi_lp_valid),
      .fdi_lp_data (fdi_lp_data),
      .fdi_pl_trdy (fdi_pl_trdy)
  );

  ptm_dllp_tx #(
      .DLLP_W(DLLP_W)
  ) u_dllp_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl             (ctrl_bus.unit),
      .ev               (events.dllp_tx_src),
      .pick             (dllp_pick.store),
      .fdi_lp_dllp_valid(fdi_lp_dllp_valid),
      .fdi_lp_dllp      (fdi_lp_dllp),
      .fdi_lp_dllp_ofc  (fdi_lp_dllp_ofc),
      .fdi_pl_nio_req   (fdi_pl_nio_req)
  );

  ptm_retry u_retry (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl_bus.unit),
      .ev     (events.retry_src),
      .in     (ingress.dst),
      .out    (txbeat.src),
      .ack    (ack.tx),
      .waiting(dllp_pick.waiting)
  );

  ptm_rdi_tx u_rdi_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl_bus.unit),
      .ev          (events.rdi_tx_src),
      .in          (txbeat.dst),
      .pick        (dllp_pick.picker),
      .rdi_lp_valid(rdi_lp_valid),
      .rdi_lp_data (rdi_lp_data),
      .rdi_pl_trdy (rdi_pl_trdy)
  );

  ptm_rdi_rx u_rdi_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl_bus.unit),
      .ev          (events.rdi_rx_src),
      .ack         (ack.rx),
      .out         (rxflit.src),
      .rdi_pl_valid(rdi_pl_valid),
      .rdi_pl_data (rdi_pl_data)
  );

  ptm_dlp_rx #(
      .DLLP_W(DLLP_W)
  ) u_dlp_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl             (ctrl_bus.unit),
      .ev               (events.dlp_rx_src),
      .in               (rxflit.dst),
      .fdi_pl_valid     (fdi_pl_valid),
      .fdi_pl_data      (fdi_pl_data),
      .fdi_pl_dllp_valid(fdi_pl_dllp_valid),
      .fdi_pl_dllp      (fdi_pl_dllp),
      .fdi_pl_dllp_ofc  (fdi_pl_dllp_ofc)
  );

  ptm_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl_bus.ctrl),
      .ev              (events.ctrl),
      .rdi_pl_state_sts(rdi_pl_state_sts),
      .rdi_lp_state_req(rdi_lp_state_req),
      .fdi_pl_state_sts(fdi_pl_state_sts),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq)
  );

endmodule
