// Simulation model of the ASAP7 platform's 64 x 256 fakeram macro
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int WORDS = 64;

  logic [255:0] storage[WORDS];

  // write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) storage[addr_in] <= wd_in;
  end

  // read, output holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= storage[addr_in];
  end

endmodule
