// Two-stack arbiter top: two stack FDIs on one side, the adapter's FDI on the other, APB
module ptm_stack_arb
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    // stack 0 transmit
    input  logic              s0_lp_valid,
    input  logic [BEAT_W-1:0] s0_lp_data,
    output logic              s0_pl_trdy,
    input  logic              s0_lp_dllp_valid,
    input  logic [DLLP_W-1:0] s0_lp_dllp,
    input  logic              s0_lp_dllp_ofc,
    output logic              s0_pl_nio_req,

    // stack 0 receive
    output logic              s0_pl_valid,
    output logic [BEAT_W-1:0] s0_pl_data,
    output logic              s0_pl_dllp_valid,
    output logic [DLLP_W-1:0] s0_pl_dllp,
    output logic              s0_pl_dllp_ofc,
    output logic [       1:0] s0_pl_state_sts,

    // stack 1 transmit
    input  logic              s1_lp_valid,
    input  logic [BEAT_W-1:0] s1_lp_data,
    output logic              s1_pl_trdy,
    input  logic              s1_lp_dllp_valid,
    input  logic [DLLP_W-1:0] s1_lp_dllp,
    input  logic              s1_lp_dllp_ofc,
    output logic              s1_pl_nio_req,

    // stack 1 receive
    output logic              s1_pl_valid,
    output logic [BEAT_W-1:0] s1_pl_data,
    output logic              s1_pl_dllp_valid,
    output logic [DLLP_W-1:0] s1_pl_dllp,
    output logic              s1_pl_dllp_ofc,
    output logic [       1:0] s1_pl_state_sts,

    // adapter FDI
    output logic              ad_lp_valid,
    output logic [BEAT_W-1:0] ad_lp_data,
    input  logic              ad_pl_trdy,
    output logic              ad_lp_dllp_valid,
    output logic [DLLP_W-1:0] ad_lp_dllp,
    output logic              ad_lp_dllp_ofc,
    input  logic              ad_pl_nio_req,
    input  logic              ad_pl_valid,
    input  logic [BEAT_W-1:0] ad_pl_data,
    input  logic              ad_pl_dllp_valid,
    input  logic [DLLP_W-1:0] ad_pl_dllp,
    input  logic              ad_pl_dllp_ofc,
    input  logic [       1:0] ad_pl_state_sts,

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

  ptm_arb_cfg_if cfg ();
  ptm_arb_event_if events ();
  ptm_arb_msg_if msg ();
  ptm_arb_flit_if flit_0 ();
  ptm_arb_flit_if flit_1 ();

  // per-stack port groups
  logic [STACKS-1:0] lp_dllp_valid;
  logic [DLLP_W-1:0] lp_dllp       [STACKS];
  logic [STACKS-1:0] lp_dllp_ofc;
  logic [STACKS-1:0] pl_valid;
  logic [BEAT_W-1:0] pl_data       [STACKS];
  logic [STACKS-1:0] pl_dllp_valid;
  logic [DLLP_W-1:0] pl_dllp       [STACKS];
  logic [STACKS-1:0] pl_dllp_ofc;
  logic [       1:0] pl_state_sts  [STACKS];
  logic [STACKS-1:0] pl_nio_req;

  assign lp_dllp_valid = {s1_lp_dllp_valid, s0_lp_dllp_valid};
  assign lp_dllp[0] = s0_lp_dllp;
  assign lp_dllp[1] = s1_lp_dllp;
  assign lp_dllp_ofc = {s1_lp_dllp_ofc, s0_lp_dllp_ofc};

  assign s0_pl_valid = pl_valid[0];
  assign s0_pl_data = pl_data[0];
  assign s0_pl_dllp_valid = pl_dllp_valid[0];
  assign s0_pl_dllp = pl_dllp[0];
  assign s0_pl_dllp_ofc = pl_dllp_ofc[0];
  assign s0_pl_state_sts = pl_state_sts[0];
  assign s0_pl_nio_req = pl_nio_req[0];
  assign s1_pl_valid = pl_valid[1];
  assign s1_pl_data = pl_data[1];
  assign s1_pl_dllp_valid = pl_dllp_valid[1];
  assign s1_pl_dllp = pl_dllp[1];
  assign s1_pl_dllp_ofc = pl_dllp_ofc[1];
  assign s1_pl_state_sts = pl_state_sts[1];
  assign s1_pl_nio_req = pl_nio_req[1];

  ptm_arb_ingress #(
      .STACK(0)
  ) u_ingress_0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .ev      (events.ingress_src),
      .out     (flit_0.src),
      .lp_valid(s0_lp_valid),
      .lp_data (s0_lp_data),
      .pl_trdy (s0_pl_trdy)
  );

  ptm_arb_ingress #(
      .STACK(1)
  ) u_ingress_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .ev      (events.ingress_src),
      .out     (flit_1.src),
      .lp_valid(s1_lp_valid),
      .lp_data (s1_lp_data),
      .pl_trdy (s1_pl_trdy)
  );

  ptm_arb_flit_tx u_flit_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.unit),
      .ev             (events.flit_tx_src),
      .msg            (msg.tx),
      .in_0           (flit_0.dst),
      .in_1           (flit_1.dst),
      .ad_pl_state_sts(ad_pl_state_sts),
      .ad_lp_valid    (ad_lp_valid),
      .ad_lp_data     (ad_lp_data),
      .ad_pl_trdy     (ad_pl_trdy)
  );

  ptm_arb_dllp_tx #(
      .DLLP_W(DLLP_W)
  ) u_dllp_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg.unit),
      .ev              (events.dllp_tx_src),
      .lp_dllp_valid   (lp_dllp_valid),
      .lp_dllp         (lp_dllp),
      .lp_dllp_ofc     (lp_dllp_ofc),
      .ad_pl_state_sts (ad_pl_state_sts),
      .ad_lp_dllp_valid(ad_lp_dllp_valid),
      .ad_lp_dllp      (ad_lp_dllp),
      .ad_lp_dllp_ofc  (ad_lp_dllp_ofc)
  );

  ptm_arb_rx #(
      .DLLP_W(DLLP_W)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg.unit),
      .ev              (events.rx_src),
      .msg             (msg.rx),
      .ad_pl_state_sts (ad_pl_state_sts),
      .ad_pl_valid     (ad_pl_valid),
      .ad_pl_data      (ad_pl_data),
      .ad_pl_dllp_valid(ad_pl_dllp_valid),
      .ad_pl_dllp      (ad_pl_dllp),
      .ad_pl_dllp_ofc  (ad_pl_dllp_ofc),
      .pl_valid        (pl_valid),
      .pl_data         (pl_data),
      .pl_dllp_valid   (pl_dllp_valid),
      .pl_dllp         (pl_dllp),
      .pl_dllp_ofc     (pl_dllp_ofc)
  );

  ptm_arb_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.ctrl),
      .ev             (events.ctrl),
      .msg            (msg.ctrl),
      .ad_pl_state_sts(ad_pl_state_sts),
      .ad_pl_nio_req  (ad_pl_nio_req),
      .pl_state_sts   (pl_state_sts),
      .pl_nio_req     (pl_nio_req),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

endmodule
