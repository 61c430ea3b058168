// Gate-level reset check of the stack arbiter: the synthesized netlist starts from X, and from
// the first cycle after rst_n rises every control output must be known
module ptm_arb_gls_reset_tb;
  import ptm_pkg::*;
  import ptm_arb_pkg::*;

  localparam int DLLP_W = 16;
  localparam int RESET_CYCLES = 3;
  localparam int CHECK_CYCLES = 200;
  localparam int ENABLE_AT = 10;  // an APB write enables both stacks in this cycle and the next
  localparam int ACTIVE_AT = 20;  // the adapter reports Active from this cycle on
  localparam int LOOP_DELAY = 4;  // cycles from ad_lp_* back to ad_pl_*

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // stack ports
  logic s0_lp_valid = 1'b0, s1_lp_valid = 1'b0;
  logic [BEAT_W-1:0] s0_lp_data, s1_lp_data;
  logic s0_lp_dllp_valid = 1'b0, s1_lp_dllp_valid = 1'b0;
  logic [DLLP_W-1:0] s0_lp_dllp = '0, s1_lp_dllp = '0;
  logic s0_lp_dllp_ofc = 1'b0, s1_lp_dllp_ofc = 1'b0;
  logic s0_pl_trdy, s1_pl_trdy, s0_pl_nio_req, s1_pl_nio_req;
  logic s0_pl_valid, s1_pl_valid, s0_pl_dllp_valid, s1_pl_dllp_valid;
  logic [BEAT_W-1:0] s0_pl_data, s1_pl_data;
  logic [DLLP_W-1:0] s0_pl_dllp, s1_pl_dllp;
  logic s0_pl_dllp_ofc, s1_pl_dllp_ofc;
  logic [1:0] s0_pl_state_sts, s1_pl_state_sts;

  // adapter ports
  logic ad_lp_valid, ad_lp_dllp_valid, ad_lp_dllp_ofc;
  logic [BEAT_W-1:0] ad_lp_data;
  logic [DLLP_W-1:0] ad_lp_dllp;
  logic ad_pl_trdy = 1'b1, ad_pl_nio_req = 1'b0;
  logic ad_pl_valid, ad_pl_dllp_valid, ad_pl_dllp_ofc;
  logic [BEAT_W-1:0] ad_pl_data;
  logic [DLLP_W-1:0] ad_pl_dllp;
  logic [1:0] ad_pl_state_sts = LINK_RESET;

  // APB
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = 4'hF;
  logic [31:0] prdata;
  logic pready, pslverr, irq;

  ptm_stack_arb u_arb (.*);

  // The adapter is a loop back to the arbiter itself, so that our own ACTIVE messages come
  // back as the far end's and both stacks reach Active.
  logic loop_valid[LOOP_DELAY] = '{default: 1'b0};
  logic [BEAT_W-1:0] loop_data[LOOP_DELAY];
  logic loop_dllp_valid[LOOP_DELAY] = '{default: 1'b0};
  logic [DLLP_W-1:0] loop_dllp[LOOP_DELAY];
  logic loop_dllp_ofc[LOOP_DELAY];

  always @(posedge clk) begin
    loop_valid[0] <= rst_n && ad_lp_valid === 1'b1 && ad_pl_trdy;
    loop_data[0] <= ad_lp_data;
    loop_dllp_valid[0] <= rst_n && ad_lp_dllp_valid === 1'b1;
    loop_dllp[0] <= ad_lp_dllp;
    loop_dllp_ofc[0] <= ad_lp_dllp_ofc;
    for (int stage = 1; stage < LOOP_DELAY; stage++) begin
      loop_valid[stage] <= loop_valid[stage-1];
      loop_data[stage] <= loop_data[stage-1];
      loop_dllp_valid[stage] <= loop_dllp_valid[stage-1];
      loop_dllp[stage] <= loop_dllp[stage-1];
      loop_dllp_ofc[stage] <= loop_dllp_ofc[stage-1];
    end
  end

  assign ad_pl_valid = loop_valid[LOOP_DELAY-1];
  assign ad_pl_data = loop_data[LOOP_DELAY-1];
  assign ad_pl_dllp_valid = loop_dllp_valid[LOOP_DELAY-1];
  assign ad_pl_dllp = loop_dllp[LOOP_DELAY-1];
  assign ad_pl_dllp_ofc = loop_dllp_ofc[LOOP_DELAY-1];

  int errors = 0;
  int beats_in[2] = '{0, 0};

  initial begin
    for (int i = 0; i < BEAT_W / 32; i++) begin
      s0_lp_data[i*32+:32] = $urandom;
      s1_lp_data[i*32+:32] = $urandom;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);  // the first edge that samples rst_n high
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(
              {
                s0_pl_trdy,
                s1_pl_trdy,
                s0_pl_valid,
                s1_pl_valid,
                s0_pl_dllp_valid,
                s1_pl_dllp_valid,
                s0_pl_nio_req,
                s1_pl_nio_req,
                s0_pl_state_sts,
                s1_pl_state_sts,
                ad_lp_valid,
                ad_lp_dllp_valid,
                pready,
                pslverr,
                irq
              }
          )) begin
        errors++;
        $error(
            "cycle %0d after reset, stack 0/1: pl_trdy %b/%b pl_valid %b/%b pl_dllp_valid %b/%b pl_nio_req %b/%b pl_state_sts %b/%b; ad_lp_valid %b ad_lp_dllp_valid %b pready %b pslverr %b irq %b",
            cycle, s0_pl_trdy, s1_pl_trdy, s0_pl_valid, s1_pl_valid, s0_pl_dllp_valid,
            s1_pl_dllp_valid, s0_pl_nio_req, s1_pl_nio_req, s0_pl_state_sts, s1_pl_state_sts,
            ad_lp_valid, ad_lp_dllp_valid, pready, pslverr, irq);
      end
      beats_in[0] += int'(s0_pl_valid === 1'b1);
      beats_in[1] += int'(s1_pl_valid === 1'b1);

      // both stacks enabled, the adapter Active, then flits offered back to back by both
      psel = cycle inside {ENABLE_AT, ENABLE_AT + 1};
      penable = cycle == ENABLE_AT + 1;
      pwrite = psel;
      paddr = ARB_CTRL;
      pwdata = 32'((1 << STACKS) - 1);  // the enable bit of each stack
      if (cycle == ACTIVE_AT) ad_pl_state_sts = LINK_ACTIVE;
      s0_lp_valid = s0_pl_state_sts == LINK_ACTIVE;
      s1_lp_valid = s1_pl_state_sts == LINK_ACTIVE;
    end
    if (s0_pl_state_sts !== LINK_ACTIVE || s1_pl_state_sts !== LINK_ACTIVE ||
        beats_in[0] == 0 || beats_in[1] == 0) begin
      errors++;
      $error("the stacks did not come up: sN_pl_state_sts %b %b, %0d and %0d beats delivered",
             s0_pl_state_sts, s1_pl_state_sts, beats_in[0], beats_in[1]);
    end
    $display("%0d cycles checked, %0d and %0d beats delivered to stacks 0 and 1", CHECK_CYCLES,
             beats_in[0], beats_in[1]);
    if (errors == 0) $display("TEST gls_arb_reset PASSED");
    $finish;
  end

endmodule
