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

  localparam int NOISE_WORDS = 8;

  logic [255:0] storage [WORDS];
  logic [255:0] read_q;
  logic         fresh_q;
  logic [255:0] noise_q;

  // write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) storage[addr_in] <= wd_in;
  end

  // read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) read_q <= storage[addr_in];
  end

  // The platform's views promise read data only in the cycle after a read. In every other
  // cycle we drive the last word with every byte flipped somewhere, different in each cycle.
  always_ff @(posedge clk) begin
    fresh_q <= ce_in && !we_in;
    for (int w = 0; w < NOISE_WORDS; w++) begin
      noise_q[32*w+:32] <= $urandom | 32'h0101_0101;
    end
  end

  assign rd_out = fresh_q ? read_q : read_q ^ noise_q;

endmodule
