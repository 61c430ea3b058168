// Cover points of the retry unit bench
module ptm_retry_cover (
    input logic clk,
    input logic rst_n,
    input logic nak_valid,
    input bit   replaying
);

  nak_during_replay :
  cover property (@(posedge clk) disable iff (!rst_n) nak_valid && replaying);

endmodule

bind ptm_retry_tb ptm_retry_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .nak_valid(rx_valid && rx_nak),
    .replaying(replay_on)
);
