// Two stacks per end, two arbiters and two adapters, looped through the RDI channel model
module ptm_sys_tb
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
  import ptm_sys_pkg::*;
#(
    parameter int DLLP_W = 16
);

  localparam int ADAPTER = 0;
  localparam int ARBITER = 1;

  logic clk = 1'b0;
  logic rst_n[2] = '{1'b0, 1'b0};

  always #1 clk = !clk;
  always @(negedge clk) cycle++;

  // stack ports, by end and stack
  logic s_lp_valid[2][2];
  beat_t s_lp_data[2][2];
  logic s_pl_trdy[2][2];
  logic s_lp_dllp_valid[2][2];
  logic [DLLP_W-1:0] s_lp_dllp[2][2];
  logic s_lp_dllp_ofc[2][2];
  logic s_pl_nio_req[2][2];
  logic s_pl_valid[2][2];
  beat_t s_pl_data[2][2];
  logic s_pl_dllp_valid[2][2];
  logic [DLLP_W-1:0] s_pl_dllp[2][2];
  logic s_pl_dllp_ofc[2][2];
  logic [1:0] s_pl_state_sts[2][2];

  // arbiter to adapter, by end
  logic ad_lp_valid[2];
  beat_t ad_lp_data[2];
  logic ad_pl_trdy[2];
  logic ad_lp_dllp_valid[2];
  logic [DLLP_W-1:0] ad_lp_dllp[2];
  logic ad_lp_dllp_ofc[2];
  logic ad_pl_nio_req[2];
  logic ad_pl_valid[2];
  beat_t ad_pl_data[2];
  logic ad_pl_dllp_valid[2];
  logic [DLLP_W-1:0] ad_pl_dllp[2];
  logic ad_pl_dllp_ofc[2];
  logic [1:0] ad_pl_state_sts[2];

  // the adapter's receive outputs, before the message injection
  logic adp_pl_valid[2];
  beat_t adp_pl_data[2];

  // adapter RDI
  logic rdi_lp_valid[2];
  beat_t rdi_lp_data[2];
  logic rdi_pl_trdy[2];
  logic rdi_pl_valid[2];
  beat_t rdi_pl_data[2];
  logic [1:0] rdi_pl_state_sts[2];
  logic [1:0] rdi_lp_state_req[2];

  // APB, one port per block: 2 * end + ADAPTER or ARBITER
  logic psel[4] = '{4{1'b0}};
  logic penable[4] = '{4{1'b0}};
  logic pwrite[4] = '{4{1'b0}};
  logic [11:0] paddr[4] = '{4{12'h0}};
  logic [31:0] pwdata[4] = '{4{32'h0}};
  logic [3:0] pstrb[4] = '{4{4'hF}};
  logic [31:0] prdata[4];
  logic pready[4];
  logic pslverr[4];
  logic irq[4];

  for (genvar side = 0; side < 2; side++) begin : g_end
    ptm_stack_arb #(
        .DLLP_W(DLLP_W)
    ) u_arb (
        .clk             (clk),
        .rst_n           (rst_n[side]),
        .s0_lp_valid     (s_lp_valid[side][0]),
        .s0_lp_data      (s_lp_data[side][0]),
        .s0_pl_trdy      (s_pl_trdy[side][0]),
        .s0_lp_dllp_valid(s_lp_dllp_valid[side][0]),
        .s0_lp_dllp      (s_lp_dllp[side][0]),
        .s0_lp_dllp_ofc  (s_lp_dllp_ofc[side][0]),
        .s0_pl_nio_req   (s_pl_nio_req[side][0]),
        .s0_pl_valid     (s_pl_valid[side][0]),
        .s0_pl_data      (s_pl_data[side][0]),
        .s0_pl_dllp_valid(s_pl_dllp_valid[side][0]),
        .s0_pl_dllp      (s_pl_dllp[side][0]),
        .s0_pl_dllp_ofc  (s_pl_dllp_ofc[side][0]),
        .s0_pl_state_sts (s_pl_state_sts[side][0]),
        .s1_lp_valid     (s_lp_valid[side][1]),
        .s1_lp_data      (s_lp_data[side][1]),
        .s1_pl_trdy      (s_pl_trdy[side][1]),
        .s1_lp_dllp_valid(s_lp_dllp_valid[side][1]),
        .s1_lp_dllp      (s_lp_dllp[side][1]),
        .s1_lp_dllp_ofc  (s_lp_dllp_ofc[side][1]),
        .s1_pl_nio_req   (s_pl_nio_req[side][1]),
        .s1_pl_valid     (s_pl_valid[side][1]),
        .s1_pl_data      (s_pl_data[side][1]),
        .s1_pl_dllp_valid(s_pl_dllp_valid[side][1]),
        .s1_pl_dllp      (s_pl_dllp[side][1]),
        .s1_pl_dllp_ofc  (s_pl_dllp_ofc[side][1]),
        .s1_pl_state_sts (s_pl_state_sts[side][1]),
        .ad_lp_valid     (ad_lp_valid[side]),
        .ad_lp_data      (ad_lp_data[side]),
        .ad_pl_trdy      (ad_pl_trdy[side]),
        .ad_lp_dllp_valid(ad_lp_dllp_valid[side]),
        .ad_lp_dllp      (ad_lp_dllp[side]),
        .ad_lp_dllp_ofc  (ad_lp_dllp_ofc[side]),
        .ad_pl_nio_req   (ad_pl_nio_req[side]),
        .ad_pl_valid     (ad_pl_valid[side]),
        .ad_pl_data      (ad_pl_data[side]),
        .ad_pl_dllp_valid(ad_pl_dllp_valid[side]),
        .ad_pl_dllp      (ad_pl_dllp[side]),
        .ad_pl_dllp_ofc  (ad_pl_dllp_ofc[side]),
        .ad_pl_state_sts (ad_pl_state_sts[side]),
        .psel            (psel[2*side+ARBITER]),
        .penable         (penable[2*side+ARBITER]),
        .pwrite          (pwrite[2*side+ARBITER]),
        .paddr           (paddr[2*side+ARBITER]),
        .pwdata          (pwdata[2*side+ARBITER]),
        .pstrb           (pstrb[2*side+ARBITER]),
        .prdata          (prdata[2*side+ARBITER]),
        .pready          (pready[2*side+ARBITER]),
        .pslverr         (pslverr[2*side+ARBITER]),
        .irq             (irq[2*side+ARBITER])
    );

    ptm_adapter #(
        .DLLP_W(DLLP_W)
    ) u_adapter (
        .clk              (clk),
        .rst_n            (rst_n[side]),
        .fdi_lp_valid     (ad_lp_valid[side]),
        .fdi_lp_data      (ad_lp_data[side]),
        .fdi_pl_trdy      (ad_pl_trdy[side]),
        .fdi_lp_dllp_valid(ad_lp_dllp_valid[side]),
        .fdi_lp_dllp      (ad_lp_dllp[side]),
        .fdi_lp_dllp_ofc  (ad_lp_dllp_ofc[side]),
        .fdi_pl_nio_req   (ad_pl_nio_req[side]),
        .fdi_pl_valid     (adp_pl_valid[side]),
        .fdi_pl_data      (adp_pl_data[side]),
        .fdi_pl_dllp_valid(ad_pl_dllp_valid[side]),
        .fdi_pl_dllp      (ad_pl_dllp[side]),
        .fdi_pl_dllp_ofc  (ad_pl_dllp_ofc[side]),
        .fdi_pl_state_sts (ad_pl_state_sts[side]),
        .rdi_lp_valid     (rdi_lp_valid[side]),
        .rdi_lp_data      (rdi_lp_data[side]),
        .rdi_pl_trdy      (rdi_pl_trdy[side]),
        .rdi_pl_valid     (rdi_pl_valid[side]),
        .rdi_pl_data      (rdi_pl_data[side]),
        .rdi_pl_state_sts (rdi_pl_state_sts[side]),
        .rdi_lp_state_req (rdi_lp_state_req[side]),
        .psel             (psel[2*side+ADAPTER]),
        .penable          (penable[2*side+ADAPTER]),
        .pwrite           (pwrite[2*side+ADAPTER]),
        .paddr            (paddr[2*side+ADAPTER]),
        .pwdata           (pwdata[2*side+ADAPTER]),
        .pstrb            (pstrb[2*side+ADAPTER]),
        .prdata           (prdata[2*side+ADAPTER]),
        .pready           (pready[2*side+ADAPTER]),
        .pslverr          (pslverr[2*side+ADAPTER]),
        .irq              (irq[2*side+ADAPTER])
    );

    for (genvar stack = 0; stack < 2; stack++) begin : g_stack
      ptm_sys_stack_driver #(
          .SIDE  (side),
          .STACK (stack),
          .DLLP_W(DLLP_W)
      ) u_driver (
          .clk          (clk),
          .rst_n        (rst_n[side]),
          .state        (s_pl_state_sts[side][stack]),
          .lp_valid     (s_lp_valid[side][stack]),
          .lp_data      (s_lp_data[side][stack]),
          .pl_trdy      (s_pl_trdy[side][stack]),
          .lp_dllp_valid(s_lp_dllp_valid[side][stack]),
          .lp_dllp      (s_lp_dllp[side][stack]),
          .lp_dllp_ofc  (s_lp_dllp_ofc[side][stack]),
          .pl_nio_req   (s_pl_nio_req[side][stack])
      );

      ptm_sys_stack_monitor #(
          .SIDE  (side),
          .STACK (stack),
          .DLLP_W(DLLP_W)
      ) u_monitor (
          .clk          (clk),
          .rst_n        (rst_n[side]),
          .state        (s_pl_state_sts[side][stack]),
          .pl_trdy      (s_pl_trdy[side][stack]),
          .pl_nio_req   (s_pl_nio_req[side][stack]),
          .pl_valid     (s_pl_valid[side][stack]),
          .pl_data      (s_pl_data[side][stack]),
          .pl_dllp_valid(s_pl_dllp_valid[side][stack]),
          .pl_dllp      (s_pl_dllp[side][stack]),
          .pl_dllp_ofc  (s_pl_dllp_ofc[side][stack]),
          .ad_state     (ad_pl_state_sts[side]),
          .ad_nio_req   (ad_pl_nio_req[side])
      );
    end

    ptm_sys_fdi_tap #(
        .SIDE  (side),
        .DLLP_W(DLLP_W)
    ) u_tap (
        .clk          (clk),
        .rst_n        (rst_n[side]),
        .ad_state     (ad_pl_state_sts[side]),
        .lp_valid     (ad_lp_valid[side]),
        .lp_data      (ad_lp_data[side]),
        .pl_trdy      (ad_pl_trdy[side]),
        .lp_dllp_valid(ad_lp_dllp_valid[side]),
        .lp_dllp      (ad_lp_dllp[side]),
        .lp_dllp_ofc  (ad_lp_dllp_ofc[side]),
        .pl_valid     (ad_pl_valid[side]),
        .pl_data      (ad_pl_data[side]),
        .pl_dllp_valid(ad_pl_dllp_valid[side]),
        .pl_dllp      (ad_pl_dllp[side]),
        .pl_dllp_ofc  (ad_pl_dllp_ofc[side])
    );

    ptm_tb_monitor #(
        .SIDE  (side),
        .DLLP_W(DLLP_W)
    ) u_adapter_monitor (
        .clk              (clk),
        .rst_n            (rst_n[side]),
        .state            (ad_pl_state_sts[side]),
        .lp_dllp_valid    (ad_lp_dllp_valid[side]),
        .lp_dllp          (ad_lp_dllp[side]),
        .lp_dllp_ofc      (ad_lp_dllp_ofc[side]),
        .rdi_lp_valid     (rdi_lp_valid[side]),
        .rdi_lp_data      (rdi_lp_data[side]),
        .rdi_pl_trdy      (rdi_pl_trdy[side]),
        .rdi_pl_valid     (rdi_pl_valid[side]),
        .rdi_pl_data      (rdi_pl_data[side]),
        .fdi_pl_valid     (adp_pl_valid[side]),
        .fdi_pl_data      (adp_pl_data[side]),
        .fdi_pl_dllp_valid(ad_pl_dllp_valid[side]),
        .fdi_pl_dllp      (ad_pl_dllp[side]),
        .fdi_pl_dllp_ofc  (ad_pl_dllp_ofc[side])
    );

    ptm_sys_vlink_model #(
        .SIDE(side)
    ) u_vlink_model (
        .clk     (clk),
        .rst_n   (rst_n[side]),
        .ad_state(ad_pl_state_sts[side]),
        .state_0 (s_pl_state_sts[side][0]),
        .state_1 (s_pl_state_sts[side][1]),
        .psel    (psel[2*side+ARBITER]),
        .penable (penable[2*side+ARBITER]),
        .pwrite  (pwrite[2*side+ARBITER]),
        .paddr   (paddr[2*side+ARBITER]),
        .pwdata  (pwdata[2*side+ARBITER]),
        .pstrb   (pstrb[2*side+ARBITER]),
        .pready  (pready[2*side+ARBITER]),
        .lp_valid(ad_lp_valid[side]),
        .lp_data (ad_lp_data[side]),
        .pl_trdy (ad_pl_trdy[side]),
        .pl_valid(ad_pl_valid[side]),
        .pl_data (ad_pl_data[side])
    );

    // A message flit may be put in place of a data flit that the adapter delivers, as a faulty
    // far arbiter would send it, and the data flit then counts as delivered. The adapter's
    // outputs are copied at the falling edge, so the arbiter samples them as registered.
    bit inject_beat1;
    bit in_beat_one;
    always @(negedge clk) begin
      ad_pl_valid[side] = adp_pl_valid[side];
      ad_pl_data[side]  = adp_pl_data[side];
      if (!rst_n[side] || !adp_pl_valid[side]) begin
        in_beat_one  = 1'b0;
        inject_beat1 = 1'b0;
      end else if (in_beat_one) begin
        if (inject_beat1) ad_pl_data[side] = '0;
        in_beat_one  = 1'b0;
        inject_beat1 = 1'b0;
      end else begin
        if (inject_now(side, adp_pl_data[side])) begin
          ad_pl_data[side] = message_beat(side);
          injected_flit(side, adp_pl_data[side]);
          inject_beat1 = 1'b1;
        end
        in_beat_one = 1'b1;
      end
    end

    // The arbiter's APB port and irq in reset
    bit low_before;
    always @(posedge clk) begin
      if (!rst_n[side] && cycle > 2 && pready[2*side+ARBITER] !== 1'b0)
        tb_error($sformatf("end %s: the arbiter's pready is high in reset", end_name(side)));
      if (low_before && irq[2*side+ARBITER] !== 1'b0)
        tb_error($sformatf("end %s: the arbiter's irq is high after a reset edge",
                           end_name(side)));
      low_before = !rst_n[side];
    end
  end

  ptm_tb_link u_link (
      .clk           (clk),
      .a_lp_valid    (rdi_lp_valid[END_A]),
      .a_lp_data     (rdi_lp_data[END_A]),
      .a_pl_trdy     (rdi_pl_trdy[END_A]),
      .a_pl_valid    (rdi_pl_valid[END_A]),
      .a_pl_data     (rdi_pl_data[END_A]),
      .a_pl_state_sts(rdi_pl_state_sts[END_A]),
      .a_lp_state_req(rdi_lp_state_req[END_A]),
      .b_lp_valid    (rdi_lp_valid[END_B]),
      .b_lp_data     (rdi_lp_data[END_B]),
      .b_pl_trdy     (rdi_pl_trdy[END_B]),
      .b_pl_valid    (rdi_pl_valid[END_B]),
      .b_pl_data     (rdi_pl_data[END_B]),
      .b_pl_state_sts(rdi_pl_state_sts[END_B]),
      .b_lp_state_req(rdi_lp_state_req[END_B])
  );

  // stack states as they change
  logic [1:0] shown[2][2];
  always @(posedge clk)
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) begin
        if (s_pl_state_sts[side][stack] !== shown[side][stack] && rst_n[side])
          $display("cycle %0d: stack %0d of %s shows %s", cycle, stack, end_name(side),
                   state_name(s_pl_state_sts[side][stack]));
        shown[side][stack] = s_pl_state_sts[side][stack];
      end

  `include "ptm_sys_apb.svh"
  `include "ptm_sys_checks.svh"
  `include "ptm_sys_tests.svh"

  // Starts the run, picks the test and reports.
  initial begin
    string test;
    real ber;
    int width;

    #1;
    if (!$value$plusargs("TEST=%s", test)) test = "stack_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("RTT=%d", rtt)) rtt = 100;
    ber_given = $value$plusargs("BER=%f", ber);
    if (ber_given) ber_ppm = int'(ber * 1.0e6);
    if ($value$plusargs("DLLP_W=%d", width) && width != DLLP_W)
      $fatal(1, "+DLLP_W=%0d asks for a build with DLLP_W %0d, this one has %0d", width, width,
             DLLP_W);
    trace = $test$plusargs("TRACE");
    if (rtt < 8) $fatal(1, "RTT below 8 is not modelled");
    model[SIDE_A] = ptm_ref_new("A to B");
    model[SIDE_B] = ptm_ref_new("B to A");
    ptm_ref_pair(model[SIDE_A], model[SIDE_B]);
    map_model[END_A] = ptm_arb_ref_new(DLLP_W);
    map_model[END_B] = ptm_arb_ref_new(DLLP_W);
    stack_defaults();
    clear_scoreboard();
    clear_measurements();
    clear_measurements_sys();
    $display("test %s, seed %0d, RTT %0d, flit error rate %0d ppm, DLLP_W %0d", test, seed, rtt,
             ber_ppm, DLLP_W);
    run_test(test);
    finish(test);
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400000;
    wait (cycle >= limit);
    $fatal(1, "TEST did not finish within %0d cycles", limit);
  end

endmodule
