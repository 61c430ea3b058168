// Every port of the arbiter against the reference model, one clock edge at a time
module ptm_arb_tb_scoreboard
  import ptm_pkg::*;
  import ptm_arb_tb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_lp_valid     [2],
    input beat_t             s_lp_data      [2],
    input logic              s_pl_trdy      [2],
    input logic              s_lp_dllp_valid[2],
    input logic [DLLP_W-1:0] s_lp_dllp      [2],
    input logic              s_lp_dllp_ofc  [2],
    input logic              s_pl_nio_req   [2],
    input logic              s_pl_valid     [2],
    input beat_t             s_pl_data      [2],
    input logic              s_pl_dllp_valid[2],
    input logic [DLLP_W-1:0] s_pl_dllp      [2],
    input logic              s_pl_dllp_ofc  [2],
    input logic [       1:0] s_pl_state_sts [2],
    input logic              ad_lp_valid,
    input beat_t             ad_lp_data,
    input logic              ad_pl_trdy,
    input logic              ad_lp_dllp_valid,
    input logic [DLLP_W-1:0] ad_lp_dllp,
    input logic              ad_lp_dllp_ofc,
    input logic              ad_pl_nio_req,
    input logic              ad_pl_valid,
    input beat_t             ad_pl_data,
    input logic              ad_pl_dllp_valid,
    input logic [DLLP_W-1:0] ad_pl_dllp,
    input logic              ad_pl_dllp_ofc,
    input logic [       1:0] ad_pl_state_sts,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      11:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              irq
);

  longint edges;
  longint beats_checked;

  always @(posedge clk) begin
    automatic int mismatches = 0;
    if (model != null) begin
      for (int s = 0; s < 2; s++) begin
        mismatches += ptm_arb_ref_check_stack(
            model, s, int'(rst_n), int'(s_pl_trdy[s]), int'(s_pl_valid[s]), s_pl_data[s],
            int'(s_pl_dllp_valid[s]), 32'(s_pl_dllp[s]), int'(s_pl_dllp_ofc[s]),
            int'(s_pl_state_sts[s]), int'(s_pl_nio_req[s]));
      end
      mismatches += ptm_arb_ref_check_adapter(model, int'(ad_lp_valid), ad_lp_data,
                                              int'(ad_lp_dllp_valid), 32'(ad_lp_dllp),
                                              int'(ad_lp_dllp_ofc));
      mismatches += ptm_arb_ref_check_apb(model, int'(rst_n), int'(pready), int'(pslverr),
                                          prdata, int'(irq));
      if (mismatches > 0) tb_error(ptm_arb_ref_message(model));
      if (trace)
        $display("cycle %0d: rst_n %0d ad st %0d v %0d trdy %0d b0 %02x | s0 st %0d v %0d t %0d | s1 st %0d v %0d t %0d | pl v %0d b0 %02x | apb %0d%0d%0d %03x",
                 cycle, rst_n, ad_pl_state_sts, ad_lp_valid, ad_pl_trdy, ad_lp_data[7:0],
                 s_pl_state_sts[0], s_lp_valid[0], s_pl_trdy[0], s_pl_state_sts[1],
                 s_lp_valid[1], s_pl_trdy[1], ad_pl_valid, ad_pl_data[7:0], psel, penable,
                 pwrite, paddr);

      for (int s = 0; s < 2; s++) begin
        ptm_arb_ref_stack_in(model, s, int'(s_lp_valid[s]), s_lp_data[s], int'(s_pl_trdy[s]),
                             int'(s_lp_dllp_valid[s]), 32'(s_lp_dllp[s]),
                             int'(s_lp_dllp_ofc[s]));
      end
      ptm_arb_ref_adapter_in(model, int'(ad_pl_trdy), int'(ad_pl_valid), ad_pl_data,
                             int'(ad_pl_dllp_valid), 32'(ad_pl_dllp), int'(ad_pl_dllp_ofc),
                             int'(ad_pl_state_sts), int'(ad_pl_nio_req));
      ptm_arb_ref_apb_in(model, int'(psel), int'(penable), int'(pwrite), int'(paddr), pwdata,
                         int'(pstrb));
      if (ptm_arb_ref_edge(model, int'(rst_n)) > 0) tb_error(ptm_arb_ref_message(model));
      edges++;
      if (ad_lp_valid) beats_checked++;
      for (int s = 0; s < 2; s++) if (s_pl_valid[s]) beats_checked++;
    end
  end

  // port rules that hold whatever the model says
  for (genvar s = 0; s < 2; s++) begin : g_stack
    a_trdy_in_reset :
    assert property (@(posedge clk) !rst_n |-> !s_pl_trdy[s])
    else $error("s%0d_pl_trdy high while rst_n is low", s);

    a_trdy_active :
    assert property (@(posedge clk) disable iff (!rst_n) s_pl_trdy[s] |-> s_pl_state_sts[s] == LINK_ACTIVE)
    else $error("s%0d_pl_trdy high while s%0d_pl_state_sts is not Active", s, s);

    a_stack_out_reset :
    assert property (@(posedge clk) !rst_n |=> !s_pl_valid[s] && !s_pl_dllp_valid[s] &&
                     !s_pl_nio_req[s] && s_pl_state_sts[s] == LINK_RESET)
    else $error("a stack %0d output is not idle in the cycle after rst_n was low", s);
  end

  a_pready :
  assert property (@(posedge clk) pready == rst_n)
  else $error("pready differs from rst_n");

  a_out_reset :
  assert property (@(posedge clk) !rst_n |=> !ad_lp_valid && !ad_lp_dllp_valid && !irq)
  else $error("an output is high in the cycle after rst_n was low");

endmodule
