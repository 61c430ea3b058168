// Cover points of the DLLP store unit bench
module ptm_dllp_tx_cover (
    input logic clk,
    input int   same_cycle_meets
);

  int meets_previous;
  logic meet_seen;

  initial meet_seen = 1'b0;

  always @(posedge clk) begin
    meet_seen <= same_cycle_meets != meets_previous;
    meets_previous <= same_cycle_meets;
  end

  accept_meets_pick :
  cover property (@(posedge clk) meet_seen);

endmodule

bind ptm_dllp_tx_tb ptm_dllp_tx_cover u_cover (
    .clk             (clk),
    .same_cycle_meets(same_cycle_meets)
);
