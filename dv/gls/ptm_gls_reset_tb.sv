// Gate-level reset check: the synthesized netlist starts from X, and from the first cycle
// after rst_n rises every control output must be known
module ptm_gls_reset_tb;
  import ptm_pkg::*;

  localparam int DLLP_W = 16;
  localparam int RESET_CYCLES = 3;
  localparam int CHECK_CYCLES = 200;
  localparam int ENABLE_AT = 10;  // an APB write sets link enable in this cycle and the next
  localparam int ACTIVE_AT = 50;  // the physical layer reports Active from this cycle on

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic fdi_lp_valid = 1'b0, fdi_lp_dllp_valid = 1'b0, fdi_lp_dllp_ofc = 1'b0;
  logic [BEAT_W-1:0] fdi_lp_data, rdi_pl_data;
  logic [DLLP_W-1:0] fdi_lp_dllp = '0;
  logic rdi_pl_trdy = 1'b1, rdi_pl_valid = 1'b0;
  logic [1:0] rdi_pl_state_sts = LINK_RESET;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;

  logic fdi_pl_trdy, fdi_pl_nio_req, fdi_pl_valid, fdi_pl_dllp_valid, fdi_pl_dllp_ofc;
  logic [BEAT_W-1:0] fdi_pl_data, rdi_lp_data;
  logic [DLLP_W-1:0] fdi_pl_dllp;
  logic [1:0] fdi_pl_state_sts, rdi_lp_state_req;
  logic rdi_lp_valid, pready, pslverr, irq;
  logic [31:0] prdata;

  ptm_adapter u_adapter (.*);

  int errors = 0;
  int beats_out = 0;

  initial begin
    for (int i = 0; i < BEAT_W / 32; i++) begin
      fdi_lp_data[i*32+:32] = $urandom;
      rdi_pl_data[i*32+:32] = $urandom;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);  // the first edge that samples rst_n high
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown({fdi_pl_trdy, fdi_pl_valid, fdi_pl_dllp_valid, fdi_pl_nio_req,
                      fdi_pl_state_sts, rdi_lp_valid, rdi_lp_state_req, pready, pslverr, irq})) begin
        errors++;
        $error("cycle %0d after reset: fdi_pl_trdy %b fdi_pl_valid %b fdi_pl_dllp_valid %b fdi_pl_nio_req %b fdi_pl_state_sts %b rdi_lp_valid %b rdi_lp_state_req %b pready %b pslverr %b irq %b",
               cycle, fdi_pl_trdy, fdi_pl_valid, fdi_pl_dllp_valid, fdi_pl_nio_req, fdi_pl_state_sts,
               rdi_lp_valid, rdi_lp_state_req, pready, pslverr, irq);
      end
      beats_out += int'(rdi_lp_valid === 1'b1 && rdi_pl_trdy);
      // the link comes up and flits flow, so that the checks also cover Active
      psel = cycle inside {ENABLE_AT, ENABLE_AT + 1};
      penable = cycle == ENABLE_AT + 1;
      pwrite = psel;
      paddr = REG_CTRL;
      pwdata = 32'(1) << CTRL_LINK_EN_BIT;
      if (cycle == ACTIVE_AT) rdi_pl_state_sts = LINK_ACTIVE;
      fdi_lp_valid = cycle > ACTIVE_AT;  // flits offered back to back once Active
    end
    if (fdi_pl_state_sts !== LINK_ACTIVE || beats_out == 0) begin
      errors++;
      $error("the link did not come up: fdi_pl_state_sts %b, %0d beats out", fdi_pl_state_sts,
             beats_out);
    end
    $display("%0d cycles checked, %0d RDI beats out", CHECK_CYCLES, beats_out);
    if (errors == 0) $display("TEST gls_reset PASSED");
    $finish;
  end

endmodule
