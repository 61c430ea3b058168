// Stack arbiter between two stack drivers and a model of the adapter's FDI
module ptm_arb_tb
  import ptm_pkg::*;
  import ptm_arb_tb_pkg::*;
#(
    parameter int DLLP_W = 16
);

  localparam int DLLP_BEATS = 32 / DLLP_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;
  always @(negedge clk) cycle++;

  // stack ports, index = stack
  logic s_lp_valid[2];
  beat_t s_lp_data[2];
  logic s_pl_trdy[2];
  logic s_lp_dllp_valid[2];
  logic [DLLP_W-1:0] s_lp_dllp[2];
  logic s_lp_dllp_ofc[2];
  logic s_pl_nio_req[2];
  logic s_pl_valid[2];
  beat_t s_pl_data[2];
  logic s_pl_dllp_valid[2];
  logic [DLLP_W-1:0] s_pl_dllp[2];
  logic s_pl_dllp_ofc[2];
  logic [1:0] s_pl_state_sts[2];

  // adapter ports
  logic ad_lp_valid;
  beat_t ad_lp_data;
  logic ad_pl_trdy;
  logic ad_lp_dllp_valid;
  logic [DLLP_W-1:0] ad_lp_dllp;
  logic ad_lp_dllp_ofc;
  logic ad_pl_nio_req;
  logic ad_pl_valid;
  beat_t ad_pl_data;
  logic ad_pl_dllp_valid;
  logic [DLLP_W-1:0] ad_pl_dllp;
  logic ad_pl_dllp_ofc;
  logic [1:0] ad_pl_state_sts;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

`ifdef PTM_NETLIST
  // the synthesized netlist is built at DLLP_W 16 and has no parameters
  ptm_stack_arb u_dut (
`else
  ptm_stack_arb #(
      .DLLP_W(DLLP_W)
  ) u_dut (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .s0_lp_valid     (s_lp_valid[0]),
      .s0_lp_data      (s_lp_data[0]),
      .s0_pl_trdy      (s_pl_trdy[0]),
      .s0_lp_dllp_valid(s_lp_dllp_valid[0]),
      .s0_lp_dllp      (s_lp_dllp[0]),
      .s0_lp_dllp_ofc  (s_lp_dllp_ofc[0]),
      .s0_pl_nio_req   (s_pl_nio_req[0]),
      .s0_pl_valid     (s_pl_valid[0]),
      .s0_pl_data      (s_pl_data[0]),
      .s0_pl_dllp_valid(s_pl_dllp_valid[0]),
      .s0_pl_dllp      (s_pl_dllp[0]),
      .s0_pl_dllp_ofc  (s_pl_dllp_ofc[0]),
      .s0_pl_state_sts (s_pl_state_sts[0]),
      .s1_lp_valid     (s_lp_valid[1]),
      .s1_lp_data      (s_lp_data[1]),
      .s1_pl_trdy      (s_pl_trdy[1]),
      .s1_lp_dllp_valid(s_lp_dllp_valid[1]),
      .s1_lp_dllp      (s_lp_dllp[1]),
      .s1_lp_dllp_ofc  (s_lp_dllp_ofc[1]),
      .s1_pl_nio_req   (s_pl_nio_req[1]),
      .s1_pl_valid     (s_pl_valid[1]),
      .s1_pl_data      (s_pl_data[1]),
      .s1_pl_dllp_valid(s_pl_dllp_valid[1]),
      .s1_pl_dllp      (s_pl_dllp[1]),
      .s1_pl_dllp_ofc  (s_pl_dllp_ofc[1]),
      .s1_pl_state_sts (s_pl_state_sts[1]),
      .ad_lp_valid     (ad_lp_valid),
      .ad_lp_data      (ad_lp_data),
      .ad_pl_trdy      (ad_pl_trdy),
      .ad_lp_dllp_valid(ad_lp_dllp_valid),
      .ad_lp_dllp      (ad_lp_dllp),
      .ad_lp_dllp_ofc  (ad_lp_dllp_ofc),
      .ad_pl_nio_req   (ad_pl_nio_req),
      .ad_pl_valid     (ad_pl_valid),
      .ad_pl_data      (ad_pl_data),
      .ad_pl_dllp_valid(ad_pl_dllp_valid),
      .ad_pl_dllp      (ad_pl_dllp),
      .ad_pl_dllp_ofc  (ad_pl_dllp_ofc),
      .ad_pl_state_sts (ad_pl_state_sts),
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

  for (genvar s = 0; s < 2; s++) begin : g_stack
    ptm_arb_tb_stack #(
        .STACK (s),
        .DLLP_W(DLLP_W)
    ) u_stack (
        .clk          (clk),
        .rst_n        (rst_n),
        .state        (s_pl_state_sts[s]),
        .lp_valid     (s_lp_valid[s]),
        .lp_data      (s_lp_data[s]),
        .pl_trdy      (s_pl_trdy[s]),
        .lp_dllp_valid(s_lp_dllp_valid[s]),
        .lp_dllp      (s_lp_dllp[s]),
        .lp_dllp_ofc  (s_lp_dllp_ofc[s]),
        .pl_nio_req   (s_pl_nio_req[s]),
        .pl_valid     (s_pl_valid[s]),
        .pl_data      (s_pl_data[s]),
        .pl_dllp_valid(s_pl_dllp_valid[s]),
        .pl_dllp      (s_pl_dllp[s]),
        .pl_dllp_ofc  (s_pl_dllp_ofc[s])
    );
  end

  ptm_arb_tb_adapter #(
      .DLLP_W(DLLP_W)
  ) u_adapter (
      .clk          (clk),
      .rst_n        (rst_n),
      .lp_valid     (ad_lp_valid),
      .lp_data      (ad_lp_data),
      .pl_trdy      (ad_pl_trdy),
      .lp_dllp_valid(ad_lp_dllp_valid),
      .lp_dllp      (ad_lp_dllp),
      .lp_dllp_ofc  (ad_lp_dllp_ofc),
      .pl_nio_req   (ad_pl_nio_req),
      .pl_valid     (ad_pl_valid),
      .pl_data      (ad_pl_data),
      .pl_dllp_valid(ad_pl_dllp_valid),
      .pl_dllp      (ad_pl_dllp),
      .pl_dllp_ofc  (ad_pl_dllp_ofc),
      .pl_state_sts (ad_pl_state_sts)
  );

  ptm_arb_tb_scoreboard #(
      .DLLP_W(DLLP_W)
  ) u_scoreboard (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_lp_valid      (s_lp_valid),
      .s_lp_data       (s_lp_data),
      .s_pl_trdy       (s_pl_trdy),
      .s_lp_dllp_valid (s_lp_dllp_valid),
      .s_lp_dllp       (s_lp_dllp),
      .s_lp_dllp_ofc   (s_lp_dllp_ofc),
      .s_pl_nio_req    (s_pl_nio_req),
      .s_pl_valid      (s_pl_valid),
      .s_pl_data       (s_pl_data),
      .s_pl_dllp_valid (s_pl_dllp_valid),
      .s_pl_dllp       (s_pl_dllp),
      .s_pl_dllp_ofc   (s_pl_dllp_ofc),
      .s_pl_state_sts  (s_pl_state_sts),
      .ad_lp_valid     (ad_lp_valid),
      .ad_lp_data      (ad_lp_data),
      .ad_pl_trdy      (ad_pl_trdy),
      .ad_lp_dllp_valid(ad_lp_dllp_valid),
      .ad_lp_dllp      (ad_lp_dllp),
      .ad_lp_dllp_ofc  (ad_lp_dllp_ofc),
      .ad_pl_nio_req   (ad_pl_nio_req),
      .ad_pl_valid     (ad_pl_valid),
      .ad_pl_data      (ad_pl_data),
      .ad_pl_dllp_valid(ad_pl_dllp_valid),
      .ad_pl_dllp      (ad_pl_dllp),
      .ad_pl_dllp_ofc  (ad_pl_dllp_ofc),
      .ad_pl_state_sts (ad_pl_state_sts),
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

  `include "ptm_arb_tb_tasks.svh"
  `include "ptm_arb_tb_cases.svh"

  // watchdog
  longint limit = 400_000;
  always @(negedge clk) begin
    if (cycle > limit) $fatal(1, "TEST did not finish within %0d cycles", limit);
  end

  initial begin
    string test;
    int width;
    if (!$value$plusargs("TEST=%s", test)) test = "arb_smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("LIMIT=%d", limit));
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("DLLP_W=%d", width) && width != DLLP_W)
      $fatal(1, "+DLLP_W=%0d asks for a build with DLLP_W %0d, this one has %0d", width, width,
             DLLP_W);
    load_header();
    model = ptm_arb_ref_new(DLLP_W);
    far_map = ptm_arb_ref_new(DLLP_W);
    ptm_arb_ref_trace(model, int'(trace));
    defaults();
    $display("TEST %s seed %0d DLLP_W %0d", test, seed, DLLP_W);
    run_case(test);
    finish_test(test);
  end

endmodule
