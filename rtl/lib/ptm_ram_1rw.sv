// Single-port RAM wrapper: behavioral array, or a grid of ASAP7 64 x 256 macros
module ptm_ram_1rw #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 1024
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef PTM_SRAM_MACRO
  localparam bit USE_MACRO = (DEPTH % 64 == 0) && (WIDTH % 256 == 0);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  localparam int MACRO_W = 256;
  localparam int MACRO_DEPTH = 64;
  localparam int MACROS = WIDTH / MACRO_W;
  localparam int ROWS = DEPTH / MACRO_DEPTH;

  if (USE_MACRO && (ROWS == 1)) begin : g_macro

    // macros side by side, one slice of the word each
    for (genvar m = 0; m < MACROS; m++) begin : g_slice
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[m*MACRO_W+:MACRO_W]),
          .rd_out (rdata[m*MACRO_W+:MACRO_W])
      );
    end

  end else if (USE_MACRO) begin : g_macro_rows

    // rows of macros selected by the upper address bits, read data by the row of the last read
    localparam int ROW_W = $clog2(ROWS);

    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;
    logic [WIDTH-1:0] row_rdata[ROWS];

    assign row = addr[$clog2(DEPTH)-1-:ROW_W];

    always_ff @(posedge clk) begin
      if (en && !we) read_row_q <= row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar m = 0; m < MACROS; m++) begin : g_slice
        fakeram7_64x256 u_ram (
            .clk    (clk),
            .ce_in  (en && (row == ROW_W'(r))),
            .we_in  (we),
            .addr_in(addr[5:0]),
            .wd_in  (wdata[m*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][m*MACRO_W+:MACRO_W])
        );
      end
    end

    assign rdata = row_rdata[read_row_q];

  end else begin : g_array

    logic [WIDTH-1:0] storage[DEPTH];
    logic [WIDTH-1:0] read_q;

    always_ff @(posedge clk) begin
      if (en && we) storage[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !we) read_q <= storage[addr];
    end

    // Read data is promised only in the cycle after the read, as with the macro. The models
    // therefore scramble it in every other cycle, so that a design relying on it holding fails.
`ifdef FORMAL
    logic fresh_q;

    always_ff @(posedge clk) begin
      fresh_q <= en && !we;
    end

    assign rdata = fresh_q ? read_q : ~read_q;
`elsif SYNTHESIS
    assign rdata = read_q;
`else
    localparam int NOISE_WORDS = (WIDTH + 31) / 32;

    logic                      fresh_q;
    logic [32*NOISE_WORDS-1:0] noise_q;

    // every byte of the noise is nonzero, so stale data never matches by chance
    always_ff @(posedge clk) begin
      fresh_q <= en && !we;
      for (int w = 0; w < NOISE_WORDS; w++) begin
        noise_q[32*w+:32] <= $urandom | 32'h0101_0101;
      end
    end

    assign rdata = fresh_q ? read_q : read_q ^ noise_q[WIDTH-1:0];
`endif

  end

endmodule
